// Posted queue with write split

module gva_tx_order_posted
  import gva_pkg::*;
  import gva_tx_order_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 4,
    parameter int unsigned DATA_DEPTH = 64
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

  // Input state
  logic in_open_q;
  logic in_drop_q;
  logic [DescIndexW-1:0] in_index_q;
  logic seal_fire;
  logic store_sop;
  logic store_data;
  logic drop_beat;
  gva_txo_posted_entry_t in_entry;
  logic [PieceW-1:0] in_length;
  pnum_t pnum_accepted_q;
  pnum_t pnum_accepted_next;
  pnum_t pnum_issued_q;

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

  // Take beats
  assign txo_seal_ready = active && (link_down || in_drop_q || (in_open_q ? !data_full : !desc_full));
  assign seal_fire = seal_txo_valid && txo_seal_ready;
  assign drop_beat = seal_fire && (link_down || in_drop_q);
  assign store_sop = seal_fire && !drop_beat && !in_open_q;
  assign store_data = seal_fire && !drop_beat && in_open_q;
  assign posted_drop_event = seal_fire && link_down && !in_drop_q && !in_open_q &&
      seal_txo_beat.sop && !seal_txo_desc.marker;

  // Decode an arriving descriptor
  always_comb begin
    in_length              = full_length(seal_txo_desc.hdr.length_dw);
    in_entry.req.address   = seal_txo_desc.hdr.address;
    in_entry.req.length_dw = seal_txo_desc.hdr.length_dw;
    in_entry.req.first_be  = seal_txo_desc.hdr.first_be;
    in_entry.req.last_be   = seal_txo_desc.hdr.last_be;
    in_entry.req.tc        = seal_txo_desc.hdr.tc;
    in_entry.req.attr      = seal_txo_desc.hdr.attr;
    in_entry.req.poisoned  = seal_txo_desc.hdr.poisoned;
    in_entry.req.tag       = '0;
    in_entry.pnum          = seal_txo_desc.pnum;
    in_entry.last          = seal_txo_desc.last;
    in_entry.retire_only   = seal_txo_desc.marker || seal_txo_beat.eop;
    in_entry.split         = in_length > payload_limit_dw(max_payload);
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
      if (store_data && seal_txo_beat.eop) begin
        tail_valid_q[in_index_q]   <= 1'b1;
        tail_nullify_q[in_index_q] <= seal_txo_beat.nullify;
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
        in_drop_q <= !(seal_fire && seal_txo_beat.eop);
      end else if (drop_beat) begin
        in_drop_q <= !seal_txo_beat.eop;
      end else if (store_sop) begin
        in_open_q  <= !seal_txo_beat.eop;
        in_index_q <= desc_write_q[DescIndexW-1:0];
      end else if (store_data && seal_txo_beat.eop) begin
        in_open_q <= 1'b0;
      end
      pnum_accepted_q <= pnum_accepted_next;
    end
  end

  // Count every number taken, stored or dropped
  always_comb begin
    pnum_accepted_next = pnum_accepted_q;
    if (seal_fire && !in_open_q && !in_drop_q && seal_txo_desc.last) begin
      pnum_accepted_next = seal_txo_desc.pnum + 1'b1;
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
  assign posted_head_valid = head_present && !streaming_q && !head_retire &&
      (!head.split || piece_ready_q);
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
      end
    end
  end

  assign posted_pnum_issued = pnum_issued_q;

  // Payload store
  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DATA_DEPTH),
      .MACRO("fakeregfile_64x64")
  ) u_data_ram (
      .clk         (clk),
      .write_enable(store_data),
      .write_addr  (data_write_q[DataIndexW-1:0]),
      .write_data  (seal_txo_beat.data),
      .read_enable (data_fire),
      .read_addr   (data_read_q[DataIndexW-1:0]),
      .read_data   (posted_ram_data)
  );

endmodule
