// Tag end proof harness of the read tag table

module gva_np_tags_final_formal
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    localparam int unsigned FormalTags = 4,
    localparam int unsigned TagW = $clog2(FormalTags),
    localparam logic [15:0] FormalTimeoutUs = 16'd2,
    // Largest timeout setting that the harness gives, in microseconds
    localparam int unsigned TimeoutMaxUs = 7,
    // Cycles past the timeout within which a fair run answers or releases the tag
    localparam int unsigned LiveSlack = 9,
    // Cycles that a fair run adds to that bound for each visit that skips the tag, one pass of
    // the pointer with the end port taken at every other step
    localparam int unsigned SkipSlack = 2 * FormalTags,
    // Cycles within which a fair run chooses a piece that is ready for output
    localparam int unsigned ChooseBound = 10,
    localparam type tag_t = logic [TagW-1:0]
) (
    input logic                            max_payload_128,
    input logic                            svc_npt_tick_us,
    input logic           [          15:0] svc_npt_timeout_us,
    input logic                            requester_down,
    input logic                            completer_down,
    input logic                            completer_up,
    input logic                            sent_valid,
    input logic           [           7:0] sent_tag,
    input logic                            held_valid,
    input logic           [           7:0] held_tag,
    input logic                            issue,
    input logic                            reissue,
    input gva_tag_issue_t                  issue_fields,
    input logic                            issue_chained,
    input read_kind_e                      issue_kind,
    input tag_t                            result_tag,
    input logic                            pass_valid,
    input logic                            issue_halves,
    input logic                            drop_valid,
    input tag_t                            drop_tag,
    input tag_t                            issue_tag,
    input logic                            chain_first,
    input logic                            chain_head_pending,
    input tag_t                            chain_prev_tag,
    input logic                            other_end_valid,
    input tag_t                            other_end_request,
    input logic           [FormalTags-1:0] request_active_q,
    input logic           [FormalTags-1:0] request_ended_q,
    input logic                            intake_read,
    input tag_t                            intake_tag,
    input tag_t                            cpl_tag,
    input logic                            cpl_accept_data,
    input logic                            cpl_accept_error,
    input logic           [           1:0] cpl_poison_all,
    input logic                            release_block,
    input logic                            write_commit,
    input tag_t                            write_slot,
    input tag_gen_t                        write_gen,
    input logic                            write_half,
    input logic                            write_final,
    input logic                            select_allow,
    input logic                            prep_allow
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

  // Completer link as the read tracker registers it, and the read header that TX holds
  logic completer_up_q;
  logic completer_fall_q;
  logic held_valid_q;
  logic [7:0] held_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completer_up_q   <= 1'b0;
      completer_fall_q <= 1'b0;
      held_valid_q     <= 1'b0;
      held_tag_q       <= '0;
    end else begin
      completer_up_q   <= completer_up;
      completer_fall_q <= completer_down;
      held_valid_q     <= held_valid;
      held_tag_q       <= held_tag;
    end
  end

  // Unit under proof
  logic       [FormalTags-1:0] tag_free_vector;
  logic       [FormalTags-1:0] tag_wait_vector;
  logic       [FormalTags-1:0] tag_internal_vector;
  tag_gen_t                    issue_gen;
  logic       [FormalTags-1:0] tag_done_vector;
  logic                        meta_done;
  logic       [FormalTags-1:0] release_pending;
  logic                        release_valid;
  tag_t                        release_tag;
  logic                        write_show;
  read_kind_e                  write_kind;
  logic                        cpl_sealed;
  logic                        result_live;
  tag_t                        result_request;
  logic                        prep_passed;
  logic                        end_valid;
  tag_t                        end_request;
  logic                        sweep_end;
  logic                        sweep_fire;
  tag_t                        sweep_request;
  logic                        intake_open;
  logic                        cpl_live;
  tag_gen_t                    cpl_gen;
  logic                        cpl_started;
  logic                        cpl_detached;
  tag_t                        cpl_request;
  logic                        prep_commit;
  tag_t                        prep_tag_q;
  logic       [FormalTags-1:0] data_eligible;
  logic                        select_data;
  logic                        prep_pick;
  logic                        commit;
  logic                        commit_final;
  logic                        select_linked;
  tag_t                        select_tag;
  tag_t                        select_request;
  logic                        select_half_sent;
  logic                        select_split;
  logic                        select_final;
  logic                        select_request_done;
  logic       [           1:0] select_poison;
  logic                        select_sealed;

  gva_np_tags #(
      .NUM_TAGS      (FormalTags),
      .SEALED_READS  (1'b1),
      .TIMEOUT_MIN_US(FormalTimeoutUs)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .max_payload_128    (max_payload_128),
      .svc_npt_tick_us    (svc_npt_tick_us),
      .svc_npt_timeout_us (svc_npt_timeout_us),
      .requester_down     (requester_down),
      .completer_down     (completer_down),
      .completer_up       (completer_up),
      .completer_up_q     (completer_up_q),
      .sent_valid         (sent_valid),
      .sent_tag           (sent_tag),
      .held_valid         (held_valid),
      .held_tag           (held_tag),
      .tag_free_vector    (tag_free_vector),
      .tag_wait_vector    (tag_wait_vector),
      .tag_internal_vector(tag_internal_vector),
      .issue              (issue),
      .reissue            (reissue),
      .issue_fields       (issue_fields),
      .issue_chained      (issue_chained),
      .issue_internal     (1'b0),
      .issue_silent       (1'b0),
      .issue_joined       (1'b0),
      .issue_slot         ('0),
      .issue_kind         (issue_kind),
      .result_tag         (result_tag),
      .pass_valid         (pass_valid),
      .issue_halves       (issue_halves),
      .drop_valid         (drop_valid),
      .drop_tag           (drop_tag),
      .issue_tag          (issue_tag),
      .issue_gen          (issue_gen),
      .tag_done_vector    (tag_done_vector),
      .meta_done          (meta_done),
      .release_pending    (release_pending),
      .release_valid      (release_valid),
      .release_tag        (release_tag),
      .release_block      (release_block),
      .write_show         (write_show),
      .write_kind         (write_kind),
      .cpl_sealed         (cpl_sealed),
      .result_live        (result_live),
      .result_request     (result_request),
      .prep_passed        (prep_passed),
      .chain_first        (chain_first),
      .chain_head_pending (chain_head_pending),
      .chain_prev_tag     (chain_prev_tag),
      .end_valid          (end_valid),
      .end_request        (end_request),
      .end_other          (other_end_valid),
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
      .write_buffer_slot  (),
      .select_allow       (select_allow),
      .prep_allow         (prep_allow),
      .copy_ready         (1'b0),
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

  // End port of the read tracker
  // Completion errors, link downs at issue and verifier fails go first, and
  // the sweep takes the port when none of them is offered.
  assign end_valid   = other_end_valid || sweep_end;
  assign end_request = other_end_valid ? other_end_request : sweep_request;

  // Prepared piece of the read tracker
  // A piece picked before its verdict waits alone, is committed by its pass
  // while its read is open, and is dropped when its read ends first.
  logic prep_pending_q;
  tag_t prep_request_q;
  logic prep_open;
  logic prep_discard;

  assign prep_open = request_active_q[prep_request_q] && !request_ended_q[prep_request_q] &&
      !requester_down;
  assign prep_commit = prep_pending_q && prep_open &&
      (prep_passed || (pass_valid && result_live && (result_tag == prep_tag_q)));
  assign prep_discard = prep_pending_q && !prep_open;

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

  // The prepared tag has stopped waiting since its pick
  logic prep_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_left_q <= 1'b0;
    end else if (prep_pick) begin
      prep_left_q <= 1'b0;
    end else if (prep_pending_q && !tag_wait_vector[prep_tag_q]) begin
      prep_left_q <= 1'b1;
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
  logic write_owed_q;
  tag_t owed_slot_q;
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

  // Tags issued for the first half of a record, which are issued again once for the second
  logic [FormalTags-1:0] first_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_half_q <= '0;
    end else if (issue) begin
      first_half_q[issue_tag] <= (issue_kind == READ_DATA) && issue_halves;
    end else if (reissue) begin
      first_half_q[issue_tag] <= 1'b0;
    end
  end

  // Settings seen after reset
  logic settings_seen_q;
  logic max_payload_128_q;
  logic [15:0] timeout_us_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_seen_q <= 1'b0;
    end else begin
      settings_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!settings_seen_q) begin
      max_payload_128_q <= max_payload_128;
      timeout_us_q      <= svc_npt_timeout_us;
    end
  end

  // Timeout in ticks, as the unit clamps it
  logic [3:0] timeout_ticks;

  assign timeout_ticks = (timeout_us_q < FormalTimeoutUs) ? 4'(FormalTimeoutUs) : 4'(timeout_us_q);

  // Environment
  always_comb begin
    if (!rst_n) begin
      assume (!issue);
      assume (!reissue);
      assume (!intake_read);
      assume (!cpl_accept_data);
      assume (!cpl_accept_error);
      assume (!write_commit);
    end
    if (sample) begin
      // Settings stay fixed
      assume (svc_npt_timeout_us <= 16'(TimeoutMaxUs));
      if (settings_seen_q) begin
        assume (max_payload_128 == max_payload_128_q);
        assume (svc_npt_timeout_us == timeout_us_q);
      end

      // Records of 64 bytes are never fetched in halves
      assume (!issue_halves);

      // A completer link down is the fall of the link, and a sub-request is issued with the
      // link not up only in the cycle of a completer link down
      assume (completer_down == (completer_up_q && !completer_up));
      if ((issue || reissue) && !completer_up) begin
        assume (completer_down);
      end

      // TX reports a header that it took with the link up in the cycle before. It holds at most
      // one read header while the link is down: the one in its output register in the cycle after
      // the fall, which stays there until TX takes it.
      if (sent_valid) begin
        assume (completer_up_q);
      end
      if (held_valid) begin
        assume (!completer_up_q);
        assume (held_valid_q || completer_fall_q);
      end
      if (held_valid && held_valid_q) begin
        assume (held_tag == held_tag_q);
      end

      // Issue takes a free tag, and the second half of a record reuses the tag of its first half
      // once all of that half is in
      if (issue) begin
        assume (tag_free_vector[issue_tag]);
        assume (!reissue);
      end
      if (reissue) begin
        assume (tag_done_vector[issue_tag] && first_half_q[issue_tag]);
      end

      // Completions are accepted only for a tag open at the header and live at the check, and
      // only once the line stage has committed the end of the previous completion
      if (cpl_accept_data || cpl_accept_error) begin
        assume (!(cpl_accept_data && cpl_accept_error));
        assume (!write_commit && !write_owed_q);
        assume (header_q && header_open_q && (header_tag_q == cpl_tag) && cpl_live);
      end

      // The line stage commits the end of each accepted data completion once, with the tag and
      // the generation of its check
      if (write_commit) begin
        assume (write_owed_q && (write_slot == owed_slot_q) && (write_gen == owed_gen_q));
      end

      // An issue or a drop never takes a tag whose release is still pending
      if (issue) begin
        assume (!release_pending[issue_tag]);
      end

      // A data read of a record is never issued detached, because the walker issues no step in a
      // cycle with an end or a link fall of its read
      if (issue && (issue_kind == READ_DATA)) begin
        assume (!issue_fields.detached);
      end
      if (drop_valid) begin
        assume (!release_pending[drop_tag] && tag_free_vector[drop_tag]);
        assume (!issue || (issue_tag != drop_tag));
      end

      // A verifier result is taken only for a live data tag
      if (pass_valid) begin
        assume (result_live);
      end

      // Nothing is chosen while a prepared piece waits, and a prepared piece is committed only
      // while its tag has waited since the pick
      if (prep_pending_q) begin
        assume (!select_allow);
        assume (!prep_allow);
`ifndef READ_OPEN
        assume (!prep_commit || (tag_wait_vector[prep_tag_q] && !prep_left_q));
`else
        prep_commit_waiting_a :
        assert (!prep_commit || (tag_wait_vector[prep_tag_q] && !prep_left_q));
`endif
      end
    end
  end

  // Watched tag
  // One index is picked freely and held, so the checks cover every index.
  // read_slang drops the anyconst attribute, so the index is a flop without
  // reset that holds its free initial value.
  tag_t watch_tag;

  always_ff @(posedge clk) begin
    watch_tag <= watch_tag;
  end

  // Events of the watched tag
  logic watch_issue;
  logic watch_reissue;
  logic watch_written;
  logic watch_error;
  logic watch_ended_now;
  logic watch_commit;
  logic watch_swept;

  assign watch_issue   = issue && (issue_tag == watch_tag);

  // The sub-request of the watched occupancy waits in TX from its issue with the completer link
  // up until the report of its tag and generation. A completer link down flushes TX except for
  // the header that TX still holds, so the sub-request stays queued across the fall and leaves
  // the queue in a later cycle of the link down unless TX holds it. Its timeout counts from the
  // report, or from an issue with the link not up, which TX drops.
  logic watch_queued_q;
  logic watch_left;
  logic watch_held;
  logic watch_flush;
  logic watch_link_expire;
  assign watch_reissue = reissue && (issue_tag == watch_tag);
  assign watch_commit  = commit && (select_tag == watch_tag);
  assign watch_swept   = sweep_end && (u_dut.sweep_tag == watch_tag);

  // A visit after the timeout that leaves the tag to a completion being checked or written
  logic watch_skipped;
  logic [2:0] skips_q;

  // Occupancy of the watched tag, from its issue until it stops waiting
  logic occupied_q;
  tag_gen_t gen_q;
  tag_t request_q;
  logic last_q;
  read_kind_e kind_q;
  logic answered_q;
  logic data_in_q;
  logic error_q;
  logic detached_q;
  logic link_expired_q;
  logic held_q;
  logic held_sent_q;
  logic committed_q;
  logic meta_in_q;
  logic swept_q;
  logic [6:0] ticks_q;
  logic ended;

  assign watch_written = write_commit && (write_slot == watch_tag) && (write_gen == gen_q) &&
      write_final && occupied_q && tag_wait_vector[watch_tag];
  assign watch_error = cpl_accept_error && (cpl_tag == watch_tag);
  assign watch_ended_now = requester_down || completer_down ||
      (end_valid && (end_request == request_q)) || watch_error;
  assign ended = occupied_q && !tag_wait_vector[watch_tag];
  assign watch_left = sent_valid && (sent_tag[TagW-1:0] == watch_tag) &&
      (sent_tag[7:TagW] == (8 - TagW)'(gen_q)) && occupied_q && tag_wait_vector[watch_tag] &&
      watch_queued_q;
  assign watch_held = held_valid && (held_tag[TagW-1:0] == watch_tag) &&
      (held_tag[7:TagW] == (8 - TagW)'(gen_q)) && occupied_q;
  assign watch_flush = watch_queued_q && !completer_up_q && !watch_held && occupied_q &&
      tag_wait_vector[watch_tag];

  // The completer link expires the tag while it waits for data: at the fall unless it stays
  // queued, or when it leaves the queue while the link is down
  assign watch_link_expire = !answered_q &&
      ((completer_down && !(watch_queued_q && !watch_left)) || watch_flush);
  assign watch_skipped = u_dut.u_sweep.visit && (u_dut.sweep_tag == watch_tag) &&
      u_dut.tag_timing_vector[watch_tag] && u_dut.sweep_skip && occupied_q &&
      (ticks_q > 7'(timeout_ticks));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q       <= 1'b0;
      gen_q            <= '0;
      request_q        <= '0;
      last_q           <= 1'b0;
      kind_q           <= READ_PLAIN;
      data_in_q        <= 1'b0;
      error_q          <= 1'b0;
      detached_q       <= 1'b0;
      link_expired_q   <= 1'b0;
      held_q           <= 1'b0;
      held_sent_q      <= 1'b0;
      committed_q      <= 1'b0;
      meta_in_q        <= 1'b0;
      swept_q          <= 1'b0;
      ticks_q          <= '0;
      skips_q          <= '0;
      watch_queued_q   <= 1'b0;
    end else if (watch_issue) begin
      occupied_q       <= 1'b1;
      gen_q            <= issue_gen;
      request_q        <= issue_fields.request[TagW-1:0];
      last_q           <= issue_fields.last;
      kind_q           <= issue_kind;
      data_in_q        <= 1'b0;
      error_q          <= 1'b0;
      detached_q       <= issue_fields.detached;
      link_expired_q   <= 1'b0;
      held_q           <= 1'b0;
      held_sent_q      <= 1'b0;
      committed_q      <= 1'b0;
      meta_in_q        <= 1'b0;
      swept_q          <= 1'b0;
      ticks_q          <= '0;
      skips_q          <= '0;
      watch_queued_q   <= completer_up;
    end else if (ended) begin
      occupied_q     <= 1'b0;
      watch_queued_q <= 1'b0;
    end else if (occupied_q) begin
      if (watch_written) begin
        data_in_q <= 1'b1;
        if (kind_q == READ_META) begin
          meta_in_q <= 1'b1;
        end
      end
      if (watch_error) begin
        error_q <= 1'b1;
      end
      if (watch_ended_now) begin
        detached_q <= 1'b1;
      end
      if (watch_link_expire) begin
        link_expired_q <= 1'b1;
      end
      if (watch_held && tag_wait_vector[watch_tag]) begin
        held_q <= 1'b1;
      end
      if (watch_left && held_q) begin
        held_sent_q <= 1'b1;
      end
      if (watch_commit && select_final) begin
        committed_q <= 1'b1;
      end
      if (watch_swept && !other_end_valid) begin
        swept_q <= 1'b1;
      end
      if (watch_left) begin
        ticks_q <= '0;
        skips_q <= '0;
      end else if (svc_npt_tick_us && (ticks_q != '1) && !watch_queued_q) begin
        ticks_q <= ticks_q + 1'b1;
      end
      if (watch_left || watch_flush) begin
        watch_queued_q <= 1'b0;
      end
      if (watch_skipped && (skips_q != '1) && !watch_left) begin
        skips_q <= skips_q + 1'b1;
      end
      // The second half of a record starts a new wait for data
      if (watch_reissue) begin
        data_in_q      <= 1'b0;
        ticks_q        <= '0;
        skips_q        <= '0;
        watch_queued_q <= completer_up;
      end
    end
  end

  assign answered_q = data_in_q || error_q;

  // Fair runs
  // A free constant picks fair runs, in which the microsecond tick comes in
  // every cycle, the requester link stays up, and the end port is never taken
  // by other ends in two cycles in a row. The bound applies to fair runs, and
  // the safety checks to every run.
  logic fair_q;
  logic other_end_q;

  always_ff @(posedge clk) begin
    fair_q <= fair_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_end_q <= 1'b0;
    end else begin
      other_end_q <= other_end_valid;
    end
  end

  always_comb begin
    if (sample && fair_q) begin
      assume (svc_npt_tick_us);
      assume (!requester_down);
      assume (!(other_end_valid && other_end_q));
    end
  end

  // In a fair run the completion buffer also leaves the selection open at least every other
  // cycle while no prepared piece waits, and a prepared piece gets its pass or its end within
  // 2 cycles
  logic select_closed_q;
  logic [1:0] prep_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_closed_q <= 1'b0;
      prep_age_q      <= '0;
    end else begin
      select_closed_q <= !select_allow && !prep_pending_q;
      prep_age_q <= (prep_pending_q && !prep_commit && !prep_discard && (prep_age_q != '1)) ?
          prep_age_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (sample && fair_q) begin
      assume (select_allow || prep_pending_q || !select_closed_q);
      assume (!prep_pending_q || (prep_age_q < 2'd2) || prep_commit || prep_discard);
    end
  end

  // A piece that is ready for output is chosen within a bound in a fair run
  logic [3:0] ready_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_age_q <= '0;
    end else if (data_eligible[watch_tag] && !watch_commit && (ready_age_q != '1)) begin
      ready_age_q <= ready_age_q + 1'b1;
    end else begin
      ready_age_q <= '0;
    end
  end

  always_comb begin
    if (sample && fair_q && data_eligible[watch_tag]) begin
      chosen_within_bound_a : assert (ready_age_q <= 4'(ChooseBound));
    end
  end

  // Within a bound after its issue, the tag has its last completion or an
  // error completion, or has been released by the sweep or a link down. Each
  // visit that skips the tag for a completion being received adds one pass.
  logic watch_timing;

  assign watch_timing = u_dut.tag_timing_vector[watch_tag] && !watch_queued_q;

  always_comb begin
    if (sample && fair_q && occupied_q && tag_wait_vector[watch_tag] && !answered_q &&
        (skips_q != '1)) begin
      answer_within_bound_a :
      assert (ticks_q <= 7'(timeout_ticks) + 7'(LiveSlack) + 7'(SkipSlack) * 7'(skips_q));
    end
  end

  // The last metadata line is reported only for a metadata tag of a read that has not ended
  always_comb begin
    if (sample && meta_done && (write_slot == watch_tag)) begin
      meta_done_live_a :
      assert (occupied_q && tag_wait_vector[watch_tag] && (kind_q == READ_META) && !detached_q &&
              !answered_q);
    end
  end

  // Releases to the verifier
  // Each data read or drop of a record on the watched tag owes one release,
  // which is sent once the tag is no longer used by a live read.
  logic watch_record;
  logic watch_release;
  logic release_owed_q;
  logic release_pending_q;

  assign watch_record = (watch_issue && (issue_kind == READ_DATA)) ||
      (drop_valid && (drop_tag == watch_tag));
  assign watch_release = release_valid && (release_tag == watch_tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_owed_q    <= 1'b0;
      release_pending_q <= 1'b0;
    end else begin
      release_pending_q <= release_pending[watch_tag];
      if (watch_record) begin
        release_owed_q <= 1'b1;
      end else if (watch_release) begin
        release_owed_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (sample) begin
      if (watch_release) begin
        release_owed_a : assert (release_owed_q);
        release_unused_a : assert (!tag_wait_vector[watch_tag] || detached_q);
      end
      if (release_pending[watch_tag] && !release_pending_q) begin
        release_once_a : assert (release_owed_q || watch_record);
      end
    end
  end

  // A tag of an ended read whose data is in leaves in the next cycle
  logic release_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_due_q <= 1'b0;
    end else begin
      release_due_q <= occupied_q && tag_wait_vector[watch_tag] && answered_q && detached_q;
    end
  end

  always_comb begin
    if (sample && release_due_q) begin
      detached_release_a : assert (!tag_wait_vector[watch_tag]);
    end
  end

  // The tag ends exactly once, by one of its causes
  always_comb begin
    if (sample) begin
      wait_by_issue_a : assert (!tag_wait_vector[watch_tag] || occupied_q);
      end_cause_a :
      assert (!ended || committed_q || meta_in_q || error_q || link_expired_q ||
              (ticks_q > timeout_ticks) || (detached_q && data_in_q));
    end
  end

  // Data leaves only from a waiting tag of a read that has not ended, and
  // names that read
  always_comb begin
    if (sample && watch_commit) begin
      commit_waiting_a : assert (occupied_q && tag_wait_vector[watch_tag]);
      commit_attached_a : assert (prep_commit || !detached_q);
      commit_request_a : assert (select_request == request_q);
      commit_final_data_a : assert (!select_final || data_in_q);
      commit_last_a : assert (select_request_done == (select_final && last_q));
    end
    if (sample) begin
      done_with_commit_a : assert (!select_request_done || commit);
    end
  end

  // The sweep ends the read of the watched tag at most once, after a timeout,
  // and only while the tag still waits for data of a read that has not ended
  always_comb begin
    if (sample && watch_swept) begin
      sweep_waiting_a : assert (occupied_q && tag_wait_vector[watch_tag] && !answered_q);
      sweep_open_a : assert (!detached_q && !swept_q);
      sweep_request_a : assert (sweep_request == request_q);
      sweep_after_timeout_a : assert (ticks_q > timeout_ticks);
      sweep_after_left_a : assert (!watch_queued_q);
    end
  end

  // Completions are looked up only against the current occupancy
  always_comb begin
    if (sample) begin
      if (cpl_live && (cpl_tag == watch_tag)) begin
        cpl_live_open_a : assert (occupied_q && !answered_q && !link_expired_q);
      end
      if (intake_open && (intake_tag == watch_tag)) begin
        intake_open_live_a : assert (occupied_q && !answered_q && !link_expired_q);
      end
      if (header_q && header_open_q && (header_tag_q == watch_tag) && occupied_q) begin
        cpl_gen_current_a : assert (cpl_gen == gen_q);
      end
    end
  end

  // Header held by TX across a completer link down
  // The header that TX holds from the cycle after the fall is one whose tag was still queued at
  // the fall. While held, the tag stays queued and is not expired. A held tag that ends without
  // an expiry ends by its completion and keeps its generation, and one that expires takes a new
  // generation or rests (stale_order_a).
  logic release_expired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_expired_q <= 1'b0;
    end else begin
      release_expired_q <= u_dut.tag_expired_q[watch_tag];
    end
  end

  always_comb begin
    if (sample && held_valid && !held_valid_q && (held_tag[TagW-1:0] == watch_tag) &&
        occupied_q && (held_tag[7:TagW] == (8 - TagW)'(gen_q))) begin
      assume (watch_queued_q && tag_wait_vector[watch_tag]);
    end
  end

  always_comb begin
    if (sample) begin
      if (watch_held && tag_wait_vector[watch_tag]) begin
        held_queued_a : assert (watch_queued_q && !u_dut.tag_expired_q[watch_tag]);
      end
      if (ended && held_q && !release_expired_q) begin
        held_generation_a : assert (answered_q && (u_dut.tag_gen_q[watch_tag] == gen_q));
      end
    end
  end

  // Generation rule
  // A tag that ended without all its data may still get late completions.
  // Its index is not issued again with the same generation within one
  // timeout of the end, so the header check drops them by their generation.
  logic stale_q;
  tag_gen_t stale_gen_q;
  logic [3:0] stale_ticks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q       <= 1'b0;
      stale_gen_q   <= '0;
      stale_ticks_q <= '0;
    end else if (ended && !answered_q) begin
      stale_q       <= 1'b1;
      stale_gen_q   <= gen_q;
      stale_ticks_q <= '0;
    end else if (svc_npt_tick_us && (stale_ticks_q != '1)) begin
      stale_ticks_q <= stale_ticks_q + 1'b1;
    end
  end

  always_comb begin
    if (sample && watch_issue && stale_q && (issue_gen == stale_gen_q)) begin
      stale_generation_a : assert (stale_ticks_q >= timeout_ticks);
    end
  end

  // Induction invariants
  // The harness's record of the watched tag agrees with the tag table, the
  // owner and issue-time register files and the sweep's read stage.
  localparam logic [1:0] StateFree = 2'd0;
  localparam logic [1:0] StateWait = 2'd1;
  localparam logic [1:0] StateRest = 2'd2;
  localparam logic [1:0] StateRestEnter = 2'd3;

  // Same fields in the same order as the owner entry of the unit, because the entry is read
  // from the owner file as a bare word
  typedef struct packed {
    tag_t     request;
    tag_gen_t gen;
    logic     sealed;
    logic     silent;
    tag_t     slot;
  } owner_entry_t;

  typedef struct packed {
    tag_t        request;
    logic [15:0] stamp;
  } stamp_entry_t;

  logic [1:0] watch_state;
  tag_gen_t watch_gen;
  owner_entry_t watch_owner;
  owner_entry_t owner_expected;
  stamp_entry_t watch_stamp;
  stamp_entry_t sweep_read;
  stamp_entry_t sweep_entry;
  logic [15:0] watch_age;
  logic watch_all_done;
  logic watch_detached;
  logic watch_expired;
  logic prep_split;
  logic prep_done;

  assign watch_state = u_dut.tag_state_q[watch_tag];
  assign watch_gen = u_dut.tag_gen_q[watch_tag];
  assign watch_owner = u_dut.u_owner.gen_exact.memory[watch_tag];
  assign owner_expected = '{
          request: issue_fields.request[TagW-1:0],
          gen: issue_gen,
          sealed: issue_kind != READ_PLAIN,
          silent: 1'b0,
          slot: '0
      };
  assign watch_stamp = u_dut.u_sweep.u_stamp.gen_exact.memory[watch_tag];
  assign sweep_read = u_dut.u_sweep.read_data;
  assign sweep_entry = u_dut.u_sweep.u_stamp.gen_exact.memory[u_dut.u_sweep.sweep_tag_q];
  assign watch_age = u_dut.u_sweep.time_q - watch_stamp.stamp;
  assign watch_all_done = u_dut.tag_all_done_q[watch_tag];
  assign watch_detached = u_dut.tag_detached_q[watch_tag];
  assign watch_expired = u_dut.tag_expired_q[watch_tag];
  assign prep_split = max_payload_128 && u_dut.tag_straddle_q[prep_tag_q] &&
      !u_dut.tag_half_sent_q[prep_tag_q];
  assign prep_done = u_dut.tag_all_done_q[prep_tag_q] || prep_split;

  // Ticks since the issue time aged past the timeout, or since the last visit that skipped the tag
  logic [4:0] late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= '0;
    end else if (watch_issue || watch_reissue || watch_skipped || watch_queued_q || watch_left ||
                 (watch_age <= 16'(timeout_ticks))) begin
      late_q <= '0;
    end else if (svc_npt_tick_us && (late_q != '1)) begin
      late_q <= late_q + 1'b1;
    end
  end

  always_comb begin
    if (sample) begin
      // Owner entry written at issue, which also catches a change of the entry's layout
      if (watch_issue) begin
        owner_issue_a : assert (u_dut.owner_issue == owner_expected);
      end

      // Occupancy
      if (occupied_q && (watch_state == StateWait)) begin
        gen_match_a : assert (watch_gen == gen_q);
        request_match_a : assert (u_dut.tag_request_q[watch_tag] == request_q);
        last_match_a : assert (u_dut.tag_last_q[watch_tag] == last_q);
        meta_match_a : assert (u_dut.gen_sealed.meta_q[watch_tag] == (kind_q == READ_META));
        data_match_a : assert (u_dut.gen_sealed.data_q[watch_tag] == (kind_q == READ_DATA));
        detached_match_a : assert (watch_detached == detached_q);
        done_match_a : assert (watch_all_done == answered_q);
        error_detached_a : assert (!error_q || detached_q);
        down_expired_a : assert (!link_expired_q || watch_expired);
        expired_cause_a : assert (!watch_expired || link_expired_q || (ticks_q > timeout_ticks));
        swept_expired_a : assert (!swept_q || (watch_expired && (ticks_q > timeout_ticks)));
        owner_match_a : assert ((watch_owner.gen == gen_q) && (watch_owner.request == request_q));
        owner_sealed_a : assert (watch_owner.sealed == (kind_q != READ_PLAIN));
        owner_host_a : assert (!watch_owner.silent && (watch_owner.slot == '0));
        // The send time is written once the sub-request has left, or at an issue with the link
        // down. A link down that flushes a queued sub-request leaves no send time, and the tag
        // stops timing then.
        queued_match_a : assert (u_dut.tag_queued_q[watch_tag] == watch_queued_q);
        if (watch_timing) begin
          stamp_request_a : assert (watch_stamp.request == request_q);
          stamp_age_a : assert ((ticks_q == '1) || (watch_age == 16'(ticks_q)));
        end
        if (watch_queued_q) begin
          queued_ticks_a : assert ((ticks_q == '0) && (skips_q == '0) && (late_q == '0));
        end
        // A sub-request queued while the completer link is down was queued at the fall, which
        // detached it
        if (watch_queued_q && !completer_up_q) begin
          queued_detached_a : assert (detached_q);
        end
        not_committed_a : assert (!committed_q && !meta_in_q);
      end

      // Sweep distance to a timed-out tag in a fair run, counted from the timeout or from the
      // last visit that skipped the tag
      if (fair_q && watch_timing && (watch_age > 16'(timeout_ticks))) begin
        sweep_rank_a :
        assert (6'(late_q) + 6'({watch_tag - u_dut.u_sweep.sweep_tag_q, 1'b0}) <=
                6'd6 + 6'(other_end_q));
      end

      // Each skipped visit adds at most one pass to the age in a fair run, until the count of
      // skips saturates
      if (fair_q && occupied_q && watch_timing && (skips_q != '1)) begin
        if (watch_age <= 16'(timeout_ticks)) begin
          skips_after_timeout_a : assert ((skips_q == '0) && (late_q == '0));
        end else begin
          skips_age_a :
          assert (watch_age - 16'(timeout_ticks) - 16'd1 <=
                  16'(late_q) + 16'(SkipSlack) * 16'(skips_q));
        end
        ticks_age_a : assert (watch_age >= 16'(ticks_q));
      end
      if (occupied_q) begin
        sweep_running_a : assert (u_dut.u_sweep.read_valid_q);
      end

      // Rotation distance to a ready piece in a fair run
      if (fair_q && data_eligible[watch_tag]) begin
        if (prep_pending_q) begin
          ready_prep_a : assert (ready_age_q <= 4'(prep_age_q));
        end else begin
          ready_rank_a :
          assert (5'(ready_age_q) + 5'({watch_tag - u_dut.rr_q, 1'b0}) <= 5'd9 + 5'(select_closed_q));
        end
      end

      // Rest
      if ((watch_state == StateRest) || (watch_state == StateRestEnter)) begin
        rest_generation_a : assert (watch_gen == '1);
      end

      // Header lookup
      if (header_q && header_open_q) begin
        owner_read_a : assert (u_dut.owner_check == u_dut.u_owner.gen_exact.memory[header_tag_q]);
      end

      // Sweep read stage
      if (u_dut.u_sweep.read_valid_q && !u_dut.u_sweep.stale_q) begin
        sweep_read_a : assert (sweep_read == sweep_entry);
      end

      // Line commit owed
      if (write_owed_q && (u_dut.tag_state_q[owed_slot_q] == StateWait) &&
          (u_dut.tag_gen_q[owed_slot_q] == owed_gen_q)) begin
        owed_open_a : assert (!u_dut.tag_all_done_q[owed_slot_q]);
      end
      halves_none_a : assert (first_half_q == '0);

      // Engine reads
      // Every read is a host read here, so no tag holds the engine bit or waits for a joined
      // second half. The engine bit keeps a tag attached through a requester link down.
      host_only_a : assert (tag_internal_vector == '0);
      joined_none_a : assert (u_dut.tag_partner_q == '0);

      // Completion being received
      header_check_a : assert (u_dut.header_check_q == (header_q && header_open_q));
      if (u_dut.receiving_q) begin
        receiving_owed_a : assert (write_owed_q && (u_dut.receiving_tag_q == owed_slot_q));
      end
      kind_single_a : assert ((u_dut.gen_sealed.meta_q & u_dut.gen_sealed.data_q) == '0);

      // Releases
      pending_owed_a : assert (!release_pending[watch_tag] || release_owed_q);
      if (occupied_q && (watch_state == StateWait) && detached_q && (kind_q == READ_DATA)) begin
        detached_released_a : assert (release_pending[watch_tag] || !release_owed_q);
      end
      if (occupied_q && (watch_state == StateWait) && !detached_q) begin
        live_unreleased_a : assert (!release_pending[watch_tag]);
        data_owed_a : assert ((kind_q != READ_DATA) || release_owed_q);
      end

      // Prepared piece
      if (prep_pending_q && !prep_left_q && (u_dut.tag_state_q[prep_tag_q] == StateWait)) begin
        prep_done_a : assert (prep_done);
      end

      // Generation of the last tag that ended without its data
      if (stale_q && (stale_ticks_q < timeout_ticks)) begin
        stale_order_a :
        assert ((((watch_state == StateFree) || (watch_state == StateWait)) &&
                 (watch_gen > stale_gen_q)) ||
                (watch_state == StateRestEnter) ||
                ((watch_state == StateRest) && (watch_age <= 16'(stale_ticks_q))));
      end
    end
  end

`ifdef READ_OPEN
  // Open reads of attached tags
  // Under the request table's flag rules, the attached issues of the read
  // tracker and the rule that a read's last piece is chosen only when no
  // other tag of it waits attached, the read of every waiting tag that is not
  // detached is active and not ended.
  logic [FormalTags-1:0] active_prev_q;
  logic [FormalTags-1:0] ended_prev_q;
  logic [FormalTags-1:0] close_by_q;
  logic [FormalTags-1:0] end_by_q;
  logic [FormalTags-1:0] end_due_q;
  logic                  requester_down_q;
  logic [FormalTags-1:0] attached_vector;
  logic [FormalTags-1:0] last_other_vector;

  always_comb begin
    for (int t = 0; t < FormalTags; t++) begin
      attached_vector[t] = tag_wait_vector[t] && !u_dut.tag_detached_q[t];
      last_other_vector[t] = attached_vector[t] && (tag_t'(t) != select_tag) &&
          (u_dut.tag_request_q[t] == select_request);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_prev_q    <= '0;
      ended_prev_q     <= '0;
      close_by_q       <= '0;
      end_by_q         <= '0;
      end_due_q        <= '0;
      requester_down_q <= 1'b0;
    end else begin
      requester_down_q <= requester_down;
      active_prev_q <= request_active_q;
      ended_prev_q <= request_ended_q;
      for (int r = 0; r < FormalTags; r++) begin
        close_by_q[r] <= requester_down || request_ended_q[r] ||
            (select_request_done && (select_request == tag_t'(r)));
        end_by_q[r] <= (end_valid && (end_request == tag_t'(r))) || completer_down;
        end_due_q[r] <= request_active_q[r] && !request_ended_q[r] &&
            ((end_valid && (end_request == tag_t'(r))) || completer_down) &&
            !(select_request_done && (select_request == tag_t'(r)));
      end
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (request_active_q == '0);
      assume (request_ended_q == '0);
    end
    if (sample) begin
      for (int r = 0; r < FormalTags; r++) begin
        // An entry closes only by its last piece, a status completion after its end or a
        // requester link down, its end flag rises only by an end or a completer link down, and
        // it falls only when the entry is taken again after it closed
        assume (!(!request_active_q[r] && active_prev_q[r] && !close_by_q[r]));
        assume (!(request_ended_q[r] && !ended_prev_q[r] && !end_by_q[r]));
        assume (!(!request_ended_q[r] && ended_prev_q[r] && active_prev_q[r]));
        // An end or a completer link down ends an open read unless its last piece is chosen in
        // that cycle
        assume (!end_due_q[r] || request_ended_q[r] || !request_active_q[r]);
      end

      // A requester link down closes every read
      if (requester_down_q) begin
        assume (request_active_q == '0);
      end

      // An attached sub-request belongs to an open read, and it is issued detached in a cycle
      // with a link down or an end of its read
      if (issue && !issue_fields.detached) begin
        assume (request_active_q[issue_fields.request[TagW-1:0]] &&
                !request_ended_q[issue_fields.request[TagW-1:0]]);
        assume (!requester_down && !completer_down &&
                !(end_valid && (end_request == issue_fields.request[TagW-1:0])));
      end

      // An error completion on an attached tag of an open read ends that read in its cycle
      if (cpl_accept_error && !u_dut.tag_detached_q[cpl_tag] &&
          request_active_q[u_dut.tag_request_q[cpl_tag]] &&
          !request_ended_q[u_dut.tag_request_q[cpl_tag]]) begin
        assume (other_end_valid && (other_end_request == u_dut.tag_request_q[cpl_tag]));
      end

      // The last piece of a read is chosen only when no other tag of it waits attached, and no
      // sub-request of it is issued in that cycle
      if (select_request_done) begin
        assume (last_other_vector == '0);
        assume (!issue || (issue_fields.request[TagW-1:0] != select_request));
      end

      // The read of the watched tag is open while the tag waits attached, so a piece that the
      // tag table chooses belongs to an open read, and a data tag always sends its release
      if (occupied_q && tag_wait_vector[watch_tag] && !detached_q) begin
        attached_read_open_a : assert (request_active_q[request_q] && !request_ended_q[request_q]);
      end
      if (prep_pending_q) begin
        prep_kept_a : assert (!prep_left_q);
        if (attached_vector[prep_tag_q]) begin
          prep_request_a : assert (prep_request_q == u_dut.tag_request_q[prep_tag_q]);
          prep_data_a : assert (u_dut.gen_sealed.data_q[prep_tag_q]);
        end else begin
          prep_closed_a : assert (!prep_open);
        end
      end
      if (watch_commit && !prep_commit) begin
        commit_open_a :
        assert (request_active_q[select_request] && !request_ended_q[select_request]);
      end
      if (ended && (kind_q == READ_DATA)) begin
        release_armed_a : assert (release_pending[watch_tag] || !release_owed_q);
      end
    end
  end
  for (genvar t = 0; t < FormalTags; t++) begin : gen_read_open
    stamp_entry_t stamp_entry;

    assign stamp_entry = u_dut.u_sweep.u_stamp.gen_exact.memory[t];

    always_comb begin
      if (sample && u_dut.tag_timing_vector[t] && !u_dut.tag_queued_q[t]) begin
        every_stamp_request_a : assert (stamp_entry.request == u_dut.tag_request_q[t]);
      end
    end

    always_comb begin
      if (sample && attached_vector[t]) begin
        every_read_open_a :
        assert (request_active_q[u_dut.tag_request_q[t]] &&
                !request_ended_q[u_dut.tag_request_q[t]]);
        every_queued_up_a : assert (!u_dut.tag_queued_q[t] || completer_up_q);
      end
    end
  end
`endif

  // Events that the bounded search must reach
  always_comb begin
    if (sample) begin
      end_commit_c : cover (ended && committed_q);
      end_meta_c : cover (ended && meta_in_q);
      end_error_c : cover (ended && error_q);
      end_link_down_c : cover (ended && link_expired_q);
      end_held_answer_c : cover (ended && held_sent_q && !release_expired_q);
      end_held_timeout_c : cover (ended && held_sent_q && !answered_q && (ticks_q > timeout_ticks));
      end_held_flush_c : cover (ended && held_q && !held_sent_q && link_expired_q);
      end_timeout_c : cover (ended && swept_q);
      end_detached_c : cover (ended && detached_q && data_in_q && !committed_q);
      sweep_fire_c : cover (watch_swept && sweep_fire);
      sweep_held_c : cover (watch_swept && !sweep_fire);
      stale_issue_c : cover (watch_issue && stale_q);
      fair_timeout_c : cover (fair_q && ended && swept_q);
      detached_release_c : cover (release_due_q && answered_q && !error_q);
      fair_chosen_c : cover (fair_q && watch_commit && select_data && (ready_age_q >= 4'd2));
      sweep_skip_c : cover (watch_skipped);
      fair_skip_timeout_c : cover (fair_q && ended && swept_q && (skips_q != '0));
    end
  end

endmodule
