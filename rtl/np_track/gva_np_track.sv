// Read tracker of one direction

module gva_np_track
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    /* verilator lint_on VARHIDDEN */
    parameter bit SEALED_READS = 1'b0,
    // Shortest timeout, lowered only by the formal build
    parameter logic [15:0] TIMEOUT_MIN_US = 16'd50,
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam type tag_t = logic [INDEX_W-1:0]
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Requests from the requester side
    input  logic                                 rxp_npt_valid,
    input  gva_desc_t                            rxp_npt_desc,
    output logic                                 npt_rxp_ready,
    // Sub-requests to the completer side
    output logic                                 npt_txo_valid,
    output gva_desc_t                            npt_txo_desc,
    input  logic                                 txo_npt_ready,
    // Completions from the completer side
    input  logic                                 rxp_cpl_valid,
    // Nullify is not used on receive streams
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_beat_t                            rxp_cpl_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gva_cpl_desc_t                        rxp_cpl_desc,
    output logic                                 cpl_rxp_ready,
    // Line stream into the completion store
    output logic                                 npt_cpb_write_valid,
    output gva_line_write_t                      npt_cpb_write,
    // Completions to build
    output logic                                 npt_cpb_job_valid,
    output gva_read_job_t                        npt_cpb_job,
    output gva_read_origin_t                     npt_cpb_origin,
    input  logic                                 cpb_npt_job_ready,
    output logic                                 npt_cpb_release,
    output logic                                 npt_cpb_discard,
    input  logic                                 cpb_npt_write_stall,
    input  logic                                 cpb_npt_read_valid,
    input  tag_t                                 cpb_npt_read_slot,
    // Link state and settings
    // Only link state, own BDF and the size settings are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_link_status_t                     requester_status,
    input  gva_link_status_t                     completer_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pnum_t                                completer_pnum_next,
    input  logic                                 svc_npt_tick_us,
    input  logic             [             15:0] svc_npt_timeout_us,
    // Events
    output gva_events_t                          npt_requester_events,
    output gva_events_t                          npt_completer_events,
    output gva_error_log_t                       npt_completer_error,
    // Sealed reads; the walker inputs are left unused without sealed reads
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [       ADDR_W-1:0] metadata_base,
    input  logic             [WINDOW_LOG2_W-1:0] metadata_size_log2,
    input  logic                                 rd_npt_record_ready,
    input  logic                                 sea_npt_verify_waiting,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                 npt_rd_record_valid,
    output gva_rd_record_t                       npt_rd_record,
    output logic                                 npt_rd_line_valid,
    output gva_rd_line_t                         npt_rd_line,
    input  logic                                 rd_npt_line_ready,
    input  logic                                 rd_npt_result_valid,
    input  gva_rd_result_t                       rd_npt_result,
    output logic                                 npt_rd_result_ready,
    output logic                                 npt_rd_release_valid,
    output tag_index_t                           npt_rd_release_tag,
    input  logic             [     NUM_TAGS-1:0] rd_npt_busy
);

  localparam logic [SLOT_OFFSET_W:0] HALF = (SLOT_OFFSET_W + 1)'(SLOT_BYTES / 2);
  localparam bit RECORD_HALVES = (RECORD_BYTES > SLOT_BYTES / 2);
  localparam string PIECE_MACRO = (NUM_TAGS == 32) ? "fakeregfile_32x46" : "flops";

  // Byte range of a sub-request, read back when its data is sent
  typedef struct packed {
    logic [PAGE_W-SLOT_OFFSET_W-1:0] block;
    logic [SLOT_OFFSET_W-1:0]        start;
    logic [SLOT_OFFSET_W:0]          stop;
  } piece_entry_t;

  // Sub-request fields read by the transmit side
  typedef struct packed {
    logic [2:0]          tc;
    logic [2:0]          attr;
    logic                poisoned;
    logic [LENGTH_W-1:0] length_dw;
    bdf_t                requester_id;
    logic [7:0]          tag;
    logic [3:0]          last_be;
    logic [3:0]          first_be;
    logic [ADDR_W-1:2]   address;
    pnum_t               pnum;
  } sub_request_t;

  // Original-request table state
  logic           [            NUM_TAGS-1:0] request_active_q;
  logic           [            NUM_TAGS-1:0] request_ended_q;
  logic           [            NUM_TAGS-1:0] request_end_pending_q;
  cpl_status_e                               end_job_status;
  logic           [              PAGE_W-1:0] end_job_start;
  pnum_t                                     data_job_stamp;

  logic                                      ready_q;
  logic                                      requester_up_q;
  logic                                      completer_up_q;
  logic                                      requester_down;
  logic                                      completer_down;

  // Request intake and split
  logic                                      take;
  logic                                      take_keep;
  logic                                      take_sealed;
  logic                                      take_walk;
  tag_t                                      free_request;
  logic                                      free_request_any;
  logic           [            NUM_TAGS-1:0] request_free_vector;
  logic           [              PAGE_W-1:0] take_byte_start;
  logic           [                PAGE_W:0] take_byte_end;
  logic                                      split_valid;
  tag_t                                      split_request;
  logic                                      split_first;
  tag_t                                      split_prev_tag;
  logic                                      split_head_pending;
  logic                                      split_prev_sent;
  logic                                      split_abandon;
  logic                                      split_link_down;
  logic                                      split_issue;
  logic                                      issue;
  logic                                      reissue;
  logic                                      sub_issue;
  tag_t                                      issue_tag;
  tag_gen_t                                  issue_gen;
  gva_tag_issue_t                            issue_fields;
  tag_t                                      issue_request;
  logic                                      issue_detached;
  logic                                      issue_chained;
  logic                                      chain_first;
  tag_t                                      chain_prev_tag;
  logic                                      chain_head_pending;
  logic                                      chain_prev_sent;
  // The bound checker and the testbench read these, so lint sees them unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [            NUM_TAGS-1:0] tag_free_vector;
  logic           [            NUM_TAGS-1:0] data_eligible;
  logic                                      select_final;
  logic           [            NUM_TAGS-1:0] tag_wait_vector;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      sub_last;
  // Only the fields read by the transmit side are registered
  /* verilator lint_off UNUSEDSIGNAL */
  gva_desc_t                                 sub_desc;
  gva_desc_t                                 issue_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [              PAGE_W-1:0] sub_start;
  logic           [                PAGE_W:0] sub_stop;
  logic                                      txo_valid_q;
  logic                                      txo_clk;
  sub_request_t                              txo_sub_q;
  logic                                      txo_room;
  logic           [         SLOT_OFFSET_W:0] issue_stop;
  logic           [       SLOT_OFFSET_W-1:0] range_start;
  logic           [         SLOT_OFFSET_W:0] range_stop;
  logic           [       SLOT_OFFSET_W-1:0] piece_start;
  logic           [         SLOT_OFFSET_W:0] piece_stop;

  // Tags open for a new sub-request
  logic           [            NUM_TAGS-1:0] issue_open;
  logic           [            NUM_TAGS-1:0] buffer_slots;
  logic           [            NUM_TAGS-1:0] hold_mask;
  // Read by the walker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [            NUM_TAGS-1:0] walk_open;
  logic           [            NUM_TAGS-1:0] tag_done_vector;
  logic                                      meta_done;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_t                                      plain_tag;
  logic                                      plain_any;
  logic           [            NUM_TAGS-1:0] release_pending;
  tag_t                                      release_tag;
  logic                                      walk_halves;

  // Completion intake
  logic                                      intake_read;
  tag_t                                      intake_tag;
  logic                                      intake_open;
  tag_t                                      cpl_tag;
  logic                                      cpl_live;
  tag_gen_t                                  cpl_gen;
  logic                                      cpl_started;
  logic                                      cpl_detached;
  tag_t                                      cpl_request;
  logic                                      cpl_accept_data;
  logic                                      cpl_accept_error;
  logic                                      cpl_unexpected;
  logic                                      cpl_abort;
  pnum_t                                     cpl_stamp;
  logic           [                     1:0] cpl_poison;
  logic           [                     1:0] cpl_poison_all;
  logic           [              DATA_W-1:0] check_header;
  logic                                      cpl_owned;
  logic                                      write_commit;
  tag_t                                      write_slot;
  tag_gen_t                                  write_gen;
  logic                                      write_half;
  logic                                      write_final;
  logic                                      write_show;
  read_kind_e                                write_kind;
  logic                                      line_block;
  logic                                      intake_write_valid;
  logic                                      intake_stall;
  logic                                      cpl_sealed;
  logic                                      cpl_seal_poison;

  // Request ends
  logic                                      end_valid;
  tag_t                                      end_request;
  cpl_status_e                               end_status;
  logic                                      end_from_cpl;
  logic                                      end_from_issue;
  tag_t                                      issue_end_request;
  logic                                      sweep_end;
  logic                                      sweep_fire;
  tag_t                                      sweep_request;
  logic                                      result_take;
  logic                                      result_live;
  tag_t                                      result_request;
  logic                                      end_from_result;

  // Completion selection
  logic           [            NUM_TAGS-1:0] end_eligible;
  logic                                      select_open;
  logic                                      select_end;
  logic                                      select_data;
  logic                                      prep_pick;
  logic                                      commit;
  logic                                      commit_final;
  logic                                      select_linked;
  tag_t                                      select_tag;
  tag_t                                      select_request;
  tag_t                                      select_end_request;
  logic                                      select_split;
  logic                                      select_request_done;
  logic                                      select_half_sent;
  logic           [                     1:0] select_poison;
  logic                                      select_sealed;
  logic                                      job_load;
  logic                                      job_valid_q;
  logic                                      job_held_q;
  logic                                      job_clk;
  gva_read_job_t                             job_q;
  gva_read_job_t                             job_next;
  logic                                      job_half_sent_q;
  logic                                      job_split_q;
  logic                                      sent_valid_q;
  tag_t                                      sent_request_q;
  piece_entry_t                              piece_write_data;
  piece_entry_t                              piece_read_data;
  logic           [       SLOT_OFFSET_W-1:0] job_piece_start;

  // Sealed piece prepared before its verdict
  logic                                      prep_pending_q;
  tag_t                                      prep_tag_q;
  tag_t                                      prep_request_q;
  logic                                      prep_open;
  logic                                      prep_passed;
  logic                                      prep_commit;
  logic                                      prep_discard;

  gva_events_t                               requester_events_q;

  // Sealed walker
  logic                                      walk_room;
  logic                                      walk_hold;
  tag_t                                      walk_hold_tag;
  logic                                      walk_pick;
  logic                                      walk_issue;
  logic                                      walk_reissue;
  logic                                      walk_drop;
  logic                                      walk_sub;
  tag_t                                      walk_tag;
  read_kind_e                                walk_kind;
  tag_t                                      walk_request;
  logic                                      walk_chained;
  logic                                      walk_last;
  logic                                      walk_first;
  logic                                      walk_head_pending;
  tag_t                                      walk_prev_tag;
  logic                                      walk_prev_sent;
  gva_desc_t                                 walk_desc;
  logic           [       SLOT_OFFSET_W-1:0] walk_range_start;
  logic           [         SLOT_OFFSET_W:0] walk_range_stop;
  logic           [PAGE_W-SLOT_OFFSET_W-1:0] walk_piece_block;
  logic           [       SLOT_OFFSET_W-1:0] walk_piece_start;
  logic           [         SLOT_OFFSET_W:0] walk_piece_stop;
  logic                                      walk_end_valid;
  tag_t                                      walk_end_request;
  logic           [         META_SLOT_W-1:0] line_meta_slot;

  // First set bit
  function automatic tag_t first_set(logic [NUM_TAGS-1:0] vector);
    tag_t index;
    index = '0;
    for (int i = NUM_TAGS - 1; i >= 0; i--) begin
      if (vector[i]) index = tag_t'(i);
    end
    return index;
  endfunction

  // Reset release and link edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q        <= 1'b0;
      requester_up_q <= 1'b0;
      completer_up_q <= 1'b0;
    end else begin
      ready_q        <= 1'b1;
      requester_up_q <= requester_status.link_up;
      completer_up_q <= completer_status.link_up;
    end
  end

  assign requester_down = requester_up_q && !requester_status.link_up;
  assign completer_down = completer_up_q && !completer_status.link_up;

  // Free request entries
  assign request_free_vector = ~request_active_q;
  assign free_request = first_set(request_free_vector);
  assign free_request_any = (request_free_vector != '0);

  // Take the request at the queue head. A plain read leaves the queue with its last
  // sub-request; a sealed read leaves at once for a free walker entry.
  assign take_sealed = SEALED_READS && rxp_npt_desc.sealed &&
      (rxp_npt_desc.verdict == VERDICT_SEALED);
  assign take = ready_q && rxp_npt_valid && !split_valid && !requester_status.link_up;
  assign take_keep = ready_q && rxp_npt_valid && !split_valid && requester_status.link_up &&
      free_request_any && (!take_sealed || walk_room);
  assign take_walk = take_keep && take_sealed;
  assign npt_rxp_ready = take || take_walk || (split_issue && sub_last) || split_abandon;

  // Abandon a read ended meanwhile, or end it when the completer link is down
  assign txo_room = !txo_valid_q || txo_npt_ready;
  assign issue_stop = (SLOT_OFFSET_W + 1)'(sub_stop - {1'b0, sub_start[PAGE_W-1:SLOT_OFFSET_W], 8'd0});
  assign split_abandon = split_valid &&
      (!request_active_q[split_request] || request_ended_q[split_request]);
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
    if (job_valid_q && !job_q.status_only) begin
      buffer_slots[job_q.slot[INDEX_W-1:0]] = 1'b1;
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
  // walker goes first, also when it takes a tag
  assign walk_sub = walk_issue || walk_reissue;
  assign split_issue = split_valid && !split_abandon && !split_link_down && plain_any && txo_room &&
      !walk_sub && !walk_pick;
  assign issue = split_issue || walk_issue;
  assign reissue = walk_reissue;
  assign sub_issue = issue || reissue;
  assign issue_tag = walk_sub ? walk_tag : plain_tag;
  assign issue_desc = walk_sub ? walk_desc : sub_desc;
  assign issue_request = walk_sub ? walk_request : split_request;
  assign issue_chained = walk_sub ? walk_chained : 1'b1;
  assign range_start = walk_sub ? walk_range_start : sub_start[SLOT_OFFSET_W-1:0];
  assign range_stop = walk_sub ? walk_range_stop : issue_stop;
  assign piece_start = walk_sub ? walk_piece_start : sub_start[SLOT_OFFSET_W-1:0];
  assign piece_stop = walk_sub ? walk_piece_stop : issue_stop;
  assign chain_first = walk_sub ? walk_first : split_first;
  assign chain_prev_tag = walk_sub ? walk_prev_tag : split_prev_tag;
  assign chain_head_pending = walk_sub ? walk_head_pending : split_head_pending;
  assign chain_prev_sent = walk_sub ? walk_prev_sent : split_prev_sent;
  assign issue_detached = requester_down || completer_down ||
      (end_valid && (end_request == issue_request));
  assign issue_fields = '{
          request: tag_index_t'(issue_request),
          detached: issue_detached,
          last: walk_sub ? walk_last : sub_last,
          straddle: (piece_start < HALF[SLOT_OFFSET_W-1:0]) && (piece_stop > HALF),
          head: issue_chained && (chain_first || chain_head_pending || chain_prev_sent)
      };

  // Chain of the read being split: its previous tag left without a successor linked to it
  assign split_prev_sent = split_valid && !split_first && commit_final && !select_linked &&
      (select_tag == split_prev_tag);

  gva_np_split #(
      .NUM_TAGS(NUM_TAGS)
  ) u_split (
      .clk               (clk),
      .rst_n             (rst_n),
      .take              (take_keep && !take_sealed),
      .take_desc         (rxp_npt_desc),
      .take_request      (free_request),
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
        .take_desc          (rxp_npt_desc),
        .take_request       (free_request),
        .take_byte_start    (take_byte_start),
        .take_byte_end      (take_byte_end),
        .max_read_128       (completer_status.max_read_request == SIZE_128),
        .metadata_base      (metadata_base),
        .metadata_size_log2 (metadata_size_log2),
        .request_active_q   (request_active_q),
        .request_ended_q    (request_ended_q),
        .completer_up       (completer_status.link_up),
        .verify_waiting     (sea_npt_verify_waiting),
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
        .line_tag           (npt_cpb_write.slot[INDEX_W-1:0]),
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txo_valid_q <= 1'b0;
    end else if (sub_issue) begin
      txo_valid_q <= 1'b1;
    end else if (txo_npt_ready) begin
      txo_valid_q <= 1'b0;
    end
  end

  gva_clock_gate u_txo_gate (
      .clk        (clk),
      .enable     (sub_issue),
      .test_enable(1'b0),
      .clk_gated  (txo_clk)
  );

  always_ff @(posedge txo_clk) begin
    txo_sub_q.tc           <= issue_desc.hdr.tc;
    txo_sub_q.attr         <= issue_desc.hdr.attr;
    txo_sub_q.poisoned     <= issue_desc.hdr.poisoned;
    txo_sub_q.length_dw    <= issue_desc.hdr.length_dw;
    txo_sub_q.requester_id <= issue_desc.hdr.requester_id;
    txo_sub_q.tag          <= 8'({issue_gen, issue_tag});
    txo_sub_q.last_be      <= issue_desc.hdr.last_be;
    txo_sub_q.first_be     <= issue_desc.hdr.first_be;
    txo_sub_q.address      <= issue_desc.hdr.address;
    txo_sub_q.pnum         <= issue_desc.pnum;
  end

  assign npt_txo_valid = txo_valid_q;
  always_comb begin
    npt_txo_desc                  = '0;
    npt_txo_desc.hdr.tc           = txo_sub_q.tc;
    npt_txo_desc.hdr.attr         = txo_sub_q.attr;
    npt_txo_desc.hdr.poisoned     = txo_sub_q.poisoned;
    npt_txo_desc.hdr.length_dw    = txo_sub_q.length_dw;
    npt_txo_desc.hdr.requester_id = txo_sub_q.requester_id;
    npt_txo_desc.hdr.tag          = txo_sub_q.tag;
    npt_txo_desc.hdr.last_be      = txo_sub_q.last_be;
    npt_txo_desc.hdr.first_be     = txo_sub_q.first_be;
    npt_txo_desc.hdr.address      = txo_sub_q.address;
    npt_txo_desc.pnum             = txo_sub_q.pnum;
  end

  // Original-request table
  gva_np_request #(
      .NUM_TAGS(NUM_TAGS)
  ) u_request (
      .clk                  (clk),
      .rst_n                (rst_n),
      .take                 (take_keep),
      .take_index           (free_request),
      .take_desc            (rxp_npt_desc),
      .take_byte_start      (take_byte_start),
      .take_byte_end        (take_byte_end),
      .data_valid           ((cpl_accept_data || cpl_accept_error) && cpl_owned),
      .data_index           (cpl_request),
      .data_stamp           (cpl_stamp),
      .end_valid            (end_valid),
      .end_index            (end_request),
      .end_status           (end_status),
      .select_data          (select_data || prep_pick),
      .commit               (commit),
      .select_data_index    (select_request),
      .sent_valid           (sent_valid_q),
      .sent_index           (sent_request_q),
      .sent_stop            (npt_cpb_job.stop[PAGE_W-1:0]),
      .select_done          (select_request_done),
      .select_end           (select_end),
      .select_end_index     (select_end_request),
      .completer_down       (completer_down),
      .requester_down       (requester_down),
      .request_active_q     (request_active_q),
      .request_ended_q      (request_ended_q),
      .request_end_pending_q(request_end_pending_q),
      .end_job_status       (end_job_status),
      .end_job_start        (end_job_start),
      .data_job_stamp       (data_job_stamp),
      .origin               (npt_cpb_origin)
  );

  // Tag table, timeout and piece selection
  gva_np_tags #(
      .NUM_TAGS      (NUM_TAGS),
      .SEALED_READS  (SEALED_READS),
      .TIMEOUT_MIN_US(TIMEOUT_MIN_US)
  ) u_tags (
      .clk                (clk),
      .rst_n              (rst_n),
      .max_payload_128    (requester_status.max_payload == SIZE_128),
      .svc_npt_tick_us    (svc_npt_tick_us),
      .svc_npt_timeout_us (svc_npt_timeout_us),
      .requester_down     (requester_down),
      .completer_down     (completer_down),
      .tag_free_vector    (tag_free_vector),
      .tag_wait_vector    (tag_wait_vector),
      .issue              (issue),
      .reissue            (reissue),
      .issue_fields       (issue_fields),
      .issue_chained      (issue_chained),
      .issue_kind         (walk_sub ? walk_kind : READ_PLAIN),
      .issue_halves       (walk_halves),
      .issue_tag          (issue_tag),
      .issue_gen          (issue_gen),
      .drop_valid         (walk_drop),
      .drop_tag           (walk_hold_tag),
      .tag_done_vector    (tag_done_vector),
      .meta_done          (meta_done),
      .release_pending    (release_pending),
      .release_valid      (npt_rd_release_valid),
      .release_tag        (release_tag),
      .write_show         (write_show),
      .write_kind         (write_kind),
      .cpl_sealed         (cpl_sealed),
      .result_tag         (rd_npt_result.tag[INDEX_W-1:0]),
      .result_live        (result_live),
      .result_request     (result_request),
      .prep_passed        (prep_passed),
      .pass_valid         (result_take && rd_npt_result.pass),
      .chain_first        (chain_first),
      .chain_head_pending (chain_head_pending),
      .chain_prev_tag     (chain_prev_tag),
      .end_valid          (end_valid),
      .end_request        (end_request),
      .end_other          (end_from_cpl || end_from_issue || end_from_result),
      .request_active_q   (request_active_q),
      .request_ended_q    (request_ended_q),
      .sweep_end          (sweep_end),
      .sweep_fire         (sweep_fire),
      .sweep_request      (sweep_request),
      .intake_read        (intake_read),
      .intake_tag         (intake_tag),
      .intake_open        (intake_open),
      .cpl_tag            (cpl_tag),
      .cpl_live           (cpl_live),
      .cpl_gen            (cpl_gen),
      .cpl_started        (cpl_started),
      .cpl_detached       (cpl_detached),
      .cpl_request        (cpl_request),
      .cpl_accept_data    (cpl_accept_data),
      .cpl_accept_error   (cpl_accept_error),
      .cpl_poison_all     (cpl_poison_all),
      .write_commit       (write_commit),
      .write_slot         (write_slot),
      .write_gen          (write_gen),
      .write_half         (write_half),
      .write_final        (write_final),
      .select_allow       (select_open && !select_end),
      .prep_allow         (SEALED_READS && select_open && (end_eligible == '0)),
      .prep_commit        (prep_commit),
      .prep_tag           (prep_tag_q),
      .data_eligible      (data_eligible),
      .select_data        (select_data),
      .prep_pick          (prep_pick),
      .commit             (commit),
      .commit_final       (commit_final),
      .select_linked      (select_linked),
      .select_tag         (select_tag),
      .select_request     (select_request),
      .select_half_sent   (select_half_sent),
      .select_split       (select_split),
      .select_final       (select_final),
      .select_request_done(select_request_done),
      .select_poison      (select_poison),
      .select_sealed      (select_sealed)
  );

  assign npt_rd_release_tag = tag_index_t'(release_tag);

  // Only a record larger than a 128-byte read is fetched in halves
  assign walk_halves = RECORD_HALVES && walk_sub && (walk_kind == READ_DATA) &&
      (walk_range_stop == HALF);

  // Completion intake and header check
  gva_np_intake #(
      .NUM_TAGS(NUM_TAGS)
  ) u_intake (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready              (ready_q),
      .own_bdf            (completer_status.bdf),
      .rxp_cpl_valid      (rxp_cpl_valid),
      .rxp_cpl_beat       (rxp_cpl_beat),
      .rxp_cpl_desc       (rxp_cpl_desc),
      .cpl_rxp_ready      (cpl_rxp_ready),
      .npt_cpb_write_valid(intake_write_valid),
      .npt_cpb_write      (npt_cpb_write),
      .cpb_npt_write_stall(intake_stall),
      .issue              (sub_issue),
      .issue_tag          (issue_tag),
      .issue_start        (range_start),
      .issue_stop         (range_stop),
      .intake_read        (intake_read),
      .intake_tag         (intake_tag),
      .intake_open        (intake_open),
      .cpl_tag            (cpl_tag),
      .cpl_live           (cpl_live),
      .cpl_gen            (cpl_gen),
      .cpl_started        (cpl_started),
      .cpl_accept_data    (cpl_accept_data),
      .cpl_accept_error   (cpl_accept_error),
      .cpl_unexpected     (cpl_unexpected),
      .cpl_abort          (cpl_abort),
      .cpl_stamp          (cpl_stamp),
      .cpl_poison         (cpl_poison),
      .cpl_poison_all     (cpl_poison_all),
      .check_header       (check_header),
      .write_commit       (write_commit),
      .write_slot         (write_slot),
      .write_gen          (write_gen),
      .write_half         (write_half),
      .write_final        (write_final)
  );

  assign cpl_owned = !cpl_detached && request_active_q[cpl_request] && !request_ended_q[cpl_request];

  // Lines of sealed tags go to the verifier as they are written, and wait for it
  assign npt_rd_line_valid = intake_write_valid && write_show;
  assign npt_rd_line = '{
          kind: write_kind,
          tag: npt_cpb_write.slot,
          meta_slot: line_meta_slot,
          line: npt_cpb_write.line,
          data: npt_cpb_write.data
      };
  assign line_block = npt_rd_line_valid && !rd_npt_line_ready;
  assign intake_stall = cpb_npt_write_stall || line_block;
  // Metadata lines are never sent, so they stay out of the banks
  assign npt_cpb_write_valid = intake_write_valid && !line_block && (write_kind != READ_META);

  // Verifier results: a pass opens the tag for output, a fail ends the read. A result for a tag
  // that no read uses is left to the release of the tag, which withdraws it, so that the
  // verifier counts only the failure that ends a read.
  assign cpl_seal_poison = cpl_accept_data && cpl_sealed && (cpl_poison != 2'b00);
  assign npt_rd_result_ready = SEALED_READS && !end_from_cpl && !end_from_issue && result_live;
  assign result_take = rd_npt_result_valid && npt_rd_result_ready;
  assign end_from_result = result_take && !rd_npt_result.pass && result_live &&
      request_active_q[result_request] && !request_ended_q[result_request];

  // One request end per cycle: completer error or sealed poison, then link down at issue, then
  // a verifier fail, then timeout
  assign end_from_cpl = (cpl_accept_error || cpl_seal_poison) && cpl_owned;
  assign end_from_issue = (split_link_down || walk_end_valid) && !end_from_cpl;
  assign issue_end_request = split_link_down ? split_request : walk_end_request;
  always_comb begin
    end_valid   = 1'b0;
    end_request = '0;
    end_status  = CPL_CA;
    if (end_from_cpl) begin
      end_valid   = 1'b1;
      end_request = cpl_request;
      // A sealed read ends with a Completer Abort whatever the completer sent
      end_status  = (cpl_abort || cpl_sealed) ? CPL_CA : CPL_UR;
    end else if (end_from_issue) begin
      end_valid   = 1'b1;
      end_request = issue_end_request;
    end else if (end_from_result) begin
      end_valid   = 1'b1;
      end_request = result_request;
    end else if (sweep_end) begin
      end_valid   = 1'b1;
      end_request = sweep_request;
    end
  end

  // Completion selection: request ends first, then ready data in rotation, then a sealed piece
  // prepared before its verdict. Nothing else is chosen while a prepared piece waits.
  assign end_eligible = request_end_pending_q;
  assign select_open = ready_q && !prep_pending_q && (!job_valid_q || cpb_npt_job_ready);
  assign select_end = select_open && (end_eligible != '0);
  assign select_end_request = first_set(end_eligible);
  assign job_load = select_end || select_data || prep_pick;

  // The prepared piece is committed by the pass of its record, and dropped when its read ends
  // first
  assign prep_open = request_active_q[prep_request_q] && !request_ended_q[prep_request_q] &&
      !requester_down;
  assign prep_commit = prep_pending_q && prep_open &&
      (prep_passed || (result_take && rd_npt_result.pass && result_live &&
      (rd_npt_result.tag == tag_index_t'(prep_tag_q))));
  assign prep_discard = prep_pending_q && !prep_open;
  assign npt_cpb_release = prep_commit;
  assign npt_cpb_discard = prep_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_pending_q <= 1'b0;
      prep_tag_q     <= '0;
      prep_request_q <= '0;
    end else if (prep_pick) begin
      prep_pending_q <= 1'b1;
      prep_tag_q     <= select_tag;
      prep_request_q <= select_request;
    end else if (prep_commit || prep_discard) begin
      prep_pending_q <= 1'b0;
    end
  end

  // Job for the completion buffer, with the byte range read from the piece table a cycle later
  always_comb begin
    job_next = '0;
    if (select_end) begin
      job_next.status_only = 1'b1;
      job_next.status      = end_job_status;
      job_next.stamp       = completer_pnum_next;
    end else begin
      job_next.status = CPL_SC;
      job_next.slot   = tag_index_t'(select_tag);
      job_next.sealed = select_sealed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_held_q  <= 1'b0;
    end else begin
      if (job_load) begin
        job_valid_q <= 1'b1;
      end else if (cpb_npt_job_ready || prep_discard) begin
        job_valid_q <= 1'b0;
      end
      if (job_load) begin
        job_held_q <= prep_pick;
      end else if (prep_commit) begin
        job_held_q <= 1'b0;
      end
    end
  end

  gva_clock_gate u_job_gate (
      .clk        (clk),
      .enable     (job_load),
      .test_enable(1'b0),
      .clk_gated  (job_clk)
  );

  always_ff @(posedge job_clk) begin
    job_q           <= job_next;
    job_half_sent_q <= select_half_sent;
    job_split_q     <= select_split;
  end

  // Piece table, written at issue and read at selection
  assign piece_write_data = walk_sub ?
      '{block: walk_piece_block, start: walk_piece_start, stop: walk_piece_stop} :
      '{
          block: sub_start[PAGE_W-1:SLOT_OFFSET_W],
          start: sub_start[SLOT_OFFSET_W-1:0],
          stop: issue_stop
      };

  gva_ram_1r1w #(
      .WIDTH($bits(piece_entry_t)),
      .DEPTH(NUM_TAGS),
      .MACRO(PIECE_MACRO)
  ) u_piece (
      .clk         (clk),
      .write_enable(issue),
      .write_addr  (issue_tag[INDEX_W-1:0]),
      .write_data  (piece_write_data),
      .read_enable (select_data || prep_pick),
      .read_addr   (select_tag[INDEX_W-1:0]),
      .read_data   (piece_read_data)
  );

  // Record the sent bytes in the cycle after selection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid_q   <= 1'b0;
      sent_request_q <= '0;
    end else begin
      sent_valid_q <= commit;
      if (commit) begin
        sent_request_q <= select_request;
      end
    end
  end

  // A dropped prepared piece never reaches the buffer
  assign npt_cpb_job_valid = job_valid_q && !prep_discard;
  // Table fields read in the cycle after selection
  assign job_piece_start   = job_half_sent_q ? HALF[SLOT_OFFSET_W-1:0] : piece_read_data.start;
  always_comb begin
    npt_cpb_job = job_q;
    npt_cpb_job.held = job_held_q;
    // Poison of a half is only recorded when the piece has bytes in that half
    npt_cpb_job.poisoned = !job_q.status_only &&
        ((select_poison[0] && !job_half_sent_q) || (select_poison[1] && !job_split_q));
    if (job_q.status_only) begin
      npt_cpb_job.start = end_job_start;
    end else begin
      npt_cpb_job.stamp = data_job_stamp;
      npt_cpb_job.start = {piece_read_data.block, job_piece_start};
      npt_cpb_job.stop = {1'b0, piece_read_data.block, 8'd0} +
          (PAGE_W + 1)'(job_split_q ? HALF : piece_read_data.stop);
    end
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requester_events_q <= '0;
    end else begin
      requester_events_q                    <= '0;
      requester_events_q[EVENT_CPL_TIMEOUT] <= sweep_fire;
      requester_events_q[EVENT_CPL_ERROR]   <= cpl_accept_error;
      requester_events_q[EVENT_POISON_DROP] <= cpl_seal_poison;
    end
  end

  assign npt_requester_events = requester_events_q;

  // Report an unexpected completion in its check cycle, where the check stage still holds its
  // header, so the header needs no second register
  always_comb begin
    npt_completer_events                       = '0;
    npt_completer_events[EVENT_UNEXPECTED_CPL] = cpl_unexpected;
    npt_completer_error                        = '0;
    npt_completer_error.valid                  = cpl_unexpected;
    npt_completer_error.cause                  = 4'(EVENT_UNEXPECTED_CPL);
    npt_completer_error.header                 = check_header;
  end

endmodule
