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
    input pnum_t          rxp_pnum_next,
    input logic           copy_rxp_valid,
    input gva_beat_t      copy_rxp_beat,
    input logic           rxp_copy_ready
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  pnum_t retire_next_q;
  logic  seal_in_tlp_q;
  pnum_t numbers_in_flight;

  assign numbers_in_flight = rxp_pnum_next - retire_next_q;

  // Credit kind of a TLP, decoded from Fmt and Type of its first DW
  // Reads, IO, configuration and AtomicOps are non-posted and completions take no credit back.
  // Every other encoding is posted, reserved ones included, because the bridge drops a TLP with
  // a reserved encoding without a completion.
  function automatic logic fmt_type_non_posted(logic [7:0] fmt_type);
    logic [2:0] fmt;
    logic [4:0] tlp_type;
    fmt = fmt_type[7:5];
    tlp_type = fmt_type[4:0];
    case (tlp_type)
      5'b00000, 5'b00001: return (fmt == 3'b000) || (fmt == 3'b001);
      5'b00010, 5'b00100, 5'b00101: return (fmt == 3'b000) || (fmt == 3'b010);
      5'b01100, 5'b01101, 5'b01110: return (fmt == 3'b010) || (fmt == 3'b011);
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic fmt_type_completion(logic [7:0] fmt_type);
    return ((fmt_type[7:5] == 3'b000) || (fmt_type[7:5] == 3'b010)) &&
        (fmt_type[4:1] == 4'b0101);
  endfunction

  // Data credits of a request with data, in 4-DW units, a length of zero meaning 1,024 DWs
  function automatic int payload_credits(logic [31:0] dw0);
    int length;
    length = (dw0[9:0] == '0) ? 1024 : int'(dw0[9:0]);
    return dw0[30] ? (length + 3) / 4 : 0;
  endfunction

  // Decode each TLP as the controller hands it over
  logic        port_fire;
  logic [31:0] port_dw0;
  logic        port_posted;
  logic        port_non_posted;
  int          port_data_credits;
  logic        open_posted_q;
  int          open_data_credits_q;
  logic        tlp_posted;
  int          tlp_data_credits;

  assign port_fire = ctl_rxp_valid && rxp_ctl_ready;
  assign port_dw0 = ctl_rxp_beat.data[31:0];
  assign port_non_posted = fmt_type_non_posted(port_dw0[31:24]);
  assign port_posted = !port_non_posted && !fmt_type_completion(port_dw0[31:24]);
  assign port_data_credits = payload_credits(port_dw0);
  assign tlp_posted = ctl_rxp_beat.sop ? port_posted : open_posted_q;
  assign tlp_data_credits = ctl_rxp_beat.sop ? port_data_credits : open_data_credits_q;

  // Credits taken at the port and released by the parser
  int ph_taken_q;
  int pd_taken_q;
  int ph_released_q;
  int pd_released_q;
  int nph_taken_q;
  int npd_taken_q;
  int nph_released_q;
  int npd_released_q;
  int ph_release;
  int pd_release;
  int nph_release;
  int npd_release;

  assign ph_release  = rxp_ctl_credit.ph_valid ? int'(rxp_ctl_credit.ph_count) : 0;
  assign pd_release  = rxp_ctl_credit.pd_valid ? int'(rxp_ctl_credit.pd_count) : 0;
  assign nph_release = rxp_ctl_credit.nph_valid ? int'(rxp_ctl_credit.nph_count) : 0;
  assign npd_release = rxp_ctl_credit.npd_valid ? int'(rxp_ctl_credit.npd_count) : 0;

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

  // One PH per release pulse
  a_credit_counts :
  assert property (rxp_ctl_credit.ph_valid |-> rxp_ctl_credit.ph_count == 8'd1);

  // At most one verdict event per cycle
  a_one_event :
  assert property ($onehot0(rxp_svc_events));

  // The engine holds each beat until it is taken. Its valid may drop inside a TLP, because a spill
  // write passes straight from a completion that is already whole in the completion buffer, so a gap
  // is a read-port bubble there and never a wait on E RX.
  a_copy_hold :
  assert property (copy_rxp_valid && !rxp_copy_ready |=> copy_rxp_valid && $stable(copy_rxp_beat));

  // Track numbers, credits and framing
  // The checks on tracked state sit in the clocked block, so they see the values before the edge.
  // A release in this cycle must be covered by what was taken in earlier cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_next_q       <= '0;
      seal_in_tlp_q       <= 1'b0;
      open_posted_q       <= 1'b0;
      open_data_credits_q <= 0;
      ph_taken_q          <= 0;
      pd_taken_q          <= 0;
      ph_released_q       <= 0;
      pd_released_q       <= 0;
      nph_taken_q         <= 0;
      npd_taken_q         <= 0;
      nph_released_q      <= 0;
      npd_released_q      <= 0;
    end else begin
      a_seal_sop_framing :
      assert (!(rxp_seal_valid && seal_rxp_ready) || (rxp_seal_beat.sop != seal_in_tlp_q));
      a_number_once :
      assert (!(rxp_seal_valid && seal_rxp_ready && rxp_seal_beat.sop)
              || ((rxp_seal_desc.pnum == retire_next_q) && rxp_seal_desc.last));
      a_number_bounded : assert (numbers_in_flight <= pnum_t'(64));
      a_posted_credit :
      assert (ph_released_q + ph_release <= ph_taken_q)
      else $error("PH released %0d, posted TLPs taken %0d", ph_released_q + ph_release, ph_taken_q);
      a_posted_data_credit :
      assert (pd_released_q + pd_release <= pd_taken_q)
      else $error("PD released %0d, posted data credits taken %0d", pd_released_q + pd_release,
                  pd_taken_q);
      a_np_credit :
      assert (nph_released_q + nph_release <= nph_taken_q)
      else $error("NPH released %0d, NP requests taken %0d", nph_released_q + nph_release,
                  nph_taken_q);
      a_np_data_credit :
      assert (npd_released_q + npd_release <= npd_taken_q)
      else $error("NPD released %0d, NP data credits taken %0d", npd_released_q + npd_release,
                  npd_taken_q);

      if (rxp_seal_valid && seal_rxp_ready && rxp_seal_beat.sop) begin
        retire_next_q <= retire_next_q + 1'b1;
      end
      if (rxp_seal_valid && seal_rxp_ready) begin
        seal_in_tlp_q <= !rxp_seal_beat.eop;
      end

      // Count posted credits at the eop and NP credits at the sop of each TLP taken
      if (port_fire && ctl_rxp_beat.sop) begin
        open_posted_q       <= port_posted;
        open_data_credits_q <= port_data_credits;
        if (port_non_posted) begin
          nph_taken_q <= nph_taken_q + 1;
          npd_taken_q <= npd_taken_q + port_data_credits;
        end
      end
      if (port_fire && ctl_rxp_beat.eop && tlp_posted) begin
        ph_taken_q <= ph_taken_q + 1;
        pd_taken_q <= pd_taken_q + tlp_data_credits;
      end
      ph_released_q  <= ph_released_q + ph_release;
      pd_released_q  <= pd_released_q + pd_release;
      nph_released_q <= nph_released_q + nph_release;
      npd_released_q <= npd_released_q + npd_release;
    end
  end

endmodule

// Routing stage checker
module gva_rx_route_sva (
    input logic clk,
    input logic rst_n,
    input logic xlt_rte_valid,
    input logic xlt_rte_internal,
    input logic act_ur,
    input logic act_event,
    input logic act_refuse,
    input logic beat_fire,
    input logic beat_eop,
    input logic act_seal_beat,
    input logic act_np_queue,
    input logic rte_npq_valid,
    input logic npq_rte_copy_ready,
    input logic ur_load,
    input logic ur_pop,
    input logic rte_credit_nph_valid,
    input logic rte_credit_npd_valid,
    input logic rxp_copy_refuse_valid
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

  // An engine request gets no UR, count, log entry or credit
  a_internal_silent :
  assert property (xlt_rte_valid && xlt_rte_internal |-> !act_ur && !act_event);
  a_internal_no_npd :
  assert property (rte_credit_npd_valid |-> $past(beat_fire && !xlt_rte_internal));

  // An engine request that ends neither in the sealing stage nor in the NP queue is refused once
  a_refuse_each :
  assert property (xlt_rte_valid && xlt_rte_internal && beat_eop && !act_seal_beat && !act_np_queue
      |-> act_refuse);
  a_refuse_internal :
  assert property (act_refuse |-> xlt_rte_internal && beat_eop && !act_seal_beat
      && !(rte_npq_valid));
  // Decode keeps an entry for every engine read it admits
  a_copy_entry_kept :
  assert property (xlt_rte_valid && xlt_rte_internal && act_np_queue |-> npq_rte_copy_ready);
  a_refuse_pulse :
  assert property (beat_fire && act_refuse |=> rxp_copy_refuse_valid);
  a_refuse_only :
  assert property (rxp_copy_refuse_valid |-> $past(beat_fire && act_refuse));

endmodule

// NP ingress queue checker
module gva_rx_np_queue_sva
  import gva_pkg::*;
#(
    parameter int unsigned DEPTH        = 16,
    parameter int unsigned COUNT_W      = 5,
    parameter int unsigned COPY_DEPTH   = 0,
    parameter int unsigned COPY_COUNT_W = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    npq_rte_ready,
    input logic                    npq_rte_copy_ready,
    input logic                    push_fire,
    input logic                    copy_push_fire,
    input logic                    pop_fire,
    input logic                    rxp_npt_valid,
    input logic [     COUNT_W-1:0] npq_count,
    input logic [     COUNT_W-1:0] stored_count_q,
    input logic [COPY_COUNT_W-1:0] copy_count,
    input logic                    out_valid_q,
    input logic                    out_internal_q,
    input logic                    npq_credit_nph_valid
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
      push_fire
  )) - COUNT_W'($past(
      pop_fire && !out_internal_q
  )));

  // Engine reads stay inside their own entries
  a_copy_count_bound :
  assert property (copy_count <= COPY_COUNT_W'(COPY_DEPTH));
  a_copy_no_push_when_full :
  assert property (copy_count == COPY_COUNT_W'(COPY_DEPTH) |-> !npq_rte_copy_ready);
  a_copy_count_step :
  assert property (copy_count == $past(
      copy_count
  ) + COPY_COUNT_W'($past(
      copy_push_fire
  )) - COPY_COUNT_W'($past(
      pop_fire && out_internal_q
  )));
  a_no_copy_without_room :
  assert property (COPY_DEPTH == 0 |-> !copy_push_fire && !out_internal_q);

  // One NPH per controller request that leaves
  a_credit_on_pop :
  assert property (pop_fire && !out_internal_q |=> npq_credit_nph_valid);
  a_credit_only_on_pop :
  assert property (npq_credit_nph_valid |-> $past(pop_fire && !out_internal_q));

  c_full :
  cover property (npq_count == COUNT_W'(DEPTH));
  c_stored :
  cover property (stored_count_q > 0 && out_valid_q);
  c_copy_full :
  cover property (COPY_DEPTH != 0 && copy_count == COPY_COUNT_W'(COPY_DEPTH));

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
    input logic      copy_rxp_valid,
    input gva_beat_t copy_rxp_beat,
    input logic      rxp_copy_ready,
    input logic      ctl_valid,
    input gva_beat_t ctl_beat,
    input logic      ctl_taken,
    input logic      dec_credit_ph_valid,
    input logic      dec_credit_pd_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Ready follows the skid register alone
  a_ready_from_skid : assert property (rxp_ctl_ready == !skid_valid_q);

  // A beat taken while the decode stalls is held, unchanged, until the decode takes it
  a_stall_held :
  assert property (ctl_rxp_valid && rxp_ctl_ready && !ctl_taken
                   |=> skid_valid_q && (skid_beat_q == $past(ctl_rxp_beat)));
  a_skid_stable :
  assert property (skid_valid_q && !ctl_taken |=> skid_valid_q && $stable(skid_beat_q));
  a_skid_first : assert property (skid_valid_q |-> ctl_valid && (ctl_beat == skid_beat_q));
  a_skid_drains : assert property (skid_valid_q && ctl_taken |=> !skid_valid_q);

  c_skid_stall : cover property (ctl_rxp_valid && rxp_ctl_ready && !ctl_taken);

  // Track the TLP open on each source
  logic copy_fire;
  logic ctl_fire;
  logic copy_open_q;
  logic ctl_open_q;

  assign copy_fire = copy_rxp_valid && rxp_copy_ready;
  assign ctl_fire  = ctl_valid && ctl_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_open_q <= 1'b0;
      ctl_open_q  <= 1'b0;
    end else begin
      if (copy_fire) begin
        copy_open_q <= !copy_rxp_beat.eop;
      end
      if (ctl_fire) begin
        ctl_open_q <= !ctl_beat.eop;
      end
    end
  end

  // The merge switches only at TLP boundaries
  a_merge_one_source : assert property (!(copy_fire && ctl_fire));
  a_merge_copy_whole : assert property (copy_open_q |-> !ctl_fire);
  a_merge_ctl_whole : assert property (ctl_open_q |-> !copy_fire);

  // Posted credits return only for controller TLPs
  a_credit_ph_ctl : assert property (dec_credit_ph_valid |-> $past(ctl_fire && ctl_beat.eop));
  a_credit_pd_ctl : assert property (dec_credit_pd_valid |-> $past(ctl_fire && ctl_beat.eop));
  a_credit_none_copy :
  assert property (copy_fire |=> !dec_credit_ph_valid && !dec_credit_pd_valid);

  c_merge_copy_after_ctl : cover property (ctl_fire && ctl_beat.eop ##1 copy_fire);
endmodule

bind gva_rx_parse gva_rx_parse_sva u_gva_rx_parse_sva (.*);

bind gva_rx_route gva_rx_route_sva u_gva_rx_route_sva (.*);

bind gva_rx_decode gva_rx_decode_sva u_gva_rx_decode_sva (.*);

bind gva_rx_np_queue gva_rx_np_queue_sva #(
    .DEPTH       (DEPTH),
    .COUNT_W     (COUNT_W),
    .COPY_DEPTH  (COPY_DEPTH),
    .COPY_COUNT_W(COPY_COUNT_W)
) u_gva_rx_np_queue_sva (.*);
