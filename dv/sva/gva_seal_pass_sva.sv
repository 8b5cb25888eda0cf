// Posted stage checks
module gva_seal_pass_sva
  import gva_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        rxp_seal_valid,
    input gva_beat_t   rxp_seal_beat,
    input gva_desc_t   rxp_seal_desc,
    input logic        seal_rxp_ready,
    input logic        seal_txo_valid,
    input gva_beat_t   seal_txo_beat,
    input gva_desc_t   seal_txo_desc,
    input logic        txo_seal_ready,
    input gva_events_t seal_svc_events
);

  logic input_fire;
  logic output_fire;
  logic drop_sop;
  int   tlps_in_flight;

  assign input_fire = rxp_seal_valid && seal_rxp_ready;
  assign output_fire = seal_txo_valid && txo_seal_ready;
  assign drop_sop = input_fire && rxp_seal_beat.sop && !rxp_seal_desc.marker &&
      (rxp_seal_desc.sealed || rxp_seal_desc.window == WIN_META);

  // Count TLPs between the two ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlps_in_flight <= 0;
    end else begin
      tlps_in_flight <= tlps_in_flight + int'(input_fire && rxp_seal_beat.sop) -
          int'(output_fire && seal_txo_beat.sop);
    end
  end

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !seal_rxp_ready && !seal_txo_valid &&
                   seal_svc_events == '0);

  // Input side follows the stream rules
  m_input_stable :
  assume property (@(posedge clk) disable iff (!rst_n)
                   rxp_seal_valid && !seal_rxp_ready |=>
                   rxp_seal_valid && $stable(
      rxp_seal_beat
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

  // A marker is one beat with last set on a drop
  a_marker_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seal_txo_valid && seal_txo_beat.sop && seal_txo_desc.marker |->
                   seal_txo_beat.eop);

  // Nothing sealed leaves
  a_no_sealed_out :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seal_txo_valid && seal_txo_beat.sop && !seal_txo_desc.marker |->
                   !seal_txo_desc.sealed && seal_txo_desc.window != WIN_META);

  // Each drop is counted once, as one event
  a_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n) drop_sop |=> $onehot(
      seal_svc_events
  ) && (seal_svc_events[EVENT_SEALED_DROP] || seal_svc_events[EVENT_POISON_DROP]));

  a_only_drop_events :
  assert property (@(posedge clk) disable iff (!rst_n) seal_svc_events != '0 |-> $past(drop_sop));

  // Two cycles from input to output when the output is free
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   input_fire && rxp_seal_beat.sop && !seal_txo_valid |-> ##2 seal_txo_valid);

  // At most the two stages hold TLPs
  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tlps_in_flight >= 0 && tlps_in_flight <= 2);

endmodule

bind gva_seal_pass gva_seal_pass_sva u_gva_seal_pass_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rxp_seal_valid(rxp_seal_valid),
    .rxp_seal_beat(rxp_seal_beat),
    .rxp_seal_desc(rxp_seal_desc),
    .seal_rxp_ready(seal_rxp_ready),
    .seal_txo_valid(seal_txo_valid),
    .seal_txo_beat(seal_txo_beat),
    .seal_txo_desc(seal_txo_desc),
    .txo_seal_ready(txo_seal_ready),
    .seal_svc_events(seal_svc_events)
);
