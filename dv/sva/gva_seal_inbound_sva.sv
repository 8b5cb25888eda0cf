// Inbound record stage checks
module gva_seal_inbound_sva
  import gva_pkg::*;
  import gva_seal_inbound_pkg::*;
  import gva_aes_pkg::aes_req_t;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    localparam int unsigned BUFFER_W = $clog2(NUM_HOLD_BUFFERS),
    localparam int unsigned BANK_WORDS = RECORD_BYTES / (WORD_W / 8) / NUM_BANKS,
    localparam int unsigned BANK_DEPTH = NUM_HOLD_BUFFERS * BANK_WORDS,
    localparam type buffer_t = logic [BUFFER_W-1:0],
    localparam type buffer_mask_t = logic [NUM_HOLD_BUFFERS-1:0],
    localparam type bank_addr_t = logic [$clog2(BANK_DEPTH)-1:0]
    /* verilator lint_on VARHIDDEN */
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rxp_seal_valid,
    input gva_beat_t                     rxp_seal_beat,
    input logic                          seal_rxp_ready,
    input logic                          seal_txo_valid,
    input gva_beat_t                     seal_txo_beat,
    input gva_desc_t                     seal_txo_desc,
    input logic                          txo_seal_ready,
    input logic          [NUM_BANKS-1:0] bank_enable,
    input logic          [NUM_BANKS-1:0] bank_write,
    input bank_addr_t                    bank_addr             [       NUM_BANKS],
    input logic          [   WORD_W-1:0] bank_write_data       [       NUM_BANKS],
    input logic                          alloc_valid,
    input buffer_t                       alloc_buffer,
    input buffer_state_e                 sva_buffer_state      [NUM_HOLD_BUFFERS],
    input logic                          verify_push_valid,
    input buffer_t                       verify_push_buffer,
    input logic                          ghash_inb_result_valid,
    input logic                          ghash_inb_result_match,
    input logic          [NUM_BANKS-1:0] release_grant,
    input logic                          ticket_push_valid,
    input logic                          ticket_push_ready,
    input logic                          word_write_valid,
    input buffer_t                       word_write_buffer,
    input logic                          in_aes_req_valid,
    input logic                          aes_in_req_ready,
    input aes_req_t                      in_aes_req
);

  // Shadow of nonzero words
  logic [BANK_DEPTH-1:0] nonzero_q[NUM_BANKS];
  buffer_mask_t buffer_nonzero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        nonzero_q[bank] <= '1;
      end
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_enable[bank] && bank_write[bank]) begin
          nonzero_q[bank][bank_addr[bank]] <= (bank_write_data[bank] != '0);
        end
      end
    end
  end

  // Keep the closed buffers in the order they enter verify
  // Verify hashes every closed buffer once and in that order, and GHASH returns one result per
  // hash, so the head of this queue names the buffer of each tag-check result.
  buffer_t             verify_order_q [NUM_HOLD_BUFFERS];
  logic [BUFFER_W-1:0] order_write_q;
  logic [BUFFER_W-1:0] order_read_q;
  logic [  BUFFER_W:0] order_count_q;
  buffer_t             checked_buffer;
  buffer_mask_t        tag_passed_q;

  assign checked_buffer = verify_order_q[order_read_q];

  always_ff @(posedge clk) begin
    if (verify_push_valid) begin
      verify_order_q[order_write_q] <= verify_push_buffer;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_write_q <= '0;
      order_read_q  <= '0;
      order_count_q <= '0;
      tag_passed_q  <= '0;
    end else begin
      if (verify_push_valid) begin
        order_write_q <= order_write_q + 1'b1;
      end
      if (ghash_inb_result_valid) begin
        order_read_q <= order_read_q + 1'b1;
      end
      order_count_q <= order_count_q + (BUFFER_W + 1)'(verify_push_valid) -
          (BUFFER_W + 1)'(ghash_inb_result_valid);

      // Forget a pass once the buffer leaves the closed state, which it does before it is freed
      for (int unsigned buffer = 0; buffer < NUM_HOLD_BUFFERS; buffer++) begin
        if (sva_buffer_state[buffer] != BUFFER_CLOSED) begin
          tag_passed_q[buffer] <= 1'b0;
        end
      end
      if (ghash_inb_result_valid && ghash_inb_result_match &&
          (sva_buffer_state[checked_buffer] == BUFFER_CLOSED)) begin
        tag_passed_q[checked_buffer] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned buffer = 0; buffer < NUM_HOLD_BUFFERS; buffer++) begin
      buffer_nonzero[buffer] = 1'b0;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        buffer_nonzero[buffer] |= |nonzero_q[bank][buffer*BANK_WORDS+:BANK_WORDS];
      end
    end
  end

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !seal_rxp_ready && !seal_txo_valid);

  // A buffer is zero when it is allocated
  a_allocated_zero :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |->
                   !buffer_nonzero[alloc_buffer] && sva_buffer_state[alloc_buffer] == BUFFER_FREE)
  else
    $error(
        "buffer %0d allocated with state %0d, nonzero words %b %b",
        alloc_buffer,
        sva_buffer_state[alloc_buffer],
        nonzero_q[0][alloc_buffer*BANK_WORDS+:BANK_WORDS],
        nonzero_q[1][alloc_buffer*BANK_WORDS+:BANK_WORDS]
    );

  // Only open buffers take data
  a_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) word_write_valid |->
                   sva_buffer_state[word_write_buffer] == BUFFER_OPEN);

  // Every closed buffer is checked once, and every result has its buffer
  a_verify_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) verify_push_valid |->
                   order_count_q < (BUFFER_W + 1)'(NUM_HOLD_BUFFERS));
  a_result_has_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) ghash_inb_result_valid |->
                   order_count_q != '0);

  // Release reads only buffers whose tag check passed and that were not freed since
  // The buffer is taken from the bank address of each release read, so a release of the wrong
  // buffer is caught whatever the stage believes it reads.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_release_check
    buffer_t read_buffer;

    assign read_buffer = buffer_t'(bank_addr[bank] >> $clog2(BANK_WORDS));

    a_release_passed :
    assert property (@(posedge clk) disable iff (!rst_n) release_grant[bank] |->
                     tag_passed_q[read_buffer])
    else
      $error(
          "bank %0d release read of buffer %0d, whose tag check has not passed since it closed",
          bank,
          read_buffer
      );
  end

  // The AES request holds until taken, which the shared port of gva_seal relies on
  a_aes_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_aes_req_valid && !aes_in_req_ready |=>
                   in_aes_req_valid && $stable(
      in_aes_req
  ));

  // Output holds until taken
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seal_txo_valid && !txo_seal_ready |=>
                   seal_txo_valid && $stable(
      seal_txo_beat
  ) && $stable(
      seal_txo_desc
  ));

  // A marker is one beat
  a_marker_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seal_txo_valid && seal_txo_beat.sop && seal_txo_desc.marker |->
                   seal_txo_beat.eop);

  // Tickets never overflow
  a_ticket_room :
  assert property (@(posedge clk) disable iff (!rst_n) ticket_push_valid |-> ticket_push_ready);

  // Input follows the stream rules
  m_input_stable :
  assume property (@(posedge clk) disable iff (!rst_n)
                   rxp_seal_valid && !seal_rxp_ready |=> rxp_seal_valid && $stable(
      rxp_seal_beat
  ));

