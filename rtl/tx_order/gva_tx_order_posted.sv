// Posted queue with write split

module gva_tx_order_posted
  import gva_pkg::*;
  import gva_tx_order_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 4,
    parameter int unsigned DATA_DEPTH = 64,
    parameter bit SIDE_IS_HOST = 1'b0
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    active,
    input  logic                                    link_down,
    input  size_code_e                              max_payload,
    input  logic                                    seal_txo_valid,
    input  gva_beat_t                               seal_txo_beat,
    // Routing fields of the descriptor are not needed on TX
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_desc_t                               seal_txo_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    txo_seal_ready,
    input  logic                                    copy_txo_valid,
    input  gva_beat_t                               copy_txo_beat,
    // Only the framing and header fields of an engine write are stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_desc_t                               copy_txo_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    txo_copy_ready,
    input  logic         [        WAIT_SOURCES-1:0] wait_valid,
    input  logic         [        WAIT_SOURCES-1:0] wait_done,
    input  logic                                    stage_local_end,
    input  logic                                    out_local_end,
    input  logic                                    out_local_step,
    output logic         [        WAIT_SOURCES-1:0] local_ok,
    output logic                                    posted_data_report,
    output logic                                    posted_data_local,
    input  logic                                    report_sent,
    output logic                                    txo_copy_meta_valid,
    output logic         [                     7:0] txo_copy_meta_tag,
    output logic                                    txo_copy_meta_flushed,
    output logic                                    posted_head_valid,
    output gva_txo_req_t                            posted_head_req,
    output logic         [       DATA_CREDIT_W-1:0] posted_head_credits,
    input  logic                                    sched_head_take,
    output logic                                    posted_data_valid,
    output logic                                    posted_data_eop,
    output logic                                    posted_data_nullify,
    output logic         [       DATA_CREDIT_W-1:0] posted_data_credits,
    input  logic                                    sched_data_take,
    output logic         [              DATA_W-1:0] posted_ram_data,
    output pnum_t                                   posted_pnum_issued,
    output logic                                    posted_drop_event,
    output logic         [$clog2(DESC_DEPTH+1)-1:0] posted_desc_count,
    output logic         [$clog2(DATA_DEPTH+1)-1:0] posted_data_count
);

  localparam int unsigned DescIndexW = $clog2(DESC_DEPTH);
  localparam int unsigned DataIndexW = $clog2(DATA_DEPTH);
  localparam int unsigned PieceW = LENGTH_W + 1;

  // Descriptor queue
  gva_txo_posted_entry_t entry_q[DESC_DEPTH];
  logic [DESC_DEPTH-1:0] tail_valid_q;
  logic [DESC_DEPTH-1:0] tail_nullify_q;
  logic [DataIndexW-1:0] tail_end_q[DESC_DEPTH];
  logic [DescIndexW:0] desc_write_q;
  logic [DescIndexW:0] desc_read_q;
  logic [DescIndexW-1:0] desc_head;
  logic desc_full;
  logic desc_empty;

  // Data ring
  logic [DataIndexW:0] data_write_q;
  logic [DataIndexW:0] data_read_q;
  logic data_full;

  // Merged input stream
  logic in_valid;
  gva_beat_t in_beat;
  // Routing fields of the descriptor are not needed on TX
  /* verilator lint_off UNUSEDSIGNAL */
  gva_desc_t in_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_local;
  logic in_ready;
  // The counts are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  local_stamp_t local_entered;
  local_stamp_t local_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic report_hold;

  // Input state
  logic in_open_q;
  logic in_drop_q;
  logic [DescIndexW-1:0] in_index_q;
  logic in_fire;
  logic in_first;
  logic store_sop;
  logic store_data;
  logic drop_beat;
  gva_txo_posted_entry_t in_entry;
  logic [PieceW-1:0] in_length;
  pnum_t pnum_accepted_q;
  pnum_t pnum_accepted_next;
  pnum_t pnum_issued_q;

  // Fate of the record's metadata write
  logic meta_doom;
  logic meta_drop;

  // Head and piece state
  gva_txo_posted_entry_t head;
  logic head_present;
  logic head_tail_valid;
  logic head_tail_nullify;
  logic [DataIndexW-1:0] head_tail_end;
  logic head_retire;
  logic streaming_q;
  logic piece_ready_q;
  logic piece_final_q;
  logic [PieceW-1:0] piece_offset_q;
  logic [PieceW-1:0] piece_length_q;
  logic [11:2] piece_address_q;
  logic [3:0] piece_first_be_q;
  logic [3:0] piece_last_be_q;
  logic [5:0] piece_beats_q;
  logic [5:0] beats_left_q;
  logic [PieceW-1:0] piece_limit;
  logic [PieceW-1:0] piece_start;
  logic [PieceW-1:0] piece_room;
  logic [PieceW-1:0] piece_remaining;
  logic [PieceW-1:0] piece_length;
  logic [11:2] piece_address;
  logic piece_final;
  logic piece_first;
  // Only the beat count is taken from the span
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PieceW:0] piece_span;
  /* verilator lint_on UNUSEDSIGNAL */
  logic piece_compute;
  logic data_fire;
  logic piece_done;
  logic entry_done;
  logic retire_take;

  // Queue levels
  assign desc_head = desc_read_q[DescIndexW-1:0];
  assign desc_empty = (desc_write_q == desc_read_q);
  assign desc_full = (desc_write_q[DescIndexW-1:0] == desc_read_q[DescIndexW-1:0]) &&
      (desc_write_q[DescIndexW] != desc_read_q[DescIndexW]);
  assign data_full = (data_write_q[DataIndexW-1:0] == data_read_q[DataIndexW-1:0]) &&
      (data_write_q[DataIndexW] != data_read_q[DataIndexW]);
  assign posted_desc_count = ($clog2(DESC_DEPTH + 1))'(desc_write_q - desc_read_q);
  assign posted_data_count = ($clog2(DATA_DEPTH + 1))'(data_write_q - data_read_q);

  // Merge engine writes with the posted stream at TLP boundaries
  if (SIDE_IS_HOST) begin : gen_no_merge
    logic unused_copy;

    assign unused_copy = ^{copy_txo_valid, copy_txo_beat};
    assign in_valid = seal_txo_valid;
    assign in_beat = seal_txo_beat;
    assign in_desc = seal_txo_desc;
    assign in_local = 1'b0;
    assign txo_seal_ready = in_ready;
    assign txo_copy_ready = 1'b0;
  end else begin : gen_merge
    logic owner_open_q;
    logic owner_local_q;
    logic last_local_q;
    logic want_seal;
    logic want_local;
    logic pick_local;
    logic select_local;

    assign want_seal = seal_txo_valid;
    assign want_local = copy_txo_valid;
    assign pick_local = want_local && (!want_seal || !last_local_q);
    assign select_local = owner_open_q ? owner_local_q : pick_local;

    assign in_valid = select_local ? copy_txo_valid : seal_txo_valid;
    assign in_beat = select_local ? copy_txo_beat : seal_txo_beat;
    assign in_local = select_local;
    // Keep each ready free of its own valid
    assign txo_seal_ready = in_ready && (owner_open_q ? !owner_local_q : !(want_local && !last_local_q));
    assign txo_copy_ready = in_ready && (owner_open_q ? owner_local_q : (!want_seal || !last_local_q));

    // Engine writes carry no posted number
    always_comb begin
      in_desc = seal_txo_desc;
      if (select_local) begin
        in_desc = copy_txo_desc;
        in_desc.last = 1'b0;
        in_desc.marker = 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owner_open_q  <= 1'b0;
        owner_local_q <= 1'b0;
        last_local_q  <= 1'b0;
      end else if (in_valid && in_ready) begin
        owner_open_q  <= !in_beat.eop;
        owner_local_q <= select_local;
        if (in_beat.sop) begin
          last_local_q <= select_local;
        end
      end
    end
  end

  // Take beats
  assign in_ready = active && (link_down || in_drop_q || meta_doom ||
      (in_open_q ? !data_full : !desc_full));
  assign in_fire = in_valid && in_ready;
  assign in_first = in_fire && !in_open_q && !in_drop_q;
  assign drop_beat = in_fire && (link_down || in_drop_q || meta_doom);
  assign meta_drop = in_first && meta_doom && !link_down;
  assign store_sop = in_fire && !drop_beat && !in_open_q;
  assign store_data = in_fire && !drop_beat && in_open_q;
  assign posted_drop_event = in_first && (link_down || meta_doom) && in_beat.sop && !in_desc.marker;

  // Follow the fate of a TLP that completes its record until the metadata write behind it
  // arrives. A link drop in between has dropped or flushed that TLP, because the outbound stage
  // offers the metadata write before the TLP can leave TX, so the metadata write is dropped too,
  // even after the link has come back.
  if (SIDE_IS_HOST) begin : gen_meta_fate
    logic record_end;
    logic meta_wait_q;
    logic meta_doom_q;

    assign record_end = !in_desc.last && !in_desc.marker;
    assign meta_doom  = meta_wait_q && meta_doom_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        meta_wait_q <= 1'b0;
        meta_doom_q <= 1'b0;
      end else if (in_first) begin
        meta_wait_q <= record_end;
        meta_doom_q <= record_end && link_down;
      end else if (meta_wait_q && link_down) begin
        meta_doom_q <= 1'b1;
      end
    end
  end else begin : gen_no_meta_fate
    assign meta_doom = 1'b0;
  end

  // Decode an arriving descriptor
  always_comb begin
    in_length              = full_length(in_desc.hdr.length_dw);
    in_entry.req.address   = in_desc.hdr.address;
    in_entry.req.length_dw = in_desc.hdr.length_dw;
    in_entry.req.first_be  = in_desc.hdr.first_be;
    in_entry.req.last_be   = in_desc.hdr.last_be;
    in_entry.req.tc        = in_desc.hdr.tc;
    in_entry.req.attr      = in_desc.hdr.attr;
    in_entry.req.poisoned  = in_desc.hdr.poisoned;
    in_entry.req.tag       = '0;
    // An engine write never sets last, so its entry's number is never read
    in_entry.pnum          = seal_txo_desc.pnum;
    in_entry.last          = in_desc.last;
    in_entry.retire_only   = in_desc.marker || in_beat.eop;
    in_entry.split         = in_length > payload_limit_dw(max_payload);
    in_entry.local_write   = in_local;
    in_entry.report        = SIDE_IS_HOST && in_desc.internal && in_desc.last && !in_desc.marker;
    in_entry.data_credits  = data_credits(in_length);
  end

  // Store descriptors on gated clocks
  for (genvar index = 0; index < DESC_DEPTH; index++) begin : gen_entry
    logic entry_clk;

    gva_clock_gate u_clock_gate (
        .clk        (clk),
        .enable     (store_sop && (desc_write_q[DescIndexW-1:0] == DescIndexW'(index))),
        .test_enable(1'b0),
        .clk_gated  (entry_clk)
    );

    gva_txo_posted_entry_t entry_hold_q;

    always_ff @(posedge entry_clk) begin
      entry_hold_q <= in_entry;
    end

    assign entry_q[index] = entry_hold_q;
  end

  // Record where each TLP ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_valid_q   <= '0;
      tail_nullify_q <= '0;
      for (int unsigned index = 0; index < DESC_DEPTH; index++) begin
        tail_end_q[index] <= '0;
      end
    end else if (link_down) begin
      tail_valid_q <= '0;
    end else begin
      if (store_sop) begin
        tail_valid_q[desc_write_q[DescIndexW-1:0]] <= 1'b0;
      end
      if (store_data && in_beat.eop) begin
        tail_valid_q[in_index_q]   <= 1'b1;
        tail_nullify_q[in_index_q] <= in_beat.nullify;
        tail_end_q[in_index_q]     <= data_write_q[DataIndexW-1:0];
      end
    end
  end

  // Track the arriving TLP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q       <= 1'b0;
      in_drop_q       <= 1'b0;
      in_index_q      <= '0;
      pnum_accepted_q <= '0;
    end else begin
      if (link_down && in_open_q) begin
        in_open_q <= 1'b0;
        in_drop_q <= !(in_fire && in_beat.eop);
      end else if (drop_beat) begin
        in_drop_q <= !in_beat.eop;
      end else if (store_sop) begin
        in_open_q  <= !in_beat.eop;
        in_index_q <= desc_write_q[DescIndexW-1:0];
      end else if (store_data && in_beat.eop) begin
        in_open_q <= 1'b0;
      end
      pnum_accepted_q <= pnum_accepted_next;
    end
  end

  // Count every number taken, stored or dropped
  always_comb begin
    pnum_accepted_next = pnum_accepted_q;
    if (in_fire && !in_open_q && !in_drop_q && in_desc.last) begin
      pnum_accepted_next = in_desc.pnum + 1'b1;
    end
  end

  // Head entry
  assign head = entry_q[desc_head];
  assign head_present = !desc_empty;
  assign head_tail_valid = tail_valid_q[desc_head];
  assign head_tail_nullify = tail_nullify_q[desc_head];
  assign head_tail_end = tail_end_q[desc_head];
  assign head_retire = head_present && !streaming_q &&
      (head.retire_only || (head_tail_valid && head_tail_nullify));

  // Piece geometry of a split write
  assign piece_limit = payload_limit_dw(max_payload);
  assign piece_first = (piece_offset_q == '0);
  assign piece_start = PieceW'(head.req.address[8:2]) + piece_offset_q;
  assign piece_room = piece_limit - (piece_start & (piece_limit - 1'b1));
  assign piece_remaining = full_length(head.req.length_dw) - piece_offset_q;
  assign piece_final = (piece_remaining <= piece_room);
  assign piece_length = piece_final ? piece_remaining : piece_room;
  assign piece_address = head.req.address[11:2] + 10'(piece_offset_q);
  assign piece_span = (PieceW + 1)'(piece_address[3:2]) + (PieceW + 1)'(piece_length) +
      (PieceW + 1)'(3);
  assign piece_compute = head_present && head.split && !head.retire_only && head_tail_valid &&
      !head_tail_nullify && !streaming_q && !piece_ready_q;

  // Latch the next piece
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_ready_q    <= 1'b0;
      piece_final_q    <= 1'b0;
      piece_length_q   <= '0;
      piece_address_q  <= '0;
      piece_first_be_q <= '0;
      piece_last_be_q  <= '0;
      piece_beats_q    <= '0;
    end else if (link_down) begin
      piece_ready_q <= 1'b0;
    end else if (piece_compute) begin
      piece_ready_q <= 1'b1;
      piece_final_q <= piece_final;
      piece_length_q <= piece_length;
      piece_address_q <= piece_address;
      piece_beats_q <= piece_span[7:2];
      piece_first_be_q <= (piece_first ? head.req.first_be : 4'hF) &
          ((piece_final && piece_length == PieceW'(1)) ? head.req.last_be : 4'hF);
      piece_last_be_q  <= (piece_length == PieceW'(1)) ? 4'h0 :
          (piece_final ? head.req.last_be : 4'hF);
    end else if (piece_done) begin
      piece_ready_q <= 1'b0;
    end
  end

  // Header offered to the scheduler
  // A metadata write waits while flushed reports drain ahead of it
  assign posted_head_valid = head_present && !streaming_q && !head_retire &&
      (!head.split || piece_ready_q) && !(head.report && report_hold);
  always_comb begin
    posted_head_req     = head.req;
    posted_head_credits = head.data_credits;
    if (head.split) begin
      posted_head_req.address[11:2] = piece_address_q;
      posted_head_req.length_dw     = LENGTH_W'(piece_length_q);
      posted_head_req.first_be      = piece_first_be_q;
      posted_head_req.last_be       = piece_last_be_q;
      posted_head_credits           = data_credits(piece_length_q);
    end
  end

  // Data beats of the piece in flight
  assign posted_data_valid = streaming_q && (data_read_q != data_write_q);
  assign posted_data_eop = head.split ? (beats_left_q == 6'd1) :
      (head_tail_valid && head_tail_end == data_read_q[DataIndexW-1:0]);
  assign posted_data_nullify = !head.split && head_tail_nullify;
  assign posted_data_report = head.report && (!head.split || piece_final_q);
  assign posted_data_local = head.local_write && (!head.split || piece_final_q);
  assign posted_data_credits = posted_head_credits;
  assign data_fire = sched_data_take && posted_data_valid;
  assign piece_done = data_fire && posted_data_eop;
  assign entry_done = piece_done && (!head.split || piece_final_q);
  assign retire_take = head_retire;

  // Stream state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming_q    <= 1'b0;
      beats_left_q   <= '0;
      piece_offset_q <= '0;
    end else if (link_down) begin
      streaming_q    <= 1'b0;
      piece_offset_q <= '0;
    end else begin
      if (sched_head_take && posted_head_valid) begin
        streaming_q  <= 1'b1;
        beats_left_q <= piece_beats_q;
      end else if (data_fire) begin
        beats_left_q <= beats_left_q - 1'b1;
        if (posted_data_eop) begin
          streaming_q <= 1'b0;
        end
      end
      if (entry_done) begin
        piece_offset_q <= '0;
      end else if (piece_done) begin
        piece_offset_q <= piece_offset_q + piece_length_q;
      end
    end
  end

  // Queue pointers and retired numbers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_write_q  <= '0;
      desc_read_q   <= '0;
      data_write_q  <= '0;
      data_read_q   <= '0;
      pnum_issued_q <= '0;
    end else if (link_down) begin
      desc_write_q  <= '0;
      desc_read_q   <= '0;
      data_write_q  <= '0;
      data_read_q   <= '0;
      pnum_issued_q <= pnum_accepted_next;
    end else begin
      if (store_sop) begin
        desc_write_q <= desc_write_q + 1'b1;
      end
      if (store_data) begin
        data_write_q <= data_write_q + 1'b1;
      end
      if (entry_done || retire_take) begin
        desc_read_q <= desc_read_q + 1'b1;
      end
      if (data_fire) begin
        data_read_q <= data_read_q + 1'b1;
      end else if (retire_take && !head.retire_only) begin
        data_read_q <= {data_read_q[DataIndexW] ^ (head_tail_end < data_read_q[DataIndexW-1:0]),
                        head_tail_end} + 1'b1;
      end
      if ((entry_done && head.last) || (retire_take && head.last)) begin
        pnum_issued_q <= head.pnum + 1'b1;
      end else if (meta_drop) begin
        pnum_issued_q <= pnum_accepted_next;
      end
    end
  end

  assign posted_pnum_issued = pnum_issued_q;

  // Count engine writes as they enter and as they leave or are flushed
  logic local_enter;
  logic local_leave;

  assign local_enter = in_fire && in_local && in_beat.sop;
  assign local_leave = (entry_done || retire_take) && head.local_write;

  if (SIDE_IS_HOST) begin : gen_no_local
    logic unused_local;

    assign unused_local = ^{local_enter, local_entered, local_leave, wait_valid, wait_done,
                            stage_local_end, out_local_end, out_local_step};
    assign local_entered = '0;
    assign local_done = '0;
    assign local_ok = '1;
  end else begin : gen_local
    // Count at most the engine writes in the descriptor queue, the issue stage and the output
    // register, because the stamps differ by at most the queue depth
    localparam int unsigned WaitW = $clog2(DESC_DEPTH + 3);
    typedef logic [WaitW-1:0] wait_count_t;

    local_stamp_t entered_q;
    local_stamp_t done_q;
    wait_count_t  outstanding;
    wait_count_t  outstanding_out;
    logic         local_step;

    assign local_entered = entered_q;
    assign local_done = done_q;
    assign local_step = !link_down && local_leave;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entered_q <= '0;
        done_q    <= '0;
      end else begin
        entered_q <= entered_q + local_stamp_t'(local_enter);
        if (link_down) begin
          done_q <= entered_q + local_stamp_t'(local_enter);
        end else if (local_leave) begin
          done_q <= done_q + 1'b1;
        end
      end
    end

    // Interrupts leave beside the TX stream, so they also wait for the engine writes between
    // the issue stage and the controller
    assign outstanding = WaitW'(entered_q - done_q);
    assign outstanding_out = outstanding + WaitW'(stage_local_end) + WaitW'(out_local_end);

    // Count down the writes ahead of each held source, which never wraps
    for (genvar source = 0; source < WAIT_SOURCES; source++) begin : gen_source
      logic        seen_q;
      wait_count_t wait_q;
      wait_count_t wait_now;
      wait_count_t source_outstanding;
      logic        source_step;

      if (source == WAIT_IRQ) begin : gen_out
        assign source_outstanding = outstanding_out;
        assign source_step = out_local_step;
      end else begin : gen_issue
        assign source_outstanding = outstanding;
        assign source_step = local_step;
      end

      assign wait_now = seen_q ? wait_q : source_outstanding;
      assign local_ok[source] = (wait_now == '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seen_q <= 1'b0;
          wait_q <= '0;
        end else begin
          seen_q <= wait_valid[source] && !wait_done[source];
          if (link_down || (wait_now == '0)) begin
            wait_q <= '0;
          end else begin
            wait_q <= wait_now - WaitW'(source_step);
          end
        end
      end
    end
  end

  // Report each engine metadata write once, in the order taken, as sent or flushed
  if (SIDE_IS_HOST) begin : gen_report
    localparam int unsigned ReportDepth = 8;
    localparam int unsigned ReportCountW = $clog2(ReportDepth + 1);

    logic                    report_take;
    logic                    report_drop;
    logic                    report_pop;
    logic                    report_flush;
    logic                    report_valid;
    logic [             7:0] report_tag;
    logic [ReportCountW-1:0] report_count;
    logic [ReportCountW-1:0] report_count_next;
    logic [ReportCountW-1:0] flush_left_q;
    logic                    meta_valid_q;
    logic [             7:0] meta_tag_q;
    logic                    meta_flushed_q;

    logic                    report_open_q;
    logic [             7:0] report_open_tag_q;
    logic [             7:0] report_take_tag;

    // Queue the report at the write's eop, so that a flush never reports it before the outbound
    // stage has reported the record sealed one cycle after handing over that eop
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        report_open_q     <= 1'b0;
        report_open_tag_q <= '0;
      end else if (in_fire && in_beat.sop) begin
        report_open_q     <= in_entry.report;
        report_open_tag_q <= in_desc.hdr.tag;
      end
    end

    assign report_take = in_fire && in_beat.eop && (in_beat.sop ? in_entry.report : report_open_q);
    assign report_take_tag = in_beat.sop ? in_desc.hdr.tag : report_open_tag_q;
    assign report_drop = report_take && drop_beat;
    assign report_flush = (flush_left_q != '0);
    assign report_hold = report_flush;
    assign report_pop = report_flush || report_sent;
    assign report_count_next = report_count + ReportCountW'(report_take) - ReportCountW'(report_pop);

    gva_fifo #(
        .WIDTH(8),
        .DEPTH(ReportDepth)
    ) u_report_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (1'b0),
        .push_valid(report_take),
        // Six writes at most are between the input and the output register
        /* verilator lint_off PINCONNECTEMPTY */
        .push_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .push_data (report_take_tag),
        .pop_valid (report_valid),
        .pop_ready (report_pop),
        .pop_data  (report_tag),
        .count     (report_count)
    );

    // Mark every write still held as flushed while the link is down
    // A write that ends dropped after the link has come back is flushed too. Every report ahead of
    // it is then still waiting to be flushed, so the count stays in order.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_left_q   <= '0;
        meta_valid_q   <= 1'b0;
        meta_tag_q     <= '0;
        meta_flushed_q <= 1'b0;
      end else begin
        if (link_down) begin
          flush_left_q <= report_count_next;
        end else if (report_flush || report_drop) begin
          flush_left_q <= flush_left_q - ReportCountW'(report_flush) + ReportCountW'(report_drop);
        end
        meta_valid_q   <= report_pop && report_valid;
        meta_tag_q     <= report_tag;
        meta_flushed_q <= report_flush;
      end
    end

    assign txo_copy_meta_valid   = meta_valid_q;
    assign txo_copy_meta_tag     = meta_tag_q;
    assign txo_copy_meta_flushed = meta_flushed_q;
  end else begin : gen_no_report
    logic unused_report;

    assign unused_report = report_sent;
    assign report_hold = 1'b0;
    assign txo_copy_meta_valid = 1'b0;
    assign txo_copy_meta_tag = '0;
    assign txo_copy_meta_flushed = 1'b0;
  end

  // Payload store
  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DATA_DEPTH),
      .MACRO("fakeregfile_64x64")
  ) u_data_ram (
      .clk         (clk),
      .write_enable(store_data),
      .write_addr  (data_write_q[DataIndexW-1:0]),
      .write_data  (in_beat.data),
      .read_enable (data_fire),
      .read_addr   (data_read_q[DataIndexW-1:0]),
      .read_data   (posted_ram_data)
  );

endmodule
