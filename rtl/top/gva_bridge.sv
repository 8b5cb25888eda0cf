// Guava-NTB bridge
module gva_bridge
  import gva_pkg::*;
  import gva_svc_pkg::*;
  import gva_copy_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;
  import gva_read_pkg::gva_rd_record_t;
  import gva_read_pkg::gva_rd_line_t;
  import gva_read_pkg::gva_rd_result_t;
  import gva_read_pkg::tag_index_t;
  import gva_read_pkg::KEYSTREAM_ADDR_W;
#(
    // Same names as the package sizes, so that the formal builds can shrink them
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Side E RX
    input  logic                       ectl_brg_rx_valid,
    input  gva_beat_t                  ectl_brg_rx_beat,
    input  logic           [BAR_W-1:0] ectl_brg_rx_bar,
    output logic                       brg_ectl_rx_ready,
    output gva_rx_credit_t             brg_ectl_rx_credit,

    // Side E TX
    output logic           brg_ectl_tx_valid,
    output gva_beat_t      brg_ectl_tx_beat,
    input  logic           ectl_brg_tx_ready,
    input  gva_tx_credit_t ectl_brg_tx_credit,

    // Side E interrupts and status
    output logic                            brg_ectl_irq_valid,
    output logic             [VECTOR_W-1:0] brg_ectl_irq_vector,
    input  logic                            ectl_brg_irq_ready,
    input  gva_link_status_t                ectl_brg_status,

    // Side H RX
    input  logic                       hctl_brg_rx_valid,
    input  gva_beat_t                  hctl_brg_rx_beat,
    input  logic           [BAR_W-1:0] hctl_brg_rx_bar,
    output logic                       brg_hctl_rx_ready,
    output gva_rx_credit_t             brg_hctl_rx_credit,

    // Side H TX
    output logic           brg_hctl_tx_valid,
    output gva_beat_t      brg_hctl_tx_beat,
    input  logic           hctl_brg_tx_ready,
    input  gva_tx_credit_t hctl_brg_tx_credit,

    // Side H interrupts and status
    output logic                            brg_hctl_irq_valid,
    output logic             [VECTOR_W-1:0] brg_hctl_irq_vector,
    input  logic                            hctl_brg_irq_ready,
    input  gva_link_status_t                hctl_brg_status,

    // Key port
    input  logic         kmgr_brg_key_valid,
    output logic         brg_kmgr_key_ready,
    input  logic [  3:0] kmgr_brg_key_context,
    input  logic         kmgr_brg_key_slot,
    input  logic         kmgr_brg_key_zeroize,
    input  logic [255:0] kmgr_brg_key_data
);

  // Context number as the AES engine carries it
  localparam int unsigned AES_CONTEXT_W = $clog2(NUM_CONTEXTS);

  // Reset, RX port opening, RX credits, TX beats and sealed-path events
  logic rst_n_sync;
  logic rxp_enclave_ctl_ready;
  logic rxp_host_ctl_ready;
  logic ectl_rxp_valid;
  logic hctl_rxp_valid;
  logic ectl_rx_nph_valid;
  logic hctl_rx_nph_valid;
  logic [HDR_CREDIT_W-1:0] ectl_rx_nph_count;
  logic [HDR_CREDIT_W-1:0] hctl_rx_nph_count;

  // Posted numbers
  pnum_t rxp_enclave_pnum_next;
  pnum_t rxp_host_pnum_next;
  pnum_t txo_enclave_pnum_done;
  pnum_t txo_host_pnum_done;
  logic  unused_pnum_done;

  assign unused_pnum_done = ^{txo_enclave_pnum_done, txo_host_pnum_done};

  // rx_parse(E) and xlate(E)
  logic                                 rxp_enclave_xlt_valid;
  gva_beat_t                            rxp_enclave_xlt_beat;
  kind_e                                rxp_enclave_xlt_kind;
  logic [BAR_W-1:0]                     rxp_enclave_xlt_bar;
  window_e                              rxp_enclave_xlt_window;
  verdict_e                             rxp_enclave_xlt_verdict;
  pnum_t                                rxp_enclave_xlt_pnum;
  logic                                 xlt_enclave_rxp_ready;
  logic                                 xlt_enclave_rxp_valid;
  gva_beat_t                            xlt_enclave_rxp_beat;
  kind_e                                xlt_enclave_rxp_kind;
  logic [BAR_W-1:0]                     xlt_enclave_rxp_bar;
  window_e                              xlt_enclave_rxp_window;
  verdict_e                             xlt_enclave_rxp_verdict;
  pnum_t                                xlt_enclave_rxp_pnum;
  logic [ADDR_W-1:2]                    xlt_enclave_rxp_address;
  logic                                 xlt_enclave_rxp_sealed;
  logic [SEGMENT_W-1:0]                 xlt_enclave_rxp_segment;
  context_t                             xlt_enclave_rxp_context;
  logic [RECORD_INDEX_W-1:0]            xlt_enclave_rxp_record_index;
  logic                                 rxp_enclave_xlt_ready;
  logic                                 rxp_enclave_xlt_internal;
  logic                                 xlt_enclave_rxp_internal;
  logic                                 rxp_enclave_seal_valid;
  gva_beat_t                            rxp_enclave_seal_beat;
  gva_desc_t                            rxp_enclave_seal_desc;
  logic                                 seal_rxp_enclave_ready;
  logic                                 rxp_enclave_npt_valid;
  gva_desc_t                            rxp_enclave_npt_desc;
  logic                                 npt_rxp_enclave_ready;
  logic                                 rxp_enclave_cpl_valid;
  gva_beat_t                            rxp_enclave_cpl_beat;
  gva_cpl_desc_t                        rxp_enclave_cpl_desc;
  logic                                 cpl_rxp_enclave_ready;
  logic                                 rxp_enclave_svc_valid;
  gva_reg_req_t                         rxp_enclave_svc_req;
  logic                                 svc_rxp_enclave_ready;
  logic                                 rxp_enclave_txo_cpl_valid;
  gva_local_cpl_t                       rxp_enclave_txo_cpl;
  logic                                 txo_rxp_enclave_cpl_ready;
  gva_events_t                          rxp_enclave_svc_events;
  gva_error_log_t                       rxp_enclave_svc_error;

  // rx_parse(H) and xlate(H)
  logic                                 rxp_host_xlt_valid;
  gva_beat_t                            rxp_host_xlt_beat;
  kind_e                                rxp_host_xlt_kind;
  logic [BAR_W-1:0]                     rxp_host_xlt_bar;
  window_e                              rxp_host_xlt_window;
  verdict_e                             rxp_host_xlt_verdict;
  pnum_t                                rxp_host_xlt_pnum;
  logic                                 xlt_host_rxp_ready;
  logic                                 xlt_host_rxp_valid;
  gva_beat_t                            xlt_host_rxp_beat;
  kind_e                                xlt_host_rxp_kind;
  logic [BAR_W-1:0]                     xlt_host_rxp_bar;
  window_e                              xlt_host_rxp_window;
  verdict_e                             xlt_host_rxp_verdict;
  pnum_t                                xlt_host_rxp_pnum;
  logic [ADDR_W-1:2]                    xlt_host_rxp_address;
  logic                                 xlt_host_rxp_sealed;
  logic [SEGMENT_W-1:0]                 xlt_host_rxp_segment;
  context_t                             xlt_host_rxp_context;
  logic [RECORD_INDEX_W-1:0]            xlt_host_rxp_record_index;
  logic                                 rxp_host_xlt_ready;
  logic                                 rxp_host_seal_valid;
  gva_beat_t                            rxp_host_seal_beat;
  gva_desc_t                            rxp_host_seal_desc;
  logic                                 seal_rxp_host_ready;
  logic                                 rxp_host_npt_valid;
  gva_desc_t                            rxp_host_npt_desc;
  logic                                 npt_rxp_host_ready;
  logic                                 rxp_host_cpl_valid;
  gva_beat_t                            rxp_host_cpl_beat;
  gva_cpl_desc_t                        rxp_host_cpl_desc;
  logic                                 cpl_rxp_host_ready;
  logic                                 rxp_host_svc_valid;
  gva_reg_req_t                         rxp_host_svc_req;
  logic                                 svc_rxp_host_ready;
  logic                                 rxp_host_txo_cpl_valid;
  gva_local_cpl_t                       rxp_host_txo_cpl;
  logic                                 txo_rxp_host_cpl_ready;
  gva_events_t                          rxp_host_svc_events;
  gva_error_log_t                       rxp_host_svc_error;
  gva_error_log_t                       seal_outbound_svc_error;
  gva_error_log_t                       seal_inbound_svc_error;

  // Posted stages
  logic                                 seal_outbound_txo_valid;
  gva_beat_t                            seal_outbound_txo_beat;
  gva_desc_t                            seal_outbound_txo_desc;
  logic                                 txo_host_seal_ready;
  gva_events_t                          seal_outbound_svc_events;
  logic                                 seal_inbound_txo_valid;
  gva_beat_t                            seal_inbound_txo_beat;
  gva_desc_t                            seal_inbound_txo_desc;
  logic                                 txo_enclave_seal_ready;
  gva_events_t                          seal_inbound_svc_events;

  // Read paths
  logic                                 npt_outbound_txo_valid;
  gva_desc_t                            npt_outbound_txo_desc;
  logic                                 txo_host_npt_ready;
  logic                                 txo_host_npt_sent_valid;
  logic [7:0]                           txo_host_npt_sent_tag;
  logic                                 txo_host_npt_held_valid;
  logic [7:0]                           txo_host_npt_held_tag;
  logic                                 cpb_outbound_txo_valid;
  gva_beat_t                            cpb_outbound_txo_beat;
  gva_cpl_desc_t                        cpb_outbound_txo_desc;
  logic                                 txo_enclave_cpb_ready;
  gva_events_t                          npt_outbound_requester_events;
  gva_events_t                          npt_outbound_completer_events;
  gva_error_log_t                       npt_outbound_completer_error;
  logic                                 npt_inbound_txo_valid;
  gva_desc_t                            npt_inbound_txo_desc;
  logic                                 txo_enclave_npt_ready;
  logic                                 txo_enclave_npt_sent_valid;
  logic [7:0]                           txo_enclave_npt_sent_tag;
  logic                                 txo_enclave_npt_held_valid;
  logic [7:0]                           txo_enclave_npt_held_tag;
  logic                                 cpb_inbound_txo_valid;
  gva_beat_t                            cpb_inbound_txo_beat;
  gva_cpl_desc_t                        cpb_inbound_txo_desc;
  logic                                 txo_host_cpb_ready;
  gva_events_t                          npt_inbound_requester_events;
  gva_events_t                          npt_inbound_completer_events;
  gva_error_log_t                       npt_inbound_completer_error;

  // tx_order outputs
  logic                                 txo_enclave_ctl_valid;
  gva_beat_t                            txo_enclave_ctl_beat;
  logic                                 txo_enclave_ctl_nullify;
  logic                                 txo_host_ctl_valid;
  gva_beat_t                            txo_host_ctl_beat;
  logic                                 txo_host_ctl_nullify;
  gva_events_t                          txo_enclave_svc_events;
  gva_events_t                          txo_host_svc_events;

  // Register services
  logic                                 svc_enclave_txo_cpl_valid;
  gva_local_cpl_t                       svc_enclave_txo_cpl;
  logic                                 txo_svc_enclave_cpl_ready;
  logic                                 svc_enclave_txo_irq_valid;
  gva_irq_t                             svc_enclave_txo_irq;
  logic                                 txo_svc_enclave_irq_ready;
  logic                                 svc_host_txo_cpl_valid;
  gva_local_cpl_t                       svc_host_txo_cpl;
  logic                                 txo_svc_host_cpl_ready;
  logic                                 svc_host_txo_irq_valid;
  gva_irq_t                             svc_host_txo_irq;
  logic                                 txo_svc_host_irq_ready;
  logic                                 svc_rxp_enclave_credit_nph_valid;
  logic                                 svc_rxp_host_credit_nph_valid;
  gva_rx_credit_t                       rxp_enclave_ctl_credit;
  gva_rx_credit_t                       rxp_host_ctl_credit;
  logic             [NUM_DOORBELLS-1:0] svc_enclave_host_doorbell_ring;
  logic             [NUM_DOORBELLS-1:0] svc_host_enclave_doorbell_ring;
  logic                                 svc_enclave_host_word_valid;
  svc_word_op_t                         svc_enclave_host_word;
  logic                                 svc_host_enclave_word_ready;
  logic                                 svc_host_enclave_word_rsp_valid;
  logic             [             31:0] svc_host_enclave_word_rdata;
  logic                                 svc_host_enclave_word_valid;
  svc_word_op_t                         svc_host_enclave_word;
  logic                                 svc_enclave_host_word_ready;
  logic                                 svc_enclave_host_word_rsp_valid;
  logic             [             31:0] svc_enclave_host_word_rdata;
  svc_counter_view_t                    svc_enclave_host_counter_view;
  svc_counter_view_t                    svc_host_enclave_counter_view;
  gva_xlate_cfg_t                       svc_xlt_enclave_cfg;
  gva_xlate_cfg_t                       svc_xlt_host_cfg;
  gva_xlate_cfg_t                       svc_host_unused_enclave_cfg;
  gva_xlate_cfg_t                       svc_host_unused_host_cfg;
  logic                                 svc_xlt_enclave_table_valid;
  gva_table_req_t                       svc_xlt_enclave_table_req;
  logic                                 xlt_svc_enclave_table_ready;
  logic                                 xlt_svc_enclave_table_rsp_valid;
  logic             [             31:0] xlt_svc_enclave_table_rdata;
  logic                                 svc_xlt_host_table_valid;
  gva_table_req_t                       svc_xlt_host_table_req;
  logic                                 xlt_svc_host_table_ready;
  logic                                 xlt_svc_host_table_rsp_valid;
  logic             [             31:0] xlt_svc_host_table_rdata;
  logic                                 svc_xlt_view_valid;
  gva_table_req_t                       svc_xlt_view_req;
  logic                                 xlt_svc_view_ready;
  logic                                 xlt_svc_view_rsp_valid;
  logic             [             31:0] xlt_svc_view_rdata;
  logic                                 xlt_enclave_unused_view_ready;
  logic                                 xlt_enclave_unused_view_rsp_valid;
  logic             [             31:0] xlt_enclave_unused_view_rdata;
  logic                                 svc_enclave_unused_view_valid;
  gva_table_req_t                       svc_enclave_unused_view_req;
  logic                                 svc_host_unused_table_valid;
  gva_table_req_t                       svc_host_unused_table_req;
  logic                                 svc_host_unused_host_table_valid;
  gva_table_req_t                       svc_host_unused_host_table_req;
  logic                                 svc_npt_tick_us;
  logic             [             15:0] svc_npt_timeout_us;
  logic                                 svc_host_unused_tick_us;
  logic             [             15:0] svc_host_unused_timeout_us;
  logic                                 svc_host_unused_sec_valid;
  gva_sec_req_t                         svc_host_unused_sec_req;
  logic                                 unused_tie_offs;

  assign unused_tie_offs = ^{svc_host_unused_enclave_cfg, svc_host_unused_host_cfg,
      xlt_enclave_unused_view_ready, xlt_enclave_unused_view_rsp_valid,
      xlt_enclave_unused_view_rdata, svc_enclave_unused_view_valid, svc_enclave_unused_view_req,
      svc_host_unused_table_valid, svc_host_unused_table_req, svc_host_unused_host_table_valid,
      svc_host_unused_host_table_req, svc_host_unused_tick_us, svc_host_unused_timeout_us,
      svc_host_unused_sec_valid, svc_host_unused_sec_req};

  // Copy engine links
  logic                                 copy_rxp_valid;
  gva_beat_t                            copy_rxp_beat;
  logic                                 rxp_copy_ready;
  logic                                 rxp_copy_refuse_valid;
  copy_tag_t                            rxp_copy_refuse_tag;
  verdict_e                             rxp_copy_refuse_verdict;
  logic                                 rxp_copy_refuse_write;
  logic                                 copy_npt_valid;
  gva_desc_t                            copy_npt_desc;
  logic                                 npt_copy_ready;
  logic                                 cpb_inbound_copy_valid;
  gva_beat_t                            cpb_inbound_copy_beat;
  gva_cpl_desc_t                        cpb_inbound_copy_desc;
  logic                                 copy_cpb_inbound_ready;
  logic                                 cpb_outbound_copy_valid;
  gva_beat_t                            cpb_outbound_copy_beat;
  gva_cpl_desc_t                        cpb_outbound_copy_desc;
  logic                                 copy_cpb_outbound_ready;
  logic                                 seal_copy_outcome_valid;
  copy_tag_t                            seal_copy_outcome_tag;
  copy_outcome_e                        seal_copy_outcome;
  logic                                 txo_copy_meta_valid;
  copy_tag_t                            txo_copy_meta_tag;
  logic                                 txo_copy_meta_flushed;
  logic                                 copy_txo_valid;
  gva_beat_t                            copy_txo_beat;
  gva_desc_t                            copy_txo_desc;
  logic                                 txo_copy_ready;
  logic                                 copy_svc_rsp_valid;
  logic             [             31:0] copy_svc_rdata;
  logic                                 copy_svc_irq;
  logic             [     VECTOR_W-1:0] copy_svc_irq_vector;
  copy_events_t                         copy_svc_events;

  // Side E ingress
  gva_rx_parse #(
      .SIDE_IS_HOST(1'b0),
      .RECORD_BYTES(RECORD_BYTES)
  ) u_rx_parse_enclave (
      .clk(clk),
      .rst_n(rst_n_sync),
      .ctl_rxp_valid(ectl_rxp_valid),
      .ctl_rxp_beat(ectl_brg_rx_beat),
      .ctl_rxp_bar(ectl_brg_rx_bar),
      .rxp_ctl_ready(rxp_enclave_ctl_ready),
      .rxp_ctl_credit(rxp_enclave_ctl_credit),
      .copy_rxp_valid(copy_rxp_valid),
      .copy_rxp_beat(copy_rxp_beat),
      /* verilator lint_off PINCONNECTEMPTY */
      .rxp_copy_ready(rxp_copy_ready),
      .rxp_xlt_internal(rxp_enclave_xlt_internal),
      /* verilator lint_on PINCONNECTEMPTY */
      .ctl_rxp_status(ectl_brg_status),
      .peer_status(hctl_brg_status),
      .rxp_xlt_valid(rxp_enclave_xlt_valid),
      .rxp_xlt_beat(rxp_enclave_xlt_beat),
      .rxp_xlt_kind(rxp_enclave_xlt_kind),
      .rxp_xlt_bar(rxp_enclave_xlt_bar),
      .rxp_xlt_window(rxp_enclave_xlt_window),
      .rxp_xlt_verdict(rxp_enclave_xlt_verdict),
      .rxp_xlt_pnum(rxp_enclave_xlt_pnum),
      .xlt_rxp_ready(xlt_enclave_rxp_ready),
      .xlt_rxp_valid(xlt_enclave_rxp_valid),
      .xlt_rxp_beat(xlt_enclave_rxp_beat),
      .xlt_rxp_kind(xlt_enclave_rxp_kind),
      .xlt_rxp_bar(xlt_enclave_rxp_bar),
      .xlt_rxp_window(xlt_enclave_rxp_window),
      .xlt_rxp_verdict(xlt_enclave_rxp_verdict),
      .xlt_rxp_pnum(xlt_enclave_rxp_pnum),
      .xlt_rxp_address(xlt_enclave_rxp_address),
      .xlt_rxp_sealed(xlt_enclave_rxp_sealed),
      .xlt_rxp_segment(xlt_enclave_rxp_segment),
      .xlt_rxp_context(xlt_enclave_rxp_context),
      .xlt_rxp_record_index(xlt_enclave_rxp_record_index),
      .xlt_rxp_internal(xlt_enclave_rxp_internal),
      .rxp_xlt_ready(rxp_enclave_xlt_ready),
      .rxp_seal_valid(rxp_enclave_seal_valid),
      .rxp_seal_beat(rxp_enclave_seal_beat),
      .rxp_seal_desc(rxp_enclave_seal_desc),
      .seal_rxp_ready(seal_rxp_enclave_ready),
      .rxp_npt_valid(rxp_enclave_npt_valid),
      .rxp_npt_desc(rxp_enclave_npt_desc),
      .npt_rxp_ready(npt_rxp_enclave_ready),
      .rxp_cpl_valid(rxp_enclave_cpl_valid),
      .rxp_cpl_beat(rxp_enclave_cpl_beat),
      .rxp_cpl_desc(rxp_enclave_cpl_desc),
      .cpl_rxp_ready(cpl_rxp_enclave_ready),
      .rxp_svc_valid(rxp_enclave_svc_valid),
      .rxp_svc_req(rxp_enclave_svc_req),
      .svc_rxp_ready(svc_rxp_enclave_ready),
      .rxp_txo_cpl_valid(rxp_enclave_txo_cpl_valid),
      .rxp_txo_cpl(rxp_enclave_txo_cpl),
      .txo_rxp_cpl_ready(txo_rxp_enclave_cpl_ready),
      .rxp_pnum_next(rxp_enclave_pnum_next),
      .peer_pnum_next(rxp_host_pnum_next),
      .rxp_svc_events(rxp_enclave_svc_events),
      .rxp_svc_error(rxp_enclave_svc_error),
      /* verilator lint_off PINCONNECTEMPTY */
      .rxp_copy_refuse_valid(rxp_copy_refuse_valid),
      .rxp_copy_refuse_tag(rxp_copy_refuse_tag),
      .rxp_copy_refuse_verdict(rxp_copy_refuse_verdict),
      .rxp_copy_refuse_write(rxp_copy_refuse_write)
      /* verilator lint_on PINCONNECTEMPTY */
  );

  gva_xlate #(
      .SIDE_IS_HOST(1'b0),
      .RECORD_BYTES(RECORD_BYTES)
  ) u_xlate_enclave (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rxp_xlt_valid(rxp_enclave_xlt_valid),
      .rxp_xlt_beat(rxp_enclave_xlt_beat),
      .rxp_xlt_kind(rxp_enclave_xlt_kind),
      .rxp_xlt_bar(rxp_enclave_xlt_bar),
      .rxp_xlt_window(rxp_enclave_xlt_window),
      .rxp_xlt_verdict(rxp_enclave_xlt_verdict),
      .rxp_xlt_pnum(rxp_enclave_xlt_pnum),
      .rxp_xlt_internal(rxp_enclave_xlt_internal),
      .xlt_rxp_ready(xlt_enclave_rxp_ready),
      .xlt_rxp_valid(xlt_enclave_rxp_valid),
      .xlt_rxp_beat(xlt_enclave_rxp_beat),
      .xlt_rxp_kind(xlt_enclave_rxp_kind),
      .xlt_rxp_bar(xlt_enclave_rxp_bar),
      .xlt_rxp_window(xlt_enclave_rxp_window),
      .xlt_rxp_verdict(xlt_enclave_rxp_verdict),
      .xlt_rxp_pnum(xlt_enclave_rxp_pnum),
      .xlt_rxp_address(xlt_enclave_rxp_address),
      .xlt_rxp_sealed(xlt_enclave_rxp_sealed),
      .xlt_rxp_segment(xlt_enclave_rxp_segment),
      .xlt_rxp_context(xlt_enclave_rxp_context),
      .xlt_rxp_record_index(xlt_enclave_rxp_record_index),
      /* verilator lint_off PINCONNECTEMPTY */
      .xlt_rxp_internal(xlt_enclave_rxp_internal),
      /* verilator lint_on PINCONNECTEMPTY */
      .rxp_xlt_ready(rxp_enclave_xlt_ready),
      .svc_xlt_cfg(svc_xlt_enclave_cfg),
      .svc_xlt_table_valid(svc_xlt_enclave_table_valid),
      .svc_xlt_table_req(svc_xlt_enclave_table_req),
      .xlt_svc_table_ready(xlt_svc_enclave_table_ready),
      .xlt_svc_table_rsp_valid(xlt_svc_enclave_table_rsp_valid),
      .xlt_svc_table_rdata(xlt_svc_enclave_table_rdata),
      .svc_xlt_view_valid(1'b0),
      .svc_xlt_view_req('0),
      .xlt_svc_view_ready(xlt_enclave_unused_view_ready),
      .xlt_svc_view_rsp_valid(xlt_enclave_unused_view_rsp_valid),
      .xlt_svc_view_rdata(xlt_enclave_unused_view_rdata)
  );

  // Side H ingress
  gva_rx_parse #(
      .SIDE_IS_HOST(1'b1)
  ) u_rx_parse_host (
      .clk(clk),
      .rst_n(rst_n_sync),
      .ctl_rxp_valid(hctl_rxp_valid),
      .ctl_rxp_beat(hctl_brg_rx_beat),
      .ctl_rxp_bar(hctl_brg_rx_bar),
      .rxp_ctl_ready(rxp_host_ctl_ready),
      .rxp_ctl_credit(rxp_host_ctl_credit),
      .copy_rxp_valid(1'b0),
      .copy_rxp_beat('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .rxp_copy_ready(),
      .rxp_xlt_internal(),
      /* verilator lint_on PINCONNECTEMPTY */
      .ctl_rxp_status(hctl_brg_status),
      .peer_status(ectl_brg_status),
      .rxp_xlt_valid(rxp_host_xlt_valid),
      .rxp_xlt_beat(rxp_host_xlt_beat),
      .rxp_xlt_kind(rxp_host_xlt_kind),
      .rxp_xlt_bar(rxp_host_xlt_bar),
      .rxp_xlt_window(rxp_host_xlt_window),
      .rxp_xlt_verdict(rxp_host_xlt_verdict),
      .rxp_xlt_pnum(rxp_host_xlt_pnum),
      .xlt_rxp_ready(xlt_host_rxp_ready),
      .xlt_rxp_valid(xlt_host_rxp_valid),
      .xlt_rxp_beat(xlt_host_rxp_beat),
      .xlt_rxp_kind(xlt_host_rxp_kind),
      .xlt_rxp_bar(xlt_host_rxp_bar),
      .xlt_rxp_window(xlt_host_rxp_window),
      .xlt_rxp_verdict(xlt_host_rxp_verdict),
      .xlt_rxp_pnum(xlt_host_rxp_pnum),
      .xlt_rxp_address(xlt_host_rxp_address),
      .xlt_rxp_sealed(xlt_host_rxp_sealed),
      .xlt_rxp_segment(xlt_host_rxp_segment),
      .xlt_rxp_context(xlt_host_rxp_context),
      .xlt_rxp_record_index(xlt_host_rxp_record_index),
      .xlt_rxp_internal(1'b0),
      .rxp_xlt_ready(rxp_host_xlt_ready),
      .rxp_seal_valid(rxp_host_seal_valid),
      .rxp_seal_beat(rxp_host_seal_beat),
      .rxp_seal_desc(rxp_host_seal_desc),
      .seal_rxp_ready(seal_rxp_host_ready),
      .rxp_npt_valid(rxp_host_npt_valid),
      .rxp_npt_desc(rxp_host_npt_desc),
      .npt_rxp_ready(npt_rxp_host_ready),
      .rxp_cpl_valid(rxp_host_cpl_valid),
      .rxp_cpl_beat(rxp_host_cpl_beat),
      .rxp_cpl_desc(rxp_host_cpl_desc),
      .cpl_rxp_ready(cpl_rxp_host_ready),
      .rxp_svc_valid(rxp_host_svc_valid),
      .rxp_svc_req(rxp_host_svc_req),
      .svc_rxp_ready(svc_rxp_host_ready),
      .rxp_txo_cpl_valid(rxp_host_txo_cpl_valid),
      .rxp_txo_cpl(rxp_host_txo_cpl),
      .txo_rxp_cpl_ready(txo_rxp_host_cpl_ready),
      .rxp_pnum_next(rxp_host_pnum_next),
      .peer_pnum_next(rxp_enclave_pnum_next),
      .rxp_svc_events(rxp_host_svc_events),
      .rxp_svc_error(rxp_host_svc_error),
      /* verilator lint_off PINCONNECTEMPTY */
      .rxp_copy_refuse_valid(),
      .rxp_copy_refuse_tag(),
      .rxp_copy_refuse_verdict(),
      .rxp_copy_refuse_write()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  gva_xlate #(
      .SIDE_IS_HOST(1'b1),
      .RECORD_BYTES(RECORD_BYTES)
  ) u_xlate_host (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rxp_xlt_valid(rxp_host_xlt_valid),
      .rxp_xlt_beat(rxp_host_xlt_beat),
      .rxp_xlt_kind(rxp_host_xlt_kind),
      .rxp_xlt_bar(rxp_host_xlt_bar),
      .rxp_xlt_window(rxp_host_xlt_window),
      .rxp_xlt_verdict(rxp_host_xlt_verdict),
      .rxp_xlt_pnum(rxp_host_xlt_pnum),
      .rxp_xlt_internal(1'b0),
      .xlt_rxp_ready(xlt_host_rxp_ready),
      .xlt_rxp_valid(xlt_host_rxp_valid),
      .xlt_rxp_beat(xlt_host_rxp_beat),
      .xlt_rxp_kind(xlt_host_rxp_kind),
      .xlt_rxp_bar(xlt_host_rxp_bar),
      .xlt_rxp_window(xlt_host_rxp_window),
      .xlt_rxp_verdict(xlt_host_rxp_verdict),
      .xlt_rxp_pnum(xlt_host_rxp_pnum),
      .xlt_rxp_address(xlt_host_rxp_address),
      .xlt_rxp_sealed(xlt_host_rxp_sealed),
      .xlt_rxp_segment(xlt_host_rxp_segment),
      .xlt_rxp_context(xlt_host_rxp_context),
      .xlt_rxp_record_index(xlt_host_rxp_record_index),
      /* verilator lint_off PINCONNECTEMPTY */
      .xlt_rxp_internal(),
      /* verilator lint_on PINCONNECTEMPTY */
      .rxp_xlt_ready(rxp_host_xlt_ready),
      .svc_xlt_cfg(svc_xlt_host_cfg),
      .svc_xlt_table_valid(svc_xlt_host_table_valid),
      .svc_xlt_table_req(svc_xlt_host_table_req),
      .xlt_svc_table_ready(xlt_svc_host_table_ready),
      .xlt_svc_table_rsp_valid(xlt_svc_host_table_rsp_valid),
      .xlt_svc_table_rdata(xlt_svc_host_table_rdata),
      .svc_xlt_view_valid(svc_xlt_view_valid),
      .svc_xlt_view_req(svc_xlt_view_req),
      .xlt_svc_view_ready(xlt_svc_view_ready),
      .xlt_svc_view_rsp_valid(xlt_svc_view_rsp_valid),
      .xlt_svc_view_rdata(xlt_svc_view_rdata)
  );

  // Sealed path
  logic                   out_keys_lookup_valid;
  logic                   keys_out_lookup_ready;
  gva_key_lookup_t        out_keys_lookup;
  logic                   keys_out_result_valid;
  gva_key_result_t        keys_seal_result;
  logic                   out_keys_record_done;
  context_t               out_keys_record_context;
  logic                   out_keys_issue_busy;
  context_t               out_keys_issue_context;
  logic                   inb_keys_lookup_valid;
  logic                   keys_inb_lookup_ready;
  gva_key_lookup_t        inb_keys_lookup;
  logic                   keys_inb_result_valid;
  logic                   inb_keys_release_valid;
  gva_slot_ref_t          inb_keys_release;
  logic [NUM_CONTEXTS-1:0] keys_seal_zeroize;
  logic                   keys_aes_hold;
  logic                   svc_sec_valid;
  gva_sec_req_t           svc_sec_req;
  logic                   keys_svc_rsp_valid;
  logic            [31:0] keys_svc_rdata;
  logic                   seal_svc_rsp_valid;
  logic            [31:0] seal_svc_rdata;
  gva_sec_events_t        keys_svc_sec_events;
  gva_sec_events_t        seal_svc_sec_events;
  gva_sec_events_t        sec_svc_events;

  // AES engine
  logic     seal_aes_out_valid;
  logic     aes_out_ready;
  aes_req_t seal_aes_out_req;
  logic     aes_seal_out_rsp_valid;
  aes_rsp_t aes_seal_out_rsp;
  logic     seal_aes_in_valid;
  logic     aes_in_ready;
  aes_req_t seal_aes_in_req;
  logic     aes_seal_in_rsp_valid;
  aes_rsp_t aes_seal_in_rsp;
  logic     keys_aes_req_valid;
  logic     aes_keys_req_ready;
  aes_req_t keys_aes_req;
  logic     aes_keys_rsp_valid;
  aes_rsp_t aes_keys_rsp;
  logic     aes_keys_rd_valid;
  logic     [AES_CONTEXT_W-1:0] aes_keys_rd_context;
  logic     aes_keys_rd_slot;
  logic [255:0] keys_aes_rd_key;
  logic     keys_aes_rd_slot_valid;

  // AES engine
  gva_aes_ctr #(
      .NUM_CONTEXTS(NUM_CONTEXTS)
  ) u_aes (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .out_aes_req_valid     (seal_aes_out_valid),
      .aes_out_req_ready     (aes_out_ready),
      .out_aes_req           (seal_aes_out_req),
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

  // GHASH engine
  logic               seal_ghash_out_valid;
  gva_ghash_out_blk_t seal_ghash_out_blk;
  logic               ghash_out_blk_ready;
  gva_ghash_key_t     seal_ghash_out_key;
  gva_ghash_word_t    seal_ghash_out_ekj0;
  gva_ghash_word_t    seal_ghash_out_restore;
  logic               ghash_out_tag_valid;
  gva_ghash_word_t    ghash_out_tag;
  logic               ghash_out_save_valid;
  gva_ghash_word_t    ghash_out_save_state;
  logic               seal_ghash_inb_valid;
  gva_ghash_blk_t     seal_ghash_inb_blk;
  logic               ghash_inb_blk_ready;
  gva_ghash_key_t     seal_ghash_inb_key;
  gva_ghash_word_t    seal_ghash_inb_ekj0;
  gva_ghash_word_t    seal_ghash_inb_expected;
  logic               ghash_inb_result_valid;
  gva_ghash_result_t  ghash_inb_result;

  // Sealed-read verifier links
  logic                                npt_rd_record_valid;
  gva_rd_record_t                      npt_rd_record;
  logic                                rd_npt_record_ready;
  logic                                npt_rd_line_valid;
  gva_rd_line_t                        npt_rd_line;
  logic                                rd_npt_line_ready;
  logic                                rd_npt_result_valid;
  gva_rd_result_t                      rd_npt_result;
  logic                                npt_rd_result_ready;
  logic                                npt_rd_release_valid;
  tag_index_t                          npt_rd_release_tag;
  logic               [NUM_TAGS-1:0]   rd_npt_busy;
  logic                                cpb_rd_keystream_read;
  logic               [KEYSTREAM_ADDR_W-1:0] cpb_rd_keystream_addr;
  logic               [  DATA_W-1:0]   rd_cpb_keystream_data;
  logic                                rd_keys_lookup_valid;
  logic                                keys_rd_lookup_ready;
  gva_key_lookup_t                     rd_keys_lookup;
  logic                                keys_rd_result_valid;
  logic                                rd_keys_release_valid;
  gva_slot_ref_t                       rd_keys_release;
  logic                                rd_ghash_blk_valid;
  gva_ghash_out_blk_t                  rd_ghash_blk;
  logic                                ghash_rd_blk_ready;
  gva_ghash_key_t                      rd_ghash_key;
  gva_ghash_word_t                     rd_ghash_ekj0;
  gva_ghash_word_t                     rd_ghash_expected_tag;
  gva_ghash_word_t                     rd_ghash_restore_state;
  logic                                ghash_rd_result_valid;
  gva_ghash_result_t                   ghash_rd_result;
  logic                                ghash_rd_save_valid;
  gva_ghash_word_t                     ghash_rd_save_state;

  gva_ghash u_ghash (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .out_ghash_blk_valid    (seal_ghash_out_valid),
      .out_ghash_blk          (seal_ghash_out_blk),
      .ghash_out_blk_ready    (ghash_out_blk_ready),
      .out_ghash_key          (seal_ghash_out_key),
      .out_ghash_ekj0         (seal_ghash_out_ekj0),
      .out_ghash_restore_state(seal_ghash_out_restore),
      .ghash_out_tag_valid    (ghash_out_tag_valid),
      .ghash_out_tag          (ghash_out_tag),
      .ghash_out_save_valid   (ghash_out_save_valid),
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
      .ghash_rd_save_state    (ghash_rd_save_state)
  );

  // Keys, epochs and counters
  gva_keys #(
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS),
      .RECORD_BYTES    (RECORD_BYTES)
  ) u_keys (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .kmgr_keys_valid        (kmgr_brg_key_valid),
      .keys_kmgr_ready        (brg_kmgr_key_ready),
      .kmgr_keys_write        ('{context_id: kmgr_brg_key_context, slot: kmgr_brg_key_slot,
                                 zeroize: kmgr_brg_key_zeroize, key: kmgr_brg_key_data}),
      .enclave_link_up        (ectl_brg_status.link_up),
      .tick_us                (svc_npt_tick_us),
      .aes_keys_rd_valid      (aes_keys_rd_valid),
      .aes_keys_rd_context    (context_t'(aes_keys_rd_context)),
      .aes_keys_rd_slot       (aes_keys_rd_slot),
      .keys_aes_rd_key        (keys_aes_rd_key),
      .keys_aes_rd_slot_valid (keys_aes_rd_slot_valid),
      .keys_aes_req_valid     (keys_aes_req_valid),
      .aes_keys_req_ready     (aes_keys_req_ready),
      .keys_aes_req           (keys_aes_req),
      .aes_keys_rsp_valid     (aes_keys_rsp_valid),
      .aes_keys_rsp           (aes_keys_rsp),
      .keys_aes_hold          (keys_aes_hold),
      .out_keys_lookup_valid  (out_keys_lookup_valid),
      .keys_out_lookup_ready  (keys_out_lookup_ready),
      .out_keys_lookup        (out_keys_lookup),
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

  // Outbound sealing, inbound records, quarantine and their registers
  logic sea_npt_verify_waiting;

  gva_seal #(
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .NUM_TAGS        (NUM_TAGS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS),
      .RECORD_BYTES    (RECORD_BYTES)
  ) u_seal (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .rxp_enclave_seal_valid (rxp_enclave_seal_valid),
      .rxp_enclave_seal_beat  (rxp_enclave_seal_beat),
      .rxp_enclave_seal_desc  (rxp_enclave_seal_desc),
      .seal_rxp_enclave_ready (seal_rxp_enclave_ready),
      .seal_host_txo_valid    (seal_outbound_txo_valid),
      .seal_host_txo_beat     (seal_outbound_txo_beat),
      .seal_host_txo_desc     (seal_outbound_txo_desc),
      .txo_host_seal_ready    (txo_host_seal_ready),
      .rxp_host_seal_valid    (rxp_host_seal_valid),
      .rxp_host_seal_beat     (rxp_host_seal_beat),
      .rxp_host_seal_desc     (rxp_host_seal_desc),
      .seal_rxp_host_ready    (seal_rxp_host_ready),
      .seal_enclave_txo_valid (seal_inbound_txo_valid),
      .seal_enclave_txo_beat  (seal_inbound_txo_beat),
      .seal_enclave_txo_desc  (seal_inbound_txo_desc),
      .txo_enclave_seal_ready (txo_enclave_seal_ready),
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
      .sea_npt_verify_waiting (sea_npt_verify_waiting),
      .metadata_base          (svc_xlt_enclave_cfg.metadata_base),
      .metadata_size_log2     (svc_xlt_enclave_cfg.metadata_size_log2),
      .host_link_up           (hctl_brg_status.link_up),
      .tick_us                (svc_npt_tick_us),
      .out_keys_lookup_valid  (out_keys_lookup_valid),
      .keys_out_lookup_ready  (keys_out_lookup_ready),
      .out_keys_lookup        (out_keys_lookup),
      .keys_out_result_valid  (keys_out_result_valid),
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
      .aes_out_req_ready      (aes_out_ready),
      .out_aes_req            (seal_aes_out_req),
      .aes_out_rsp_valid      (aes_seal_out_rsp_valid),
      .aes_out_rsp            (aes_seal_out_rsp),
      .in_aes_req_valid       (seal_aes_in_valid),
      .aes_in_req_ready       (aes_in_ready),
      .in_aes_req             (seal_aes_in_req),
      .aes_in_rsp_valid       (aes_seal_in_rsp_valid),
      .aes_in_rsp             (aes_seal_in_rsp),
      .out_ghash_blk_valid    (seal_ghash_out_valid),
      .out_ghash_blk          (seal_ghash_out_blk),
      .ghash_out_blk_ready    (ghash_out_blk_ready),
      .out_ghash_key          (seal_ghash_out_key),
      .out_ghash_ekj0         (seal_ghash_out_ekj0),
      .out_ghash_restore_state(seal_ghash_out_restore),
      .ghash_out_tag_valid    (ghash_out_tag_valid),
      .ghash_out_tag          (ghash_out_tag),
      .ghash_out_save_valid   (ghash_out_save_valid),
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
      .seal_enclave_svc_events(seal_outbound_svc_events),
      .seal_enclave_svc_error (seal_outbound_svc_error),
      .seal_host_svc_events   (seal_inbound_svc_events),
      .seal_host_svc_error    (seal_inbound_svc_error),
      /* verilator lint_off PINCONNECTEMPTY */
      .seal_copy_outcome_valid(seal_copy_outcome_valid),
      .seal_copy_outcome_tag  (seal_copy_outcome_tag),
      .seal_copy_outcome      (seal_copy_outcome)
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Outbound reads, requester E and completer H
  gva_read_dir #(
      .NUM_TAGS    (NUM_TAGS),
      .RECORD_BYTES(RECORD_BYTES),
      .SEALED_READS(1'b1)
  ) u_read_outbound (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rxp_npt_valid(rxp_enclave_npt_valid),
      .rxp_npt_desc(rxp_enclave_npt_desc),
      .npt_rxp_ready(npt_rxp_enclave_ready),
      .copy_npt_valid(1'b0),
      .copy_npt_desc('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .npt_copy_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .npt_txo_valid(npt_outbound_txo_valid),
      .npt_txo_desc(npt_outbound_txo_desc),
      .txo_npt_ready(txo_host_npt_ready),
      .txo_npt_sent_valid(txo_host_npt_sent_valid),
      .txo_npt_sent_tag(txo_host_npt_sent_tag),
      .txo_npt_held_valid(txo_host_npt_held_valid),
      .txo_npt_held_tag(txo_host_npt_held_tag),
      .rxp_cpl_valid(rxp_host_cpl_valid),
      .rxp_cpl_beat(rxp_host_cpl_beat),
      .rxp_cpl_desc(rxp_host_cpl_desc),
      .cpl_rxp_ready(cpl_rxp_host_ready),
      .cpb_txo_valid(cpb_outbound_txo_valid),
      .cpb_txo_beat(cpb_outbound_txo_beat),
      .cpb_txo_desc(cpb_outbound_txo_desc),
      .txo_cpb_ready(txo_enclave_cpb_ready),
      /* verilator lint_off PINCONNECTEMPTY */
      .cpb_copy_valid(cpb_outbound_copy_valid),
      .cpb_copy_beat(cpb_outbound_copy_beat),
      .cpb_copy_desc(cpb_outbound_copy_desc),
      /* verilator lint_on PINCONNECTEMPTY */
      .copy_cpb_ready(copy_cpb_outbound_ready),
      .requester_status(ectl_brg_status),
      .completer_status(hctl_brg_status),
      .completer_pnum_next(rxp_host_pnum_next),
      .svc_npt_tick_us(svc_npt_tick_us),
      .svc_npt_timeout_us(svc_npt_timeout_us),
      .npt_requester_events(npt_outbound_requester_events),
      .npt_completer_events(npt_outbound_completer_events),
      .npt_completer_error(npt_outbound_completer_error),
      .metadata_base(svc_xlt_enclave_cfg.metadata_base),
      .metadata_size_log2(svc_xlt_enclave_cfg.metadata_size_log2),
      .npt_rd_record_valid(npt_rd_record_valid),
      .npt_rd_record(npt_rd_record),
      .rd_npt_record_ready(rd_npt_record_ready),
      .sea_npt_verify_waiting(sea_npt_verify_waiting),
      .npt_rd_line_valid(npt_rd_line_valid),
      .npt_rd_line(npt_rd_line),
      .rd_npt_line_ready(rd_npt_line_ready),
      .rd_npt_result_valid(rd_npt_result_valid),
      .rd_npt_result(rd_npt_result),
      .npt_rd_result_ready(npt_rd_result_ready),
      .npt_rd_release_valid(npt_rd_release_valid),
      .npt_rd_release_tag(npt_rd_release_tag),
      .rd_npt_busy(rd_npt_busy),
      .cpb_rd_keystream_read(cpb_rd_keystream_read),
      .cpb_rd_keystream_addr(cpb_rd_keystream_addr),
      .rd_cpb_keystream_data(rd_cpb_keystream_data)
  );

  // Inbound reads, requester H and completer E
  logic                                      inbound_unused_record_valid;
  gva_read_pkg::gva_rd_record_t              inbound_unused_record;
  logic                                      inbound_unused_line_valid;
  gva_read_pkg::gva_rd_line_t                inbound_unused_line;
  logic                                      inbound_unused_result_ready;
  logic                                      inbound_unused_release_valid;
  gva_read_pkg::tag_index_t                  inbound_unused_release_tag;
  logic                                      inbound_unused_keystream_read;
  logic [gva_read_pkg::KEYSTREAM_ADDR_W-1:0] inbound_unused_keystream_addr;
  logic                                      unused_inbound_reads;

  assign unused_inbound_reads = ^{inbound_unused_record_valid, inbound_unused_record,
      inbound_unused_line_valid, inbound_unused_line, inbound_unused_result_ready,
      inbound_unused_release_valid, inbound_unused_release_tag, inbound_unused_keystream_read,
      inbound_unused_keystream_addr};

  gva_read_dir #(
      .NUM_TAGS    (NUM_TAGS),
      .RECORD_BYTES(RECORD_BYTES),
      .SEALED_READS(1'b0)
  ) u_read_inbound (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rxp_npt_valid(rxp_host_npt_valid),
      .rxp_npt_desc(rxp_host_npt_desc),
      .npt_rxp_ready(npt_rxp_host_ready),
      .copy_npt_valid(copy_npt_valid),
      .copy_npt_desc(copy_npt_desc),
      /* verilator lint_off PINCONNECTEMPTY */
      .npt_copy_ready(npt_copy_ready),
      /* verilator lint_on PINCONNECTEMPTY */
      .npt_txo_valid(npt_inbound_txo_valid),
      .npt_txo_desc(npt_inbound_txo_desc),
      .txo_npt_ready(txo_enclave_npt_ready),
      .txo_npt_sent_valid(txo_enclave_npt_sent_valid),
      .txo_npt_sent_tag(txo_enclave_npt_sent_tag),
      .txo_npt_held_valid(txo_enclave_npt_held_valid),
      .txo_npt_held_tag(txo_enclave_npt_held_tag),
      .rxp_cpl_valid(rxp_enclave_cpl_valid),
      .rxp_cpl_beat(rxp_enclave_cpl_beat),
      .rxp_cpl_desc(rxp_enclave_cpl_desc),
      .cpl_rxp_ready(cpl_rxp_enclave_ready),
      .cpb_txo_valid(cpb_inbound_txo_valid),
      .cpb_txo_beat(cpb_inbound_txo_beat),
      .cpb_txo_desc(cpb_inbound_txo_desc),
      .txo_cpb_ready(txo_host_cpb_ready),
      /* verilator lint_off PINCONNECTEMPTY */
      .cpb_copy_valid(cpb_inbound_copy_valid),
      .cpb_copy_beat(cpb_inbound_copy_beat),
      .cpb_copy_desc(cpb_inbound_copy_desc),
      /* verilator lint_on PINCONNECTEMPTY */
      .copy_cpb_ready(copy_cpb_inbound_ready),
      .requester_status(hctl_brg_status),
      .completer_status(ectl_brg_status),
      .completer_pnum_next(rxp_enclave_pnum_next),
      .svc_npt_tick_us(svc_npt_tick_us),
      .svc_npt_timeout_us(svc_npt_timeout_us),
      .npt_requester_events(npt_inbound_requester_events),
      .npt_completer_events(npt_inbound_completer_events),
      .npt_completer_error(npt_inbound_completer_error),
      .metadata_base('0),
      .metadata_size_log2('0),
      .npt_rd_record_valid(inbound_unused_record_valid),
      .npt_rd_record(inbound_unused_record),
      .rd_npt_record_ready(1'b0),
      .sea_npt_verify_waiting(1'b0),
      .npt_rd_line_valid(inbound_unused_line_valid),
      .npt_rd_line(inbound_unused_line),
      .rd_npt_line_ready(1'b1),
      .rd_npt_result_valid(1'b0),
      .rd_npt_result('0),
      .npt_rd_result_ready(inbound_unused_result_ready),
      .npt_rd_release_valid(inbound_unused_release_valid),
      .npt_rd_release_tag(inbound_unused_release_tag),
      .rd_npt_busy('0),
      .cpb_rd_keystream_read(inbound_unused_keystream_read),
      .cpb_rd_keystream_addr(inbound_unused_keystream_addr),
      .rd_cpb_keystream_data('0)
  );

  // Side E egress
  gva_tx_order #(
      .SIDE_IS_HOST(1'b0)
  ) u_tx_order_enclave (
      .clk(clk),
      .rst_n(rst_n_sync),
      .seal_txo_valid(seal_inbound_txo_valid),
      .seal_txo_beat(seal_inbound_txo_beat),
      .seal_txo_desc(seal_inbound_txo_desc),
      .txo_seal_ready(txo_enclave_seal_ready),
      .copy_txo_valid(copy_txo_valid),
      .copy_txo_beat(copy_txo_beat),
      .copy_txo_desc(copy_txo_desc),
      /* verilator lint_off PINCONNECTEMPTY */
      .txo_copy_ready(txo_copy_ready),
      /* verilator lint_on PINCONNECTEMPTY */
      .npt_txo_valid(npt_inbound_txo_valid),
      .npt_txo_desc(npt_inbound_txo_desc),
      .txo_npt_ready(txo_enclave_npt_ready),
      .txo_npt_sent_valid(txo_enclave_npt_sent_valid),
      .txo_npt_sent_tag(txo_enclave_npt_sent_tag),
      .txo_npt_held_valid(txo_enclave_npt_held_valid),
      .txo_npt_held_tag(txo_enclave_npt_held_tag),
      .cpb_txo_valid(cpb_outbound_txo_valid),
      .cpb_txo_beat(cpb_outbound_txo_beat),
      .cpb_txo_desc(cpb_outbound_txo_desc),
      .txo_cpb_ready(txo_enclave_cpb_ready),
      .rxp_txo_cpl_valid(rxp_enclave_txo_cpl_valid),
      .rxp_txo_cpl(rxp_enclave_txo_cpl),
      .txo_rxp_cpl_ready(txo_rxp_enclave_cpl_ready),
      .svc_txo_cpl_valid(svc_enclave_txo_cpl_valid),
      .svc_txo_cpl(svc_enclave_txo_cpl),
      .txo_svc_cpl_ready(txo_svc_enclave_cpl_ready),
      .svc_txo_irq_valid(svc_enclave_txo_irq_valid),
      .svc_txo_irq(svc_enclave_txo_irq),
      .txo_svc_irq_ready(txo_svc_enclave_irq_ready),
      .txo_ctl_valid(txo_enclave_ctl_valid),
      .txo_ctl_beat(txo_enclave_ctl_beat),
      .txo_ctl_nullify(txo_enclave_ctl_nullify),
      .ctl_txo_ready(ectl_brg_tx_ready),
      .txo_ctl_irq_valid(brg_ectl_irq_valid),
      .txo_ctl_irq_vector(brg_ectl_irq_vector),
      .ctl_txo_irq_ready(ectl_brg_irq_ready),
      .ctl_txo_credit(ectl_brg_tx_credit),
      .ctl_txo_status(ectl_brg_status),
      .txo_pnum_done(txo_enclave_pnum_done),
      /* verilator lint_off PINCONNECTEMPTY */
      .txo_copy_meta_valid(),
      .txo_copy_meta_tag(),
      .txo_copy_meta_flushed(),
      /* verilator lint_on PINCONNECTEMPTY */
      .txo_svc_events(txo_enclave_svc_events)
  );

  // Side H egress
  gva_tx_order #(
      .SIDE_IS_HOST(1'b1)
  ) u_tx_order_host (
      .clk(clk),
      .rst_n(rst_n_sync),
      .seal_txo_valid(seal_outbound_txo_valid),
      .seal_txo_beat(seal_outbound_txo_beat),
      .seal_txo_desc(seal_outbound_txo_desc),
      .txo_seal_ready(txo_host_seal_ready),
      .copy_txo_valid(1'b0),
      .copy_txo_beat('0),
      .copy_txo_desc('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .txo_copy_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .npt_txo_valid(npt_outbound_txo_valid),
      .npt_txo_desc(npt_outbound_txo_desc),
      .txo_npt_ready(txo_host_npt_ready),
      .txo_npt_sent_valid(txo_host_npt_sent_valid),
      .txo_npt_sent_tag(txo_host_npt_sent_tag),
      .txo_npt_held_valid(txo_host_npt_held_valid),
      .txo_npt_held_tag(txo_host_npt_held_tag),
      .cpb_txo_valid(cpb_inbound_txo_valid),
      .cpb_txo_beat(cpb_inbound_txo_beat),
      .cpb_txo_desc(cpb_inbound_txo_desc),
      .txo_cpb_ready(txo_host_cpb_ready),
      .rxp_txo_cpl_valid(rxp_host_txo_cpl_valid),
      .rxp_txo_cpl(rxp_host_txo_cpl),
      .txo_rxp_cpl_ready(txo_rxp_host_cpl_ready),
      .svc_txo_cpl_valid(svc_host_txo_cpl_valid),
      .svc_txo_cpl(svc_host_txo_cpl),
      .txo_svc_cpl_ready(txo_svc_host_cpl_ready),
      .svc_txo_irq_valid(svc_host_txo_irq_valid),
      .svc_txo_irq(svc_host_txo_irq),
      .txo_svc_irq_ready(txo_svc_host_irq_ready),
      .txo_ctl_valid(txo_host_ctl_valid),
      .txo_ctl_beat(txo_host_ctl_beat),
      .txo_ctl_nullify(txo_host_ctl_nullify),
      .ctl_txo_ready(hctl_brg_tx_ready),
      .txo_ctl_irq_valid(brg_hctl_irq_valid),
      .txo_ctl_irq_vector(brg_hctl_irq_vector),
      .ctl_txo_irq_ready(hctl_brg_irq_ready),
      .ctl_txo_credit(hctl_brg_tx_credit),
      .ctl_txo_status(hctl_brg_status),
      .txo_pnum_done(txo_host_pnum_done),
      /* verilator lint_off PINCONNECTEMPTY */
      .txo_copy_meta_valid(txo_copy_meta_valid),
      .txo_copy_meta_tag(txo_copy_meta_tag),
      .txo_copy_meta_flushed(txo_copy_meta_flushed),
      /* verilator lint_on PINCONNECTEMPTY */
      .txo_svc_events(txo_host_svc_events)
  );

  gva_bridge_glue u_glue (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(rst_n_sync),
      .ectl_rx_valid(ectl_brg_rx_valid),
      .hctl_rx_valid(hctl_brg_rx_valid),
      .rxp_enclave_valid(ectl_rxp_valid),
      .rxp_host_valid(hctl_rxp_valid),
      .rxp_enclave_ready(rxp_enclave_ctl_ready),
      .rxp_host_ready(rxp_host_ctl_ready),
      .ectl_rx_ready(brg_ectl_rx_ready),
      .hctl_rx_ready(brg_hctl_rx_ready),
      .rxp_enclave_nph_valid(rxp_enclave_ctl_credit.nph_valid),
      .rxp_enclave_nph_count(rxp_enclave_ctl_credit.nph_count),
      .rxp_host_nph_valid(rxp_host_ctl_credit.nph_valid),
      .rxp_host_nph_count(rxp_host_ctl_credit.nph_count),
      .svc_enclave_nph_valid(svc_rxp_enclave_credit_nph_valid),
      .svc_host_nph_valid(svc_rxp_host_credit_nph_valid),
      .ectl_rx_nph_valid(ectl_rx_nph_valid),
      .ectl_rx_nph_count(ectl_rx_nph_count),
      .hctl_rx_nph_valid(hctl_rx_nph_valid),
      .hctl_rx_nph_count(hctl_rx_nph_count),
      .keys_sec_events(keys_svc_sec_events),
      .seal_sec_events(seal_svc_sec_events),
      .sec_events(sec_svc_events)
  );

  // TX streams, nullify valid with eop, and RX credits with the NPH of register reads: fields
  // wired into the port structures
  always_comb begin
    brg_ectl_tx_beat = txo_enclave_ctl_beat;
    brg_ectl_tx_beat.nullify = txo_enclave_ctl_nullify;
    brg_hctl_tx_beat = txo_host_ctl_beat;
    brg_hctl_tx_beat.nullify = txo_host_ctl_nullify;
    brg_ectl_rx_credit = rxp_enclave_ctl_credit;
    brg_ectl_rx_credit.nph_valid = ectl_rx_nph_valid;
    brg_ectl_rx_credit.nph_count = ectl_rx_nph_count;
    brg_hctl_rx_credit = rxp_host_ctl_credit;
    brg_hctl_rx_credit.nph_valid = hctl_rx_nph_valid;
    brg_hctl_rx_credit.nph_count = hctl_rx_nph_count;
  end

  assign brg_ectl_tx_valid = txo_enclave_ctl_valid;
  assign brg_hctl_tx_valid = txo_host_ctl_valid;

  // Side E registers and enclave-only controls. Events count on the side
  // where the TLP entered: tx_order(H) drops outbound TLPs, so its events
  // belong to side E, and completions for inbound reads arrive on E RX.
  gva_svc #(
      .SIDE_IS_HOST(1'b0),
      .NUM_CONTEXTS(NUM_CONTEXTS),
      .NUM_TAGS(NUM_TAGS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS)
  ) u_svc_enclave (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rxp_svc_valid(rxp_enclave_svc_valid),
      .rxp_svc_req(rxp_enclave_svc_req),
      .svc_rxp_ready(svc_rxp_enclave_ready),
      .svc_txo_cpl_valid(svc_enclave_txo_cpl_valid),
      .svc_txo_cpl(svc_enclave_txo_cpl),
      .txo_svc_cpl_ready(txo_svc_enclave_cpl_ready),
      .svc_rxp_credit_nph_valid(svc_rxp_enclave_credit_nph_valid),
      .svc_txo_irq_valid(svc_enclave_txo_irq_valid),
      .svc_txo_irq(svc_enclave_txo_irq),
      .txo_svc_irq_ready(txo_svc_enclave_irq_ready),
      .peer_pnum_next(rxp_host_pnum_next),
      .ctl_svc_status(ectl_brg_status),
      .peer_svc_status(hctl_brg_status),
      .rxp_svc_events(rxp_enclave_svc_events),
      .seal_svc_events(seal_outbound_svc_events),
      .txo_svc_events(txo_host_svc_events),
      .npt_svc_requester_events(npt_outbound_requester_events),
      .npt_svc_completer_events(npt_inbound_completer_events),
      .rxp_svc_error(rxp_enclave_svc_error),
      .seal_svc_error(seal_outbound_svc_error),
      .npt_svc_error(npt_inbound_completer_error),
      .svc_peer_doorbell_ring(svc_enclave_host_doorbell_ring),
      .peer_svc_doorbell_ring(svc_host_enclave_doorbell_ring),
      .svc_peer_word_valid(svc_enclave_host_word_valid),
      .svc_peer_word(svc_enclave_host_word),
      .peer_svc_word_ready(svc_host_enclave_word_ready),
      .peer_svc_word_rsp_valid(svc_host_enclave_word_rsp_valid),
      .peer_svc_word_rdata(svc_host_enclave_word_rdata),
      .peer_svc_word_valid(svc_host_enclave_word_valid),
      .peer_svc_word(svc_host_enclave_word),
      .svc_peer_word_ready(svc_enclave_host_word_ready),
      .svc_peer_word_rsp_valid(svc_enclave_host_word_rsp_valid),
      .svc_peer_word_rdata(svc_enclave_host_word_rdata),
      .svc_peer_counter_view(svc_enclave_host_counter_view),
      .peer_svc_counter_view(svc_host_enclave_counter_view),
      .peer_svc_host_cfg('0),
      .svc_xlt_enclave_cfg(svc_xlt_enclave_cfg),
      .svc_xlt_host_cfg(svc_xlt_host_cfg),
      .svc_xlt_enclave_table_valid(svc_xlt_enclave_table_valid),
      .svc_xlt_enclave_table_req(svc_xlt_enclave_table_req),
      .xlt_svc_enclave_table_ready(xlt_svc_enclave_table_ready),
      .xlt_svc_enclave_table_rsp_valid(xlt_svc_enclave_table_rsp_valid),
      .xlt_svc_enclave_table_rdata(xlt_svc_enclave_table_rdata),
      .svc_xlt_host_table_valid(svc_xlt_host_table_valid),
      .svc_xlt_host_table_req(svc_xlt_host_table_req),
      .xlt_svc_host_table_ready(xlt_svc_host_table_ready),
      .xlt_svc_host_table_rsp_valid(xlt_svc_host_table_rsp_valid),
      .xlt_svc_host_table_rdata(xlt_svc_host_table_rdata),
      .svc_xlt_view_valid(svc_enclave_unused_view_valid),
      .svc_xlt_view_req(svc_enclave_unused_view_req),
      .xlt_svc_view_ready(1'b0),
      .xlt_svc_view_rsp_valid(1'b0),
      .xlt_svc_view_rdata('0),
      .svc_npt_tick_us(svc_npt_tick_us),
      .svc_npt_timeout_us(svc_npt_timeout_us),
      .svc_sec_valid(svc_sec_valid),
      .svc_sec_req(svc_sec_req),
      .keys_svc_rsp_valid(keys_svc_rsp_valid),
      .keys_svc_rdata(keys_svc_rdata),
      .seal_svc_rsp_valid(seal_svc_rsp_valid),
      .seal_svc_rdata(seal_svc_rdata),
      .sec_svc_events(sec_svc_events),
      .copy_svc_rsp_valid(copy_svc_rsp_valid),
      .copy_svc_rdata(copy_svc_rdata),
      .copy_svc_irq(copy_svc_irq),
      .copy_svc_irq_vector(copy_svc_irq_vector),
      .copy_svc_events(copy_svc_events)
  );

  // Side H registers
  gva_svc #(
      .SIDE_IS_HOST(1'b1),
      .NUM_CONTEXTS(NUM_CONTEXTS),
      .NUM_TAGS(NUM_TAGS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS)
  ) u_svc_host (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rxp_svc_valid(rxp_host_svc_valid),
      .rxp_svc_req(rxp_host_svc_req),
      .svc_rxp_ready(svc_rxp_host_ready),
      .svc_txo_cpl_valid(svc_host_txo_cpl_valid),
      .svc_txo_cpl(svc_host_txo_cpl),
      .txo_svc_cpl_ready(txo_svc_host_cpl_ready),
      .svc_rxp_credit_nph_valid(svc_rxp_host_credit_nph_valid),
      .svc_txo_irq_valid(svc_host_txo_irq_valid),
      .svc_txo_irq(svc_host_txo_irq),
      .txo_svc_irq_ready(txo_svc_host_irq_ready),
      .peer_pnum_next(rxp_enclave_pnum_next),
      .ctl_svc_status(hctl_brg_status),
      .peer_svc_status(ectl_brg_status),
      .rxp_svc_events(rxp_host_svc_events),
      .seal_svc_events(seal_inbound_svc_events),
      .txo_svc_events(txo_enclave_svc_events),
      .npt_svc_requester_events(npt_inbound_requester_events),
      .npt_svc_completer_events(npt_outbound_completer_events),
      .rxp_svc_error(rxp_host_svc_error),
      .seal_svc_error(seal_inbound_svc_error),
      .npt_svc_error(npt_outbound_completer_error),
      .svc_peer_doorbell_ring(svc_host_enclave_doorbell_ring),
      .peer_svc_doorbell_ring(svc_enclave_host_doorbell_ring),
      .svc_peer_word_valid(svc_host_enclave_word_valid),
      .svc_peer_word(svc_host_enclave_word),
      .peer_svc_word_ready(svc_enclave_host_word_ready),
      .peer_svc_word_rsp_valid(svc_enclave_host_word_rsp_valid),
      .peer_svc_word_rdata(svc_enclave_host_word_rdata),
      .peer_svc_word_valid(svc_enclave_host_word_valid),
      .peer_svc_word(svc_enclave_host_word),
      .svc_peer_word_ready(svc_host_enclave_word_ready),
      .svc_peer_word_rsp_valid(svc_host_enclave_word_rsp_valid),
      .svc_peer_word_rdata(svc_host_enclave_word_rdata),
      .svc_peer_counter_view(svc_host_enclave_counter_view),
      .peer_svc_counter_view(svc_enclave_host_counter_view),
      .peer_svc_host_cfg(svc_xlt_host_cfg),
      .svc_xlt_enclave_cfg(svc_host_unused_enclave_cfg),
      .svc_xlt_host_cfg(svc_host_unused_host_cfg),
      .svc_xlt_enclave_table_valid(svc_host_unused_table_valid),
      .svc_xlt_enclave_table_req(svc_host_unused_table_req),
      .xlt_svc_enclave_table_ready(1'b0),
      .xlt_svc_enclave_table_rsp_valid(1'b0),
      .xlt_svc_enclave_table_rdata('0),
      .svc_xlt_host_table_valid(svc_host_unused_host_table_valid),
      .svc_xlt_host_table_req(svc_host_unused_host_table_req),
      .xlt_svc_host_table_ready(1'b0),
      .xlt_svc_host_table_rsp_valid(1'b0),
      .xlt_svc_host_table_rdata('0),
      .svc_xlt_view_valid(svc_xlt_view_valid),
      .svc_xlt_view_req(svc_xlt_view_req),
      .xlt_svc_view_ready(xlt_svc_view_ready),
      .xlt_svc_view_rsp_valid(xlt_svc_view_rsp_valid),
      .xlt_svc_view_rdata(xlt_svc_view_rdata),
      .svc_npt_tick_us(svc_host_unused_tick_us),
      .svc_npt_timeout_us(svc_host_unused_timeout_us),
      .svc_sec_valid(svc_host_unused_sec_valid),
      .svc_sec_req(svc_host_unused_sec_req),
      .keys_svc_rsp_valid(1'b0),
      .keys_svc_rdata('0),
      .seal_svc_rsp_valid(1'b0),
      .seal_svc_rdata('0),
      .sec_svc_events('0),
      .copy_svc_rsp_valid('0),
      .copy_svc_rdata('0),
      .copy_svc_irq('0),
      .copy_svc_irq_vector('0),
      .copy_svc_events('0)
  );

  // Copy engine
  gva_copy u_copy (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .svc_copy_valid         (svc_sec_valid),
      .svc_copy_req           (svc_sec_req),
      .copy_svc_rsp_valid     (copy_svc_rsp_valid),
      .copy_svc_rdata         (copy_svc_rdata),
      .ectl_copy_status       (ectl_brg_status),
      .hctl_copy_link_up      (hctl_brg_status.link_up),
      .rxp_copy_pnum          (rxp_host_pnum_next),
      .copy_rxp_valid         (copy_rxp_valid),
      .copy_rxp_beat          (copy_rxp_beat),
      .rxp_copy_ready         (rxp_copy_ready),
      .rxp_copy_refuse_valid  (rxp_copy_refuse_valid),
      .rxp_copy_refuse_tag    (rxp_copy_refuse_tag),
      .rxp_copy_refuse_verdict(rxp_copy_refuse_verdict),
      .rxp_copy_refuse_write  (rxp_copy_refuse_write),
      .copy_npt_valid         (copy_npt_valid),
      .copy_npt_desc          (copy_npt_desc),
      .npt_copy_ready         (npt_copy_ready),
      .cpb_copy_valid         (cpb_inbound_copy_valid),
      .cpb_copy_beat          (cpb_inbound_copy_beat),
      .cpb_copy_desc          (cpb_inbound_copy_desc),
      .copy_cpb_ready         (copy_cpb_inbound_ready),
      .cpb_copy_fill_valid    (cpb_outbound_copy_valid),
      .cpb_copy_fill_beat     (cpb_outbound_copy_beat),
      .cpb_copy_fill_desc     (cpb_outbound_copy_desc),
      .copy_cpb_fill_ready    (copy_cpb_outbound_ready),
      .seal_copy_outcome_valid(seal_copy_outcome_valid),
      .seal_copy_outcome_tag  (seal_copy_outcome_tag),
      .seal_copy_outcome      (seal_copy_outcome),
      .txo_copy_meta_valid    (txo_copy_meta_valid),
      .txo_copy_meta_tag      (txo_copy_meta_tag),
      .txo_copy_meta_flushed  (txo_copy_meta_flushed),
      .copy_txo_valid         (copy_txo_valid),
      .copy_txo_beat          (copy_txo_beat),
      .copy_txo_desc          (copy_txo_desc),
      .txo_copy_ready         (txo_copy_ready),
      .copy_svc_events        (copy_svc_events),
      .copy_svc_irq           (copy_svc_irq),
      .copy_svc_irq_vector    (copy_svc_irq_vector)
  );

endmodule
