// TX orderer checker

module gva_tx_order_sva
  import gva_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               link_down,
    input logic                               txo_seal_ready,
    input logic                               txo_npt_ready,
    input logic                               txo_cpb_ready,
    input logic                               txo_rxp_cpl_ready,
    input logic                               txo_svc_cpl_ready,
    input logic                               txo_svc_irq_ready,
    input logic                               seal_txo_valid,
    input gva_beat_t                          seal_txo_beat,
    input gva_desc_t                          seal_txo_desc,
    input logic                               txo_ctl_valid,
    input gva_beat_t                          txo_ctl_beat,
    input logic                               txo_ctl_nullify,
    input logic                               ctl_txo_ready,
    input logic                               link_up_port,
    input logic                               out_wait,
    input logic                               out_np,
    input logic                               txo_npt_sent_valid,
    input logic           [              7:0] txo_npt_sent_tag,
    input logic                               txo_npt_held_valid,
    input logic           [              7:0] txo_npt_held_tag,
    input logic                               txo_ctl_irq_valid,
    input logic           [     VECTOR_W-1:0] txo_ctl_irq_vector,
    input logic                               ctl_txo_irq_ready,
    input gva_tx_credit_t                     ctl_txo_credit,
    input pnum_t                              txo_pnum_done,
    input pnum_t                              pnum_issued,
    input logic                               grant_posted,
    input logic                               grant_np,
    input logic                               grant_cpb,
    input logic                               grant_rxp,
    input logic                               grant_svc,
    input logic           [     LENGTH_W-1:0] posted_length,
    input gva_cpl_hdr_t                       cpb_hdr,
    input gva_cpl_hdr_t                       rxp_hdr,
    input gva_cpl_hdr_t                       svc_hdr,
    input logic           [ HDR_CREDIT_W-1:0] consumed_ph,
    input logic           [DATA_CREDIT_W-1:0] consumed_pd,
    input logic           [ HDR_CREDIT_W-1:0] consumed_nph,
    input logic           [ HDR_CREDIT_W-1:0] consumed_cplh,
    input logic           [DATA_CREDIT_W-1:0] consumed_cpld,
    input pnum_t                              np_stamp,
    input pnum_t                              cpb_stamp,
    input pnum_t                              rxp_stamp,
    input pnum_t                              svc_stamp,
    input logic                               irq_take,
    input pnum_t                              irq_stamp,
    input logic           [              2:0] posted_desc_count,
    input logic           [              6:0] posted_data_count,
    input logic           [              4:0] np_count,
    input logic           [              1:0] out_count,
    input logic                               stage_valid,
    input logic                               stage_held,
    input logic           [       DATA_W+4:0] stage_landing,
    input logic                               retire_push,
    input logic                               retire_room,

    // Engine writes and metadata reports
    input logic                                 merge_fire,
    input logic                                 merge_sop,
    input logic                                 merge_eop,
    input logic                                 merge_local,
    input logic                                 side_is_host,
    input logic                                 merge_last,
    input logic                                 merge_marker,
    input pnum_t                                merge_pnum,
    input logic                                 report_take,
    input logic                           [7:0] report_take_tag,
    input logic                                 report_take_dropped,
    input logic                                 meta_valid,
    input logic                           [7:0] meta_tag,
    input logic                                 meta_flushed,
    input logic                                 meta_doom,
    input logic                                 meta_drop,
    input logic                                 posted_open,
    input gva_tx_order_pkg::local_stamp_t       local_entered,
    input gva_tx_order_pkg::local_stamp_t       local_done
);

  // Credit rule of the interface specification, written apart from the unit's own functions
  function automatic logic header_fits(gva_hdr_credit_t credit, logic [HDR_CREDIT_W-1:0] consumed,
                                       logic [HDR_CREDIT_W-1:0] need);
    logic [HDR_CREDIT_W-1:0] room;
    room = credit.limit - (consumed + credit.own_consumed + need);
    return credit.infinite || (room <= HDR_CREDIT_W'(1 << (HDR_CREDIT_W - 1)));
  endfunction

  function automatic logic data_fits(gva_data_credit_t credit, logic [DATA_CREDIT_W-1:0] consumed,
                                     logic [DATA_CREDIT_W-1:0] need);
    logic [DATA_CREDIT_W-1:0] room;
    room = credit.limit - (consumed + credit.own_consumed + need);
    return credit.infinite || (room <= DATA_CREDIT_W'(1 << (DATA_CREDIT_W - 1)));
  endfunction

  // Data credits of a payload, in 4-DW units with a length of zero meaning 1,024 DWs
  function automatic logic [DATA_CREDIT_W-1:0] payload_need(logic [LENGTH_W-1:0] length_dw);
    int length;
    length = (length_dw == '0) ? 1024 : int'(length_dw);
    return DATA_CREDIT_W'((length + 3) / 4);
  endfunction

  // Only the length and the data flag are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [DATA_CREDIT_W-1:0] completion_need(gva_cpl_hdr_t hdr);
    return hdr.with_data ? payload_need(hdr.length_dw) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [DATA_CREDIT_W-1:0] posted_need;

  assign posted_need = payload_need(posted_length);

  // Handshake stability on TX
  tx_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      txo_ctl_valid && !ctl_txo_ready |=> txo_ctl_valid && $stable(
      txo_ctl_beat
  ) && $stable(
      txo_ctl_nullify
  ));

  irq_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      txo_ctl_irq_valid && !ctl_txo_irq_ready |=> txo_ctl_irq_valid &&
      $stable(
      txo_ctl_irq_vector
  ));

  nullify_with_eop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      txo_ctl_valid && txo_ctl_nullify |-> txo_ctl_beat.eop);

  // TX framing
  // Every TLP that TX starts ends with exactly one last beat, nullified or not.
  logic frame_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
    end else if (txo_ctl_valid && ctl_txo_ready) begin
      frame_open_q <= !txo_ctl_beat.eop;
    end
  end

  frame_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) txo_ctl_valid && !frame_open_q |->
                   txo_ctl_beat.sop)
  else $error("TX beat without sop offered while no TLP is open");

  frame_inside_a :
  assert property (@(posedge clk) disable iff (!rst_n) txo_ctl_valid && frame_open_q |->
                   !txo_ctl_beat.sop)
  else $error("TX sop beat offered while a TLP is open");

  // No transfer in reset
  reset_ready_a :
  assert property (@(posedge clk)
      !rst_n |-> !(txo_seal_ready || txo_npt_ready || txo_cpb_ready || txo_rxp_cpl_ready ||
                   txo_svc_cpl_ready || txo_svc_irq_ready || txo_ctl_valid || txo_ctl_irq_valid));

  // Header on TX
  logic [31:0] tx_dw0;
  logic tx_completion;
  logic tx_posted;
  logic tx_read;
  logic [DATA_CREDIT_W-1:0] tx_data_need;
  logic tx_take;
  logic offered_q;
  logic first_header;

  assign tx_dw0 = txo_ctl_beat.data[31:0];
  assign tx_completion = (tx_dw0[28:24] == 5'b01010);
  assign tx_posted = !tx_completion && tx_dw0[30];
  assign tx_read = !tx_completion && !tx_dw0[30];
  assign tx_data_need = tx_dw0[30] ? payload_need(tx_dw0[LENGTH_W-1:0]) : '0;
  assign tx_take = txo_ctl_valid && ctl_txo_ready;
  assign first_header = txo_ctl_valid && txo_ctl_beat.sop && !offered_q;

  // Count the TLPs that TX took on the present link
  // A TLP counts when its last beat is taken without nullify, and only when the port's link_up was
  // high from its first beat to its last. A TLP of one beat that waits on TX over a link down
  // therefore counts on the new link when TX takes it after the rise, and nowhere when TX takes it
  // while link_up is low.
  logic tlp_live_q;
  logic tlp_posted_q;
  logic tlp_read_q;
  logic [DATA_CREDIT_W-1:0] tlp_data_need_q;
  logic tlp_counted;
  logic tlp_posted;
  logic tlp_read;
  logic [DATA_CREDIT_W-1:0] tlp_data_need;
  logic [HDR_CREDIT_W-1:0] sent_ph_q;
  logic [DATA_CREDIT_W-1:0] sent_pd_q;
  logic [HDR_CREDIT_W-1:0] sent_nph_q;
  logic [HDR_CREDIT_W-1:0] sent_cplh_q;
  logic [DATA_CREDIT_W-1:0] sent_cpld_q;
  gva_tx_credit_t credit_prev_q;
  logic link_prev_q;

  assign tlp_posted = txo_ctl_beat.sop ? tx_posted : tlp_posted_q;
  assign tlp_read = txo_ctl_beat.sop ? tx_read : tlp_read_q;
  assign tlp_data_need = txo_ctl_beat.sop ? tx_data_need : tlp_data_need_q;
  assign tlp_counted = tx_take && txo_ctl_beat.eop && !txo_ctl_nullify && link_up_port &&
      (txo_ctl_beat.sop || tlp_live_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q       <= 1'b0;
      tlp_live_q      <= 1'b0;
      tlp_posted_q    <= 1'b0;
      tlp_read_q      <= 1'b0;
      tlp_data_need_q <= '0;
      sent_ph_q       <= '0;
      sent_pd_q       <= '0;
      sent_nph_q      <= '0;
      sent_cplh_q     <= '0;
      sent_cpld_q     <= '0;
      credit_prev_q   <= '0;
      link_prev_q     <= 1'b0;
    end else begin
      offered_q     <= txo_ctl_valid && !ctl_txo_ready;
      credit_prev_q <= ctl_txo_credit;
      link_prev_q   <= link_up_port;
      if (tx_take && txo_ctl_beat.sop) begin
        tlp_live_q      <= link_up_port;
        tlp_posted_q    <= tx_posted;
        tlp_read_q      <= tx_read;
        tlp_data_need_q <= tx_data_need;
      end else if (!link_up_port) begin
        tlp_live_q <= 1'b0;
      end
      if (!link_up_port) begin
        sent_ph_q   <= '0;
        sent_pd_q   <= '0;
        sent_nph_q  <= '0;
        sent_cplh_q <= '0;
        sent_cpld_q <= '0;
      end else if (tlp_counted && tlp_posted) begin
        sent_ph_q <= sent_ph_q + 1'b1;
        sent_pd_q <= sent_pd_q + tlp_data_need;
      end else if (tlp_counted && tlp_read) begin
        sent_nph_q <= sent_nph_q + 1'b1;
      end else if (tlp_counted) begin
        sent_cplh_q <= sent_cplh_q + 1'b1;
        sent_cpld_q <= sent_cpld_q + tlp_data_need;
      end
    end
  end

  // No TLP without credit
  // The rule is applied when TX first sees a header, with the limits and own counts of the cycle
  // before and the TLPs taken before it on the present link. A header first offered in the cycle
  // after the port's link_up fell is not checked, since its link has ended.
  logic posted_fits;
  logic np_fits;
  logic cpl_fits;

  assign posted_fits = header_fits(
      credit_prev_q.ph, sent_ph_q, 8'd1
  ) && data_fits(
      credit_prev_q.pd, sent_pd_q, tx_data_need
  );
  assign np_fits = header_fits(credit_prev_q.nph, sent_nph_q, 8'd1);
  assign cpl_fits = header_fits(
      credit_prev_q.cplh, sent_cplh_q, 8'd1
  ) && data_fits(
      credit_prev_q.cpld, sent_cpld_q, tx_data_need
  );

  // A posted write is judged at its last beat, because the unit returns the credits of a write that
  // will end with nullify as soon as it knows, which can be before the header is first offered.
  // The controller discards that write, so it needs no credit.
  logic posted_unfit_q;
  logic [DATA_CREDIT_W-1:0] posted_unfit_need_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_unfit_q      <= 1'b0;
      posted_unfit_need_q <= '0;
    end else if (first_header) begin
      posted_unfit_q      <= tx_posted && link_prev_q && !posted_fits;
      posted_unfit_need_q <= tx_data_need;
    end else if (tx_take && txo_ctl_beat.eop) begin
      posted_unfit_q <= 1'b0;
    end
  end

  posted_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_take && txo_ctl_beat.eop && posted_unfit_q |-> txo_ctl_nullify)
  else
    $error(
        "posted write of %0d data credits first offered without credit left whole",
        posted_unfit_need_q
    );

  np_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_header && tx_read && link_prev_q |-> np_fits)
  else
    $error(
        "read first offered with NPH limit %0h, taken %0h, own %0h",
        credit_prev_q.nph.limit,
        sent_nph_q,
        credit_prev_q.nph.own_consumed
    );

  cpl_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_header && tx_completion && link_prev_q |-> cpl_fits)
  else
    $error(
        "completion of %0d data credits first offered with CPLH limit %0h, taken %0h, own %0h",
        tx_data_need,
        credit_prev_q.cplh.limit,
        sent_cplh_q,
        credit_prev_q.cplh.own_consumed
    );

  // The unit's own counts cover every header that it offers
  // They already hold the header, charged at its grant, so it needs nothing more.
  logic posted_counts_fit;
  logic np_counts_fit;
  logic cpl_counts_fit;

  assign posted_counts_fit = header_fits(
      ctl_txo_credit.ph, consumed_ph, 8'd0
  ) && data_fits(
      ctl_txo_credit.pd, consumed_pd, 12'd0
  );
  assign np_counts_fit = header_fits(ctl_txo_credit.nph, consumed_nph, 8'd0);
  assign cpl_counts_fit = header_fits(
      ctl_txo_credit.cplh, consumed_cplh, 8'd0
  ) && data_fits(
      ctl_txo_credit.cpld, consumed_cpld, 12'd0
  );

  offer_counts_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_header && link_prev_q |-> (tx_posted && $past(
      posted_counts_fit
  )) || (tx_read && $past(
      np_counts_fit
  )) || (tx_completion && $past(
      cpl_counts_fit
  )));

  // Admission at the grant, with the credit port of the cycle before
  // The need of a posted piece is taken from the length of the header that the piece is sent with.
  posted_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_posted |-> header_fits(
      credit_prev_q.ph, consumed_ph, 8'd1
  ) && data_fits(
      credit_prev_q.pd, consumed_pd, posted_need
  ))
  else
    $error(
        "posted piece of %0d DWs granted with PD limit %0h, consumed %0h, own %0h",
        posted_length,
        credit_prev_q.pd.limit,
        consumed_pd,
        credit_prev_q.pd.own_consumed
    );

  // A granted piece is charged its whole need
  posted_charge_a :
  assert property (@(posedge clk) disable iff (!rst_n || link_down) grant_posted |=>
                   consumed_pd == $past(
      consumed_pd + posted_need
  ));

  np_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_np |-> header_fits(
      credit_prev_q.nph, consumed_nph, 8'd1
  ));

  cpl_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_cpb || grant_rxp || grant_svc) |->
      header_fits(
      credit_prev_q.cplh, consumed_cplh, 8'd1
  ) && data_fits(
      credit_prev_q.cpld,
      consumed_cpld,
      completion_need(
          grant_cpb ? cpb_hdr : grant_rxp ? rxp_hdr : svc_hdr)
  ));

  // A header waits unoffered only while the link is up
  wait_header_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_wait |-> !txo_ctl_valid);

  wait_link_a :
  assert property (@(posedge clk) disable iff (!rst_n) link_down && $past(link_down) |-> !out_wait);

  // A read header that no longer fits goes back to its queue instead of waiting
  wait_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_wait |-> !out_np);

  waited_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) first_header && $past(
      out_wait
  ) |-> !tx_read);

  // While the link is down only a TLP of one beat still on TX, and not taken while the port's
  // link_up was low, keeps its header credit
  logic one_beat_read;
  logic one_beat_completion;

  assign one_beat_read = txo_ctl_valid && txo_ctl_beat.sop && txo_ctl_beat.eop && tx_read &&
      !(ctl_txo_ready && !link_up_port);
  assign one_beat_completion = txo_ctl_valid && txo_ctl_beat.sop && txo_ctl_beat.eop &&
      tx_completion && !(ctl_txo_ready && !link_up_port);

  down_counts_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      link_down
  ) |-> (consumed_ph == '0) && (consumed_pd == '0) && (consumed_cpld == '0) &&
      (consumed_nph == HDR_CREDIT_W'($past(
      one_beat_read
  ))) && (consumed_cplh == HDR_CREDIT_W'($past(
      one_beat_completion
  ))));

  // A read header still offered while the link is down is shown to the read tracker
  held_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      txo_npt_held_valid == (link_down && txo_ctl_valid && txo_ctl_beat.sop && tx_read));

  held_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      txo_npt_held_valid |-> txo_npt_held_tag == txo_ctl_beat.data[47:40]);

  // A read is reported sent when TX takes its header with the port's link_up high
  sent_report_a :
  assert property (@(posedge clk) disable iff (!rst_n) txo_npt_sent_valid == $past(
      tx_take && txo_ctl_beat.sop && tx_read && link_up_port
  ));

  sent_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n) txo_npt_sent_valid |-> txo_npt_sent_tag == $past(
      txo_ctl_beat.data[47:40]
  ));

  one_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {grant_posted, grant_np, grant_cpb, grant_rxp, grant_svc}
  ));

  // Stamps are reached before anything passes them
  np_stamp_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_np |-> pnum_reached(
      pnum_issued, np_stamp
  ));

  cpb_stamp_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_cpb |-> pnum_reached(
      pnum_issued, cpb_stamp
  ));

  local_stamp_a :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_rxp |-> pnum_reached(
      pnum_issued, rxp_stamp
  )) and(grant_svc |-> pnum_reached(
      pnum_issued, svc_stamp
  )));

  irq_stamp_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq_take |-> pnum_reached(
      txo_pnum_done, irq_stamp
  ));

  // Posted numbers only move forward
  done_forward_a :
  assert property (@(posedge clk) disable iff (!rst_n || link_down) pnum_reached(
      txo_pnum_done, $past(txo_pnum_done)
  ) && pnum_reached(
      pnum_issued, txo_pnum_done
  ));

  posted_order_a :
  assert property (@(posedge clk) disable iff (!rst_n || link_down)
      seal_txo_valid && txo_seal_ready && seal_txo_beat.sop |->
      pnum_reached(
      seal_txo_desc.pnum, pnum_issued
  ));

  // Queue invariants
  posted_desc_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) posted_desc_count <= 3'd4);

  posted_data_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) posted_data_count <= 7'd64);

  np_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) np_count <= 5'd17);

  out_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, out_count} + 3'(stage_valid) <= 3'd2);

  // Queues stay empty once the link has been down a cycle, reset included
  np_flushed_a :
  assert property (@(posedge clk) disable iff (!rst_n) link_down && $past(
      link_down
  ) |-> np_count == 5'd0 && posted_desc_count == 3'd0);

  // A beat held in the issue stage keeps its flags and data, the RAM payload included
  stage_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) stage_held |=> $stable(stage_landing));

  retire_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) retire_push |-> retire_room);

  // Engine writes merge with the posted stream only at TLP boundaries
  logic merge_open_q;
  logic merge_owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_open_q  <= 1'b0;
      merge_owner_q <= 1'b0;
    end else if (merge_fire) begin
      merge_open_q  <= !merge_eop;
      merge_owner_q <= merge_local;
    end
  end

  merge_boundary_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_fire && merge_open_q |-> !merge_sop && (merge_local == merge_owner_q));

  merge_sop_a :
  assert property (@(posedge clk) disable iff (!rst_n) merge_fire && !merge_open_q |-> merge_sop);

  // Engine writes between entry and exit never exceed the posted descriptor queue
  local_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      gva_tx_order_pkg::local_stamp_t'(local_entered - local_done) <= 4);

  // Arm the report model at the first reset, since a random start state can pulse before it
  bit report_model_armed;
  initial report_model_armed = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      report_model_armed <= 1'b1;
    end
  end

  // One metadata report for each engine metadata write taken, in the order taken, and reported
  // flushed when it was dropped on arrival
  logic [7:0] report_model_q[$];
  logic report_dropped_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_model_q.delete();
      report_dropped_q.delete();
    end else begin
      if (report_model_armed && meta_valid) begin
        if (report_model_q.size() == 0) begin
          $error("metadata report for tag %0d without a metadata write taken", meta_tag);
        end else begin
          if (report_model_q[0] != meta_tag) begin
            $error("metadata report for tag %0d, expected tag %0d", meta_tag, report_model_q[0]);
          end
          if (report_dropped_q[0] && !meta_flushed) begin
            $error("metadata write of tag %0d dropped on arrival and reported sent", meta_tag);
          end
          void'(report_model_q.pop_front());
          void'(report_dropped_q.pop_front());
        end
      end
      if (report_take) begin
        report_model_q.push_back(report_take_tag);
        report_dropped_q.push_back(report_take_dropped);
      end
    end
  end

  report_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) report_model_q.size() <= 8);

  // On side H the TLP behind one that completes its record carries the same number with last set,
  // which the fate of the record's metadata write relies on
  logic  record_wait_q;
  pnum_t record_pnum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_wait_q <= 1'b0;
      record_pnum_q <= '0;
    end else if (merge_fire && !merge_open_q) begin
      record_wait_q <= side_is_host && !merge_last && !merge_marker;
      record_pnum_q <= merge_pnum;
    end
  end

  record_follower_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_fire && !merge_open_q && record_wait_q |-> merge_last && (merge_pnum == record_pnum_q));

  // A metadata write that follows a lost TLP is dropped only as the first beat of a TLP, and only
  // while the whole posted path is empty, so that its number can count as done at once
  meta_doom_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) meta_doom |-> !posted_open);

  meta_drop_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_drop |-> (posted_desc_count == '0) && (txo_pnum_done == pnum_issued));

endmodule

bind gva_tx_order gva_tx_order_sva u_gva_tx_order_sva (
    .clk(clk),
    .rst_n(rst_n),
    .link_down(link_down),
    .txo_seal_ready(txo_seal_ready),
    .txo_npt_ready(txo_npt_ready),
    .txo_cpb_ready(txo_cpb_ready),
    .txo_rxp_cpl_ready(txo_rxp_cpl_ready),
    .txo_svc_cpl_ready(txo_svc_cpl_ready),
    .txo_svc_irq_ready(txo_svc_irq_ready),
    .seal_txo_valid(seal_txo_valid),
    .seal_txo_beat(seal_txo_beat),
    .seal_txo_desc(seal_txo_desc),
    .txo_ctl_valid(txo_ctl_valid),
    .txo_ctl_beat(txo_ctl_beat),
    .txo_ctl_nullify(txo_ctl_nullify),
    .ctl_txo_ready(ctl_txo_ready),
    .link_up_port(ctl_txo_status.link_up),
    .out_wait(out_wait_q),
    .out_np(out_np_q),
    .txo_npt_sent_valid(txo_npt_sent_valid),
    .txo_npt_sent_tag(txo_npt_sent_tag),
    .txo_npt_held_valid(txo_npt_held_valid),
    .txo_npt_held_tag(txo_npt_held_tag),
    .txo_ctl_irq_valid(txo_ctl_irq_valid),
    .txo_ctl_irq_vector(txo_ctl_irq_vector),
    .ctl_txo_irq_ready(ctl_txo_irq_ready),
    .ctl_txo_credit(ctl_txo_credit),
    .txo_pnum_done(txo_pnum_done),
    .pnum_issued(pnum_issued),
    .grant_posted(grant_posted),
    .grant_np(grant_np),
    .grant_cpb(grant_cpb),
    .grant_rxp(grant_rxp),
    .grant_svc(grant_svc),
    .posted_length(posted_head_req.length_dw),
    .cpb_hdr(cpb_txo_desc.hdr),
    .rxp_hdr(rxp_txo_cpl.hdr),
    .svc_hdr(svc_txo_cpl.hdr),
    .consumed_ph(consumed_ph_q),
    .consumed_pd(consumed_pd_q),
    .consumed_nph(consumed_nph_q),
    .consumed_cplh(consumed_cplh_q),
    .consumed_cpld(consumed_cpld_q),
    .np_stamp(np_head_stamp),
    .cpb_stamp(cpb_txo_desc.stamp),
    .rxp_stamp(rxp_txo_cpl.stamp),
    .svc_stamp(svc_txo_cpl.stamp),
    .irq_take(irq_take),
    .irq_stamp(svc_txo_irq.stamp),
    .posted_desc_count(posted_desc_count),
    .posted_data_count(posted_data_count),
    .np_count(np_count),
    .out_count(2'(out_valid_q || out_wait_q)),
    .stage_valid(stage_valid_q),
    .stage_held(stage_valid_q && !stage_free && !link_down),
    .stage_landing(landing),
    .retire_push(issue_posted_data && posted_data_eop && !link_down),
    .retire_room(u_retire_fifo.push_ready),
    .merge_fire(u_posted.in_valid && u_posted.in_ready),
    .merge_sop(u_posted.in_beat.sop),
    .merge_eop(u_posted.in_beat.eop),
    .merge_local(u_posted.in_local),
    .side_is_host(SIDE_IS_HOST),
    .merge_last(u_posted.in_desc.last),
    .merge_marker(u_posted.in_desc.marker),
    .merge_pnum(u_posted.in_desc.pnum),
    .report_take       (u_posted.in_valid && u_posted.in_ready && u_posted.in_beat.sop &&
                        u_posted.in_entry.report),
    .report_take_tag(u_posted.in_desc.hdr.tag),
    .report_take_dropped(u_posted.drop_beat),
    .meta_valid(txo_copy_meta_valid),
    .meta_tag(txo_copy_meta_tag),
    .meta_flushed(txo_copy_meta_flushed),
    .meta_doom(u_posted.meta_doom),
    .meta_drop(u_posted.meta_drop),
    .posted_open(u_posted.in_open_q),
    .local_entered(u_posted.local_entered),
    .local_done(u_posted.local_done)
);
