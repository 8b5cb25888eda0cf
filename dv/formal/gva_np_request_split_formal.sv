// Read splitter proof harness

module gva_np_request_split_formal
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    localparam int unsigned FormalTags = 4,
    localparam int unsigned IndexW = $clog2(FormalTags),
    // Cycles the tracker may leave the split read without a sub-request in a fair run
    localparam int unsigned IssueBound = 4,
    // Sub-requests of one read at most: 4 KiB in 128-byte pieces
    localparam int unsigned PieceMax = 32,
    // Cycles from the take to the last sub-request in a fair run
    localparam int unsigned LiveBound = (IssueBound + 1) * PieceMax
) (
    input logic                   take,
    input gva_desc_t              take_desc,
    input logic      [IndexW-1:0] take_request,
    input logic                   issue,
    input logic                   abandon,
    input logic                   max_read_128,
    input logic                   prev_sent,
    input logic      [IndexW-1:0] issue_tag,
    input logic                   watch_pick
);

  // Clock and reset
  logic clk;
  logic rst_n;
  logic sample;

  gva_formal_clock u_clock (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign sample = rst_n && !clk;

  // Unit under proof
  logic                   split_valid;
  logic                   sub_last;
  gva_desc_t              sub_desc;
  logic      [PAGE_W-1:0] sub_start;
  logic      [  PAGE_W:0] sub_stop;
  logic      [PAGE_W-1:0] take_byte_start;
  logic      [  PAGE_W:0] take_byte_end;

  gva_np_split #(
      .NUM_TAGS(FormalTags)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .take              (take),
      .take_desc         (take_desc),
      .take_request      (take_request),
      .issue             (issue),
      .abandon           (abandon),
      .max_read_128      (max_read_128),
      .split_valid       (split_valid),
      .split_request     (),
      .split_first       (),
      .split_prev_tag    (),
      .split_head_pending(),
      .prev_sent         (prev_sent),
      .issue_tag         (issue_tag),
      .sub_last          (sub_last),
      .sub_desc          (sub_desc),
      .sub_start         (sub_start),
      .sub_stop          (sub_stop),
      .take_byte_start   (take_byte_start),
      .take_byte_end     (take_byte_end)
  );

  // Neighbours as the read tracker connects them
  // A read is taken only while no read is split, a sub-request is issued or the read abandoned
  // only while one is, never both, and a read from the requester never crosses 4 KiB.
  always_comb begin
    if (rst_n) begin
      take_idle_m : assume (!(take && split_valid));
      issue_valid_m : assume (!(issue && !split_valid));
      abandon_valid_m : assume (!(abandon && !split_valid));
      issue_alone_m : assume (!(issue && abandon));
      take_page_m :
      assume (!(take && ((11'(take_desc.hdr.address[PAGE_W-1:2]) +
                          ((take_desc.hdr.length_dw == '0) ? 11'd1024 :
                           11'(take_desc.hdr.length_dw))) > 11'd1024)));
    end
  end

  // Watched read, taken while the pick is set
  logic watch_q;
  logic watch_done_q;
  logic watch_abandoned_q;
  logic [PAGE_W-1:0] watch_start_q;
  logic [PAGE_W:0] watch_end_q;
  logic [PAGE_W:0] watch_cursor_q;
  logic [5:0] watch_pieces_q;
  logic watch_open;
  logic watch_issue;

  assign watch_open  = watch_q && !watch_done_q;
  assign watch_issue = watch_open && issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q           <= 1'b0;
      watch_done_q      <= 1'b0;
      watch_abandoned_q <= 1'b0;
      watch_pieces_q    <= '0;
    end else if (take && watch_pick && !watch_q) begin
      watch_q        <= 1'b1;
      watch_start_q  <= take_byte_start;
      watch_end_q    <= take_byte_end;
      watch_cursor_q <= {1'b0, take_byte_start};
      watch_pieces_q <= '0;
    end else if (watch_issue) begin
      watch_cursor_q <= sub_stop;
      watch_pieces_q <= watch_pieces_q + 1'b1;
      if (sub_last) begin
        watch_done_q <= 1'b1;
      end
    end else if (watch_open && abandon) begin
      watch_done_q      <= 1'b1;
      watch_abandoned_q <= 1'b1;
    end
  end

  // Sub-requests cover the read's bytes in order, without gap or overlap, the last one exactly
  // at its end, and each stays inside one completion slot
  logic [  PAGE_W:0] slot_base;
  logic [PAGE_W-2:0] sub_dw_end;

  assign slot_base  = {1'b0, sub_start[PAGE_W-1:SLOT_OFFSET_W], SLOT_OFFSET_W'(0)};
  assign sub_dw_end = sub_stop[PAGE_W:2] + (PAGE_W - 1)'(sub_stop[1:0] != 2'b00);

  always_comb begin
    if (sample) begin
      range_a :
      assert (!(watch_q && ((watch_end_q <= {1'b0, watch_start_q}) ||
                            (watch_end_q > (PAGE_W + 1)'(4096)))));
      sub_start_a : assert (!(watch_issue && ({1'b0, sub_start} != watch_cursor_q)));
      sub_stop_a :
      assert (!(watch_issue && ((sub_stop <= {1'b0, sub_start}) || (sub_stop > watch_end_q))));
      sub_last_a : assert (!(watch_issue && (sub_last != (sub_stop == watch_end_q))));
      sub_aligned_a : assert (!(watch_issue && !sub_last && (sub_stop[1:0] != 2'b00)));
      sub_slot_a : assert (!(watch_issue && (sub_stop - slot_base > (PAGE_W + 1)'(SLOT_BYTES))));
      sub_header_a :
      assert (!(watch_issue &&
                ((sub_desc.hdr.address[PAGE_W-1:2] != sub_start[PAGE_W-1:2]) ||
                 (11'(sub_desc.hdr.length_dw) != 11'(sub_dw_end) - 11'(sub_start[PAGE_W-1:2])))));
      pieces_max_a : assert (!(watch_open && (32'(watch_pieces_q) >= PieceMax)));
      // Invariants
      split_watched_a :
      assert (!(watch_open && !(split_valid && ({1'b0, u_dut.cursor_q} == watch_cursor_q) &&
                                (u_dut.end_q == watch_end_q))));
      cursor_range_a :
      assert (!(watch_open && ((watch_cursor_q < {1'b0, watch_start_q}) ||
                               (watch_cursor_q >= watch_end_q))));
      pieces_cursor_a : assert (!(watch_open && (32'(watch_pieces_q) * 128 > 32'(watch_cursor_q))));
      first_cursor_a :
      assert (!(watch_open && (watch_pieces_q == '0) && (watch_cursor_q != {1'b0, watch_start_q})));
      pieces_cursor_aligned_a :
      assert (!(watch_open && (watch_pieces_q != '0) && (watch_cursor_q[6:0] != 7'd0)));
    end
  end

  // Fair runs, picked once by a flop without reset
  logic fair_q;

  always_ff @(posedge clk) begin
    fair_q <= fair_q;
  end

  // Count the cycles of the watched read, and the cycles since its last sub-request
  localparam int unsigned AgeW = $clog2(LiveBound + 1);

  logic [AgeW-1:0] watch_age_q;
  logic [2:0] watch_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_age_q  <= '0;
      watch_wait_q <= '0;
    end else if (watch_open) begin
      if (watch_age_q != AgeW'(LiveBound)) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
      watch_wait_q <= issue ? '0 : watch_wait_q + 1'b1;
    end
  end

  // Fairness: the tracker issues a sub-request of the split read within IssueBound cycles
  always_comb begin
    if (rst_n && fair_q) begin
      issue_fair_m :
      assume (!(watch_open && (watch_wait_q >= 3'(IssueBound)) && !issue && !abandon));
    end
  end

  always_comb begin
    if (sample) begin
      last_within_bound_a : assert (!(fair_q && watch_open && (watch_age_q == AgeW'(LiveBound))));
      // Invariants of the bound
      wait_bound_a : assert (!(fair_q && watch_open && (32'(watch_wait_q) > IssueBound)));
      age_pieces_a :
      assert (!(fair_q && watch_open &&
                (32'(watch_age_q) > (IssueBound + 1) * 32'(watch_pieces_q) + 32'(watch_wait_q))));
      age_idle_a :
      assert (!(!watch_q && ((watch_age_q != '0) || (watch_wait_q != '0) ||
                             (watch_pieces_q != '0))));
    end
  end

  // Reach
  always_comb begin
    if (sample) begin
      last_c : cover (watch_issue && sub_last && (watch_pieces_q != '0));
      long_c : cover (watch_issue && sub_last && (watch_pieces_q >= 6'd4));
      abandon_c : cover (watch_abandoned_q);
    end
  end

endmodule
