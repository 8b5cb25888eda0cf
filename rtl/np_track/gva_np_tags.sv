// Read tag table, timeout and piece selection

module gva_np_tags
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    /* verilator lint_on VARHIDDEN */
    parameter bit SEALED_READS = 1'b0,
    // Shortest timeout, lowered only by the formal build
    parameter logic [15:0] TIMEOUT_MIN_US = 16'd50,
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam type tag_t = logic [INDEX_W-1:0]
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Settings and link events
    input  logic                          max_payload_128,
    input  logic                          svc_npt_tick_us,
    input  logic           [        15:0] svc_npt_timeout_us,
    input  logic                          requester_down,
    input  logic                          completer_down,
    input  logic                          completer_up,
    input  logic                          completer_up_q,
    // Sub-request whose header has left the completer side's TX, by its bridge tag
    input  logic                          sent_valid,
    input  logic           [         7:0] sent_tag,
    // Read header that the completer side's TX still offers while its link is down
    input  logic                          held_valid,
    input  logic           [         7:0] held_tag,
    // Free and waiting tags
    output logic           [NUM_TAGS-1:0] tag_free_vector,
    output logic           [NUM_TAGS-1:0] tag_wait_vector,
    output logic           [NUM_TAGS-1:0] tag_internal_vector,
    // New sub-request, or the second half of a sealed record on its own tag
    input  logic                          issue,
    input  logic                          reissue,
    input  gva_tag_issue_t                issue_fields,
    input  logic                          issue_chained,
    input  logic                          issue_internal,
    input  logic                          issue_silent,
    input  logic                          issue_joined,
    input  tag_t                          issue_slot,
    // Sealed fields, left unused without sealed reads
    /* verilator lint_off UNUSEDSIGNAL */
    input  read_kind_e                    issue_kind,
    input  tag_t                          result_tag,
    input  logic                          pass_valid,
    input  logic                          issue_halves,
    // Record start of an ended read, whose data read is never issued
    input  logic                          drop_valid,
    input  tag_t                          drop_tag,
    // A line of the written tag is offered to the verifier
    input  logic                          release_block,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tag_t                          issue_tag,
    output tag_gen_t                      issue_gen,
    // Sealed tags
    output logic           [NUM_TAGS-1:0] tag_done_vector,
    output logic                          meta_done,
    output logic           [NUM_TAGS-1:0] release_pending,
    output logic                          release_valid,
    output tag_t                          release_tag,
    output logic                          write_show,
    output read_kind_e                    write_kind,
    output logic                          cpl_sealed,
    output logic                          result_live,
    output tag_t                          result_request,
    output logic                          prep_passed,
    // Output chain of the issuing read
    input  logic                          chain_first,
    input  logic                          chain_head_pending,
    input  tag_t                          chain_prev_tag,
    // Request ends
    input  logic                          end_valid,
    input  tag_t                          end_request,
    input  logic                          end_other,
    input  logic           [NUM_TAGS-1:0] request_active_q,
    input  logic           [NUM_TAGS-1:0] request_ended_q,
    output logic                          sweep_end,
    output logic                          sweep_fire,
    output tag_t                          sweep_request,
    // Completion lookups, at the header and at the check
    input  logic                          intake_read,
    input  tag_t                          intake_tag,
    output logic                          intake_open,
    input  tag_t                          cpl_tag,
    output logic                          cpl_live,
    output tag_gen_t                      cpl_gen,
    output logic                          cpl_started,
    output logic                          cpl_detached,
    output tag_t                          cpl_request,
    // Accepted completion
    input  logic                          cpl_accept_data,
    input  logic                          cpl_accept_error,
    input  logic           [         1:0] cpl_poison_all,
    // Data written
    input  logic                          write_commit,
    input  tag_t                          write_slot,
    input  tag_gen_t                      write_gen,
    input  logic                          write_half,
    input  logic                          write_final,
    output tag_t                          write_buffer_slot,
    // Piece selection, and a sealed piece prepared before its verdict
    input  logic                          select_allow,
    input  logic                          prep_allow,
    input  logic                          copy_ready,
    input  logic                          prep_commit,
    input  tag_t                          prep_tag,
    output logic           [NUM_TAGS-1:0] data_eligible,
    output logic                          select_data,
    output logic                          prep_pick,
    output logic                          commit,
    output logic                          commit_final,
    output logic                          select_linked,
    output tag_t                          select_tag,
    output tag_t                          select_request,
    output logic                          select_half_sent,
    output logic                          select_split,
    output logic                          select_final,
    output logic                          select_request_done,
    output logic           [         1:0] select_poison,
    output logic                          select_sealed
);

  localparam string LINK_MACRO = (NUM_TAGS == 32) ? "fakeregfile_32x46" : "flops";
  typedef enum logic [1:0] {
    TAG_FREE       = 2'd0,
    TAG_WAIT       = 2'd1,
    TAG_REST       = 2'd2,
    TAG_REST_ENTER = 2'd3
  } tag_state_e;

  // Tag table
  tag_state_e                tag_state_q           [NUM_TAGS];
  tag_gen_t                  tag_gen_q             [NUM_TAGS];
  tag_t                      tag_request_q         [NUM_TAGS];
  logic                      tag_detached_q        [NUM_TAGS];
  logic                      tag_expired_q         [NUM_TAGS];
  logic                      tag_last_q            [NUM_TAGS];
  logic                      tag_straddle_q        [NUM_TAGS];
  logic                      tag_started_q         [NUM_TAGS];
  logic                      tag_half_done_q       [NUM_TAGS];
  logic                      tag_all_done_q        [NUM_TAGS];
  logic                      tag_head_q            [NUM_TAGS];
  logic                      tag_half_sent_q       [NUM_TAGS];
  logic                      tag_linked_q          [NUM_TAGS];
  logic                      tag_internal_q        [NUM_TAGS];
  logic       [NUM_TAGS-1:0] tag_partner_q;
  logic                      silent_done;
  logic       [NUM_TAGS-1:0] link_down_detach;

  // Output chain: next tag of each tag, in a register file read when its last piece leaves
  logic                      link_write;
  tag_t                      link_next;
  logic                      link_follow_q;
  logic       [NUM_TAGS-1:0] releasing;
  logic       [NUM_TAGS-1:0] follow_vector;
  logic                      write_current;

  // Timeout sweep
  logic       [NUM_TAGS-1:0] tag_timing_vector;
  logic       [NUM_TAGS-1:0] tag_rest_vector;
  logic       [NUM_TAGS-1:0] tag_rest_enter_vector;
  tag_t                      sweep_tag;
  logic                      sweep_timeout;
  logic                      sweep_rest_start;
  logic                      sweep_rest_end;
  logic                      sweep_blocked;
  logic                      header_check_q;
  logic                      receiving_q;
  tag_t                      receiving_tag_q;
  logic                      sweep_skip;
  logic       [NUM_TAGS-1:0] sweep_skip_vector;

  // Sub-requests still in the completer side's TX queue
  logic       [NUM_TAGS-1:0] tag_queued_q;
  logic       [NUM_TAGS-1:0] queued_unsent;
  logic       [NUM_TAGS-1:0] queued_flush;
  tag_t                      sent_index;
  logic                      sent_match;
  tag_t                      held_index;
  logic                      held_match;
  logic                      stamp_at_issue;
  logic                      stamp_write;
  tag_t                      stamp_tag;
  tag_t                      stamp_request;

  // Selection
  tag_t                      rr_q;
  logic                      prev_final_now;
  logic       [NUM_TAGS-1:0] piece_done;
  logic       [NUM_TAGS-1:0] prep_eligible;
  logic                      pick_any;

  // Sealed tags
  logic       [NUM_TAGS-1:0] sealed_ready;
  logic       [NUM_TAGS-1:0] sealed_held;
  logic                      meta_arrive;

  // First set bit, and first set bit at or above a start index
  function automatic tag_t first_set(logic [NUM_TAGS-1:0] vector);
    tag_t index;
    index = '0;
    for (int i = NUM_TAGS - 1; i >= 0; i--) begin
      if (vector[i]) index = tag_t'(i);
    end
    return index;
  endfunction

  function automatic tag_t round_robin(logic [NUM_TAGS-1:0] vector, tag_t start);
    logic [NUM_TAGS-1:0] upper;
    for (int i = 0; i < NUM_TAGS; i++) begin
      upper[i] = vector[i] && (tag_t'(i) >= start);
    end
    return (upper != '0) ? first_set(upper) : first_set(vector);
  endfunction

  // Free and waiting tags
  always_comb begin
    for (int i = 0; i < NUM_TAGS; i++) begin
      tag_free_vector[i] = (tag_state_q[i] == TAG_FREE);
      tag_wait_vector[i] = (tag_state_q[i] == TAG_WAIT);
    end
  end

  assign issue_gen = tag_gen_q[issue_tag];

  // Completion lookups
  // A tag is open for data while it times: waiting, not expired and not complete
  assign intake_open = (32'(intake_tag) < NUM_TAGS) && tag_timing_vector[intake_tag];
  assign cpl_live = tag_timing_vector[cpl_tag];
  assign cpl_started = tag_started_q[cpl_tag];
  assign cpl_detached = tag_detached_q[cpl_tag];

  // Owner of each tag occupancy, written at issue and read with a completion header, so the
  // check needs no wide selection among the tags. The generation is fixed while a tag waits.
  typedef struct packed {
    tag_t     request;
    tag_gen_t gen;
    logic     sealed;
    logic     silent;
    tag_t     slot;
  } owner_t;

  owner_t owner_issue;
  owner_t owner_check;

  assign owner_issue = '{
          request: issue_fields.request[INDEX_W-1:0],
          gen: issue_gen,
          sealed: issue_kind != READ_PLAIN,
          silent: issue_silent,
          slot: issue_slot
      };

  gva_ram_1r1w #(
      .WIDTH($bits(owner_t)),
      .DEPTH(NUM_TAGS),
      .MACRO(LINK_MACRO)
  ) u_owner (
      .clk         (clk),
      .write_enable(issue),
      .write_addr  (issue_tag[INDEX_W-1:0]),
      .write_data  (owner_issue),
      .read_enable (intake_read),
      .read_addr   (intake_tag[INDEX_W-1:0]),
      .read_data   (owner_check)
  );

  assign cpl_gen = owner_check.gen;

  // Lines of the second half of a joined engine read go to the slot of its first half. Lines of
  // a detached second half stay in its own slot, because the first half's slot may already serve
  // a new read. The joined fields are taken from the owner file's output, which holds them from
  // the check until the next header, and a header is taken no earlier than the last line write
  // of the completion before it.
  logic write_silent;

  assign write_silent = !SEALED_READS && owner_check.silent;
  assign write_buffer_slot = (write_silent && write_current && !tag_detached_q[write_slot]) ?
      owner_check.slot : write_slot;
  assign silent_done = write_commit && write_current && write_final && write_silent;
  assign cpl_request = owner_check.request;
  assign cpl_sealed = SEALED_READS && owner_check.sealed;

  // Tags seen by the timeout sweep
  always_comb begin
    for (int i = 0; i < NUM_TAGS; i++) begin
      tag_timing_vector[i] = (tag_state_q[i] == TAG_WAIT) && !tag_all_done_q[i] &&
          !tag_expired_q[i];
      tag_rest_vector[i] = (tag_state_q[i] == TAG_REST);
      tag_rest_enter_vector[i] = (tag_state_q[i] == TAG_REST_ENTER);
    end
  end

  // Track the completion being received
  // A completion checked in the cycle of the visit, or accepted and not yet written, keeps its tag
  // from the sweep, because expiring the tag would drop its data after its header was matched. The
  // next header clears the entry, since it comes only after the last data beat of the previous one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_check_q  <= 1'b0;
      receiving_q     <= 1'b0;
      receiving_tag_q <= '0;
    end else begin
      header_check_q <= intake_read && intake_open;
      if (cpl_accept_data && !intake_read) begin
        receiving_q     <= 1'b1;
        receiving_tag_q <= cpl_tag;
      end else if (write_commit || intake_read) begin
        receiving_q <= 1'b0;
      end
    end
  end

  // Skip the visited tag until its next visit
  assign sweep_skip = (header_check_q && (cpl_tag == sweep_tag)) ||
      (receiving_q && (receiving_tag_q == sweep_tag));

  always_comb begin
    for (int i = 0; i < NUM_TAGS; i++) begin
      sweep_skip_vector[i] = sweep_skip && (sweep_tag == tag_t'(i));
    end
  end

  // Match a sent report to the waiting occupancy that it names
  assign sent_index = sent_tag[INDEX_W-1:0];
  assign sent_match = sent_valid && (32'(sent_index) < NUM_TAGS) &&
      (sent_tag[7:INDEX_W] == (8 - INDEX_W)'(tag_gen_q[sent_index])) &&
      tag_wait_vector[sent_index] && tag_queued_q[sent_index];

  // Stamp a sub-request when it leaves TX. One issued while the completer link is down is
  // stamped at issue, because the TX queue drops it without a report. That happens only in the
  // cycle of a completer link down, and a report in that cycle is of a header that left before
  // the fall, whose tag expires at the fall all the same, so the report may lose the write port.
  assign stamp_at_issue = (issue || reissue) && !completer_up;
  assign stamp_write = stamp_at_issue || sent_match;
  assign stamp_tag = stamp_at_issue ? issue_tag : sent_index;
  assign stamp_request = stamp_at_issue ? issue_fields.request[INDEX_W-1:0] :
      tag_request_q[sent_index];

  // Visit one tag per cycle, expire it when its send time is more than a timeout old, and end
  // its read. Only one read ends in a cycle, so a visit that finds the end port taken is repeated.
  gva_np_sweep #(
      .NUM_TAGS      (NUM_TAGS),
      .TIMEOUT_MIN_US(TIMEOUT_MIN_US)
  ) u_sweep (
      .clk                  (clk),
      .rst_n                (rst_n),
      .svc_npt_tick_us      (svc_npt_tick_us),
      .svc_npt_timeout_us   (svc_npt_timeout_us),
      .flush                (requester_down || completer_down),
      .stamp_write          (stamp_write),
      .stamp_tag            (stamp_tag),
      .stamp_request        (stamp_request),
      .tag_timing_vector    (tag_timing_vector & ~tag_queued_q & ~sweep_skip_vector),
      .tag_rest_vector      (tag_rest_vector),
      .tag_rest_enter_vector(tag_rest_enter_vector),
      .sweep_hold           (sweep_blocked),
      .sweep_tag            (sweep_tag),
      .sweep_timeout        (sweep_timeout),
      .sweep_request        (sweep_request),
      .sweep_rest_start     (sweep_rest_start),
      .sweep_rest_end       (sweep_rest_end)
  );

  // Sub-request in the TX queue, from its issue until its report
  // TX flushes its queue at a completer link fall, but a read header in its output register
  // stays offered and may leave on the next link. A queued tag therefore outlives the fall, and
  // while the link is down every queued tag that TX does not hold is flushed and expired. The
  // held tag stays queued until its report and times from there.
  assign held_index = held_tag[INDEX_W-1:0];
  assign held_match = held_valid && (32'(held_index) < NUM_TAGS) &&
      (held_tag[7:INDEX_W] == (8 - INDEX_W)'(tag_gen_q[held_index]));

  always_comb begin
    for (int i = 0; i < NUM_TAGS; i++) begin
      queued_unsent[i] = tag_queued_q[i] && !(sent_match && (sent_index == tag_t'(i)));
      queued_flush[i] = tag_queued_q[i] && !completer_up_q &&
          !(held_match && (held_index == tag_t'(i)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_queued_q <= '0;
    end else begin
      tag_queued_q <= tag_queued_q & ~queued_flush;
      if (sent_match) begin
        tag_queued_q[sent_index] <= 1'b0;
      end
      if (issue || reissue) begin
        tag_queued_q[issue_tag] <= completer_up;
      end
    end
  end

  assign sweep_end = sweep_timeout && !tag_detached_q[sweep_tag] &&
      request_active_q[sweep_request] && !request_ended_q[sweep_request];
  assign sweep_blocked = sweep_end && end_other;
  assign sweep_fire = sweep_end && !sweep_blocked;

  // Pieces ready for output, and sealed first pieces whose data is in but whose verdict is not.
  // A plain engine read leaves as one completion of its whole length, so it is never split, and
  // an engine piece is offered only while the copy engine can take a header.
  always_comb begin
    for (int i = 0; i < NUM_TAGS; i++) begin
      logic split_here;
      split_here = max_payload_128 && tag_straddle_q[i] && !(tag_internal_q[i] && !SEALED_READS);
      piece_done[i] = (tag_state_q[i] == TAG_WAIT) && tag_head_q[i] && !tag_detached_q[i] &&
          ((split_here && !tag_half_sent_q[i]) ? tag_half_done_q[i] : tag_all_done_q[i]) &&
          (!tag_internal_q[i] || copy_ready) && !tag_partner_q[i];
      data_eligible[i] = piece_done[i] && sealed_ready[i];
      prep_eligible[i] = piece_done[i] && sealed_held[i] && !tag_half_sent_q[i];
      tag_internal_vector[i] = tag_internal_q[i];
      link_down_detach[i] = (requester_down && !tag_internal_q[i]) || completer_down;
    end
  end

  // Pick the next piece in rotation. Only when no piece is ready, a sealed piece waiting for its
  // verdict is prepared, and its bookkeeping is done when the pass commits it.
  assign pick_any = (data_eligible != '0);
  assign select_data = select_allow && pick_any;
  assign prep_pick = prep_allow && !pick_any && (prep_eligible != '0);
  assign commit = select_data || prep_commit;

  always_comb begin
    if (prep_commit) begin
      select_tag = prep_tag;
    end else if (select_data) begin
      select_tag = round_robin(data_eligible, rr_q);
    end else begin
      select_tag = first_set(prep_eligible);
    end
  end

  assign select_request = tag_request_q[select_tag];
  assign select_half_sent = tag_half_sent_q[select_tag];
  assign select_split = max_payload_128 && tag_straddle_q[select_tag] && !select_half_sent &&
      !(tag_internal_q[select_tag] && !SEALED_READS);
  assign select_final = !select_split;
  assign select_request_done = commit && select_final && tag_last_q[select_tag];
  assign commit_final = commit && select_final;
  assign select_linked = tag_linked_q[select_tag];
  // Poison of each half, written with each accepted completion and read with the piece
  gva_ram_1r1w #(
      .WIDTH(2),
      .DEPTH(NUM_TAGS),
      .MACRO(LINK_MACRO)
  ) u_poison (
      .clk         (clk),
      .write_enable(cpl_accept_data),
      .write_addr  (cpl_tag[INDEX_W-1:0]),
      .write_data  (cpl_poison_all),
      .read_enable (select_data || prep_pick),
      .read_addr   (select_tag[INDEX_W-1:0]),
      .read_data   (select_poison)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (select_data) begin
      rr_q <= (32'(select_tag) == NUM_TAGS - 1) ? '0 : select_tag + 1'b1;
    end
  end

  // The previous tag of the issuing read leaves in this cycle
  assign prev_final_now = commit_final && (select_tag == chain_prev_tag);

  // Tags that will get no more data, and waiting tags that can take the head of a chain
  always_comb begin
    for (int i = 0; i < NUM_TAGS; i++) begin
      releasing[i] = (tag_state_q[i] == TAG_WAIT) &&
          (tag_expired_q[i] || (tag_detached_q[i] && tag_all_done_q[i]));
      follow_vector[i] = (tag_state_q[i] == TAG_WAIT) && !releasing[i];
    end
  end

  // Data written for the occupancy that the completion was checked against
  assign write_current = tag_wait_vector[write_slot] && (tag_gen_q[write_slot] == write_gen);

  // Chain a new sub-request behind the previous one unless its data has already been sent
  assign link_write = issue && issue_chained && !chain_first && !chain_head_pending &&
      tag_wait_vector[chain_prev_tag] && !prev_final_now;

  gva_ram_1r1w #(
      .WIDTH(INDEX_W),
      .DEPTH(NUM_TAGS),
      .MACRO(LINK_MACRO)
  ) u_link (
      .clk         (clk),
      .write_enable(link_write),
      .write_addr  (chain_prev_tag[INDEX_W-1:0]),
      .write_data  (issue_tag),
      .read_enable (commit_final),
      .read_addr   (select_tag[INDEX_W-1:0]),
      .read_data   (link_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_follow_q <= 1'b0;
    end else begin
      link_follow_q <= commit_final && tag_linked_q[select_tag];
    end
  end

  // Fields loaded at issue, on gated clocks
  for (genvar t = 0; t < NUM_TAGS; t++) begin : gen_issue_fields
    logic issue_here;
    logic issue_clk;

    assign issue_here = issue && (32'(issue_tag) == t);

    gva_clock_gate u_issue_gate (
        .clk        (clk),
        .enable     (issue_here),
        .test_enable(1'b0),
        .clk_gated  (issue_clk)
    );

    tag_t request_q;
    logic last_q;
    logic straddle_q;
    logic internal_q;

    always_ff @(posedge issue_clk or negedge rst_n) begin
      if (!rst_n) begin
        request_q  <= '0;
        last_q     <= 1'b0;
        straddle_q <= 1'b0;
        internal_q <= 1'b0;
      end else begin
        request_q  <= issue_fields.request[INDEX_W-1:0];
        last_q     <= issue_fields.last;
        straddle_q <= issue_fields.straddle;
        internal_q <= issue_internal;
      end
    end

    assign tag_request_q[t]  = request_q;
    assign tag_last_q[t]     = last_q;
    assign tag_straddle_q[t] = straddle_q;
    assign tag_internal_q[t] = internal_q;
  end

  // Tag table updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        tag_state_q[t]     <= TAG_FREE;
        tag_gen_q[t]       <= '0;
        tag_detached_q[t]  <= 1'b0;
        tag_expired_q[t]   <= 1'b0;
        tag_started_q[t]   <= 1'b0;
        tag_half_done_q[t] <= 1'b0;
        tag_all_done_q[t]  <= 1'b0;
        tag_head_q[t]      <= 1'b0;
        tag_half_sent_q[t] <= 1'b0;
        tag_linked_q[t]    <= 1'b0;
      end
      tag_partner_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        // Detach from an ended request
        if ((tag_state_q[t] == TAG_WAIT) &&
            (link_down_detach[t] || (end_valid && (tag_request_q[t] == end_request)))) begin
          tag_detached_q[t] <= 1'b1;
        end

        // Completer link down expires every tag still waiting for data, except a queued one,
        // which expires once TX no longer holds its header
        if ((tag_state_q[t] == TAG_WAIT) && !tag_all_done_q[t] &&
            ((completer_down && !queued_unsent[t]) || queued_flush[t])) begin
          tag_expired_q[t] <= 1'b1;
        end

        // Release a tag that will get no more data
        if (releasing[t]) begin
          tag_head_q[t] <= 1'b0;
          if (!tag_expired_q[t]) begin
            tag_state_q[t] <= TAG_FREE;
          end else if (tag_gen_q[t] == '1) begin
            // The generation would wrap, so the index rests for a timeout period, from the sweep's
            // next visit
            tag_state_q[t] <= TAG_REST_ENTER;
          end else begin
            tag_state_q[t] <= TAG_FREE;
            tag_gen_q[t]   <= tag_gen_q[t] + 1'b1;
          end
        end
      end

      // Expire the visited tag, or start or end its rest
      if (sweep_timeout && !sweep_blocked) begin
        tag_expired_q[sweep_tag] <= 1'b1;
      end
      if (sweep_rest_start) begin
        tag_state_q[sweep_tag] <= TAG_REST;
      end
      if (sweep_rest_end) begin
        tag_state_q[sweep_tag] <= TAG_FREE;
        tag_gen_q[sweep_tag]   <= '0;
      end

      // Accepted completion
      if (cpl_accept_data) begin
        tag_started_q[cpl_tag] <= 1'b1;
      end
      if (cpl_accept_error) begin
        tag_all_done_q[cpl_tag] <= 1'b1;
        tag_detached_q[cpl_tag] <= 1'b1;
      end

      // Data written: mark the halves that are complete. A metadata tag is free once its lines
      // are with the verifier, since its slot there keeps them.
      if (write_commit && write_current) begin
        tag_half_done_q[write_slot] <= write_half;
        tag_all_done_q[write_slot]  <= write_final;
        if (meta_arrive || (write_silent && write_final)) begin
          tag_state_q[write_slot] <= TAG_FREE;
        end
      end

      // The second half of a joined engine read is in, so its first half can leave
      if (silent_done) begin
        tag_partner_q[write_buffer_slot] <= 1'b0;
      end

      // Second half of a sealed record: a new timeout and more data on the same tag
      if (reissue) begin
        tag_all_done_q[issue_tag] <= 1'b0;
      end

      // Piece committed for output
      // The buffer holds back writes to lines still to be read, so the slot is free at once
      if (commit) begin
        if (select_final) begin
          tag_state_q[select_tag] <= TAG_FREE;
          tag_head_q[select_tag]  <= 1'b0;
        end else begin
          tag_half_sent_q[select_tag] <= 1'b1;
        end
      end

      // New sub-request
      if (issue) begin
        tag_state_q[issue_tag]     <= TAG_WAIT;
        tag_detached_q[issue_tag]  <= issue_fields.detached;
        tag_expired_q[issue_tag]   <= 1'b0;
        tag_started_q[issue_tag]   <= 1'b0;
        tag_half_done_q[issue_tag] <= 1'b0;
        tag_all_done_q[issue_tag]  <= 1'b0;
        tag_head_q[issue_tag]      <= issue_fields.head;
        tag_half_sent_q[issue_tag] <= 1'b0;
        tag_linked_q[issue_tag]    <= 1'b0;
        tag_partner_q[issue_tag]   <= issue_joined;
        if (link_write) begin
          tag_linked_q[chain_prev_tag] <= 1'b1;
        end
      end

      // Pass the head to the next tag of the chain, read in the cycle before
      if (link_follow_q && follow_vector[link_next]) begin
        tag_head_q[link_next] <= 1'b1;
      end
    end
  end

  // Sealed tags: kind and pass, kept in flops because every tag is looked at at once
  if (SEALED_READS) begin : gen_sealed
    logic [NUM_TAGS-1:0] meta_q;
    logic [NUM_TAGS-1:0] data_q;
    logic [NUM_TAGS-1:0] pass_q;
    logic [NUM_TAGS-1:0] halves_q;
    logic [NUM_TAGS-1:0] release_q;
    logic [NUM_TAGS-1:0] leaving;
    logic [NUM_TAGS-1:0] live;

    always_comb begin
      for (int i = 0; i < NUM_TAGS; i++) begin
        live[i] = (tag_state_q[i] == TAG_WAIT) && !tag_detached_q[i];
        sealed_ready[i] = !meta_q[i] && (!data_q[i] || pass_q[i]);
        sealed_held[i] = data_q[i] && !pass_q[i] && !halves_q[i];
        tag_done_vector[i] = live[i] && tag_all_done_q[i] && !tag_expired_q[i];
      end
    end

    // A data tag goes back to the verifier once per record: when its last piece is committed,
    // when its read ends, or without an issue when its read ended after the record start. The
    // walker never issues a data read in the cycle of its read's end. Data that still arrives on
    // a detached tag is never shown, so the verifier needs no later release. This holds for a tag
    // whose header TX still offers at a completer link fall too: it goes back at the fall, while
    // its index stays taken until its completion or its timeout.
    always_comb begin
      for (int i = 0; i < NUM_TAGS; i++) begin
        logic detach_now;
        detach_now = link_down_detach[i] ||
            (end_valid && (tag_request_q[i] == end_request)) ||
            (cpl_accept_error && (cpl_tag == tag_t'(i)));
        leaving[i] = (data_q[i] && live[i] &&
            (detach_now || (commit_final && (select_tag == tag_t'(i))))) ||
            (drop_valid && (drop_tag == tag_t'(i)));
      end
    end

    // The last line of a metadata tag is written
    assign meta_arrive = meta_q[write_slot] && write_final;
    assign meta_done = write_commit && meta_arrive && write_current && !tag_detached_q[write_slot];

    // Set the kind at issue and the pass when the verifier reports it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        meta_q    <= '0;
        data_q    <= '0;
        pass_q    <= '0;
        halves_q  <= '0;
        release_q <= '0;
      end else begin
        release_q <= release_q | leaving;
        if (release_valid) begin
          release_q[release_tag] <= 1'b0;
        end
        if (pass_valid && result_live) begin
          pass_q[result_tag] <= 1'b1;
        end
        // A pass counts only for the whole record, so one before the second half is dropped
        if (reissue) begin
          pass_q[issue_tag]   <= 1'b0;
          halves_q[issue_tag] <= 1'b0;
        end
        if (issue) begin
          meta_q[issue_tag]   <= (issue_kind == READ_META);
          data_q[issue_tag]   <= (issue_kind == READ_DATA);
          pass_q[issue_tag]   <= 1'b0;
          halves_q[issue_tag] <= issue_halves;
        end
      end
    end

    // One release per cycle, in index order
    // Hold the release of a tag while one of its lines is offered, so that the verifier queues
    // the line ahead of the release and never counts it into the tag's next record.
    logic [NUM_TAGS-1:0] release_open;

    always_comb begin
      for (int i = 0; i < NUM_TAGS; i++) begin
        release_open[i] = release_q[i] && !(release_block && (write_slot == tag_t'(i)));
      end
    end

    assign release_pending = release_q;
    assign release_valid = (release_open != '0);
    assign release_tag = first_set(release_open);

    // Lines of a live sealed tag are shown to the verifier
    assign write_kind = meta_q[write_slot] ? READ_META : data_q[write_slot] ? READ_DATA : READ_PLAIN;
    assign write_show = (meta_q[write_slot] || data_q[write_slot]) && write_current &&
        !tag_detached_q[write_slot];
    assign result_live = live[result_tag] && data_q[result_tag];
    assign result_request = tag_request_q[result_tag];
    assign prep_passed = pass_q[prep_tag];
    assign select_sealed = data_q[select_tag];
  end else begin : gen_plain
    assign sealed_ready    = '1;
    assign sealed_held     = '0;
    assign meta_arrive     = 1'b0;
    assign meta_done       = 1'b0;
    assign tag_done_vector = '0;
    assign release_pending = '0;
    assign release_valid   = 1'b0;
    assign release_tag     = '0;
    assign write_kind      = READ_PLAIN;
    assign write_show      = 1'b0;
    assign result_live     = 1'b0;
    assign result_request  = '0;
    assign prep_passed     = 1'b0;
    assign select_sealed   = 1'b0;
  end

endmodule
