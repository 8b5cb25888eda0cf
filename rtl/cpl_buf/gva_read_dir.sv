// Read path of one direction

module gva_read_dir
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = 32,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    /* verilator lint_on VARHIDDEN */
    parameter bit SEALED_READS = 1'b0,
    // Shortest timeout, lowered only by the formal build
    parameter logic [15:0] TIMEOUT_MIN_US = 16'd50,
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Requests from the requester side
    input  logic                                    rxp_npt_valid,
    input  gva_desc_t                               rxp_npt_desc,
    output logic                                    npt_rxp_ready,
    // Requests of the copy engine
    input  logic                                    copy_npt_valid,
    input  gva_desc_t                               copy_npt_desc,
    output logic                                    npt_copy_ready,
    // Forwarded requests to the completer side
    output logic                                    npt_txo_valid,
    output gva_desc_t                               npt_txo_desc,
    input  logic                                    txo_npt_ready,
    input  logic                                    txo_npt_sent_valid,
    input  logic             [                 7:0] txo_npt_sent_tag,
    input  logic                                    txo_npt_held_valid,
    input  logic             [                 7:0] txo_npt_held_tag,
    // Completions from the completer side
    input  logic                                    rxp_cpl_valid,
    input  gva_beat_t                               rxp_cpl_beat,
    input  gva_cpl_desc_t                           rxp_cpl_desc,
    output logic                                    cpl_rxp_ready,
    // Completions to the requester side
    output logic                                    cpb_txo_valid,
    output gva_beat_t                               cpb_txo_beat,
    output gva_cpl_desc_t                           cpb_txo_desc,
    input  logic                                    txo_cpb_ready,
    // Completions of engine reads to the copy engine
    output logic                                    cpb_copy_valid,
    output gva_beat_t                               cpb_copy_beat,
    output gva_cpl_desc_t                           cpb_copy_desc,
    input  logic                                    copy_cpb_ready,
    // Link state and settings
    input  gva_link_status_t                        requester_status,
    input  gva_link_status_t                        completer_status,
    input  pnum_t                                   completer_pnum_next,
    input  logic                                    svc_npt_tick_us,
    input  logic             [                15:0] svc_npt_timeout_us,
    // Events
    output gva_events_t                             npt_requester_events,
    output gva_events_t                             npt_completer_events,
    output gva_error_log_t                          npt_completer_error,
    // Sealed reads
    input  logic             [          ADDR_W-1:0] metadata_base,
    input  logic             [   WINDOW_LOG2_W-1:0] metadata_size_log2,
    output logic                                    npt_rd_record_valid,
    output gva_rd_record_t                          npt_rd_record,
    input  logic                                    rd_npt_record_ready,
    input  logic                                    sea_npt_verify_waiting,
    output logic                                    npt_rd_line_valid,
    output gva_rd_line_t                            npt_rd_line,
    input  logic                                    rd_npt_line_ready,
    input  logic                                    rd_npt_result_valid,
    input  gva_rd_result_t                          rd_npt_result,
    output logic                                    npt_rd_result_ready,
    output logic                                    npt_rd_release_valid,
    output tag_index_t                              npt_rd_release_tag,
    input  logic             [        NUM_TAGS-1:0] rd_npt_busy,
    output logic                                    cpb_rd_keystream_read,
    output logic             [KEYSTREAM_ADDR_W-1:0] cpb_rd_keystream_addr,
    input  logic             [          DATA_W-1:0] rd_cpb_keystream_data
);

  logic                           npt_cpb_write_valid;
  gva_line_write_t                npt_cpb_write;
  logic                           npt_cpb_job_valid;
  gva_read_job_t                  npt_cpb_job;
  gva_read_origin_t               npt_cpb_origin;
  logic                           cpb_npt_job_ready;
  logic                           npt_cpb_release;
  logic                           npt_cpb_discard;
  logic                           cpb_npt_write_stall;
  logic                           cpb_npt_read_valid;
  logic             [INDEX_W-1:0] cpb_npt_read_slot;

  gva_np_track #(
      .NUM_TAGS      (NUM_TAGS),
      .RECORD_BYTES  (RECORD_BYTES),
      .SEALED_READS  (SEALED_READS),
      .TIMEOUT_MIN_US(TIMEOUT_MIN_US)
  ) u_np_track (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_npt_valid         (rxp_npt_valid),
      .rxp_npt_desc          (rxp_npt_desc),
      .npt_rxp_ready         (npt_rxp_ready),
      .copy_npt_valid        (copy_npt_valid),
      .copy_npt_desc         (copy_npt_desc),
      .npt_copy_ready        (npt_copy_ready),
      .copy_cpb_ready        (copy_cpb_ready),
      .npt_txo_valid         (npt_txo_valid),
      .npt_txo_desc          (npt_txo_desc),
      .txo_npt_ready         (txo_npt_ready),
      .txo_npt_sent_valid    (txo_npt_sent_valid),
      .txo_npt_sent_tag      (txo_npt_sent_tag),
      .txo_npt_held_valid    (txo_npt_held_valid),
      .txo_npt_held_tag      (txo_npt_held_tag),
      .rxp_cpl_valid         (rxp_cpl_valid),
      .rxp_cpl_beat          (rxp_cpl_beat),
      .rxp_cpl_desc          (rxp_cpl_desc),
      .cpl_rxp_ready         (cpl_rxp_ready),
      .npt_cpb_write_valid   (npt_cpb_write_valid),
      .npt_cpb_write         (npt_cpb_write),
      .npt_cpb_job_valid     (npt_cpb_job_valid),
      .npt_cpb_job           (npt_cpb_job),
      .npt_cpb_origin        (npt_cpb_origin),
      .cpb_npt_job_ready     (cpb_npt_job_ready),
      .npt_cpb_release       (npt_cpb_release),
      .npt_cpb_discard       (npt_cpb_discard),
      .cpb_npt_write_stall   (cpb_npt_write_stall),
      .cpb_npt_read_valid    (cpb_npt_read_valid),
      .cpb_npt_read_slot     (cpb_npt_read_slot),
      .requester_status      (requester_status),
      .completer_status      (completer_status),
      .completer_pnum_next   (completer_pnum_next),
      .svc_npt_tick_us       (svc_npt_tick_us),
      .svc_npt_timeout_us    (svc_npt_timeout_us),
      .npt_requester_events  (npt_requester_events),
      .npt_completer_events  (npt_completer_events),
      .npt_completer_error   (npt_completer_error),
      .metadata_base         (metadata_base),
      .metadata_size_log2    (metadata_size_log2),
      .npt_rd_record_valid   (npt_rd_record_valid),
      .npt_rd_record         (npt_rd_record),
      .rd_npt_record_ready   (rd_npt_record_ready),
      .sea_npt_verify_waiting(sea_npt_verify_waiting),
      .npt_rd_line_valid     (npt_rd_line_valid),
      .npt_rd_line           (npt_rd_line),
      .rd_npt_line_ready     (rd_npt_line_ready),
      .rd_npt_result_valid   (rd_npt_result_valid),
      .rd_npt_result         (rd_npt_result),
      .npt_rd_result_ready   (npt_rd_result_ready),
      .npt_rd_release_valid  (npt_rd_release_valid),
      .npt_rd_release_tag    (npt_rd_release_tag),
      .rd_npt_busy           (rd_npt_busy)
  );

  gva_cpl_buf #(
      .NUM_TAGS    (NUM_TAGS),
      .SEALED_READS(SEALED_READS)
  ) u_cpl_buf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .npt_cpb_write_valid  (npt_cpb_write_valid),
      .npt_cpb_write        (npt_cpb_write),
      .npt_cpb_job_valid    (npt_cpb_job_valid),
      .npt_cpb_job          (npt_cpb_job),
      .npt_cpb_origin       (npt_cpb_origin),
      .cpb_npt_job_ready    (cpb_npt_job_ready),
      .npt_cpb_release      (npt_cpb_release),
      .npt_cpb_discard      (npt_cpb_discard),
      .cpb_npt_write_stall  (cpb_npt_write_stall),
      .cpb_npt_read_valid   (cpb_npt_read_valid),
      .cpb_npt_read_slot    (cpb_npt_read_slot),
      .cpb_txo_valid        (cpb_txo_valid),
      .cpb_txo_beat         (cpb_txo_beat),
      .cpb_txo_desc         (cpb_txo_desc),
      .txo_cpb_ready        (txo_cpb_ready),
      .cpb_copy_valid       (cpb_copy_valid),
      .cpb_copy_beat        (cpb_copy_beat),
      .cpb_copy_desc        (cpb_copy_desc),
      .copy_cpb_ready       (copy_cpb_ready),
      .cpb_rd_keystream_read(cpb_rd_keystream_read),
      .cpb_rd_keystream_addr(cpb_rd_keystream_addr),
      .rd_cpb_keystream_data(rd_cpb_keystream_data)
  );

endmodule
