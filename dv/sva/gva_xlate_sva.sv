// Translation checker

module gva_xlate_sva
  import gva_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           rxp_xlt_valid,
    input logic           xlt_rxp_ready,
    input logic           xlt_rxp_valid,
    input logic           rxp_xlt_ready,
    input gva_beat_t      xlt_rxp_beat,
    input gva_desc_t      xlt_rxp_desc,
    input logic           svc_xlt_table_valid,
    input gva_table_req_t svc_xlt_table_req,
    input logic           xlt_svc_table_ready,
    input logic           xlt_svc_table_rsp_valid,
    input logic           svc_xlt_view_valid,
    input gva_table_req_t svc_xlt_view_req,
    input logic           xlt_svc_view_ready,
    input logic           xlt_svc_view_rsp_valid,
    input logic           x1_valid_q,
    input gva_beat_t      x1_beat_q,
    input gva_desc_t      x1_desc_q,
    input gva_desc_t      x1_desc_out
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int in_flight_q;

  // Handshake stability
  a_out_hold :
  assert property (xlt_rxp_valid && !rxp_xlt_ready |=> xlt_rxp_valid && $stable(
      xlt_rxp_beat
  ) && (!xlt_rxp_beat.sop || $stable(
      xlt_rxp_desc
  )));

  // The parser reads the descriptor on every beat of a TLP
  a_desc_held :
  assert property (xlt_rxp_valid && !xlt_rxp_beat.sop |-> $stable(xlt_rxp_desc));

  // Fixed latency of two cycles without backpressure
  a_latency :
  assert property (rxp_xlt_valid && xlt_rxp_ready |-> ##2 xlt_rxp_valid);

  // Verdicts of the parser pass unchanged
  a_verdict_kept :
  assert property (x1_valid_q && x1_beat_q.sop && (x1_desc_q.verdict != VERDICT_FORWARD)
      |-> x1_desc_out.verdict == x1_desc_q.verdict);
  a_window_only_lut_changes :
  assert property (x1_valid_q && x1_beat_q.sop && (x1_desc_out.window != x1_desc_q.window)
      |-> x1_desc_q.window == WIN_LUT && x1_desc_out.window == WIN_META);
  a_offset_kept :
  assert property (x1_valid_q && x1_beat_q.sop
      |-> x1_desc_out.hdr.address[11:2] == x1_desc_q.hdr.address[11:2]);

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
