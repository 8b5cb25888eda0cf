// Sealed read walker

module gva_np_seal_walk
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Sealed request at the queue head, held there until its last data read
    input  logic                                      take,
    // Only the header fields copied into sub-requests and the record fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_desc_t                                 take_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tag_index_t                                take_request,
    input  logic           [              PAGE_W-1:0] take_byte_start,
    input  logic           [                PAGE_W:0] take_byte_end,
    input  logic                                      max_read_128,
    input  logic           [              ADDR_W-1:0] metadata_base,
    input  logic           [       WINDOW_LOG2_W-1:0] metadata_size_log2,
    // State of the request and of the tags
    input  logic                                      abandon,
    input  logic                                      link_down,
    input  logic                                      tag_any,
    input  tag_index_t                                tag_next,
    input  logic           [            NUM_TAGS-1:0] tag_done_vector,
    input  logic                                      txo_room,
    input  logic                                      prev_sent,
    // Sub-request to issue
    output logic                                      walk_valid,
    output tag_index_t                                walk_request,
    output logic                                      walk_issue,
    output logic                                      walk_reissue,
    output tag_index_t                                walk_tag,
    output read_kind_e                                walk_kind,
    output logic                                      walk_chained,
    output logic                                      walk_last,
    output logic                                      walk_first,
    output logic                                      walk_head_pending,
    output tag_index_t                                walk_prev_tag,
    output logic                                      walk_done,
    output gva_desc_t                                 walk_desc,
    output logic           [       SLOT_OFFSET_W-1:0] range_start,
    output logic           [         SLOT_OFFSET_W:0] range_stop,
    output logic           [PAGE_W-SLOT_OFFSET_W-1:0] piece_block,
    output logic           [       SLOT_OFFSET_W-1:0] piece_start,
    output logic           [         SLOT_OFFSET_W:0] piece_stop,
    // Metadata slots
    output logic                                      meta_free,
    output tag_index_t                                meta_free_tag,
    input  tag_index_t                                line_tag,
    output logic           [         META_SLOT_W-1:0] line_meta_slot,
    // Record start toward the verifier
    output logic                                      npt_rd_record_valid,
    output gva_rd_record_t                            npt_rd_record,
    input  logic                                      rd_npt_record_ready
);

  localparam int unsigned RECORD_NUMBER_W = PAGE_W - SLOT_OFFSET_W;
  localparam int unsigned RECORDS = 2 ** RECORD_NUMBER_W;
  localparam int unsigned COUNT_W = RECORD_NUMBER_W + 1;
  localparam logic [SLOT_OFFSET_W:0] HALF = (SLOT_OFFSET_W + 1)'(SLOT_BYTES / 2);
  localparam logic [SLOT_OFFSET_W:0] FULL = (SLOT_OFFSET_W + 1)'(SLOT_BYTES);
  localparam int unsigned META_BYTES_W = 5;
  localparam logic [LENGTH_W-1:0] RECORD_DW = LENGTH_W'(SLOT_BYTES / 4);
  localparam logic [LENGTH_W-1:0] HALF_DW = LENGTH_W'(SLOT_BYTES / 8);

  // Request being walked
  logic                             valid_q;
  tag_index_t                       request_q;
  logic                             half_mode_q;
  logic       [RECORD_NUMBER_W-1:0] first_record_q;
  logic       [        COUNT_W-1:0] records_q;
  logic       [        COUNT_W-1:0] meta_next_q;
  logic       [        COUNT_W-1:0] data_next_q;
  logic       [        COUNT_W-1:0] half_next_q;
  tag_index_t                       record_tag_q     [   RECORDS];
  logic                             first_q;
  tag_index_t                       prev_tag_q;
  logic                             head_pending_q;

  // Metadata groups in flight, oldest first
  tag_index_t                       ring_tag_q       [META_SLOTS];
  logic       [     META_SLOTS-1:0] ring_valid_q;
  logic       [    META_SLOT_W-1:0] ring_head_q;
  logic       [    META_SLOT_W-1:0] ring_tail_q;
  logic       [      META_SLOT_W:0] ring_count_q;

  // Record start waiting for the verifier, on a tag held for it
  logic                             start_q;
  tag_index_t                       start_tag_q;

  logic                             stop;
  logic                             half_go;
  logic                             meta_go;
  logic                             start_go;
  logic                             record_fire;
  logic       [ RECORD_INDEX_W-1:0] walk_index;
  logic       [ RECORD_INDEX_W-1:0] meta_index;
  logic       [ RECORD_INDEX_W-1:0] data_index;
  logic       [                3:0] group_room;
  logic       [        COUNT_W-1:0] records_left;
  logic       [        COUNT_W-1:0] meta_count;
  logic                             group_end;
  logic       [RECORD_NUMBER_W-1:0] data_record;
  logic       [RECORD_NUMBER_W-1:0] half_record;
  tag_index_t                       half_tag;
  logic       [         ADDR_W-1:0] meta_mask;
  logic       [RECORD_NUMBER_W-1:0] take_last_record;
  // The DW address and the record number of the last byte are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [         ADDR_W-1:0] meta_address;
  logic       [           PAGE_W:0] take_last_byte;
  /* verilator lint_on UNUSEDSIGNAL */

  // Records of the new request
  assign take_last_byte = take_byte_end - 1'b1;
  assign take_last_record = take_last_byte[PAGE_W-1:SLOT_OFFSET_W];

  // Metadata group of the next record without metadata
  // One index adder serves both cursors: a record start holds the walk, so no metadata read is
  // issued while the data cursor is used
  assign walk_index = take_desc.record_index + RECORD_INDEX_W'(start_q ? data_next_q : meta_next_q);
  assign meta_index = walk_index;
  assign group_room = half_mode_q ? 4'd4 - {2'b00, meta_index[1:0]} : 4'd8 - {1'b0, meta_index[2:0]};
  assign records_left = records_q - meta_next_q;
  assign meta_count = (records_left < COUNT_W'(group_room)) ? records_left : COUNT_W'(group_room);

  // Metadata address of a record: the low m bits come from 32 times the index
  assign meta_mask = ~({ADDR_W{1'b1}} << metadata_size_log2);
  assign meta_address = (metadata_base & ~meta_mask) |
      ((ADDR_W'(meta_index) << META_BYTES_W) & meta_mask);

  // Record whose data read is next, and the last record of its group
  assign data_index = walk_index;
  assign data_record = first_record_q + data_next_q[RECORD_NUMBER_W-1:0];
  assign group_end = (half_mode_q ? (data_index[1:0] == 2'b11) : (data_index[2:0] == 3'b111)) ||
      (data_next_q + 1'b1 == records_q);

  // Record whose second half is next
  assign half_tag = record_tag_q[half_next_q[RECORD_NUMBER_W-1:0]];
  assign half_record = first_record_q + half_next_q[RECORD_NUMBER_W-1:0];

  // Pick the step: second half, then metadata read-ahead, then the next record start
  assign stop = abandon || link_down;
  assign half_go = valid_q && !stop && !start_q && half_mode_q && (half_next_q < data_next_q) &&
      tag_done_vector[half_tag] && txo_room;
  assign meta_go = valid_q && !stop && !start_q && !half_go && (meta_next_q < records_q) &&
      (ring_count_q < (META_SLOT_W + 1)'(META_SLOTS)) && tag_any && txo_room;
  assign start_go = valid_q && !stop && !start_q && !half_go && !meta_go &&
      (data_next_q < records_q) && (ring_count_q != '0) &&
      tag_done_vector[ring_tag_q[ring_head_q]] && tag_any && txo_room;

  // The data read leaves in the cycle the verifier takes the record start
  assign npt_rd_record_valid = start_q && !stop;
  assign record_fire = npt_rd_record_valid && rd_npt_record_ready;
  assign npt_rd_record = '{
          tag: start_tag_q,
          meta_slot: ring_head_q,
          position: data_index[GROUP_POSITION_W-1:0],
          context_id: take_desc.context_id,
          record_index: data_index
      };

  // Sub-request
  assign walk_valid = valid_q;
  assign walk_request = request_q;
  assign walk_issue = record_fire || meta_go;
  assign walk_reissue = half_go;
  assign walk_kind = meta_go ? READ_META : READ_DATA;
  assign walk_chained = record_fire;
  assign walk_last = (data_next_q + 1'b1 == records_q);
  assign walk_first = first_q;
  assign walk_head_pending = head_pending_q;
  assign walk_prev_tag = prev_tag_q;
  assign walk_done = half_mode_q ? (half_go && (half_next_q + 1'b1 == records_q)) :
      (record_fire && walk_last);

  // Tag of the step
  always_comb begin
    if (half_go) begin
      walk_tag = half_tag;
    end else if (start_q) begin
      walk_tag = start_tag_q;
    end else begin
      walk_tag = tag_next;
    end
  end

  // Address, length and slot range of the step
  // A metadata range starts at the record's place in its block of eight, so that the slot
  // offset equals address bits 7:0 as the completion check expects.
  always_comb begin
    walk_desc              = '0;
    walk_desc.hdr          = take_desc.hdr;
    walk_desc.pnum         = take_desc.pnum;
    walk_desc.hdr.first_be = 4'hF;
    walk_desc.hdr.last_be  = 4'hF;
    if (meta_go) begin
      walk_desc.hdr.address = meta_address[ADDR_W-1:2];
      walk_desc.hdr.length_dw = LENGTH_W'({meta_count, 3'b000});
      range_start = {meta_index[GROUP_POSITION_W-1:0], 5'd0};
      range_stop = {1'b0, range_start} + {meta_count[3:0], 5'd0};
    end else if (half_go) begin
      walk_desc.hdr.address = {take_desc.hdr.address[ADDR_W-1:PAGE_W], half_record, HALF[7:2]};
      walk_desc.hdr.length_dw = HALF_DW;
      range_start = HALF[SLOT_OFFSET_W-1:0];
      range_stop = FULL;
    end else begin
      walk_desc.hdr.address = {take_desc.hdr.address[ADDR_W-1:PAGE_W], data_record, 6'd0};
      walk_desc.hdr.length_dw = half_mode_q ? HALF_DW : RECORD_DW;
      range_start = '0;
      range_stop = half_mode_q ? HALF : FULL;
    end
  end

  // Requested bytes inside the record
  assign piece_block = data_record;
  assign piece_start = (data_next_q == '0) ? take_byte_start[SLOT_OFFSET_W-1:0] : '0;
  assign piece_stop = (data_next_q + 1'b1 != records_q) ? FULL :
      {(take_byte_end[SLOT_OFFSET_W-1:0] == '0), take_byte_end[SLOT_OFFSET_W-1:0]};

  // Metadata slot of a line, by its tag
  always_comb begin
    line_meta_slot = '0;
    for (int s = 0; s < META_SLOTS; s++) begin
      if (ring_valid_q[s] && (ring_tag_q[s] == line_tag)) begin
        line_meta_slot = META_SLOT_W'(s);
      end
    end
  end

  // The group is done when its last record has started
  assign meta_free = record_fire && group_end;
  assign meta_free_tag = ring_tag_q[ring_head_q];

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q        <= 1'b0;
      request_q      <= '0;
      half_mode_q    <= 1'b0;
      first_record_q <= '0;
      records_q      <= '0;
      meta_next_q    <= '0;
      data_next_q    <= '0;
      half_next_q    <= '0;
      first_q        <= 1'b0;
      prev_tag_q     <= '0;
      head_pending_q <= 1'b0;
      ring_valid_q   <= '0;
      ring_head_q    <= '0;
      ring_tail_q    <= '0;
      ring_count_q   <= '0;
      start_q        <= 1'b0;
      start_tag_q    <= '0;
    end else begin
      if (valid_q && prev_sent) begin
        head_pending_q <= 1'b1;
      end

      // Hold a free tag for the record start
      if (start_go) begin
        start_q     <= 1'b1;
        start_tag_q <= tag_next;
      end

      // Metadata read issued
      if (meta_go) begin
        ring_valid_q[ring_tail_q] <= 1'b1;
        ring_tail_q               <= ring_tail_q + 1'b1;
        ring_count_q              <= ring_count_q + 1'b1;
        meta_next_q               <= meta_next_q + meta_count;
      end

      // Data read issued with its record start
      if (record_fire) begin
        start_q        <= 1'b0;
        data_next_q    <= data_next_q + 1'b1;
        first_q        <= 1'b0;
        prev_tag_q     <= start_tag_q;
        head_pending_q <= 1'b0;
        if (group_end) begin
          ring_valid_q[ring_head_q] <= 1'b0;
          ring_head_q               <= ring_head_q + 1'b1;
          ring_count_q              <= ring_count_q - 1'b1;
        end
      end

      // Second half issued
      if (half_go) begin
        half_next_q <= half_next_q + 1'b1;
      end

      // Request done or ended
      if (walk_done || (valid_q && abandon)) begin
        valid_q      <= 1'b0;
        start_q      <= 1'b0;
        ring_valid_q <= '0;
        ring_head_q  <= '0;
        ring_tail_q  <= '0;
        ring_count_q <= '0;
      end

      // New request
      if (take) begin
        valid_q <= 1'b1;
        request_q <= take_request;
        half_mode_q <= max_read_128;
        first_record_q <= take_byte_start[PAGE_W-1:SLOT_OFFSET_W];
        records_q <= COUNT_W'(take_last_record - take_byte_start[PAGE_W-1:SLOT_OFFSET_W]) + 1'b1;
        meta_next_q <= '0;
        data_next_q <= '0;
        half_next_q <= '0;
        first_q <= 1'b1;
        head_pending_q <= 1'b0;
        start_q <= 1'b0;
      end
    end
  end

  // Tags of the metadata groups and of the records, written as they are issued
  always_ff @(posedge clk) begin
    if (meta_go) begin
      ring_tag_q[ring_tail_q] <= tag_next;
    end
    if (record_fire) begin
      record_tag_q[data_next_q[RECORD_NUMBER_W-1:0]] <= start_tag_q;
    end
  end

endmodule