endmodule

bind gva_seal_inbound gva_seal_inbound_sva #(
    .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS),
    .RECORD_BYTES    (RECORD_BYTES)
) u_gva_seal_inbound_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rxp_seal_valid        (rxp_seal_valid),
    .rxp_seal_beat         (rxp_seal_beat),
    .seal_rxp_ready        (seal_rxp_ready),
    .seal_txo_valid        (seal_txo_valid),
    .seal_txo_beat         (seal_txo_beat),
    .seal_txo_desc         (seal_txo_desc),
    .txo_seal_ready        (txo_seal_ready),
    .bank_enable           (bank_enable),
    .bank_write            (bank_write),
    .bank_addr             (bank_addr),
    .bank_write_data       (bank_write_data),
    .alloc_valid           (alloc_valid),
    .alloc_buffer          (alloc_buffer),
    .sva_buffer_state      (sva_buffer_state),
    .verify_push_valid     (verify_push_valid),
    .verify_push_buffer    (verify_push_buffer),
    .ghash_inb_result_valid(ghash_inb_result_valid),
    .ghash_inb_result_match(ghash_inb_result.match),
    .release_grant         (release_grant),
    .ticket_push_valid     (ticket_push_valid),
    .ticket_push_ready     (ticket_push_ready),
    .word_write_valid      (word_write_valid),
    .word_write_buffer     (word_write_buffer),
    .in_aes_req_valid      (in_aes_req_valid),
    .aes_in_req_ready      (aes_in_req_ready),
    .in_aes_req            (in_aes_req)
);

