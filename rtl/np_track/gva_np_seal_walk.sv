// Sealed read walker

module gva_np_seal_walk
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam type tag_t = logic [INDEX_W-1:0]
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Sealed request taken off the queue head
    output logic                                      take_room,
    input  logic                                      take,
    input  logic                                      take_reserve,
    // Only the header fields copied into sub-requests and the record fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_desc_t                                 take_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [                PAGE_W:0] take_byte_end,
    input  tag_t                                      take_request,
    input  logic           [              PAGE_W-1:0] take_byte_start,
    input  logic                                      max_read_128,
    input  logic           [              ADDR_W-1:0] metadata_base,
    input  logic           [       WINDOW_LOG2_W-1:0] metadata_size_log2,
    // Requests, completer link and inbound verify
    input  logic           [            NUM_TAGS-1:0] request_active_q,
    input  logic           [            NUM_TAGS-1:0] request_ended_q,
    input  logic                                      completer_up,
    input  logic                                      verify_waiting,
    // Possible ends in this cycle, which the request table shows a cycle later
    input  logic                                      end_cpl_valid,
    input  tag_t                                      end_cpl_request,
    input  logic                                      end_result_valid,
    input  tag_t                                      end_result_request,
    input  logic                                      end_sweep_valid,
    input  tag_t                                      end_sweep_request,
    input  logic                                      requester_down,
    // Tags
    input  logic                                      tag_any,
    input  tag_t                                      tag_next,
    input  logic           [            NUM_TAGS-1:0] tag_done_vector,
    input  logic                                      meta_done,
    input  logic                                      txo_room,
    // Output chain
    input  logic                                      commit_final,
    input  tag_t                                      commit_tag,
    input  logic                                      commit_linked,
    // Sub-request to issue
    output logic                                      walk_hold,
    output tag_t                                      walk_hold_tag,
    output logic                                      walk_pick,
    output logic                                      walk_try,
    output logic                                      walk_issue,
    output logic                                      walk_reissue,
    output logic                                      walk_drop,
    output tag_t                                      walk_tag,
    output read_kind_e                                walk_kind,
    output tag_t                                      walk_request,
    output logic                                      walk_chained,
    output logic                                      walk_last,
    output logic                                      walk_first,
    output logic                                      walk_head_pending,
    output tag_t                                      walk_prev_tag,
    output logic                                      walk_prev_sent,
    output gva_desc_t                                 walk_desc,
    output logic           [       SLOT_OFFSET_W-1:0] range_start,
    output logic           [         SLOT_OFFSET_W:0] range_stop,
    output logic           [PAGE_W-SLOT_OFFSET_W-1:0] piece_block,
    output logic           [       SLOT_OFFSET_W-1:0] piece_start,
    output logic           [         SLOT_OFFSET_W:0] piece_stop,
    // Read to end because the completer link is down
    output logic                                      walk_end_valid,
    output tag_t                                      walk_end_request,
    // Metadata slot of a line
    input  tag_t                                      line_tag,
    output logic           [         META_SLOT_W-1:0] line_meta_slot,
    // Record start toward the verifier
    output logic                                      npt_rd_record_valid,
    output gva_rd_record_t                            npt_rd_record,
    input  logic                                      rd_npt_record_ready
);

  // Walker depth and metadata groups in flight follow the tag count, so that metadata never
  // holds every tag
  localparam int unsigned HALF_TAGS = (NUM_TAGS > 1) ? NUM_TAGS / 2 : 1;
  localparam int unsigned DEPTH = (HALF_TAGS < 4) ? HALF_TAGS : 4;
  localparam int unsigned GROUPS = (HALF_TAGS < META_SLOTS) ? HALF_TAGS : META_SLOTS;
  localparam int unsigned ENTRY_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned GROUP_SLOT_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned RECORD_OFFSET_W = $clog2(RECORD_BYTES);
  localparam int unsigned RECORD_NUMBER_W = PAGE_W - RECORD_OFFSET_W;
  localparam int unsigned COUNT_W = RECORD_NUMBER_W + 1;
  localparam int unsigned RECORD_TAG_DEPTH = DEPTH * (2 ** RECORD_NUMBER_W);
  localparam string WORD_MACRO = (NUM_TAGS == 32) ? "fakeregfile_32x46" : "flops";
  localparam string RECORD_TAG_MACRO = (NUM_TAGS == 32) ? "fakeregfile_64x64" : "flops";
  localparam logic [SLOT_OFFSET_W:0] HALF = (SLOT_OFFSET_W + 1)'(RECORD_BYTES / 2);
  localparam logic [SLOT_OFFSET_W:0] FULL = (SLOT_OFFSET_W + 1)'(RECORD_BYTES);
  localparam int unsigned META_BYTES_W = 5;
  localparam logic [LENGTH_W-1:0] RECORD_DW = LENGTH_W'(RECORD_BYTES / 4);
  localparam logic [LENGTH_W-1:0] HALF_DW = LENGTH_W'(RECORD_BYTES / 8);
  localparam logic [RECORD_OFFSET_W-3:0] HALF_DW_OFFSET = (RECORD_OFFSET_W - 2)'(RECORD_BYTES / 8);
  localparam bit RECORD_HALVES = (RECORD_BYTES > 128);
  localparam int unsigned PACE_CYCLES = verify_share_cycles(RECORD_BYTES);
  localparam int unsigned PACE_W = $clog2(PACE_CYCLES);

  // Refuse record sizes that a slot cannot place
  if ((RECORD_BYTES < 64) || (RECORD_BYTES > SLOT_BYTES) ||
      ((RECORD_BYTES & (RECORD_BYTES - 1)) != 0)) begin : gen_size_check
    $error("gva_np_seal_walk: %0d-byte records are not built", RECORD_BYTES);
  end

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [GROUP_SLOT_W-1:0] group_slot_t;

  // Request fields read when a step of the request is issued
  typedef struct packed {
    bdf_t                      requester_id;
    logic [2:0]                tc;
    logic [2:0]                attr;
    logic                      poisoned;
    pnum_t                     pnum;
    logic [ADDR_W-1:PAGE_W]    page;
    context_t                  context_id;
    logic [RECORD_INDEX_W-1:0] record_index;
    logic [SLOT_OFFSET_W-1:0]  byte_start;
    logic [SLOT_OFFSET_W-1:0]  byte_end;
  } walk_word_t;

  typedef enum logic [1:0] {
    STEP_NONE = 2'd0,
    STEP_META = 2'd1,
    STEP_DATA = 2'd2,
    STEP_HALF = 2'd3
  } step_e;

  // Requests in flight
  logic        [          DEPTH-1:0] valid_q;
  logic        [          DEPTH-1:0] internal_q;
  logic        [          ENTRY_W:0] internal_held;
  tag_t                              request_q         [DEPTH];
  logic        [          DEPTH-1:0] half_mode_q;
  logic        [          DEPTH-1:0] read_128_q;
  logic        [                2:0] index_low_q       [DEPTH];
  logic        [RECORD_NUMBER_W-1:0] first_record_q    [DEPTH];
  count_t                            records_q         [DEPTH];
  count_t                            meta_next_q       [DEPTH];
  count_t                            data_next_q       [DEPTH];
  count_t                            half_next_q       [DEPTH];
  count_t      [          DEPTH-1:0] group_first_q;
  logic        [          DEPTH-1:0] first_q;
  tag_t                              prev_tag_q        [DEPTH];
  logic        [          DEPTH-1:0] head_pending_q;
  tag_t                              half_tag_q        [DEPTH];
  logic        [          DEPTH-1:0] half_tag_valid_q;
  logic        [          DEPTH-1:0] ahead_q           [DEPTH];

  // Step being issued
  logic                              pend_q;
  step_e                             pend_step_q;
  entry_t                            pend_entry_q;
  tag_t                              pend_tag_q;
  group_slot_t                       pend_slot_q;
  count_t                            pend_record_q;
  logic        [                3:0] pend_count_q;
  logic                              pend_group_end_q;
  logic                              pend_last_q;
  logic                              pend_started_q;
  logic                              pend_dead_q;
  logic        [         PACE_W-1:0] pace_q;

  // Second-half tag lookup in flight
  logic                              lookup_q;
  entry_t                            lookup_entry_q;

  logic        [          DEPTH-1:0] entry_free;
  logic        [          DEPTH-1:0] ending;
  logic        [          DEPTH-1:0] retire;
  logic        [          DEPTH-1:0] prev_sent;
  logic        [          DEPTH-1:0] can_half;
  logic        [          DEPTH-1:0] can_meta;
  logic        [          DEPTH-1:0] can_data;
  step_e                             pick_step;
  logic        [          DEPTH-1:0] group_hit;
  group_slot_t [          DEPTH-1:0] group_slot;
  logic        [                3:0] group_room        [DEPTH];
  logic        [          DEPTH-1:0] group_last;
  logic                              slot_free_any;
  group_slot_t                       slot_free;
  logic                              pick;
  entry_t                            pick_entry;
  entry_t                            free_entry;
  logic                              pace_ok;
  logic                              pend_ended;
  logic                              pend_end_now;
  logic                              pend_cancel;
  logic                              record_fire;
  logic                              issue_try;
  logic                              issue_go;
  logic                              lookup_go;
  entry_t                            lookup_entry;
  walk_word_t                        take_word;
  walk_word_t                        word;
  tag_t                              record_tag_read;
  logic        [ RECORD_INDEX_W-1:0] step_index;
  logic        [RECORD_NUMBER_W-1:0] step_record;
  logic        [         PAGE_W-1:0] record_base;
  logic        [  SLOT_OFFSET_W-1:0] slot_base;
  logic        [         ADDR_W-1:0] meta_mask;
  // The DW address is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [         ADDR_W-1:0] meta_address;
  /* verilator lint_on UNUSEDSIGNAL */
  // The record number of the last byte is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [           PAGE_W:0] take_last_byte;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [RECORD_NUMBER_W-1:0] take_first_record;
  logic        [RECORD_NUMBER_W-1:0] take_last_record;

  // Oldest entry of a mask: none of the others in the mask is ahead of it
  function automatic entry_t oldest(logic [DEPTH-1:0] mask, logic [DEPTH-1:0] ahead[DEPTH]);
    entry_t index;
    index = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (mask[e] && ((mask & ahead[e]) == '0)) index = entry_t'(e);
    end
    return index;
  endfunction

  // Records of the new request
  assign take_last_byte = take_byte_end - 1'b1;
  assign take_first_record = take_byte_start[PAGE_W-1:RECORD_OFFSET_W];
  assign take_last_record = take_last_byte[PAGE_W-1:RECORD_OFFSET_W];

  // Free entry for a new request; the step of an entry that has just ended stays until it is
  // dropped
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      entry_free[e] = !valid_q[e] && !(pend_q && (pend_entry_q == entry_t'(e)));
    end
    free_entry = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (entry_free[e]) free_entry = entry_t'(e);
    end
  end

  // Keep one entry for a waiting enclave read: copy engine reads then hold at most all but one
  always_comb begin
    internal_held = '0;
    for (int e = 0; e < DEPTH; e++) begin
      internal_held = internal_held + (ENTRY_W + 1)'(!entry_free[e] && internal_q[e]);
    end
  end

  assign take_room = (entry_free != '0) &&
      (!take_desc.internal || !take_reserve || (32'(internal_held) < DEPTH - 1));

  // A request that has ended gives up its entry, its metadata slots and its step at once; one
  // whose reads are all issued gives up its entry in the next cycle
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      ending[e] = valid_q[e] && (!request_active_q[request_q[e]] || request_ended_q[request_q[e]]);
      retire[e] = ending[e] || (valid_q[e] && !(pend_q && (pend_entry_q == entry_t'(e))) &&
          (half_mode_q[e] ? (half_next_q[e] == records_q[e]) :
          (data_next_q[e] == records_q[e])));
    end
  end

  // Reads taken while the completer link is down end at once
  always_comb begin
    walk_end_valid   = 1'b0;
    walk_end_request = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (valid_q[e] && !ending[e] && !completer_up) begin
        walk_end_valid   = 1'b1;
        walk_end_request = request_q[e];
      end
    end
  end

  // New sealed data reads are spaced while inbound records wait for verify
  assign pace_ok = !verify_waiting || (pace_q == '0);

  // Steps that each request could take now, with the size of its next group
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      logic   [2:0] meta_position;
      logic   [2:0] data_position;
      count_t       meta_left;
      meta_position = index_low_q[e] + meta_next_q[e][2:0];
      data_position = index_low_q[e] + data_next_q[e][2:0];
      if (read_128_q[e]) begin
        group_room[e] = 4'd4 - {2'b00, meta_position[1:0]};
        group_last[e] = (data_position[1:0] == 2'b11);
      end else begin
        group_room[e] = 4'd8 - {1'b0, meta_position};
        group_last[e] = (data_position == 3'b111);
      end
      meta_left = records_q[e] - meta_next_q[e];
      if (meta_left < count_t'(group_room[e])) begin
        group_room[e] = meta_left[3:0];
      end

      can_half[e] = valid_q[e] && !retire[e] && completer_up && half_tag_valid_q[e] &&
          tag_done_vector[half_tag_q[e]];
      can_meta[e] = valid_q[e] && !retire[e] && completer_up && (meta_next_q[e] < records_q[e]) &&
          slot_free_any && tag_any;
      can_data[e] = valid_q[e] && !retire[e] && completer_up && (data_next_q[e] < records_q[e]) &&
          group_hit[e] && tag_any && pace_ok;
    end
  end

  // Pick a step: a second half, which needs no new tag, then metadata, which the free slots
  // keep at most a few groups ahead, then data, each for the oldest request that can take it.
  // Metadata goes ahead of data, or the data reads of the oldest requests would hold every tag
  // and the metadata of the next ones would wait a whole round trip.
  always_comb begin
    if (can_half != '0) begin
      pick_step  = STEP_HALF;
      pick_entry = oldest(can_half, ahead_q);
    end else if (can_meta != '0) begin
      pick_step  = STEP_META;
      pick_entry = oldest(can_meta, ahead_q);
    end else begin
      pick_step  = STEP_DATA;
      pick_entry = oldest(can_data, ahead_q);
    end
  end

  assign pick = !pend_q && ((can_half | can_meta | can_data) != '0);
  assign walk_pick = pick && (pick_step != STEP_HALF);

  // Issue the step, or drop it when its read has ended. The entry of an ended read is cleared
  // a cycle later, so the end is kept with the step. No step of a read is issued in the cycle
  // of its end either, which the request table shows only from the next cycle, so that no host
  // read of an ended read is ever issued. Each source of an end is matched on its own, ahead of
  // the end port's priority, so a step also waits for an end that loses the port in this cycle.
  assign pend_ended = pend_q && (pend_dead_q || ending[pend_entry_q]);
  assign pend_end_now = (end_cpl_valid && (end_cpl_request == request_q[pend_entry_q])) ||
      (end_result_valid && (end_result_request == request_q[pend_entry_q])) ||
      (end_sweep_valid && (end_sweep_request == request_q[pend_entry_q])) || !completer_up ||
      (requester_down && !internal_q[pend_entry_q]);
  assign pend_cancel = pend_ended && (pend_step_q != STEP_DATA);

  // A record start stays offered until the verifier takes it, even when its read ends meanwhile.
  // The data read of a record whose read has ended is never issued, and its tag goes back to the
  // verifier as a release.
  assign npt_rd_record_valid = pend_q && (pend_step_q == STEP_DATA) && !pend_started_q;
  assign record_fire = npt_rd_record_valid && rd_npt_record_ready;
  assign walk_drop = pend_ended && (pend_step_q == STEP_DATA) && pend_started_q;
  assign issue_try = pend_q && !pend_ended && txo_room &&
      ((pend_step_q != STEP_DATA) || pend_started_q || record_fire);
  assign issue_go = issue_try && !pend_end_now;

  assign walk_hold = pend_q && (pend_step_q != STEP_HALF);
  assign walk_hold_tag = pend_tag_q;
  // The splitter and the issue multiplexers follow the step before the end check, which keeps
  // the end port off their paths
  assign walk_try = issue_try;
  assign walk_issue = issue_go && (pend_step_q != STEP_HALF);
  assign walk_reissue = issue_go && (pend_step_q == STEP_HALF);
  assign walk_tag = pend_tag_q;
  assign walk_kind = (pend_step_q == STEP_META) ? READ_META : READ_DATA;
  assign walk_request = request_q[pend_entry_q];
  assign walk_chained = (pend_step_q == STEP_DATA);
  assign walk_last = pend_last_q;
  assign walk_first = first_q[pend_entry_q];
  assign walk_head_pending = head_pending_q[pend_entry_q];
  assign walk_prev_tag = prev_tag_q[pend_entry_q];
  assign walk_prev_sent = prev_sent[pend_entry_q];

  // The previous data tag of a request was sent without a successor linked to it
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      prev_sent[e] = valid_q[e] && !first_q[e] && commit_final && !commit_linked &&
          (commit_tag == prev_tag_q[e]);
    end
  end

  // Request fields, one word per read
  assign take_word = '{
          requester_id: take_desc.hdr.requester_id,
          tc: take_desc.hdr.tc,
          attr: take_desc.hdr.attr,
          poisoned: take_desc.hdr.poisoned,
          pnum: take_desc.pnum,
          page: take_desc.hdr.address[ADDR_W-1:PAGE_W],
          context_id: take_desc.context_id,
          record_index: take_desc.record_index,
          byte_start: take_byte_start[SLOT_OFFSET_W-1:0],
          byte_end: take_byte_end[SLOT_OFFSET_W-1:0]
      };

  gva_ram_1r1w #(
      .WIDTH($bits(walk_word_t)),
      .DEPTH(NUM_TAGS),
      .MACRO(WORD_MACRO)
  ) u_words (
      .clk         (clk),
      .write_enable(take),
      .write_addr  (take_request[INDEX_W-1:0]),
      .write_data  (take_word),
      .read_enable (pick),
      .read_addr   (request_q[pick_entry][INDEX_W-1:0]),
      .read_data   (word)
  );

  // Record index and record number of the step
  assign step_index = word.record_index + RECORD_INDEX_W'(pend_record_q);
  assign step_record = first_record_q[pend_entry_q] + pend_record_q[RECORD_NUMBER_W-1:0];

  // Place a record at its own offset in the slot, so that the slot offset equals address bits
  // 7:0 for data as well
  assign record_base = {step_record, RECORD_OFFSET_W'(0)};
  assign slot_base = record_base[SLOT_OFFSET_W-1:0];

  // Metadata address of a record: the low m bits come from 32 times the index
  assign meta_mask = ~({ADDR_W{1'b1}} << metadata_size_log2);
  assign meta_address = (metadata_base & ~meta_mask) |
      ((ADDR_W'(step_index) << META_BYTES_W) & meta_mask);

  // Record start
  assign npt_rd_record = '{
          tag: tag_index_t'(pend_tag_q),
          meta_slot: META_SLOT_W'(pend_slot_q),
          position: step_index[GROUP_POSITION_W-1:0],
          context_id: word.context_id,
          record_index: step_index
      };

  // Address, length and slot range of the step
  // A metadata range starts at the record's place in its block of eight, so that the slot
  // offset equals address bits 7:0 as the completion check expects.
  always_comb begin
    walk_desc                  = '0;
    walk_desc.hdr.kind         = KIND_MRD;
    walk_desc.hdr.tc           = word.tc;
    walk_desc.hdr.attr         = word.attr;
    walk_desc.hdr.poisoned     = word.poisoned;
    walk_desc.hdr.requester_id = word.requester_id;
    walk_desc.hdr.first_be     = 4'hF;
    walk_desc.hdr.last_be      = 4'hF;
    walk_desc.pnum             = word.pnum;
    unique case (pend_step_q)
      STEP_META: begin
        walk_desc.hdr.address = meta_address[ADDR_W-1:2];
        walk_desc.hdr.length_dw = LENGTH_W'({pend_count_q, 3'b000});
        range_start = {step_index[GROUP_POSITION_W-1:0], 5'd0};
        range_stop = {1'b0, range_start} + {pend_count_q, 5'd0};
      end
      STEP_HALF: begin
        walk_desc.hdr.address = {word.page, step_record, HALF_DW_OFFSET};
        walk_desc.hdr.length_dw = HALF_DW;
        range_start = slot_base + HALF[SLOT_OFFSET_W-1:0];
        range_stop = {1'b0, slot_base} + FULL;
      end
      default: begin
        walk_desc.hdr.address = {word.page, step_record, (RECORD_OFFSET_W - 2)'(0)};
        walk_desc.hdr.length_dw = half_mode_q[pend_entry_q] ? HALF_DW : RECORD_DW;
        range_start = slot_base;
        range_stop = {1'b0, slot_base} + (half_mode_q[pend_entry_q] ? HALF : FULL);
      end
    endcase
  end

  // Requested bytes inside the record
  assign piece_block = record_base[PAGE_W-1:SLOT_OFFSET_W];
  assign piece_start = (pend_record_q == '0) ? word.byte_start : slot_base;
  assign piece_stop = !pend_last_q ? ({1'b0, slot_base} + FULL) :
      {(word.byte_end == '0), word.byte_end};

  // Data tag of each record, read back for its second half
  always_comb begin
    lookup_go    = 1'b0;
    lookup_entry = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (valid_q[e] && !retire[e] && half_mode_q[e] && !half_tag_valid_q[e] &&
          (half_next_q[e] < data_next_q[e]) && !(lookup_q && (lookup_entry_q == entry_t'(e)))) begin
        lookup_go    = 1'b1;
        lookup_entry = entry_t'(e);
      end
    end
  end

  gva_ram_1r1w #(
      .WIDTH(INDEX_W),
      .DEPTH(RECORD_TAG_DEPTH),
      .MACRO(RECORD_TAG_MACRO)
  ) u_record_tags (
      .clk         (clk),
      .write_enable(walk_issue && (pend_step_q == STEP_DATA) && half_mode_q[pend_entry_q]),
      .write_addr  ({pend_entry_q, pend_record_q[RECORD_NUMBER_W-1:0]}),
      .write_data  (pend_tag_q),
      .read_enable (lookup_go),
      .read_addr   ({lookup_entry, half_next_q[lookup_entry][RECORD_NUMBER_W-1:0]}),
      .read_data   (record_tag_read)
  );

  // Step state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q         <= 1'b0;
      pend_started_q <= 1'b0;
      pend_dead_q    <= 1'b0;
      pace_q         <= '0;
      lookup_q       <= 1'b0;
      lookup_entry_q <= '0;
    end else begin
      if (pick) begin
        pend_q         <= 1'b1;
        pend_started_q <= 1'b0;
      end else if (issue_go || pend_cancel || walk_drop) begin
        pend_q <= 1'b0;
      end
      if (record_fire) begin
        pend_started_q <= 1'b1;
      end

      // Keep the end of the step's read
      if (pick) begin
        pend_dead_q <= 1'b0;
      end else if (pend_ended) begin
        pend_dead_q <= 1'b1;
      end

      // Space record starts by the verify share
      if (record_fire) begin
        pace_q <= PACE_W'(PACE_CYCLES - 1);
      end else if (pace_q != '0) begin
        pace_q <= pace_q - 1'b1;
      end

      lookup_q <= lookup_go;
      if (lookup_go) begin
        lookup_entry_q <= lookup_entry;
      end
    end
  end

  // Fields of the step, loaded on a gated clock when it is picked
  logic pick_clk;

  gva_clock_gate u_pick_gate (
      .clk        (clk),
      .enable     (pick),
      .test_enable(1'b0),
      .clk_gated  (pick_clk)
  );

  always_ff @(posedge pick_clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_step_q      <= STEP_NONE;
      pend_entry_q     <= '0;
      pend_tag_q       <= '0;
      pend_slot_q      <= '0;
      pend_record_q    <= '0;
      pend_count_q     <= '0;
      pend_group_end_q <= 1'b0;
      pend_last_q      <= 1'b0;
    end else begin
      pend_step_q      <= pick_step;
      pend_entry_q     <= pick_entry;
      pend_count_q     <= group_room[pick_entry];
      pend_last_q      <= 1'b0;
      pend_group_end_q <= 1'b0;
      unique case (pick_step)
        STEP_HALF: begin
          pend_tag_q    <= half_tag_q[pick_entry];
          pend_slot_q   <= group_slot[pick_entry];
          pend_record_q <= half_next_q[pick_entry];
        end
        STEP_DATA: begin
          pend_tag_q <= tag_next;
          pend_slot_q <= group_slot[pick_entry];
          pend_record_q <= data_next_q[pick_entry];
          pend_last_q <= (data_next_q[pick_entry] + 1'b1 == records_q[pick_entry]);
          pend_group_end_q <= group_last[pick_entry] ||
              (data_next_q[pick_entry] + 1'b1 == records_q[pick_entry]);
        end
        default: begin
          pend_tag_q    <= tag_next;
          pend_slot_q   <= slot_free;
          pend_record_q <= meta_next_q[pick_entry];
        end
      endcase
    end
  end

  // Request state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q          <= '0;
      internal_q       <= '0;
      first_q          <= '0;
      head_pending_q   <= '0;
      half_tag_valid_q <= '0;
      for (int e = 0; e < DEPTH; e++) begin
        meta_next_q[e]   <= '0;
        data_next_q[e]   <= '0;
        half_next_q[e]   <= '0;
        group_first_q[e] <= '0;
        prev_tag_q[e]    <= '0;
        half_tag_q[e]    <= '0;
        ahead_q[e]       <= '0;
      end
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (prev_sent[e]) begin
          head_pending_q[e] <= 1'b1;
        end
        if (retire[e]) begin
          valid_q[e] <= 1'b0;
        end
      end

      // Tag of the next second half, read in the cycle before
      if (lookup_q && valid_q[lookup_entry_q] && !retire[lookup_entry_q]) begin
        half_tag_valid_q[lookup_entry_q] <= 1'b1;
        half_tag_q[lookup_entry_q]       <= record_tag_read;
      end

      // Step issued
      if (issue_go) begin
        unique case (pend_step_q)
          STEP_META: begin
            meta_next_q[pend_entry_q] <= meta_next_q[pend_entry_q] + count_t'(pend_count_q);
          end
          STEP_HALF: begin
            half_next_q[pend_entry_q]      <= half_next_q[pend_entry_q] + 1'b1;
            half_tag_valid_q[pend_entry_q] <= 1'b0;
          end
          default: begin
            data_next_q[pend_entry_q]    <= data_next_q[pend_entry_q] + 1'b1;
            first_q[pend_entry_q]        <= 1'b0;
            prev_tag_q[pend_entry_q]     <= pend_tag_q;
            head_pending_q[pend_entry_q] <= 1'b0;
            if (pend_group_end_q) begin
              group_first_q[pend_entry_q] <= pend_record_q + 1'b1;
            end
          end
        endcase
      end

      // New request, younger than every other
      if (take) begin
        valid_q[free_entry]          <= 1'b1;
        internal_q[free_entry]       <= take_desc.internal;
        meta_next_q[free_entry]      <= '0;
        data_next_q[free_entry]      <= '0;
        half_next_q[free_entry]      <= '0;
        group_first_q[free_entry]    <= '0;
        first_q[free_entry]          <= 1'b1;
        head_pending_q[free_entry]   <= 1'b0;
        half_tag_valid_q[free_entry] <= 1'b0;
        for (int e = 0; e < DEPTH; e++) begin
          ahead_q[free_entry][e] <= (e != int'(free_entry));
          ahead_q[e][free_entry] <= 1'b0;
        end
      end
    end
  end

  // Fields of a request, loaded on a gated clock when it is taken
  for (genvar e = 0; e < DEPTH; e++) begin : gen_entry
    logic                         take_clk;
    tag_t                         request;
    logic                         read_128;
    logic   [                2:0] index_low;
    logic   [RECORD_NUMBER_W-1:0] first_record;
    count_t                       records;

    gva_clock_gate u_take_gate (
        .clk        (clk),
        .enable     (take && (free_entry == entry_t'(e))),
        .test_enable(1'b0),
        .clk_gated  (take_clk)
    );

    always_ff @(posedge take_clk or negedge rst_n) begin
      if (!rst_n) begin
        request      <= '0;
        read_128     <= 1'b0;
        index_low    <= '0;
        first_record <= '0;
        records      <= '0;
      end else begin
        request      <= take_request;
        read_128     <= max_read_128;
        index_low    <= take_desc.record_index[2:0];
        first_record <= take_first_record;
        records      <= count_t'(take_last_record - take_first_record) + 1'b1;
      end
    end

    assign request_q[e]      = request;
    assign read_128_q[e]     = read_128;
    // Metadata groups shrink to 128-byte reads, and only larger records are read in halves
    assign half_mode_q[e]    = RECORD_HALVES && read_128;
    assign index_low_q[e]    = index_low;
    assign first_record_q[e] = first_record;
    assign records_q[e]      = records;
  end

  // Metadata groups in flight
  gva_np_seal_groups #(
      .NUM_TAGS(NUM_TAGS),
      .DEPTH   (DEPTH),
      .GROUPS  (GROUPS),
      .COUNT_W (COUNT_W)
  ) u_groups (
      .clk           (clk),
      .rst_n         (rst_n),
      .entry_retire  (retire),
      .group_first   (group_first_q),
      .group_hit     (group_hit),
      .group_slot    (group_slot),
      .slot_free_any (slot_free_any),
      .slot_free     (slot_free),
      .open_valid    (issue_go && (pend_step_q == STEP_META)),
      .open_slot     (pend_slot_q),
      .open_entry    (pend_entry_q),
      .open_first    (pend_record_q),
      .open_tag      (pend_tag_q),
      .close_valid   (issue_go && (pend_step_q == STEP_DATA) && pend_group_end_q),
      .close_slot    (pend_slot_q),
      .meta_done     (meta_done),
      .line_tag      (line_tag),
      .line_meta_slot(line_meta_slot)
  );

endmodule
