// Hold buffer scrub proof harness

module gva_seal_inbound_zero_formal
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_seal_inbound_pkg::*;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;
#(
    localparam int unsigned FormalContexts = 2,
    localparam int unsigned FormalBuffers = 2,
    localparam int unsigned FormalRecordBytes = 64
) (
    input logic              rxp_seal_valid,
    input gva_beat_t         rxp_seal_beat,
    input gva_desc_t         rxp_seal_desc,
    input logic              txo_seal_ready,
    input logic              host_link_up,
    input logic              tick_us,
    input logic       [15:0] ctx_hold_timeout_us,
    input logic              keys_inb_lookup_ready,
    input logic              keys_inb_result_valid,
    input gva_key_result_t   keys_inb_result,
    input logic [FormalContexts-1:0] keys_seal_zeroize,
    input logic [FormalContexts-1:0] ctx_quarantined,
    input logic              ctx_inb_mark_valid,
    input context_t          ctx_inb_mark_context,
    input record_counter_t   ctx_inb_mark,
    input context_t          ctx_inb_read_context,
    input logic              aes_in_req_ready,
    input logic              aes_in_rsp_valid,
    input aes_rsp_t          aes_in_rsp,
    input logic              ghash_inb_blk_ready,
    input logic              ghash_inb_result_valid,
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

  // Unit under proof, with every engine and key response free
  gva_seal_inbound #(
      .NUM_CONTEXTS    (FormalContexts),
      .NUM_HOLD_BUFFERS(FormalBuffers),
      .RECORD_BYTES    (FormalRecordBytes)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_seal_valid        (rxp_seal_valid),
      .rxp_seal_beat         (rxp_seal_beat),
      .rxp_seal_desc         (rxp_seal_desc),
      .seal_rxp_ready        (),
      .seal_txo_valid        (),
      .seal_txo_beat         (),
      .seal_txo_desc         (),
      .txo_seal_ready        (txo_seal_ready),
      .host_link_up          (host_link_up),
      .tick_us               (tick_us),
      .ctx_hold_timeout_us   (ctx_hold_timeout_us),
      .inb_keys_lookup_valid (),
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
      .in_aes_req_valid      (),
      .aes_in_req_ready      (aes_in_req_ready),
      .in_aes_req            (),
      .aes_in_rsp_valid      (aes_in_rsp_valid),
      .aes_in_rsp            (aes_in_rsp),
      .inb_ghash_blk_valid   (),
      .inb_ghash_blk         (),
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

  // Watched buffer and word
  // Each bank keeps one word at a free address, and the two addresses are
  // tied, so the banks watch word pair `watched_pair` of buffer
  // `watched_buffer`. Because the pick is free, the check covers every word.
  localparam int unsigned BUFFER_W = $clog2(FormalBuffers);
  localparam int unsigned BANK_ADDR_W = $clog2(FormalBuffers * FormalRecordBytes / (WORD_W / 8) / NUM_BANKS);
  localparam int unsigned PAIR_BITS = BANK_ADDR_W - BUFFER_W;
  // A bank holds one word of each 64-byte buffer, so the pair index can be empty
  localparam int unsigned PAIR_W = (PAIR_BITS > 0) ? PAIR_BITS : 1;

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  bank_addr_t watched_addr;
  buffer_t watched_buffer;
  logic [PAIR_W-1:0] watched_pair;
  logic [NUM_BANKS-1:0] watched_zero;

  assign watched_addr = u_dut.gen_bank[0].u_bank.watched_addr;
  assign watched_buffer = buffer_t'(watched_addr >> PAIR_BITS);
  assign watched_pair = (PAIR_BITS > 0) ? PAIR_W'(watched_addr) : '0;
  assign watched_zero[0] = (u_dut.gen_bank[0].u_bank.watched_word == '0);
  assign watched_zero[1] = (u_dut.gen_bank[1].u_bank.watched_word == '0);

  always_comb begin
    assume (u_dut.gen_bank[1].u_bank.watched_addr == watched_addr);
  end

  // Scrub engine and buffer state
  logic init;
  logic [BANK_ADDR_W-1:0] init_addr;
  logic scrub_active;
  buffer_t scrub_buffer;
  buffer_state_e watched_state;
  logic [NUM_BANKS-1:0] scrub_passed;

  assign init = u_dut.u_table.init_q;
  assign init_addr = u_dut.u_table.init_addr_q;
  assign scrub_active = u_dut.u_table.scrub_active_q;
  assign scrub_buffer = u_dut.u_table.scrub_buffer_q;
  assign watched_state = u_dut.u_table.state_q[watched_buffer];

  // Banks that the running scrub has passed at the watched pair
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_passed
    assign scrub_passed[bank] = u_dut.u_table.scrub_bank_done_q[bank] ||
        (u_dut.u_table.scrub_count_q[bank] > watched_pair);
  end

  // A buffer is zero when it is allocated
  always_comb begin
    if (sample) begin
      allocated_zero_a :
      assert (!(u_dut.alloc_valid && (u_dut.alloc_buffer == watched_buffer)) || (&watched_zero));
    end
  end

  // Reuse of the watched buffer is reached
  logic watched_allocated_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_allocated_q <= 1'b0;
    end else if (u_dut.alloc_valid && (u_dut.alloc_buffer == watched_buffer)) begin
      watched_allocated_q <= 1'b1;
    end
  end

  always_comb begin
    if (sample) begin
      allocate_c : cover (u_dut.alloc_valid && (u_dut.alloc_buffer == watched_buffer));
      reuse_c : cover (u_dut.alloc_valid && (u_dut.alloc_buffer == watched_buffer) &&
          watched_allocated_q);
    end
  end

  // Induction invariants
  always_comb begin
    if (sample) begin
      init_quiet_a : assert (!init || (!u_dut.u_intake.in_valid_q && !scrub_active));
      init_zero_a : assert (!(init && (init_addr > watched_addr)) || (&watched_zero));
      free_zero_a : assert (init || (watched_state != BUFFER_FREE) || (&watched_zero));
      scrub_state_a : assert (!scrub_active || (u_dut.u_table.state_q[scrub_buffer] == BUFFER_SCRUB));
      scrub_zero_0_a : assert (!(scrub_active && (scrub_buffer == watched_buffer) &&
          scrub_passed[0]) || watched_zero[0]);
      scrub_zero_1_a : assert (!(scrub_active && (scrub_buffer == watched_buffer) &&
          scrub_passed[1]) || watched_zero[1]);
    end
  end

endmodule
