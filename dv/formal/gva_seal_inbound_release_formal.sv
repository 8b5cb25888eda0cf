// Release-after-tag proof harness

module gva_seal_inbound_release_formal
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_seal_inbound_pkg::*;
  import gva_aes_pkg::*;
  import gva_ghash_pkg::*;
(
    input logic              rxp_seal_valid,
    input gva_beat_t         rxp_seal_beat,
    input gva_desc_t         rxp_seal_desc,
    input logic              txo_seal_ready,
    input logic              host_link_up,
    input logic              tick_us,
    input logic       [15:0] ctx_hold_timeout_us,
    input logic              keys_inb_lookup_ready,
    input logic              keys_inb_result_pick,
    input gva_key_result_t   keys_inb_result,
    input context_mask_t     keys_seal_zeroize,
    input context_mask_t     ctx_quarantined,
    input logic              ctx_inb_mark_valid,
    input context_t          ctx_inb_mark_context,
    input record_counter_t   ctx_inb_mark,
    input context_t          ctx_inb_read_context,
    input logic              aes_in_req_ready,
    input logic [AES_BLOCK_W-1:0] aes_in_rsp_block,
    input logic              aes_in_rsp_slot_valid,
    input logic              ghash_inb_blk_ready,
    input gva_ghash_result_t ghash_inb_result
);

  // Clock and reset
  logic clk;
  logic rst_n;
  logic sample;

  gva_formal_clock u_clock (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign sample = rst_n && !clk;

  // Unit under proof
  // Engine and key responses carry free data. The AES engine answers every
  // request 16 cycles later with its tag, GHASH gives one result two cycles
  // after each last block, and the key store answers each lookup once, after
  // any delay.
  localparam int unsigned AES_LATENCY = 16;
  localparam int unsigned GHASH_LATENCY = 2;

  logic              seal_txo_valid;
  gva_beat_t         seal_txo_beat;
  gva_desc_t         seal_txo_desc;
  logic              in_aes_req_valid;
  aes_req_t          in_aes_req;
  aes_rsp_t          aes_in_rsp;
  logic              aes_in_rsp_valid;
  logic              inb_keys_lookup_valid;
  logic              keys_inb_result_valid;
  logic              inb_ghash_blk_valid;
  gva_ghash_blk_t    inb_ghash_blk;
  logic              ghash_inb_result_valid;

  gva_seal_inbound u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_seal_valid        (rxp_seal_valid),
      .rxp_seal_beat         (rxp_seal_beat),
      .rxp_seal_desc         (rxp_seal_desc),
      .seal_rxp_ready        (),
      .seal_txo_valid        (seal_txo_valid),
      .seal_txo_beat         (seal_txo_beat),
      .seal_txo_desc         (seal_txo_desc),
      .txo_seal_ready        (txo_seal_ready),
      .host_link_up          (host_link_up),
      .tick_us               (tick_us),
      .ctx_hold_timeout_us   (ctx_hold_timeout_us),
      .inb_keys_lookup_valid (inb_keys_lookup_valid),
      .keys_inb_lookup_ready (keys_inb_lookup_ready),
      .inb_keys_lookup       (),
      .keys_inb_result_valid (keys_inb_result_valid),
      .keys_inb_result       (keys_inb_result),
      .inb_keys_release_valid(),
      .inb_keys_release      (),
      .keys_seal_zeroize     (keys_seal_zeroize),
      .ctx_quarantined       (ctx_quarantined),
      .ctx_inb_mark_valid    (ctx_inb_mark_valid),
      .ctx_inb_mark_context  (ctx_inb_mark_context),
      .ctx_inb_mark          (ctx_inb_mark),
      .ctx_inb_read_context  (ctx_inb_read_context),
      .inb_ctx_read_mark     (),
      .inb_ctx_read_seen     (),
      .in_aes_req_valid      (in_aes_req_valid),
      .aes_in_req_ready      (aes_in_req_ready),
      .in_aes_req            (in_aes_req),
      .aes_in_rsp_valid      (aes_in_rsp_valid),
      .aes_in_rsp            (aes_in_rsp),
      .inb_ghash_blk_valid   (inb_ghash_blk_valid),
      .inb_ghash_blk         (inb_ghash_blk),
      .ghash_inb_blk_ready   (ghash_inb_blk_ready),
      .inb_ghash_key         (),
      .inb_ghash_ekj0        (),
      .inb_ghash_expected_tag(),
      .ghash_inb_result_valid(ghash_inb_result_valid),
      .ghash_inb_result      (ghash_inb_result),
      .inb_ctx_event         (),
      .inb_ctx_free_buffers  (),
      .seal_svc_events       (),
      .seal_svc_error        ()
  );

  // AES responses, 16 cycles after each request
  logic [AES_LATENCY-1:0] aes_valid_q;
  logic [AES_TAG_W-1:0] aes_tag_q[AES_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aes_valid_q <= '0;
    end else begin
      aes_valid_q <= {aes_valid_q[AES_LATENCY-2:0], in_aes_req_valid && aes_in_req_ready};
    end
  end

  always_ff @(posedge clk) begin
    aes_tag_q[0] <= in_aes_req.tag;
    for (int stage = 1; stage < AES_LATENCY; stage++) begin
      aes_tag_q[stage] <= aes_tag_q[stage-1];
    end
  end

  assign aes_in_rsp_valid = aes_valid_q[AES_LATENCY-1];
  assign aes_in_rsp = '{
          block: aes_in_rsp_block,
          slot_valid: aes_in_rsp_slot_valid,
          tag: aes_tag_q[AES_LATENCY-1]
      };

  // GHASH results, two cycles after each last block, with the buffer hashed
  logic last_block;
  logic [GHASH_LATENCY-1:0] ghash_valid_q;
  buffer_t ghash_buffer_q[GHASH_LATENCY];

  assign last_block = inb_ghash_blk_valid && ghash_inb_blk_ready && inb_ghash_blk.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghash_valid_q <= '0;
    end else begin
      ghash_valid_q <= {ghash_valid_q[GHASH_LATENCY-2:0], last_block};
    end
  end

  always_ff @(posedge clk) begin
    ghash_buffer_q[0] <= u_dut.u_verify.hash_buffer_q;
    ghash_buffer_q[1] <= ghash_buffer_q[0];
  end

  assign ghash_inb_result_valid = ghash_valid_q[GHASH_LATENCY-1];

  // Key results, one for each lookup
  logic lookup_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_open_q <= 1'b0;
    end else if (inb_keys_lookup_valid && keys_inb_lookup_ready) begin
      lookup_open_q <= 1'b1;
    end else if (keys_inb_result_valid) begin
      lookup_open_q <= 1'b0;
    end
  end

  assign keys_inb_result_valid = lookup_open_q && keys_inb_result_pick;

  // Buffers whose latest GHASH result matched since allocation
  buffer_mask_t passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      if (ghash_inb_result_valid) begin
        passed_q[ghash_buffer_q[GHASH_LATENCY-1]] <= ghash_inb_result.match;
      end
      if (u_dut.alloc_valid) begin
        passed_q[u_dut.alloc_buffer] <= 1'b0;
      end
    end
  end

  // Follow the output register: release beats and their buffer
  // Plain TLPs and markers also leave through this register, so each beat is
  // marked as it is loaded.
  logic release_out_q;
  buffer_t release_buffer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_out_q <= 1'b0;
      release_buffer_q <= '0;
    end else if (u_dut.u_release.out_load) begin
      release_out_q <= u_dut.u_release.load_header || u_dut.u_release.load_payload;
      release_buffer_q <= u_dut.u_release.ticket.buffer;
    end
  end

  // Every release beat belongs to a record whose tag matched
  always_comb begin
    if (sample) begin
      release_passed_a : assert (!(seal_txo_valid && release_out_q) || passed_q[release_buffer_q]);
    end
  end

endmodule
