// Sealed path
module gva_seal
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;
  import gva_read_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Outbound posted path
    input  logic      rxp_enclave_seal_valid,
    input  gva_beat_t rxp_enclave_seal_beat,
    input  gva_desc_t rxp_enclave_seal_desc,
    output logic      seal_rxp_enclave_ready,
    output logic      seal_host_txo_valid,
    output gva_beat_t seal_host_txo_beat,
    output gva_desc_t seal_host_txo_desc,
    input  logic      txo_host_seal_ready,

    // Inbound posted path
    input  logic      rxp_host_seal_valid,
    input  gva_beat_t rxp_host_seal_beat,
    input  gva_desc_t rxp_host_seal_desc,
    output logic      seal_rxp_host_ready,
    output logic      seal_enclave_txo_valid,
    output gva_beat_t seal_enclave_txo_beat,
    output gva_desc_t seal_enclave_txo_desc,
    input  logic      txo_enclave_seal_ready,

    // Sealed reads
    input  logic                        npt_rd_record_valid,
    input  gva_rd_record_t              npt_rd_record,
    output logic                        rd_npt_record_ready,
    input  logic                        npt_rd_line_valid,
    input  gva_rd_line_t                npt_rd_line,
    output logic                        rd_npt_line_ready,
    output logic                        rd_npt_result_valid,
    output gva_rd_result_t              rd_npt_result,
    input  logic                        npt_rd_result_ready,
    input  logic                        npt_rd_release_valid,
    input  tag_index_t                  npt_rd_release_tag,
    output logic        [NUM_TAGS-1:0]  rd_npt_busy,
    input  logic                        cpb_rd_keystream_read,
    input  logic [KEYSTREAM_ADDR_W-1:0] cpb_rd_keystream_addr,
    output logic        [  DATA_W-1:0]  rd_cpb_keystream_data,
    output logic                        sea_npt_verify_waiting,

    // Settings and link state
    input logic [       ADDR_W-1:0] metadata_base,
    input logic [WINDOW_LOG2_W-1:0] metadata_size_log2,
    input logic                     host_link_up,
    input logic                     tick_us,

    // Keys
    output logic            out_keys_lookup_valid,
    input  logic            keys_out_lookup_ready,
    output gva_key_lookup_t out_keys_lookup,
    input  logic            keys_out_result_valid,
    input  gva_key_result_t keys_out_result,
    output logic            out_keys_record_done,
    output context_t        out_keys_record_context,
    output logic            out_keys_issue_busy,
    output context_t        out_keys_issue_context,
    output logic            inb_keys_lookup_valid,
    input  logic            keys_inb_lookup_ready,
    output gva_key_lookup_t inb_keys_lookup,
    input  logic            keys_inb_result_valid,
    input  gva_key_result_t keys_inb_result,
    output logic            inb_keys_release_valid,
    output gva_slot_ref_t   inb_keys_release,
    output logic            rd_keys_lookup_valid,
    input  logic            keys_rd_lookup_ready,
    output gva_key_lookup_t rd_keys_lookup,
    input  logic            keys_rd_result_valid,
    input  gva_key_result_t keys_rd_result,
    output logic            rd_keys_release_valid,
    output gva_slot_ref_t   rd_keys_release,
    input  logic            [NUM_CONTEXTS-1:0] keys_seal_zeroize,

    // AES engine
    output logic     out_aes_req_valid,
    input  logic     aes_out_req_ready,
    output aes_req_t out_aes_req,
    input  logic     aes_out_rsp_valid,
    input  aes_rsp_t aes_out_rsp,
    output logic     in_aes_req_valid,
    input  logic     aes_in_req_ready,
    output aes_req_t in_aes_req,
    input  logic     aes_in_rsp_valid,
    input  aes_rsp_t aes_in_rsp,

    // GHASH engine
    output logic               out_ghash_blk_valid,
    output gva_ghash_out_blk_t out_ghash_blk,
    input  logic               ghash_out_blk_ready,
    output gva_ghash_key_t     out_ghash_key,
    output gva_ghash_word_t    out_ghash_ekj0,
    output gva_ghash_word_t    out_ghash_restore_state,
    input  logic               ghash_out_tag_valid,
    input  gva_ghash_word_t    ghash_out_tag,
    input  logic               ghash_out_save_valid,
    input  gva_ghash_word_t    ghash_out_save_state,
    output logic               inb_ghash_blk_valid,
    output gva_ghash_blk_t     inb_ghash_blk,
    input  logic               ghash_inb_blk_ready,
    output gva_ghash_key_t     inb_ghash_key,
    output gva_ghash_word_t    inb_ghash_ekj0,
    output gva_ghash_word_t    inb_ghash_expected_tag,
    input  logic               ghash_inb_result_valid,
    input  gva_ghash_result_t  ghash_inb_result,
    output logic               rd_ghash_blk_valid,
    output gva_ghash_out_blk_t rd_ghash_blk,
    input  logic               ghash_rd_blk_ready,
    output gva_ghash_key_t     rd_ghash_key,
    output gva_ghash_word_t    rd_ghash_ekj0,
    output gva_ghash_word_t    rd_ghash_expected_tag,
    output gva_ghash_word_t    rd_ghash_restore_state,
    input  logic               ghash_rd_result_valid,
    input  gva_ghash_result_t  ghash_rd_result,
    input  logic               ghash_rd_save_valid,
    input  gva_ghash_word_t    ghash_rd_save_state,

    // Sealed-path registers
    input  logic                svc_sec_valid,
    input  gva_sec_req_t        svc_sec_req,
    output logic                seal_svc_rsp_valid,
    output logic         [31:0] seal_svc_rdata,
    output gva_sec_events_t     seal_svc_sec_events,

    // Events of each side
    output gva_events_t    seal_enclave_svc_events,
    output gva_error_log_t seal_enclave_svc_error,
    output gva_events_t    seal_host_svc_events,
    output gva_error_log_t seal_host_svc_error,

    // Outcome of each engine spill record
    output logic                        seal_copy_outcome_valid,
    output logic                  [7:0] seal_copy_outcome_tag,
    output gva_copy_pkg::copy_outcome_e seal_copy_outcome
);

  logic [NUM_CONTEXTS-1:0] ctx_quarantined;
  logic [15:0]     ctx_hold_timeout_us;
  logic [$clog2(NUM_HOLD_BUFFERS):0] inb_ctx_free_buffers;
  gva_ctx_event_t  out_ctx_event;
  gva_ctx_event_t  inb_ctx_event;
  gva_sec_events_t out_svc_sec_events;
  gva_sec_events_t ctx_svc_sec_events;
  logic            ctx_inb_mark_valid;
  context_t        ctx_inb_mark_context;
  record_counter_t ctx_inb_mark;
  context_t        ctx_inb_read_context;
  record_counter_t inb_ctx_read_mark;
  logic            inb_ctx_read_fresh;
  logic            inb_ctx_read_seen;
  gva_ctx_event_t  rd_ctx_event;
  logic            ctx_rd_event_ready;
  gva_events_t     out_svc_events;
  gva_events_t     rd_svc_events;
  logic            inb_aes_req_valid;
  logic            aes_inb_req_ready;
  aes_req_t        inb_aes_req;
  logic            aes_inb_rsp_valid;
  logic            rd_aes_req_valid;
  logic            aes_rd_req_ready;
  aes_req_t        rd_aes_req;
  logic            aes_rd_rsp_valid;

  // Outbound sealing
  gva_seal_outbound #(
      .NUM_CONTEXTS(NUM_CONTEXTS),
      .RECORD_BYTES(RECORD_BYTES)
  ) u_outbound (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rxp_seal_valid         (rxp_enclave_seal_valid),
      .rxp_seal_beat          (rxp_enclave_seal_beat),
      .rxp_seal_desc          (rxp_enclave_seal_desc),
      .seal_rxp_ready         (seal_rxp_enclave_ready),
      .seal_txo_valid         (seal_host_txo_valid),
      .seal_txo_beat          (seal_host_txo_beat),
      .seal_txo_desc          (seal_host_txo_desc),
      .txo_seal_ready         (txo_host_seal_ready),
      .metadata_base          (metadata_base),
      .metadata_size_log2     (metadata_size_log2),
      .out_keys_lookup_valid  (out_keys_lookup_valid),
      .keys_out_lookup_ready  (keys_out_lookup_ready),
      .out_keys_lookup        (out_keys_lookup),
      .keys_out_result_valid  (keys_out_result_valid),
      .keys_out_result        (keys_out_result),
      .out_keys_record_done   (out_keys_record_done),
      .out_keys_record_context(out_keys_record_context),
      .out_keys_issue_busy    (out_keys_issue_busy),
      .out_keys_issue_context (out_keys_issue_context),
      .keys_seal_zeroize      (keys_seal_zeroize),
      .ctx_quarantined        (ctx_quarantined),
      .out_aes_req_valid      (out_aes_req_valid),
      .aes_out_req_ready      (aes_out_req_ready),
      .out_aes_req            (out_aes_req),
      .aes_out_rsp_valid      (aes_out_rsp_valid),
      .aes_out_rsp            (aes_out_rsp),
      .out_ghash_blk_valid    (out_ghash_blk_valid),
      .out_ghash_blk          (out_ghash_blk),
      .ghash_out_blk_ready    (ghash_out_blk_ready),
      .out_ghash_key          (out_ghash_key),
      .out_ghash_ekj0         (out_ghash_ekj0),
      .out_ghash_restore_state(out_ghash_restore_state),
      .ghash_out_tag_valid    (ghash_out_tag_valid),
      .ghash_out_tag          (ghash_out_tag),
      .ghash_out_save_valid   (ghash_out_save_valid),
      .ghash_out_save_state   (ghash_out_save_state),
      .out_ctx_event          (out_ctx_event),
      .seal_svc_events        (out_svc_events),
      .seal_svc_error         (seal_enclave_svc_error),
      .out_svc_sec_events     (out_svc_sec_events),
      .seal_copy_outcome_valid(seal_copy_outcome_valid),
      .seal_copy_outcome_tag  (seal_copy_outcome_tag),
      .seal_copy_outcome      (seal_copy_outcome)
  );

  // Inbound records
  gva_seal_inbound #(
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS),
      .RECORD_BYTES    (RECORD_BYTES)
  ) u_inbound (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_seal_valid        (rxp_host_seal_valid),
      .rxp_seal_beat         (rxp_host_seal_beat),
      .rxp_seal_desc         (rxp_host_seal_desc),
      .seal_rxp_ready        (seal_rxp_host_ready),
      .seal_txo_valid        (seal_enclave_txo_valid),
      .seal_txo_beat         (seal_enclave_txo_beat),
      .seal_txo_desc         (seal_enclave_txo_desc),
      .txo_seal_ready        (txo_enclave_seal_ready),
      .host_link_up          (host_link_up),
      .tick_us               (tick_us),
      .ctx_hold_timeout_us   (ctx_hold_timeout_us),
      .inb_keys_lookup_valid (inb_keys_lookup_valid),
      .keys_inb_lookup_ready (keys_inb_lookup_ready),
      .inb_keys_lookup       (inb_keys_lookup),
      .keys_inb_result_valid (keys_inb_result_valid),
      .keys_inb_result       (keys_inb_result),
      .inb_keys_release_valid(inb_keys_release_valid),
      .inb_keys_release      (inb_keys_release),
      .keys_seal_zeroize     (keys_seal_zeroize),
      .ctx_quarantined       (ctx_quarantined),
      .ctx_inb_mark_valid    (ctx_inb_mark_valid),
      .ctx_inb_mark_context  (ctx_inb_mark_context),
      .ctx_inb_mark          (ctx_inb_mark),
      .ctx_inb_read_context  (ctx_inb_read_context),
      .inb_ctx_read_mark     (inb_ctx_read_mark),
      .inb_ctx_read_fresh    (inb_ctx_read_fresh),
      .inb_ctx_read_seen     (inb_ctx_read_seen),
      .in_aes_req_valid      (inb_aes_req_valid),
      .aes_in_req_ready      (aes_inb_req_ready),
      .in_aes_req            (inb_aes_req),
      .aes_in_rsp_valid      (aes_inb_rsp_valid),
      .aes_in_rsp            (aes_in_rsp),
      .inb_ghash_blk_valid   (inb_ghash_blk_valid),
      .inb_ghash_blk         (inb_ghash_blk),
      .ghash_inb_blk_ready   (ghash_inb_blk_ready),
      .inb_ghash_key         (inb_ghash_key),
      .inb_ghash_ekj0        (inb_ghash_ekj0),
      .inb_ghash_expected_tag(inb_ghash_expected_tag),
      .ghash_inb_result_valid(ghash_inb_result_valid),
      .ghash_inb_result      (ghash_inb_result),
      .inb_ctx_event         (inb_ctx_event),
      .inb_ctx_free_buffers  (inb_ctx_free_buffers),
      .seal_svc_events       (seal_host_svc_events),
      .seal_svc_error        (seal_host_svc_error),
      .inbound_verify_waiting(sea_npt_verify_waiting)
  );

  // Sealed-read verifier
  gva_seal_read #(
      .NUM_CONTEXTS(NUM_CONTEXTS),
      .NUM_TAGS    (NUM_TAGS),
      .RECORD_BYTES(RECORD_BYTES)
  ) u_read (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .npt_rd_record_valid   (npt_rd_record_valid),
      .npt_rd_record         (npt_rd_record),
      .rd_npt_record_ready   (rd_npt_record_ready),
      .npt_rd_line_valid     (npt_rd_line_valid),
      .npt_rd_line           (npt_rd_line),
      .rd_npt_line_ready     (rd_npt_line_ready),
      .rd_npt_result_valid   (rd_npt_result_valid),
      .rd_npt_result         (rd_npt_result),
      .npt_rd_result_ready   (npt_rd_result_ready),
      .npt_rd_release_valid  (npt_rd_release_valid),
      .npt_rd_release_tag    (npt_rd_release_tag),
      .rd_npt_busy           (rd_npt_busy),
      .cpb_rd_keystream_read (cpb_rd_keystream_read),
      .cpb_rd_keystream_addr (cpb_rd_keystream_addr),
      .rd_cpb_keystream_data (rd_cpb_keystream_data),
      .rd_keys_lookup_valid  (rd_keys_lookup_valid),
      .keys_rd_lookup_ready  (keys_rd_lookup_ready),
      .rd_keys_lookup        (rd_keys_lookup),
      .keys_rd_result_valid  (keys_rd_result_valid),
      .keys_rd_result        (keys_rd_result),
      .rd_keys_release_valid (rd_keys_release_valid),
      .rd_keys_release       (rd_keys_release),
      .keys_seal_zeroize     (keys_seal_zeroize),
      .ctx_quarantined       (ctx_quarantined),
      .rd_aes_req_valid      (rd_aes_req_valid),
      .aes_rd_req_ready      (aes_rd_req_ready),
      .rd_aes_req            (rd_aes_req),
      .aes_rd_rsp_valid      (aes_rd_rsp_valid),
      .aes_rd_rsp            (aes_in_rsp),
      .rd_ghash_blk_valid    (rd_ghash_blk_valid),
      .rd_ghash_blk          (rd_ghash_blk),
      .ghash_rd_blk_ready    (ghash_rd_blk_ready),
      .rd_ghash_key          (rd_ghash_key),
      .rd_ghash_ekj0         (rd_ghash_ekj0),
      .rd_ghash_expected_tag (rd_ghash_expected_tag),
      .rd_ghash_restore_state(rd_ghash_restore_state),
      .ghash_rd_result_valid (ghash_rd_result_valid),
      .ghash_rd_result       (ghash_rd_result),
      .ghash_rd_save_valid   (ghash_rd_save_valid),
      .ghash_rd_save_state   (ghash_rd_save_state),
      .rd_ctx_event          (rd_ctx_event),
      .ctx_rd_event_ready    (ctx_rd_event_ready &&
                              !out_svc_events[EVENT_SEALED_DROP] && !out_svc_events[EVENT_TAG_FAIL]),
      .rd_svc_events         (rd_svc_events)
  );

  // Share the inbound AES port, verifier first. An inbound request that the engine refused keeps
  // the port until it is taken, so that the request on the port never changes while it waits.
  logic inb_aes_held_q;
  logic inb_aes_pick;

  assign inb_aes_pick = inb_aes_req_valid && (inb_aes_held_q || !rd_aes_req_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inb_aes_held_q <= 1'b0;
    end else begin
      inb_aes_held_q <= inb_aes_pick && !aes_in_req_ready;
    end
  end

  // Route responses by the verifier's tag bit
  assign in_aes_req_valid = rd_aes_req_valid || inb_aes_req_valid;
  assign in_aes_req = inb_aes_pick ? inb_aes_req : rd_aes_req;
  assign aes_rd_req_ready = aes_in_req_ready && !inb_aes_pick;
  assign aes_inb_req_ready = aes_in_req_ready && inb_aes_pick;
  assign aes_rd_rsp_valid = aes_in_rsp_valid && aes_in_rsp.tag[AES_TAG_READ];
  assign aes_inb_rsp_valid = aes_in_rsp_valid && !aes_in_rsp.tag[AES_TAG_READ];

  // Side E counts the outbound stage's events and the verifier's
  assign seal_enclave_svc_events = out_svc_events | rd_svc_events;

  // Registers, quarantine and per-context counters
  gva_seal_ctx #(
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS)
  ) u_ctx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .svc_sec_valid       (svc_sec_valid),
      .svc_sec_req         (svc_sec_req),
      .seal_svc_rsp_valid  (seal_svc_rsp_valid),
      .seal_svc_rdata      (seal_svc_rdata),
      .ctx_svc_sec_events  (ctx_svc_sec_events),
      .out_ctx_event       (out_ctx_event),
      .inb_ctx_event       (inb_ctx_event),
      .rd_ctx_event        (rd_ctx_event),
      .ctx_rd_event_ready  (ctx_rd_event_ready),
      .ctx_quarantined     (ctx_quarantined),
      .ctx_hold_timeout_us (ctx_hold_timeout_us),
      .inb_ctx_free_buffers(inb_ctx_free_buffers),
      .ctx_inb_mark_valid  (ctx_inb_mark_valid),
      .ctx_inb_mark_context(ctx_inb_mark_context),
      .ctx_inb_mark        (ctx_inb_mark),
      .ctx_inb_read_context(ctx_inb_read_context),
      .inb_ctx_read_mark   (inb_ctx_read_mark),
      .inb_ctx_read_fresh  (inb_ctx_read_fresh),
      .inb_ctx_read_seen   (inb_ctx_read_seen)
  );

  assign seal_svc_sec_events = out_svc_sec_events | ctx_svc_sec_events;

endmodule
