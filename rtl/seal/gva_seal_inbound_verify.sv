// Inbound record verify
module gva_seal_inbound_verify
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_seal_inbound_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    localparam int unsigned BUFFER_W = $clog2(NUM_HOLD_BUFFERS),
    localparam int unsigned RECORD_BEATS = RECORD_BYTES / DATA_BYTES,
    localparam int unsigned RECORD_WORDS = RECORD_BYTES / (WORD_W / 8),
    localparam int unsigned WORD_INDEX_W = $clog2(RECORD_WORDS),
    localparam int unsigned BANK_ADDR_W = $clog2(NUM_HOLD_BUFFERS * RECORD_WORDS / NUM_BANKS),
    localparam type buffer_t = logic [BUFFER_W-1:0],
    localparam type buffer_mask_t = logic [NUM_HOLD_BUFFERS-1:0],
    localparam type word_index_t = logic [WORD_INDEX_W-1:0],
    localparam type bank_addr_t = logic [BANK_ADDR_W-1:0],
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

    // Closed records
    input logic                              verify_push_valid,
    input buffer_t                           verify_push_buffer,
    input logic         [     CONTEXT_W-1:0] buffer_context    [NUM_HOLD_BUFFERS],
    input logic         [RECORD_INDEX_W-1:0] buffer_index      [NUM_HOLD_BUFFERS],
    input buffer_mask_t                      buffer_doomed,

    // Record fields
    output logic                       meta_read_enable,
    output buffer_t                    meta_read_buffer,
    input  record_meta_t               meta_read_data,
    output logic                       tag_read_enable,
    output buffer_t                    tag_read_buffer,
    input  logic         [BLOCK_W-1:0] tag_read_data,

    // Keys
    output logic            inb_keys_lookup_valid,
    input  logic            keys_inb_lookup_ready,
    output gva_key_lookup_t inb_keys_lookup,
    input  logic            keys_inb_result_valid,
    input  gva_key_result_t keys_inb_result,

    // Key fields for the release stage
    output logic               key_fields_write_valid,
    output buffer_t            key_fields_write_buffer,
    output record_key_fields_t key_fields_write_data,

    // AES J0
    output logic     j0_request_valid,
    input  logic     j0_request_ready,
    output aes_req_t j0_request,
    input  logic     j0_response_valid,
    input  aes_rsp_t j0_response,

    // Buffer reads
    output logic                    read_valid,
    output logic                    read_bank,
    output bank_addr_t              read_addr,
    input  logic                    read_grant,
    input  logic       [WORD_W-1:0] bank_read_data[NUM_BANKS],

    // GHASH
    output logic              inb_ghash_blk_valid,
    output gva_ghash_blk_t    inb_ghash_blk,
    input  logic              ghash_inb_blk_ready,
    output gva_ghash_key_t    inb_ghash_key,
    output gva_ghash_word_t   inb_ghash_ekj0,
    output gva_ghash_word_t   inb_ghash_expected_tag,
    input  logic              ghash_inb_result_valid,
    input  gva_ghash_result_t ghash_inb_result,

    // Anti-replay
    output logic            check_valid,
    input  logic            check_ready,
    output context_t        check_context,
    output record_counter_t check_counter,
    input  logic            check_result_valid,
    input  logic            check_result_accept,

    // Verified records
    output logic             record_valid,
    input  logic             record_ready,
    output verified_record_t record,
    output buffer_t          checked_buffer,

    // Closed records not yet started
    output logic verify_waiting
);

  localparam int unsigned BLOCK_COUNT_W = 5;
  localparam int unsigned LAST_BLOCK = RECORD_BEATS + 1;

  // Verify queue, one entry per buffer, in a register file with the head at the RAM port or in a
  // bypass register when the queue was empty
  logic                 queue_valid;
  logic                 queue_pop;
  buffer_t              queue_buffer;
  logic                 queue_read;
  logic                 queue_bypass;
  logic                 queue_write;
  buffer_t              queue_read_data;
  buffer_t              queue_bypass_q;
  logic                 queue_from_ram_q;
  logic                 queue_valid_q;
  buffer_t              queue_write_q;
  buffer_t              queue_read_q;
  logic    [BUFFER_W:0] queue_stored_q;

  assign queue_valid = queue_valid_q;
  assign queue_buffer = queue_from_ram_q ? queue_read_data : queue_bypass_q;
  assign queue_read = (queue_stored_q != '0) && (!queue_valid_q || queue_pop);
  assign queue_bypass = verify_push_valid && (queue_stored_q == '0) &&
      (!queue_valid_q || queue_pop);
  assign queue_write = verify_push_valid && !queue_bypass;

  gva_ram_1r1w #(
      .WIDTH(BUFFER_W),
      .DEPTH(NUM_HOLD_BUFFERS),
      .MACRO("fakeregfile_32x46")
  ) u_queue (
      .clk         (clk),
      .write_enable(queue_write),
      .write_addr  (queue_write_q),
      .write_data  (verify_push_buffer),
      .read_enable (queue_read),
      .read_addr   (queue_read_q),
      .read_data   (queue_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q    <= 1'b0;
      queue_from_ram_q <= 1'b0;
      queue_write_q    <= '0;
      queue_read_q     <= '0;
      queue_stored_q   <= '0;
    end else begin
      if (queue_read || queue_bypass) begin
        queue_valid_q    <= 1'b1;
        queue_from_ram_q <= queue_read;
      end else if (queue_pop) begin
        queue_valid_q <= 1'b0;
      end
      if (queue_write) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_read) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      if (queue_write != queue_read) begin
        queue_stored_q <= queue_write ? queue_stored_q + 1'b1 : queue_stored_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_bypass) begin
      queue_bypass_q <= verify_push_buffer;
    end
  end

  assign verify_waiting = queue_valid_q || (queue_stored_q != '0);

  // Key lookup and J0
  typedef enum logic [2:0] {
    PREP_IDLE   = 3'd0,
    PREP_READ   = 3'd1,
    PREP_LOOKUP = 3'd2,
    PREP_WAIT   = 3'd3,
    PREP_J0     = 3'd4,
    PREP_HELD   = 3'd5
  } prep_state_e;

  prep_state_e prep_state_q;
  buffer_t     prep_buffer_q;
  logic        prep_slot_q;
  salt_t       prep_salt_q;
  logic        key_result_take;
  logic        hash_take;

  // The metadata RAM keeps its read data until the next pop, which waits for PREP_IDLE, so the
  // lookup and the J0 request read the fields straight from it.
  assign queue_pop = (prep_state_q == PREP_IDLE) && queue_valid;
  assign meta_read_enable = queue_pop;
  assign meta_read_buffer = queue_buffer;
  assign key_result_take = (prep_state_q == PREP_WAIT) && keys_inb_result_valid;

  assign inb_keys_lookup_valid = (prep_state_q == PREP_LOOKUP);
  assign inb_keys_lookup = '{
          op: LOOKUP_RECEIVE,
          context_id: context_t'(buffer_context[prep_buffer_q]),
          slot: 1'b0,
          engine: 1'b0,
          epoch: meta_read_data.epoch
      };

  assign j0_request_valid = (prep_state_q == PREP_J0);
  assign j0_request = '{
          context_id: context_t'(buffer_context[prep_buffer_q]),
          slot: prep_slot_q,
          block: counter_block(prep_salt_q, meta_read_data.counter, 32'd1),
          tag: '0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_state_q  <= PREP_IDLE;
      prep_buffer_q <= '0;
    end else begin
      case (prep_state_q)
        PREP_IDLE: begin
          if (queue_valid) begin
            prep_state_q  <= PREP_READ;
            prep_buffer_q <= queue_buffer;
          end
        end
        PREP_READ: prep_state_q <= PREP_LOOKUP;
        PREP_LOOKUP: begin
          if (keys_inb_lookup_ready) begin
            prep_state_q <= PREP_WAIT;
          end
        end
        PREP_WAIT: begin
          if (keys_inb_result_valid) begin
            prep_state_q <= PREP_J0;
          end
        end
        PREP_J0: begin
          if (j0_request_ready) begin
            prep_state_q <= PREP_HELD;
          end
        end
        default: begin
          if (hash_take) begin
            prep_state_q <= PREP_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (key_result_take) begin
      prep_slot_q <= keys_inb_result.slot;
      prep_salt_q <= keys_inb_result.salt;
    end
  end

  // Hash fields by buffer, read when the hash starts and held by the RAM until the next start
  typedef struct packed {
    logic [BLOCK_W-1:0] h_squared;
    logic [BLOCK_W-1:0] h;
    epoch_t             epoch;
    logic               status_ok;
    logic               slot;
  } hash_fields_t;

  hash_fields_t hash_fields_write;
  hash_fields_t hash_fields;

  assign hash_fields_write = '{
          h_squared: keys_inb_result.h_squared,
          h: keys_inb_result.h,
          epoch: meta_read_data.epoch,
          status_ok: (keys_inb_result.status == LOOKUP_OK),
          slot: keys_inb_result.slot
      };

  gva_ram_1r1w #(
      .WIDTH($bits(hash_fields_t)),
      .DEPTH(NUM_HOLD_BUFFERS),
      .MACRO("fakeregfile_32x46")
  ) u_hash_fields (
      .clk         (clk),
      .write_enable(key_result_take),
      .write_addr  (prep_buffer_q),
      .write_data  (hash_fields_write),
      .read_enable (hash_take),
      .read_addr   (prep_buffer_q),
      .read_data   (hash_fields)
  );

  // Salt and counter go to the release stage by buffer
  assign key_fields_write_valid  = key_result_take;
  assign key_fields_write_buffer = prep_buffer_q;
  assign key_fields_write_data   = '{salt: keys_inb_result.salt, counter: meta_read_data.counter};

  // E(K,J0) in request order, two in the RAM and one at its read port
  logic               ekj0_valid;
  logic               ekj0_pop;
  logic               ekj0_read;
  logic [BLOCK_W-1:0] ekj0_block;
  logic               ekj0_slot_valid_q;
  logic [        1:0] ekj0_stored_q;
  logic               ekj0_write_q;
  logic               ekj0_read_q;
  logic [        1:0] ekj0_entry_slot_valid_q;
  logic               ekj0_valid_q;

  assign ekj0_valid = ekj0_valid_q;
  assign ekj0_read  = (ekj0_stored_q != '0) && (!ekj0_valid_q || ekj0_pop);

  gva_ram_1r1w #(
      .WIDTH(BLOCK_W),
      .DEPTH(2),
      .MACRO("fakeregfile_32x46")
  ) u_ekj0 (
      .clk         (clk),
      .write_enable(j0_response_valid),
      .write_addr  (ekj0_write_q),
      .write_data  (j0_response.block),
      .read_enable (ekj0_read),
      .read_addr   (ekj0_read_q),
      .read_data   (ekj0_block)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ekj0_stored_q           <= '0;
      ekj0_write_q            <= 1'b0;
      ekj0_read_q             <= 1'b0;
      ekj0_entry_slot_valid_q <= '0;
      ekj0_valid_q            <= 1'b0;
      ekj0_slot_valid_q       <= 1'b0;
    end else begin
      if (j0_response_valid) begin
        ekj0_write_q <= !ekj0_write_q;
        ekj0_entry_slot_valid_q[ekj0_write_q] <= j0_response.slot_valid;
      end
      if (j0_response_valid != ekj0_read) begin
        ekj0_stored_q <= j0_response_valid ? ekj0_stored_q + 1'b1 : ekj0_stored_q - 1'b1;
      end
      if (ekj0_read) begin
        ekj0_read_q       <= !ekj0_read_q;
        ekj0_valid_q      <= 1'b1;
        ekj0_slot_valid_q <= ekj0_entry_slot_valid_q[ekj0_read_q];
      end else if (ekj0_pop) begin
        ekj0_valid_q <= 1'b0;
      end
    end
  end

  // Hash stage
  logic                        hash_valid_q;
  buffer_t                     hash_buffer_q;
  logic    [    CONTEXT_W-1:0] hash_context_q;
  logic    [BLOCK_COUNT_W-1:0] hash_block_q;
  logic                        block_fire;
  logic                        last_fire;
  logic                        data_block;
  logic                        upper_half;
  logic                        result_free;

  // Words fetched for the hash. Each half goes to a register file of two words, whose output
  // holds the block that the hash takes next.
  logic    [   WORD_INDEX_W:0] fetch_word_q;
  logic                        fetch_pending_q;
  logic                        fetch_bank_q;
  logic                        fetch_room;
  logic    [   WORD_INDEX_W:0] landed_q;
  logic    [   WORD_INDEX_W:0] lower_next_q;
  logic    [   WORD_INDEX_W:0] upper_next_q;
  logic                        lower_shown_q;
  logic                        upper_shown_q;
  logic                        lower_load;
  logic                        upper_load;
  logic    [       DATA_W-1:0] lower_block;
  logic    [       DATA_W-1:0] upper_block;
  logic                        lower_consumed;
  logic                        upper_consumed;

  assign data_block = (hash_block_q != '0) && (hash_block_q != BLOCK_COUNT_W'(LAST_BLOCK));
  assign upper_half = !hash_block_q[0];
  assign block_fire = inb_ghash_blk_valid && ghash_inb_blk_ready;
  assign last_fire = block_fire && (hash_block_q == BLOCK_COUNT_W'(LAST_BLOCK));
  assign lower_consumed = block_fire && data_block && !upper_half;
  assign upper_consumed = block_fire && data_block && upper_half;
  assign hash_take = (prep_state_q == PREP_HELD) && (!hash_valid_q || last_fire);
  assign ekj0_pop = last_fire;

  assign tag_read_enable = hash_take;
  assign tag_read_buffer = prep_buffer_q;

  // Present the AAD, ciphertext and length blocks
  always_comb begin
    inb_ghash_blk_valid = 1'b0;
    inb_ghash_blk = '0;
    if (hash_block_q == '0) begin
      inb_ghash_blk_valid = hash_valid_q;
      inb_ghash_blk.data = aad_block(64'(buffer_index[hash_buffer_q]), context_t'(hash_context_q),
                                     hash_fields.epoch);
      inb_ghash_blk.first = 1'b1;
    end else if (data_block) begin
      inb_ghash_blk_valid = hash_valid_q && (upper_half ? upper_shown_q : lower_shown_q);
      inb_ghash_blk.data  = beat_to_block(upper_half ? upper_block : lower_block);
    end else begin
      inb_ghash_blk_valid = hash_valid_q && ekj0_valid && result_free;
      inb_ghash_blk.data  = length_block(RECORD_BYTES);
      inb_ghash_blk.last  = 1'b1;
    end
  end

  assign inb_ghash_key = '{h_squared: hash_fields.h_squared, h: hash_fields.h};
  assign inb_ghash_ekj0 = ekj0_block;
  assign inb_ghash_expected_tag = tag_read_data;

  // Fetch the first word as the record is taken, then each next word while a register file
  // entry is free. An entry is free once its upper half has been read out.
  assign fetch_room = hash_valid_q && (fetch_word_q != (WORD_INDEX_W + 1)'(RECORD_WORDS)) &&
      (fetch_word_q - upper_next_q < (WORD_INDEX_W + 1)'(2));
  assign read_valid = hash_take || fetch_room;
  assign read_bank = hash_take ? 1'b0 : fetch_word_q[0];
  assign read_addr = hash_take ? bank_addr_t'({prep_buffer_q, word_index_t'(0)} >> 1) :
      bank_addr_t'({hash_buffer_q, word_index_t'(fetch_word_q)} >> 1);

  // Show the next block of each half as soon as its word has landed
  assign lower_load = (lower_next_q != landed_q) && (!lower_shown_q || lower_consumed);
  assign upper_load = (upper_next_q != landed_q) && (!upper_shown_q || upper_consumed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_valid_q    <= 1'b0;
      hash_block_q    <= '0;
      fetch_word_q    <= '0;
      fetch_pending_q <= 1'b0;
      fetch_bank_q    <= 1'b0;
      landed_q        <= '0;
      lower_next_q    <= '0;
      upper_next_q    <= '0;
      lower_shown_q   <= 1'b0;
      upper_shown_q   <= 1'b0;
    end else begin
      fetch_pending_q <= read_valid && read_grant;
      if (read_valid && read_grant) begin
        fetch_bank_q <= read_bank;
      end
      if (hash_take) begin
        hash_valid_q  <= 1'b1;
        hash_block_q  <= '0;
        fetch_word_q  <= (WORD_INDEX_W + 1)'(read_grant);
        landed_q      <= '0;
        lower_next_q  <= '0;
        upper_next_q  <= '0;
        lower_shown_q <= 1'b0;
        upper_shown_q <= 1'b0;
      end else begin
        if (last_fire) begin
          hash_valid_q <= 1'b0;
        end
        if (block_fire) begin
          hash_block_q <= hash_block_q + 1'b1;
        end
        if (read_valid && read_grant) begin
          fetch_word_q <= fetch_word_q + 1'b1;
        end
        if (fetch_pending_q) begin
          landed_q <= landed_q + 1'b1;
        end
        if (lower_load) begin
          lower_next_q  <= lower_next_q + 1'b1;
          lower_shown_q <= 1'b1;
        end else if (lower_consumed) begin
          lower_shown_q <= 1'b0;
        end
        if (upper_load) begin
          upper_next_q  <= upper_next_q + 1'b1;
          upper_shown_q <= 1'b1;
        end else if (upper_consumed) begin
          upper_shown_q <= 1'b0;
        end
      end
    end
  end

  // Write both halves of a landed word
  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(2),
      .MACRO("fakeregfile_32x46")
  ) u_lower (
      .clk         (clk),
      .write_enable(fetch_pending_q),
      .write_addr  (landed_q[0]),
      .write_data  (bank_read_data[fetch_bank_q][DATA_W-1:0]),
      .read_enable (lower_load),
      .read_addr   (lower_next_q[0]),
      .read_data   (lower_block)
  );

  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(2),
      .MACRO("fakeregfile_32x46")
  ) u_upper (
      .clk         (clk),
      .write_enable(fetch_pending_q),
      .write_addr  (landed_q[0]),
      .write_data  (bank_read_data[fetch_bank_q][WORD_W-1:DATA_W]),
      .read_enable (upper_load),
      .read_addr   (upper_next_q[0]),
      .read_data   (upper_block)
  );

  always_ff @(posedge clk) begin
    if (hash_take) begin
      hash_buffer_q  <= prep_buffer_q;
      hash_context_q <= buffer_context[prep_buffer_q];
    end
  end

  // The counter for the anti-replay check is read when the hash ends and stays at the RAM port
  // until the next hash ends, which waits for the check to finish.
  gva_ram_1r1w #(
      .WIDTH(RECORD_COUNTER_W),
      .DEPTH(NUM_HOLD_BUFFERS),
      .MACRO("fakeregfile_32x46")
  ) u_check_counter (
      .clk         (clk),
      .write_enable(key_result_take),
      .write_addr  (prep_buffer_q),
      .write_data  (meta_read_data.counter),
      .read_enable (last_fire),
      .read_addr   (hash_buffer_q),
      .read_data   (check_counter)
  );

  // Tag result and anti-replay
  typedef enum logic [1:0] {
    RESULT_WAIT   = 2'd0,
    RESULT_CHECK  = 2'd1,
    RESULT_REPLAY = 2'd2,
    RESULT_DONE   = 2'd3
  } result_state_e;

  logic             result_valid_q;
  result_state_e    result_state_q;
  logic             result_j0_valid_q;
  verified_record_t result_q;
  logic             tag_pass;

  assign result_free = !result_valid_q;
  assign tag_pass = ghash_inb_result.match && result_j0_valid_q && result_q.hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q    <= 1'b0;
      result_state_q    <= RESULT_WAIT;
      result_q          <= '0;
      result_j0_valid_q <= 1'b0;
    end else begin
      if (last_fire) begin
        result_valid_q <= 1'b1;
        result_state_q <= RESULT_WAIT;
        result_j0_valid_q <= ekj0_slot_valid_q;
        result_q <= '{
            buffer: hash_buffer_q,
            context_id: context_t'(hash_context_q),
            slot: hash_fields.slot,
            hold: hash_fields.status_ok,
            verdict: RECORD_TAG_FAIL
        };
      end else begin
        case (result_state_q)
          RESULT_WAIT: begin
            if (ghash_inb_result_valid) begin
              result_state_q <= (tag_pass && !buffer_doomed[result_q.buffer]) ?
                  RESULT_CHECK : RESULT_DONE;
            end
          end
          RESULT_CHECK: begin
            if (check_ready) begin
              result_state_q <= RESULT_REPLAY;
            end
          end
          RESULT_REPLAY: begin
            if (check_result_valid) begin
              result_state_q   <= RESULT_DONE;
              result_q.verdict <= check_result_accept ? RECORD_ACCEPT : RECORD_REPLAY;
            end
          end
          default: begin
            if (record_ready) begin
              result_valid_q <= 1'b0;
            end
          end
        endcase
      end
    end
  end

  assign check_valid = result_valid_q && (result_state_q == RESULT_CHECK);
  assign check_context = result_q.context_id;

  assign record_valid = result_valid_q && (result_state_q == RESULT_DONE);
  assign record = result_q;
  assign checked_buffer = result_q.buffer;

  // Key fields and the engine tags are not needed here
  logic unused_outputs;
  assign unused_outputs = ^{keys_inb_result.epoch,
      keys_inb_result.counter, ghash_inb_result.tag, j0_response.tag};

endmodule
