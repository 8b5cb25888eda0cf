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

  localparam logic [SLOT_OFFSET_W:0] HALF = (SLOT_OFFSET_W + 1)'(SLOT_BYTES / 2);
  localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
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
  logic           [     NUM_TAGS-1:0] request_active_q;
  logic           [     NUM_TAGS-1:0] request_ended_q;
  logic           [     NUM_TAGS-1:0] request_end_pending_q;
  cpl_status_e                        end_job_status;
  logic           [       PAGE_W-1:0] end_job_start;
  pnum_t                              data_job_stamp;

  logic                               ready_q;
  logic                               requester_up_q;
  logic                               completer_up_q;
  logic                               requester_down;
  logic                               completer_down;

  // Request intake and split
  logic                               take;
  logic                               take_keep;
  tag_index_t                         free_request;
  logic                               free_request_any;
  logic           [     NUM_TAGS-1:0] request_free_vector;
  logic           [       PAGE_W-1:0] take_byte_start;
  logic           [         PAGE_W:0] take_byte_end;
  logic                               split_valid;
  tag_index_t                         split_request;
  logic                               split_first;
  tag_index_t                         split_prev_tag;
  logic                               split_head_pending;
  logic                               split_abandon;
  logic                               split_link_down;
  logic                               issue;
  tag_index_t                         issue_tag;
  logic                               issue_any;
  tag_gen_t                           issue_gen;
  gva_tag_issue_t                     issue_fields;
  // The bound checker and the testbench read these, so lint sees them unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [     NUM_TAGS-1:0] tag_free_vector;
  logic           [     NUM_TAGS-1:0] data_eligible;
  logic                               select_final;
  logic           [     NUM_TAGS-1:0] tag_wait_vector;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               issue_detached;
  logic                               prev_sent;
  logic                               sub_last;
  // Only the fields read by the transmit side are registered
  /* verilator lint_off UNUSEDSIGNAL */
  gva_desc_t                          sub_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [       PAGE_W-1:0] sub_start;
  logic           [         PAGE_W:0] sub_stop;
  logic                               txo_valid_q;
  logic                               txo_clk;
  sub_request_t                       txo_sub_q;
  logic                               txo_room;
  logic           [  SLOT_OFFSET_W:0] issue_stop;

  // Completion intake
  tag_index_t                         intake_tag;
  logic                               intake_open;
  tag_index_t                         cpl_tag;
  logic                               cpl_live;
  tag_gen_t                           cpl_gen;
  logic                               cpl_started;
  logic                               cpl_detached;
  tag_index_t                         cpl_request;
  logic                               cpl_accept_data;
  logic                               cpl_accept_error;
  logic                               cpl_unexpected;
  logic                               cpl_abort;
  pnum_t                              cpl_stamp;
  logic           [              1:0] cpl_poison;
  logic           [       DATA_W-1:0] check_header;
  logic                               cpl_owned;
  logic                               write_commit;
  tag_index_t                         write_slot;
  tag_gen_t                           write_gen;
  logic                               write_half;
  logic                               write_final;

  // Request ends
  logic                               end_valid;
  tag_index_t                         end_request;
  cpl_status_e                        end_status;
  logic                               end_from_cpl;
  logic                               end_from_split;
  logic                               sweep_end;
  logic                               sweep_fire;
  tag_index_t                         sweep_request;

  // Completion selection
  logic           [     NUM_TAGS-1:0] end_eligible;
  logic                               select_open;
  logic                               select_end;
  logic                               select_data;
  tag_index_t                         select_tag;
  tag_index_t                         select_request;
  tag_index_t                         select_end_request;
  logic                               select_split;
  logic                               select_request_done;
  logic                               select_half_sent;
  logic                               select_poisoned;
  logic                               job_valid_q;
  logic                               job_clk;
  gva_read_job_t                      job_q;
  gva_read_job_t                      job_next;
  logic                               job_half_sent_q;
  logic                               job_split_q;
  logic                               sent_valid_q;
  tag_index_t                         sent_request_q;
  piece_entry_t                       piece_write_data;
  piece_entry_t                       piece_read_data;
  logic           [SLOT_OFFSET_W-1:0] job_piece_start;

  gva_events_t                        requester_events_q;

  // First set bit
  function automatic tag_index_t first_set(logic [NUM_TAGS-1:0] vector);
    tag_index_t index;
    index = '0;
    for (int i = NUM_TAGS - 1; i >= 0; i--) begin
      if (vector[i]) index = tag_index_t'(i);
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
  assign issue_fields = '{
          request: split_request,
          detached: issue_detached,
          last: sub_last,
          straddle:
          (
          sub_start[SLOT_OFFSET_W-1:0] < HALF[SLOT_OFFSET_W-1:0]
          ) && (
          issue_stop > HALF
          ),
          head: split_first || split_head_pending || prev_sent
      };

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

  gva_clock_gate u_txo_gate (
      .clk        (clk),
      .enable     (issue),
      .test_enable(1'b0),
      .clk_gated  (txo_clk)
  );

  always_ff @(posedge txo_clk) begin
    txo_sub_q.tc           <= sub_desc.hdr.tc;
    txo_sub_q.attr         <= sub_desc.hdr.attr;
    txo_sub_q.poisoned     <= sub_desc.hdr.poisoned;
    txo_sub_q.length_dw    <= sub_desc.hdr.length_dw;
    txo_sub_q.requester_id <= sub_desc.hdr.requester_id;
    txo_sub_q.tag          <= {issue_gen, issue_tag};
    txo_sub_q.last_be      <= sub_desc.hdr.last_be;
    txo_sub_q.first_be     <= sub_desc.hdr.first_be;
    txo_sub_q.address      <= sub_desc.hdr.address;
    txo_sub_q.pnum         <= sub_desc.pnum;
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

  // Tag table, timeout and piece selection
  gva_np_tags #(
      .NUM_TAGS(NUM_TAGS)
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
      .issue_fields       (issue_fields),
      .issue_tag          (issue_tag),
      .issue_any          (issue_any),
      .issue_gen          (issue_gen),
      .split_valid        (split_valid),
      .split_first        (split_first),
      .split_prev_tag     (split_prev_tag),
      .prev_sent          (prev_sent),
      .end_valid          (end_valid),
      .end_request        (end_request),
      .end_other          (end_from_cpl || end_from_split),
      .request_active_q   (request_active_q),
      .request_ended_q    (request_ended_q),
      .sweep_end          (sweep_end),
      .sweep_fire         (sweep_fire),
      .sweep_request      (sweep_request),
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
      .cpl_poison         (cpl_poison),
      .write_commit       (write_commit),
      .write_slot         (write_slot),
      .write_gen          (write_gen),
      .write_half         (write_half),
      .write_final        (write_final),
      .select_allow       (select_open && !select_end),
      .data_eligible      (data_eligible),
      .select_data        (select_data),
      .select_tag         (select_tag),
      .select_request     (select_request),
      .select_half_sent   (select_half_sent),
      .select_split       (select_split),
      .select_final       (select_final),
      .select_request_done(select_request_done),
      .select_poisoned    (select_poisoned)
  );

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
      .npt_cpb_write_valid(npt_cpb_write_valid),
      .npt_cpb_write      (npt_cpb_write),
      .cpb_npt_write_stall(cpb_npt_write_stall),
      .issue              (issue),
      .issue_tag          (issue_tag),
      .issue_start        (sub_start[SLOT_OFFSET_W-1:0]),
      .issue_stop         (issue_stop),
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
      .check_header       (check_header),
      .write_commit       (write_commit),
      .write_slot         (write_slot),
      .write_gen          (write_gen),
      .write_half         (write_half),
      .write_final        (write_final)
  );

  assign cpl_owned = !cpl_detached && request_active_q[cpl_request] && !request_ended_q[cpl_request];

  // One request end per cycle: completer error, then link down at issue, then timeout
  assign end_from_cpl = cpl_accept_error && cpl_owned;
  assign end_from_split = split_link_down && !end_from_cpl;
  always_comb begin
    end_valid   = 1'b0;
    end_request = '0;
    end_status  = CPL_CA;
    if (end_from_cpl) begin
      end_valid   = 1'b1;
      end_request = cpl_request;
      end_status  = cpl_abort ? CPL_CA : CPL_UR;
    end else if (end_from_split) begin
      end_valid   = 1'b1;
      end_request = split_request;
    end else if (sweep_end) begin
      end_valid   = 1'b1;
      end_request = sweep_request;
    end
  end

  // Completion selection: request ends first, then ready data in rotation
  assign end_eligible = request_end_pending_q;
  assign select_open = ready_q && (!job_valid_q || cpb_npt_job_ready);
  assign select_end = select_open && (end_eligible != '0);
  assign select_end_request = first_set(end_eligible);

  // Job for the completion buffer, with the byte range read from the piece table a cycle later
  always_comb begin
    job_next = '0;
    if (select_end) begin
      job_next.status_only = 1'b1;
      job_next.status      = end_job_status;
      job_next.stamp       = completer_pnum_next;
    end else begin
      job_next.status   = CPL_SC;
      job_next.poisoned = select_poisoned;
      job_next.slot     = select_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else if (select_end || select_data) begin
      job_valid_q <= 1'b1;
    end else if (cpb_npt_job_ready) begin
      job_valid_q <= 1'b0;
    end
  end

  gva_clock_gate u_job_gate (
      .clk        (clk),
      .enable     (select_end || select_data),
      .test_enable(1'b0),
      .clk_gated  (job_clk)
  );

  always_ff @(posedge job_clk) begin
    job_q           <= job_next;
    job_half_sent_q <= select_half_sent;
    job_split_q     <= select_split;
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

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requester_events_q <= '0;
    end else begin
      requester_events_q                    <= '0;
      requester_events_q[EVENT_CPL_TIMEOUT] <= sweep_fire;
      requester_events_q[EVENT_CPL_ERROR]   <= cpl_accept_error;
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
