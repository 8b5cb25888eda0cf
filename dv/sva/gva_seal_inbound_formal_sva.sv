// Inbound release-after-tag check
module gva_seal_inbound_formal_sva
  import gva_pkg::*;
  import gva_seal_inbound_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS,
    localparam type buffer_t = logic [$clog2(NUM_HOLD_BUFFERS)-1:0],
    localparam type buffer_mask_t = logic [NUM_HOLD_BUFFERS-1:0]
    /* verilator lint_on VARHIDDEN */
) (
    input logic    clk,
    input logic    rst_n,
    input logic    seal_txo_valid,
    input logic    last_block,
    input buffer_t hash_buffer,
    input logic    ghash_inb_result_valid,
    input logic    ghash_inb_result_match,
    input logic    alloc_valid,
    input buffer_t alloc_buffer,
    input logic    out_load,
    input logic    load_header,
    input logic    load_payload,
    input buffer_t ticket_buffer
);

  localparam int unsigned GHASH_LATENCY = 2;

  // Buffer of each GHASH result, taken at its last block
  buffer_t hash_buffer_q[GHASH_LATENCY];

  always_ff @(posedge clk) begin
    if (last_block) begin
      hash_buffer_q[0] <= hash_buffer;
    end
    hash_buffer_q[1] <= hash_buffer_q[0];
  end

  // Buffers whose latest GHASH result matched since allocation
  buffer_mask_t passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      if (ghash_inb_result_valid) begin
        passed_q[hash_buffer_q[GHASH_LATENCY-1]] <= ghash_inb_result_match;
      end
      if (alloc_valid) begin
        passed_q[alloc_buffer] <= 1'b0;
      end
    end
  end

  // Mark release beats as they enter the output register
  // The pass bit travels with the beat, because the buffer can be scrubbed
  // and reused while the last beat still waits for ready.
  logic header_passed_q;
  logic release_out_q;
  logic release_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_passed_q  <= 1'b0;
      release_out_q    <= 1'b0;
      release_passed_q <= 1'b0;
    end else if (out_load) begin
      release_out_q <= load_header || load_payload;
      if (load_header) begin
        header_passed_q  <= passed_q[ticket_buffer];
        release_passed_q <= passed_q[ticket_buffer];
      end else begin
        release_passed_q <= header_passed_q && passed_q[ticket_buffer];
      end
    end
  end

  // Every release beat follows a matching tag of its record, taken before the header
  a_release_after_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seal_txo_valid && release_out_q |-> release_passed_q)
  else $error("release beat of buffer %0d without a matching tag", ticket_buffer);

endmodule

bind gva_seal_inbound gva_seal_inbound_formal_sva #(
    .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS)
) u_gva_seal_inbound_formal_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .seal_txo_valid        (seal_txo_valid),
    .last_block            (inb_ghash_blk_valid && ghash_inb_blk_ready && inb_ghash_blk.last),
    .hash_buffer           (u_verify.hash_buffer_q),
    .ghash_inb_result_valid(ghash_inb_result_valid),
    .ghash_inb_result_match(ghash_inb_result.match),
    .alloc_valid           (alloc_valid),
    .alloc_buffer          (alloc_buffer),
    .out_load              (u_release.out_load),
    .load_header           (u_release.load_header),
    .load_payload          (u_release.load_payload),
    .ticket_buffer         (u_release.ticket.buffer)
);
