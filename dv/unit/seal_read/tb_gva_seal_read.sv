// Sealed-read verifier testbench

// The record model checks itself through this small scoreboard
package tb_seal_read_pkg;
  class gva_tb_scoreboard;
    int passed;
    int failed;

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $error("tb_gva_seal_read: %s", what);
      end
    endfunction
  endclass

  `include "gva_tb_gcm.svh"
endpackage

module tb_gva_seal_read;
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_read_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;
  import tb_seal_read_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RESPONSE_TIMEOUT = 64;
  localparam int RECORD_LINES = 16;
  localparam logic [13:0] KEYS_CONTEXT_BASE = 14'h2000;
  localparam logic [13:0] SEAL_CONTEXT_BASE = 14'h2800;

  logic                                      clk;
  logic                                      rst_n;
  longint unsigned                           cycle;

  // Read tracker side
  logic                                      npt_rd_record_valid;
  gva_rd_record_t                            npt_rd_record;
  logic                                      rd_npt_record_ready;
  logic                                      npt_rd_line_valid;
  gva_rd_line_t                              npt_rd_line;
  logic                                      rd_npt_line_ready;
  logic                                      rd_npt_result_valid;
  gva_rd_result_t                            rd_npt_result;
  logic                                      npt_rd_result_ready;
  logic                                      npt_rd_release_valid;
  tag_index_t                                npt_rd_release_tag;
  logic               [        NUM_TAGS-1:0] rd_npt_busy;
  logic                                      cpb_rd_keystream_read;
  logic               [KEYSTREAM_ADDR_W-1:0] cpb_rd_keystream_addr;
  logic               [          DATA_W-1:0] rd_cpb_keystream_data;
  logic                                      inbound_verify_waiting;

  // Keys
  logic                                      kmgr_keys_valid;
  logic                                      keys_kmgr_ready;
  gva_key_write_t                            kmgr_keys_write;
  logic                                      out_keys_lookup_valid;
  logic                                      keys_out_lookup_ready;
  gva_key_lookup_t                           out_keys_lookup;
  logic                                      keys_out_result_valid;
  gva_key_result_t                           keys_seal_result;
  logic                                      out_keys_record_done;
  context_t                                  out_keys_record_context;
  logic                                      out_keys_issue_busy;
  context_t                                  out_keys_issue_context;
  logic                                      inb_keys_lookup_valid;
  logic                                      keys_inb_lookup_ready;
  gva_key_lookup_t                           inb_keys_lookup;
  logic                                      keys_inb_result_valid;
  logic                                      inb_keys_release_valid;
  gva_slot_ref_t                             inb_keys_release;
  logic                                      rd_keys_lookup_valid;
  logic                                      keys_rd_lookup_ready;
  gva_key_lookup_t                           rd_keys_lookup;
  logic                                      keys_rd_result_valid;
  logic                                      rd_keys_release_valid;
  gva_slot_ref_t                             rd_keys_release;
  context_mask_t                             keys_seal_zeroize;
  logic                                      keys_aes_hold;

  // AES engine
  logic                                      seal_aes_out_valid;
  bit                                        aes_load;
  bit                                        lookup_load;
  logic                                      load_lookup_valid;
  logic                                      load_lookup_open;
  int                                        lookup_drain;
  gva_key_lookup_t                           load_lookup;
  int                                        aes_drain;
  logic                                      aes_out_ready;
  aes_req_t                                  seal_aes_out_req;
  logic                                      aes_seal_out_rsp_valid;
  aes_rsp_t                                  aes_seal_out_rsp;
  logic                                      seal_aes_in_valid;
  logic                                      aes_in_ready;
  aes_req_t                                  seal_aes_in_req;
  logic                                      aes_seal_in_rsp_valid;
  aes_rsp_t                                  aes_seal_in_rsp;
  logic                                      keys_aes_req_valid;
  logic                                      aes_keys_req_ready;
  aes_req_t                                  keys_aes_req;
  logic                                      aes_keys_rsp_valid;
  aes_rsp_t                                  aes_keys_rsp;
  logic                                      aes_keys_rd_valid;
  context_t                                  aes_keys_rd_context;
  logic                                      aes_keys_rd_slot;
  logic               [               255:0] keys_aes_rd_key;
  logic                                      keys_aes_rd_slot_valid;

  // GHASH engine; the testbench can load the outbound client itself
  logic                                      seal_ghash_out_valid;
  gva_ghash_out_blk_t                        seal_ghash_out_blk;
  gva_ghash_key_t                            seal_ghash_out_key;
  gva_ghash_word_t                           seal_ghash_out_ekj0;
  gva_ghash_word_t                           seal_ghash_out_restore;
  logic                                      ghash_out_blk_ready;
  logic                                      ghash_out_tag_valid;
  gva_ghash_word_t                           ghash_out_tag;
  logic                                      ghash_out_save_valid;
  gva_ghash_word_t                           ghash_out_save_state;
  logic                                      seal_ghash_inb_valid;
  gva_ghash_blk_t                            seal_ghash_inb_blk;
  logic                                      ghash_inb_blk_ready;
  gva_ghash_key_t                            seal_ghash_inb_key;
  gva_ghash_word_t                           seal_ghash_inb_ekj0;
  gva_ghash_word_t                           seal_ghash_inb_expected;
  logic                                      ghash_inb_result_valid;
  gva_ghash_result_t                         ghash_inb_result;
  logic                                      rd_ghash_blk_valid;
  gva_ghash_out_blk_t                        rd_ghash_blk;
  logic                                      ghash_rd_blk_ready;
  gva_ghash_key_t                            rd_ghash_key;
  gva_ghash_word_t                           rd_ghash_ekj0;
  gva_ghash_word_t                           rd_ghash_expected_tag;
  gva_ghash_word_t                           rd_ghash_restore_state;
  logic                                      ghash_rd_result_valid;
  gva_ghash_result_t                         ghash_rd_result;
  logic                                      ghash_rd_save_valid;
  gva_ghash_word_t                           ghash_rd_save_state;
  logic                                      load_valid;
  gva_ghash_out_blk_t                        load_blk;
  int                                        load_index;
  bit                                        outbound_load;

  // Registers and events
  logic                                      svc_sec_valid;
  gva_sec_req_t                              svc_sec_req;
  logic                                      keys_svc_rsp_valid;
  logic               [                31:0] keys_svc_rdata;
  logic                                      seal_svc_rsp_valid;
  logic               [                31:0] seal_svc_rdata;
  gva_sec_events_t                           keys_svc_sec_events;
  gva_sec_events_t                           seal_svc_sec_events;
  gva_events_t                               seal_enclave_svc_events;
  gva_error_log_t                            seal_enclave_svc_error;
  gva_events_t                               seal_host_svc_events;
  gva_error_log_t                            seal_host_svc_error;
  gva_beat_t                                 unused_beat             [2];
  gva_desc_t                                 unused_desc             [2];
  logic                                      unused_valid            [2];
  logic                                      unused_ready            [2];

  gva_aes_ctr u_aes (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .out_aes_req_valid     (aes_load || seal_aes_out_valid),
      .aes_out_req_ready     (aes_out_ready),
      .out_aes_req           (aes_load ? aes_req_t'('0) : seal_aes_out_req),
      .aes_out_rsp_valid     (aes_seal_out_rsp_valid),
      .aes_out_rsp           (aes_seal_out_rsp),
      .in_aes_req_valid      (seal_aes_in_valid),
      .aes_in_req_ready      (aes_in_ready),
      .in_aes_req            (seal_aes_in_req),
      .aes_in_rsp_valid      (aes_seal_in_rsp_valid),
      .aes_in_rsp            (aes_seal_in_rsp),
      .kld_aes_req_valid     (keys_aes_req_valid),
      .aes_kld_req_ready     (aes_keys_req_ready),
      .kld_aes_req           (keys_aes_req),
      .aes_kld_rsp_valid     (aes_keys_rsp_valid),
      .aes_kld_rsp           (aes_keys_rsp),
      .aes_keys_rd_valid     (aes_keys_rd_valid),
      .aes_keys_rd_context   (aes_keys_rd_context),
      .aes_keys_rd_slot      (aes_keys_rd_slot),
      .keys_aes_rd_key       (keys_aes_rd_key),
      .keys_aes_rd_slot_valid(keys_aes_rd_slot_valid),
      .keys_aes_hold         (keys_aes_hold)
  );

  gva_ghash u_ghash (
      .clk(clk),
      .rst_n(rst_n),
      .out_ghash_blk_valid(outbound_load ? load_valid : seal_ghash_out_valid),
      .out_ghash_blk(outbound_load ? load_blk : seal_ghash_out_blk),
      .ghash_out_blk_ready(ghash_out_blk_ready),
      .out_ghash_key(outbound_load ? '{h_squared: 128'h5, h: 128'h3} : seal_ghash_out_key),
      .out_ghash_ekj0(outbound_load ? '0 : seal_ghash_out_ekj0),
      .out_ghash_restore_state(outbound_load ? '0 : seal_ghash_out_restore),
      .ghash_out_tag_valid(ghash_out_tag_valid),
      .ghash_out_tag(ghash_out_tag),
      .ghash_out_save_valid(ghash_out_save_valid),
      .ghash_out_save_state(ghash_out_save_state),
      .inb_ghash_blk_valid(seal_ghash_inb_valid),
      .inb_ghash_blk(seal_ghash_inb_blk),
      .ghash_inb_blk_ready(ghash_inb_blk_ready),
      .inb_ghash_key(seal_ghash_inb_key),
      .inb_ghash_ekj0(seal_ghash_inb_ekj0),
      .inb_ghash_expected_tag(seal_ghash_inb_expected),
      .ghash_inb_result_valid(ghash_inb_result_valid),
      .ghash_inb_result(ghash_inb_result),
      .rd_ghash_blk_valid(rd_ghash_blk_valid),
      .rd_ghash_blk(rd_ghash_blk),
      .ghash_rd_blk_ready(ghash_rd_blk_ready),
      .rd_ghash_key(rd_ghash_key),
      .rd_ghash_ekj0(rd_ghash_ekj0),
      .rd_ghash_expected_tag(rd_ghash_expected_tag),
      .rd_ghash_restore_state(rd_ghash_restore_state),
      .ghash_rd_result_valid(ghash_rd_result_valid),
      .ghash_rd_result(ghash_rd_result),
      .ghash_rd_save_valid(ghash_rd_save_valid),
      .ghash_rd_save_state(ghash_rd_save_state)
  );

  gva_keys u_keys (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .kmgr_keys_valid        (kmgr_keys_valid),
      .keys_kmgr_ready        (keys_kmgr_ready),
      .kmgr_keys_write        (kmgr_keys_write),
      .enclave_link_up        (enclave_link_up),
      .tick_us                (1'b0),
      .aes_keys_rd_valid      (aes_keys_rd_valid),
      .aes_keys_rd_context    (aes_keys_rd_context),
      .aes_keys_rd_slot       (aes_keys_rd_slot),
      .keys_aes_rd_key        (keys_aes_rd_key),
      .keys_aes_rd_slot_valid (keys_aes_rd_slot_valid),
      .keys_aes_req_valid     (keys_aes_req_valid),
      .aes_keys_req_ready     (aes_keys_req_ready),
      .keys_aes_req           (keys_aes_req),
      .aes_keys_rsp_valid     (aes_keys_rsp_valid),
      .aes_keys_rsp           (aes_keys_rsp),
      .keys_aes_hold          (keys_aes_hold),
      .out_keys_lookup_valid  (load_lookup_valid || out_keys_lookup_valid),
      .keys_out_lookup_ready  (keys_out_lookup_ready),
      .out_keys_lookup        (load_lookup_valid ? load_lookup : out_keys_lookup),
      .keys_out_result_valid  (keys_out_result_valid),
      .inb_keys_lookup_valid  (inb_keys_lookup_valid),
      .keys_inb_lookup_ready  (keys_inb_lookup_ready),
      .inb_keys_lookup        (inb_keys_lookup),
      .keys_inb_result_valid  (keys_inb_result_valid),
      .rd_keys_lookup_valid   (rd_keys_lookup_valid),
      .keys_rd_lookup_ready   (keys_rd_lookup_ready),
      .rd_keys_lookup         (rd_keys_lookup),
      .keys_rd_result_valid   (keys_rd_result_valid),
      .keys_seal_result       (keys_seal_result),
      .out_keys_record_done   (out_keys_record_done),
      .out_keys_record_context(out_keys_record_context),
      .out_keys_issue_busy    (out_keys_issue_busy),
      .out_keys_issue_context (out_keys_issue_context),
      .inb_keys_release_valid (inb_keys_release_valid),
      .inb_keys_release       (inb_keys_release),
      .rd_keys_release_valid  (rd_keys_release_valid),
      .rd_keys_release        (rd_keys_release),
      .keys_seal_zeroize      (keys_seal_zeroize),
      .svc_sec_valid          (svc_sec_valid),
      .svc_sec_req            (svc_sec_req),
      .keys_svc_rsp_valid     (keys_svc_rsp_valid),
      .keys_svc_rdata         (keys_svc_rdata),
      .keys_svc_sec_events    (keys_svc_sec_events)
  );

  gva_seal u_seal (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rxp_enclave_seal_valid (1'b0),
      .rxp_enclave_seal_beat  ('0),
      .rxp_enclave_seal_desc  ('0),
      .seal_rxp_enclave_ready (unused_ready[0]),
      .seal_host_txo_valid    (unused_valid[0]),
      .seal_host_txo_beat     (unused_beat[0]),
      .seal_host_txo_desc     (unused_desc[0]),
      .txo_host_seal_ready    (1'b1),
      .rxp_host_seal_valid    (1'b0),
      .rxp_host_seal_beat     ('0),
      .rxp_host_seal_desc     ('0),
      .seal_rxp_host_ready    (unused_ready[1]),
      .seal_enclave_txo_valid (unused_valid[1]),
      .seal_enclave_txo_beat  (unused_beat[1]),
      .seal_enclave_txo_desc  (unused_desc[1]),
      .txo_enclave_seal_ready (1'b1),
      .npt_rd_record_valid    (npt_rd_record_valid),
      .npt_rd_record          (npt_rd_record),
      .rd_npt_record_ready    (rd_npt_record_ready),
      .npt_rd_line_valid      (npt_rd_line_valid),
      .npt_rd_line            (npt_rd_line),
      .rd_npt_line_ready      (rd_npt_line_ready),
      .rd_npt_result_valid    (rd_npt_result_valid),
      .rd_npt_result          (rd_npt_result),
      .npt_rd_result_ready    (npt_rd_result_ready),
      .npt_rd_release_valid   (npt_rd_release_valid),
      .npt_rd_release_tag     (npt_rd_release_tag),
      .rd_npt_busy            (rd_npt_busy),
      .cpb_rd_keystream_read  (cpb_rd_keystream_read),
      .cpb_rd_keystream_addr  (cpb_rd_keystream_addr),
      .rd_cpb_keystream_data  (rd_cpb_keystream_data),
      .sea_npt_verify_waiting (inbound_verify_waiting),
      .metadata_base          ('0),
      .metadata_size_log2     (WINDOW_LOG2_W'(12)),
      .host_link_up           (1'b1),
      .tick_us                (1'b0),
      .out_keys_lookup_valid  (out_keys_lookup_valid),
      .keys_out_lookup_ready  (keys_out_lookup_ready && !lookup_load),
      .out_keys_lookup        (out_keys_lookup),
      .keys_out_result_valid  (keys_out_result_valid && lookup_drain == 0),
      .keys_out_result        (keys_seal_result),
      .out_keys_record_done   (out_keys_record_done),
      .out_keys_record_context(out_keys_record_context),
      .out_keys_issue_busy    (out_keys_issue_busy),
      .out_keys_issue_context (out_keys_issue_context),
      .inb_keys_lookup_valid  (inb_keys_lookup_valid),
      .keys_inb_lookup_ready  (keys_inb_lookup_ready),
      .inb_keys_lookup        (inb_keys_lookup),
      .keys_inb_result_valid  (keys_inb_result_valid),
      .keys_inb_result        (keys_seal_result),
      .inb_keys_release_valid (inb_keys_release_valid),
      .inb_keys_release       (inb_keys_release),
      .rd_keys_lookup_valid   (rd_keys_lookup_valid),
      .keys_rd_lookup_ready   (keys_rd_lookup_ready),
      .rd_keys_lookup         (rd_keys_lookup),
      .keys_rd_result_valid   (keys_rd_result_valid),
      .keys_rd_result         (keys_seal_result),
      .rd_keys_release_valid  (rd_keys_release_valid),
      .rd_keys_release        (rd_keys_release),
      .keys_seal_zeroize      (keys_seal_zeroize),
      .out_aes_req_valid      (seal_aes_out_valid),
      .aes_out_req_ready      (aes_out_ready && !aes_load),
      .out_aes_req            (seal_aes_out_req),
      .aes_out_rsp_valid      (aes_seal_out_rsp_valid && aes_drain == 0),
      .aes_out_rsp            (aes_seal_out_rsp),
      .in_aes_req_valid       (seal_aes_in_valid),
      .aes_in_req_ready       (aes_in_ready),
      .in_aes_req             (seal_aes_in_req),
      .aes_in_rsp_valid       (aes_seal_in_rsp_valid),
      .aes_in_rsp             (aes_seal_in_rsp),
      .out_ghash_blk_valid    (seal_ghash_out_valid),
      .out_ghash_blk          (seal_ghash_out_blk),
      .ghash_out_blk_ready    (ghash_out_blk_ready && !outbound_load),
      .out_ghash_key          (seal_ghash_out_key),
      .out_ghash_ekj0         (seal_ghash_out_ekj0),
      .out_ghash_restore_state(seal_ghash_out_restore),
      .ghash_out_tag_valid    (ghash_out_tag_valid && !outbound_load),
      .ghash_out_tag          (ghash_out_tag),
      .ghash_out_save_valid   (ghash_out_save_valid && !outbound_load),
      .ghash_out_save_state   (ghash_out_save_state),
      .inb_ghash_blk_valid    (seal_ghash_inb_valid),
      .inb_ghash_blk          (seal_ghash_inb_blk),
      .ghash_inb_blk_ready    (ghash_inb_blk_ready),
      .inb_ghash_key          (seal_ghash_inb_key),
      .inb_ghash_ekj0         (seal_ghash_inb_ekj0),
      .inb_ghash_expected_tag (seal_ghash_inb_expected),
      .ghash_inb_result_valid (ghash_inb_result_valid),
      .ghash_inb_result       (ghash_inb_result),
      .rd_ghash_blk_valid     (rd_ghash_blk_valid),
      .rd_ghash_blk           (rd_ghash_blk),
      .ghash_rd_blk_ready     (ghash_rd_blk_ready),
      .rd_ghash_key           (rd_ghash_key),
      .rd_ghash_ekj0          (rd_ghash_ekj0),
      .rd_ghash_expected_tag  (rd_ghash_expected_tag),
      .rd_ghash_restore_state (rd_ghash_restore_state),
      .ghash_rd_result_valid  (ghash_rd_result_valid),
      .ghash_rd_result        (ghash_rd_result),
      .ghash_rd_save_valid    (ghash_rd_save_valid),
      .ghash_rd_save_state    (ghash_rd_save_state),
      .svc_sec_valid          (svc_sec_valid),
      .svc_sec_req            (svc_sec_req),
      .seal_svc_rsp_valid     (seal_svc_rsp_valid),
      .seal_svc_rdata         (seal_svc_rdata),
      .seal_svc_sec_events    (seal_svc_sec_events),
      .seal_enclave_svc_events(seal_enclave_svc_events),
      .seal_enclave_svc_error (seal_enclave_svc_error),
      .seal_host_svc_events   (seal_host_svc_events),
      .seal_host_svc_error    (seal_host_svc_error)
  );

  // Bookkeeping
  gva_tb_scoreboard board;
  int unsigned rng_state;
  int tests_passed;
  int tests_failed;
  int test_failures_before;

  // One sealed record as the host holds it
  typedef struct {
    int          context_id;
    logic [31:0] record_index;
    logic [63:0] counter;
    logic [31:0] epoch;
    logic [7:0]  ciphertext[256];
    logic [7:0]  metadata[32];
    logic [7:0]  stream[256];
    bit          expect_pass;
    bit          expect_drop;
    bit          abandon;
    int          tag;
  } record_t;

  // Keys and salts the testbench has loaded
  logic [255:0] context_key[NUM_CONTEXTS];
  logic [31:0] context_send_salt[NUM_CONTEXTS];

  // Traffic state
  gva_rd_line_t meta_queue[$];
  gva_rd_line_t data_queue[NUM_TAGS][$];
  int result_count[NUM_TAGS];
  bit result_pass[NUM_TAGS];
  longint unsigned result_cycle[NUM_TAGS];
  longint unsigned last_line_cycle[NUM_TAGS];
  bit started[NUM_TAGS];
  bit released[NUM_TAGS];
  int release_queue[$];
  int last_released;
  int result_ready_percent;
  int line_gap_percent;
  int tag_fail_events;
  int sealed_drop_events;
  int line_stall_cycles;
  int length_blocks;
  int last_line_ends;
  int saved_lines;
  int lines_waiting;
  int lines_waiting_peak;
  logic enclave_link_up;
  int header_every;
  int lines_since_header;
  int result_stall_cycles;
  bit strict_interleave;
  int outbound_grants;
  int verify_waiting_cycles;
  int next_pick;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  function automatic void check(bit ok, string what);
    board.check(ok, what);
  endfunction

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_gva_seal_read: watchdog expired");
  end

  // Count the side-E events of the verifier
  always @(posedge clk) begin
    if (rst_n) begin
      if (seal_enclave_svc_events[EVENT_TAG_FAIL]) tag_fail_events++;
      if (seal_enclave_svc_events[EVENT_SEALED_DROP]) sealed_drop_events++;
      if (npt_rd_line_valid && !rd_npt_line_ready) line_stall_cycles++;
      if (rd_ghash_blk_valid && ghash_rd_blk_ready && rd_ghash_blk.last) begin
        if (rd_ghash_blk.data == GCM_LENGTH_BLOCK) length_blocks++;
        else last_line_ends++;
      end
      // A fresh block (AAD or L times H) is the only one sent with first and without resume
      if (rd_ghash_blk_valid && ghash_rd_blk_ready && rd_ghash_blk.pause &&
          !(rd_ghash_blk.first && !rd_ghash_blk.resume)) begin
        saved_lines++;
      end
      // Data lines taken and not yet hashed, the line in the load stage included
      if (npt_rd_line_valid && rd_npt_line_ready && npt_rd_line.kind == READ_DATA) lines_waiting++;
      if (rd_ghash_blk_valid && ghash_rd_blk_ready && !(rd_ghash_blk.first && !rd_ghash_blk.resume)
          ) begin
        lines_waiting--;
      end
      if (lines_waiting > lines_waiting_peak) lines_waiting_peak = lines_waiting;
      if (rd_npt_result_valid && !npt_rd_result_ready) result_stall_cycles++;
      if (outbound_load && ghash_out_blk_ready) outbound_grants++;
      if (inbound_verify_waiting !== 1'b0) verify_waiting_cycles++;
    end
  end

  // Register access
  task automatic register_access(input bit write, input logic [13:0] offset,
                                 input logic [31:0] data, output logic [31:0] read_data);
    bit answered;
    @(negedge clk);
    svc_sec_valid = 1'b1;
    svc_sec_req   = '{write: write, dw_addr: offset[13:2], byte_enable: 4'hF, data: data};
    @(negedge clk);
    svc_sec_valid = 1'b0;
    answered = 1'b0;
    read_data = '0;
    for (int waited = 0; waited < RESPONSE_TIMEOUT; waited++) begin
      @(posedge clk);
      if (keys_svc_rsp_valid || seal_svc_rsp_valid) begin
        answered  = 1'b1;
        read_data = keys_svc_rsp_valid ? keys_svc_rdata : seal_svc_rdata;
        break;
      end
    end
    check(answered, $sformatf("register 0x%04x answered", offset));
  endtask

  task automatic register_write(input logic [13:0] offset, input logic [31:0] data);
    logic [31:0] unused;
    register_access(1'b1, offset, data, unused);
  endtask

  task automatic register_read(input logic [13:0] offset, output logic [31:0] data);
    register_access(1'b0, offset, '0, data);
  endtask

  function automatic logic [13:0] keys_register(int context_id, logic [5:0] register);
    return KEYS_CONTEXT_BASE + 14'(context_id * SEC_CONTEXT_STRIDE) + 14'(register);
  endfunction

  function automatic logic [13:0] seal_register(int context_id, logic [5:0] register);
    return SEAL_CONTEXT_BASE + 14'(context_id * SEC_CONTEXT_STRIDE) + 14'(register);
  endfunction

  // Key port
  task automatic key_transfer(input int context_id, input logic slot, input logic zeroize,
                              input logic [255:0] key);
    @(negedge clk);
    kmgr_keys_valid = 1'b1;
    kmgr_keys_write = '{
        context_id: context_t'(context_id),
        slot: slot,
        zeroize: zeroize,
        key: key
    };
    do @(posedge clk); while (!keys_kmgr_ready);
    @(negedge clk);
    kmgr_keys_valid = 1'b0;
  endtask

  task automatic load_key(input int context_id);
    logic [31:0] status;
    context_key[context_id] = {
      rand32(), rand32(), rand32(), rand32(), rand32(), rand32(), rand32(), rand32()
    };
    context_send_salt[context_id] = rand32();
    register_write(keys_register(context_id, CTX_SALT_SEND), context_send_salt[context_id]);
    register_write(keys_register(context_id, CTX_SALT_RECEIVE), ~context_send_salt[context_id]);
    key_transfer(context_id, 1'b0, 1'b0, context_key[context_id]);
    for (int waited = 0; waited < 40; waited++) begin
      register_read(keys_register(context_id, CTX_KEY_STATUS), status);
      if (status[0]) break;
    end
    check(status[0], $sformatf("key of context %0d loaded", context_id));
  endtask

  task automatic zeroize_context(input int context_id);
    key_transfer(context_id, 1'b0, 1'b1, '0);
  endtask

  // Seal a record under a context's key and send salt
  function automatic void make_record(output record_t record, input int context_id,
                                      input logic [31:0] record_index, input logic [31:0] epoch);
    make_record_with_key(record, context_id, record_index, epoch, context_key[context_id]);
  endfunction

  function automatic void make_record_with_key(
      output record_t record, input int context_id, input logic [31:0] record_index,
      input logic [31:0] epoch, input logic [255:0] record_key);
    logic [  7:0] plaintext[256];
    logic [127:0] tag;
    record.context_id = context_id;
    record.record_index = record_index;
    record.counter = {rand32(), rand32()};
    record.epoch = epoch;
    for (int i = 0; i < 256; i++) plaintext[i] = 8'(rand32());
    gcm_seal_record(record_key, context_send_salt[context_id], record.counter, 64'(record_index),
                    4'(context_id), epoch, plaintext, record.ciphertext, tag);
    gcm_metadata(record.counter, epoch, tag, record.metadata);
    gcm_keystream(record_key, context_send_salt[context_id], record.counter, record.stream);
    record.expect_pass = 1'b1;
    record.expect_drop = 1'b0;
    record.abandon = 1'b0;
    record.tag = -1;
  endfunction

  function automatic logic [DATA_W-1:0] bytes_to_line(logic [7:0] bytes[], int first);
    logic [DATA_W-1:0] line;
    for (int i = 0; i < DATA_BYTES; i++) line[8*i+:8] = bytes[first+i];
    return line;
  endfunction

  // Line port: metadata first, then data lines of random tags in line order
  task automatic run_line_driver();
    int candidates[$];
    int pick;
    gva_rd_line_t line;
    forever begin
      @(negedge clk);
      npt_rd_line_valid = 1'b0;
      npt_rd_line = '{
          kind: read_kind_e'(rand32() % 3),
          tag: 5'(rand32()),
          meta_slot: 2'(rand32()),
          line: 4'(rand32()),
          data: {4{rand32()}}
      };
      candidates.delete();
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (data_queue[tag].size() != 0) candidates.push_back(tag);
      end
      if (meta_queue.size() != 0) begin
        line = meta_queue.pop_front();
      end else if (rand_range(0, 99) < line_gap_percent) begin
        continue;
      end else if (header_every != 0 && lines_since_header == header_every) begin
        lines_since_header = 0;
        continue;
      end else if (candidates.size() != 0) begin
        pick = candidates[rand_range(0, candidates.size()-1)];
        // Rotate over the tags, so that every line switches record
        if (strict_interleave) begin
          pick = candidates[0];
          foreach (candidates[i]) begin
            if (candidates[i] > next_pick) begin
              pick = candidates[i];
              break;
            end
          end
          next_pick = pick;
        end
        line = data_queue[pick].pop_front();
      end else begin
        continue;
      end
      if (line.kind == READ_DATA) lines_since_header++;
      npt_rd_line_valid = 1'b1;
      npt_rd_line = line;
      do @(posedge clk); while (!rd_npt_line_ready);
      if (line.kind == READ_DATA && line.line == 4'(RECORD_LINES - 1)) begin
        last_line_cycle[line.tag] = cycle;
      end
    end
  endtask

  // Result port with random back-pressure
  task automatic run_result_taker();
    forever begin
      @(negedge clk);
      npt_rd_result_ready = rand_range(0, 99) < result_ready_percent;
      @(posedge clk);
      if (rst_n && rd_npt_result_valid && npt_rd_result_ready) begin
        result_count[rd_npt_result.tag]++;
        result_pass[rd_npt_result.tag]  = rd_npt_result.pass;
        result_cycle[rd_npt_result.tag] = cycle;
      end
    end
  endtask

  // Release port
  task automatic run_releaser();
    forever begin
      @(negedge clk);
      npt_rd_release_valid = 1'b0;
      npt_rd_release_tag   = 5'(rand32());
      if (release_queue.size() != 0) begin
        npt_rd_release_valid = 1'b1;
        npt_rd_release_tag = tag_index_t'(release_queue.pop_front());
        released[npt_rd_release_tag] = 1'b1;
        last_released = npt_rd_release_tag;
      end
    end
  endtask

  // Busy must hold from the record start until the release
  always @(negedge clk) begin
    if (rst_n) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (started[tag] && !released[tag] && !rd_npt_busy[tag]) begin
          check(1'b0, $sformatf("busy of tag %0d dropped before its release", tag));
        end
      end
    end
  end

  // Keystream read port, as the completion buffer uses it
  task automatic check_keystream(input record_t record);
    bit ok = 1'b1;
    for (int line = 0; line < RECORD_LINES; line++) begin
      @(negedge clk);
      cpb_rd_keystream_read = 1'b1;
      cpb_rd_keystream_addr = {tag_index_t'(record.tag), 4'(line)};
      @(negedge clk);
      cpb_rd_keystream_read = 1'b0;
      cpb_rd_keystream_addr = '0;
      if (rd_cpb_keystream_data !== bytes_to_line(record.stream, 16 * line)) ok = 1'b0;
      @(negedge clk);
      if (rd_cpb_keystream_data !== bytes_to_line(record.stream, 16 * line)) ok = 1'b0;
    end
    check(ok, $sformatf("keystream of tag %0d matches the model", record.tag));
  endtask

  // Free tag, never one still busy
  task automatic take_tag(output int tag, input bit used[NUM_TAGS]);
    int candidates[$];
    forever begin
      candidates.delete();
      for (int t = 0; t < NUM_TAGS; t++) if (!used[t] && !rd_npt_busy[t]) candidates.push_back(t);
      if (candidates.size() != 0) break;
      @(posedge clk);
    end
    tag = candidates[rand_range(0, candidates.size()-1)];

    // Take the tag released last again when it is free, as a tracker may
    if (last_released >= 0 && !used[last_released] && !rd_npt_busy[last_released] && rand_range(
            0, 1
        ) == 0) begin
      tag = last_released;
    end
  endtask

  // Run records as groups of one metadata slot each and check every outcome
  task automatic run_records(ref record_t records[$], input int group_size, input bit check_stream);
    bit used[NUM_TAGS];
    int meta_slot;
    int first;
    int count;
    int waited;
    for (int t = 0; t < NUM_TAGS; t++) used[t] = 1'b0;
    meta_slot = rand_range(0, META_SLOTS - 1);
    first = 0;
    while (first < records.size()) begin
      count = records.size() - first < group_size ? records.size() - first : group_size;

      // Metadata of the group, two lines per record
      for (int position = 0; position < count; position++) begin
        for (int half = 0; half < 2; half++) begin
          meta_queue.push_back('{kind: READ_META, tag: 5'(rand32()), meta_slot: 2'(meta_slot),
                               line: 4'(2 * position + half),
                               data: bytes_to_line(records[first+position].metadata, 16 * half)});
        end
      end
      while (meta_queue.size() != 0 || npt_rd_line_valid && npt_rd_line.kind == READ_META) begin
        @(posedge clk);
      end

      // Record starts, each followed by its data lines
      for (int position = 0; position < count; position++) begin
        int tag;
        take_tag(tag, used);
        used[tag] = 1'b1;
        records[first+position].tag = tag;
        result_count[tag] = 0;
        released[tag] = 1'b0;
        @(negedge clk);
        npt_rd_record_valid = 1'b1;
        npt_rd_record = '{
            tag: tag_index_t'(tag),
            meta_slot: 2'(meta_slot),
            position: 3'(position),
            context_id: context_t'(records[first+position].context_id),
            record_index: records[first+position].record_index
        };
        do @(posedge clk); while (!rd_npt_record_ready);
        started[tag] = 1'b1;
        @(negedge clk);
        npt_rd_record_valid = 1'b0;
        npt_rd_record = '{
            tag: 5'(rand32()),
            meta_slot: 2'(rand32()),
            position: 3'(rand32()),
            context_id: 4'(rand32()),
            record_index: rand32()
        };
        if (records[first+position].abandon) begin
          release_queue.push_back(tag);
        end else begin
          for (int line = 0; line < RECORD_LINES; line++) begin
            data_queue[tag].push_back(
                '{kind: READ_DATA, tag: tag_index_t'(tag), meta_slot: 2'(rand32()),
                line: 4'(line), data: bytes_to_line(records[first+position].ciphertext, 16 * line)
                });
          end
        end
      end
      // The tracker may give the slot to another group once every record start is taken
      for (int line = 0; line < 16; line++) begin
        meta_queue.push_back('{kind: READ_META, tag: 5'(rand32()), meta_slot: 2'(meta_slot),
                             line: 4'(line), data: {4{rand32()}}});
      end
      first += count;
      meta_slot = (meta_slot + 1) % META_SLOTS;
    end

    // Wait for every outcome, check it and release the tag
    foreach (records[index]) begin
      int tag = records[index].tag;
      if (records[index].abandon) continue;
      waited = 0;
      while (result_count[tag] == 0 && waited < 3000) begin
        @(posedge clk);
        waited++;
      end
      check(result_count[tag] == 1, $sformatf("record %0d on tag %0d has one result", index, tag));
      check(result_pass[tag] == records[index].expect_pass, $sformatf(
            "record %0d on tag %0d: pass %0d, expected %0d",
            index,
            tag,
            result_pass[tag],
            records[index].expect_pass
            ));
      if (records[index].expect_pass && check_stream) check_keystream(records[index]);
      release_queue.push_back(tag);
    end

    // Every tag goes idle after its release, and no second result comes
    waited = 0;
    while (rd_npt_busy != '0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(rd_npt_busy == '0, $sformatf("every tag idle after release (busy %08x)", rd_npt_busy));
    foreach (records[index]) begin
      started[records[index].tag] = 1'b0;
      if (!records[index].abandon) begin
        check(result_count[records[index].tag] == 1, $sformatf(
              "record %0d has exactly one result", index));
      end else begin
        check(result_count[records[index].tag] == 0, $sformatf(
              "abandoned record %0d has no result", index));
      end
    end
  endtask

  task automatic expect_holds(input int context_id, input int count, input string what);
    logic [31:0] holds;
    register_read(keys_register(context_id, CTX_HOLDS), holds);
    check(holds[5:0] + holds[13:8] == 6'(count), $sformatf(
          "%s: CTX_HOLDS of context %0d reads %08x, expected %0d in all",
          what,
          context_id,
          holds,
          count
          ));
  endtask

  task automatic start_test(string name);
    $display("[%0t] tb_gva_seal_read: test %s", $time, name);
    test_failures_before = board.failed;
  endtask

  task automatic end_test(string name);
    if (board.failed == test_failures_before) begin
      tests_passed++;
      $display("[%0t] tb_gva_seal_read: test %s passed", $time, name);
    end else begin
      tests_failed++;
      $display("[%0t] tb_gva_seal_read: test %s FAILED", $time, name);
    end
  endtask

  // Tests
  task automatic test_model();
    start_test("model");
    gcm_self_check();
    end_test("model");
  endtask

  task automatic test_single_pass();
    record_t records[$];
    record_t record;
    start_test("single_pass");
    make_record(record, 1, 32'h0000_0040, 0);
    records.push_back(record);
    run_records(records, 1, 1'b1);
    expect_holds(1, 0, "after one record");
    end_test("single_pass");
  endtask

  // Lines right behind the record starts, with the outbound direction taking half the AES engine
  task automatic test_early_lines();
    record_t records[$];
    record_t record;
    int length_before;
    start_test("early_lines");
    length_before = length_blocks;
    for (int i = 0; i < 6; i++) begin
      make_record(record, 1 + i % 2, 32'(700 + i), 0);
      records.push_back(record);
    end
    @(negedge clk);
    aes_load = 1'b1;
    run_records(records, 6, 1'b1);
    @(negedge clk);
    aes_load = 1'b0;
    check(length_blocks == length_before,
          "a last line that beats its keystream still ends the hash by itself");
    end_test("early_lines");
  endtask

  task automatic test_interleaved();
    record_t records[$];
    record_t record;
    start_test("interleaved");
    line_stall_cycles = 0;
    result_stall_cycles = 0;
    result_ready_percent = 60;
    line_gap_percent = 20;
    // The middle round sends lines back to back while the outbound client halves the hash rate,
    // and the last one runs beside outbound key lookups
    for (int round = 0; round < 3; round++) begin
      records.delete();
      for (int i = 0; i < 20; i++) begin
        make_record(record, 1 + i % 3, 32'(rand32()), 0);
        records.push_back(record);
      end
      @(negedge clk);
      outbound_load = round == 1;
      lookup_load = round == 2;
      line_gap_percent = round == 1 ? 0 : 20;
      run_records(records, rand_range(2, GROUP_RECORDS), 1'b1);
    end
    @(negedge clk);
    outbound_load = 1'b0;
    lookup_load   = 1'b0;
    for (int context_id = 1; context_id <= 3; context_id++)
      expect_holds(context_id, 0, "interleaved");
    result_ready_percent = 100;
    line_gap_percent = 0;
    $display("tb_gva_seal_read: %0d line cycles held back, %0d result cycles held back",
             line_stall_cycles, result_stall_cycles);
    check(line_stall_cycles > 0 && result_stall_cycles > 0,
          "lines and results were held back at least once");
    end_test("interleaved");
  endtask

  task automatic test_failures();
    record_t records[$];
    record_t record;
    logic [31:0] count;
    int fails_before;
    start_test("failures");
    fails_before = tag_fail_events;

    // Forged tag, forged data, wrong epoch, no key
    make_record(record, 2, 32'h100, 0);
    record.metadata[16+rand_range(0, 15)] ^= 8'h01 << rand_range(0, 7);
    record.expect_pass = 1'b0;
    records.push_back(record);
    make_record(record, 2, 32'h101, 0);
    record.ciphertext[rand_range(0, 255)] ^= 8'h80;
    record.expect_pass = 1'b0;
    records.push_back(record);
    make_record(record, 2, 32'h102, 3);
    record.expect_pass = 1'b0;
    records.push_back(record);
    make_record(record, 2, 32'h103, 0);
    records.push_back(record);
    make_record(record, 5, 32'h104, 0);
    record.expect_pass = 1'b0;
    records.push_back(record);
    run_records(records, 8, 1'b1);
    repeat (20) @(posedge clk);
    check(tag_fail_events - fails_before == 4, $sformatf(
          "TAG_FAIL counted %0d times, expected 4", tag_fail_events - fails_before));
    register_read(seal_register(2, CTX_TAG_FAIL_COUNT), count);
    check(count == 3, $sformatf("CTX_TAG_FAIL_COUNT of context 2 reads %0d, expected 3", count));
    register_read(seal_register(5, CTX_TAG_FAIL_COUNT), count);
    check(count == 1, $sformatf("CTX_TAG_FAIL_COUNT of context 5 reads %0d, expected 1", count));
    register_write(seal_register(2, CTX_TAG_FAIL_COUNT), 0);
    register_write(seal_register(5, CTX_TAG_FAIL_COUNT), 0);
    register_write(OFFSET_QUARANTINE_STATUS, 32'hFFFF);
    expect_holds(2, 0, "after failures");
    end_test("failures");
  endtask

  // A rollover: the previous epoch verifies with the previous slot during grace
  task automatic test_rollover();
    record_t records[$];
    record_t record;
    logic [255:0] old_key;
    logic [255:0] new_key;
    logic [31:0] value;
    logic [31:0] holds;
    start_test("rollover");
    old_key = context_key[4];
    new_key = {rand32(), rand32(), rand32(), rand32(), rand32(), rand32(), rand32(), rand32()};
    key_transfer(4, 1'b1, 1'b0, new_key);
    for (int waited = 0; waited < 40; waited++) begin
      register_read(keys_register(4, CTX_KEY_STATUS), value);
      if (value[1]) break;
    end
    register_write(keys_register(4, CTX_CONTROL), 1);
    register_read(keys_register(4, CTX_EPOCH), value);
    check(value == 1, $sformatf("epoch of context 4 after the rollover reads %0d", value));
    make_record_with_key(record, 4, 32'h800, 0, old_key);
    records.push_back(record);
    make_record_with_key(record, 4, 32'h801, 1, new_key);
    records.push_back(record);
    make_record_with_key(record, 4, 32'h802, 1, old_key);
    record.expect_pass = 1'b0;
    records.push_back(record);
    make_record_with_key(record, 4, 32'h803, 2, new_key);
    record.expect_pass = 1'b0;
    records.push_back(record);
    make_record_with_key(record, 4, 32'h804, 0, old_key);
    records.push_back(record);
    line_gap_percent = 100;
    fork
      run_records(records, 5, 1'b1);
      begin
        while (!started[records[4].tag]) @(posedge clk);
        repeat (20) @(posedge clk);
        register_read(keys_register(4, CTX_HOLDS), holds);
        // The record of epoch 1 under the old key holds its slot until its tag check
        check(holds[5:0] == 2 && holds[13:8] == 2, $sformatf(
              "CTX_HOLDS of context 4 reads %08x with two records open on each slot", holds));
        line_gap_percent = 0;
      end
    join
    expect_holds(4, 0, "after the rollover records");
    context_key[4] = new_key;
    register_write(seal_register(4, CTX_TAG_FAIL_COUNT), 0);
    register_write(OFFSET_QUARANTINE_STATUS, 32'hFFFF);
    end_test("rollover");
  endtask

  // Zeroize while the record's lines are still coming
  task automatic test_zeroize();
    record_t records[$];
    record_t record;
    start_test("zeroize");
    make_record(record, 6, 32'h200, 0);
    record.expect_pass = 1'b0;
    records.push_back(record);
    line_gap_percent = 90;
    fork
      run_records(records, 1, 1'b0);
      begin
        while (!started[records[0].tag] || data_queue[records[0].tag].size() > 8) @(posedge clk);
        zeroize_context(6);
      end
    join
    line_gap_percent = 0;
    expect_holds(6, 0, "after zeroize");
    load_key(6);
    end_test("zeroize");
  endtask

  // Quarantine after two failures; the next good record is dropped
  task automatic test_quarantine();
    record_t records[$];
    record_t record;
    logic [31:0] value;
    int drops_before;
    start_test("quarantine");
    register_write(OFFSET_QUARANTINE_THRESHOLD, 2);
    for (int i = 0; i < 2; i++) begin
      make_record(record, 3, 32'(300 + i), 0);
      record.metadata[20] ^= 8'h10;
      record.expect_pass = 1'b0;
      records.push_back(record);
    end
    run_records(records, 2, 1'b0);
    repeat (10) @(posedge clk);
    register_read(OFFSET_QUARANTINE_STATUS, value);
    check(value[3], $sformatf("context 3 quarantined (status %04x)", value));
    drops_before = sealed_drop_events;
    records.delete();
    make_record(record, 3, 32'h310, 0);
    record.expect_pass = 1'b0;
    records.push_back(record);
    run_records(records, 1, 1'b0);
    repeat (10) @(posedge clk);
    check(sealed_drop_events - drops_before == 1, "SEALED_DROP counted once for quarantine");
    register_read(seal_register(3, CTX_DROP_COUNT), value);
    check(value == 1, $sformatf("CTX_DROP_COUNT of context 3 reads %0d, expected 1", value));
    register_write(OFFSET_QUARANTINE_STATUS, 32'h0008);
    register_write(OFFSET_QUARANTINE_THRESHOLD, 16);
    records.delete();
    make_record(record, 3, 32'h311, 0);
    records.push_back(record);
    run_records(records, 1, 1'b1);
    end_test("quarantine");
  endtask

  // Release right after the record start, with the lookup and AES still in flight
  task automatic test_abandon();
    record_t records[$];
    record_t record;
    start_test("abandon");
    for (int i = 0; i < 6; i++) begin
      make_record(record, 1, 32'(400 + i), 0);
      record.abandon = i % 2 == 0;
      records.push_back(record);
    end
    run_records(records, 6, 1'b1);
    expect_holds(1, 0, "after abandon");
    end_test("abandon");
  endtask

  // Hold count while a record waits for its lines
  task automatic test_holds();
    record_t records[$];
    record_t record;
    start_test("holds");
    make_record(record, 4, 32'h500, 0);
    records.push_back(record);
    line_gap_percent = 100;
    fork
      run_records(records, 1, 1'b0);
      begin
        while (!started[records[0].tag]) @(posedge clk);
        repeat (40) @(posedge clk);
        expect_holds(4, 1, "while the record waits for its lines");
        line_gap_percent = 0;
      end
    join
    expect_holds(4, 0, "after the record");
    end_test("holds");
  endtask

  // Last data line to result, with the outbound client idle and then busy
  task automatic measure_latency(input int lines_per_header, output int latency[2]);
    record_t records[$];
    record_t record;
    header_every = lines_per_header;
    lines_since_header = 0;
    for (int busy = 0; busy < 2; busy++) begin
      @(negedge clk);
      outbound_load = busy == 1;
      records.delete();
      make_record(record, 1, 32'(600 + busy), 0);
      records.push_back(record);
      line_gap_percent = 100;
      fork
        run_records(records, 1, 1'b0);
        begin
          while (!started[records[0].tag]) @(posedge clk);
          repeat (80) @(posedge clk);
          line_gap_percent = 0;
        end
      join
      latency[busy] = int'(result_cycle[records[0].tag] - last_line_cycle[records[0].tag]);
    end
    @(negedge clk);
    outbound_load = 1'b0;
    header_every  = 0;
  endtask

  // Lines back to back, as from one completion of the whole record
  task automatic test_latency();
    int latency[2];
    start_test("latency");
    measure_latency(0, latency);
    $display(
        "tb_gva_seal_read: lines back to back: last data line to result %0d cycles idle, %0d busy",
        latency[0], latency[1]);
    check(latency[0] <= 20, $sformatf("latency %0d cycles with the outbound client idle", latency[0]
          ));
    check(latency[1] <= 24, $sformatf("latency %0d cycles with the outbound client busy", latency[1]
          ));
    end_test("latency");
  endtask

  // Lines of 64-byte completions, a header cycle before every four lines
  task automatic test_latency_split();
    int latency[2];
    start_test("latency_split");
    measure_latency(4, latency);
    $display(
        "tb_gva_seal_read: 64-byte completions: last data line to result %0d cycles idle, %0d busy",
        latency[0], latency[1]);
    check(latency[0] <= 20, $sformatf("latency %0d cycles with the outbound client idle", latency[0]
          ));
    check(latency[1] <= 24, $sformatf("latency %0d cycles with the outbound client busy", latency[1]
          ));
    end_test("latency_split");
  endtask

  // Records interleaved line by line under full outbound load, so that the verifier gets every
  // other GHASH slot and half of the AES engine and every block switches record
  task automatic test_outbound_load();
    record_t records[$];
    record_t record;
    int grants_before;
    int cycles_before;
    start_test("outbound_load");
    for (int i = 0; i < 12; i++) begin
      make_record(record, 1 + i % 3, 32'(900 + i), 0);
      if (i % 4 == 3) begin
        record.ciphertext[16*rand_range(0, 15)+rand_range(0, 15)] ^= 8'h04;
        record.expect_pass = 1'b0;
      end
      records.push_back(record);
    end
    @(negedge clk);
    outbound_load = 1'b1;
    aes_load = 1'b1;
    strict_interleave = 1'b1;
    grants_before = outbound_grants;
    cycles_before = int'(cycle);
    run_records(records, 6, 1'b1);
    @(negedge clk);
    check(outbound_grants - grants_before >= (int'(cycle) - cycles_before) / 2 - 2, $sformatf(
          "outbound client granted %0d times in %0d cycles",
          outbound_grants - grants_before,
          int'(cycle) - cycles_before
          ));
    outbound_load = 1'b0;
    aes_load = 1'b0;
    strict_interleave = 1'b0;
    register_write(seal_register(3, CTX_TAG_FAIL_COUNT), 0);
    register_write(seal_register(1, CTX_TAG_FAIL_COUNT), 0);
    register_write(seal_register(2, CTX_TAG_FAIL_COUNT), 0);
    register_write(OFFSET_QUARANTINE_STATUS, 32'hFFFF);
    for (int context_id = 1; context_id <= 3; context_id++)
      expect_holds(context_id, 0, "outbound load");
    end_test("outbound_load");
  endtask

  // Save and restore across tags: four records take turns line by line, with gaps that let
  // some lines run on from the same record and others switch back right after a save
  task automatic test_switch();
    record_t records[$];
    record_t record;
    int contexts[4] = '{1, 2, 3, 6};
    start_test("switch");
    for (int round = 0; round < 4; round++) begin
      records.delete();
      for (int i = 0; i < 4; i++) begin
        make_record(record, contexts[(i+round)%4], 32'(1000 + 4 * round + i), 0);
        if (round == 3 && i == 1) begin
          record.ciphertext[rand_range(0, 255)] ^= 8'h20;
          record.expect_pass = 1'b0;
        end
        records.push_back(record);
      end
      @(negedge clk);
      strict_interleave = round != 1;
      line_gap_percent  = round == 2 ? 30 : 0;
      run_records(records, 4, 1'b1);
    end
    strict_interleave = 1'b0;
    line_gap_percent  = 0;
    register_write(seal_register(contexts[(1+3)%4], CTX_TAG_FAIL_COUNT), 0);
    register_write(OFFSET_QUARANTINE_STATUS, 32'hFFFF);
    end_test("switch");
  endtask

  // Line queue words at back-to-back lines: a record alone whose lines back up behind the
  // outbound client, so that the head and the line behind it are refilled from the register
  // file, then records whose lines switch tag and back in consecutive cycles
  task automatic test_queue_words();
    record_t records[$];
    record_t record;
    int saved_before;
    int contexts[4] = '{1, 2, 3, 6};
    start_test("queue_words");
    make_record(record, 3, 32'h1200, 0);
    records.push_back(record);
    @(negedge clk);
    outbound_load = 1'b1;
    saved_before = saved_lines;
    // Lines dropped by earlier tests were never hashed, and the queue is empty between tests
    lines_waiting = 0;
    lines_waiting_peak = 0;
    run_records(records, 1, 1'b1);
    $display("tb_gva_seal_read: one record: %0d lines saved, up to %0d lines waiting",
             saved_lines - saved_before, lines_waiting_peak);
    // With the next line always queued, only the line before the last is saved
    check(saved_lines - saved_before == 1, $sformatf(
          "one record with its lines queued saved %0d lines, expected 1", saved_lines - saved_before
          ));
    check(lines_waiting_peak >= 4, $sformatf(
          "up to %0d lines waited, expected three or more behind the load stage", lines_waiting_peak
          ));
    for (int round = 0; round < 4; round++) begin
      records.delete();
      for (int i = 0; i < 2 + round % 2; i++) begin
        make_record(record, contexts[(i+round)%4], 32'(32'h1210 + 4 * round + i), 0);
        if (round == 2 && i == 0) begin
          record.ciphertext[16*rand_range(0, 15)+rand_range(0, 15)] ^= 8'h10;
          record.expect_pass = 1'b0;
        end
        records.push_back(record);
      end
      @(negedge clk);
      outbound_load = round < 2;
      strict_interleave = round % 2 == 0;
      line_gap_percent = round == 3 ? 20 : 0;
      run_records(records, records.size(), 1'b1);
    end
    outbound_load = 1'b0;
    strict_interleave = 1'b0;
    line_gap_percent = 0;
    register_write(seal_register(contexts[2], CTX_TAG_FAIL_COUNT), 0);
    register_write(OFFSET_QUARANTINE_STATUS, 32'hFFFF);
    end_test("queue_words");
  endtask

  // Records released while their lines are being hashed, under outbound load so that their
  // blocks wait in the load stage, and their tags taken again as soon as they are free
  task automatic test_release_mid();
    record_t records[$];
    record_t record;
    bit used[NUM_TAGS];
    int tag;
    int meta_slot;
    int keep;
    start_test("release_mid");
    for (int t = 0; t < NUM_TAGS; t++) used[t] = 1'b0;
    @(negedge clk);
    outbound_load = 1'b1;
    for (int round = 0; round < 12; round++) begin
      make_record(record, 1 + round % 3, 32'(32'h1400 + round), 0);
      meta_slot = round % META_SLOTS;
      for (int half = 0; half < 2; half++) begin
        meta_queue.push_back('{kind: READ_META, tag: 5'(rand32()), meta_slot: 2'(meta_slot),
                             line: 4'(half), data: bytes_to_line(record.metadata, 16 * half)});
      end
      while (meta_queue.size() != 0 || npt_rd_line_valid && npt_rd_line.kind == READ_META) begin
        @(posedge clk);
      end
      take_tag(tag, used);
      result_count[tag] = 0;
      released[tag] = 1'b0;
      // The queue is empty here, and lines dropped earlier were never hashed
      lines_waiting = 0;
      @(negedge clk);
      npt_rd_record_valid = 1'b1;
      npt_rd_record = '{
          tag: tag_index_t'(tag),
          meta_slot: 2'(meta_slot),
          position: 3'(0),
          context_id: context_t'(record.context_id),
          record_index: record.record_index
      };
      do @(posedge clk); while (!rd_npt_record_ready);
      started[tag] = 1'b1;
      @(negedge clk);
      npt_rd_record_valid = 1'b0;
      for (int line = 0; line < RECORD_LINES; line++) begin
        data_queue[tag].push_back('{kind: READ_DATA, tag: tag_index_t'(tag),
                                  meta_slot: 2'(rand32()), line: 4'(line),
                                  data: bytes_to_line(record.ciphertext, 16 * line)});
      end

      // Release after a random number of lines, with later lines held back as a tracker does.
      // Every other record is released just after its last line sent went to the engine, so
      // that no line of it is queued and the block is still in flight.
      keep = rand_range(2, RECORD_LINES - 2);
      while (data_queue[tag].size() > RECORD_LINES - keep) @(posedge clk);
      if (round % 2 == 0) begin
        repeat (rand_range(0, 3)) @(posedge clk);
      end else begin
        @(negedge clk);
        data_queue[tag].delete();
        do
        @(posedge clk);
        while (!(rd_ghash_blk_valid && ghash_rd_blk_ready && lines_waiting <= 1));
      end
      @(negedge clk);
      data_queue[tag].delete();
      release_queue.push_back(tag);
      while (!released[tag]) @(posedge clk);
      started[tag] = 1'b0;
      check(result_count[tag] == 0, $sformatf("record released on tag %0d has no result", tag));

      // A whole record next, which takes the released tag again once it is free
      records.delete();
      make_record(record, 1 + (round + 1) % 3, 32'(32'h1480 + round), 0);
      records.push_back(record);
      run_records(records, 1, 1'b1);
    end
    // Stop the outbound client after the last block of one of its records
    do @(posedge clk); while (!(ghash_out_blk_ready && load_index == 40));
    @(negedge clk);
    outbound_load = 1'b0;
    for (int context_id = 1; context_id <= 3; context_id++)
      expect_holds(context_id, 0, "after records released mid-hash");
    end_test("release_mid");
  endtask

  // Every context zeroized at once as the enclave link goes down, with records of three
  // contexts in mid-record. The contexts are taken one per cycle, and every record fails.
  task automatic test_zeroize_all();
    record_t records[$];
    record_t record;
    int fails_before;
    int contexts[3] = '{1, 2, 6};
    start_test("zeroize_all");
    fails_before = tag_fail_events;
    foreach (contexts[i]) begin
      make_record(record, contexts[i], 32'(32'h1300 + i), 0);
      record.expect_pass = 1'b0;
      records.push_back(record);
    end
    line_gap_percent = 90;
    fork
      run_records(records, 3, 1'b0);
      begin
        foreach (records[i]) while (!started[records[i].tag]) @(posedge clk);
        @(negedge clk);
        enclave_link_up = 1'b0;
        repeat (8) @(posedge clk);
        @(negedge clk);
        enclave_link_up = 1'b1;
      end
    join
    line_gap_percent = 0;
    check(tag_fail_events - fails_before == 3, $sformatf(
          "TAG_FAIL counted %0d times, expected 3", tag_fail_events - fails_before));
    foreach (contexts[i]) expect_holds(contexts[i], 0, "after the link went down");

    // Keys loaded again give passing records
    repeat (100) @(posedge clk);
    foreach (contexts[i]) load_key(contexts[i]);
    records.delete();
    foreach (contexts[i]) begin
      make_record(record, contexts[i], 32'(32'h1310 + i), 0);
      records.push_back(record);
    end
    run_records(records, 3, 1'b1);
    foreach (contexts[i]) register_write(seal_register(contexts[i], CTX_TAG_FAIL_COUNT), 0);
    register_write(OFFSET_QUARANTINE_STATUS, 32'hFFFF);
    end_test("zeroize_all");
  endtask

  // Failures decided after the last line has arrived: a forged last line, and a zeroize that
  // lands between the last line and the end of a keystream slowed by the outbound client
  task automatic test_late_fail();
    record_t records[$];
    record_t record;
    int fails_before;
    start_test("late_fail");
    fails_before = tag_fail_events;
    make_record(record, 2, 32'h1100, 0);
    record.ciphertext[240+rand_range(0, 15)] ^= 8'h01;
    record.expect_pass = 1'b0;
    records.push_back(record);
    run_records(records, 1, 1'b0);
    records.delete();
    make_record(record, 6, 32'h1101, 0);
    record.expect_pass = 1'b0;
    records.push_back(record);
    @(negedge clk);
    aes_load = 1'b1;
    fork
      run_records(records, 1, 1'b0);
      begin
        while (!started[records[0].tag]) @(posedge clk);
        while (data_queue[records[0].tag].size() != 0) @(posedge clk);
        @(posedge clk);
        check(result_count[records[0].tag] == 0, "no result before the zeroize");
        zeroize_context(6);
      end
    join
    @(negedge clk);
    aes_load = 1'b0;
    repeat (20) @(posedge clk);
    check(tag_fail_events - fails_before == 2, $sformatf(
          "TAG_FAIL counted %0d times, expected 2", tag_fail_events - fails_before));
    expect_holds(6, 0, "after the late zeroize");
    load_key(6);
    register_write(seal_register(2, CTX_TAG_FAIL_COUNT), 0);
    register_write(seal_register(6, CTX_TAG_FAIL_COUNT), 0);
    register_write(OFFSET_QUARANTINE_STATUS, 32'hFFFF);
    end_test("late_fail");
  endtask

  // Outbound key lookups of a keyed context, which leave good results on the shared result bus
  assign load_lookup = '{
          op: LOOKUP_SLOT,
          context_id: context_t'(1),
          slot: 1'b0,
          engine: 1'b0,
          epoch: '0
      };

  always @(posedge clk) begin
    if (lookup_load) lookup_drain <= 4;
    else if (lookup_drain != 0) lookup_drain <= lookup_drain - 1;
  end

  // One lookup at a time, as every client of the key store must
  always @(posedge clk) begin
    if (!rst_n) begin
      load_lookup_valid <= 1'b0;
      load_lookup_open  <= 1'b0;
    end else if (load_lookup_valid && keys_out_lookup_ready) begin
      load_lookup_valid <= 1'b0;
      load_lookup_open  <= 1'b1;
    end else if (load_lookup_open && keys_out_result_valid) begin
      load_lookup_open <= 1'b0;
    end else if (lookup_load && !load_lookup_valid && !load_lookup_open) begin
      load_lookup_valid <= 1'b1;
    end
  end

  // Outbound AES load; its responses stay away from the outbound stage
  always @(posedge clk) begin
    if (aes_load) aes_drain <= 64;
    else if (aes_drain != 0) aes_drain <= aes_drain - 1;
  end

  // Outbound client load: long records back to back
  always @(posedge clk) begin
    if (!rst_n) begin
      load_index <= 0;
    end else if (ghash_out_blk_ready && outbound_load) begin
      load_index <= load_index == 40 ? 0 : load_index + 1;
    end
  end

  assign load_valid = outbound_load;
  assign load_blk = '{
          data: {4{32'(load_index)}},
          first: load_index == 0,
          last: load_index == 40,
          pause: 1'b0,
          resume: 1'b0
      };

  initial begin
    int unsigned seed;
    string only;
    board = new();
    gcm_scoreboard = board;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed == 0 ? 32'h1 : seed;
    $display("tb_gva_seal_read: seed %0d", seed);
    rst_n = 1'b0;
    cycle = 0;
    outbound_load = 1'b0;
    aes_load = 1'b0;
    aes_drain = 0;
    lookup_load = 1'b0;
    lookup_drain = 0;
    last_released = -1;
    npt_rd_record_valid = 1'b0;
    npt_rd_record = '0;
    npt_rd_line_valid = 1'b0;
    npt_rd_line = '0;
    npt_rd_result_ready = 1'b1;
    npt_rd_release_valid = 1'b0;
    npt_rd_release_tag = '0;
    cpb_rd_keystream_read = 1'b0;
    cpb_rd_keystream_addr = '0;
    kmgr_keys_valid = 1'b0;
    kmgr_keys_write = '0;
    svc_sec_valid = 1'b0;
    svc_sec_req = '0;
    result_ready_percent = 100;
    line_gap_percent = 0;
    tag_fail_events = 0;
    sealed_drop_events = 0;
    line_stall_cycles = 0;
    result_stall_cycles = 0;
    length_blocks = 0;
    last_line_ends = 0;
    saved_lines = 0;
    lines_waiting = 0;
    lines_waiting_peak = 0;
    enclave_link_up = 1'b1;
    header_every = 0;
    lines_since_header = 0;
    strict_interleave = 1'b0;
    next_pick = -1;
    outbound_grants = 0;
    verify_waiting_cycles = 0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      started[tag] = 1'b0;
      released[tag] = 1'b0;
      result_count[tag] = 0;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // The key store sweeps its tables after reset
    repeat (100) @(posedge clk);
    fork
      run_line_driver();
      run_result_taker();
      run_releaser();
    join_none

    test_model();
    for (int context_id = 1; context_id <= 4; context_id++) load_key(context_id);
    load_key(6);
    if (!$value$plusargs("test=%s", only)) only = "";
    if (only == "" || only == "single_pass") test_single_pass();
    if (only == "" || only == "early_lines") test_early_lines();
    if (only == "" || only == "interleaved") test_interleaved();
    if (only == "" || only == "failures") test_failures();
    if (only == "" || only == "abandon") test_abandon();
    if (only == "" || only == "holds") test_holds();
    if (only == "" || only == "rollover") test_rollover();
    if (only == "" || only == "zeroize") test_zeroize();
    if (only == "" || only == "quarantine") test_quarantine();
    if (only == "" || only == "latency") test_latency();
    if (only == "" || only == "latency_split") test_latency_split();
    if (only == "" || only == "outbound_load") test_outbound_load();
    if (only == "" || only == "switch") test_switch();
    if (only == "" || only == "late_fail") test_late_fail();
    if (only == "" || only == "queue_words") test_queue_words();
    if (only == "" || only == "release_mid") test_release_mid();
    if (only == "" || only == "zeroize_all") test_zeroize_all();

    // No inbound record is ever sent here, so verify never waits
    start_test("verify_waiting");
    check(verify_waiting_cycles == 0, $sformatf(
          "verify-waiting output high or unknown in %0d cycles without inbound records",
          verify_waiting_cycles
          ));
    end_test("verify_waiting");

    // Every record's hash ended with its last line
    $display("tb_gva_seal_read: %0d records ended by their last line, %0d by a length block",
             last_line_ends, length_blocks);
    if (only == "") begin
      start_test("hash_endings");
      check(last_line_ends > 0 && length_blocks == 0, "every hash ended with the last line");
      end_test("hash_endings");
    end
    $display("tb_gva_seal_read: %0d checks passed, %0d failed", board.passed, board.failed);
    $display("tb_gva_seal_read: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "tb_gva_seal_read: failures");
    $finish;
  end

endmodule
