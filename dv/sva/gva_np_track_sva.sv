// Read tracker checks

module gva_np_track_sva
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same names as the package sizes, so that the formal build can shrink them
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    /* verilator lint_on VARHIDDEN */
    parameter logic [15:0] TIMEOUT_MIN_US = 16'd50,
    parameter bit SEALED_READS = 1'b0,
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam type tag_t = logic [INDEX_W-1:0]
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           rxp_npt_valid,
    input gva_desc_t                      rxp_npt_desc,
    input logic                           npt_rxp_ready,
    input logic                           npt_txo_valid,
    input gva_desc_t                      npt_txo_desc,
    input logic                           txo_npt_ready,
    input logic                           rxp_cpl_valid,
    input gva_beat_t                      rxp_cpl_beat,
    input gva_cpl_desc_t                  rxp_cpl_desc,
    input logic                           cpl_rxp_ready,
    input logic                           npt_cpb_job_valid,
    input gva_read_job_t                  npt_cpb_job,
    input logic                           cpb_npt_job_ready,
    input logic                           npt_cpb_discard,
    input logic                           write_valid_q,
    input logic                           write_hold,
    input gva_line_write_t                write_q,
    input logic            [NUM_TAGS-1:0] tag_free_vector,
    input logic            [NUM_TAGS-1:0] tag_wait_vector,
    input logic                           issue,
    input tag_t                           issue_tag,
    input logic                           select_data,
    input logic                           commit,
    input logic                           commit_final,
    input logic                           prep_pick,
    input logic                           prep_pending_q,
    input logic                           select_final,
    input logic                           select_request_done,
    input tag_t                           select_tag,
    input tag_t                           select_request,
    input logic                           select_end,
    input tag_t                           select_end_request,
    input logic            [NUM_TAGS-1:0] request_active_q,
    input logic            [NUM_TAGS-1:0] request_ended_q,
    input logic            [NUM_TAGS-1:0] request_end_pending_q,
    input logic                           requester_down,
    input logic                           take_keep,
    input logic                           copy_npt_valid,
    input logic                           npt_copy_ready,
    input logic                           copy_cpb_ready,
    input logic                           head_engine,
    input logic                           split_valid,
    input logic                           engine_two,
    input logic            [NUM_TAGS-1:0] request_internal_q,
    input logic            [NUM_TAGS-1:0] tag_internal_vector,
    input logic                           silent_done,
    input logic                           intake_read,
    input logic                           intake_write_valid,
    input logic                           tag_done_all          [NUM_TAGS],
    input tag_t                           split_request_index,
    input tag_t                           free_request,
    input logic                           link_write,
    input tag_t                           link_from,
    input tag_t                           link_to,
    input logic                           tag_linked_q          [NUM_TAGS],
    input logic                           tag_head_q            [NUM_TAGS],
    // Sealed reads
    input logic                           walk_sub,
    input logic                           walk_drop,
    input read_kind_e                     walk_kind,
    input logic                           reissue,
    input logic                           select_sealed,
    input logic                           npt_rd_record_valid,
    input gva_rd_record_t                 npt_rd_record,
    input logic                           rd_npt_record_ready,
    input logic                           sea_npt_verify_waiting,
    input logic                           npt_rd_line_valid,
    input gva_rd_line_t                   npt_rd_line,
    input logic                           rd_npt_line_ready,
    input logic                           rd_npt_result_valid,
    input gva_rd_result_t                 rd_npt_result,
    input logic                           npt_rd_result_ready,
    input logic                           npt_rd_release_valid,
    input tag_index_t                     npt_rd_release_tag,
    input logic            [NUM_TAGS-1:0] rd_npt_busy,
    input logic                           cpb_npt_write_stall,
    input logic                           end_valid,
    input tag_t                           end_request,
    input logic                           end_from_result,
    input tag_t                           result_request,
    input logic            [NUM_TAGS-1:0] releasing,
    input logic                           tag_detached_q        [NUM_TAGS],
    input logic                           meta_arrive,
    input logic                           write_commit,
    input tag_t                           write_slot,
    input logic            [  PAGE_W-1:0] take_byte_start,
    input logic                           sent_valid_q,
    input tag_t                           sent_request_q,
    // Sub-requests toward TX (with the TX report below)
    input logic                           sub_issue,
    input gva_tag_issue_t                 issue_fields,
    // Timeout sweep
    input logic                           svc_npt_tick_us,
    input logic            [        15:0] svc_npt_timeout_us,
    input logic                           completer_down,
    input gva_link_status_t               completer_status,
    input logic                           txo_npt_sent_valid,
    input logic            [         7:0] txo_npt_sent_tag,
    input logic                           txo_npt_held_valid,
    input logic            [         7:0] txo_npt_held_tag,
    input logic                           completer_up_q,
    input logic            [NUM_TAGS-1:0] tag_timing_vector,
    input logic                           stamp_write,
    input tag_t                           stamp_tag,
    input logic                           sweep_read_valid,
    input tag_t                           sweep_read_tag,
    input tag_t                           sweep_tag,
    input logic                           sweep_timeout,
    input logic                           sweep_blocked,
    input logic                           sweep_rest_start,
    input logic                           sweep_rest_end,
    input tag_t                           sweep_request,
    // Register-file reads of the tag table
    input tag_t                           issue_request,
    input tag_gen_t                       issue_gen,
    input logic                           cpl_accept_data,
    input logic                           cpl_accept_error,
    input tag_t                           cpl_tag,
    input tag_t                           cpl_request,
    input tag_gen_t                       cpl_gen,
    input logic                           link_follow_q,
    input tag_t                           link_next,
    // Sources of an end, as the walker matches them
    input logic                           cpl_seal_poison,
    input logic                           result_live,
    input logic                           sweep_end,
    input logic                           end_from_issue
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handshakes hold until taken
  a_request_stable :
  assert property (rxp_npt_valid && !npt_rxp_ready |=> rxp_npt_valid && $stable(rxp_npt_desc));
  a_sub_request_stable :
  assert property (npt_txo_valid && !txo_npt_ready |=> npt_txo_valid && $stable(npt_txo_desc));
  a_completion_in_stable :
  assert property (rxp_cpl_valid && !cpl_rxp_ready |=> rxp_cpl_valid && $stable(
      rxp_cpl_beat
  ) && $stable(
      rxp_cpl_desc
  ));
  // A waiting job holds, except that a prepared job loses its hold at its pass, and is
  // withdrawn when its read ends
  gva_read_job_t job_fixed;

  always_comb begin
    job_fixed      = npt_cpb_job;
    job_fixed.held = 1'b0;
  end

  a_job_stable :
  assert property (npt_cpb_job_valid && !cpb_npt_job_ready |=> (npt_cpb_job_valid && $stable(
      job_fixed
  )) || ($past(
      npt_cpb_job.held
  ) && npt_cpb_discard));
  a_job_hold_once :
  assert property (npt_cpb_job_valid && !cpb_npt_job_ready && !npt_cpb_job.held |=>
                   !npt_cpb_job_valid || !npt_cpb_job.held);
  a_write_held :
  assert property (write_valid_q && write_hold |=> write_valid_q && $stable(write_q));

  // A tag is taken only when free, and only once at a time
  a_issue_free_tag :
  assert property (issue |-> tag_free_vector[issue_tag]);
  // A tag leaves WAIT only with its final piece, when it gets no more data, or, for a metadata
  // tag or the second half of a joined engine read, with its last line
  for (genvar t = 0; t < NUM_TAGS; t++) begin : gen_leave
    a_wait_leaves :
    assert property ($fell(
        tag_wait_vector[t]
    ) |-> $past(
        (commit_final && (32'(select_tag) == t)) || releasing[t] ||
        (meta_arrive && write_commit && (32'(write_slot) == t)) ||
        (silent_done && (32'(write_slot) == t))
    ));
  end

  // A chain never points back to the tag it leaves
  a_chain_no_loop :
  assert property (link_write |-> link_from != link_to);

  for (genvar t = 0; t < NUM_TAGS; t++) begin : gen_tag
    a_head_in_use :
    assert property (tag_head_q[t] |-> tag_wait_vector[t]);
    a_wait_only_by_issue :
    assert property (tag_wait_vector[t] && !$past(
        tag_wait_vector[t]
    ) |-> $past(
        issue && (32'(issue_tag) == t)
    ));
  end

  // A piece leaves only from a tag in use, and the slot is freed once
  a_select_waiting :
  assert property (select_data |-> tag_wait_vector[select_tag]);
  // The pieces of a read leave in address order without gaps, from the first requested byte
  logic [PAGE_W-1:0] expect_start_q[NUM_TAGS];

  // The last piece of a read is recorded in the cycle in which its entry may be taken again
  always_ff @(posedge clk) begin
    if (sent_valid_q) begin
      expect_start_q[sent_request_q] <= npt_cpb_job.stop[PAGE_W-1:0];
    end
    if (take_keep) begin
      expect_start_q[free_request] <= take_byte_start;
    end
  end

  a_pieces_in_order :
  assert property (sent_valid_q |-> npt_cpb_job.start == expect_start_q[sent_request_q])
  else
    $error(
        "read %0d piece at %0h, expected %0h",
        sent_request_q,
        npt_cpb_job.start,
        expect_start_q[sent_request_q]
    );
  a_select_final_frees :
  assert property (commit && select_final |=> !tag_wait_vector[$past(select_tag)]);

  // A prepared piece is alone: nothing else is chosen until its pass commits it or its read
  // ends
  a_prep_alone :
  assert property (prep_pending_q |-> !select_data && !select_end && !prep_pick);
  a_prep_sealed :
  assert property (prep_pick |-> select_sealed && tag_wait_vector[select_tag]);

  // Exactly one final completion per original request
  a_take_free_entry :
  assert property (take_keep |-> !request_active_q[free_request]);
  a_data_open_request :
  assert property (select_data || commit |-> request_active_q[select_request] &&
                   !request_ended_q[select_request]);
  a_end_once :
  assert property (select_end |-> request_active_q[select_end_request] &&
                   request_ended_q[select_end_request] &&
                   request_end_pending_q[select_end_request]);
  a_pending_means_ended :
  assert property ((request_end_pending_q & ~request_ended_q) == '0);

  for (genvar r = 0; r < NUM_TAGS; r++) begin : gen_request
    a_request_closes_once :
    assert property ($fell(
        request_active_q[r]
    ) |-> $past(
        (requester_down && !request_internal_q[r]) ||
                           (select_end && (32'(select_end_request) == r)) ||
                           (select_request_done && (32'(select_request) == r))
    ));
    a_end_raised_once :
    assert property ($rose(request_end_pending_q[r]) |-> !$past(request_ended_q[r]));

    // A read whose last piece has been chosen gets no status completion after it
    a_no_end_after_data :
    assert property (select_request_done && (32'(select_request) == r) |=>
                     !request_end_pending_q[r]);
  end

  // Sealed reads: a record start goes with exactly one data read on its tag, issued in the
  // cycle of the start or later, or with a drop when its read has ended, and no other record
  // starts before it
  logic record_fire;
  logic data_issue;
  logic started_q;
  tag_t started_tag_q;
  logic [NUM_TAGS-1:0] passed_q;

  assign record_fire = npt_rd_record_valid && rd_npt_record_ready;
  assign data_issue  = issue && walk_sub && (walk_kind == READ_DATA);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      started_tag_q <= '0;
    end else if (record_fire && !data_issue) begin
      started_q     <= 1'b1;
      started_tag_q <= npt_rd_record.tag;
    end else if (data_issue || walk_drop) begin
      started_q <= 1'b0;
    end
  end

  a_record_once :
  assert property (record_fire |-> !started_q);
  a_drop_started :
  assert property (walk_drop |-> started_q && !data_issue);

  // While inbound records wait for verify, a record start is picked no sooner than the verify
  // share after the previous one
  localparam int unsigned ShareCycles = verify_share_cycles(RECORD_BYTES);

  logic [$clog2(ShareCycles+2)-1:0] since_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q <= '1;
    end else if (record_fire) begin
      since_start_q <= 1;
    end else if (since_start_q != '1) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  a_verify_share :
  assert property ($rose(
      npt_rd_record_valid
  ) && $past(
      sea_npt_verify_waiting
  ) |-> since_start_q >= ShareCycles);
  c_verify_share :
  cover property (record_fire && sea_npt_verify_waiting);
  a_data_has_record :
  assert property (data_issue |-> (record_fire && (issue_tag == npt_rd_record.tag)) ||
                   (started_q && (issue_tag == started_tag_q)));
  a_record_stable :
  assert property (npt_rd_record_valid && !rd_npt_record_ready |=> npt_rd_record_valid && $stable(
      npt_rd_record
  ));
  a_record_free_tag :
  assert property (npt_rd_record_valid |-> tag_free_vector[npt_rd_record.tag]);

  // No sub-request opens a tag that the verifier still holds, except the data read of a record
  // that it has just taken
  a_issue_not_busy :
  assert property (issue && !(data_issue && started_q) |-> !rd_npt_busy[issue_tag]);
  a_reissue_waiting :
  assert property (reissue |-> tag_wait_vector[issue_tag] && !issue);

  // A shown line is written in the same cycle, and a held line stays
  a_line_written :
  assert property (npt_rd_line_valid |-> !cpb_npt_write_stall);
  a_line_held :
  assert property (npt_rd_line_valid && !rd_npt_line_ready |=> !npt_rd_line_valid || $stable(
      npt_rd_line
  ));
  // A line is shown with the kind of the sub-request that its tag was issued for
  read_kind_e issued_kind_q[NUM_TAGS];

  always_ff @(posedge clk) begin
    if (issue) begin
      issued_kind_q[issue_tag] <= walk_sub ? walk_kind : READ_PLAIN;
    end
  end

  a_line_kind :
  assert property (npt_rd_line_valid |-> (npt_rd_line.kind != READ_PLAIN) &&
                   (npt_rd_line.kind == issued_kind_q[npt_rd_line.tag]));

  // A verifier fail takes the end port
  // A verifier fail is taken only when it can end its own read in the same cycle
  a_fail_ends :
  assert property (end_from_result |-> end_valid && (end_request == result_request));
  // Every fail that is taken ends a read, so the verifier counts one failure per read
  a_fail_taken_ends :
  assert property (rd_npt_result_valid && npt_rd_result_ready && !rd_npt_result.pass |->
                   end_from_result);

  // A sealed piece leaves only after a pass for its tag since the tag was issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      if (rd_npt_result_valid && npt_rd_result_ready && rd_npt_result.pass) begin
        passed_q[rd_npt_result.tag] <= 1'b1;
      end
      if (issue) begin
        passed_q[issue_tag] <= 1'b0;
      end
    end
  end

  a_sealed_after_pass :
  assert property (commit && select_sealed |-> passed_q[select_tag] ||
                   (rd_npt_result_valid && npt_rd_result_ready && rd_npt_result.pass &&
                    (rd_npt_result.tag == select_tag)));

  // Exactly one release follows each record start, for a tag that no read uses any more
  logic [NUM_TAGS-1:0] release_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_owed_q <= '0;
    end else begin
      if (npt_rd_release_valid) begin
        release_owed_q[npt_rd_release_tag] <= 1'b0;
      end
      if (record_fire) begin
        release_owed_q[npt_rd_record.tag] <= 1'b1;
      end
    end
  end

  a_release_owed :
  assert property (npt_rd_release_valid |-> release_owed_q[npt_rd_release_tag]);
  a_start_not_owed :
  assert property (record_fire |-> !release_owed_q[npt_rd_record.tag]);
  a_release_unused :
  assert property (npt_rd_release_valid |-> !tag_wait_vector[npt_rd_release_tag] ||
                   tag_detached_q[npt_rd_release_tag]);

  // Timeout sweep: ticks since each sub-request left TX, or was issued while the completer link
  // was down, or since its tag started to rest, and cycles that a tag whose sub-request has left
  // has been waiting for data past its timeout. A completer link down flushes TX from the next
  // cycle on, except the read header that TX holds, which leaves by its report.
  localparam logic [15:0] TimeoutMaxUs = 16'd50000;
  localparam int unsigned LateCycles = 4 * NUM_TAGS;

  logic        [15:0] timeout_clamped;
  logic        [31:0] ticks_q         [NUM_TAGS];
  int unsigned        late_q          [NUM_TAGS];
  tag_t               owner_q         [NUM_TAGS];
  tag_gen_t           owner_gen_q     [NUM_TAGS];
  tag_t               link_q          [NUM_TAGS];
  logic               stale_q;
  tag_t               select_tag_q;
  logic               accepted_q      [NUM_TAGS];
  logic               queued_q        [NUM_TAGS];
  logic               left            [NUM_TAGS];
  logic               flushed         [NUM_TAGS];

  // A sub-request leaves by the report of its tag and generation, and one issued while the
  // completer link is down is dropped by TX at once
  for (genvar t = 0; t < NUM_TAGS; t++) begin : gen_left
    assign left[t] = (txo_npt_sent_valid && (32'(txo_npt_sent_tag[INDEX_W-1:0]) == t) &&
                      (txo_npt_sent_tag[7:INDEX_W] == (8 - INDEX_W)'(owner_gen_q[t])) &&
                      tag_wait_vector[t] && queued_q[t]) ||
        ((issue || reissue) && (32'(issue_tag) == t) && !completer_status.link_up);
    assign flushed[t] = queued_q[t] && !completer_up_q &&
        !(txo_npt_held_valid && (32'(txo_npt_held_tag[INDEX_W-1:0]) == t) &&
          (txo_npt_held_tag[7:INDEX_W] == (8 - INDEX_W)'(owner_gen_q[t])));
  end

  always_comb begin
    if (svc_npt_timeout_us < TIMEOUT_MIN_US) begin
      timeout_clamped = TIMEOUT_MIN_US;
    end else if (svc_npt_timeout_us > TimeoutMaxUs) begin
      timeout_clamped = TimeoutMaxUs;
    end else begin
      timeout_clamped = svc_npt_timeout_us;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        ticks_q[t] <= '0;
        late_q[t]  <= 0;
      end
      stale_q <= 1'b0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        accepted_q[t] <= 1'b0;
        queued_q[t]   <= 1'b0;
      end
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if ((issue || reissue) && (32'(issue_tag) == t)) begin
          queued_q[t] <= completer_status.link_up;
        end else if (left[t] || flushed[t]) begin
          queued_q[t] <= 1'b0;
        end
        if (left[t]) begin
          ticks_q[t] <= '0;
        end else if (sweep_rest_start && (32'(sweep_tag) == t)) begin
          ticks_q[t] <= '0;
        end else if (svc_npt_tick_us && (ticks_q[t] != '1)) begin
          ticks_q[t] <= ticks_q[t] + 1'b1;
        end
        if (tag_timing_vector[t] && !queued_q[t] && (ticks_q[t] > 32'(timeout_clamped))) begin
          late_q[t] <= late_q[t] + 1;
        end else begin
          late_q[t] <= 0;
        end
      end
      stale_q <= stamp_write && (stamp_tag == sweep_read_tag);

      // Accepted data completions whose last line is not yet written
      if (write_commit) begin
        accepted_q[write_slot] <= 1'b0;
      end
      if (cpl_accept_data) begin
        accepted_q[cpl_tag] <= 1'b1;
      end
    end
  end

  // Owner, generation and chained tag of each tag as written, to check the register-file reads
  always_ff @(posedge clk) begin
    if (issue) begin
      owner_q[issue_tag]     <= issue_request;
      owner_gen_q[issue_tag] <= issue_gen;
    end
    if (link_write) begin
      link_q[link_from] <= link_to;
    end
    select_tag_q <= select_tag;
  end

  // The sweep reads the tag after the one it visits, or the same tag again while the end port
  // is taken
  a_sweep_visits_read :
  assert property (sweep_read_valid |=> sweep_tag == $past(sweep_read_tag));
  a_sweep_steps :
  assert property (!sweep_blocked |-> (32'(sweep_read_tag) == ((32'(sweep_tag) + 1) % NUM_TAGS)));
  a_sweep_repeats :
  assert property (sweep_blocked |-> sweep_read_tag == sweep_tag);

  // A visit acts only on a tag still timing or resting in its flops, whose entry was not
  // written in the cycle of the read, and never in the cycle of a link down
  a_sweep_timing :
  assert property (sweep_timeout |-> tag_timing_vector[sweep_tag]);
  a_sweep_not_stale :
  assert property (stale_q |-> !sweep_timeout && !sweep_rest_start && !sweep_rest_end);
  a_sweep_not_flushed :
  assert property (requester_down || completer_down |-> !sweep_timeout && !sweep_rest_end);

  // A completion accepted before the sweep's visit is written before its tag can expire, so
  // that its data is never dropped without a count
  a_sweep_spares_received :
  assert property (sweep_timeout |-> !accepted_q[sweep_tag] &&
                   !(cpl_accept_data && (cpl_tag == sweep_tag)))
  else $error("tag %0d expired with an accepted completion not yet written", sweep_tag);

  // A tag times out only after its sub-request has left, and a timeout or the end of a rest
  // comes only after more than the timeout in ticks
  a_sweep_after_left :
  assert property (sweep_timeout |-> !queued_q[sweep_tag])
  else $error("tag %0d timed out before its sub-request left TX", sweep_tag);
  a_sweep_after_timeout :
  assert property (sweep_timeout |-> ticks_q[sweep_tag] > 32'(timeout_clamped))
  else $error("tag %0d timed out after %0d ticks", sweep_tag, ticks_q[sweep_tag]);
  a_rest_after_timeout :
  assert property (sweep_rest_end |-> ticks_q[sweep_tag] > 32'(timeout_clamped))
  else $error("tag %0d rested %0d ticks", sweep_tag, ticks_q[sweep_tag]);

  // A tag waiting for data past its timeout is visited and expired within a few passes
  for (genvar t = 0; t < NUM_TAGS; t++) begin : gen_late
    a_timeout_in_time :
    assert property (late_q[t] <= LateCycles)
    else $error("tag %0d still waits %0d cycles after its timeout", t, late_q[t]);
  end

  // Register-file reads: the owner of a timed-out tag, the owner and generation checked with a
  // completion header, and the next tag of a chain are those written for the tag
  a_sweep_owner :
  assert property (sweep_timeout |-> sweep_request == owner_q[sweep_tag]);
  a_header_owner :
  assert property (cpl_accept_data || cpl_accept_error |-> (cpl_request == owner_q[cpl_tag]) &&
                   (cpl_gen == owner_gen_q[cpl_tag]));
  a_link_read :
  assert property (link_follow_q |-> link_next == link_q[select_tag_q]);

  // Copy engine reads. While a host read waits at the intake, an engine read is admitted only
  // if the engine then holds at most the cap, and only with a free tag for every sub-request,
  // so the next tag that frees goes to the waiting host read.
  localparam int unsigned ENGINE_TAG_CAP = NUM_TAGS - NUM_TAGS / 4;
  int unsigned engine_tags;
  int unsigned free_tags;

  always_comb begin
    engine_tags = 0;
    free_tags   = 0;
    for (int i = 0; i < NUM_TAGS; i++) begin
      engine_tags += int'(tag_wait_vector[i] && tag_internal_vector[i]);
      free_tags += int'(tag_free_vector[i]);
    end
  end

  a_engine_cap :
  assert property (take_keep && head_engine && rxp_npt_valid |->
                   engine_tags + (engine_two ? 2 : 1) <= ENGINE_TAG_CAP);
  a_engine_tags_free :
  assert property (take_keep && head_engine |-> free_tags >= (engine_two ? 2 : 1));
  a_engine_port_ready :
  assert property (npt_copy_ready |-> copy_npt_valid && head_engine);
  a_host_port_ready :
  assert property (npt_rxp_ready |-> rxp_npt_valid && !head_engine);
  a_engine_never_dropped :
  assert property (head_engine && split_valid |-> request_internal_q[split_request_index]);

  // An engine piece leaves only while the copy engine can take a header, and a plain engine
  // read only once every line of its read is in
  a_engine_piece_ready :
  assert property (commit && tag_internal_vector[select_tag] |-> copy_cpb_ready || prep_pending_q);
  a_engine_whole_read :
  assert property (select_data && tag_internal_vector[select_tag] && !SEALED_READS |->
                   tag_done_all[select_tag] && select_request_done);
  // Every line is written after the check of its own header and before the next check, which
  // the joined second half of an engine read relies on for its slot
  logic header_taken_q;
  logic checked_q;
  tag_t checked_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_taken_q <= 1'b0;
      checked_q      <= 1'b0;
      checked_tag_q  <= '0;
    end else begin
      header_taken_q <= intake_read;
      if (header_taken_q) begin
        checked_q     <= 1'b1;
        checked_tag_q <= cpl_tag;
      end
    end
  end

  a_write_owner_held :
  assert property (intake_write_valid |-> checked_q && (checked_tag_q == write_slot));

  a_engine_end_ready :
  assert property (select_end && request_internal_q[select_end_request] |-> copy_cpb_ready);

  // A line offer to the verifier holds until it is taken, and the release of its tag waits
  // behind it
  a_line_offer_hold :
  assert property (npt_rd_line_valid && !rd_npt_line_ready |=>
                   npt_rd_line_valid && $stable(npt_rd_line));
  a_release_behind_line :
  assert property (npt_rd_release_valid && npt_rd_line_valid |->
                   npt_rd_line.tag != npt_rd_release_tag);

  // Host reads between issue and TX, counted apart from the design: every request that
  // leaves was issued. A walker step is never issued in a cycle with an end or a link fall of
  // its read, so no host read of a sealed read is issued once the read has ended. The read
  // header that TX held across a link down was counted before the fall, so its report is not.
  logic [6:0] unsent_q;
  logic       unsent_under;
  logic       held_out_q;
  logic [7:0] held_out_tag_q;
  logic       held_report;

  assign held_report = txo_npt_sent_valid && held_out_q && (txo_npt_sent_tag == held_out_tag_q);
  assign unsent_under = txo_npt_sent_valid && !held_report && (unsent_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsent_q <= '0;
    end else if (!completer_status.link_up) begin
      unsent_q <= '0;
    end else begin
      unsent_q <= unsent_q + 7'(sub_issue) -
          7'(txo_npt_sent_valid && !held_report && !unsent_under);
    end
  end

  // Held read header, from the cycle after a fall until its report, or until TX takes it while
  // the link is down
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_out_q     <= 1'b0;
      held_out_tag_q <= '0;
    end else if (txo_npt_held_valid) begin
      held_out_q     <= 1'b1;
      held_out_tag_q <= txo_npt_held_tag;
    end else if (held_report || !completer_up_q) begin
      held_out_q <= 1'b0;
    end
  end

  a_sent_was_issued :
  assert property (completer_status.link_up && $past(completer_status.link_up) |->
                   !unsent_under);
  a_walk_issue_attached :
  assert property (SEALED_READS && sub_issue && walk_sub |-> !issue_fields.detached);

  // Every end has a source that the walker matches on its own, or comes from a link down at
  // issue, while which the walker issues nothing of a sealed read
  a_end_source :
  assert property (end_valid |->
                   ((cpl_accept_error || cpl_seal_poison) && (cpl_request == end_request)) ||
                   (rd_npt_result_valid && !rd_npt_result.pass && result_live &&
                    (result_request == end_request)) ||
                   (sweep_end && (sweep_request == end_request)) || end_from_issue);

endmodule

bind gva_np_track gva_np_track_sva #(
    .NUM_TAGS      (NUM_TAGS),
    .RECORD_BYTES  (RECORD_BYTES),
    .TIMEOUT_MIN_US(TIMEOUT_MIN_US),
    .SEALED_READS  (SEALED_READS)
) u_np_track_sva (
    .*,
    .tag_done_all       (u_tags.tag_all_done_q),
    .silent_done        (u_tags.silent_done),
    .split_request_index(split_request),
    .write_valid_q      (npt_cpb_write_valid),
    .walk_sub           (issue_kind != gva_read_pkg::READ_PLAIN),
    .walk_kind          (issue_kind),
    .write_hold         (npt_cpb_write_valid && cpb_npt_write_stall),
    .write_q            (npt_cpb_write),
    .link_write         (u_tags.link_write),
    .link_from          (u_tags.chain_prev_tag),
    .link_to            (u_tags.issue_tag),
    .tag_linked_q       (u_tags.tag_linked_q),
    .tag_head_q         (u_tags.tag_head_q),
    .releasing          (u_tags.releasing),
    .tag_detached_q     (u_tags.tag_detached_q),
    .meta_arrive        (u_tags.meta_arrive),
    .tag_timing_vector  (u_tags.tag_timing_vector),
    .stamp_write        (u_tags.u_sweep.stamp_write),
    .stamp_tag          (u_tags.u_sweep.stamp_tag),
    .sweep_read_valid   (u_tags.u_sweep.read_valid_q),
    .sweep_read_tag     (u_tags.u_sweep.read_tag),
    .sweep_tag          (u_tags.sweep_tag),
    .sweep_timeout      (u_tags.sweep_timeout),
    .sweep_blocked      (u_tags.sweep_blocked),
    .sweep_rest_start   (u_tags.sweep_rest_start),
    .sweep_rest_end     (u_tags.sweep_rest_end),
    .link_follow_q      (u_tags.link_follow_q),
    .link_next          (u_tags.link_next),
    .issue_request      (u_issue.issue_request)
);
