// Sealed walker retire and release proof harness

module gva_np_seal_walk_retire_formal
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    localparam int unsigned FormalTags = 4,
    localparam int unsigned FormalRecordBytes = 64,
    // Cycles from the pick of a step to its issue, cancel or drop in a fair run
    localparam int unsigned StepBound = 6,
    // Fair-run response of the tag table, in cycles
    localparam int unsigned TagWait = 16,
    localparam int unsigned MetaWait = 16,
    // Cycles without an issue or a retire while the walker holds a read, in a fair run
    localparam int unsigned ProgressBound = 55
) (
    input logic                          take,
    input gva_desc_t                     take_desc,
    input logic      [         PAGE_W:0] take_byte_end,
    input logic      [              1:0] take_request,
    input logic      [       PAGE_W-1:0] take_byte_start,
    input logic                          max_read_128,
    input logic      [       ADDR_W-1:0] metadata_base,
    input logic      [WINDOW_LOG2_W-1:0] metadata_size_log2,
    input logic      [              3:0] request_active_q,
    input logic      [              3:0] request_ended_q,
    input logic                          completer_up,
    input logic                          verify_waiting,
    input logic                          end_valid,
    input logic      [              1:0] end_request,
    input logic                          end_cpl_valid,
    input logic      [              1:0] end_cpl_request,
    input logic                          end_result_valid,
    input logic      [              1:0] end_result_request,
    input logic                          end_sweep_valid,
    input logic      [              1:0] end_sweep_request,
    input logic                          requester_down,
    input logic                          tag_any,
    input logic      [              1:0] tag_next,
    input logic      [              3:0] tag_done_vector,
    input logic                          meta_done,
    input logic                          txo_room,
    input logic                          commit_final,
    input logic      [              1:0] commit_tag,
    input logic                          commit_linked,
    input logic      [              1:0] line_tag,
    input logic                          rd_npt_record_ready
);

  localparam int unsigned TagW = $clog2(FormalTags);
  localparam int unsigned Depth = FormalTags / 2;
  localparam int unsigned Groups = FormalTags / 2;
  localparam int unsigned AgeW = $clog2(StepBound + 1);
  localparam int unsigned PageBytes = 2 ** PAGE_W;
  localparam int unsigned PageRecords = PageBytes / FormalRecordBytes;

  // Step codes of the walker
  localparam logic [1:0] StepNone = 2'd0;
  localparam logic [1:0] StepMeta = 2'd1;
  localparam logic [1:0] StepData = 2'd2;
  localparam logic [1:0] StepHalf = 2'd3;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [6:0] count_t;

  // Clock and reset
  logic clk;
  logic rst_n;
  logic sample;

  gva_formal_clock u_clock (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign sample = rst_n && !clk;

  // Walker outputs
  logic                             take_room;
  logic                             walk_hold;
  tag_t                             walk_hold_tag;
  logic                             walk_pick;
  logic                             walk_issue;
  logic                             walk_reissue;
  logic                             walk_drop;
  tag_t                             walk_tag;
  read_kind_e                       walk_kind;
  tag_t                             walk_request;
  logic                             walk_end_valid;
  tag_t                             walk_end_request;
  logic           [META_SLOT_W-1:0] line_meta_slot;
  logic                             npt_rd_record_valid;
  gva_rd_record_t                   npt_rd_record;

  // Unit under proof
  gva_np_seal_walk #(
      .NUM_TAGS    (FormalTags),
      .RECORD_BYTES(FormalRecordBytes)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .take_room          (take_room),
      .take               (take),
      .take_reserve       (1'b0),
      .take_desc          (take_desc),
      .take_byte_end      (take_byte_end),
      .take_request       (take_request),
      .take_byte_start    (take_byte_start),
      .max_read_128       (max_read_128),
      .metadata_base      (metadata_base),
      .metadata_size_log2 (metadata_size_log2),
      .request_active_q   (request_active_q),
      .request_ended_q    (request_ended_q),
      .completer_up       (completer_up),
      .verify_waiting     (verify_waiting),
      .end_cpl_valid      (end_cpl_valid),
      .end_cpl_request    (end_cpl_request),
      .end_result_valid   (end_result_valid),
      .end_result_request (end_result_request),
      .end_sweep_valid    (end_sweep_valid),
      .end_sweep_request  (end_sweep_request),
      .requester_down     (requester_down),
      .tag_any            (tag_any),
      .tag_next           (tag_next),
      .tag_done_vector    (tag_done_vector),
      .meta_done          (meta_done),
      .txo_room           (txo_room),
      .commit_final       (commit_final),
      .commit_tag         (commit_tag),
      .commit_linked      (commit_linked),
      .walk_hold          (walk_hold),
      .walk_hold_tag      (walk_hold_tag),
      .walk_pick          (walk_pick),
      .walk_try           (),
      .walk_issue         (walk_issue),
      .walk_reissue       (walk_reissue),
      .walk_drop          (walk_drop),
      .walk_tag           (walk_tag),
      .walk_kind          (walk_kind),
      .walk_request       (walk_request),
      .walk_chained       (),
      .walk_last          (),
      .walk_first         (),
      .walk_head_pending  (),
      .walk_prev_tag      (),
      .walk_prev_sent     (),
      .walk_desc          (),
      .range_start        (),
      .range_stop         (),
      .piece_block        (),
      .piece_start        (),
      .piece_stop         (),
      .walk_end_valid     (walk_end_valid),
      .walk_end_request   (walk_end_request),
      .line_tag           (line_tag),
      .line_meta_slot     (line_meta_slot),
      .npt_rd_record_valid(npt_rd_record_valid),
      .npt_rd_record      (npt_rd_record),
      .rd_npt_record_ready(rd_npt_record_ready)
  );

  // Events at the ports
  logic record_fire;
  tag_t record_tag;
  logic data_issue;
  logic meta_issue;
  logic any_issue;

  assign record_fire = npt_rd_record_valid && rd_npt_record_ready;
  assign record_tag  = npt_rd_record.tag[TagW-1:0];
  assign data_issue  = walk_issue && (walk_kind == READ_DATA);
  assign meta_issue  = walk_issue && (walk_kind == READ_META);
  assign any_issue   = walk_issue || walk_reissue;

  // Shadow state kept from the ports
  // A started record waits for its one close, a data read or a drop. A metadata tag is
  // open from its issue until its last line is in or its read has ended.
  logic [FormalTags-1:0] started_q;
  logic [FormalTags-1:0] meta_open_q;
  tag_t                  meta_request_q[FormalTags];
  logic [FormalTags-1:0] meta_live;
  logic [     Depth-1:0] taken_q;

  always_comb begin
    for (int t = 0; t < FormalTags; t++) begin
      meta_live[t] = meta_open_q[t] && request_active_q[meta_request_q[t]] &&
          !request_ended_q[meta_request_q[t]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= '0;
      meta_open_q <= '0;
      taken_q     <= '0;
      for (int t = 0; t < FormalTags; t++) begin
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

      for (int e = 0; e < Depth; e++) begin
        if (u_dut.retire[e]) begin
          taken_q[e] <= 1'b0;
        end
      end
      if (take) begin
        taken_q[u_dut.free_entry] <= 1'b1;
      end
    end
  end

  // Ends of the taken reads
  // Each entry keeps the read and the engine flag of its take. An end on the end port, a
  // completer link fall, or a requester link fall for a read that is not an engine read ends
  // the read of a taken entry, which stays ended until the entry is taken again. A source of
  // an end (a completer error, a failing result or a timeout of the read), the completer link
  // being down, or such a requester link fall hits the read. Every end comes with a hit, but a
  // source can also come without an end.
  tag_t             read_request_q   [Depth];
  logic [Depth-1:0] read_internal_q;
  logic [Depth-1:0] read_end;
  logic [Depth-1:0] end_hit;
  logic [Depth-1:0] ended_q;
  logic [Depth-1:0] closing_q;
  logic             completer_up_q;
  logic             completer_fall;
  logic             requester_down_q;

  assign completer_fall = completer_up_q && !completer_up;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      read_end[e] = (end_valid && (end_request == read_request_q[e])) || completer_fall ||
          (requester_down && !read_internal_q[e]);
      end_hit[e] = (end_cpl_valid && (end_cpl_request == read_request_q[e])) ||
          (end_result_valid && (end_result_request == read_request_q[e])) ||
          (end_sweep_valid && (end_sweep_request == read_request_q[e])) || !completer_up ||
          (requester_down && !read_internal_q[e]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_internal_q  <= '0;
      ended_q          <= '0;
      closing_q        <= '0;
      completer_up_q   <= 1'b0;
      requester_down_q <= 1'b0;
      for (int e = 0; e < Depth; e++) begin
        read_request_q[e] <= '0;
      end
    end else begin
      completer_up_q   <= completer_up;
      requester_down_q <= requester_down;
      for (int e = 0; e < Depth; e++) begin
        closing_q[e] <= taken_q[e] && read_end[e] && request_active_q[read_request_q[e]] &&
            !request_ended_q[read_request_q[e]];
        if (taken_q[e] && read_end[e]) begin
          ended_q[e] <= 1'b1;
        end
      end
      if (take) begin
        read_request_q[u_dut.free_entry]  <= take_request;
        read_internal_q[u_dut.free_entry] <= take_desc.internal;
        ended_q[u_dut.free_entry]         <= 1'b0;
      end
    end
  end

  // Neighbours
  // The read tracker takes a sealed read only into a free walker entry, with a byte range
  // inside the page that holds at least one byte. The tag table offers no tag whose metadata
  // lines are still awaited for a live read, and reports the last line only of such a tag.
  // A requester link fall lasts one cycle. An end on the end port comes with a source for its
  // read or while the completer link is down. The request table shows the end of an open read
  // of a taken entry from the cycle after the end, as an end flag or a closed entry.
  always_comb begin
    if (sample) begin
      assume (!take || take_room);
      assume (!take || ((take_byte_end > (PAGE_W + 1)'(take_byte_start)) &&
          (take_byte_end <= (PAGE_W + 1)'(PageBytes))));
      assume (!tag_any || !meta_live[tag_next]);
      assume (!meta_done || meta_live[line_tag]);
      assume (!(requester_down_q && requester_down));
      assume (!end_valid || !completer_up ||
          (end_cpl_valid && (end_cpl_request == end_request)) ||
          (end_result_valid && (end_result_request == end_request)) ||
          (end_sweep_valid && (end_sweep_request == end_request)));
      for (int e = 0; e < Depth; e++) begin
        assume (!closing_q[e] || !request_active_q[read_request_q[e]] ||
            request_ended_q[read_request_q[e]]);
      end
    end
  end

  // Fair runs
  // A free constant picks fair runs, in which TX room and the verifier's record ready are
  // never low for two cycles in a row, and a source hits a taken read only with its end. The
  // bounds are checked in fair runs only.
  logic fair_q;
  logic room_low_q;
  logic record_stalled_q;

  always_ff @(posedge clk) begin
    fair_q <= fair_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_low_q       <= 1'b0;
      record_stalled_q <= 1'b0;
    end else begin
      room_low_q       <= !txo_room;
      record_stalled_q <= npt_rd_record_valid && !rd_npt_record_ready;
    end
  end

  always_comb begin
    if (sample && fair_q) begin
      assume (!room_low_q || txo_room);
      assume (!record_stalled_q || rd_npt_record_ready);
      assume ((taken_q & end_hit & ~read_end) == '0);
    end
  end

  // Age of the pending step
  logic [AgeW-1:0] step_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_age_q <= '0;
    end else if (!u_dut.pend_q || u_dut.pick) begin
      step_age_q <= '0;
    end else if (step_age_q != AgeW'(StepBound)) begin
      step_age_q <= step_age_q + 1'b1;
    end
  end

  // Each taken read retires exactly once
  always_comb begin
    if (sample) begin
      take_free_a : assert (!take || !taken_q[u_dut.free_entry]);
      retire_taken_a : assert ((u_dut.valid_q & u_dut.retire & ~taken_q) == '0);
    end
  end

  // Each record start gets exactly one close, which the tag table turns into its release
  always_comb begin
    if (sample) begin
      record_once_a : assert (!record_fire || !started_q[record_tag]);
      data_started_a :
      assert (!data_issue || started_q[walk_tag] || (record_fire && (record_tag == walk_tag)));
      drop_started_a : assert (!walk_drop || (started_q[walk_tag] && !data_issue));
      issue_live_a :
      assert (!any_issue || (request_active_q[walk_request] && !request_ended_q[walk_request]));
      step_bound_a : assert (!(fair_q && u_dut.pend_q && (step_age_q == AgeW'(StepBound))));
    end
  end

  // No step of a read is issued in the cycle of its end or of a hit on it, or after its end
  always_comb begin
    if (sample) begin
      end_issue_a :
      assert (!(any_issue && (read_end[u_dut.pend_entry_q] || end_hit[u_dut.pend_entry_q] ||
          ended_q[u_dut.pend_entry_q])));
    end
  end

  // Metadata never holds every tag
  always_comb begin
    if (sample) begin
      meta_free_tag_a : assert (!meta_issue || !meta_open_q[walk_tag]);
      meta_tags_a : assert ($countones(meta_open_q) <= Groups);
    end
  end

  // Induction invariants
  // The shadow state matches the walker: the started record is the pending data step after
  // its record start, the taken entries are the valid ones, and each open metadata tag is
  // the tag of exactly one group in flight, of a valid entry that still has data to read.
  logic [FormalTags-1:0] pend_started_tag;
  logic [FormalTags-1:0] flight_tag;

  always_comb begin
    pend_started_tag = '0;
    if (u_dut.pend_q && (u_dut.pend_step_q == StepData) && u_dut.pend_started_q) begin
      pend_started_tag[u_dut.pend_tag_q] = 1'b1;
    end
    flight_tag = '0;
    for (int s = 0; s < Groups; s++) begin
      if (u_dut.u_groups.slot_valid_q[s] && !u_dut.u_groups.slot_arrived_q[s]) begin
        flight_tag[u_dut.u_groups.slot_tag_q[s]] = 1'b1;
      end
    end
  end

  for (genvar s = 0; s < Groups; s++) begin : gen_slot_invariants
    logic valid;
    logic flight;
    logic [$clog2(Depth)-1:0] entry;

    assign valid  = u_dut.u_groups.slot_valid_q[s];
    assign flight = valid && !u_dut.u_groups.slot_arrived_q[s];
    assign entry  = u_dut.u_groups.slot_entry_q[s];

    always_comb begin
      if (sample) begin
        slot_entry_a : assert (!valid || u_dut.valid_q[entry]);
        slot_first_a :
        assert (!valid || (u_dut.u_groups.slot_first_q[s] < u_dut.meta_next_q[entry]));
        slot_read_a :
        assert (!valid || (group_end(
            u_dut.read_128_q[entry],
            u_dut.index_low_q[entry],
            u_dut.records_q[entry],
            u_dut.u_groups.slot_first_q[s]
        ) <= u_dut.meta_next_q[entry]));
        slot_start_a :
        assert (!valid || group_start(
            u_dut.read_128_q[entry],
            u_dut.index_low_q[entry],
            u_dut.records_q[entry],
            u_dut.u_groups.slot_first_q[s]
        ));
        slot_data_a :
        assert (!valid || (u_dut.group_first_q[entry] <= u_dut.u_groups.slot_first_q[s]));
        flight_data_a :
        assert (!flight || (u_dut.data_next_q[entry] <= u_dut.u_groups.slot_first_q[s]));
        flight_request_a :
        assert (!flight ||
            (meta_request_q[u_dut.u_groups.slot_tag_q[s]] == u_dut.request_q[entry]));
        for (int o = s + 1; o < Groups; o++) begin
          if (flight && u_dut.u_groups.slot_valid_q[o] && !u_dut.u_groups.slot_arrived_q[o]) begin
            flight_distinct_a :
            assert (u_dut.u_groups.slot_tag_q[o] != u_dut.u_groups.slot_tag_q[s]);
          end
          if (valid && u_dut.u_groups.slot_valid_q[o] && (u_dut.u_groups.slot_entry_q[o] == entry)) begin
            slot_distinct_a :
            assert (u_dut.u_groups.slot_first_q[o] != u_dut.u_groups.slot_first_q[s]);
          end
        end
      end
    end
  end

  // End of the metadata group that starts at a record of an entry
  function automatic count_t group_end(logic read_128, logic [2:0] index_low, count_t records,
                                       count_t first);
    logic   [2:0] position;
    count_t       room;
    count_t       stop;
    position = index_low + first[2:0];
    room = read_128 ? count_t'(3'd4 - {1'b0, position[1:0]}) : count_t'(4'd8 - {1'b0, position});
    stop = first + room;
    return (stop > records) ? records : stop;
  endfunction

  // A group starts at the first record, at a block boundary or at the end of the read
  function automatic logic group_start(logic read_128, logic [2:0] index_low, count_t records,
                                       count_t first);
    logic [2:0] position;
    position = index_low + first[2:0];
    return (first == '0) || (first == records) ||
        (read_128 ? (position[1:0] == 2'd0) : (position == 3'd0));
  endfunction

  count_t entry_group_end[Depth];
  count_t entry_meta_end [Depth];

  // Each entry's read and engine flag match the walker's, the read of an ended entry that is
  // still valid shows its end in the request table, and a pending step of an ended entry has
  // ended.
  for (genvar e = 0; e < Depth; e++) begin : gen_end_invariants
    always_comb begin
      if (sample) begin
        read_request_a : assert (read_request_q[e] == u_dut.request_q[e]);
        read_internal_a : assert (read_internal_q[e] == u_dut.internal_q[e]);
        ended_entry_a : assert (!(ended_q[e] && u_dut.valid_q[e]) || u_dut.ending[e]);
        ended_step_a :
        assert (!(u_dut.pend_q && (u_dut.pend_entry_q == e) && ended_q[e]) || u_dut.pend_ended);
      end
    end
  end

  for (genvar e = 0; e < Depth; e++) begin : gen_entry_invariants
    logic read_128;
    logic [2:0] index_low;
    count_t records;
    count_t meta_next;
    count_t data_next;
    count_t group_first;

    assign read_128 = u_dut.read_128_q[e];
    assign index_low = u_dut.index_low_q[e];
    assign records = u_dut.records_q[e];
    assign meta_next = u_dut.meta_next_q[e];
    assign data_next = u_dut.data_next_q[e];
    assign group_first = u_dut.group_first_q[e];
    assign entry_group_end[e] = group_end(read_128, index_low, records, group_first);
    assign entry_meta_end[e] = group_end(read_128, index_low, records, meta_next);

    always_comb begin
      if (sample && u_dut.valid_q[e]) begin
        entry_records_a : assert ((records != '0) && (records <= count_t'(PageRecords)));
        entry_meta_a : assert (meta_next <= records);
        entry_data_a : assert (data_next <= meta_next);
        entry_group_a : assert (group_first <= data_next);
        entry_in_group_a : assert ((data_next == group_first) || (data_next < entry_group_end[e]));
        entry_group_read_a :
        assert ((group_first == meta_next) || (entry_group_end[e] <= meta_next));
        entry_meta_start_a : assert (group_start(read_128, index_low, records, meta_next));
        entry_group_start_a : assert (group_start(read_128, index_low, records, group_first));
      end
      if (sample) begin
        entry_ahead_self_a : assert (!u_dut.ahead_q[e][e]);
        for (int f = e + 1; f < Depth; f++) begin
          if (u_dut.valid_q[e] && u_dut.valid_q[f]) begin
            entry_order_a : assert (u_dut.ahead_q[e][f] != u_dut.ahead_q[f][e]);
          end
        end
      end
    end
  end

  always_comb begin
    if (sample) begin
      started_pend_a : assert (started_q == pend_started_tag);
      taken_valid_a : assert (taken_q == u_dut.valid_q);
      meta_flight_a : assert (meta_open_q == flight_tag);
      pend_entry_a :
      assert (!u_dut.pend_q || u_dut.pend_dead_q || u_dut.valid_q[u_dut.pend_entry_q]);
      pend_meta_a :
      assert (!(u_dut.pend_q && (u_dut.pend_step_q == StepMeta)) ||
          (!u_dut.u_groups.slot_valid_q[u_dut.pend_slot_q] &&
          !meta_open_q[u_dut.pend_tag_q]));
      pend_step_a : assert (!u_dut.pend_q || (u_dut.pend_step_q != StepNone));
      // 64-byte records are never read in halves
      halves_idle_a :
      assert ((u_dut.half_tag_valid_q == '0) && !u_dut.lookup_q &&
          !(u_dut.pend_q && (u_dut.pend_step_q == StepHalf)));
      if (u_dut.pend_q && !u_dut.pend_dead_q && (u_dut.pend_step_q == StepData)) begin
        pend_data_record_a : assert (u_dut.pend_record_q == u_dut.data_next_q[u_dut.pend_entry_q]);
        pend_data_room_a : assert (u_dut.pend_record_q < u_dut.records_q[u_dut.pend_entry_q]);
        pend_data_slot_a :
        assert (u_dut.u_groups.slot_valid_q[u_dut.pend_slot_q] &&
            u_dut.u_groups.slot_arrived_q[u_dut.pend_slot_q] &&
            (u_dut.u_groups.slot_entry_q[u_dut.pend_slot_q] == u_dut.pend_entry_q) &&
            (u_dut.u_groups.slot_first_q[u_dut.pend_slot_q] ==
            u_dut.group_first_q[u_dut.pend_entry_q]));
        pend_data_end_a :
        assert (u_dut.pend_group_end_q ==
            (u_dut.pend_record_q + 1'b1 == entry_group_end[u_dut.pend_entry_q]));
      end
      if (u_dut.pend_q && !u_dut.pend_dead_q && (u_dut.pend_step_q == StepMeta)) begin
        pend_meta_record_a : assert (u_dut.pend_record_q == u_dut.meta_next_q[u_dut.pend_entry_q]);
        pend_meta_room_a : assert (u_dut.pend_record_q < u_dut.records_q[u_dut.pend_entry_q]);
        pend_meta_count_a :
        assert (count_t'(u_dut.pend_count_q) ==
            entry_meta_end[u_dut.pend_entry_q] - u_dut.pend_record_q);
      end
    end
  end

  // Progress in fair runs
  // In a fair run the completer link stays up, the tag table offers a free tag at least once in
  // every TagWait cycles, and while a metadata group of a live read is in flight, the last line
  // of one such group arrives at least once in every MetaWait cycles. The walker then resolves
  // a step or retires a read at least once in every ProgressBound cycles while it holds a read.
  localparam int unsigned PaceCycles = verify_share_cycles(FormalRecordBytes);
  localparam int unsigned GapW = 6;
  localparam int unsigned IdleW = 7;
  localparam int unsigned SumW = 9;
  localparam int unsigned WaitBase = (2 * MetaWait > PaceCycles - 1) ? 2 * MetaWait :
      PaceCycles - 1;

  logic [ GapW-1:0] tag_low_q;
  logic [ GapW-1:0] meta_gap_q;
  logic [IdleW-1:0] idle_q;
  logic             progress;
  logic [      1:0] flight_count;

  assign progress = walk_issue || walk_reissue || walk_drop || u_dut.pend_cancel ||
      ((u_dut.valid_q & u_dut.retire) != '0) || (u_dut.valid_q == '0);
  assign flight_count = 2'($countones(flight_tag));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_low_q  <= '0;
      meta_gap_q <= '0;
      idle_q     <= '0;
    end else begin
      tag_low_q <= tag_any ? '0 : tag_low_q + GapW'(tag_low_q != '1);
      meta_gap_q <= (meta_done || (meta_live == '0)) ? '0 : meta_gap_q + GapW'(meta_gap_q != '1);
      idle_q <= progress ? '0 : idle_q + IdleW'(idle_q != '1);
    end
  end

  always_comb begin
    if (sample && fair_q) begin
      assume (completer_up);
      assume (tag_any || (tag_low_q < GapW'(TagWait - 1)));
      assume (meta_done || (meta_live == '0) || (meta_gap_q < GapW'(MetaWait - 1)));
    end
  end

  always_comb begin
    if (sample) begin
      progress_a : assert (!(fair_q && (idle_q == IdleW'(ProgressBound))));
      enabled_a :
      assert (!(!u_dut.pend_q && completer_up && (flight_tag == '0) && u_dut.pace_ok &&
          tag_any && (u_dut.valid_q != '0)) || u_dut.pick || progress);
    end
  end

  // Progress invariants
  // Nothing but a pending step, a metadata group in flight, the verify spacing or a missing tag
  // keeps the walker from picking a step. Since the last progress, each of these has waited no
  // longer than its own bound.
  logic   [Depth-1:0] has_current;
  logic   [Depth-1:0] has_next;
  count_t             next_first  [Depth];

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      next_first[e]  = entry_group_end[e];
      has_current[e] = 1'b0;
      has_next[e]    = 1'b0;
      for (int s = 0; s < Groups; s++) begin
        if (u_dut.u_groups.slot_valid_q[s] && (u_dut.u_groups.slot_entry_q[s] == e)) begin
          if (u_dut.u_groups.slot_first_q[s] == u_dut.group_first_q[e]) has_current[e] = 1'b1;
          if (u_dut.u_groups.slot_first_q[s] == next_first[e]) has_next[e] = 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < Depth; e++) begin : gen_progress_invariants
    always_comb begin
      if (sample && u_dut.valid_q[e]) begin
        current_slot_a :
        assert ((u_dut.group_first_q[e] == u_dut.meta_next_q[e]) || has_current[e]);
        next_slot_a : assert (!(next_first[e] < u_dut.meta_next_q[e]) || has_next[e]);
        third_group_a :
        assert (!(next_first[e] < u_dut.meta_next_q[e]) || (group_end(
            u_dut.read_128_q[e], u_dut.index_low_q[e], u_dut.records_q[e], next_first[e]
        ) >= u_dut.meta_next_q[e]));
      end
    end
  end

  always_comb begin
    if (sample && fair_q) begin
      pace_range_a : assert (SumW'(u_dut.pace_q) < SumW'(PaceCycles));
      if (!u_dut.pend_q && !progress) begin
        pace_wait_a :
        assert ((u_dut.pace_q == '0) || (SumW'(u_dut.pace_q) + SumW'(idle_q) <= SumW'(PaceCycles - 1)));
        meta_wait_a :
        assert ((flight_tag == '0) ||
            (SumW'(idle_q) <= SumW'(2 - flight_count) * SumW'(MetaWait) + SumW'(meta_gap_q)));
        tag_wait_a :
        assert (!((flight_tag == '0) && u_dut.pace_ok) ||
            (SumW'(idle_q) <= SumW'(WaitBase) + SumW'(tag_low_q)));
      end
      if (u_dut.pend_q) begin
        step_wait_a : assert (SumW'(idle_q) <= SumW'(WaitBase + TagWait) + SumW'(step_age_q));
      end
    end
  end

  // Reach
  // A step that TX and the verifier would let go, and the hits on its read
  logic record_closed_q;
  logic step_ready;
  logic step_end;
  logic step_hit;
  logic step_internal;

  assign step_ready = u_dut.pend_q && !u_dut.pend_ended && txo_room &&
      ((u_dut.pend_step_q != StepData) || u_dut.pend_started_q || record_fire);
  assign step_end = read_end[u_dut.pend_entry_q];
  assign step_hit = end_hit[u_dut.pend_entry_q];
  assign step_internal = read_internal_q[u_dut.pend_entry_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_closed_q <= 1'b0;
    end else if (data_issue) begin
      record_closed_q <= 1'b1;
    end
  end

  always_comb begin
    if (sample) begin
      record_start_c : cover (record_fire);
      second_record_c : cover (record_fire && record_closed_q);
      drop_c : cover (walk_drop);
      retire_c : cover (|(u_dut.valid_q & u_dut.retire));
      meta_full_c : cover ($countones(meta_open_q) == Groups);
      fair_record_c : cover (fair_q && data_issue && record_closed_q);
      fair_wait_c : cover (fair_q && (idle_q == IdleW'(12)));
      end_held_c : cover (step_ready && step_end && end_valid && completer_up && !requester_down);
      fall_held_c : cover (step_ready && requester_down && !step_internal && !end_valid);
      source_held_c : cover (step_ready && step_hit && !step_end && completer_up);
    end
  end

endmodule
