// Read path of one direction

module gva_read_dir
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = 32
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Requests from the requester side
    input  logic                    rxp_npt_valid,
    input  gva_desc_t               rxp_npt_desc,
    output logic                    npt_rxp_ready,
    // Forwarded requests to the completer side
    output logic                    npt_txo_valid,
    output gva_desc_t               npt_txo_desc,
    input  logic                    txo_npt_ready,
    // Completions from the completer side
    input  logic                    rxp_cpl_valid,
    input  gva_beat_t               rxp_cpl_beat,
    input  gva_cpl_desc_t           rxp_cpl_desc,
    output logic                    cpl_rxp_ready,
    // Completions to the requester side
    output logic                    cpb_txo_valid,
    output gva_beat_t               cpb_txo_beat,
    output gva_cpl_desc_t           cpb_txo_desc,
    input  logic                    txo_cpb_ready,
    // Link state and settings
    input  gva_link_status_t        requester_status,
    input  gva_link_status_t        completer_status,
    input  pnum_t                   completer_pnum_next,
    input  logic                    svc_npt_tick_us,
    input  logic             [15:0] svc_npt_timeout_us,
    // Events
    output gva_events_t             npt_requester_events,
    output gva_events_t             npt_completer_events,
    output gva_error_log_t          npt_completer_error
);

  logic             npt_cpb_write_valid;
  gva_line_write_t  npt_cpb_write;
  logic             npt_cpb_job_valid;
  gva_read_job_t    npt_cpb_job;
  gva_read_origin_t npt_cpb_origin;
  logic             cpb_npt_job_ready;
  logic             cpb_npt_write_stall;

  gva_np_track #(
      .NUM_TAGS(NUM_TAGS)
  ) u_np_track (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rxp_npt_valid       (rxp_npt_valid),
      .rxp_npt_desc        (rxp_npt_desc),
      .npt_rxp_ready       (npt_rxp_ready),
      .npt_txo_valid       (npt_txo_valid),
      .npt_txo_desc        (npt_txo_desc),
      .txo_npt_ready       (txo_npt_ready),
      .rxp_cpl_valid       (rxp_cpl_valid),
      .rxp_cpl_beat        (rxp_cpl_beat),
      .rxp_cpl_desc        (rxp_cpl_desc),
      .cpl_rxp_ready       (cpl_rxp_ready),
      .npt_cpb_write_valid (npt_cpb_write_valid),
      .npt_cpb_write       (npt_cpb_write),
      .npt_cpb_job_valid   (npt_cpb_job_valid),
      .npt_cpb_job         (npt_cpb_job),
      .npt_cpb_origin      (npt_cpb_origin),
      .cpb_npt_job_ready   (cpb_npt_job_ready),
      .cpb_npt_write_stall (cpb_npt_write_stall),
      .requester_status    (requester_status),
      .completer_status    (completer_status),
      .completer_pnum_next (completer_pnum_next),
      .svc_npt_tick_us     (svc_npt_tick_us),
      .svc_npt_timeout_us  (svc_npt_timeout_us),
      .npt_requester_events(npt_requester_events),
      .npt_completer_events(npt_completer_events),
      .npt_completer_error (npt_completer_error)
  );

  gva_cpl_buf #(
      .NUM_TAGS(NUM_TAGS)
  ) u_cpl_buf (
      .clk                (clk),
      .rst_n              (rst_n),
      .npt_cpb_write_valid(npt_cpb_write_valid),
      .npt_cpb_write      (npt_cpb_write),
      .npt_cpb_job_valid  (npt_cpb_job_valid),
      .npt_cpb_job        (npt_cpb_job),
      .npt_cpb_origin     (npt_cpb_origin),
      .cpb_npt_job_ready  (cpb_npt_job_ready),
      .cpb_npt_write_stall(cpb_npt_write_stall),
      .cpb_txo_valid      (cpb_txo_valid),
      .cpb_txo_beat       (cpb_txo_beat),
      .cpb_txo_desc       (cpb_txo_desc),
      .txo_cpb_ready      (txo_cpb_ready)
  );

endmodule
