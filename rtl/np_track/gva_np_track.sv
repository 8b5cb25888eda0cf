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
    // Requests of the copy engine
    input  logic                                 copy_npt_valid,
    input  gva_desc_t                            copy_npt_desc,
    output logic                                 npt_copy_ready,
    // The copy engine can take a completion header
    input  logic                                 copy_cpb_ready,
    // Sub-requests to the completer side
    output logic                                 npt_txo_valid,
    output gva_desc_t                            npt_txo_desc,
    input  logic                                 txo_npt_ready,
    // Sub-request whose header has left the completer side's TX
    input  logic                                 txo_npt_sent_valid,
    input  logic             [              7:0] txo_npt_sent_tag,
    // Read header that the completer side's TX still offers while its link is down
    input  logic                                 txo_npt_held_valid,
    input  logic             [              7:0] txo_npt_held_tag,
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

  // Original-request table state
  logic        [NUM_TAGS-1:0] request_active_q;
  logic        [NUM_TAGS-1:0] request_ended_q;
  logic        [NUM_TAGS-1:0] request_open;
  logic        [NUM_TAGS-1:0] request_end_pending_q;
  cpl_status_e                end_job_status;
  logic        [  PAGE_W-1:0] end_job_start;
  pnum_t                      data_job_stamp;

  logic                       ready_q;
  logic                       requester_up_q;
  logic                       completer_up_q;
  logic                       requester_down;
  logic                       completer_down;

  // Host and engine requests at the intake
  localparam int unsigned ENGINE_TAG_CAP = NUM_TAGS - NUM_TAGS / 4;
  localparam int unsigned TAG_COUNT_W = $clog2(NUM_TAGS + 1);
  logic                                head_valid;
  gva_desc_t                           head_desc;
  logic                                head_engine;
  logic                                split_engine_q;
  logic                                turn_engine_q;
  logic                                engine_fits;
  logic                                engine_two;
  logic                                engine_pick;
  logic                                free_two;
  logic            [  TAG_COUNT_W-1:0] engine_tags;
  logic            [     NUM_TAGS-1:0] request_internal_q;
  logic            [     NUM_TAGS-1:0] tag_internal_vector;
  logic                                issue_internal;
  logic                                issue_silent;
  logic                                issue_joined;
  tag_t                                issue_slot;
  gva_line_write_t                     intake_write;
  tag_t                                write_buffer_slot;
  logic                                head_up;
  logic                                walk_reserve;
  logic                                enclave_wait_q;
  logic                                end_job_bcm;

  // Request intake
  logic                                take;
  logic                                take_keep;
  logic                                take_sealed;
  logic                                take_walk;
  logic                                walk_room;
  tag_t                                free_request;
  logic                                free_request_any;
  logic            [     NUM_TAGS-1:0] request_free_vector;
  logic            [       PAGE_W-1:0] take_byte_start;
  logic            [         PAGE_W:0] take_byte_end;
  logic                                split_valid;
  tag_t                                split_request;
  logic                                split_issue;
  logic                                split_abandon;
  logic                                split_link_down;
  logic                                sub_last;

  // Sub-request issue
  logic                                issue;
  logic                                reissue;
  logic                                sub_issue;
  tag_t                                issue_tag;
  tag_gen_t                            issue_gen;
  gva_tag_issue_t                      issue_fields;
  logic                                issue_chained;
  read_kind_e                          issue_kind;
  logic                                issue_halves;
  logic            [SLOT_OFFSET_W-1:0] range_start;
  logic            [  SLOT_OFFSET_W:0] range_stop;
  gva_piece_t                          issue_piece;
  logic                                chain_first;
  logic                                chain_head_pending;
  tag_t                                chain_prev_tag;
  logic                                walk_drop;
  tag_t                                walk_hold_tag;
  logic                                walk_end_valid;
  tag_t                                walk_end_request;
  logic            [  META_SLOT_W-1:0] line_meta_slot;

  // Tag table
  // The bound checker and the testbench read these, so lint sees them unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [     NUM_TAGS-1:0] tag_free_vector;
  logic            [     NUM_TAGS-1:0] data_eligible;
  logic                                select_final;
  logic            [     NUM_TAGS-1:0] tag_wait_vector;
  logic                                prep_pending_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [     NUM_TAGS-1:0] tag_done_vector;
  logic                                meta_done;
  logic            [     NUM_TAGS-1:0] release_pending;
  tag_t                                release_tag;

  // Completion intake
  logic                                intake_read;
  tag_t                                intake_tag;
  logic                                intake_open;
  tag_t                                cpl_tag;
  logic                                cpl_live;
  tag_gen_t                            cpl_gen;
  logic                                cpl_started;
  logic                                cpl_detached;
  tag_t                                cpl_request;
  logic                                cpl_accept_data;
  logic                                cpl_accept_error;
  logic                                cpl_unexpected;
  logic                                cpl_abort;
  pnum_t                               cpl_stamp;
  logic            [              1:0] cpl_poison;
  logic            [              1:0] cpl_poison_all;
  logic            [       DATA_W-1:0] check_header;
  logic                                cpl_owned;
  logic                                write_commit;
  tag_t                                write_slot;
  tag_gen_t                            write_gen;
  logic                                write_half;
  logic                                write_final;
  logic                                write_show;
  read_kind_e                          write_kind;
  logic                                line_block;
  logic                                intake_write_valid;
  logic                                intake_stall;
  logic                                cpl_sealed;
  logic                                cpl_seal_poison;
  logic                                line_wait_q;
  read_kind_e                          line_kind;
  read_kind_e                          line_kind_q;
  logic            [  META_SLOT_W-1:0] line_slot_q;

  // Request ends
  logic                                end_valid;
  tag_t                                end_request;
  cpl_status_e                         end_status;
  logic                                end_from_cpl;
  logic                                end_from_issue;
  logic                                sweep_end;
  logic                                sweep_fire;
  tag_t                                sweep_request;
  logic                                result_take;
  logic                                result_live;
  tag_t                                result_request;
  logic                                end_from_result;

  // Completion selection
  logic            [     NUM_TAGS-1:0] end_eligible;
  logic                                select_open;
  logic                                select_end;
  logic                                select_data;
  logic                                prep_pick;
  logic                                commit;
  logic                                commit_final;
  logic                                select_linked;
  tag_t                                select_tag;
  tag_t                                select_request;
  tag_t                                select_end_request;
  logic                                select_split;
  logic                                select_request_done;
  logic                                select_half_sent;
  logic            [              1:0] select_poison;
  logic                                select_sealed;
  logic                                job_slot_valid;
  tag_t                                job_slot;
  logic                                sent_valid_q;
  tag_t                                sent_request_q;

  // Sealed piece prepared before its verdict
  tag_t                                prep_tag_q;
  logic                                prep_passed;
  logic                                prep_commit;
  logic                                prep_discard;

  gva_events_t                         requester_events_q;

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

  // Reads open for data and ends
  assign request_open = request_active_q & ~request_ended_q;
  assign free_request = first_set(request_free_vector);
  assign free_request_any = (request_free_vector != '0);

  // Count the tags held by engine reads
  always_comb begin
    engine_tags = '0;
    for (int i = 0; i < NUM_TAGS; i++) begin
      engine_tags = engine_tags + TAG_COUNT_W'(tag_wait_vector[i] && tag_internal_vector[i]);
    end
  end

  // Admit an engine read only when every sub-request it needs has a free tag, so it never waits
  // in the splitter for a tag that a waiting host read should get. While a host read waits, the
  // engine stops at the cap.
  assign engine_two = (completer_status.max_read_request == SIZE_128) &&
      ((6'(copy_npt_desc.hdr.address[6:2]) + 6'(copy_npt_desc.hdr.length_dw)) > 6'd32);
  assign free_two = ((tag_free_vector & (tag_free_vector - 1'b1)) != '0);
  assign engine_fits = (engine_two ? free_two : (tag_free_vector != '0)) &&
      (!rxp_npt_valid || ((32'(engine_tags) + (engine_two ? 2 : 1)) <= ENGINE_TAG_CAP));

  // Alternate between host and engine when both wait
  assign engine_pick = copy_npt_valid && engine_fits && (!rxp_npt_valid || turn_engine_q);
  assign head_engine = split_valid ? split_engine_q : engine_pick;
  assign head_valid = head_engine ? copy_npt_valid : rxp_npt_valid;
  assign head_desc = head_engine ? copy_npt_desc : rxp_npt_desc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_engine_q <= 1'b0;
      turn_engine_q  <= 1'b0;
      enclave_wait_q <= 1'b0;
    end else begin
      if (take_keep && !take_sealed) begin
        split_engine_q <= head_engine;
      end
      if (take || take_keep) begin
        turn_engine_q <= !head_engine;
      end
      if (take_walk && !head_desc.internal) begin
        enclave_wait_q <= 1'b0;
      end else if (head_valid && take_sealed && !head_desc.internal && !split_valid) begin
        enclave_wait_q <= 1'b1;
      end
    end
  end

  // Keep a walker entry for an enclave sealed read that has waited at the head
  assign walk_reserve = enclave_wait_q;

  // Take the request at the queue head. A plain read leaves the queue with its last
  // sub-request; a sealed read leaves at once for a free walker entry. Engine reads have no
  // requester link, so they are never dropped for it.
  assign head_up = requester_status.link_up || head_desc.internal;
  assign take_sealed = SEALED_READS && head_desc.sealed && (head_desc.verdict == VERDICT_SEALED);
  assign take = ready_q && head_valid && !split_valid && !head_up;
  assign take_keep = ready_q && head_valid && !split_valid && head_up && free_request_any &&
      (!take_sealed || walk_room);
  assign take_walk = take_keep && take_sealed;
  assign npt_rxp_ready = !head_engine &&
      (take || take_walk || (split_issue && sub_last) || split_abandon);
  assign npt_copy_ready = head_engine && ((split_issue && sub_last) || split_abandon);

  // Owner kind of the tag being issued
  assign issue_internal = request_internal_q[issue_fields.request[INDEX_W-1:0]];

  // Sub-request issue: splitter, sealed walker and output register
  gva_np_issue #(
      .NUM_TAGS    (NUM_TAGS),
      .RECORD_BYTES(RECORD_BYTES),
      .SEALED_READS(SEALED_READS)
  ) u_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_npt_desc          (head_desc),
      .take_plain            (take_keep && !take_sealed),
      .take_walk             (take_walk),
      .take_request          (free_request),
      .walk_room             (walk_room),
      .walk_reserve          (walk_reserve),
      .take_byte_start       (take_byte_start),
      .take_byte_end         (take_byte_end),
      .split_valid           (split_valid),
      .split_request         (split_request),
      .split_issue           (split_issue),
      .split_abandon         (split_abandon),
      .split_link_down       (split_link_down),
      .sub_last              (sub_last),
      .split_internal        (head_desc.internal),
      .completer_status      (completer_status),
      .metadata_base         (metadata_base),
      .metadata_size_log2    (metadata_size_log2),
      .sea_npt_verify_waiting(sea_npt_verify_waiting),
      .requester_down        (requester_down),
      .request_internal      (request_internal_q),
      .completer_down        (completer_down),
      .request_active_q      (request_active_q),
      .request_ended_q       (request_ended_q),
      .request_open          (request_open),
      .end_valid             (end_valid),
      .end_request           (end_request),
      .end_cpl_valid         (cpl_accept_error || cpl_seal_poison),
      .end_cpl_request       (cpl_request),
      .end_result_valid      (rd_npt_result_valid && !rd_npt_result.pass && result_live),
      .end_result_request    (result_request),
      .end_sweep_valid       (sweep_end),
      .end_sweep_request     (sweep_request),
      .tag_free_vector       (tag_free_vector),
      .release_pending       (release_pending),
      .rd_npt_busy           (rd_npt_busy),
      .tag_done_vector       (tag_done_vector),
      .meta_done             (meta_done),
      .commit_final          (commit_final),
      .select_tag            (select_tag),
      .select_linked         (select_linked),
      .job_slot_valid        (job_slot_valid),
      .job_slot              (job_slot),
      .cpb_npt_read_valid    (cpb_npt_read_valid),
      .cpb_npt_read_slot     (cpb_npt_read_slot),
      .issue                 (issue),
      .reissue               (reissue),
      .sub_issue             (sub_issue),
      .issue_tag             (issue_tag),
      .issue_gen             (issue_gen),
      .issue_fields          (issue_fields),
      .issue_chained         (issue_chained),
      .issue_silent          (issue_silent),
      .issue_joined          (issue_joined),
      .issue_slot            (issue_slot),
      .issue_kind            (issue_kind),
      .issue_halves          (issue_halves),
      .range_start           (range_start),
      .range_stop            (range_stop),
      .issue_piece           (issue_piece),
      .chain_first           (chain_first),
      .chain_head_pending    (chain_head_pending),
      .chain_prev_tag        (chain_prev_tag),
      .walk_drop             (walk_drop),
      .walk_hold_tag         (walk_hold_tag),
      .walk_end_valid        (walk_end_valid),
      .walk_end_request      (walk_end_request),
      .line_tag              (intake_write.slot[INDEX_W-1:0]),
      .line_meta_slot        (line_meta_slot),
      .npt_rd_record_valid   (npt_rd_record_valid),
      .npt_rd_record         (npt_rd_record),
      .rd_npt_record_ready   (rd_npt_record_ready),
      .npt_txo_valid         (npt_txo_valid),
      .npt_txo_desc          (npt_txo_desc),
      .txo_npt_ready         (txo_npt_ready)
  );

  // Original-request table
  gva_np_request #(
      .NUM_TAGS(NUM_TAGS)
  ) u_request (
      .clk                  (clk),
      .rst_n                (rst_n),
      .take                 (take_keep),
      .take_index           (free_request),
      .take_desc            (head_desc),
      .take_byte_start      (take_byte_start),
      .take_byte_end        (take_byte_end),
      .data_valid           ((cpl_accept_data || cpl_accept_error) && cpl_owned),
      .data_index           (cpl_request),
      .data_stamp           (cpl_stamp),
      .end_valid            (end_valid),
      .end_index            (end_request),
      .end_status           (end_status),
      .end_bridge           (!end_from_cpl && !end_from_result),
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
      .request_internal_q   (request_internal_q),
      .end_job_status       (end_job_status),
      .end_job_bcm          (end_job_bcm),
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
      .completer_up       (completer_status.link_up),
      .completer_up_q     (completer_up_q),
      .sent_valid         (txo_npt_sent_valid),
      .sent_tag           (txo_npt_sent_tag),
      .held_valid         (txo_npt_held_valid),
      .held_tag           (txo_npt_held_tag),
      .tag_free_vector    (tag_free_vector),
      .tag_wait_vector    (tag_wait_vector),
      .tag_internal_vector(tag_internal_vector),
      .issue              (issue),
      .reissue            (reissue),
      .issue_fields       (issue_fields),
      .issue_chained      (issue_chained),
      .issue_internal     (issue_internal),
      .issue_silent       (issue_silent),
      .issue_joined       (issue_joined),
      .issue_slot         (issue_slot),
      .issue_kind         (issue_kind),
      .issue_halves       (issue_halves),
      .issue_tag          (issue_tag),
      .issue_gen          (issue_gen),
      .drop_valid         (walk_drop),
      .drop_tag           (walk_hold_tag),
      .tag_done_vector    (tag_done_vector),
      .meta_done          (meta_done),
      .release_pending    (release_pending),
      .release_valid      (npt_rd_release_valid),
      .release_tag        (release_tag),
      .release_block      (npt_rd_line_valid),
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
      .write_buffer_slot  (write_buffer_slot),
      .select_allow       (select_open && !select_end),
      .prep_allow         (SEALED_READS && select_open && (end_eligible == '0)),
      .copy_ready         (copy_cpb_ready),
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
      .npt_cpb_write      (intake_write),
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

  assign cpl_owned = !cpl_detached && request_open[cpl_request];

  // Lines of sealed tags go to the verifier as they are written, and wait for it
  // A line stays offered with its kind and metadata slot until it is taken, even when its read
  // ends or its tag is expired meanwhile, because the offer must not be withdrawn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_wait_q <= 1'b0;
      line_kind_q <= READ_PLAIN;
      line_slot_q <= '0;
    end else begin
      line_wait_q <= line_block;
      if (!line_wait_q) begin
        line_kind_q <= write_kind;
        line_slot_q <= line_meta_slot;
      end
    end
  end

  assign line_kind = line_wait_q ? line_kind_q : write_kind;
  assign npt_rd_line_valid = intake_write_valid && (write_show || line_wait_q);
  assign npt_rd_line = '{
          kind: line_kind,
          tag: intake_write.slot,
          meta_slot: line_wait_q ? line_slot_q : line_meta_slot,
          line: intake_write.line,
          data: intake_write.data
      };
  assign line_block = npt_rd_line_valid && !rd_npt_line_ready;
  assign intake_stall = cpb_npt_write_stall || line_block;
  // Metadata lines are never sent, so they stay out of the banks
  assign npt_cpb_write_valid = intake_write_valid && !line_block && (line_kind != READ_META);

  // Send a joined engine read's second half to its first half's slot
  always_comb begin
    npt_cpb_write      = intake_write;
    npt_cpb_write.slot = tag_index_t'(write_buffer_slot);
  end

  // Verifier results, request ends and completion selection
  assign cpl_seal_poison = cpl_accept_data && cpl_sealed && (cpl_poison != 2'b00);
  // Status ends of engine reads wait until the copy engine can take a header
  assign end_eligible = request_end_pending_q & ~(request_internal_q & {NUM_TAGS{!copy_cpb_ready}});

  gva_np_select #(
      .NUM_TAGS    (NUM_TAGS),
      .SEALED_READS(SEALED_READS)
  ) u_select (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ready                (ready_q),
      .request_open         (request_open),
      .request_end_pending_q(end_eligible),
      .requester_down       (requester_down),
      .request_internal     (request_internal_q),
      .end_job_status       (end_job_status),
      .end_job_bcm          (end_job_bcm),
      .end_job_start        (end_job_start),
      .data_job_stamp       (data_job_stamp),
      .completer_pnum_next  (completer_pnum_next),
      .cpl_error            (cpl_accept_error || cpl_seal_poison),
      .cpl_owned            (cpl_owned),
      .cpl_abort            (cpl_abort),
      .cpl_sealed           (cpl_sealed),
      .cpl_request          (cpl_request),
      .split_link_down      (split_link_down),
      .split_request        (split_request),
      .walk_end_valid       (walk_end_valid),
      .walk_end_request     (walk_end_request),
      .rd_npt_result_valid  (rd_npt_result_valid),
      .result_pass          (rd_npt_result.pass),
      .result_tag           (rd_npt_result.tag),
      .result_live          (result_live),
      .result_request       (result_request),
      .npt_rd_result_ready  (npt_rd_result_ready),
      .result_take          (result_take),
      .sweep_end            (sweep_end),
      .sweep_request        (sweep_request),
      .end_valid            (end_valid),
      .end_request          (end_request),
      .end_status           (end_status),
      .end_from_cpl         (end_from_cpl),
      .end_from_issue       (end_from_issue),
      .end_from_result      (end_from_result),
      .select_data          (select_data),
      .prep_pick            (prep_pick),
      .commit               (commit),
      .select_tag           (select_tag),
      .select_request       (select_request),
      .select_half_sent     (select_half_sent),
      .select_split         (select_split),
      .select_sealed        (select_sealed),
      .select_poison        (select_poison),
      .prep_passed          (prep_passed),
      .select_open          (select_open),
      .select_end           (select_end),
      .select_end_request   (select_end_request),
      .prep_pending_q       (prep_pending_q),
      .prep_tag_q           (prep_tag_q),
      .prep_commit          (prep_commit),
      .prep_discard         (prep_discard),
      .issue                (issue),
      .issue_tag            (issue_tag),
      .issue_piece          (issue_piece),
      .job_slot_valid       (job_slot_valid),
      .job_slot             (job_slot),
      .npt_cpb_job_valid    (npt_cpb_job_valid),
      .npt_cpb_job          (npt_cpb_job),
      .cpb_npt_job_ready    (cpb_npt_job_ready),
      .sent_valid_q         (sent_valid_q),
      .sent_request_q       (sent_request_q)
  );

  assign npt_cpb_release = prep_commit;
  assign npt_cpb_discard = prep_discard;

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requester_events_q <= '0;
    end else begin
      requester_events_q                    <= '0;
      requester_events_q[EVENT_CPL_TIMEOUT] <= sweep_fire;
      // A sealed read counts only the completion that ends it
      requester_events_q[EVENT_CPL_ERROR]   <= cpl_accept_error && (!cpl_sealed || end_from_cpl);
      requester_events_q[EVENT_POISON_DROP] <= cpl_seal_poison && end_from_cpl;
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
