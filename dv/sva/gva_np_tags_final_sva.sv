// Tag end checker of the read tag table

module gva_np_tags_final_sva
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same names as the unit's parameters
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    /* verilator lint_on VARHIDDEN */
    parameter logic [15:0] TIMEOUT_MIN_US = 16'd50,
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam type tag_t = logic [INDEX_W-1:0]
)
// The checker reads only the fields that name an occupancy and its ends
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          svc_npt_tick_us,
    input logic           [        15:0] svc_npt_timeout_us,
    input logic                          requester_down,
    input logic                          issue_internal,
    input logic                          issue_silent,
    input logic                          completer_down,
    input logic                          completer_up,
    input logic                          completer_up_q,
    input logic                          sent_valid,
    input logic           [         7:0] sent_tag,
    input logic                          held_valid,
    input logic           [         7:0] held_tag,
    input logic           [NUM_TAGS-1:0] tag_free_vector,
    input logic           [NUM_TAGS-1:0] tag_wait_vector,
    input logic                          issue,
    input logic                          reissue,
    input gva_tag_issue_t                issue_fields,
    input read_kind_e                    issue_kind,
    input tag_t                          issue_tag,
    input tag_gen_t                      issue_gen,
    input logic                          end_valid,
    input tag_t                          end_request,
    input logic                          end_other,
    input logic           [NUM_TAGS-1:0] request_active_q,
    input logic           [NUM_TAGS-1:0] request_ended_q,
    input logic                          sweep_end,
    input tag_t                          sweep_tag,
    input tag_t                          sweep_request,
    input logic           [NUM_TAGS-1:0] tag_timing_vector,
    input logic                          tag_expired_q        [NUM_TAGS],
    input tag_gen_t                      tag_gen_q            [NUM_TAGS],
    input logic                          sweep_skip,
    input logic                          intake_read,
    input tag_t                          intake_tag,
    input logic                          intake_open,
    input tag_t                          cpl_tag,
    input logic                          cpl_live,
    input tag_gen_t                      cpl_gen,
    input logic                          cpl_detached,
    input tag_t                          cpl_request,
    input logic                          cpl_accept_data,
    input logic                          cpl_accept_error,
    input logic                          write_commit,
    input tag_t                          write_slot,
    input tag_gen_t                      write_gen,
    input logic                          write_final,
    input logic                          meta_done,
    input logic                          drop_valid,
    input tag_t                          drop_tag,
    input logic           [NUM_TAGS-1:0] release_pending,
    input logic                          release_valid,
    input tag_t                          release_tag,
    input logic           [NUM_TAGS-1:0] data_eligible,
    input logic                          select_data,
    input logic                          prep_pick,
    input logic                          prep_commit,
    input tag_t                          prep_tag,
    input logic                          commit,
    input tag_t                          select_tag,
    input tag_t                          select_request,
    input logic                          select_final,
    input logic                          select_request_done
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [15:0] TIMEOUT_MAX_US = 16'd50000;
  localparam int unsigned TICK_W = 17;
  // Cycles without another end at the end port within which the sweep releases a tag that has
  // waited for more than a timeout: one round of the pointer and the release, and one more round
  // for each visit that skipped the tag for a completion being received
  localparam int unsigned SWEEP_CYCLES = NUM_TAGS + 4;
  localparam int unsigned SKIP_W = 8;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_CYCLES + NUM_TAGS * (2 ** SKIP_W) + 2);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Timeout as the unit clamps it
  logic [15:0] timeout_clamped;

  always_comb begin
    if (svc_npt_timeout_us < TIMEOUT_MIN_US) begin
      timeout_clamped = TIMEOUT_MIN_US;
    end else if (svc_npt_timeout_us > TIMEOUT_MAX_US) begin
      timeout_clamped = TIMEOUT_MAX_US;
    end else begin
      timeout_clamped = svc_npt_timeout_us;
    end
  end

  // Header lookup of the completion intake
  logic header_q;
  logic header_open_q;
  tag_t header_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_q      <= 1'b0;
      header_open_q <= 1'b0;
      header_tag_q  <= '0;
    end else begin
      header_q      <= intake_read;
      header_open_q <= intake_open;
      header_tag_q  <= intake_tag;
    end
  end

  // Line commit owed by the last accepted data completion
  logic     write_owed_q;
  tag_t     owed_slot_q;
  tag_gen_t owed_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_owed_q <= 1'b0;
      owed_slot_q  <= '0;
      owed_gen_q   <= '0;
    end else if (cpl_accept_data) begin
      write_owed_q <= 1'b1;
      owed_slot_q  <= cpl_tag;
      owed_gen_q   <= cpl_gen;
    end else if (write_commit) begin
      write_owed_q <= 1'b0;
    end
  end

  // Whether the tag of the prepared piece has stopped waiting since the pick
  logic prep_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_left_q <= 1'b0;
    end else if (prep_pick) begin
      prep_left_q <= 1'b0;
    end else if (!tag_wait_vector[prep_tag]) begin
      prep_left_q <= 1'b1;
    end
  end

  // Rules of the neighbours that the formal proof of the tag table assumes
  a_issue_free :
  assert property (issue |-> tag_free_vector[issue_tag] && !reissue);
  a_accept_checked :
  assert property (cpl_accept_data || cpl_accept_error |->
                   !(cpl_accept_data && cpl_accept_error) && header_q && header_open_q &&
                   (header_tag_q == cpl_tag) && cpl_live);
  a_accept_after_commit :
  assert property (cpl_accept_data || cpl_accept_error |-> !write_commit && !write_owed_q);
  a_commit_owed :
  assert property (write_commit |-> write_owed_q && (write_slot == owed_slot_q) &&
                   (write_gen == owed_gen_q));
  a_issue_unreleased :
  assert property (issue |-> !release_pending[issue_tag]);
  a_data_issue_attached :
  assert property (issue && (issue_kind == READ_DATA) |-> !issue_fields.detached);
  a_drop_free :
  assert property (drop_valid |-> tag_free_vector[drop_tag] && !release_pending[drop_tag] &&
                   !(issue && (issue_tag == drop_tag)));
  a_issue_down_edge :
  assert property ((issue || reissue) && !completer_up |-> completer_down);
  a_down_edge :
  assert property (completer_down == (completer_up_q && !completer_up));
  // TX reports a header taken with the link up in the cycle before, and holds one read header at
  // most from the cycle after a fall until it takes it
  a_sent_link_up :
  assert property (sent_valid |-> completer_up_q);
  a_held_link_down :
  assert property (held_valid |-> !completer_up_q);
  a_held_after_fall :
  assert property (held_valid && !$past(held_valid) |-> $past(completer_down));
  a_held_stable :
  assert property (held_valid && $past(held_valid) |-> $stable(held_tag));
  a_prep_commit_waiting :
  assert property (prep_commit |-> tag_wait_vector[prep_tag] && !prep_left_q);

  // Waiting tags that are not detached, and those of the read whose last piece is chosen
  logic [NUM_TAGS-1:0] attached_vector;
  logic [NUM_TAGS-1:0] open_vector;
  logic [NUM_TAGS-1:0] same_read_vector;

  // Read tracker rules that the proof of open reads assumes: an attached issue belongs to an open
  // read and comes without a link down or an end of that read, an error on an attached tag of an
  // open read ends it at once, and the request table ends or closes a read after an end, a link
  // down or a requester link down
  logic read_open_issue;
  logic read_open_error;

  assign read_open_issue = request_active_q[issue_fields.request[INDEX_W-1:0]] &&
      !request_ended_q[issue_fields.request[INDEX_W-1:0]];
  assign read_open_error = request_active_q[cpl_request] && !request_ended_q[cpl_request];

  a_attached_issue_open :
  assert property (issue && !issue_fields.detached |-> read_open_issue &&
                   !(requester_down && !issue_internal) &&
                   !completer_down &&
                   !(end_valid && (end_request == issue_fields.request[INDEX_W-1:0])));
  a_error_ends_read :
  assert property (cpl_accept_error && !cpl_detached && read_open_error |->
                   end_valid && (end_request == cpl_request));

  for (genvar r = 0; r < NUM_TAGS; r++) begin : gen_read
    a_end_closes :
    assert property (request_active_q[r] && !request_ended_q[r] &&
                     ((end_valid && (32'(end_request) == r)) || completer_down) &&
                     !(select_request_done && (32'(select_request) == r)) |=>
                     request_ended_q[r] || !request_active_q[r]);
  end

  // The read of a waiting tag that is not detached is open, and the last piece of a read is
  // chosen only when no other tag of that read waits attached. Neither rule is proved.
  a_attached_read_open :
  assert property (attached_vector == (attached_vector & open_vector));
  a_last_alone :
  assert property (select_request_done |-> same_read_vector == '0);

  for (genvar t = 0; t < NUM_TAGS; t++) begin : gen_tag
    // Occupancy of the tag, from its issue until it stops waiting
    logic                   occupied_q;
    tag_gen_t               gen_q;
    tag_t                   request_q;
    logic                   last_q;
    logic                   meta_q;
    logic                   data_in_q;
    logic                   error_q;
    logic                   detached_q;
    logic                   internal_q;
    logic                   down_q;
    logic                   committed_q;
    logic                   meta_in_q;
    logic                   silent_q;
    logic                   silent_in_q;
    logic     [ TICK_W-1:0] ticks_q;
    logic                   queued_q;
    logic                   here_left;
    logic                   here_held;
    logic                   here_flush;
    logic                   link_expire;
    logic                   held_q;
    logic                   expired_prev_q;
    logic     [SWEEP_W-1:0] overdue_q;
    logic     [ SKIP_W-1:0] skips_q;
    logic                   stale_q;
    tag_gen_t               stale_gen_q;
    logic     [ TICK_W-1:0] stale_ticks_q;
    logic     [  INDEX_W:0] passed_over_q;
    logic                   data_q;
    logic                   release_owed_q;
    logic                   here_record;
    logic                   here_release;
    logic                   here_issue;
    logic                   here_commit;
    logic                   here_swept;
    logic                   here_skipped;
    logic                   here_written;
    logic                   here_error;
    logic                   ended;
    logic                   answered;
    logic                   aged;

    assign here_issue = issue && (32'(issue_tag) == t);
    assign here_record = (here_issue && (issue_kind == READ_DATA)) ||
        (drop_valid && (32'(drop_tag) == t));
    assign here_release = release_valid && (32'(release_tag) == t);
    assign here_commit = commit && (32'(select_tag) == t);
    assign here_swept = sweep_end && (32'(sweep_tag) == t);
    assign here_skipped = sweep_skip && (32'(sweep_tag) == t) && tag_timing_vector[t] &&
        !requester_down && !completer_down;
    assign here_written = write_commit && (32'(write_slot) == t) && (write_gen == gen_q) &&
        write_final && occupied_q && tag_wait_vector[t];
    assign here_error = cpl_accept_error && (32'(cpl_tag) == t);
    assign ended = occupied_q && !tag_wait_vector[t];
    assign answered = data_in_q || error_q;
    assign aged = !queued_q && (ticks_q > TICK_W'(timeout_clamped));

    // The sub-request leaves TX by the report of its tag and generation, and TX drops one issued
    // while the completer link is down. A completer link down flushes the rest of TX from the
    // next cycle on, except the read header that TX holds.
    assign here_left = sent_valid && (32'(sent_tag[INDEX_W-1:0]) == t) &&
        (sent_tag[7:INDEX_W] == (8 - INDEX_W)'(gen_q)) && occupied_q && tag_wait_vector[t] &&
        queued_q;
    assign here_held = held_valid && (32'(held_tag[INDEX_W-1:0]) == t) &&
        (held_tag[7:INDEX_W] == (8 - INDEX_W)'(gen_q)) && occupied_q;
    assign here_flush = queued_q && !completer_up_q && !here_held && occupied_q &&
        tag_wait_vector[t];

    // The completer link expires the tag while it waits for data: at the fall unless it stays
    // queued, or when it is flushed while the link is down
    assign link_expire = !answered && ((completer_down && !(queued_q && !here_left)) || here_flush);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occupied_q  <= 1'b0;
        gen_q       <= '0;
        request_q   <= '0;
        last_q      <= 1'b0;
        meta_q      <= 1'b0;
        data_in_q   <= 1'b0;
        error_q     <= 1'b0;
        detached_q  <= 1'b0;
        internal_q  <= 1'b0;
        down_q      <= 1'b0;
        committed_q <= 1'b0;
        meta_in_q   <= 1'b0;
        silent_q    <= 1'b0;
        silent_in_q <= 1'b0;
        ticks_q     <= '0;
        queued_q    <= 1'b0;
        overdue_q   <= '0;
        skips_q     <= '0;
        held_q      <= 1'b0;
      end else if (here_issue) begin
        occupied_q  <= 1'b1;
        gen_q       <= issue_gen;
        request_q   <= issue_fields.request[INDEX_W-1:0];
        last_q      <= issue_fields.last;
        meta_q      <= (issue_kind == READ_META);
        data_in_q   <= 1'b0;
        error_q     <= 1'b0;
        detached_q  <= issue_fields.detached;
        internal_q  <= issue_internal;
        down_q      <= 1'b0;
        committed_q <= 1'b0;
        meta_in_q   <= 1'b0;
        silent_q    <= issue_silent;
        silent_in_q <= 1'b0;
        ticks_q     <= '0;
        queued_q    <= completer_up;
        overdue_q   <= '0;
        skips_q     <= '0;
        held_q      <= 1'b0;
      end else if (ended) begin
        occupied_q <= 1'b0;
        queued_q   <= 1'b0;
      end else if (occupied_q) begin
        if (here_written) begin
          data_in_q   <= 1'b1;
          meta_in_q   <= meta_q;
          silent_in_q <= silent_q;
        end
        if (here_error) begin
          error_q <= 1'b1;
        end
        if ((requester_down && !internal_q) || completer_down ||
            (end_valid && (end_request == request_q)) || here_error) begin
          detached_q <= 1'b1;
        end
        if (link_expire) begin
          down_q <= 1'b1;
        end
        if (here_held && tag_wait_vector[t]) begin
          held_q <= 1'b1;
        end
        if (here_commit && select_final) begin
          committed_q <= 1'b1;
        end
        if (here_left) begin
          ticks_q <= '0;
        end else if (svc_npt_tick_us && (ticks_q != '1)) begin
          ticks_q <= ticks_q + 1'b1;
        end
        if (here_left || here_flush) begin
          queued_q <= 1'b0;
        end

        // Count the cycles in which the sweep could have released a timed-out tag
        if (requester_down) begin
          overdue_q <= '0;
          skips_q   <= '0;
        end else begin
          if (aged && !answered && !end_other && (overdue_q != '1)) begin
            overdue_q <= overdue_q + 1'b1;
          end
          if (aged && here_skipped && (skips_q != '1)) begin
            skips_q <= skips_q + 1'b1;
          end
        end

        // The second half of a record starts a new wait for data, from the time it leaves
        if (reissue && (32'(issue_tag) == t)) begin
          data_in_q <= 1'b0;
          ticks_q   <= '0;
          queued_q  <= completer_up;
          overdue_q <= '0;
          skips_q   <= '0;
        end
      end
    end

    // Pieces of other tags chosen while this one is ready
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_over_q <= '0;
      end else if (!data_eligible[t] || here_commit) begin
        passed_over_q <= '0;
      end else if (select_data && (passed_over_q != '1)) begin
        passed_over_q <= passed_over_q + 1'b1;
      end
    end

    // Attachment of the occupancy, and whether its read is open
    assign attached_vector[t] = occupied_q && tag_wait_vector[t] && !detached_q;
    assign open_vector[t] = request_active_q[request_q] && !request_ended_q[request_q];
    assign same_read_vector[t] = attached_vector[t] && (request_q == select_request) &&
        (32'(select_tag) != t);

    // Release owed by a data read or a drop on the tag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_q         <= 1'b0;
        release_owed_q <= 1'b0;
      end else begin
        if (here_issue) begin
          data_q <= (issue_kind == READ_DATA);
        end
        if (here_record) begin
          release_owed_q <= 1'b1;
        end else if (here_release) begin
          release_owed_q <= 1'b0;
        end
      end
    end

    // Generation of the last occupancy that ended without its data
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stale_q       <= 1'b0;
        stale_gen_q   <= '0;
        stale_ticks_q <= '0;
      end else if (ended && !answered) begin
        stale_q       <= 1'b1;
        stale_gen_q   <= gen_q;
        stale_ticks_q <= '0;
      end else if (svc_npt_tick_us && (stale_ticks_q != '1)) begin
        stale_ticks_q <= stale_ticks_q + 1'b1;
      end
    end

    // The tag waits only after an issue, and ends by one of its causes
    a_wait_by_issue :
    assert property (tag_wait_vector[t] |-> occupied_q);
    a_end_cause :
    assert property (ended |-> committed_q || meta_in_q || silent_in_q || error_q || down_q || aged ||
                     (detached_q && data_in_q));

    // Data leaves only from a waiting tag, never from one whose read has ended, and names that
    // read, and the final piece comes after the last completion
    a_commit_waiting :
    assert property (here_commit |-> occupied_q && tag_wait_vector[t]);
    a_commit_attached :
    assert property (here_commit && !prep_commit |-> !detached_q);
    a_commit_request :
    assert property (here_commit |-> select_request == request_q);
    a_commit_final_data :
    assert property (here_commit && select_final |-> data_in_q);
    a_commit_last :
    assert property (here_commit |-> select_request_done == (select_final && last_q));

    // The last metadata line is reported only for a metadata tag of a read that has not ended
    a_meta_done_live :
    assert property (meta_done && (32'(write_slot) == t) |-> occupied_q && tag_wait_vector[t] &&
                     meta_q && !detached_q && !answered);

    // Each data read or drop of a record gets one release, once the tag no longer serves a live
    // read, and a data tag never stops waiting before its release is pending
    a_release_owed :
    assert property (here_release |-> release_owed_q);
    a_release_once :
    assert property ($rose(release_pending[t]) |-> release_owed_q);
    a_release_unused :
    assert property (here_release |-> !tag_wait_vector[t] || detached_q);
    a_release_armed :
    assert property (ended && data_q |-> release_pending[t] || !release_owed_q);

    // The header that TX holds from the cycle after a fall is that of a tag still queued at the
    // fall. The tag stays queued and is not expired while held. Every other queued tag is
    // expired in the cycle after the fall, and any tag from the cycle after its link expiry.
    a_held_queued :
    assert property (here_held && !$past(held_valid) |-> queued_q && tag_wait_vector[t]);
    a_held_kept :
    assert property (here_held && tag_wait_vector[t] |-> queued_q && !tag_expired_q[t]);
    a_link_expired :
    assert property (occupied_q && tag_wait_vector[t] && down_q |-> tag_expired_q[t]);

    // A tag that TX held keeps its generation until it ends, and one that ends without an
    // expiry ends by its completion and keeps it after
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expired_prev_q <= 1'b0;
      end else begin
        expired_prev_q <= tag_expired_q[t];
      end
    end

    a_held_generation :
    assert property (held_q && tag_wait_vector[t] |-> tag_gen_q[t] == gen_q);
    a_held_release :
    assert property (ended && held_q && !expired_prev_q |-> answered && (tag_gen_q[t] == gen_q));

    // The rotation chooses a ready piece before any other tag is chosen twice
    a_ready_chosen :
    assert property (data_eligible[t] |-> 32'(passed_over_q) < NUM_TAGS);

    // A tag of an ended read whose data is in leaves in the next cycle
    a_detached_release :
    assert property (occupied_q && tag_wait_vector[t] && answered && detached_q |=>
                     !tag_wait_vector[t]);

    // The sweep ends the read once, after a timeout, while the tag still waits for data
    a_sweep_waiting :
    assert property (here_swept |-> occupied_q && tag_wait_vector[t] && !answered && !detached_q);
    a_sweep_request :
    assert property (here_swept |-> sweep_request == request_q);
    a_sweep_after_timeout :
    assert property (here_swept |-> aged);
    a_sweep_after_left :
    assert property (here_swept |-> !queued_q);

    // Completions are matched only against the current occupancy and its generation
    a_cpl_live_open :
    assert property (cpl_live && (32'(cpl_tag) == t) |-> occupied_q && !answered && !down_q);
    a_intake_open_live :
    assert property (intake_open && (32'(intake_tag) == t) |-> occupied_q && !answered && !down_q);
    a_cpl_gen_current :
    assert property (header_q && header_open_q && (32'(header_tag_q) == t) && occupied_q |->
                     cpl_gen == gen_q);
    a_stale_generation :
    assert property (here_issue && stale_q && (issue_gen == stale_gen_q) |->
                     stale_ticks_q >= TICK_W'(timeout_clamped));

    // A tag that has waited for data more than a timeout is released within one round of the
    // sweep, and one more round for each visit after the timeout that skipped it, not counting
    // cycles in which other ends take the end port
    a_timeout_released :
    assert property (occupied_q && tag_wait_vector[t] && !answered && (skips_q != '1) |->
                     overdue_q <= SWEEP_W'(SWEEP_CYCLES + NUM_TAGS * 32'(skips_q)));
  end

endmodule

bind gva_np_tags gva_np_tags_final_sva #(
    .NUM_TAGS      (NUM_TAGS),
    .TIMEOUT_MIN_US(TIMEOUT_MIN_US)
) u_np_tags_final_sva (.*);
