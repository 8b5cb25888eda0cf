// Translation checker

module gva_xlate_sva
  import gva_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                rxp_xlt_valid,
    input logic                                xlt_rxp_ready,
    input logic                                xlt_rxp_valid,
    input logic                                rxp_xlt_ready,
    input gva_beat_t                           xlt_rxp_beat,
    input kind_e                               xlt_rxp_kind,
    input window_e                             xlt_rxp_window,
    input verdict_e                            xlt_rxp_verdict,
    input pnum_t                               xlt_rxp_pnum,
    input logic           [        ADDR_W-1:2] xlt_rxp_address,
    input logic                                xlt_rxp_sealed,
    input context_t                            xlt_rxp_context,
    input logic           [RECORD_INDEX_W-1:0] xlt_rxp_record_index,
    input logic                                xlt_rxp_internal,
    input logic                                svc_xlt_table_valid,
    input gva_table_req_t                      svc_xlt_table_req,
    input logic                                xlt_svc_table_ready,
    input logic                                xlt_svc_table_rsp_valid,
    input logic                                svc_xlt_view_valid,
    input gva_table_req_t                      svc_xlt_view_req,
    input logic                                xlt_svc_view_ready,
    input logic                                xlt_svc_view_rsp_valid,
    input logic                                x1_valid_q,
    input gva_beat_t                           x1_beat_q,
    input window_e                             x1_window_q,
    input verdict_e                            x1_verdict_q,
    input window_e                             x1_window,
    input verdict_e                            x1_verdict,
    input logic           [        ADDR_W-1:0] x1_address,
    // Bits 1:0 are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           [        ADDR_W-1:0] translated
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [$bits(
kind_e
)+$bits(
window_e
)+$bits(
verdict_e
)+PNUM_W+ADDR_W-2+1+CONTEXT_W+RECORD_INDEX_W+1-1:0] fields;

  assign fields = {
    xlt_rxp_kind,
    xlt_rxp_window,
    xlt_rxp_verdict,
    xlt_rxp_pnum,
    xlt_rxp_address,
    xlt_rxp_sealed,
    xlt_rxp_context,
    xlt_rxp_record_index,
    xlt_rxp_internal
  };

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int in_flight_q;

  // Handshake stability
  a_out_hold :
  assert property (xlt_rxp_valid && !rxp_xlt_ready |=> xlt_rxp_valid && $stable(
      xlt_rxp_beat
  ) && (!xlt_rxp_beat.sop || $stable(
      fields
  )));

  // The parser reads the fields on every beat of a TLP
  a_desc_held :
  assert property (xlt_rxp_valid && !xlt_rxp_beat.sop |-> $stable(fields));

  // Fixed latency of two cycles without backpressure
  a_latency :
  assert property (rxp_xlt_valid && xlt_rxp_ready |-> ##2 xlt_rxp_valid);

  // Verdicts of the parser pass unchanged
  a_verdict_kept :
  assert property (x1_valid_q && x1_beat_q.sop && (x1_verdict_q != VERDICT_FORWARD)
      |-> x1_verdict == x1_verdict_q);
  a_window_only_lut_changes :
  assert property (x1_valid_q && x1_beat_q.sop && (x1_window != x1_window_q)
      |-> x1_window_q == WIN_LUT && x1_window == WIN_META);
  // An engine request passes only as a sealed access of the LUT window
  a_internal_sealed_only :
  assert property (xlt_rxp_valid && xlt_rxp_beat.sop && xlt_rxp_internal
      |-> (xlt_rxp_verdict != VERDICT_FORWARD) && (xlt_rxp_verdict != VERDICT_METADATA)
          && ((xlt_rxp_verdict != VERDICT_SEALED) || (xlt_rxp_window == WIN_LUT)));
  a_plain_never_not_sealed :
  assert property (xlt_rxp_valid && xlt_rxp_beat.sop && !xlt_rxp_internal
      |-> xlt_rxp_verdict != VERDICT_NOT_SEALED);
  a_offset_kept :
  assert property (x1_valid_q && x1_beat_q.sop |-> translated[11:2] == x1_address[11:2]);

  // Table reads answer one cycle after they are taken
  a_table_rsp :
  assert property (svc_xlt_table_valid && xlt_svc_table_ready && !svc_xlt_table_req.write
      |=> xlt_svc_table_rsp_valid);
  a_table_rsp_only :
  assert property (xlt_svc_table_rsp_valid |-> $past(
      svc_xlt_table_valid && xlt_svc_table_ready && !svc_xlt_table_req.write
  ));
  a_view_rsp :
  assert property (svc_xlt_view_valid && xlt_svc_view_ready && !svc_xlt_view_req.write
      |=> xlt_svc_view_rsp_valid);
  a_view_wait_bounded :
  assert property (svc_xlt_view_valid && !xlt_svc_view_ready |-> svc_xlt_table_valid);

  // Count beats inside
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= 0;
    end else begin
      a_in_flight : assert (in_flight_q >= 0 && in_flight_q <= 2);
      in_flight_q <= in_flight_q + int'(rxp_xlt_valid && xlt_rxp_ready)
          - int'(xlt_rxp_valid && rxp_xlt_ready);
    end
  end

endmodule

bind gva_xlate gva_xlate_sva u_gva_xlate_sva (.*);
