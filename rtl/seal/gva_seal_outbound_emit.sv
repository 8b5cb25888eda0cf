// Outbound ciphertext, hashing and metadata writes
module gva_seal_outbound_emit
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_seal_outbound_pkg::*;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;
  import gva_copy_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    localparam type context_mask_t = logic [NUM_CONTEXTS-1:0]
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Beats and descriptors on arrival
    input  logic           beat_push,
    input  gva_beat_t      beat_push_data,
    output logic           beat_room,
    input  logic           desc_write,
    input  out_entry_t     desc_write_entry,
    input  gva_desc_t      desc_write_data,
    input  out_entry_ptr_t write_ptr,

    // Entries and decisions
    input  out_entry_ptr_t                                  decide_ptr,
    input  logic           [OUT_ENTRIES-1:0]                entry_candidate,
    input  logic           [OUT_ENTRIES-1:0]                entry_kill,
    input  logic           [OUT_ENTRIES-1:0]                entry_chain,
    input  logic           [OUT_ENTRIES-1:0][CONTEXT_W-1:0] entry_context,
    input  logic                                            verdict_write,
    input  out_entry_t                                      verdict_entry,
    input  out_verdict_t                                    verdict_data,
    output out_entry_ptr_t                                  free_ptr,
    output logic                                            entry_free,
    output out_entry_t                                      entry_free_entry,
    output logic                                            abandon,
    output out_entry_t                                      abandon_entry,
    output logic           [      CONTEXT_W-1:0]            abandon_context,
    output logic           [      CONTEXT_W-1:0]            current_context,

    // Keystream
    input  logic     keystream_reserve,
    output logic     keystream_room,
    input  logic     aes_out_rsp_valid,
    input  aes_rsp_t aes_out_rsp,

    // Hash key of each sealed entry
    input logic           hash_key_write,
    input out_entry_t     hash_key_entry,
    input gva_ghash_key_t hash_key_data,

    // Posted stream to tx_order(H)
    output logic      seal_txo_valid,
    output gva_beat_t seal_txo_beat,
    output gva_desc_t seal_txo_desc,
    input  logic      txo_seal_ready,

    // Metadata region on the host
    input logic [       ADDR_W-1:0] metadata_base,
    input logic [WINDOW_LOG2_W-1:0] metadata_size_log2,

    // GHASH engine, outbound client
    output logic               out_ghash_blk_valid,
    output gva_ghash_out_blk_t out_ghash_blk,
    input  logic               ghash_out_blk_ready,
    output gva_ghash_key_t     out_ghash_key,
    output gva_ghash_word_t    out_ghash_ekj0,
    output gva_ghash_word_t    out_ghash_restore_state,
    input  logic               ghash_out_tag_valid,
    input  gva_ghash_word_t    ghash_out_tag,
    input  logic               ghash_out_save_valid,
    input  gva_ghash_word_t    ghash_out_save_state,

    // Events
    output gva_ctx_event_t  out_ctx_event,
    output gva_events_t     seal_svc_events,
    output gva_error_log_t  seal_svc_error,
    output gva_sec_events_t out_svc_sec_events,

    // Outcome of each engine spill record
    output logic          seal_copy_outcome_valid,
    output logic [   7:0] seal_copy_outcome_tag,
    output copy_outcome_e seal_copy_outcome
);

  localparam int unsigned KeyIndexW = $clog2(OUT_KEYSTREAM);
  localparam logic [LENGTH_W-1:0] MetadataLengthDw = LENGTH_W'(METADATA_BYTES / 4);

  typedef enum logic [2:0] {
    EMIT_HEAD,
    EMIT_DATA,
    EMIT_DRAIN,
    EMIT_FLUSH,
    EMIT_MARKER,
    EMIT_META_HEADER,
    EMIT_META_COUNTER,
    EMIT_META_TAG
  } emit_phase_e;

  // Beat buffer with a one-beat head
  logic      head_valid_q;
  gva_beat_t head;
  logic      head_pop;
  logic      unused_beat_more;

  gva_seal_outbound_queue #(
      .WIDTH($bits(gva_beat_t)),
      .DEPTH(OUT_BEATS),
      .MACRO("fakeregfile_64x64")
  ) u_beat_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (beat_push),
      .push_data (beat_push_data),
      .room      (beat_room),
      .head_valid(head_valid_q),
      .head      (head),
      .pop       (head_pop),
      .more      (unused_beat_more)
  );

  // Keystream buffer with a one-block head
  typedef struct packed {
    logic               slot_valid;
    logic [BLOCK_W-1:0] block;
  } keystream_t;

  logic       [KeyIndexW:0] key_reserved_q;
  logic                     key_valid_q;
  keystream_t               key_head;
  keystream_t               key_write_data;
  logic                     key_pop;
  logic                     key_more;
  logic                     unused_key_room;

  assign key_write_data = '{slot_valid: aes_out_rsp.slot_valid, block: aes_out_rsp.block};

  gva_seal_outbound_queue #(
      .WIDTH($bits(keystream_t)),
      .DEPTH(OUT_KEYSTREAM),
      .MACRO("fakeregfile_32x46")
  ) u_keystream_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (aes_out_rsp_valid),
      .push_data (key_write_data),
      .room      (unused_key_room),
      .head_valid(key_valid_q),
      .head      (key_head),
      .pop       (key_pop),
      .more      (key_more)
  );

  // The outbound stage routes no tags
  logic unused_rsp_tag;

  assign unused_rsp_tag = ^aes_out_rsp.tag;

  // Count requests in flight, so that every response has a place
  assign keystream_room = (key_reserved_q < (KeyIndexW + 1)'(OUT_KEYSTREAM));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_reserved_q <= '0;
    end else if (keystream_reserve != key_pop) begin
      key_reserved_q <= keystream_reserve ? key_reserved_q + 1'b1 : key_reserved_q - 1'b1;
    end
  end

  // Entry in flight
  out_entry_ptr_t               start_ptr_q;
  out_entry_ptr_t               current_ptr_q;
  logic                         current_valid_q;
  emit_phase_e                  phase_q;
  logic                         head_first_q;
  logic                         discard_q;
  logic                         bad_q;
  logic                         tx_done_q;
  logic                         hash_done_q;
  logic                         first_data_q;
  logic                         restore_q;
  logic                         length_done_q;
  logic                         tag_wait_q;
  logic                         tag_held_q;
  logic           [        4:0] blocks_left_q;
  logic                         j0_left_q;
  logic                         have_key;
  logic           [        4:0] blocks_after;
  logic                         wait_j0;
  logic                         tag_now;
  logic           [BLOCK_W-1:0] tag_q;
  logic                         chain_hold_q;
  logic                         chain_q;

  // Hash chain left open by the previous piece
  logic                         hash_open_q;
  logic [CONTEXT_W-1:0] hash_context_q;
  logic           [        1:0] save_wait_q;
  logic [CONTEXT_W-1:0] save_context_q;

  logic                         hash_open_next;
  logic [CONTEXT_W-1:0] hash_context_next;
  logic                         pausing;
  logic                         drop_marker;
  out_entry_t                   start_entry;
  out_entry_t                   current_entry;
  out_entry_t                   next_entry;
  logic                         start_present;
  logic                         start_decided;
  logic                         start;
  logic                         done;
  gva_desc_t                    desc;
  out_verdict_t                 verdict;
  logic                         candidate;
  logic                         killed;
  logic [CONTEXT_W-1:0] context_id;
  logic                         seal;
  logic                         discard;
  logic                         final_piece;

  assign start_entry = start_ptr_q[OUT_ENTRY_W-1:0];
  assign current_entry = current_ptr_q[OUT_ENTRY_W-1:0];
  assign next_entry = current_entry + 1'b1;
  assign start_present = (start_ptr_q != write_ptr);
  assign start_decided = !entry_candidate[start_entry] || (start_ptr_q != decide_ptr);
  assign start = start_present && start_decided &&
      !(entry_candidate[start_entry] && ((save_wait_q != '0) || pausing)) &&
      (!current_valid_q || done);
  assign free_ptr = current_valid_q ? current_ptr_q : start_ptr_q;
  assign entry_free = current_valid_q && done;
  assign entry_free_entry = current_entry;

  assign candidate = entry_candidate[current_entry];
  assign killed = entry_kill[current_entry];
  assign context_id = entry_context[current_entry];
  assign current_context = context_id;
  assign final_piece = verdict.final_piece;
  assign seal = candidate && (verdict.outcome == OUTCOME_SEAL);

  // Settle a discard in the first head cycle, so the offered beat stays stable
  assign discard = head_first_q ? (candidate && (killed || (verdict.outcome != OUTCOME_SEAL))) :
      discard_q;

  // Descriptor and decision of the entry
  gva_ram_1r1w #(
      .WIDTH($bits(gva_desc_t)),
      .DEPTH(OUT_ENTRIES),
      .MACRO("fakeregfile_64x64")
  ) u_desc_ram (
      .clk         (clk),
      .write_enable(desc_write),
      .write_addr  (desc_write_entry),
      .write_data  (desc_write_data),
      .read_enable (start),
      .read_addr   (start_entry),
      .read_data   (desc)
  );

  gva_ram_1r1w #(
      .WIDTH($bits(out_verdict_t)),
      .DEPTH(OUT_ENTRIES),
      .MACRO("fakeregfile_64x64")
  ) u_verdict_ram (
      .clk         (clk),
      .write_enable(verdict_write),
      .write_addr  (verdict_entry),
      .write_data  (verdict_data),
      .read_enable (start),
      .read_addr   (start_entry),
      .read_data   (verdict)
  );

  // Header beat of each entry for the error log. The read repeats while the entry is at its head
  // beat, and the register file holds the word until the next entry's head, which comes after the
  // cycle that reports a drop of this one.
  logic              header_read;
  logic [DATA_W-1:0] header;

  assign header_read = current_valid_q && (phase_q == EMIT_HEAD);

  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(OUT_ENTRIES),
      .MACRO("fakeregfile_64x64")
  ) u_header_ram (
      .clk         (clk),
      .write_enable(desc_write),
      .write_addr  (desc_write_entry),
      .write_data  (beat_push_data.data),
      .read_enable (header_read),
      .read_addr   (current_entry),
      .read_data   (header)
  );

  // Hash key and partial hash are read as the entry starts
  logic           hash_key_read;
  logic [CONTEXT_W-1:0] hash_key_context;
  gva_ghash_key_t hash_key;

  assign hash_key_read = start && entry_candidate[start_entry];
  assign hash_key_context = entry_context[start_entry];

  gva_ram_1r1w #(
      .WIDTH($bits(gva_ghash_key_t)),
      .DEPTH(OUT_ENTRIES),
      .MACRO("fakeregfile_64x64")
  ) u_hash_key_ram (
      .clk         (clk),
      .write_enable(hash_key_write),
      .write_addr  (hash_key_entry),
      .write_data  (hash_key_data),
      .read_enable (hash_key_read),
      .read_addr   (start_entry),
      .read_data   (hash_key)
  );

  // Partial hashes of paused records
  gva_ghash_word_t state_row;

  gva_ram_1r1w #(
      .WIDTH(BLOCK_W),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_64x64")
  ) u_state_ram (
      .clk         (clk),
      .write_enable(ghash_out_save_valid),
      .write_addr  (save_context_q),
      .write_data  (ghash_out_save_state),
      .read_enable (hash_key_read),
      .read_addr   (hash_key_context),
      .read_data   (state_row)
  );

  // Ciphertext of the head beat
  logic              beat_bad;
  logic [DATA_W-1:0] cipher;

  // Beats past the length field have no keystream block and leave as zeros
  assign have_key = (blocks_left_q != '0);
  assign blocks_after = blocks_left_q - 5'(key_pop && have_key);
  assign wait_j0 = head.eop && final_piece && (blocks_left_q == 5'd1) && !key_more;
  assign beat_bad = bad_q || head.nullify || !have_key || !key_head.slot_valid;
  assign cipher = beat_bad ? '0 : (head.data ^ block_to_beat(key_head.block));

  // Metadata address and contents
  logic [ADDR_W-1:0] metadata_mask;
  logic [ADDR_W-1:0] metadata_offset;
  logic [ADDR_W-1:0] metadata_address;
  logic              unused_metadata_low;

  assign metadata_mask = ~({ADDR_W{1'b1}} << metadata_size_log2);
  assign metadata_offset = ADDR_W'({desc.record_index, 5'b00000});
  assign metadata_address = (metadata_base & ~metadata_mask) | (metadata_offset & metadata_mask);
  assign unused_metadata_low = ^metadata_address[1:0];

  // Handshakes of the current step
  logic tx_valid;
  logic tx_fire;
  logic hash_valid;
  logic hash_fire;
  logic step_tx;
  logic step_hash;
  logic step;
  logic chain_now;

  assign tx_fire   = seal_txo_valid && txo_seal_ready;
  assign hash_fire = out_ghash_blk_valid && ghash_out_blk_ready;
  assign step_tx   = tx_done_q || tx_fire;
  assign step_hash = hash_done_q || hash_fire;

  // Keep the pause decision once a block is offered
  assign chain_now = chain_hold_q ? chain_q : entry_chain[next_entry];

  always_comb begin
    tx_valid = 1'b0;
    seal_txo_beat = head;
    seal_txo_desc = desc;
    hash_valid = 1'b0;
    out_ghash_blk = '0;
    step = 1'b0;
    head_pop = 1'b0;
    key_pop = 1'b0;
    done = 1'b0;
    if (current_valid_q) begin
      unique case (phase_q)
        EMIT_HEAD: begin
          if (discard) begin
            tx_valid = head_valid_q;
            seal_txo_beat = '0;
            seal_txo_beat.sop = 1'b1;
            seal_txo_beat.eop = 1'b1;
            seal_txo_desc = '0;
            seal_txo_desc.pnum = desc.pnum;
            seal_txo_desc.last = 1'b1;
            seal_txo_desc.marker = 1'b1;
            step = tx_fire;
            head_pop = tx_fire;
            done = tx_fire && head.eop && !(seal && final_piece);
          end else if (seal) begin
            tx_valid = head_valid_q && !tx_done_q;
            seal_txo_desc.last = !final_piece;
            hash_valid = verdict.new_record && !hash_done_q;
            out_ghash_blk.data = aad_block(64'(desc.record_index), context_t'(context_id),
                                           verdict.epoch);
            out_ghash_blk.first = 1'b1;
            step = step_tx && (step_hash || !verdict.new_record);
            head_pop = step;
          end else begin
            tx_valid = head_valid_q;
            step = tx_fire;
            head_pop = tx_fire;
            done = tx_fire && head.eop;
          end
        end
        EMIT_DATA: begin
          if (seal) begin
            tx_valid = head_valid_q && (key_valid_q || !have_key) && !tx_done_q && !wait_j0;
            seal_txo_beat.data = cipher;
            seal_txo_beat.nullify = head.eop && beat_bad;
            hash_valid = head_valid_q && key_valid_q && have_key && !hash_done_q && !wait_j0;
            out_ghash_blk.data = beat_to_block(cipher);
            out_ghash_blk.first = first_data_q && restore_q && !verdict.new_record;
            out_ghash_blk.resume = first_data_q && restore_q && !verdict.new_record;
            out_ghash_blk.pause = head.eop && !final_piece && !chain_now;
            step = step_tx && (step_hash || !have_key);
            head_pop = step;
            key_pop = step && have_key;
            done = step && head.eop && !final_piece && (blocks_after == '0);
          end else begin
            tx_valid = head_valid_q;
            step = tx_fire;
            head_pop = tx_fire;
            done = tx_fire && head.eop;
          end
        end
        EMIT_DRAIN: begin
          step = head_valid_q && (key_valid_q || !have_key);
          head_pop = step;
          key_pop = step && have_key;
          done = step && head.eop && (blocks_after == '0) && !j0_left_q;
        end
        EMIT_FLUSH: begin
          key_pop = key_valid_q && (have_key || j0_left_q);
          done = !have_key && !j0_left_q && (discard_q || !final_piece);
        end
        EMIT_MARKER: begin
          tx_valid = 1'b1;
          seal_txo_beat = '0;
          seal_txo_beat.sop = 1'b1;
          seal_txo_beat.eop = 1'b1;
          seal_txo_desc = '0;
          seal_txo_desc.pnum = desc.pnum;
          seal_txo_desc.last = 1'b1;
          seal_txo_desc.marker = 1'b1;
          done = tx_fire;
        end
        EMIT_META_HEADER, EMIT_META_COUNTER, EMIT_META_TAG: begin
          seal_txo_beat = '0;
          seal_txo_desc.hdr.kind = KIND_MWR;
          seal_txo_desc.hdr.poisoned = 1'b0;
          seal_txo_desc.hdr.length_dw = MetadataLengthDw;
          seal_txo_desc.hdr.first_be = 4'hF;
          seal_txo_desc.hdr.last_be = 4'hF;
          seal_txo_desc.hdr.address = metadata_address[ADDR_W-1:2];
          seal_txo_desc.last = 1'b1;
          seal_txo_desc.marker = 1'b0;
          hash_valid = !length_done_q && key_valid_q;
          out_ghash_blk.data = length_block(RECORD_BYTES);
          out_ghash_blk.last = 1'b1;
          key_pop = hash_fire;
          if (phase_q == EMIT_META_HEADER) begin
            tx_valid = 1'b1;
            seal_txo_beat.sop = 1'b1;
          end else if (phase_q == EMIT_META_COUNTER) begin
            tx_valid = 1'b1;
            seal_txo_beat.data = {32'h0, verdict.epoch, verdict.counter};
          end else begin
            tx_valid = tag_held_q || tag_now;
            seal_txo_beat.data = block_to_beat(tag_held_q ? tag_q : ghash_out_tag);
            seal_txo_beat.eop = 1'b1;
            done = tx_fire;
          end
        end
        default: ;
      endcase
    end
  end

  assign seal_txo_valid = tx_valid;
  assign out_ghash_blk_valid = hash_valid;
  assign out_ghash_key = hash_key;
  assign out_ghash_ekj0 = key_head.block;
  assign out_ghash_restore_state = state_row;

  // Close the piece's hash on its last data beat
  logic piece_end;
  logic bad_next;

  assign piece_end = current_valid_q && (phase_q == EMIT_DATA) && seal && step && head.eop;
  assign bad_next  = bad_q || killed || (seal && (phase_q == EMIT_DATA) && step && beat_bad);

  // Step through the entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ptr_q     <= '0;
      current_ptr_q   <= '0;
      current_valid_q <= 1'b0;
      phase_q         <= EMIT_HEAD;
      head_first_q    <= 1'b0;
      discard_q       <= 1'b0;
      bad_q           <= 1'b0;
      tx_done_q       <= 1'b0;
      hash_done_q     <= 1'b0;
      first_data_q    <= 1'b0;
      restore_q       <= 1'b0;
      length_done_q   <= 1'b0;
      chain_hold_q    <= 1'b0;
      chain_q         <= 1'b0;
      blocks_left_q   <= '0;
      j0_left_q       <= 1'b0;
    end else begin
      head_first_q <= start;
      if (head_first_q) begin
        discard_q <= discard;
      end
      chain_hold_q <= hash_valid && !ghash_out_blk_ready;
      chain_q      <= chain_now;
      if (tx_fire && !step) begin
        tx_done_q <= 1'b1;
      end
      if (hash_fire && !step) begin
        hash_done_q <= 1'b1;
      end
      if (step) begin
        tx_done_q   <= 1'b0;
        hash_done_q <= 1'b0;
      end
      if (current_valid_q && (phase_q != EMIT_HEAD) && step) begin
        bad_q <= bad_next;
      end
      if (hash_fire && out_ghash_blk.last) begin
        length_done_q <= 1'b1;
      end
      if (key_pop) begin
        if (have_key) begin
          blocks_left_q <= blocks_left_q - 1'b1;
        end else begin
          j0_left_q <= 1'b0;
        end
      end

      // Move to the next phase
      if (current_valid_q) begin
        unique case (phase_q)
          EMIT_HEAD: begin
            if (step) begin
              phase_q <= discard ? EMIT_DRAIN : EMIT_DATA;
              if (head.eop) begin
                phase_q <= EMIT_FLUSH;
              end
              first_data_q <= 1'b1;
              bad_q <= killed;
              blocks_left_q <= seal ? desc.hdr.length_dw[6:2] : '0;
              j0_left_q <= seal && final_piece;
            end
          end
          EMIT_DATA: begin
            if (step) begin
              first_data_q <= 1'b0;
              if (head.eop && seal && (final_piece || (blocks_after != '0))) begin
                phase_q <= (bad_next || (blocks_after != '0) || !final_piece) ?
                    EMIT_FLUSH : EMIT_META_HEADER;
              end
            end
          end
          EMIT_DRAIN: begin
            if (step && head.eop) begin
              phase_q <= EMIT_FLUSH;
            end
          end
          EMIT_FLUSH: begin
            if (!have_key && !j0_left_q && !discard_q && final_piece) begin
              phase_q <= EMIT_MARKER;
            end
          end
          EMIT_META_HEADER: begin
            if (tx_fire) begin
              phase_q <= EMIT_META_COUNTER;
            end
          end
          EMIT_META_COUNTER: begin
            if (tx_fire) begin
              phase_q <= EMIT_META_TAG;
            end
          end
          default: ;
        endcase
      end

      // Take the next entry
      if (done) begin
        current_valid_q <= 1'b0;
      end
      if (start) begin
        start_ptr_q     <= start_ptr_q + 1'b1;
        current_ptr_q   <= start_ptr_q;
        current_valid_q <= 1'b1;
        phase_q         <= EMIT_HEAD;
        discard_q       <= 1'b0;
        bad_q           <= 1'b0;
        tx_done_q       <= 1'b0;
        hash_done_q     <= 1'b0;
        first_data_q    <= 1'b0;
        length_done_q   <= 1'b0;
        restore_q       <= !(hash_open_next && (hash_context_next == entry_context[start_entry]));
      end
    end
  end

  // Follow the hash chain across pieces

  assign pausing = hash_fire && out_ghash_blk.pause;

  always_comb begin
    hash_open_next = hash_open_q;
    hash_context_next = hash_context_q;
    if (current_valid_q && seal && (phase_q == EMIT_HEAD) && step && verdict.new_record) begin
      hash_open_next = 1'b0;
    end
    if (drop_marker && (hash_context_q == context_id)) begin
      hash_open_next = 1'b0;
    end
    if (piece_end) begin
      hash_open_next = !final_piece && !out_ghash_blk.pause && !bad_next;
      hash_context_next = context_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_open_q    <= 1'b0;
      hash_context_q <= '0;
      save_wait_q    <= '0;
      save_context_q <= '0;
    end else begin
      hash_open_q    <= hash_open_next;
      hash_context_q <= hash_context_next;
      if (pausing) begin
        save_wait_q    <= 2'd3;
        save_context_q <= context_id;
      end else if (save_wait_q != '0) begin
        save_wait_q <= save_wait_q - 1'b1;
      end
    end
  end

  // Hold the tag, which the engine shows for one cycle only

  assign tag_now = ghash_out_tag_valid && tag_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wait_q <= 1'b0;
      tag_held_q <= 1'b0;
    end else begin
      if (hash_fire && out_ghash_blk.last) begin
        tag_wait_q <= 1'b1;
      end else if (ghash_out_tag_valid) begin
        tag_wait_q <= 1'b0;
      end
      if (done) begin
        tag_held_q <= 1'b0;
      end else if (tag_now) begin
        tag_held_q <= 1'b1;
      end
    end
  end

  // Gate the tag register, since it loads once per record
  logic tag_clk;

  gva_clock_gate u_tag_gate (
      .clk        (clk),
      .enable     (tag_now),
      .test_enable(1'b0),
      .clk_gated  (tag_clk)
  );

  always_ff @(posedge tag_clk) begin
    tag_q <= ghash_out_tag;
  end

  // Abandon the rest of a record whose piece failed, as a zeroize would. A record's last piece
  // needs nothing, because the record closed when its requests went out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandon         <= 1'b0;
      abandon_entry   <= '0;
      abandon_context <= '0;
    end else begin
      abandon <= current_valid_q && seal && !final_piece && (phase_q == EMIT_DATA) && step &&
          (head.nullify || !have_key || !key_head.slot_valid);
      if (current_valid_q && seal && !final_piece && (phase_q == EMIT_DATA) && step &&
          (head.nullify || !have_key || !key_head.slot_valid)) begin
        abandon_entry   <= current_entry;
        abandon_context <= context_id;
      end
    end
  end

  // Count drops and log their headers
  logic nullified;

  assign drop_marker = current_valid_q && (phase_q == EMIT_HEAD) && discard && tx_fire;
  assign nullified = current_valid_q && seal && (phase_q == EMIT_DATA) && tx_fire &&
      seal_txo_beat.nullify && !head.nullify;

  // Engine records are reported to the engine instead of counted and logged
  gva_seal_outbound_events u_events (
      .clk               (clk),
      .rst_n             (rst_n),
      .drop_marker       (drop_marker && !desc.internal),
      .nullified         (nullified && !desc.internal),
      .outcome           (verdict.outcome),
      .sec_cause         (verdict.sec_cause),
      .context_id        (context_t'(context_id)),
      .header            (header),
      .out_ctx_event     (out_ctx_event),
      .seal_svc_events   (seal_svc_events),
      .seal_svc_error    (seal_svc_error),
      .out_svc_sec_events(out_svc_sec_events)
  );

  // Map a drop decided before the output to the engine's outcome
  copy_outcome_e drop_outcome;
  copy_outcome_e drop_outcome_q;
  copy_outcome_e outcome;
  logic          refused_q;
  logic          outcome_valid_q;
  logic [   7:0] outcome_tag_q;
  copy_outcome_e outcome_q;

  always_comb begin
    drop_outcome = OUTCOME_REFUSED;
    if (killed || (verdict.outcome == OUTCOME_DISCARD)) begin
      drop_outcome = OUTCOME_DISCARDED;
    end else if (verdict.outcome == OUTCOME_SEALED_DROP) begin
      unique case (verdict.sec_cause)
        SEC_NO_KEY:      drop_outcome = OUTCOME_NO_KEY;
        SEC_EXHAUSTED:   drop_outcome = OUTCOME_EXHAUSTED;
        SEC_QUARANTINED: drop_outcome = OUTCOME_QUARANTINE;
        default:         drop_outcome = OUTCOME_REFUSED;
      endcase
    end
  end

  // Pick the outcome as the entry ends. A sealed record nullified on the way out was discarded,
  // unless its own last beat came nullified.
  always_comb begin
    if (discard) begin
      outcome = head_first_q ? drop_outcome : drop_outcome_q;
    end else if (phase_q == EMIT_META_TAG) begin
      outcome = OUTCOME_SEALED;
    end else if (refused_q) begin
      outcome = OUTCOME_REFUSED;
    end else begin
      outcome = OUTCOME_DISCARDED;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_outcome_q  <= OUTCOME_REFUSED;
      refused_q       <= 1'b0;
      outcome_valid_q <= 1'b0;
      outcome_tag_q   <= '0;
      outcome_q       <= OUTCOME_SEALED;
    end else begin
      if (head_first_q) begin
        drop_outcome_q <= drop_outcome;
      end
      if (start) begin
        refused_q <= 1'b0;
      end else if (current_valid_q && seal && (phase_q == EMIT_DATA) && step && !killed &&
                   key_head.slot_valid && (head.nullify || !have_key)) begin
        refused_q <= 1'b1;
      end
      outcome_valid_q <= current_valid_q && done && candidate && desc.internal;
      if (current_valid_q && done) begin
        outcome_tag_q <= desc.hdr.tag;
        outcome_q     <= outcome;
      end
    end
  end

  assign seal_copy_outcome_valid = outcome_valid_q;
  assign seal_copy_outcome_tag = outcome_tag_q;
  assign seal_copy_outcome = outcome_q;

endmodule
