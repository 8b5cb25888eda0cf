// Read tracker of one direction

module gva_np_track
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Requests from the requester side
    input  logic                    rxp_npt_valid,
    input  gva_desc_t               rxp_npt_desc,
    output logic                    npt_rxp_ready,
    // Sub-requests to the completer side
    output logic                    npt_txo_valid,
    output gva_desc_t               npt_txo_desc,
    input  logic                    txo_npt_ready,
    // Completions from the completer side
    input  logic                    rxp_cpl_valid,
    // Nullify is not used on receive streams
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_beat_t               rxp_cpl_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gva_cpl_desc_t           rxp_cpl_desc,
    output logic                    cpl_rxp_ready,
    // Line stream into the completion store
    output logic                    npt_cpb_write_valid,
    output gva_line_write_t         npt_cpb_write,
    // Completions to build
    output logic                    npt_cpb_job_valid,
    output gva_read_job_t           npt_cpb_job,
    output gva_read_origin_t        npt_cpb_origin,
    input  logic                    cpb_npt_job_ready,
    input  logic                    cpb_npt_write_stall,
    // Link state and settings
    // Only link state, own BDF and the size settings are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_link_status_t        requester_status,
    input  gva_link_status_t        completer_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pnum_t                   completer_pnum_next,
    input  logic                    svc_npt_tick_us,
    input  logic             [15:0] svc_npt_timeout_us,
    // Events
    output gva_events_t             npt_requester_events,
    output gva_events_t             npt_completer_events,
    output gva_error_log_t          npt_completer_error
);

  localparam int unsigned AGE_W = 3;
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(5);
  localparam logic [15:0] TIMEOUT_MIN_US = 16'd50;
  localparam logic [15:0] TIMEOUT_MAX_US = 16'd50000;
  localparam logic [SLOT_OFFSET_W:0] HALF = (SLOT_OFFSET_W + 1)'(SLOT_BYTES / 2);
  localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam string PIECE_MACRO = (NUM_TAGS == 32) ? "fakeregfile_32x46" : "flops";

  // Byte range of a sub-request, read back when its data is sent
  typedef struct packed {
    logic [PAGE_W-SLOT_OFFSET_W-1:0] block;
    logic [SLOT_OFFSET_W-1:0]        start;
    logic [SLOT_OFFSET_W:0]          stop;
  } piece_entry_t;

  // Byte range of a sub-request, read back when its completion header arrives
  typedef struct packed {
    logic [SLOT_OFFSET_W-1:0] start;
    logic [SLOT_OFFSET_W:0]   stop;
  } range_entry_t;

  typedef enum logic [1:0] {
    TAG_FREE = 2'd0,
    TAG_WAIT = 2'd1,
    TAG_REST = 2'd2
  } tag_state_e;

  // Tag table
  tag_state_e                          tag_state_q           [NUM_TAGS];
  tag_gen_t                            tag_gen_q             [NUM_TAGS];
  tag_index_t                          tag_request_q         [NUM_TAGS];
  logic                                tag_detached_q        [NUM_TAGS];
  logic                                tag_expired_q         [NUM_TAGS];
  logic                                tag_last_q            [NUM_TAGS];
  logic                                tag_straddle_q        [NUM_TAGS];
  logic                                tag_started_q         [NUM_TAGS];
  logic                                tag_half_done_q       [NUM_TAGS];
  logic                                tag_all_done_q        [NUM_TAGS];
  logic            [              1:0] tag_poison_q          [NUM_TAGS];
  logic            [        AGE_W-1:0] tag_age_q             [NUM_TAGS];
  logic                                tag_head_q            [NUM_TAGS];
  logic                                tag_half_sent_q       [NUM_TAGS];
  tag_index_t                          tag_link_q            [NUM_TAGS];
  logic                                tag_linked_q          [NUM_TAGS];

  // Original-request table state
  logic            [     NUM_TAGS-1:0] request_active_q;
  logic            [     NUM_TAGS-1:0] request_ended_q;
  logic            [     NUM_TAGS-1:0] request_end_pending_q;
  cpl_status_e                         end_job_status;
  logic            [       PAGE_W-1:0] end_job_start;
  pnum_t                               data_job_stamp;

  logic                                ready_q;
  logic                                requester_up_q;
  logic                                completer_up_q;
  logic                                requester_down;
  logic                                completer_down;

  // Request intake and split
  logic                                take;
  logic                                take_keep;
  tag_index_t                          free_request;
  logic                                free_request_any;
  logic            [     NUM_TAGS-1:0] request_free_vector;
  logic            [       PAGE_W-1:0] take_byte_start;
  logic            [         PAGE_W:0] take_byte_end;
  logic                                split_valid;
  tag_index_t                          split_request;
  logic                                split_first;
  tag_index_t                          split_prev_tag;
  logic                                split_head_pending;
  logic                                split_abandon;
  logic                                split_link_down;
  logic                                issue;
  tag_index_t                          issue_tag;
  logic                                issue_any;
  logic            [     NUM_TAGS-1:0] tag_free_vector;
  // The bound checker reads this, so lint sees it unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [     NUM_TAGS-1:0] tag_wait_vector;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                issue_detached;
  logic                                sub_last;
  gva_desc_t                           sub_desc;
  logic            [       PAGE_W-1:0] sub_start;
  logic            [         PAGE_W:0] sub_stop;
  logic                                txo_valid_q;
  gva_desc_t                           txo_desc_q;
  logic                                txo_room;
  logic            [  SLOT_OFFSET_W:0] issue_stop;

  // Completion intake
  logic                                cpl_fire;
  logic                                intake_header;
  tag_index_t                          intake_tag;
  logic                                intake_open;
  logic                                check_valid_q;
  logic                                check_open_q;
  logic                                check_eop_q;
  gva_cpl_desc_t                       check_desc_q;
  logic            [       DATA_W-1:0] check_header_q;
  range_entry_t                        range_write_data;
  range_entry_t                        range_read_data;
  logic            [  SLOT_OFFSET_W:0] next_read_data;
  logic                                next_forward_q;
  logic            [  SLOT_OFFSET_W:0] next_forward_value_q;
  logic            [  SLOT_OFFSET_W:0] check_next;
  logic                                cpl_header;
  tag_index_t                          cpl_tag;
  logic                                cpl_tag_open;
  logic                                match_data;
  logic                                match_error;
  logic            [  SLOT_OFFSET_W:0] match_next_after;
  logic                                cpl_accept_data;
  logic                                cpl_accept_error;
  logic                                cpl_unexpected;
  logic                                cpl_owned;
  tag_index_t                          cpl_request;
  logic                                context_write_q;
  tag_index_t                          context_slot_q;
  tag_gen_t                            context_gen_q;
  logic            [ LINE_INDEX_W-1:0] context_line_q;
  logic            [  SLOT_OFFSET_W:0] context_next_q;
  logic                                context_final_q;
  logic                                context_write;
  tag_index_t                          context_slot;
  tag_gen_t                            context_gen;
  logic            [ LINE_INDEX_W-1:0] context_line;
  logic            [  SLOT_OFFSET_W:0] context_next;
  logic                                context_final;
  logic                                data_beat;
  logic                                write_valid_q;
  logic                                write_hold;
  gva_line_write_t                     write_q;
  logic                                write_commit_q;
  tag_gen_t                            write_gen_q;
  logic            [  SLOT_OFFSET_W:0] write_next_q;
  logic                                write_final_q;
  logic                                poison_low;
  logic                                poison_high;

  // Request ends
  logic                                end_valid;
  tag_index_t                          end_request;
  cpl_status_e                         end_status;
  logic                                end_from_cpl;
  logic                                end_from_split;

  // Timeout
  logic            [             15:0] timeout_clamped;
  logic            [             13:0] quarter_us;
  logic            [             13:0] phase_count_q;
  logic                                phase;
  tag_index_t                          sweep_q;
  logic                                sweep_timeout;
  logic                                sweep_rest_end;
  logic                                sweep_end;
  logic                                sweep_blocked;

  // Completion selection
  logic            [     NUM_TAGS-1:0] data_eligible;
  logic            [     NUM_TAGS-1:0] end_eligible;
  tag_index_t                          rr_q;
  logic                                select_open;
  logic                                select_end;
  logic                                select_data;
  tag_index_t                          select_tag;
  tag_index_t                          select_request;
  tag_index_t                          select_end_request;
  logic                                select_split;
  logic                                select_final;
  logic                                select_request_done;
  logic                                select_half_sent;
  logic                                prev_sent;
  logic                                prev_final_now;
  logic                                job_valid_q;
  gva_read_job_t                       job_q;
  gva_read_job_t                       job_next;
  logic                                job_half_sent_q;
  logic                                job_split_q;
  logic                                sent_valid_q;
  tag_index_t                          sent_request_q;
  piece_entry_t                        piece_write_data;
  piece_entry_t                        piece_read_data;
  logic            [SLOT_OFFSET_W-1:0] job_piece_start;

  gva_events_t                         requester_events_q;
  gva_events_t                         completer_events_q;
  gva_error_log_t                      completer_error_q;

  // First set bit, and first set bit at or above a start index
  function automatic tag_index_t first_set(logic [NUM_TAGS-1:0] vector);
    tag_index_t index;
    index = '0;
    for (int i = NUM_TAGS - 1; i >= 0; i--) begin
      if (vector[i]) index = tag_index_t'(i);
    end
    return index;
  endfunction

  function automatic tag_index_t round_robin(logic [NUM_TAGS-1:0] vector, tag_index_t start);
    logic [NUM_TAGS-1:0] upper;
    for (int i = 0; i < NUM_TAGS; i++) begin
      upper[i] = vector[i] && (tag_index_t'(i) >= start);
    end
    return (upper != '0) ? first_set(upper) : first_set(vector);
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

  // Free tags and free request entries
  always_comb begin
    for (int i = 0; i < NUM_TAGS; i++) begin
      tag_free_vector[i] = (tag_state_q[i] == TAG_FREE);
      tag_wait_vector[i] = (tag_state_q[i] == TAG_WAIT);
    end
  end

  assign request_free_vector = ~request_active_q;
  assign free_request = first_set(request_free_vector);
  assign free_request_any = (request_free_vector != '0);
  assign issue_tag = first_set(tag_free_vector);
  assign issue_any = (tag_free_vector != '0);

  // Start the request at the queue head; it leaves the queue with its last sub-request
  assign take_keep = ready_q && rxp_npt_valid && !split_valid && requester_status.link_up &&
      free_request_any;
  assign take = ready_q && rxp_npt_valid && !split_valid && !requester_status.link_up;
  assign npt_rxp_ready = take || (issue && sub_last) || split_abandon;

  // Issue or abandon the current sub-request
  assign txo_room = !txo_valid_q || txo_npt_ready;
  assign issue_stop = (SLOT_OFFSET_W + 1)'(sub_stop - {1'b0, sub_start[PAGE_W-1:SLOT_OFFSET_W], 8'd0});
  // A read ended by completer link down is dropped in the cycle after its end
  assign split_abandon = split_valid &&
      (!request_active_q[split_request] || request_ended_q[split_request]);
  assign split_link_down = split_valid && request_active_q[split_request] &&
      !request_ended_q[split_request] && !completer_status.link_up;
  assign issue = split_valid && !split_abandon && !split_link_down && issue_any && txo_room;
  assign issue_detached = requester_down || completer_down ||
      (end_valid && (end_request == split_request));
  assign prev_final_now = select_data && select_final && (select_tag == split_prev_tag);
  assign prev_sent = prev_final_now && split_valid && !split_first && !tag_linked_q[select_tag];

  gva_np_split u_split (
      .clk               (clk),
      .rst_n             (rst_n),
      .take              (take_keep),
      .take_desc         (rxp_npt_desc),
      .take_request      (free_request),
      .issue             (issue),
      .abandon           (split_abandon),
      .max_read_128      (completer_status.max_read_request == SIZE_128),
      .split_valid       (split_valid),
      .split_request     (split_request),
      .split_first       (split_first),
      .split_prev_tag    (split_prev_tag),
      .split_head_pending(split_head_pending),
      .prev_sent         (prev_sent),
      .issue_tag         (issue_tag),
      .sub_last          (sub_last),
      .sub_desc          (sub_desc),
      .sub_start         (sub_start),
      .sub_stop          (sub_stop),
      .take_byte_start   (take_byte_start),
      .take_byte_end     (take_byte_end)
  );

  // Sub-request output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txo_valid_q <= 1'b0;
    end else if (issue) begin
      txo_valid_q <= 1'b1;
    end else if (txo_npt_ready) begin
      txo_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      txo_desc_q         <= sub_desc;
      txo_desc_q.hdr.tag <= {tag_gen_q[issue_tag], issue_tag};
    end
  end

  assign npt_txo_valid = txo_valid_q;
  assign npt_txo_desc  = txo_desc_q;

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
      .data_valid           (cpl_header && (match_data || match_error) && cpl_owned),
      .data_index           (cpl_request),
      .data_stamp           (check_desc_q.stamp),
      .end_valid            (end_valid),
      .end_index            (end_request),
      .end_status           (end_status),
      .select_data          (select_data),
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

  // Read the range and pointer of the tag with the header
  assign cpl_fire = rxp_cpl_valid && cpl_rxp_ready;
  assign intake_header = cpl_fire && rxp_cpl_beat.sop;
  assign intake_tag = rxp_cpl_desc.hdr.tag[TAG_INDEX_W-1:0];
  assign intake_open = (32'(intake_tag) < NUM_TAGS) && (tag_state_q[intake_tag] == TAG_WAIT) &&
      !tag_expired_q[intake_tag] && !tag_all_done_q[intake_tag];
  assign data_beat = cpl_fire && !rxp_cpl_beat.sop;

  assign range_write_data = '{start: sub_start[SLOT_OFFSET_W-1:0], stop: issue_stop};

  gva_ram_1r1w #(
      .WIDTH($bits(range_entry_t)),
      .DEPTH(NUM_TAGS),
      .MACRO(PIECE_MACRO)
  ) u_range (
      .clk         (clk),
      .write_enable(issue),
      .write_addr  (issue_tag[INDEX_W-1:0]),
      .write_data  (range_write_data),
      .read_enable (intake_header),
      .read_addr   (intake_tag[INDEX_W-1:0]),
      .read_data   (range_read_data)
  );

  gva_ram_1r1w #(
      .WIDTH(SLOT_OFFSET_W + 1),
      .DEPTH(NUM_TAGS),
      .MACRO(PIECE_MACRO)
  ) u_next (
      .clk         (clk),
      .write_enable(cpl_accept_data),
      .write_addr  (cpl_tag[INDEX_W-1:0]),
      .write_data  (match_next_after),
      .read_enable (intake_header),
      .read_addr   (intake_tag[INDEX_W-1:0]),
      .read_data   (next_read_data)
  );

  // Header stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q  <= 1'b0;
      check_open_q   <= 1'b0;
      next_forward_q <= 1'b0;
    end else begin
      check_valid_q  <= intake_header;
      check_open_q   <= intake_open;
      next_forward_q <= intake_header && cpl_accept_data && (intake_tag == cpl_tag);
    end
  end

  always_ff @(posedge clk) begin
    check_eop_q          <= rxp_cpl_beat.eop;
    check_desc_q         <= rxp_cpl_desc;
    check_header_q       <= rxp_cpl_beat.data;
    next_forward_value_q <= match_next_after;
  end

  // Completion header check, in the cycle after the header
  // A tag must be open in both cycles, so a tag issued again under the header is never matched.
  assign cpl_header = check_valid_q;
  assign cpl_tag = check_desc_q.hdr.tag[TAG_INDEX_W-1:0];
  assign cpl_tag_open = check_open_q && (tag_state_q[cpl_tag] == TAG_WAIT) &&
      !tag_expired_q[cpl_tag] && !tag_all_done_q[cpl_tag];
  assign cpl_request = tag_request_q[cpl_tag];

  // Take the pointer being written by the previous header, or the start before any data
  always_comb begin
    if (!tag_started_q[cpl_tag]) begin
      check_next = {1'b0, range_read_data.start};
    end else if (next_forward_q) begin
      check_next = next_forward_value_q;
    end else begin
      check_next = next_read_data;
    end
  end

  gva_np_match u_match (
      .header     (check_desc_q.hdr),
      .own_bdf    (completer_status.bdf),
      .tag_open   (cpl_tag_open),
      .tag_gen    (tag_gen_q[cpl_tag]),
      .tag_next   (check_next),
      .tag_stop   (range_read_data.stop),
      .match_data (match_data),
      .match_error(match_error),
      .next_after (match_next_after)
  );

  assign cpl_accept_data = cpl_header && match_data;
  assign cpl_accept_error = cpl_header && match_error;
  assign cpl_unexpected = cpl_header && !match_data && !match_error;
  assign cpl_owned = !tag_detached_q[cpl_tag] && request_active_q[cpl_request] &&
      !request_ended_q[cpl_request];
  assign poison_low = (check_next < HALF);
  assign poison_high = (match_next_after > HALF);
  assign write_hold = write_valid_q && cpb_npt_write_stall;
  assign cpl_rxp_ready = ready_q && !write_hold;

  // Track the completion being received
  // The first data beat can be taken in the cycle of the check, so the check result is used as it is.
  always_comb begin
    if (cpl_header) begin
      context_write = cpl_accept_data && !check_eop_q;
      context_slot  = cpl_tag;
      context_gen   = tag_gen_q[cpl_tag];
      context_line  = check_next[SLOT_OFFSET_W-1:4];
      context_next  = match_next_after;
      context_final = (match_next_after == range_read_data.stop);
    end else begin
      context_write = context_write_q;
      context_slot  = context_slot_q;
      context_gen   = context_gen_q;
      context_line  = context_line_q;
      context_next  = context_next_q;
      context_final = context_final_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_write_q <= 1'b0;
      context_slot_q  <= '0;
      context_gen_q   <= '0;
      context_line_q  <= '0;
      context_next_q  <= '0;
      context_final_q <= 1'b0;
    end else if (cpl_header || data_beat) begin
      context_write_q <= context_write && !(data_beat && rxp_cpl_beat.eop);
      context_slot_q  <= context_slot;
      context_gen_q   <= context_gen;
      context_line_q  <= context_line + LINE_INDEX_W'(data_beat);
      context_next_q  <= context_next;
      context_final_q <= context_final;
    end
  end

  // Line write stage, held while the buffer stalls it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= 1'b0;
      write_commit_q <= 1'b0;
    end else if (!write_hold) begin
      write_valid_q  <= data_beat && context_write;
      write_commit_q <= data_beat && context_write && rxp_cpl_beat.eop;
    end
  end

  // No beat is taken while the stage is held, so every data beat may load it
  always_ff @(posedge clk) begin
    if (data_beat) begin
      write_q.slot  <= context_slot;
      write_q.line  <= context_line;
      write_q.data  <= rxp_cpl_beat.data;
      write_gen_q   <= context_gen;
      write_next_q  <= context_next;
      write_final_q <= context_final;
    end
  end

  assign npt_cpb_write_valid = write_valid_q;
  assign npt_cpb_write = write_q;

  // Timeout base: a phase is a quarter of the timeout, rounded up
  always_comb begin
    if (svc_npt_timeout_us < TIMEOUT_MIN_US) begin
      timeout_clamped = TIMEOUT_MIN_US;
    end else if (svc_npt_timeout_us > TIMEOUT_MAX_US) begin
      timeout_clamped = TIMEOUT_MAX_US;
    end else begin
      timeout_clamped = svc_npt_timeout_us;
    end
  end

  assign quarter_us = 14'((timeout_clamped + 16'd3) >> 2);
  assign phase = svc_npt_tick_us && (phase_count_q + 1'b1 >= quarter_us);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_count_q <= '0;
    end else if (svc_npt_tick_us) begin
      phase_count_q <= phase ? '0 : phase_count_q + 1'b1;
    end
  end

  // Sweep one tag per cycle for timeout and rest end
  assign sweep_timeout = (tag_state_q[sweep_q] == TAG_WAIT) && !tag_all_done_q[sweep_q] &&
      !tag_expired_q[sweep_q] && (tag_age_q[sweep_q] >= AGE_LIMIT);
  assign sweep_rest_end = (tag_state_q[sweep_q] == TAG_REST) && (tag_age_q[sweep_q] >= AGE_LIMIT);
  assign sweep_end = sweep_timeout && !tag_detached_q[sweep_q] &&
      request_active_q[tag_request_q[sweep_q]] && !request_ended_q[tag_request_q[sweep_q]];
  assign sweep_blocked = sweep_end && (end_from_cpl || end_from_split);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
    end else if (!sweep_blocked) begin
      sweep_q <= (32'(sweep_q) == NUM_TAGS - 1) ? '0 : sweep_q + 1'b1;
    end
  end

  // One request end per cycle: completer error, then link down at issue, then timeout
  assign end_from_cpl   = cpl_accept_error && cpl_owned;
  assign end_from_split = split_link_down && !end_from_cpl;
  always_comb begin
    end_valid   = 1'b0;
    end_request = '0;
    end_status  = CPL_CA;
    if (end_from_cpl) begin
      end_valid   = 1'b1;
      end_request = cpl_request;
      end_status  = (check_desc_q.hdr.status == CPL_CA) ? CPL_CA : CPL_UR;
    end else if (end_from_split) begin
      end_valid   = 1'b1;
      end_request = split_request;
    end else if (sweep_end) begin
      end_valid   = 1'b1;
      end_request = tag_request_q[sweep_q];
    end
  end

  // Completion selection: request ends first, then ready data in rotation
  always_comb begin
    for (int i = 0; i < NUM_TAGS; i++) begin
      logic split_here;
      split_here = (requester_status.max_payload == SIZE_128) && tag_straddle_q[i];
      data_eligible[i] = (tag_state_q[i] == TAG_WAIT) && tag_head_q[i] && !tag_detached_q[i] &&
          ((split_here && !tag_half_sent_q[i]) ? tag_half_done_q[i] : tag_all_done_q[i]);
    end
  end

  assign end_eligible = request_end_pending_q;
  assign select_open = ready_q && (!job_valid_q || cpb_npt_job_ready);
  assign select_end = select_open && (end_eligible != '0);
  assign select_data = select_open && !select_end && (data_eligible != '0);
  assign select_end_request = first_set(end_eligible);
  assign select_tag = round_robin(data_eligible, rr_q);
  assign select_request = tag_request_q[select_tag];
  assign select_half_sent = tag_half_sent_q[select_tag];
  assign select_split = (requester_status.max_payload == SIZE_128) && tag_straddle_q[select_tag] &&
      !select_half_sent;
  assign select_final = !select_split;
  assign select_request_done = select_data && select_final && tag_last_q[select_tag];

  // Job for the completion buffer
  // The byte range is read from the piece table in the next cycle. Poison of a half is only recorded
  // when the sub-request has bytes in that half, so the range is not needed here.
  always_comb begin
    job_next = '0;
    if (select_end) begin
      job_next.status_only = 1'b1;
      job_next.status      = end_job_status;
      job_next.stamp       = completer_pnum_next;
    end else begin
      job_next.status = CPL_SC;
      job_next.poisoned = (tag_poison_q[select_tag][0] && !select_half_sent) ||
          (tag_poison_q[select_tag][1] && !select_split);
      job_next.slot = select_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      rr_q        <= '0;
    end else begin
      if (select_end || select_data) begin
        job_valid_q <= 1'b1;
      end else if (cpb_npt_job_ready) begin
        job_valid_q <= 1'b0;
      end
      if (select_data) begin
        rr_q <= (32'(select_tag) == NUM_TAGS - 1) ? '0 : select_tag + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select_end || select_data) begin
      job_q           <= job_next;
      job_half_sent_q <= select_half_sent;
      job_split_q     <= select_split;
    end
  end

  // Piece table, written at issue and read at selection
  assign piece_write_data = '{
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
      .read_enable (select_data),
      .read_addr   (select_tag[INDEX_W-1:0]),
      .read_data   (piece_read_data)
  );

  // Record the sent bytes in the cycle after selection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid_q   <= 1'b0;
      sent_request_q <= '0;
    end else begin
      sent_valid_q <= select_data;
      if (select_data) begin
        sent_request_q <= select_request;
      end
    end
  end

  assign npt_cpb_job_valid = job_valid_q;
  // Table fields read in the cycle after selection
  assign job_piece_start   = job_half_sent_q ? HALF[SLOT_OFFSET_W-1:0] : piece_read_data.start;
  always_comb begin
    npt_cpb_job = job_q;
    if (job_q.status_only) begin
      npt_cpb_job.start = end_job_start;
    end else begin
      npt_cpb_job.stamp = data_job_stamp;
      npt_cpb_job.start = {piece_read_data.block, job_piece_start};
      npt_cpb_job.stop = {1'b0, piece_read_data.block, 8'd0} +
          (PAGE_W + 1)'(job_split_q ? HALF : piece_read_data.stop);
    end
  end

  // Tag table updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        tag_state_q[t]     <= TAG_FREE;
        tag_gen_q[t]       <= '0;
        tag_request_q[t]   <= '0;
        tag_detached_q[t]  <= 1'b0;
        tag_expired_q[t]   <= 1'b0;
        tag_last_q[t]      <= 1'b0;
        tag_straddle_q[t]  <= 1'b0;
        tag_started_q[t]   <= 1'b0;
        tag_half_done_q[t] <= 1'b0;
        tag_all_done_q[t]  <= 1'b0;
        tag_poison_q[t]    <= '0;
        tag_age_q[t]       <= '0;
        tag_head_q[t]      <= 1'b0;
        tag_half_sent_q[t] <= 1'b0;
        tag_link_q[t]      <= '0;
        tag_linked_q[t]    <= 1'b0;
      end
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        // Age on every phase
        if (phase && (tag_state_q[t] != TAG_FREE) && (tag_age_q[t] != '1)) begin
          tag_age_q[t] <= tag_age_q[t] + 1'b1;
        end

        // Detach from an ended request
        if ((tag_state_q[t] == TAG_WAIT) &&
            (requester_down || completer_down ||
             (end_valid && (tag_request_q[t] == end_request)))) begin
          tag_detached_q[t] <= 1'b1;
        end

        // Completer link down expires every tag still waiting for data
        if (completer_down && (tag_state_q[t] == TAG_WAIT) && !tag_all_done_q[t]) begin
          tag_expired_q[t] <= 1'b1;
        end

        // Release a tag that will get no more data
        if ((tag_state_q[t] == TAG_WAIT) &&
            (tag_expired_q[t] || (tag_detached_q[t] && tag_all_done_q[t]))) begin
          tag_head_q[t] <= 1'b0;
          if (!tag_expired_q[t]) begin
            tag_state_q[t] <= TAG_FREE;
          end else if (tag_gen_q[t] == '1) begin
            // The generation would wrap, so the index rests for a timeout period
            tag_state_q[t] <= TAG_REST;
            tag_age_q[t]   <= '0;
          end else begin
            tag_state_q[t] <= TAG_FREE;
            tag_gen_q[t]   <= tag_gen_q[t] + 1'b1;
          end
        end
      end

      // Sweep: expire a timed-out tag or end a rest
      if (sweep_timeout && !sweep_blocked) begin
        tag_expired_q[sweep_q] <= 1'b1;
      end
      if (sweep_rest_end) begin
        tag_state_q[sweep_q] <= TAG_FREE;
        tag_gen_q[sweep_q]   <= '0;
      end

      // Accepted completion
      if (cpl_accept_data) begin
        tag_started_q[cpl_tag] <= 1'b1;
        if (check_desc_q.hdr.poisoned) begin
          tag_poison_q[cpl_tag] <= tag_poison_q[cpl_tag] | {poison_high, poison_low};
        end
      end
      if (cpl_accept_error) begin
        tag_all_done_q[cpl_tag] <= 1'b1;
        tag_detached_q[cpl_tag] <= 1'b1;
      end

      // Data written: mark the halves that are complete
      if (write_commit_q && !write_hold && (tag_state_q[write_q.slot] == TAG_WAIT) &&
          (tag_gen_q[write_q.slot] == write_gen_q)) begin
        tag_half_done_q[write_q.slot] <= (write_next_q >= HALF) || write_final_q;
        tag_all_done_q[write_q.slot]  <= write_final_q;
      end

      // Piece selected for output
      // The buffer holds back writes to lines still to be read, so the slot is free at once
      if (select_data) begin
        if (select_final) begin
          tag_state_q[select_tag] <= TAG_FREE;
          tag_head_q[select_tag]  <= 1'b0;
          if (tag_linked_q[select_tag]) begin
            tag_head_q[tag_link_q[select_tag]] <= 1'b1;
          end
        end else begin
          tag_half_sent_q[select_tag] <= 1'b1;
        end
      end

      // New sub-request
      if (issue) begin
        tag_state_q[issue_tag] <= TAG_WAIT;
        tag_request_q[issue_tag] <= split_request;
        tag_detached_q[issue_tag] <= issue_detached;
        tag_expired_q[issue_tag] <= 1'b0;
        tag_last_q[issue_tag] <= sub_last;
        tag_straddle_q[issue_tag] <= (sub_start[SLOT_OFFSET_W-1:0] < HALF[SLOT_OFFSET_W-1:0]) &&
            (issue_stop > HALF);
        tag_started_q[issue_tag] <= 1'b0;
        tag_half_done_q[issue_tag] <= 1'b0;
        tag_all_done_q[issue_tag] <= 1'b0;
        tag_poison_q[issue_tag] <= '0;
        tag_age_q[issue_tag] <= '0;
        tag_head_q[issue_tag] <= split_first || split_head_pending || prev_sent;
        tag_half_sent_q[issue_tag] <= 1'b0;
        tag_linked_q[issue_tag] <= 1'b0;
        // Chain behind the previous sub-request unless its data has already been sent
        if (!split_first && (tag_state_q[split_prev_tag] == TAG_WAIT) && !prev_final_now) begin
          tag_link_q[split_prev_tag]   <= issue_tag;
          tag_linked_q[split_prev_tag] <= 1'b1;
        end
      end
    end
  end

  // Events and error log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requester_events_q <= '0;
      completer_events_q <= '0;
      completer_error_q  <= '0;
    end else begin
      requester_events_q                       <= '0;
      completer_events_q                       <= '0;
      requester_events_q[EVENT_CPL_TIMEOUT]    <= sweep_end && !sweep_blocked;
      requester_events_q[EVENT_CPL_ERROR]      <= cpl_accept_error;
      completer_events_q[EVENT_UNEXPECTED_CPL] <= cpl_unexpected;
      completer_error_q.valid                  <= cpl_unexpected;
      completer_error_q.cause                  <= 4'(EVENT_UNEXPECTED_CPL);
      completer_error_q.header                 <= check_header_q;
    end
  end

  assign npt_requester_events = requester_events_q;
  assign npt_completer_events = completer_events_q;
  assign npt_completer_error  = completer_error_q;

endmodule
