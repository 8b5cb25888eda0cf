// Copy engine checker

module gva_copy_sva
  import gva_pkg::*;
  import gva_copy_pkg::*;
  import gva_seal_pkg::gva_sec_req_t;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             svc_copy_valid,
    input gva_sec_req_t                     svc_copy_req,
    input logic                             copy_svc_rsp_valid,
    input gva_link_status_t                 ectl_copy_status,
    input logic                             copy_rxp_valid,
    input gva_beat_t                        copy_rxp_beat,
    input logic                             rxp_copy_ready,
    input logic                             copy_npt_valid,
    input gva_desc_t                        copy_npt_desc,
    input logic                             npt_copy_ready,
    input logic                             cpb_copy_valid,
    input gva_beat_t                        cpb_copy_beat,
    input logic                             copy_cpb_ready,
    input logic                             cpb_copy_fill_valid,
    input gva_beat_t                        cpb_copy_fill_beat,
    input logic                             copy_cpb_fill_ready,
    input logic                             copy_txo_valid,
    input gva_beat_t                        copy_txo_beat,
    input gva_desc_t                        copy_txo_desc,
    input logic                             txo_copy_ready,
    input copy_events_t                     copy_svc_events,
    input logic                             copy_svc_irq,
    input copy_state_e                      state,
    input copy_index_t                      in_flight,
    input logic                             issue_fire,
    input copy_slot_t                       issue_fire_slot,
    input copy_low_t                        issue_low,
    input logic             [          4:0] issue_count,
    input logic             [COPY_SPAN-1:0] slot_tags          [COPY_SLOTS],
    input logic                             slot_idle          [COPY_SLOTS],
    input logic             [          8:0] outstanding        [COPY_SLOTS],
    input logic                             status_valid,
    input logic                             status_ready,
    input logic                             status_done,
    input logic                             fill_read_valid,
    input logic                             fill_read_ready,
    input logic                             spill_ram_claim,
    input logic                             fill_ram_read,
    input logic                             request_spill,
    input logic                             request_fill
);

  logic rxp_open_q;
  logic txo_open_q;
  logic cpb_open_q;
  logic fill_open_q;
  logic status_open_q;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Track the TLP that each stream is inside
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_open_q    <= 1'b0;
      txo_open_q    <= 1'b0;
      cpb_open_q    <= 1'b0;
      fill_open_q   <= 1'b0;
      status_open_q <= 1'b0;
    end else begin
      if (copy_rxp_valid && rxp_copy_ready) begin
        rxp_open_q <= !copy_rxp_beat.eop;
      end
      if (copy_txo_valid && txo_copy_ready) begin
        txo_open_q <= !copy_txo_beat.eop;
      end
      if (cpb_copy_valid && copy_cpb_ready) begin
        cpb_open_q <= !cpb_copy_beat.eop;
      end
      if (cpb_copy_fill_valid && copy_cpb_fill_ready) begin
        fill_open_q <= !cpb_copy_fill_beat.eop;
      end
      if (status_valid && status_ready) begin
        status_open_q <= 1'b1;
      end else if (status_done) begin
        status_open_q <= 1'b0;
      end
    end
  end

  // Register port answers every request of its range in the next cycle, and nothing else
  a_register_answer :
  assert property (svc_copy_valid && ({svc_copy_req.dw_addr, 2'b00} >= OFFSET_COPY) &&
                   ({svc_copy_req.dw_addr, 2'b00} <= OFFSET_COPY_LAST) |=> copy_svc_rsp_valid);
  a_register_only_answer :
  assert property (copy_svc_rsp_valid |-> $past(svc_copy_valid) &&
                   ({$past(svc_copy_req.dw_addr), 2'b00} >= OFFSET_COPY) &&
                   ({$past(svc_copy_req.dw_addr), 2'b00} <= OFFSET_COPY_LAST));

  // Outputs hold until taken
  a_rxp_hold :
  assert property (copy_rxp_valid && !rxp_copy_ready |=> copy_rxp_valid && $stable(copy_rxp_beat));
  a_npt_hold :
  assert property (copy_npt_valid && !npt_copy_ready |=> copy_npt_valid && $stable(copy_npt_desc));
  a_txo_hold :
  assert property (copy_txo_valid && !txo_copy_ready |=> copy_txo_valid && $stable(
      copy_txo_beat
  ) && (!copy_txo_beat.sop || $stable(
      copy_txo_desc
  )));
  a_fill_read_hold :
  assert property (fill_read_valid && !fill_read_ready |=> fill_read_valid);

  // Outputs are framed TLPs, merged only at TLP boundaries
  a_rxp_frame :
  assert property (copy_rxp_valid |-> (copy_rxp_beat.sop == !rxp_open_q));
  a_txo_frame :
  assert property (copy_txo_valid |-> (copy_txo_beat.sop == !txo_open_q));
  a_rxp_no_nullify :
  assert property (copy_rxp_valid |-> !copy_rxp_beat.nullify);

  // Inputs are framed too
  a_cpb_frame :
  assume property (cpb_copy_valid |-> (cpb_copy_beat.sop == !cpb_open_q));
  a_fill_frame :
  assume property (cpb_copy_fill_valid |-> (cpb_copy_fill_beat.sop == !fill_open_q));

  // Requests carry the internal-owner bit and keep to their sizes
  a_npt_request :
  assert property (copy_npt_valid |->
      copy_npt_desc.internal && (copy_npt_desc.hdr.kind == KIND_MRD) &&
      (copy_npt_desc.hdr.length_dw != '0) && (copy_npt_desc.hdr.length_dw <= LENGTH_W'(64)) &&
      ((7'(copy_npt_desc.hdr.address[7:2]) + 7'(copy_npt_desc.hdr.length_dw)) <= 7'd64));
  a_txo_write :
  assert property (copy_txo_valid && copy_txo_beat.sop |->
      copy_txo_desc.internal && copy_txo_desc.last && !copy_txo_desc.marker &&
      (copy_txo_desc.hdr.kind == KIND_MWR));

  // Nothing new issues without bus mastering or once the engine stops
  a_issue_master :
  assert property (issue_fire |-> ectl_copy_status.bus_master_enable);
  a_issue_running :
  assert property (issue_fire |-> (state != COPY_STATE_STOPPING) && (state != COPY_STATE_STOPPED));
  a_issue_count :
  assert property (issue_fire |-> (issue_count != '0) && (issue_count <= 5'(COPY_SPAN)));

  // Tags stay unique while their request is in flight
  a_tag_unique :
  assert property (issue_fire |-> !slot_tags[issue_fire_slot][issue_low]);

  // Descriptors in flight and their progress stay in range
  a_in_flight :
  assert property (in_flight <= copy_index_t'(COPY_SLOTS));
  for (genvar slot = 0; slot < COPY_SLOTS; slot++) begin : gen_slot
    a_outstanding :
    assert property (outstanding[slot] <= 9'(COPY_SPAN * COPY_SPAN));
    a_idle_no_tags :
    assert property (slot_idle[slot] |-> (slot_tags[slot] == '0));
  end

  // One status write at a time
  a_status_done :
  assert property (status_done |-> status_open_q);

  // The path RAM output belongs to one completion path at a time
  a_ram_owner :
  assert property (!(fill_ram_read && spill_ram_claim));
  // The request register holds a spill read or a fill read, never both
  a_one_request :
  assert property (!(request_spill && request_fill));
  c_spill_stall :
  cover property (copy_rxp_valid && !rxp_copy_ready && !copy_rxp_beat.sop);
  c_fill_and_status :
  cover property (fill_read_valid && status_valid);
  c_irq :
  cover property (copy_svc_irq);
  c_failed :
  cover property (copy_svc_events.descriptor_failed);
endmodule

bind gva_copy gva_copy_sva u_gva_copy_sva (
    .in_flight  (u_ring.in_flight),
    .outstanding(u_slots.outstanding_q),
    .request_spill(u_issue.spill_valid_q),
    .request_fill(u_issue.fill_valid_q),
    .*
);
