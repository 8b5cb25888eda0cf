// Sealed walker checks

module gva_np_seal_walk_sva
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same names as the package sizes, so that the formal build can shrink them
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned DEPTH = 4,
    parameter int unsigned GROUPS = 4,
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam int unsigned ENTRY_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = PAGE_W - $clog2(RECORD_BYTES) + 1,
    localparam type tag_t = logic [INDEX_W-1:0]
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          take_room,
    input logic                          take,
    input logic                          take_reserve,
    input gva_desc_t                     take_desc,
    input logic           [   ENTRY_W:0] internal_held,
    input logic           [    PAGE_W:0] take_byte_end,
    input tag_t                          take_request,
    input logic           [  PAGE_W-1:0] take_byte_start,
    input logic           [NUM_TAGS-1:0] request_active_q,
    input logic           [NUM_TAGS-1:0] request_ended_q,
    input logic                          completer_up,
    input logic                          end_cpl_valid,
    input tag_t                          end_cpl_request,
    input logic                          end_result_valid,
    input tag_t                          end_result_request,
    input logic                          end_sweep_valid,
    input tag_t                          end_sweep_request,
    input logic                          requester_down,
    input logic                          tag_any,
    input tag_t                          tag_next,
    input logic                          meta_done,
    input tag_t                          line_tag,
    input logic                          txo_room,
    input logic                          walk_issue,
    input logic                          walk_reissue,
    input logic                          walk_drop,
    input tag_t                          walk_tag,
    input read_kind_e                    walk_kind,
    input tag_t                          walk_request,
    input logic                          npt_rd_record_valid,
    input gva_rd_record_t                npt_rd_record,
    input logic                          rd_npt_record_ready,
    // Walker state
    input logic           [   DEPTH-1:0] valid_q,
    input logic           [   DEPTH-1:0] half_mode_q,
    input logic           [ COUNT_W-1:0] data_next_q        [DEPTH],
    input logic           [ COUNT_W-1:0] half_next_q        [DEPTH],
    input logic           [   DEPTH-1:0] retire,
    input logic           [ ENTRY_W-1:0] free_entry,
    input logic                          pend_q,
    input logic           [ ENTRY_W-1:0] pend_entry_q,
    input logic                          pend_ended,
    input logic                          pend_end_now,
    input logic                          pend_cancel,
    input logic                          issue_go,
    input logic                          pick,
    input logic                          pace_ok,
    input logic           [  GROUPS-1:0] slot_valid_q,
    input logic           [  GROUPS-1:0] slot_arrived_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Events at the ports
  logic record_fire;
  tag_t record_tag;
  logic data_issue;
  logic meta_issue;

  assign record_fire = npt_rd_record_valid && rd_npt_record_ready;
  assign record_tag  = npt_rd_record.tag[INDEX_W-1:0];
  assign data_issue  = walk_issue && (walk_kind == READ_DATA);
  assign meta_issue  = walk_issue && (walk_kind == READ_META);

  // Started records, open metadata tags and taken entries, followed from the ports
  logic [NUM_TAGS-1:0] started_q;
  logic [NUM_TAGS-1:0] meta_open_q;
  tag_t                meta_request_q[NUM_TAGS];
  logic [NUM_TAGS-1:0] meta_live;
  logic [   DEPTH-1:0] taken_q;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      meta_live[t] = meta_open_q[t] && request_active_q[meta_request_q[t]] &&
          !request_ended_q[meta_request_q[t]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= '0;
      meta_open_q <= '0;
      taken_q     <= '0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        meta_request_q[t] <= '0;
      end
    end else begin
      if (record_fire && !(data_issue && (walk_tag == record_tag))) begin
        started_q[record_tag] <= 1'b1;
      end
      if ((data_issue || walk_drop) && started_q[walk_tag]) begin
        started_q[walk_tag] <= 1'b0;
      end

      meta_open_q <= meta_live;
      if (meta_done) begin
        meta_open_q[line_tag] <= 1'b0;
      end
      if (meta_issue) begin
        meta_open_q[walk_tag]    <= 1'b1;
        meta_request_q[walk_tag] <= walk_request;
      end

      taken_q <= taken_q & ~(valid_q & retire);
      if (take) begin
        taken_q[free_entry] <= 1'b1;
      end
    end
  end

  // Ends of the taken reads, followed from the ports. Each end of a read has one of these
  // sources in its cycle, which gva_np_track_sva checks, and the request table shows it from
  // the next cycle. A source can also come without an end, when it loses the end port.
  tag_t             read_request_q  [DEPTH];
  logic [DEPTH-1:0] read_internal_q;
  logic [DEPTH-1:0] end_hit;
  logic [DEPTH-1:0] ended;
  logic [DEPTH-1:0] ended_q;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      end_hit[e] = (end_cpl_valid && (end_cpl_request == read_request_q[e])) ||
          (end_result_valid && (end_result_request == read_request_q[e])) ||
          (end_sweep_valid && (end_sweep_request == read_request_q[e])) || !completer_up ||
          (requester_down && !read_internal_q[e]);
      ended[e] = !request_active_q[read_request_q[e]] || request_ended_q[read_request_q[e]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_internal_q <= '0;
      ended_q         <= '0;
      for (int e = 0; e < DEPTH; e++) begin
        read_request_q[e] <= '0;
      end
    end else begin
      ended_q <= ended_q | (taken_q & ended);
      if (take) begin
        read_request_q[free_entry]  <= take_request;
        read_internal_q[free_entry] <= take_desc.internal;
        ended_q[free_entry]         <= 1'b0;
      end
    end
  end

  // Neighbours: what the walker's proof assumes of the read tracker and the tag table
  a_take_room :
  assert property (take |-> take_room);
  a_take_range :
  assert property (take |-> (take_byte_end > (PAGE_W + 1)'(take_byte_start)) &&
                   (take_byte_end <= (PAGE_W + 1)'(2 ** PAGE_W)));
  a_tag_not_meta :
  assert property (tag_any |-> !meta_live[tag_next]);
  a_meta_done_live :
  assert property (meta_done |-> meta_live[line_tag]);
  a_requester_fall :
  assert property (requester_down |=> !requester_down);

  // Each taken read retires exactly once
  a_take_free :
  assert property (take |-> !taken_q[free_entry]);
  a_retire_taken :
  assert property ((valid_q & retire & ~taken_q) == '0);

  // Each record start gets exactly one close, a data read or a drop
  a_record_once :
  assert property (record_fire |-> !started_q[record_tag]);
  a_data_started :
  assert property (data_issue |-> started_q[walk_tag] || (record_fire && (record_tag == walk_tag)));
  a_drop_started :
  assert property (walk_drop |-> started_q[walk_tag] && !data_issue);
  a_issue_live :
  assert property (walk_issue || walk_reissue |->
                   request_active_q[walk_request] && !request_ended_q[walk_request]);

  // A pending step is resolved in the first cycle that TX and the verifier allow, except in
  // the cycle of its read's end, in which it is never issued
  a_step_resolves :
  assert property (pend_q && txo_room && (!npt_rd_record_valid || rd_npt_record_ready) |->
                   issue_go || pend_cancel || walk_drop || (pend_ended && record_fire) ||
                   pend_end_now);

  // No step of a read is issued in the cycle of its end or later
  a_no_issue_after_end :
  assert property (walk_issue || walk_reissue |->
                   !end_hit[pend_entry_q] && !ended[pend_entry_q] && !ended_q[pend_entry_q]);

  // Metadata never holds every tag (design review row T4)
  a_meta_free_tag :
  assert property (meta_issue |-> !meta_open_q[walk_tag]);
  a_meta_tags :
  assert property ($countones(meta_open_q) <= GROUPS && GROUPS < NUM_TAGS);

  // Only a pending step, a group in flight, a second half whose first half is still on its way,
  // the verify spacing or a missing tag holds the walker
  logic [DEPTH-1:0] halves_open;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      halves_open[e] = valid_q[e] && half_mode_q[e] && (half_next_q[e] != data_next_q[e]);
    end
  end

  a_enabled :
  assert property (!pend_q && completer_up && ((slot_valid_q & ~slot_arrived_q) == '0) &&
                   (halves_open == '0) && pace_ok && tag_any && (valid_q != '0) |->
                   pick || ((valid_q & retire) != '0));

  c_record_drop :
  cover property (walk_drop);

  // While an enclave read waits for an entry, a copy engine read takes one only if the engine
  // then holds at most all entries but one
  a_engine_entry_cap :
  assert property (take && take_desc.internal && take_reserve |->
                   32'(internal_held) + 1 <= DEPTH - 1);
  c_engine_entry_capped :
  cover property (take_desc.internal && take_reserve && !take_room &&
                  (32'(internal_held) == DEPTH - 1));
  c_meta_full :
  cover property ($countones(meta_open_q) == GROUPS);

endmodule

bind gva_np_seal_walk gva_np_seal_walk_sva #(
    .NUM_TAGS    (NUM_TAGS),
    .RECORD_BYTES(RECORD_BYTES),
    .DEPTH       (DEPTH),
    .GROUPS      (GROUPS)
) u_seal_walk_sva (
    .*,
    .slot_valid_q  (u_groups.slot_valid_q),
    .slot_arrived_q(u_groups.slot_arrived_q)
);
