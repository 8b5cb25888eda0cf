// Sub-request issue

module gva_np_issue
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same names as the package sizes, so that the formal build can shrink them
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    /* verilator lint_on VARHIDDEN */
    parameter bit SEALED_READS = 1'b0,
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam type tag_t = logic [INDEX_W-1:0]
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Read taken from the queue head, as a plain read or into the walker
    input  gva_desc_t                            rxp_npt_desc,
    input  logic                                 take_plain,
    // Read by the walker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                 take_walk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tag_t                                 take_request,
    output logic                                 walk_room,
    // Used by the walker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                 walk_reserve,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [       PAGE_W-1:0] take_byte_start,
    output logic             [         PAGE_W:0] take_byte_end,
    // Plain read being split
    output logic                                 split_valid,
    output tag_t                                 split_request,
    output logic                                 split_issue,
    output logic                                 split_abandon,
    output logic                                 split_link_down,
    output logic                                 sub_last,
    // The read being split is a copy engine read
    input  logic                                 split_internal,
    // Link state and settings; only the link and the max read request size are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_link_status_t                     completer_status,
    input  logic             [       ADDR_W-1:0] metadata_base,
    input  logic             [WINDOW_LOG2_W-1:0] metadata_size_log2,
    input  logic                                 sea_npt_verify_waiting,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 requester_down,
    input  logic             [     NUM_TAGS-1:0] request_internal,
    input  logic                                 completer_down,
    // Original-request table
    // Read by the walker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [     NUM_TAGS-1:0] request_active_q,
    input  logic             [     NUM_TAGS-1:0] request_ended_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [     NUM_TAGS-1:0] request_open,
    input  logic                                 end_valid,
    input  tag_t                                 end_request,
    // Sources of a sealed read's end in this cycle, for the walker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                 end_cpl_valid,
    input  tag_t                                 end_cpl_request,
    input  logic                                 end_result_valid,
    input  tag_t                                 end_result_request,
    input  logic                                 end_sweep_valid,
    input  tag_t                                 end_sweep_request,
    /* verilator lint_on UNUSEDSIGNAL */
    // Tag table
    input  logic             [     NUM_TAGS-1:0] tag_free_vector,
    input  logic             [     NUM_TAGS-1:0] release_pending,
    input  logic             [     NUM_TAGS-1:0] rd_npt_busy,
    // Read by the walker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [     NUM_TAGS-1:0] tag_done_vector,
    /* verilator lint_on UNUSEDSIGNAL */
    // Read by the walker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                 meta_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 commit_final,
    input  tag_t                                 select_tag,
    input  logic                                 select_linked,
    // Slots that the completion buffer reads or is about to read
    input  logic                                 job_slot_valid,
    input  tag_t                                 job_slot,
    input  logic                                 cpb_npt_read_valid,
    input  tag_t                                 cpb_npt_read_slot,
    // New sub-request, or the second half of a sealed record on its own tag
    output logic                                 issue,
    output logic                                 reissue,
    output logic                                 sub_issue,
    output tag_t                                 issue_tag,
    input  tag_gen_t                             issue_gen,
    output gva_tag_issue_t                       issue_fields,
    output logic                                 issue_chained,
    output logic                                 issue_silent,
    output logic                                 issue_joined,
    output tag_t                                 issue_slot,
    output read_kind_e                           issue_kind,
    output logic                                 issue_halves,
    output logic             [SLOT_OFFSET_W-1:0] range_start,
    output logic             [  SLOT_OFFSET_W:0] range_stop,
    output gva_piece_t                           issue_piece,
    output logic                                 chain_first,
    output logic                                 chain_head_pending,
    output tag_t                                 chain_prev_tag,
    // Sealed walker steps that end a read or drop a record
    output logic                                 walk_drop,
    output tag_t                                 walk_hold_tag,
    output logic                                 walk_end_valid,
    output tag_t                                 walk_end_request,
    // Line stream and record starts of the verifier
    // Read by the walker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_t                                 line_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [  META_SLOT_W-1:0] line_meta_slot,
    output logic                                 npt_rd_record_valid,
    output gva_rd_record_t                       npt_rd_record,
    // Read by the walker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                 rd_npt_record_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    // Sub-requests to the completer side
    output logic                                 npt_txo_valid,
    output gva_desc_t                            npt_txo_desc,
    input  logic                                 txo_npt_ready
);

  localparam logic [SLOT_OFFSET_W:0] HALF = (SLOT_OFFSET_W + 1)'(SLOT_BYTES / 2);
  localparam bit RECORD_HALVES = (RECORD_BYTES > SLOT_BYTES / 2);

  tag_t                                  issue_request;
  logic                                  split_first;
  tag_t                                  split_prev_tag;
  logic                                  split_head_pending;
  logic                                  split_prev_sent;
  logic                                  issue_detached;
  logic                                  chain_prev_sent;
  // Only the fields read by the transmit side are registered
  /* verilator lint_off UNUSEDSIGNAL */
  gva_desc_t                             sub_desc;
  gva_desc_t                             issue_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [              PAGE_W-1:0] sub_start;
  logic       [                PAGE_W:0] sub_stop;
  logic                                  txo_room;
  logic       [         SLOT_OFFSET_W:0] issue_stop;
  logic       [       SLOT_OFFSET_W-1:0] piece_start;
  logic       [         SLOT_OFFSET_W:0] piece_stop;
  logic                                  join_first;
  logic                                  join_second;
  logic       [         SLOT_OFFSET_W:0] join_stop;

  // Tags open for a new sub-request
  logic       [            NUM_TAGS-1:0] issue_open;
  logic       [            NUM_TAGS-1:0] buffer_slots;
  logic       [            NUM_TAGS-1:0] hold_mask;
  // Read by the walker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [            NUM_TAGS-1:0] walk_open;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_t                                  plain_tag;
  logic                                  plain_any;

  // Sealed walker
  logic                                  walk_hold;
  logic                                  walk_pick;
  logic                                  walk_try;
  logic                                  walk_issue;
  logic                                  walk_reissue;
  logic                                  walk_sub;
  tag_t                                  walk_tag;
  read_kind_e                            walk_kind;
  tag_t                                  walk_request;
  logic                                  walk_chained;
  logic                                  walk_last;
  logic                                  walk_first;
  logic                                  walk_head_pending;
  tag_t                                  walk_prev_tag;
  logic                                  walk_prev_sent;
  gva_desc_t                             walk_desc;
  logic       [       SLOT_OFFSET_W-1:0] walk_range_start;
  logic       [         SLOT_OFFSET_W:0] walk_range_stop;
  logic       [PAGE_W-SLOT_OFFSET_W-1:0] walk_piece_block;
  logic       [       SLOT_OFFSET_W-1:0] walk_piece_start;
  logic       [         SLOT_OFFSET_W:0] walk_piece_stop;

  // First set bit
  function automatic tag_t first_set(logic [NUM_TAGS-1:0] vector);
    tag_t index;
    index = '0;
    for (int i = NUM_TAGS - 1; i >= 0; i--) begin
      if (vector[i]) index = tag_t'(i);
    end
    return index;
  endfunction

  // Abandon a read ended meanwhile, or end it when the completer link is down
  assign issue_stop = (SLOT_OFFSET_W + 1)'(sub_stop - {1'b0, sub_start[PAGE_W-1:SLOT_OFFSET_W], 8'd0});
  assign split_abandon = split_valid && !request_open[split_request];
  assign split_link_down = split_valid && !split_abandon && !completer_status.link_up;

  // Tags open for a new sub-request: never one that the verifier still uses, that still has a
  // release to send or that the walker holds, and for sealed reads never a slot that the
  // buffer is still reading, because the verifier rewrites the keystream of the slot
  always_comb begin
    hold_mask = '0;
    if (walk_hold) begin
      hold_mask[walk_hold_tag] = 1'b1;
    end
    buffer_slots = '0;
    if (job_slot_valid) begin
      buffer_slots[job_slot] = 1'b1;
    end
    if (cpb_npt_read_valid) begin
      buffer_slots[cpb_npt_read_slot] = 1'b1;
    end
  end

  assign issue_open = tag_free_vector & ~(SEALED_READS ? rd_npt_busy : '0) & ~release_pending &
      ~hold_mask;
  assign plain_tag = first_set(issue_open);
  assign plain_any = (issue_open != '0);
  assign walk_open = issue_open & ~buffer_slots;

  // One sub-request a cycle: the walker's reads are older than the read being split, so the
  // walker goes first, also when it takes a tag or when its step is held by an end
  assign walk_sub = walk_try;
  assign split_issue = split_valid && !split_abandon && !split_link_down && plain_any && txo_room &&
      !walk_sub && !walk_pick;
  assign issue = split_issue || walk_issue;
  assign reissue = walk_reissue;
  assign sub_issue = issue || reissue;
  assign issue_tag = walk_sub ? walk_tag : plain_tag;
  assign issue_desc = walk_sub ? walk_desc : sub_desc;
  assign issue_request = walk_sub ? walk_request : split_request;
  assign issue_chained = walk_sub ? walk_chained : !join_second;
  assign range_start = walk_sub ? walk_range_start : sub_start[SLOT_OFFSET_W-1:0];
  assign range_stop = walk_sub ? walk_range_stop : issue_stop;
  assign piece_start = walk_sub ? walk_piece_start : sub_start[SLOT_OFFSET_W-1:0];
  assign piece_stop = walk_sub ? walk_piece_stop : (join_first ? join_stop : issue_stop);
  assign chain_first = walk_sub ? walk_first : split_first;
  assign chain_prev_tag = walk_sub ? walk_prev_tag : split_prev_tag;
  assign chain_head_pending = walk_sub ? walk_head_pending : split_head_pending;
  assign chain_prev_sent = walk_sub ? walk_prev_sent : split_prev_sent;
  assign issue_detached = (requester_down && !request_internal[issue_request]) || completer_down ||
      (end_valid && (end_request == issue_request));
  assign issue_fields = '{
          request: tag_index_t'(issue_request),
          detached: issue_detached,
          last: walk_sub ? walk_last : (sub_last || join_first),
          straddle: (piece_start < HALF[SLOT_OFFSET_W-1:0]) && (piece_stop > HALF),
          head: issue_chained && (chain_first || chain_head_pending || chain_prev_sent)
      };

  // Join the two halves of a plain engine read split at a max read request size of 128 bytes.
  // The second half writes its data into the slot of the first, whose piece covers the whole
  // read, and is itself never chained or chosen, so the engine gets one completion.
  assign join_first = !SEALED_READS && split_internal && split_first && !sub_last;
  assign join_second = !SEALED_READS && split_internal && !split_first;
  assign join_stop = (SLOT_OFFSET_W + 1)'(take_byte_end - {1'b0, sub_start[PAGE_W-1:SLOT_OFFSET_W],
                                                            8'd0});
  assign issue_silent = !walk_sub && join_second;
  assign issue_joined = !walk_sub && join_first;
  assign issue_slot = issue_silent ? split_prev_tag : issue_tag;

  // Chain of the read being split: its previous tag left without a successor linked to it
  assign split_prev_sent = split_valid && !split_first && commit_final && !select_linked &&
      (select_tag == split_prev_tag);

  gva_np_split #(
      .NUM_TAGS(NUM_TAGS)
  ) u_split (
      .clk               (clk),
      .rst_n             (rst_n),
      .take              (take_plain),
      .take_desc         (rxp_npt_desc),
      .take_request      (take_request),
      .issue             (split_issue),
      .abandon           (split_abandon),
      .max_read_128      (completer_status.max_read_request == SIZE_128),
      .split_valid       (split_valid),
      .split_request     (split_request),
      .split_first       (split_first),
      .split_prev_tag    (split_prev_tag),
      .split_head_pending(split_head_pending),
      .prev_sent         (split_prev_sent),
      .issue_tag         (issue_tag),
      .sub_last          (sub_last),
      .sub_desc          (sub_desc),
      .sub_start         (sub_start),
      .sub_stop          (sub_stop),
      .take_byte_start   (take_byte_start),
      .take_byte_end     (take_byte_end)
  );

  // Sealed walker
  if (SEALED_READS) begin : gen_walk
    gva_np_seal_walk #(
        .NUM_TAGS    (NUM_TAGS),
        .RECORD_BYTES(RECORD_BYTES)
    ) u_walk (
        .clk                (clk),
        .rst_n              (rst_n),
        .take_room          (walk_room),
        .take               (take_walk),
        .take_reserve       (walk_reserve),
        .take_desc          (rxp_npt_desc),
        .take_request       (take_request),
        .take_byte_start    (take_byte_start),
        .take_byte_end      (take_byte_end),
        .max_read_128       (completer_status.max_read_request == SIZE_128),
        .metadata_base      (metadata_base),
        .metadata_size_log2 (metadata_size_log2),
        .request_active_q   (request_active_q),
        .request_ended_q    (request_ended_q),
        .completer_up       (completer_status.link_up),
        .verify_waiting     (sea_npt_verify_waiting),
        .end_cpl_valid      (end_cpl_valid),
        .end_cpl_request    (end_cpl_request),
        .end_result_valid   (end_result_valid),
        .end_result_request (end_result_request),
        .end_sweep_valid    (end_sweep_valid),
        .end_sweep_request  (end_sweep_request),
        .requester_down     (requester_down),
        .tag_any            (walk_open != '0),
        .tag_next           (first_set(walk_open)),
        .tag_done_vector    (tag_done_vector),
        .meta_done          (meta_done),
        .txo_room           (txo_room),
        .commit_final       (commit_final),
        .commit_tag         (select_tag),
        .commit_linked      (select_linked),
        .walk_hold          (walk_hold),
        .walk_hold_tag      (walk_hold_tag),
        .walk_pick          (walk_pick),
        .walk_try           (walk_try),
        .walk_issue         (walk_issue),
        .walk_reissue       (walk_reissue),
        .walk_drop          (walk_drop),
        .walk_tag           (walk_tag),
        .walk_kind          (walk_kind),
        .walk_request       (walk_request),
        .walk_chained       (walk_chained),
        .walk_last          (walk_last),
        .walk_first         (walk_first),
        .walk_head_pending  (walk_head_pending),
        .walk_prev_tag      (walk_prev_tag),
        .walk_prev_sent     (walk_prev_sent),
        .walk_desc          (walk_desc),
        .range_start        (walk_range_start),
        .range_stop         (walk_range_stop),
        .piece_block        (walk_piece_block),
        .piece_start        (walk_piece_start),
        .piece_stop         (walk_piece_stop),
        .walk_end_valid     (walk_end_valid),
        .walk_end_request   (walk_end_request),
        .line_tag           (line_tag),
        .line_meta_slot     (line_meta_slot),
        .npt_rd_record_valid(npt_rd_record_valid),
        .npt_rd_record      (npt_rd_record),
        .rd_npt_record_ready(rd_npt_record_ready)
    );
  end else begin : gen_no_walk
    assign walk_room           = 1'b0;
    assign walk_hold           = 1'b0;
    assign walk_hold_tag       = '0;
    assign walk_pick           = 1'b0;
    assign walk_try            = 1'b0;
    assign walk_issue          = 1'b0;
    assign walk_reissue        = 1'b0;
    assign walk_drop           = 1'b0;
    assign walk_tag            = '0;
    assign walk_kind           = READ_PLAIN;
    assign walk_request        = '0;
    assign walk_chained        = 1'b0;
    assign walk_last           = 1'b0;
    assign walk_first          = 1'b0;
    assign walk_head_pending   = 1'b0;
    assign walk_prev_tag       = '0;
    assign walk_prev_sent      = 1'b0;
    assign walk_desc           = '0;
    assign walk_range_start    = '0;
    assign walk_range_stop     = '0;
    assign walk_piece_block    = '0;
    assign walk_piece_start    = '0;
    assign walk_piece_stop     = '0;
    assign walk_end_valid      = 1'b0;
    assign walk_end_request    = '0;
    assign line_meta_slot      = '0;
    assign npt_rd_record_valid = 1'b0;
    assign npt_rd_record       = '0;
  end

  // Sub-request output register
  gva_np_txo #(
      .NUM_TAGS(NUM_TAGS)
  ) u_txo (
      .clk          (clk),
      .rst_n        (rst_n),
      .sub_issue    (sub_issue),
      .issue_desc   (issue_desc),
      .issue_gen    (issue_gen),
      .issue_tag    (issue_tag),
      .npt_txo_valid(npt_txo_valid),
      .npt_txo_desc (npt_txo_desc),
      .txo_npt_ready(txo_npt_ready),
      .txo_room     (txo_room)
  );

  // Only a record larger than a 128-byte read is fetched in halves
  assign issue_halves = RECORD_HALVES && walk_sub && (walk_kind == READ_DATA) &&
      (walk_range_stop == HALF);

  // Piece table entry of a new sub-request
  assign issue_piece = walk_sub ?
      '{block: walk_piece_block, start: walk_piece_start, stop: walk_piece_stop} :
      '{
          block: sub_start[PAGE_W-1:SLOT_OFFSET_W],
          start: sub_start[SLOT_OFFSET_W-1:0],
          stop: piece_stop
      };

  // Kind of the sub-request
  assign issue_kind = walk_sub ? walk_kind : READ_PLAIN;

endmodule
