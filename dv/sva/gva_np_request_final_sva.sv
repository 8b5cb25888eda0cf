// Request table final-completion checks

module gva_np_request_final_sva
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    /* verilator lint_on VARHIDDEN */
    // Cycles an ended read may wait for its status completion to be chosen
    parameter int unsigned SELECT_BOUND = 4096,
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam type tag_t = logic [INDEX_W-1:0]
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       take,
    input tag_t                       take_index,
    input logic                       end_valid,
    input tag_t                       end_index,
    input cpl_status_e                end_status,
    input logic                       end_bridge,
    input gva_desc_t                  take_desc,
    input logic                       commit,
    input tag_t                       select_data_index,
    input logic                       select_done,
    input logic                       select_end,
    input tag_t                       select_end_index,
    input logic                       completer_down,
    input logic                       requester_down,
    input logic        [NUM_TAGS-1:0] request_active_q,
    input logic        [NUM_TAGS-1:0] request_ended_q,
    input logic        [NUM_TAGS-1:0] request_end_pending_q,
    input cpl_status_e                end_job_status,
    input logic                       end_job_bcm,
    input logic        [NUM_TAGS-1:0] request_internal_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Neighbours: a read is taken into a free entry, a piece is committed only for an open read,
  // the last piece only with its commit, a status completion only for a read whose end waits,
  // never in the cycle of a commit, and an end carries UR or CA
  a_take_free :
  assert property (take |-> !request_active_q[take_index]);
  a_commit_open :
  assert property (commit |->
                   request_active_q[select_data_index] && !request_ended_q[select_data_index]);
  a_done_with_commit :
  assert property (select_done |-> commit);
  a_requester_closes :
  assert property (requester_down |=> (request_active_q & ~request_internal_q) == '0);
  a_end_pending :
  assert property (select_end |-> request_end_pending_q[select_end_index]);
  a_end_alone :
  assert property (!(select_end && commit));
  a_end_status :
  assert property (end_valid |-> (end_status == CPL_UR) || (end_status == CPL_CA));

  // Reference of each entry
  logic [NUM_TAGS-1:0] open_q;
  logic [NUM_TAGS-1:0] ended_q;
  logic [NUM_TAGS-1:0] ur_q;
  logic [NUM_TAGS-1:0] bcm_q;
  logic [NUM_TAGS-1:0] internal_q;
  logic [NUM_TAGS-1:0] closed_by_requester;
  logic [NUM_TAGS-1:0] final_data;
  logic [NUM_TAGS-1:0] final_status;
  logic [NUM_TAGS-1:0] end_now;

  always_comb begin
    for (int r = 0; r < NUM_TAGS; r++) begin
      final_data[r] = commit && select_done && (select_data_index == tag_t'(r));
      final_status[r] = select_end && (select_end_index == tag_t'(r));
      end_now[r] = open_q[r] && !ended_q[r] && !final_data[r] &&
          ((end_valid && (end_index == tag_t'(r))) || completer_down);
      // Copy engine reads have no requester link and stay open
      closed_by_requester[r] = requester_down && !internal_q[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= '0;
      ended_q    <= '0;
      ur_q       <= '0;
      bcm_q      <= '0;
      internal_q <= '0;
    end else begin
      for (int r = 0; r < NUM_TAGS; r++) begin
        if (take && (take_index == tag_t'(r))) begin
          open_q[r]     <= 1'b1;
          ended_q[r]    <= 1'b0;
          internal_q[r] <= take_desc.internal;
        end else if (closed_by_requester[r] || final_data[r] || final_status[r]) begin
          open_q[r] <= 1'b0;
        end else if (end_now[r]) begin
          ended_q[r] <= 1'b1;
          ur_q[r]    <= !completer_down && (end_status == CPL_UR);
          bcm_q[r]   <= completer_down || end_bridge;
        end
      end
    end
  end

  // Exactly one final completion for each read, chosen after its first end with that end's
  // status, or with its last piece before any end
  for (genvar r = 0; r < NUM_TAGS; r++) begin : gen_entry
    logic [$clog2(SELECT_BOUND + 1)-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (open_q[r] && ended_q[r] && !final_status[r] && !requester_down &&
                   !internal_q[r]) begin
        wait_q <= wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end

    a_final_open :
    assert property (final_data[r] || final_status[r] |-> open_q[r]);
    a_status_after_end :
    assert property (final_status[r] |-> ended_q[r]);
    a_status_first_end :
    assert property (final_status[r] |-> end_job_status == (ur_q[r] ? CPL_UR : CPL_CA));
    // A bridge-made abort (timeout or link down) is marked for the copy engine
    a_status_bcm :
    assert property (final_status[r] |-> end_job_bcm == bcm_q[r]);
    a_internal_flag :
    assert property (open_q[r] |-> request_internal_q[r] == internal_q[r]);
    a_data_before_end :
    assert property (final_data[r] |-> !ended_q[r]);
    a_active_open :
    assert property (request_active_q[r] == open_q[r]);
    a_ended_flag :
    assert property (open_q[r] |-> request_ended_q[r] == ended_q[r]);
    a_pending_ended :
    assert property (request_end_pending_q[r] == (open_q[r] && ended_q[r]));
    // Edges of the table's flags
    a_active_rise :
    assert property ($rose(request_active_q[r]) |-> $past(take && (take_index == tag_t'(r))));
    a_active_fall :
    assert property ($fell(
        request_active_q[r]
    ) |-> $past(
        final_data[r] || final_status[r] || closed_by_requester[r]
    ));
    a_ended_rise :
    assert property ($rose(
        request_ended_q[r]
    ) |-> $past(
        request_active_q[r] && ((end_valid && (end_index == tag_t'(r))) || completer_down)
    ));
    a_ended_kept :
    assert property ($fell(
        request_ended_q[r]
    ) && request_active_q[r] |-> $past(
        take && (take_index == tag_t'(r))
    ));
    a_status_chosen :
    assert property (wait_q != ($clog2(SELECT_BOUND + 1))'(SELECT_BOUND));
  end

endmodule

bind gva_np_request gva_np_request_final_sva #(.NUM_TAGS(NUM_TAGS)) u_np_request_final_sva (.*);

// Read splitter checks, beside the request table whose reads it splits
module gva_np_split_final_sva
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Cycles a split read may wait for its next sub-request
    parameter int unsigned ISSUE_BOUND = 1 << 20
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   take,
    input logic                   issue,
    input logic                   abandon,
    input logic                   split_valid,
    input logic                   sub_last,
    input gva_desc_t              sub_desc,
    input logic      [PAGE_W-1:0] sub_start,
    input logic      [  PAGE_W:0] sub_stop,
    input logic      [PAGE_W-1:0] take_byte_start,
    input logic      [  PAGE_W:0] take_byte_end
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned WAIT_W = $clog2(ISSUE_BOUND + 1);

  logic [  PAGE_W:0] cursor_q;
  logic [  PAGE_W:0] end_q;
  logic [  PAGE_W:0] slot_base;
  logic [PAGE_W-2:0] sub_dw_end;
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q <= '0;
      end_q    <= '0;
      wait_q   <= '0;
    end else begin
      if (take) begin
        cursor_q <= {1'b0, take_byte_start};
        end_q    <= take_byte_end;
      end else if (issue) begin
        cursor_q <= sub_stop;
      end
      wait_q <= (split_valid && !issue && !abandon && !take) ? wait_q + 1'b1 : '0;
    end
  end

  assign slot_base  = {1'b0, sub_start[PAGE_W-1:SLOT_OFFSET_W], SLOT_OFFSET_W'(0)};
  assign sub_dw_end = sub_stop[PAGE_W:2] + (PAGE_W - 1)'(sub_stop[1:0] != 2'b00);

  // Neighbours: one read is split at a time, and a sub-request or an abandon only while it is
  a_take_idle :
  assert property (take |-> !split_valid);
  a_issue_valid :
  assert property (issue || abandon |-> split_valid && !(issue && abandon));

  // Sub-requests cover the read in order, the last one exactly at its end, each in one slot
  a_range :
  assert property (take |-> (take_byte_end > {1'b0, take_byte_start}) &&
                   (take_byte_end <= (PAGE_W + 1)'(4096)));
  a_sub_start :
  assert property (issue |-> {1'b0, sub_start} == cursor_q);
  a_sub_stop :
  assert property (issue |-> (sub_stop > {1'b0, sub_start}) && (sub_stop <= end_q));
  a_sub_last :
  assert property (issue |-> sub_last == (sub_stop == end_q));
  a_sub_aligned :
  assert property (issue && !sub_last |-> sub_stop[1:0] == 2'b00);
  a_sub_slot :
  assert property (issue |-> sub_stop - slot_base <= (PAGE_W + 1)'(SLOT_BYTES));
  a_sub_header :
  assert property (issue |-> (sub_desc.hdr.address[PAGE_W-1:2] == sub_start[PAGE_W-1:2]) &&
                   (11'(sub_desc.hdr.length_dw) ==
                    11'(sub_dw_end) - 11'(sub_start[PAGE_W-1:2])));
  a_issue_within_bound :
  assert property (wait_q != WAIT_W'(ISSUE_BOUND));

endmodule

bind gva_np_split gva_np_split_final_sva u_np_split_final_sva (.*);