// Anti-replay pipeline checks
module gva_seal_replay_sva #(
    parameter int unsigned INDEX_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               check_valid,
    input logic               check_ready,
    input logic [INDEX_W-1:0] check_index,
    input logic               restore_valid,
    input logic               restore_pending_q,
    input logic               start,
    input logic               start_restore,
    input logic               start_check,
    input logic [INDEX_W-1:0] entry_read_index,
    input logic               decide_valid_q,
    input logic               write_valid_q,
    input logic [INDEX_W-1:0] op_index_q,
    input logic               op_restore_q,
    input logic               sweep_active_q,
    input logic               entry_write,
    input logic               result_valid
);

  // Nothing enters while an operation of the same context is in stage 2 or 3
  a_same_context_order :
  assert property (@(posedge clk) disable iff (!rst_n) start |->
                   !((decide_valid_q || write_valid_q) && (op_index_q == entry_read_index)));

  // Stage 3 reads the register file output, so nothing is read while stage 2 is busy
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) decide_valid_q |-> !start);

  // No check enters during the sweep
  a_sweep_no_check :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_active_q |-> !check_ready && !start);

  // One result per check, two cycles after it enters
  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) start_check |-> ##2 result_valid);
  a_result_cause :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> $past(start_check, 2));

  // A held restore is never overwritten
  a_restore_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   restore_valid && restore_pending_q |-> start_restore);

  // A held restore goes ahead of checks and starts within two cycles of the sweep end
  a_restore_first :
  assert property (@(posedge clk) disable iff (!rst_n) restore_pending_q |-> !start_check);
  a_restore_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   restore_pending_q && !sweep_active_q |-> ##[0:2] start_restore);

  // The check handshake holds its request until taken
  m_check_stable :
  assume property (@(posedge clk) disable iff (!rst_n) check_valid && !check_ready |=>
                   check_valid && $stable(
      check_index
  ));

  // The register file is written by the sweep or by stage 3 only
  a_write_source :
  assert property (@(posedge clk) disable iff (!rst_n) entry_write |->
                   sweep_active_q || write_valid_q);

  // A restore gives no result
  a_restore_silent :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid_q && op_restore_q |->
                   !result_valid);

  // Cover the same-context wait and a restore that meets a check
  c_restore_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
                  restore_pending_q && write_valid_q && op_index_q == entry_read_index);
  c_restore_meets_check :
  cover property (@(posedge clk) disable iff (!rst_n) restore_valid && check_valid);

endmodule

bind gva_seal_replay gva_seal_replay_sva #(
    .INDEX_W(INDEX_W)
) u_gva_seal_replay_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .check_valid      (check_valid),
    .check_ready      (check_ready),
    .check_index      (check_index),
    .restore_valid    (restore_valid),
    .restore_pending_q(restore_pending_q),
    .start            (start),
    .start_restore    (start_restore),
    .start_check      (start_check),
    .entry_read_index (entry_read_index),
    .decide_valid_q   (decide_valid_q),
    .write_valid_q    (write_valid_q),
    .op_index_q       (op_index_q),
    .op_restore_q     (op_restore_q),
    .sweep_active_q   (sweep_active_q),
    .entry_write      (entry_write),
    .result_valid     (result_valid)
);
