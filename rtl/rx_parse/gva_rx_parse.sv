// RX parser of one side

module gva_rx_parse
  import gva_pkg::*;
#(
    parameter bit          SIDE_IS_HOST = 1'b0,
    // Same name as the package size, so that the formal builds can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Controller RX stream
    input  logic                       ctl_rxp_valid,
    input  gva_beat_t                  ctl_rxp_beat,
    input  logic           [BAR_W-1:0] ctl_rxp_bar,
    output logic                       rxp_ctl_ready,
    output gva_rx_credit_t             rxp_ctl_credit,

    // Engine requests, side E only
    input  logic      copy_rxp_valid,
    input  gva_beat_t copy_rxp_beat,
    output logic      rxp_copy_ready,

    input gva_link_status_t ctl_rxp_status,
    input gva_link_status_t peer_status,

    // Translation, with the fields of each direction valid with sop
    output logic                           rxp_xlt_valid,
    output gva_beat_t                      rxp_xlt_beat,
    output kind_e                          rxp_xlt_kind,
    output logic      [         BAR_W-1:0] rxp_xlt_bar,
    output window_e                        rxp_xlt_window,
    output verdict_e                       rxp_xlt_verdict,
    output pnum_t                          rxp_xlt_pnum,
    output logic                           rxp_xlt_internal,
    input  logic                           xlt_rxp_ready,
    input  logic                           xlt_rxp_valid,
    input  gva_beat_t                      xlt_rxp_beat,
    input  kind_e                          xlt_rxp_kind,
    input  logic      [         BAR_W-1:0] xlt_rxp_bar,
    input  window_e                        xlt_rxp_window,
    input  verdict_e                       xlt_rxp_verdict,
    input  pnum_t                          xlt_rxp_pnum,
    input  logic      [        ADDR_W-1:2] xlt_rxp_address,
    input  logic                           xlt_rxp_sealed,
    input  logic      [     SEGMENT_W-1:0] xlt_rxp_segment,
    input  context_t                       xlt_rxp_context,
    input  logic      [RECORD_INDEX_W-1:0] xlt_rxp_record_index,
    input  logic                           xlt_rxp_internal,
    output logic                           rxp_xlt_ready,

    // Posted stream and markers
    output logic      rxp_seal_valid,
    output gva_beat_t rxp_seal_beat,
    output gva_desc_t rxp_seal_desc,
    input  logic      seal_rxp_ready,

    // NP requests
    output logic      rxp_npt_valid,
    output gva_desc_t rxp_npt_desc,
    input  logic      npt_rxp_ready,

    // Completions
    output logic          rxp_cpl_valid,
    output gva_beat_t     rxp_cpl_beat,
    output gva_cpl_desc_t rxp_cpl_desc,
    input  logic          cpl_rxp_ready,

    // Register accesses
    output logic         rxp_svc_valid,
    output gva_reg_req_t rxp_svc_req,
    input  logic         svc_rxp_ready,

    // UR completions
    output logic           rxp_txo_cpl_valid,
    output gva_local_cpl_t rxp_txo_cpl,
    input  logic           txo_rxp_cpl_ready,

    // Posted numbers
    output pnum_t rxp_pnum_next,
    input  pnum_t peer_pnum_next,

    // Counters and error log
    output gva_events_t    rxp_svc_events,
    output gva_error_log_t rxp_svc_error,

    // Refusals of engine requests
    output logic           rxp_copy_refuse_valid,
    output logic     [7:0] rxp_copy_refuse_tag,
    output verdict_e       rxp_copy_refuse_verdict,
    output logic           rxp_copy_refuse_write
);

  localparam int unsigned NP_QUEUE_DEPTH = 16;
  localparam bit COPY_INPUT = !SIDE_IS_HOST;
  localparam int unsigned COPY_QUEUE_DEPTH = COPY_INPUT ? 2 : 0;

  logic                          decode_ph_valid;
  logic                          decode_pd_valid;
  logic      [DATA_CREDIT_W-1:0] decode_pd_count;
  logic                          route_nph_valid;
  logic                          route_npd_valid;
  logic      [DATA_CREDIT_W-1:0] route_npd_count;
  logic                          queue_nph_valid;
  logic                          route_queue_valid;
  gva_desc_t                     route_queue_desc;
  logic                          queue_route_ready;
  logic                          queue_route_copy_ready;
  logic                          route_copy_release;
  logic                          queue_copy_release;

  // Header decode stage
  gva_rx_decode #(
      .COPY_INPUT  (COPY_INPUT),
      .COPY_ENTRIES(COPY_QUEUE_DEPTH),
      .RECORD_BYTES(RECORD_BYTES)
  ) u_decode (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_rxp_valid       (ctl_rxp_valid),
      .ctl_rxp_beat        (ctl_rxp_beat),
      .ctl_rxp_bar         (ctl_rxp_bar),
      .rxp_ctl_ready       (rxp_ctl_ready),
      .copy_rxp_valid      (copy_rxp_valid),
      .copy_rxp_beat       (copy_rxp_beat),
      .rxp_copy_ready      (rxp_copy_ready),
      .rte_dec_copy_release(route_copy_release),
      .npq_dec_copy_release(queue_copy_release),
      .ctl_rxp_status      (ctl_rxp_status),
      .dec_xlt_valid       (rxp_xlt_valid),
      .dec_xlt_beat        (rxp_xlt_beat),
      .dec_xlt_kind        (rxp_xlt_kind),
      .dec_xlt_bar         (rxp_xlt_bar),
      .dec_xlt_window      (rxp_xlt_window),
      .dec_xlt_verdict     (rxp_xlt_verdict),
      .dec_xlt_pnum        (rxp_xlt_pnum),
      .dec_xlt_internal    (rxp_xlt_internal),
      .xlt_dec_ready       (xlt_rxp_ready),
      .dec_pnum_next       (rxp_pnum_next),
      .dec_credit_ph_valid (decode_ph_valid),
      .dec_credit_pd_valid (decode_pd_valid),
      .dec_credit_pd_count (decode_pd_count)
  );

  // Routing stage
  gva_rx_route #(
      .SIDE_IS_HOST(SIDE_IS_HOST)
  ) u_route (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .xlt_rte_valid          (xlt_rxp_valid),
      .xlt_rte_beat           (xlt_rxp_beat),
      .xlt_rte_kind           (xlt_rxp_kind),
      .xlt_rte_bar            (xlt_rxp_bar),
      .xlt_rte_window         (xlt_rxp_window),
      .xlt_rte_verdict        (xlt_rxp_verdict),
      .xlt_rte_pnum           (xlt_rxp_pnum),
      .xlt_rte_address        (xlt_rxp_address),
      .xlt_rte_sealed         (xlt_rxp_sealed),
      .xlt_rte_segment        (xlt_rxp_segment),
      .xlt_rte_context        (xlt_rxp_context),
      .xlt_rte_record_index   (xlt_rxp_record_index),
      .xlt_rte_internal       (xlt_rxp_internal),
      .rte_xlt_ready          (rxp_xlt_ready),
      .peer_status            (peer_status),
      .peer_pnum_next         (peer_pnum_next),
      .rxp_seal_valid         (rxp_seal_valid),
      .rxp_seal_beat          (rxp_seal_beat),
      .rxp_seal_desc          (rxp_seal_desc),
      .seal_rxp_ready         (seal_rxp_ready),
      .rte_npq_valid          (route_queue_valid),
      .rte_npq_desc           (route_queue_desc),
      .npq_rte_ready          (queue_route_ready),
      .npq_rte_copy_ready     (queue_route_copy_ready),
      .rte_dec_copy_release   (route_copy_release),
      .rxp_cpl_valid          (rxp_cpl_valid),
      .rxp_cpl_beat           (rxp_cpl_beat),
      .rxp_cpl_desc           (rxp_cpl_desc),
      .cpl_rxp_ready          (cpl_rxp_ready),
      .rxp_svc_valid          (rxp_svc_valid),
      .rxp_svc_req            (rxp_svc_req),
      .svc_rxp_ready          (svc_rxp_ready),
      .rxp_txo_cpl_valid      (rxp_txo_cpl_valid),
      .rxp_txo_cpl            (rxp_txo_cpl),
      .txo_rxp_cpl_ready      (txo_rxp_cpl_ready),
      .rte_credit_nph_valid   (route_nph_valid),
      .rte_credit_npd_valid   (route_npd_valid),
      .rte_credit_npd_count   (route_npd_count),
      .rxp_svc_events         (rxp_svc_events),
      .rxp_svc_error          (rxp_svc_error),
      .rxp_copy_refuse_valid  (rxp_copy_refuse_valid),
      .rxp_copy_refuse_tag    (rxp_copy_refuse_tag),
      .rxp_copy_refuse_verdict(rxp_copy_refuse_verdict),
      .rxp_copy_refuse_write  (rxp_copy_refuse_write)
  );

  // NP ingress queue
  gva_rx_np_queue #(
      .DEPTH     (NP_QUEUE_DEPTH),
      .COPY_DEPTH(COPY_QUEUE_DEPTH)
  ) u_np_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rte_npq_valid       (route_queue_valid),
      .rte_npq_desc        (route_queue_desc),
      .npq_rte_ready       (queue_route_ready),
      .npq_rte_copy_ready  (queue_route_copy_ready),
      .rxp_npt_valid       (rxp_npt_valid),
      .rxp_npt_desc        (rxp_npt_desc),
      .npt_rxp_ready       (npt_rxp_ready),
      .npq_credit_nph_valid(queue_nph_valid),
      .npq_dec_copy_release(queue_copy_release)
  );

  // Merge credit releases
  always_comb begin
    rxp_ctl_credit           = '0;
    rxp_ctl_credit.ph_valid  = decode_ph_valid;
    rxp_ctl_credit.ph_count  = HDR_CREDIT_W'(decode_ph_valid);
    rxp_ctl_credit.pd_valid  = decode_pd_valid;
    rxp_ctl_credit.pd_count  = decode_pd_valid ? decode_pd_count : '0;
    rxp_ctl_credit.nph_valid = route_nph_valid || queue_nph_valid;
    rxp_ctl_credit.nph_count = HDR_CREDIT_W'(route_nph_valid) + HDR_CREDIT_W'(queue_nph_valid);
    rxp_ctl_credit.npd_valid = route_npd_valid;
    rxp_ctl_credit.npd_count = route_npd_valid ? route_npd_count : '0;
  end

endmodule
