// Inbound piece intake
module gva_seal_inbound_intake
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_seal_inbound_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    localparam int unsigned BUFFER_W = $clog2(NUM_HOLD_BUFFERS),
    localparam int unsigned RECORD_WORDS = RECORD_BYTES / (WORD_W / 8),
    localparam int unsigned WORD_INDEX_W = $clog2(RECORD_WORDS),
    localparam int unsigned RECORD_OFFSET_W = $clog2(RECORD_BYTES),
    localparam int unsigned RECORD_ADDR_W = ADDR_W - RECORD_OFFSET_W,
    localparam int unsigned RECORD_QUARTERS = RECORD_BYTES / QUARTER_BYTES,
    localparam type buffer_t = logic [BUFFER_W-1:0],
    localparam type word_index_t = logic [WORD_INDEX_W-1:0],
    localparam type record_addr_t = logic [RECORD_ADDR_W-1:0],
    localparam type quarter_mask_t = logic [RECORD_QUARTERS-1:0],
    localparam type ticket_t = struct packed {
      logic    release_record;
      buffer_t buffer;
      pnum_t   pnum;
      logic    last;
    }
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // Posted stream from rx_parse
    input  logic      rxp_seal_valid,
    input  gva_beat_t rxp_seal_beat,
    input  gva_desc_t rxp_seal_desc,
    output logic      seal_rxp_ready,

    input logic [NUM_CONTEXTS-1:0] ctx_quarantined,

    // Buffer table
    output context_t                           query_context,
    output logic          [RECORD_INDEX_W-1:0] query_index,
    input  logic                               query_hit,
    input  buffer_t                            query_buffer,
    input  logic                               free_any,
    input  buffer_t                            free_buffer,
    input  logic                               busy_any,
    output logic                               alloc_valid,
    output buffer_t                            alloc_buffer,
    output buffer_t                            fill_buffer,
    output quarter_mask_t                      fill_set_quarters,
    output quarter_mask_t                      fill_clear_quarters,
    output logic                               fill_set_metadata,
    output logic                               fill_valid,
    input  logic                               fill_open,
    input  logic                               fill_closes,
    output logic                               abandon_valid,
    output buffer_t                            abandon_buffer,

    // Tickets and verify queue
    output logic    ticket_push_valid,
    input  logic    ticket_push_ready,
    output ticket_t ticket_push,
    output logic    verify_push_valid,
    output buffer_t verify_push_buffer,

    // Plain TLPs and markers toward the output
    output logic                   pass_valid,
    output gva_beat_t              pass_beat,
    input  logic                   pass_ready,
    output logic      [DATA_W-1:0] pass_data,
    output gva_desc_t              pass_desc,

    // Buffer word and field writes
    output logic                       word_write_valid,
    output buffer_t                    word_write_buffer,
    output word_index_t                word_write_word,
    output logic         [ WORD_W-1:0] word_write_data,
    output logic                       address_write_valid,
    output buffer_t                    address_write_buffer,
    output record_addr_t               address_write_data,
    output logic                       meta_write_valid,
    output buffer_t                    meta_write_buffer,
    output record_meta_t               meta_write_data,
    output logic         [BLOCK_W-1:0] tag_write_data,

    // Drops
    output logic                 drop_now,
    output logic                 drop_event_valid,
    output logic           [3:0] drop_event_cause,
    output context_t             drop_event_context,
    output gva_error_log_t       seal_svc_error
);

  typedef enum logic [2:0] {
    MODE_IDLE = 3'd0,
    MODE_PASS = 3'd1,
    MODE_DATA = 3'd2,
    MODE_META = 3'd3,
    MODE_DROP = 3'd4
  } mode_e;

  localparam int unsigned BEAT_COUNT_W = 5;

  // Input register
  logic      in_valid_q;
  gva_beat_t in_beat_q;
  gva_desc_t in_desc_q;
  logic      in_take;
  logic      in_fire;

  assign seal_rxp_ready = running && (!in_valid_q || in_take);
  assign in_fire = rxp_seal_valid && seal_rxp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else if (in_fire || in_take) begin
      in_valid_q <= in_fire;
    end
  end

  // Gate the clock of the beat and descriptor registers instead of a hold mux on every bit
  logic beat_clk;
  logic desc_clk;

  gva_clock_gate u_beat_gate (
      .clk        (clk),
      .enable     (in_fire),
      .test_enable(1'b0),
      .clk_gated  (beat_clk)
  );

  gva_clock_gate u_desc_gate (
      .clk        (clk),
      .enable     (in_fire && rxp_seal_beat.sop),
      .test_enable(1'b0),
      .clk_gated  (desc_clk)
  );

  always_ff @(posedge beat_clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_q <= '0;
    end else begin
      in_beat_q <= rxp_seal_beat;
    end
  end

  always_ff @(posedge desc_clk or negedge rst_n) begin
    if (!rst_n) begin
      in_desc_q <= '0;
    end else begin
      in_desc_q <= rxp_seal_desc;
    end
  end

  // Copy each beat and descriptor into register files as they arrive. The two entries alternate,
  // so the entry of the beat in the input register is never the one that the next beat writes in
  // the same cycle.
  logic beat_write_q;
  logic sop_write_q;
  logic sop_arrives;

  assign sop_arrives = in_fire && rxp_seal_beat.sop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_write_q <= 1'b0;
      sop_write_q  <= 1'b0;
    end else begin
      if (in_fire) begin
        beat_write_q <= !beat_write_q;
      end
      if (sop_arrives) begin
        sop_write_q <= !sop_write_q;
      end
    end
  end

  // Piece state
  mode_e mode_q;
  mode_e mode;
  buffer_t buffer_q;
  logic unit_open_q;
  logic [BEAT_COUNT_W-1:0] beat_q;
  quarter_mask_t quarters_q;

  // Classify the TLP at sop
  logic sop;
  logic eop;
  logic is_data;
  logic is_meta;
  logic is_pass;
  logic poisoned;
  logic data_rules_ok;
  logic meta_rules_ok;
  logic rules_ok;
  logic quarantined;
  logic [2:0] data_start_quarter;
  logic [2:0] data_quarter_count;
  logic [4:0] meta_units;
  quarter_mask_t data_quarters;

  assign sop = in_beat_q.sop;
  assign eop = in_beat_q.eop;
  assign is_data = !in_desc_q.marker && (in_desc_q.verdict == VERDICT_SEALED);
  assign is_meta = !in_desc_q.marker && (in_desc_q.verdict == VERDICT_METADATA);
  assign is_pass = !is_data && !is_meta;
  assign poisoned = in_desc_q.hdr.poisoned;
  assign quarantined = ctx_quarantined[in_desc_q.context_id[CONTEXT_W-1:0]];

  // Check the rules of a data piece. The quarter bits of the address above a smaller record
  // belong to the record index.
  assign data_start_quarter = {1'b0, in_desc_q.hdr.address[7:6]} & 3'(RECORD_QUARTERS - 1);
  assign data_quarter_count = 3'(in_desc_q.hdr.length_dw[LENGTH_W-1:4]);
  assign data_rules_ok = (in_desc_q.hdr.kind == KIND_MWR) && (in_desc_q.hdr.address[5:2] == '0) &&
      (in_desc_q.hdr.length_dw[3:0] == '0) && (in_desc_q.hdr.length_dw != '0) &&
      (in_desc_q.hdr.length_dw <= LENGTH_W'(RECORD_BYTES / 4)) &&
      (data_start_quarter + data_quarter_count <= 3'(RECORD_QUARTERS)) &&
      (in_desc_q.hdr.first_be == 4'hF) && (in_desc_q.hdr.last_be == 4'hF);

  // A record of one quarter starts every piece at quarter 0, so lint finds the first compare
  // constant at that size
  /* verilator lint_off UNSIGNED */
  always_comb begin
    data_quarters = '0;
    for (int unsigned quarter = 0; quarter < RECORD_QUARTERS; quarter++) begin
      data_quarters[quarter] = (3'(quarter) >= data_start_quarter) &&
          (3'(quarter) < data_start_quarter + data_quarter_count);
    end
  end
  /* verilator lint_on UNSIGNED */

  // Check the rules of a metadata piece
  assign meta_units = 5'(in_desc_q.hdr.length_dw[LENGTH_W-1:3]);
  assign meta_rules_ok = in_desc_q.sealed && (in_desc_q.hdr.kind == KIND_MWR) && (in_desc_q.hdr.address[4:2] == '0) &&
      (in_desc_q.hdr.length_dw[2:0] == '0) && (in_desc_q.hdr.length_dw != '0) &&
      (in_desc_q.hdr.length_dw <= LENGTH_W'(16 * METADATA_BYTES / 4)) &&
      (5'(in_desc_q.record_index[3:0]) + meta_units <= 5'd16) &&
      (in_desc_q.hdr.first_be == 4'hF) && (in_desc_q.hdr.last_be == 4'hF);

  assign rules_ok = is_data ? data_rules_ok : meta_rules_ok;

  // Mode of the current beat
  always_comb begin
    mode = mode_q;
    if (sop) begin
      if (is_pass) begin
        mode = MODE_PASS;
      end else if (poisoned || !rules_ok || quarantined || eop) begin
        mode = MODE_DROP;
      end else if (is_data) begin
        mode = MODE_DATA;
      end else begin
        mode = MODE_META;
      end
    end
  end

  // Record index of this beat
  logic [3:0] unit_index;
  logic meta_first_beat;
  logic meta_second_beat;
  logic needs_buffer;
  logic hold_full;
  logic stall_buffer;

  assign unit_index = in_desc_q.record_index[3:0] + 4'(beat_q[BEAT_COUNT_W-1:1]);
  assign query_context = in_desc_q.context_id;
  assign query_index = (mode_q == MODE_META && !sop) ?
      {in_desc_q.record_index[RECORD_INDEX_W-1:4], unit_index} : in_desc_q.record_index;

  assign meta_first_beat = (mode == MODE_META) && !sop && !beat_q[0];
  assign meta_second_beat = (mode == MODE_META) && !sop && beat_q[0];
  assign needs_buffer = ((mode == MODE_DATA) && sop) || (meta_first_beat && !eop);
  assign hold_full = needs_buffer && !query_hit && !free_any && !busy_any;
  assign stall_buffer = needs_buffer && !query_hit && !free_any && busy_any;

  // Ticket at the end of a piece, or a record closed by metadata
  logic data_end;
  logic closes;
  logic ticket_needed;

  assign data_end = (mode == MODE_DATA) && !sop && eop;
  assign fill_buffer = buffer_q;
  assign fill_set_quarters = (data_end && !in_beat_q.nullify) ? quarters_q : '0;
  assign fill_clear_quarters = (data_end && in_beat_q.nullify) ? quarters_q : '0;
  assign fill_set_metadata = meta_second_beat && unit_open_q && !in_beat_q.nullify;
  assign closes = (data_end || (meta_second_beat && unit_open_q)) && fill_closes;
  assign ticket_needed = closes || (eop && (mode != MODE_PASS));

  always_comb begin
    ticket_push = '0;
    ticket_push.release_record = closes;
    ticket_push.buffer = buffer_q;
    ticket_push.pnum = in_desc_q.pnum;
    ticket_push.last = eop;
  end

  // Take the beat
  always_comb begin
    in_take = 1'b0;
    if (in_valid_q) begin
      if (mode == MODE_PASS) begin
        in_take = pass_ready;
      end else if (stall_buffer) begin
        in_take = 1'b0;
      end else begin
        in_take = !ticket_needed || ticket_push_ready;
      end
    end
  end

  assign ticket_push_valid = in_valid_q && in_take && ticket_needed;
  assign verify_push_valid = in_valid_q && in_take && closes;
  assign verify_push_buffer = buffer_q;
  assign fill_valid = in_valid_q && in_take && (data_end || meta_second_beat);

  // Allocate on a miss
  assign alloc_valid = in_valid_q && in_take && needs_buffer && !query_hit && free_any;
  assign alloc_buffer = free_buffer;

  // Abandon the open record of a poisoned piece
  assign abandon_valid = in_valid_q && in_take && sop && !is_pass && poisoned && query_hit;
  assign abandon_buffer = query_buffer;

  // Plain TLPs and markers pass unchanged
  assign pass_valid = in_valid_q && (mode == MODE_PASS);
  assign pass_beat = in_beat_q;

  // Track the piece
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q      <= MODE_IDLE;
      buffer_q    <= '0;
      unit_open_q <= 1'b0;
      beat_q      <= '0;
      quarters_q  <= '0;
    end else if (in_valid_q && in_take) begin
      mode_q <= eop ? MODE_IDLE : mode;
      if (hold_full) begin
        mode_q <= eop ? MODE_IDLE : MODE_DROP;
      end
      if (sop) begin
        beat_q     <= '0;
        quarters_q <= data_quarters;
      end else begin
        beat_q <= beat_q + 1'b1;
      end
      if (needs_buffer) begin
        buffer_q    <= query_hit ? query_buffer : free_buffer;
        unit_open_q <= query_hit || free_any;
      end
    end
  end

  // Write buffer words two beats at a time. The first beat of a pair, or the counter and epoch
  // of a metadata unit, is read back from its copy as it is taken and stays at the RAM port for
  // the second beat.
  logic [DATA_W-1:0] pair_low;

  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(2),
      .MACRO("fakeregfile_32x46")
  ) u_pair (
      .clk         (clk),
      .write_enable(in_fire),
      .write_addr  (beat_write_q),
      .write_data  (rxp_seal_beat.data),
      .read_enable (in_valid_q && in_take && !beat_q[0]),
      .read_addr   (!beat_write_q),
      .read_data   (pair_low)
  );

  assign word_write_valid = in_valid_q && in_take && (mode == MODE_DATA) && !sop && beat_q[0] &&
      fill_open;
  assign word_write_buffer = buffer_q;
  assign word_write_word = word_index_t'({data_start_quarter, 1'b0}) +
      word_index_t'(beat_q[BEAT_COUNT_W-1:1]);
  assign word_write_data = {in_beat_q.data, pair_low};

  // Record address from data pieces
  assign address_write_valid = in_valid_q && in_take && (mode == MODE_DATA) && sop &&
      (query_hit || free_any);
  assign address_write_buffer = query_hit ? query_buffer : free_buffer;
  assign address_write_data = in_desc_q.hdr.address[ADDR_W-1:RECORD_OFFSET_W];

  assign meta_write_valid = in_valid_q && in_take && meta_second_beat && unit_open_q && fill_open &&
      !in_beat_q.nullify;
  assign meta_write_buffer = buffer_q;
  assign meta_write_data = '{counter: pair_low[63:0], epoch: pair_low[95:64]};
  assign tag_write_data = beat_to_block(in_beat_q.data);

  // Drop causes
  logic drop_sop;
  logic [3:0] drop_cause;

  assign drop_sop = sop && !is_pass;
  always_comb begin
    drop_now   = 1'b0;
    drop_cause = 4'(EVENT_SEALED_DROP);
    if (in_valid_q && in_take) begin
      if (drop_sop && poisoned) begin
        drop_now   = 1'b1;
        drop_cause = 4'(EVENT_POISON_DROP);
      end else if (drop_sop && (!rules_ok || quarantined || eop)) begin
        drop_now = 1'b1;
      end else if (hold_full) begin
        drop_now   = 1'b1;
        drop_cause = 4'(EVENT_HOLD_FULL_DROP);
      end
    end
  end

  // Count and log drops
  logic       error_valid_q;
  logic [3:0] error_cause_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q      <= 1'b0;
      error_cause_q      <= 4'(EVENT_SEALED_DROP);
      drop_event_context <= '0;
    end else begin
      error_valid_q <= drop_now;
      if (drop_now) begin
        error_cause_q      <= drop_cause;
        drop_event_context <= in_desc_q.context_id;
      end
    end
  end

  // A drop reads the header out for the error log, and a plain TLP leaves from the copies, so
  // the output stage needs no register for its data or descriptor.
  logic              pass_take;
  logic [DATA_W-1:0] error_header;

  assign pass_take = pass_valid && pass_ready;

  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(2),
      .MACRO("fakeregfile_32x46")
  ) u_header (
      .clk         (clk),
      .write_enable(sop_arrives),
      .write_addr  (sop_write_q),
      .write_data  (rxp_seal_beat.data),
      .read_enable (drop_now),
      .read_addr   (!sop_write_q),
      .read_data   (error_header)
  );

  gva_ram_1r1w #(
      .WIDTH($bits(gva_desc_t)),
      .DEPTH(2),
      .MACRO("fakeregfile_32x46")
  ) u_pass_desc (
      .clk         (clk),
      .write_enable(sop_arrives),
      .write_addr  (sop_write_q),
      .write_data  (rxp_seal_desc),
      .read_enable (pass_take && sop),
      .read_addr   (!sop_write_q),
      .read_data   (pass_desc)
  );

  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(2),
      .MACRO("fakeregfile_32x46")
  ) u_pass_data (
      .clk         (clk),
      .write_enable(in_fire),
      .write_addr  (beat_write_q),
      .write_data  (rxp_seal_beat.data),
      .read_enable (pass_take),
      .read_addr   (!beat_write_q),
      .read_data   (pass_data)
  );

  // Fields that only plain TLPs carry leave through the descriptor RAM
  logic unused_fields;
  assign unused_fields = ^{in_desc_q.bar, in_desc_q.window, in_desc_q.segment, in_desc_q.last,
      in_desc_q.internal};

  assign drop_event_valid = error_valid_q;
  assign drop_event_cause = error_cause_q;
  assign seal_svc_error = '{valid: error_valid_q, cause: error_cause_q, header: error_header};

endmodule
