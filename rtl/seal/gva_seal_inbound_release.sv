// Inbound record release
module gva_seal_inbound_release
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_seal_inbound_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    localparam int unsigned BUFFER_W = $clog2(NUM_HOLD_BUFFERS),
    localparam int unsigned RECORD_BEATS = RECORD_BYTES / DATA_BYTES,
    localparam int unsigned RECORD_WORDS = RECORD_BYTES / (WORD_W / 8),
    localparam int unsigned WORD_INDEX_W = $clog2(RECORD_WORDS),
    localparam int unsigned BANK_ADDR_W = $clog2(NUM_HOLD_BUFFERS * RECORD_WORDS / NUM_BANKS),
    localparam int unsigned RECORD_OFFSET_W = $clog2(RECORD_BYTES),
    localparam int unsigned RECORD_ADDR_W = ADDR_W - RECORD_OFFSET_W,
    localparam type buffer_t = logic [BUFFER_W-1:0],
    localparam type buffer_mask_t = logic [NUM_HOLD_BUFFERS-1:0],
    localparam type word_index_t = logic [WORD_INDEX_W-1:0],
    localparam type bank_addr_t = logic [BANK_ADDR_W-1:0],
    localparam type record_addr_t = logic [RECORD_ADDR_W-1:0],
    localparam type ticket_t = struct packed {
      logic    release_record;
      buffer_t buffer;
      pnum_t   pnum;
      logic    last;
    },
    localparam type verified_record_t = struct packed {
      buffer_t         buffer;
      context_t        context_id;
      logic            slot;
      logic            hold;
      record_verdict_e verdict;
    }
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Verified records
    input  logic             record_valid,
    output logic             record_ready,
    input  verified_record_t record,
    input  buffer_mask_t     buffer_doomed,

    // Key fields of the record being released
    output logic               key_fields_read_enable,
    output buffer_t            key_fields_read_buffer,
    input  record_key_fields_t key_fields,

    // Tickets from intake
    input  logic    ticket_push_valid,
    output logic    ticket_push_ready,
    input  ticket_t ticket_push,

    // Plain TLPs and markers
    input  logic                   pass_valid,
    input  gva_beat_t              pass_beat,
    output logic                   pass_ready,
    input  logic      [DATA_W-1:0] pass_data,
    input  gva_desc_t              pass_desc,

    // AES keystream
    output logic     keystream_request_valid,
    input  logic     keystream_request_ready,
    output aes_req_t keystream_request,
    input  logic     keystream_response_valid,
    input  aes_rsp_t keystream_response,

    // Buffer reads
    output logic                    read_valid,
    output logic                    read_bank,
    output bank_addr_t              read_addr,
    input  logic                    read_grant,
    input  logic       [WORD_W-1:0] bank_read_data[NUM_BANKS],

    // Record address
    output logic         address_read_enable,
    output buffer_t      address_read_buffer,
    input  record_addr_t address_read_data,

    // Posted stream to tx_order
    output logic      seal_txo_valid,
    output gva_beat_t seal_txo_beat,
    output gva_desc_t seal_txo_desc,
    input  logic      txo_seal_ready,

    // Finished records
    output logic          done_valid,
    output buffer_t       done_buffer,
    output scrub_reason_e done_reason,
    output logic          inb_keys_release_valid,
    output gva_slot_ref_t inb_keys_release,

    // Payload beat loaded, for the bound checker
    output logic    stream_load,
    output buffer_t stream_buffer
);

  localparam int unsigned PLAIN_DEPTH = 4;
  localparam int unsigned PLAIN_INDEX_W = $clog2(PLAIN_DEPTH);
  localparam int unsigned TICKET_DEPTH = 2 * NUM_HOLD_BUFFERS;
  localparam int unsigned BEAT_INDEX_W = $clog2(RECORD_BEATS);
  localparam int unsigned RECORD_DW = RECORD_BYTES / 4;
  localparam int unsigned KEYSTREAM_DEPTH = 2 * RECORD_BEATS;
  localparam int unsigned KEYSTREAM_INDEX_W = $clog2(KEYSTREAM_DEPTH);
  localparam int unsigned RESERVE_W = KEYSTREAM_INDEX_W + 1;

  // Record whose outcome is decided, waiting for its ticket
  typedef struct packed {
    buffer_t       buffer;
    context_t      context_id;
    logic          slot;
    logic          hold;
    logic          release_record;
    scrub_reason_e reason;
  } decided_record_t;

  // Ticket queue in a register file, with the head at the RAM port or in a bypass register
  localparam int unsigned TICKET_INDEX_W = $clog2(TICKET_DEPTH);
  localparam int unsigned TICKET_COUNT_W = $clog2(TICKET_DEPTH + 1);

  logic                         ticket_valid;
  logic                         ticket_pop;
  ticket_t                      ticket;
  logic                         ticket_push_fire;
  logic                         ticket_pop_fire;
  logic                         ticket_bypass;
  logic                         ticket_read;
  logic                         ticket_write;
  ticket_t                      ticket_read_data;
  ticket_t                      ticket_bypass_q;
  logic                         ticket_from_ram_q;
  logic                         ticket_valid_q;
  logic    [TICKET_INDEX_W-1:0] ticket_write_q;
  logic    [TICKET_INDEX_W-1:0] ticket_read_q;
  logic    [TICKET_COUNT_W-1:0] ticket_count_q;
  logic    [TICKET_COUNT_W-1:0] ticket_stored_q;

  assign ticket_push_ready = (ticket_count_q != TICKET_COUNT_W'(TICKET_DEPTH));
  assign ticket_push_fire = ticket_push_valid && ticket_push_ready;
  assign ticket_valid = ticket_valid_q;
  assign ticket_pop_fire = ticket_valid_q && ticket_pop;
  assign ticket = ticket_from_ram_q ? ticket_read_data : ticket_bypass_q;

  // Refill the head from the RAM, or take a push straight into it when the RAM is empty
  assign ticket_read = (ticket_stored_q != '0) && (!ticket_valid_q || ticket_pop_fire);
  assign ticket_bypass = ticket_push_fire && (ticket_stored_q == '0) &&
      (!ticket_valid_q || ticket_pop_fire);
  assign ticket_write = ticket_push_fire && !ticket_bypass;

  gva_ram_1r1w #(
      .WIDTH($bits(ticket_t)),
      .DEPTH(TICKET_DEPTH),
      .MACRO("fakeregfile_32x46")
  ) u_tickets (
      .clk         (clk),
      .write_enable(ticket_write),
      .write_addr  (ticket_write_q),
      .write_data  (ticket_push),
      .read_enable (ticket_read),
      .read_addr   (ticket_read_q),
      .read_data   (ticket_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ticket_valid_q    <= 1'b0;
      ticket_from_ram_q <= 1'b0;
      ticket_write_q    <= '0;
      ticket_read_q     <= '0;
      ticket_count_q    <= '0;
      ticket_stored_q   <= '0;
    end else begin
      if (ticket_read || ticket_bypass) begin
        ticket_valid_q    <= 1'b1;
        ticket_from_ram_q <= ticket_read;
      end else if (ticket_pop_fire) begin
        ticket_valid_q <= 1'b0;
      end
      if (ticket_write) begin
        ticket_write_q <= ticket_write_q + 1'b1;
      end
      if (ticket_read) begin
        ticket_read_q <= ticket_read_q + 1'b1;
      end
      if (ticket_write != ticket_read) begin
        ticket_stored_q <= ticket_write ? ticket_stored_q + 1'b1 : ticket_stored_q - 1'b1;
      end
      if (ticket_push_fire != ticket_pop_fire) begin
        ticket_count_q <= ticket_push_fire ? ticket_count_q + 1'b1 : ticket_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ticket_bypass) begin
      ticket_bypass_q <= ticket_push;
    end
  end

  // Decide each verified record in order
  logic                               decided_push_ready;
  logic                               decided_valid;
  logic                               decided_pop;
  decided_record_t                    decided;
  decided_record_t                    decided_push;
  logic            [             2:0] decided_count;
  logic                               record_fire;
  logic                               record_release;

  // Keystream issue
  logic                               issue_active_q;
  context_t                           issue_context_q;
  logic                               issue_slot_q;
  logic            [BEAT_INDEX_W-1:0] issue_index_q;
  logic            [   RESERVE_W-1:0] reserved_q;
  logic                               issue_fire;
  logic                               fetch_fire;

  assign record_ready = !issue_active_q && decided_push_ready;
  assign record_fire = record_valid && record_ready;
  assign record_release = (record.verdict == RECORD_ACCEPT) && !buffer_doomed[record.buffer];

  always_comb begin
    decided_push = '{
        buffer: record.buffer,
        context_id: record.context_id,
        slot: record.slot,
        hold: record.hold,
        release_record: record_release,
        reason: SCRUB_QUIET
    };
    if (buffer_doomed[record.buffer]) begin
      decided_push.reason = SCRUB_ZEROIZE;
    end else if (record.verdict == RECORD_TAG_FAIL) begin
      decided_push.reason = SCRUB_TAG_FAIL;
    end else if (record.verdict == RECORD_REPLAY) begin
      decided_push.reason = SCRUB_REPLAY;
    end
  end

  gva_fifo #(
      .WIDTH($bits(decided_record_t)),
      .DEPTH(4)
  ) u_decided (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(record_fire),
      .push_ready(decided_push_ready),
      .push_data (decided_push),
      .pop_valid (decided_valid),
      .pop_ready (decided_pop),
      .pop_data  (decided),
      .count     (decided_count)
  );

  // Request the 16 keystream blocks of a released record
  assign keystream_request_valid = issue_active_q && (reserved_q < RESERVE_W'(KEYSTREAM_DEPTH));
  assign keystream_request = '{
          context_id: issue_context_q,
          slot: issue_slot_q,
          block: counter_block(key_fields.salt, key_fields.counter, 32'(issue_index_q) + 32'd2),
          tag: 8'((1 << AES_TAG_KEYSTREAM) | int'(issue_index_q))
      };
  assign issue_fire = keystream_request_valid && keystream_request_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_index_q  <= '0;
      reserved_q     <= '0;
    end else begin
      if (record_fire && record_release) begin
        issue_active_q <= 1'b1;
        issue_index_q  <= '0;
      end else if (issue_fire) begin
        issue_index_q <= issue_index_q + 1'b1;
        if (issue_index_q == BEAT_INDEX_W'(RECORD_BEATS - 1)) begin
          issue_active_q <= 1'b0;
        end
      end
      if (issue_fire != fetch_fire) begin
        reserved_q <= issue_fire ? reserved_q + 1'b1 : reserved_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_fire) begin
      issue_context_q <= record.context_id;
      issue_slot_q    <= record.slot;
    end
  end

  // The RAM keeps the salt and counter at its read port until the next record is taken, which
  // waits for the issue to finish.
  assign key_fields_read_enable = record_fire;
  assign key_fields_read_buffer = record.buffer;

  // Keystream store
  logic [KEYSTREAM_INDEX_W-1:0] keystream_write_q;
  logic [KEYSTREAM_INDEX_W-1:0] keystream_read_q;
  logic [        RESERVE_W-1:0] keystream_count_q;
  logic [          BLOCK_W-1:0] keystream_block;
  logic                         keystream_slot_valid;

  gva_ram_1r1w #(
      .WIDTH(BLOCK_W + 1),
      .DEPTH(KEYSTREAM_DEPTH),
      .MACRO("fakeregfile_32x46")
  ) u_keystream (
      .clk         (clk),
      .write_enable(keystream_response_valid),
      .write_addr  (keystream_write_q),
      .write_data  ({keystream_response.slot_valid, keystream_response.block}),
      .read_enable (fetch_fire),
      .read_addr   (keystream_read_q),
      .read_data   ({keystream_slot_valid, keystream_block})
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keystream_write_q <= '0;
      keystream_read_q  <= '0;
      keystream_count_q <= '0;
    end else begin
      if (keystream_response_valid) begin
        keystream_write_q <= keystream_write_q + 1'b1;
      end
      if (fetch_fire) begin
        keystream_read_q <= keystream_read_q + 1'b1;
      end
      if (keystream_response_valid != fetch_fire) begin
        keystream_count_q <= keystream_response_valid ? keystream_count_q + 1'b1 :
            keystream_count_q - 1'b1;
      end
    end
  end

  // Output engine
  typedef enum logic [1:0] {
    OUT_IDLE    = 2'd0,
    OUT_HEADER  = 2'd1,
    OUT_PAYLOAD = 2'd2
  } out_state_e;

  out_state_e                     out_state_q;
  logic       [ BEAT_INDEX_W-1:0] out_beat_q;
  logic                           out_invalid_q;
  logic                           out_valid_q;
  logic                           out_load;
  logic                           load_marker;
  logic                           load_pass;
  logic                           load_header;
  logic                           load_payload;
  logic                           start_release;
  logic                           finish_release;
  logic                           finish_drop;
  logic                           plain_valid;
  logic       [PLAIN_INDEX_W-1:0] plain_write_q;
  logic       [PLAIN_INDEX_W-1:0] plain_read_q;
  logic       [  PLAIN_INDEX_W:0] plain_count_q;
  logic       [  PLAIN_DEPTH-1:0] plain_invalid_q;
  logic       [       DATA_W-1:0] plain_data;
  logic                           plain_invalid;
  logic                           plain_pop;
  logic                           payload_invalid;

  assign out_load = !out_valid_q || txo_seal_ready;

  always_comb begin
    load_marker   = 1'b0;
    load_pass     = 1'b0;
    load_header   = 1'b0;
    load_payload  = 1'b0;
    start_release = 1'b0;
    finish_drop   = 1'b0;
    case (out_state_q)
      OUT_IDLE: begin
        if (!ticket_valid) begin
          load_pass = pass_valid && out_load;
        end else if (!ticket.release_record) begin
          load_marker = out_load;
        end else if (decided_valid && decided.release_record) begin
          start_release = 1'b1;
        end else if (decided_valid) begin
          load_marker = out_load;
          finish_drop = out_load;
        end
      end
      OUT_HEADER: load_header = out_load;
      default: load_payload = out_load && plain_valid;
    endcase
  end

  assign finish_release = load_payload && (out_beat_q == BEAT_INDEX_W'(RECORD_BEATS - 1));
  assign pass_ready = (out_state_q == OUT_IDLE) && !ticket_valid && out_load;
  assign ticket_pop = (load_marker && ticket_valid) || finish_release;
  assign decided_pop = finish_drop || finish_release;
  assign plain_pop = load_payload;
  assign payload_invalid = plain_invalid || out_invalid_q;

  // Read the record address with the header, so it stays at the RAM port until the next header
  assign address_read_enable = load_header;
  assign address_read_buffer = ticket.buffer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state_q   <= OUT_IDLE;
      out_beat_q    <= '0;
      out_invalid_q <= 1'b0;
    end else begin
      case (out_state_q)
        OUT_IDLE: begin
          if (start_release) begin
            out_state_q   <= OUT_HEADER;
            out_beat_q    <= '0;
            out_invalid_q <= 1'b0;
          end
        end
        OUT_HEADER: begin
          if (load_header) begin
            out_state_q <= OUT_PAYLOAD;
          end
        end
        default: begin
          if (load_payload) begin
            out_beat_q    <= out_beat_q + 1'b1;
            out_invalid_q <= payload_invalid;
            if (finish_release) begin
              out_state_q <= OUT_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Output register. Data and plain descriptors stay at the read ports of their register files,
  // so the register keeps the flags of the beat and the fields of markers and release headers.
  typedef enum logic [1:0] {
    DESC_NONE    = 2'd0,
    DESC_MARKER  = 2'd1,
    DESC_RELEASE = 2'd2,
    DESC_PASS    = 2'd3
  } desc_source_e;

  typedef enum logic [1:0] {
    DATA_ZERO    = 2'd0,
    DATA_PASS    = 2'd1,
    DATA_PAYLOAD = 2'd2
  } data_source_e;

  desc_source_e desc_source_q;
  data_source_e data_source_q;
  logic         out_sop_q;
  logic         out_eop_q;
  logic         out_nullify_q;
  logic         out_zero_q;
  pnum_t        out_pnum_q;
  logic         out_last_q;
  context_t     out_context_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      desc_source_q <= DESC_NONE;
      data_source_q <= DATA_ZERO;
      out_sop_q     <= 1'b0;
      out_eop_q     <= 1'b0;
      out_nullify_q <= 1'b0;
      out_zero_q    <= 1'b0;
      out_pnum_q    <= '0;
      out_last_q    <= 1'b0;
      out_context_q <= '0;
    end else begin
      if (out_load) begin
        out_valid_q <= load_marker || load_pass || load_header || load_payload;
      end
      if (load_marker || load_header) begin
        desc_source_q <= load_marker ? DESC_MARKER : DESC_RELEASE;
        data_source_q <= DATA_ZERO;
        out_sop_q     <= 1'b1;
        out_eop_q     <= load_marker;
        out_nullify_q <= 1'b0;
        out_pnum_q    <= ticket.pnum;
        out_last_q    <= ticket.last;
        out_context_q <= decided.context_id;
      end else if (load_pass) begin
        if (pass_beat.sop) begin
          desc_source_q <= DESC_PASS;
        end
        data_source_q <= DATA_PASS;
        out_sop_q     <= pass_beat.sop;
        out_eop_q     <= pass_beat.eop;
        out_nullify_q <= pass_beat.nullify;
      end else if (load_payload) begin
        data_source_q <= DATA_PAYLOAD;
        out_sop_q     <= 1'b0;
        out_eop_q     <= finish_release;
        out_nullify_q <= finish_release && payload_invalid;
        out_zero_q    <= payload_invalid;
      end
    end
  end

  always_comb begin
    seal_txo_beat = '{data: '0, sop: out_sop_q, eop: out_eop_q, nullify: out_nullify_q};
    if (data_source_q == DATA_PASS) begin
      seal_txo_beat.data = pass_data;
    end else if ((data_source_q == DATA_PAYLOAD) && !out_zero_q) begin
      seal_txo_beat.data = plain_data;
    end
  end

  always_comb begin
    seal_txo_desc = '0;
    case (desc_source_q)
      DESC_PASS: seal_txo_desc = pass_desc;
      DESC_MARKER: begin
        seal_txo_desc.pnum   = out_pnum_q;
        seal_txo_desc.last   = out_last_q;
        seal_txo_desc.marker = 1'b1;
      end
      DESC_RELEASE: begin
        seal_txo_desc.hdr.kind      = KIND_MWR;
        seal_txo_desc.hdr.address   = {address_read_data, {(RECORD_OFFSET_W - 2) {1'b0}}};
        seal_txo_desc.hdr.length_dw = LENGTH_W'(RECORD_DW);
        seal_txo_desc.hdr.first_be  = 4'hF;
        seal_txo_desc.hdr.last_be   = 4'hF;
        seal_txo_desc.window        = WIN_LUT;
        seal_txo_desc.verdict       = VERDICT_FORWARD;
        seal_txo_desc.context_id    = out_context_q;
        seal_txo_desc.pnum          = out_pnum_q;
        seal_txo_desc.last          = out_last_q;
      end
      default:   ;
    endcase
  end

  assign seal_txo_valid = out_valid_q;

  // Fetch buffer words and keystream into the plaintext queue
  logic [BEAT_INDEX_W:0] fetch_index_q;
  logic                  fetch_pending_q;
  logic                  fetch_even_q;
  logic                  fetch_bank_q;
  logic                  fetch_active;
  logic                  fetch_room;
  logic                  fetch_even;
  logic [    DATA_W-1:0] cipher_beat;
  logic [    DATA_W-1:0] plain_push;

  assign fetch_active = (out_state_q != OUT_IDLE) &&
      (fetch_index_q != (BEAT_INDEX_W + 1)'(RECORD_BEATS));
  assign fetch_room = (32'(plain_count_q) + 32'(fetch_pending_q) < PLAIN_DEPTH) &&
      (keystream_count_q != '0);
  assign fetch_even = !fetch_index_q[0];
  // Read the word once for each of its beats, so no half of it waits in flops
  assign read_valid = fetch_active && fetch_room;
  assign read_bank = fetch_index_q[1];
  assign read_addr = bank_addr_t'({ticket.buffer, word_index_t'(fetch_index_q >> 1)} >> 1);
  assign fetch_fire = fetch_active && fetch_room && read_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_index_q   <= '0;
      fetch_pending_q <= 1'b0;
      fetch_even_q    <= 1'b0;
      fetch_bank_q    <= 1'b0;
    end else begin
      if (start_release) begin
        fetch_index_q <= '0;
      end else if (fetch_fire) begin
        fetch_index_q <= fetch_index_q + 1'b1;
      end
      fetch_pending_q <= fetch_fire;
      if (fetch_fire) begin
        fetch_even_q <= fetch_even;
        fetch_bank_q <= read_bank;
      end
    end
  end

  assign cipher_beat = fetch_even_q ? bank_read_data[fetch_bank_q][DATA_W-1:0] :
      bank_read_data[fetch_bank_q][WORD_W-1:DATA_W];
  assign plain_push = cipher_beat ^ block_to_beat(keystream_block);

  // Plaintext queue, read into the output when a payload beat is loaded
  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(PLAIN_DEPTH),
      .MACRO("fakeregfile_32x46")
  ) u_plain (
      .clk         (clk),
      .write_enable(fetch_pending_q),
      .write_addr  (plain_write_q),
      .write_data  (plain_push),
      .read_enable (plain_pop),
      .read_addr   (plain_read_q),
      .read_data   (plain_data)
  );

  assign plain_valid   = (plain_count_q != '0);
  assign plain_invalid = plain_invalid_q[plain_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_write_q   <= '0;
      plain_read_q    <= '0;
      plain_count_q   <= '0;
      plain_invalid_q <= '0;
    end else begin
      if (fetch_pending_q) begin
        plain_write_q <= plain_write_q + 1'b1;
        plain_invalid_q[plain_write_q] <= !keystream_slot_valid;
      end
      if (plain_pop) begin
        plain_read_q <= plain_read_q + 1'b1;
      end
      if (fetch_pending_q != plain_pop) begin
        plain_count_q <= fetch_pending_q ? plain_count_q + 1'b1 : plain_count_q - 1'b1;
      end
    end
  end

  // Scrub a finished record and release its slot hold
  assign done_valid  = finish_release || finish_drop;
  assign done_buffer = ticket.buffer;
  assign done_reason = finish_release ? SCRUB_QUIET : decided.reason;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inb_keys_release_valid <= 1'b0;
      inb_keys_release       <= '0;
    end else begin
      inb_keys_release_valid <= done_valid && decided.hold;
      if (done_valid) begin
        inb_keys_release <= '{context_id: decided.context_id, slot: decided.slot};
      end
    end
  end

  assign stream_load   = load_payload;
  assign stream_buffer = ticket.buffer;

  // Queue levels, the engine tag and plain data, which comes from its RAM, are not needed here
  logic unused_outputs;
  assign unused_outputs = ^{pass_beat.data, decided_count, decided.buffer, keystream_response.tag};

endmodule
