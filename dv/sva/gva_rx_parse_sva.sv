// RX parser checker

module gva_rx_parse_sva
  import gva_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           ctl_rxp_valid,
    input logic           rxp_ctl_ready,
    input gva_beat_t      ctl_rxp_beat,
    input logic           rxp_xlt_valid,
    input logic           xlt_rxp_ready,
    input gva_beat_t      rxp_xlt_beat,
    input kind_e          rxp_xlt_kind,
    input window_e        rxp_xlt_window,
    input verdict_e       rxp_xlt_verdict,
    input pnum_t          rxp_xlt_pnum,
    input logic           rxp_seal_valid,
    input logic           seal_rxp_ready,
    input gva_beat_t      rxp_seal_beat,
    input gva_desc_t      rxp_seal_desc,
    input logic           rxp_npt_valid,
    input logic           npt_rxp_ready,
    input logic           rxp_cpl_valid,
    input logic           cpl_rxp_ready,
    input gva_beat_t      rxp_cpl_beat,
    input gva_cpl_desc_t  rxp_cpl_desc,
    input logic           rxp_svc_valid,
    input logic           svc_rxp_ready,
    input gva_reg_req_t   rxp_svc_req,
    input logic           rxp_txo_cpl_valid,
    input logic           txo_rxp_cpl_ready,
    input gva_local_cpl_t rxp_txo_cpl,
    input gva_rx_credit_t rxp_ctl_credit,
    input gva_events_t    rxp_svc_events,
    input pnum_t          rxp_pnum_next
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  pnum_t retire_next_q;
  int    posted_taken_q;
  int    posted_credited_q;
  int    np_taken_q;
  int    np_credited_q;
  logic  seal_in_tlp_q;
  pnum_t numbers_in_flight;

  assign numbers_in_flight = rxp_pnum_next - retire_next_q;

  // Handshake stability
  a_xlt_hold :
  assert property (rxp_xlt_valid && !xlt_rxp_ready |=> rxp_xlt_valid && $stable(
      rxp_xlt_beat
  ) && (!rxp_xlt_beat.sop || $stable(
      {rxp_xlt_kind, rxp_xlt_window, rxp_xlt_verdict, rxp_xlt_pnum}
  )));
  a_seal_hold :
  assert property (rxp_seal_valid && !seal_rxp_ready |=> rxp_seal_valid && $stable(
      rxp_seal_beat
  ) && (!rxp_seal_beat.sop || $stable(
      rxp_seal_desc
  )));
  a_npt_hold :
  assert property (rxp_npt_valid && !npt_rxp_ready |=> rxp_npt_valid);
  a_cpl_hold :
  assert property (rxp_cpl_valid && !cpl_rxp_ready |=> rxp_cpl_valid && $stable(
      rxp_cpl_beat
  ) && (!rxp_cpl_beat.sop || $stable(
      rxp_cpl_desc
  )));
  a_svc_hold :
  assert property (rxp_svc_valid && !svc_rxp_ready |=> rxp_svc_valid && $stable(rxp_svc_req));
  a_ur_hold :
  assert property (rxp_txo_cpl_valid && !txo_rxp_cpl_ready |=> rxp_txo_cpl_valid && $stable(
      rxp_txo_cpl
  ));

  // Framing on the posted stream
  a_marker_single :
  assert property (rxp_seal_valid && rxp_seal_beat.sop && rxp_seal_desc.marker
      |-> rxp_seal_beat.eop && rxp_seal_desc.last);
  a_nullify_on_eop :
  assert property (rxp_seal_valid && rxp_seal_beat.nullify |-> rxp_seal_beat.eop);

  // Every posted number retires once, in order

  // Credits never run ahead of what was taken
  a_credit_counts :
  assert property (rxp_ctl_credit.ph_valid |-> rxp_ctl_credit.ph_count == 8'd1);

  // At most one verdict event per cycle
  a_one_event :
  assert property ($onehot0(rxp_svc_events));

  // Track numbers, credits and framing
  // The checks on tracked state sit in the clocked block, so they see the values before the edge.
  // Posted eops are counted from every TLP, which bounds the posted releases from above.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_next_q     <= '0;
      posted_taken_q    <= 0;
      posted_credited_q <= 0;
      np_taken_q        <= 0;
      np_credited_q     <= 0;
      seal_in_tlp_q     <= 1'b0;
    end else begin
      a_seal_sop_framing :
      assert (!(rxp_seal_valid && seal_rxp_ready) || (rxp_seal_beat.sop != seal_in_tlp_q));
      a_number_once :
      assert (!(rxp_seal_valid && seal_rxp_ready && rxp_seal_beat.sop)
              || ((rxp_seal_desc.pnum == retire_next_q) && rxp_seal_desc.last));
      a_number_bounded : assert (numbers_in_flight <= pnum_t'(64));
      a_posted_credit : assert (posted_credited_q <= posted_taken_q);
      a_np_credit : assert (np_credited_q <= np_taken_q);
      if (rxp_seal_valid && seal_rxp_ready && rxp_seal_beat.sop) begin
        retire_next_q <= retire_next_q + 1'b1;
      end
      if (rxp_seal_valid && seal_rxp_ready) begin
        seal_in_tlp_q <= !rxp_seal_beat.eop;
      end
      posted_taken_q <= posted_taken_q + int'(ctl_rxp_valid && rxp_ctl_ready && ctl_rxp_beat.eop);
      posted_credited_q <= posted_credited_q + int'(rxp_ctl_credit.ph_valid);
      np_taken_q <= np_taken_q + int'(rxp_xlt_valid && xlt_rxp_ready && rxp_xlt_beat.sop
          && ((rxp_xlt_kind == KIND_MRD) || (rxp_xlt_kind == KIND_OTHER_NP)));
      np_credited_q <= np_credited_q
          + (rxp_ctl_credit.nph_valid ? int'(rxp_ctl_credit.nph_count) : 0);
    end
  end

endmodule

// Routing stage checker
module gva_rx_route_sva (
    input logic clk,
    input logic rst_n,
    input logic xlt_rte_valid,
    input logic act_ur,
    input logic ur_load,
    input logic ur_pop,
    input logic rte_credit_nph_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A UR request never waits for room, as long as the controller keeps within its NPH credits
  a_ur_queue_room :
  assert property (xlt_rte_valid && act_ur |-> ur_load);

  // One NPH per UR completion that leaves
  a_ur_credit_on_pop :
  assert property (ur_pop |=> rte_credit_nph_valid);
  a_ur_credit_only_on_pop :
  assert property (rte_credit_nph_valid |-> $past(ur_pop));

endmodule

// NP ingress queue checker
module gva_rx_np_queue_sva
  import gva_pkg::*;
#(
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned COUNT_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rte_npq_valid,
    input logic               npq_rte_ready,
    input logic               rxp_npt_valid,
    input logic               npt_rxp_ready,
    input logic [COUNT_W-1:0] npq_count,
    input logic [COUNT_W-1:0] stored_count_q,
    input logic               out_valid_q,
    input logic               npq_credit_nph_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Queue invariants
  a_count_bound :
  assert property (npq_count <= COUNT_W'(DEPTH));
  a_no_push_when_full :
  assert property (npq_count == COUNT_W'(DEPTH) |-> !npq_rte_ready);
  a_valid_matches :
  assert property (rxp_npt_valid == out_valid_q);
  a_count_step :
  assert property (npq_count == $past(
      npq_count
  ) + COUNT_W'($past(
      rte_npq_valid && npq_rte_ready
  )) - COUNT_W'($past(
      rxp_npt_valid && npt_rxp_ready
  )));

  // One NPH per request that leaves
  a_credit_on_pop :
  assert property (rxp_npt_valid && npt_rxp_ready |=> npq_credit_nph_valid);
  a_credit_only_on_pop :
  assert property (npq_credit_nph_valid |-> $past(rxp_npt_valid && npt_rxp_ready));

  c_full :
  cover property (npq_count == COUNT_W'(DEPTH));
  c_stored :
  cover property (stored_count_q > 0 && out_valid_q);

endmodule

// Entry skid checker
module gva_rx_decode_sva
  import gva_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      ctl_rxp_valid,
    input gva_beat_t ctl_rxp_beat,
    input logic      rxp_ctl_ready,
    input logic      skid_valid_q,
    input gva_beat_t skid_beat_q,
    input logic      in_valid,
    input gva_beat_t in_beat,
    input logic      in_ready
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Ready follows the skid register alone
  a_ready_from_skid : assert property (rxp_ctl_ready == !skid_valid_q);

  // A beat taken while the decode stalls is held, unchanged, until the decode takes it
  a_stall_held :
  assert property (ctl_rxp_valid && rxp_ctl_ready && !in_ready
                   |=> skid_valid_q && (skid_beat_q == $past(ctl_rxp_beat)));
  a_skid_stable : assert property (skid_valid_q && !in_ready |=> skid_valid_q && $stable(skid_beat_q));
  a_skid_first : assert property (skid_valid_q |-> in_valid && (in_beat == skid_beat_q));
  a_skid_drains : assert property (skid_valid_q && in_ready |=> !skid_valid_q);

  c_skid_stall : cover property (ctl_rxp_valid && rxp_ctl_ready && !in_ready);
endmodule

bind gva_rx_parse gva_rx_parse_sva u_gva_rx_parse_sva (.*);

bind gva_rx_route gva_rx_route_sva u_gva_rx_route_sva (.*);

bind gva_rx_decode gva_rx_decode_sva u_gva_rx_decode_sva (.*);

bind gva_rx_np_queue gva_rx_np_queue_sva #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_gva_rx_np_queue_sva (.*);
