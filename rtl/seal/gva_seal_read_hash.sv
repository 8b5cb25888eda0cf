// Sealed-read hash
module gva_seal_read_hash
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_read_pkg::*;
  import gva_ghash_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Data lines
    input  logic         data_line_valid,
    input  gva_rd_line_t data_line,
    output logic         line_ready,

    // Per-record words
    input  logic                          start_valid,
    input  logic     [         TAG_W-1:0] start_tag,
    input  context_t                      start_context,
    input  logic     [RECORD_INDEX_W-1:0] start_record_index,
    input  logic                          record_write_valid,
    input  logic     [         TAG_W-1:0] record_write_tag,
    input  logic     [       BLOCK_W-1:0] record_write_expected,
    input  logic                          epoch_write_valid,
    input  epoch_t                        epoch_write_data,
    input  logic                          lookup_done_valid,
    input  logic     [         TAG_W-1:0] lookup_done_tag,
    input  logic                          lookup_done_ok,
    input  logic     [       BLOCK_W-1:0] lookup_done_h,
    input  logic     [       BLOCK_W-1:0] lookup_done_h_squared,
    input  logic                          ekj0_write_valid,
    input  logic     [         TAG_W-1:0] ekj0_write_tag,
    input  logic     [       BLOCK_W-1:0] ekj0_write_data,
    output logic                          prep_room,

    // Record state of the verifier
    input logic [NUM_TAGS-1:0] dead,
    input logic                lookup_open,
    input logic [   TAG_W-1:0] lookup_open_tag,
    input logic [NUM_TAGS-1:0] aes_pending,
    input logic                response_open,
    input logic [   TAG_W-1:0] response_open_tag,
    input logic                lookup_done_live,
    input logic                release_valid,
    input logic [   TAG_W-1:0] release_tag,

    // GHASH
    output logic               rd_ghash_blk_valid,
    output gva_ghash_out_blk_t rd_ghash_blk,
    input  logic               ghash_rd_blk_ready,
    output gva_ghash_key_t     rd_ghash_key,
    output gva_ghash_word_t    rd_ghash_ekj0,
    output gva_ghash_word_t    rd_ghash_expected_tag,
    output gva_ghash_word_t    rd_ghash_restore_state,
    input  logic               ghash_rd_result_valid,
    input  gva_ghash_result_t  ghash_rd_result,
    input  logic               ghash_rd_save_valid,
    input  gva_ghash_word_t    ghash_rd_save_state,

    // Tag check
    output logic                    check_valid,
    output logic     [   TAG_W-1:0] check_tag,
    output logic                    check_match,
    output logic     [   TAG_W-1:0] check_next_tag,
    output context_t                check_context,
    output logic     [NUM_TAGS-1:0] hash_busy
);

  localparam int unsigned LINE_DEPTH = 16;
  localparam int unsigned LINE_PTR_W = $clog2(LINE_DEPTH);
  localparam int unsigned PREP_DEPTH = 4;
  localparam int unsigned PREP_PTR_W = $clog2(PREP_DEPTH);
  localparam int unsigned LAST_LINE = RECORD_BYTES / DATA_BYTES - 1;
  localparam int unsigned LINE_W = (LAST_LINE > 0) ? $clog2(LAST_LINE + 1) : 1;
  localparam logic [BLOCK_W-1:0] RECORD_LENGTH_BLOCK = {64'd128, 64'(RECORD_BYTES * 8)};

  typedef enum logic [1:0] {
    BLOCK_AAD    = 2'd0,
    BLOCK_DATA   = 2'd1,
    BLOCK_LENGTH = 2'd2
  } block_kind_e;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [NUM_TAGS-1:0] tag_mask_t;
  typedef logic [LINE_PTR_W:0] line_ptr_t;

  function automatic tag_mask_t tag_bit(logic valid, tag_t tag);
    return valid ? (tag_mask_t'(1) << tag) : '0;
  endfunction

  // Line queue: data, tags and last flags in register files
  typedef struct packed {
    logic last;
    tag_t tag;
  } line_word_t;

  line_ptr_t               queue_write_q;
  line_ptr_t               queue_read_q;
  line_ptr_t               queue_count;
  line_ptr_t               queue_count_next;
  line_ptr_t               queue_write_next;
  logic                    line_ready_q;
  logic                    queue_push;
  logic                    queue_pop;
  logic                    data_last;
  line_word_t              data_word;
  logic       [DATA_W-1:0] queue_read_data;

  assign line_ready = line_ready_q;
  assign queue_push = data_line_valid;
  // A record sits at its own offset in the slot, so only the low line bits count
  assign data_last = data_line.line[LINE_W-1:0] == LINE_W'(LAST_LINE);
  assign data_word = '{last: data_last, tag: tag_t'(data_line.tag)};
  assign queue_count = queue_write_q - queue_read_q;
  assign queue_write_next = queue_write_q + line_ptr_t'(queue_push);
  assign queue_count_next = queue_write_next - queue_read_q - line_ptr_t'(queue_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      line_ready_q  <= 1'b0;
    end else begin
      queue_write_q <= queue_write_next;
      line_ready_q  <= queue_count_next < line_ptr_t'(LINE_DEPTH);
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
    end
  end

  // Head of the queue and the line behind it, which may be arriving now. The head sits in
  // flops. The line behind it is the output of the word register file, or a flop copy when it
  // was written too late to be read there.
  logic       [LINE_PTR_W-1:0] head_index;
  logic                        head_valid;
  line_word_t                  head_q;
  tag_t                        head_tag;
  logic                        head_last;
  logic                        head_discard;
  logic                        head_ready;
  logic                        next_queued;
  logic                        next_valid;
  line_word_t                  next_read_word;
  line_word_t                  next_copy_q;
  logic                        next_copied_q;
  line_word_t                  next_word;
  tag_t                        next_tag;
  logic                        next_last;
  logic                        next_continues;
  logic                        next_read;
  logic                        next_copy;
  logic                        head_preparing;
  logic                        head_ekj0_ready;

  assign head_index = queue_read_q[LINE_PTR_W-1:0];
  assign head_valid = queue_count != '0;
  assign head_tag = head_q.tag;
  assign head_last = head_q.last;
  assign head_discard = head_valid && dead[head_tag];

  // A record takes lines once its lookup was good and its L times H is saved. A failed lookup
  // makes the record dead in the cycle after its result, when a good one has its preparation
  // queued. The last line also waits for E(K,J0), because it ends the hash by itself. Responses
  // come back in issue order, so E(K,J0) is in once the record has no response left or is the
  // one being answered.
  assign head_ekj0_ready = !aes_pending[head_tag] ||
      (response_open && (response_open_tag == head_tag));
  assign head_ready = head_valid && !dead[head_tag] &&
      !(lookup_open && (lookup_open_tag == head_tag)) && !head_preparing &&
      (!head_last || head_ekj0_ready);

  assign next_queued = queue_count > line_ptr_t'(1);
  assign next_valid = next_queued || (queue_count == line_ptr_t'(1) && queue_push);
  assign next_word = next_copied_q ? next_copy_q : next_read_word;
  assign next_tag = next_queued ? next_word.tag : data_word.tag;
  assign next_last = next_queued ? next_word.last : data_word.last;

  // Read the line two behind the head as the head leaves, if it was written a cycle ago or
  // earlier. A line written right behind the head is copied instead, because a read of its
  // entry in the same cycle would return the old word.
  assign next_read = queue_pop && (queue_count > line_ptr_t'(2));
  assign next_copy = queue_push && (queue_count - line_ptr_t'(queue_pop) == line_ptr_t'(1));

  gva_ram_1r1w #(
      .WIDTH($bits(line_word_t)),
      .DEPTH(LINE_DEPTH),
      .MACRO("fakeregfile_32x46")
  ) u_line_words (
      .clk         (clk),
      .write_enable(queue_push),
      .write_addr  (queue_write_q[LINE_PTR_W-1:0]),
      .write_data  (data_word),
      .read_enable (next_read),
      .read_addr   (head_index + LINE_PTR_W'(2)),
      .read_data   (next_read_word)
  );

  // The head is reset so that it never shows an unknown tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q        <= '0;
      next_copy_q   <= '0;
      next_copied_q <= 1'b0;
    end else begin
      if (queue_pop) begin
        head_q <= '{last: next_last, tag: next_tag};
      end else if (!head_valid && queue_push) begin
        head_q <= data_word;
      end
      if (next_copy) begin
        next_copy_q   <= data_word;
        next_copied_q <= 1'b1;
      end else if (next_read) begin
        next_copied_q <= 1'b0;
      end
    end
  end

  // A line is hashed without a save only when the next line of its record is already here,
  // and never right before the record's last line, which must find the hash in sum form
  assign next_continues = next_valid && (next_tag == head_tag) && !next_last && !head_last;

  // Preparation queue: the AAD block and the L times H block of each record with a good lookup
  // that was not released meanwhile. A release marks the entries of its tag, so that they are
  // dropped even if the tag has started a new record by the time they reach the head.
  tag_t                  prep_tag_q      [PREP_DEPTH];
  logic [PREP_DEPTH-1:0] prep_released_q;
  logic [  PREP_PTR_W:0] prep_write_q;
  logic [  PREP_PTR_W:0] prep_read_q;
  logic                  prep_length_q;
  logic                  prep_valid;
  tag_t                  prep_tag;
  logic                  prep_discard;
  logic                  prep_pop;
  logic                  prep_push;

  assign prep_push = lookup_done_valid && lookup_done_ok && lookup_done_live;
  assign prep_valid = prep_write_q != prep_read_q;
  assign prep_tag = prep_tag_q[prep_read_q[PREP_PTR_W-1:0]];
  assign prep_discard = prep_valid &&
      (dead[prep_tag] || prep_released_q[prep_read_q[PREP_PTR_W-1:0]]);

  // One lookup is open at a time, so room at the take is room at the push
  assign prep_room = (prep_write_q - prep_read_q) < (PREP_PTR_W + 1)'(PREP_DEPTH);

  // Load stage: lines first, then the preparation of new records
  logic        issue_valid_q;
  block_kind_e issue_kind_q;
  tag_t        issue_tag_q;
  logic        issue_final_q;
  logic        issue_pause_q;
  logic        issue_fire;
  logic        load_enable;
  logic        load;
  block_kind_e load_kind;
  tag_t        load_tag;
  logic        times_save;
  tag_t        save_tag;

  assign load_enable = !issue_valid_q || issue_fire;

  always_comb begin
    load = 1'b0;
    load_kind = BLOCK_DATA;
    load_tag = head_tag;
    if (head_ready) begin
      load = load_enable;
    end else if (prep_valid && !prep_discard) begin
      load = load_enable;
      load_kind = prep_length_q ? BLOCK_LENGTH : BLOCK_AAD;
      load_tag = prep_tag;
    end
  end

  assign queue_pop = head_discard || (load && load_kind == BLOCK_DATA);
  assign prep_pop  = prep_discard || (load && load_kind == BLOCK_LENGTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_write_q  <= '0;
      prep_read_q   <= '0;
      prep_length_q <= 1'b0;
    end else begin
      if (prep_push) begin
        prep_write_q <= prep_write_q + 1'b1;
      end
      if (prep_pop) begin
        prep_read_q   <= prep_read_q + 1'b1;
        prep_length_q <= 1'b0;
      end else if (load && load_kind == BLOCK_AAD) begin
        prep_length_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prep_push) begin
      prep_tag_q[prep_write_q[PREP_PTR_W-1:0]] <= lookup_done_tag;
    end
  end

  // Mark the entries of a released tag, which a push of the same cycle never is
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_released_q <= '0;
    end else begin
      for (int entry = 0; entry < PREP_DEPTH; entry++) begin
        if (prep_push && (prep_write_q[PREP_PTR_W-1:0] == PREP_PTR_W'(entry))) begin
          prep_released_q[entry] <= 1'b0;
        end else if (release_valid && (prep_tag_q[entry] == release_tag)) begin
          prep_released_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      issue_kind_q  <= BLOCK_DATA;
      issue_tag_q   <= '0;
      issue_final_q <= 1'b0;
      issue_pause_q <= 1'b1;
    end else if (load) begin
      issue_valid_q <= 1'b1;
      issue_kind_q  <= load_kind;
      issue_tag_q   <= load_tag;
      issue_final_q <= load_kind == BLOCK_DATA && head_last;
      issue_pause_q <= !(load_kind == BLOCK_DATA && next_continues);
    end else if (issue_fire) begin
      issue_valid_q <= 1'b0;
    end
  end

  // Per-record words, read when a block is loaded
  logic           [RECORD_INDEX_W-1:0] aad_index;
  context_t                            aad_context;
  logic           [       BLOCK_W-1:0] expected_word;
  epoch_t                              epoch_word;
  gva_ghash_key_t                      key_word;
  logic           [       BLOCK_W-1:0] times_word;
  logic           [       BLOCK_W-1:0] ekj0_word;
  logic           [       BLOCK_W-1:0] partial_word;
  tag_t                                partial_tag;
  logic                                partial_reread;

  gva_ram_1r1w #(
      .WIDTH(RECORD_INDEX_W + CONTEXT_W),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_32x46")
  ) u_aad_words (
      .clk         (clk),
      .write_enable(start_valid),
      .write_addr  (start_tag),
      .write_data  ({start_record_index, start_context}),
      .read_enable (load),
      .read_addr   (load_tag),
      .read_data   ({aad_index, aad_context})
  );

  gva_ram_1r1w #(
      .WIDTH(BLOCK_W),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_32x46")
  ) u_expected_words (
      .clk         (clk),
      .write_enable(record_write_valid),
      .write_addr  (record_write_tag),
      .write_data  (record_write_expected),
      .read_enable (load),
      .read_addr   (load_tag),
      .read_data   (expected_word)
  );

  // The epoch comes a cycle after the expected tag
  gva_ram_1r1w #(
      .WIDTH(EPOCH_W),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_32x46")
  ) u_epochs (
      .clk         (clk),
      .write_enable(epoch_write_valid),
      .write_addr  (record_write_tag),
      .write_data  (epoch_write_data),
      .read_enable (load),
      .read_addr   (load_tag),
      .read_data   (epoch_word)
  );

  gva_ram_1r1w #(
      .WIDTH($bits(gva_ghash_key_t)),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_32x46")
  ) u_hash_keys (
      .clk         (clk),
      .write_enable(lookup_done_valid && lookup_done_ok),
      .write_addr  (lookup_done_tag),
      .write_data  (gva_ghash_key_t'{h_squared: lookup_done_h_squared, h: lookup_done_h}),
      .read_enable (load),
      .read_addr   (load_tag),
      .read_data   (key_word)
  );

  // L times H of each record, so that its last line can end the hash
  gva_ram_1r1w #(
      .WIDTH(BLOCK_W),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_32x46")
  ) u_length_times (
      .clk         (clk),
      .write_enable(times_save),
      .write_addr  (save_tag),
      .write_data  (ghash_rd_save_state),
      .read_enable (load),
      .read_addr   (load_tag),
      .read_data   (times_word)
  );

  gva_ram_1r1w #(
      .WIDTH(BLOCK_W),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_32x46")
  ) u_ekj0 (
      .clk         (clk),
      .write_enable(ekj0_write_valid),
      .write_addr  (ekj0_write_tag),
      .write_data  (ekj0_write_data),
      .read_enable (load),
      .read_addr   (load_tag),
      .read_data   (ekj0_word)
  );

  gva_ram_1r1w #(
      .WIDTH(BLOCK_W),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_32x46")
  ) u_partials (
      .clk         (clk),
      .write_enable(ghash_rd_save_valid && !times_save),
      .write_addr  (save_tag),
      .write_data  (ghash_rd_save_state),
      .read_enable (load || partial_reread),
      .read_addr   (partial_tag),
      .read_data   (partial_word)
  );

  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(LINE_DEPTH),
      .MACRO("fakeregfile_32x46")
  ) u_line_data (
      .clk         (clk),
      .write_enable(queue_push),
      .write_addr  (queue_write_q[LINE_PTR_W-1:0]),
      .write_data  (data_line.data),
      .read_enable (load && load_kind == BLOCK_DATA),
      .read_addr   (head_index),
      .read_data   (queue_read_data)
  );

  // Read the partial again when a save of the loaded record lands after its read
  logic partial_stale_q;
  logic partial_save_hit;

  assign partial_tag = load ? load_tag : issue_tag_q;
  assign partial_save_hit = ghash_rd_save_valid && !times_save && (save_tag == partial_tag);
  assign partial_reread = partial_stale_q && !load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_stale_q <= 1'b0;
    end else begin
      partial_stale_q <= partial_save_hit;
    end
  end

  // Track the client's chain and the blocks in the engine
  logic chain_valid_q;
  tag_t chain_tag_q;
  logic engine_valid_q[2];
  tag_t engine_tag_q  [2];
  logic engine_times_q[2];
  logic issue_fresh;
  logic issue_first;
  logic issue_resume;
  logic save_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid_q     <= 1'b0;
      chain_tag_q       <= '0;
      engine_valid_q[0] <= 1'b0;
      engine_valid_q[1] <= 1'b0;
      engine_tag_q[0]   <= '0;
      engine_tag_q[1]   <= '0;
      engine_times_q[0] <= 1'b0;
      engine_times_q[1] <= 1'b0;
    end else begin
      if (issue_fire) begin
        chain_valid_q <= !issue_final_q && (issue_kind_q != BLOCK_LENGTH);
        chain_tag_q   <= issue_tag_q;
      end
      engine_valid_q[0] <= issue_fire;
      engine_valid_q[1] <= engine_valid_q[0];
      engine_tag_q[0]   <= issue_tag_q;
      engine_tag_q[1]   <= engine_tag_q[0];
      engine_times_q[0] <= issue_fire && (issue_kind_q == BLOCK_LENGTH);
      engine_times_q[1] <= engine_times_q[0];
    end
  end

  assign save_tag   = engine_tag_q[1];
  assign times_save = ghash_rd_save_valid && engine_times_q[1];

  // Carry the record's context to the tag check, from the AAD word read with the block
  context_t engine_context_q[2];

  always_ff @(posedge clk) begin
    engine_context_q[0] <= aad_context;
    engine_context_q[1] <= engine_context_q[0];
  end

  // Find the head's record among the preparations still queued, loaded or in the engine
  logic [PREP_PTR_W-1:0] prep_offset;

  always_comb begin
    head_preparing = issue_valid_q && (issue_kind_q == BLOCK_LENGTH) && (issue_tag_q == head_tag);
    prep_offset = '0;
    for (int entry = 0; entry < PREP_DEPTH; entry++) begin
      prep_offset = PREP_PTR_W'(entry) - prep_read_q[PREP_PTR_W-1:0];
      if ((prep_tag_q[entry] == head_tag) && !prep_released_q[entry] &&
          ((PREP_PTR_W + 1)'(prep_offset) < prep_write_q - prep_read_q)) begin
        head_preparing = 1'b1;
      end
    end
    for (int stage = 0; stage < 2; stage++) begin
      if (engine_times_q[stage] && (engine_tag_q[stage] == head_tag)) begin
        head_preparing = 1'b1;
      end
    end
  end

  // Present the block; a resumed record waits for a save still on its way
  assign issue_fresh  = (issue_kind_q == BLOCK_AAD) || (issue_kind_q == BLOCK_LENGTH);
  assign issue_first  = issue_fresh || !chain_valid_q || (chain_tag_q != issue_tag_q);
  assign issue_resume = issue_first && !issue_fresh;
  assign save_pending = engine_valid_q[1] && (engine_tag_q[1] == issue_tag_q);

  always_comb begin
    rd_ghash_blk.first  = issue_first;
    rd_ghash_blk.resume = issue_resume;
    rd_ghash_blk.last   = issue_final_q;
    rd_ghash_blk.pause  = issue_pause_q && !issue_final_q;
    unique case (issue_kind_q)
      BLOCK_AAD:  rd_ghash_blk.data = aad_block(64'(aad_index), aad_context, epoch_word);
      BLOCK_DATA: rd_ghash_blk.data = beat_to_block(queue_read_data);
      default:    rd_ghash_blk.data = RECORD_LENGTH_BLOCK;
    endcase
  end

  assign rd_ghash_blk_valid = issue_valid_q && !(issue_resume && (save_pending || partial_stale_q));
  assign issue_fire = rd_ghash_blk_valid && ghash_rd_blk_ready;

  // The last line takes H squared and adds L times H to E(K,J0) in place of a length block.
  // The engine reads E(K,J0) only with a last block, so the sum needs no select.
  assign rd_ghash_key = '{
          h_squared: key_word.h_squared,
          h: issue_final_q ? key_word.h_squared : key_word.h
      };
  assign rd_ghash_ekj0 = ekj0_word ^ times_word;
  assign rd_ghash_expected_tag = expected_word;
  assign rd_ghash_restore_state = partial_word;

  // Tag check of the last block
  assign check_valid = ghash_rd_result_valid;
  assign check_tag = engine_tag_q[1];
  assign check_match = ghash_rd_result.match;
  assign check_next_tag = engine_tag_q[0];
  assign check_context = engine_context_q[1];

  // Released tags whose lines may still be queued or whose blocks may still be in the load
  // stage or the engine, in two windows. A window ends when the queue has drained to the point
  // of its latest release and every block that was loaded by then has left the engine. The
  // newer window waits behind the older one, so a steady stream of releases cannot hold a tag
  // busy for long. The queue's read point never passes the newer window's mark before the older
  // window ends, unless the older one still waits for blocks, so each window keeps whether its
  // mark was reached.
  typedef struct packed {
    logic issue;
    logic engine_first;
    logic engine_second;
  } pipe_blocks_t;

  tag_mask_t    release_mask;
  tag_mask_t    older_mask_q;
  tag_mask_t    newer_mask_q;
  line_ptr_t    older_mark_q;
  line_ptr_t    newer_mark_q;
  logic         older_reached_q;
  logic         newer_reached_q;
  pipe_blocks_t older_blocks_q;
  logic         newer_issue_q;
  logic         newer_engine_q;
  pipe_blocks_t blocks_next;
  pipe_blocks_t older_blocks_next;
  pipe_blocks_t newer_blocks_next;
  logic         older_reached;
  logic         newer_reached;
  logic         older_done;

  assign release_mask = tag_bit(release_valid, release_tag);
  assign older_reached = older_reached_q || (queue_read_q == older_mark_q);
  assign newer_reached = newer_reached_q || (queue_read_q == newer_mark_q);
  assign older_done = older_reached && (older_blocks_q == '0);

  // Blocks in the load stage and the engine in the next cycle, all loaded by now
  assign blocks_next = '{
          issue: load || (issue_valid_q && !issue_fire),
          engine_first: issue_fire,
          engine_second: engine_valid_q[0]
      };

  // Follow the blocks that a window waits for down the engine
  assign older_blocks_next = '{
          issue: older_blocks_q.issue && !issue_fire,
          engine_first: older_blocks_q.issue && issue_fire,
          engine_second: older_blocks_q.engine_first
      };
  // The newer window ends a cycle after its latest release at the earliest, when a block in the
  // engine's second stage has left, so it keeps the first two places only
  assign newer_blocks_next = '{
          issue: newer_issue_q && !issue_fire,
          engine_first: newer_issue_q && issue_fire,
          engine_second: newer_engine_q
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_mask_q    <= '0;
      newer_mask_q    <= '0;
      older_mark_q    <= '0;
      newer_mark_q    <= '0;
      older_reached_q <= 1'b0;
      newer_reached_q <= 1'b0;
      older_blocks_q  <= '0;
      newer_issue_q   <= 1'b0;
      newer_engine_q  <= 1'b0;
    end else if (older_mask_q == '0 || older_done) begin
      older_mask_q    <= newer_mask_q | release_mask;
      newer_mask_q    <= '0;
      newer_reached_q <= 1'b0;
      newer_issue_q   <= 1'b0;
      newer_engine_q  <= 1'b0;
      if (release_valid) begin
        older_mark_q    <= queue_write_next;
        older_reached_q <= 1'b0;
        older_blocks_q  <= blocks_next;
      end else begin
        older_mark_q    <= newer_mark_q;
        older_reached_q <= newer_reached;
        older_blocks_q  <= newer_blocks_next;
      end
    end else begin
      older_reached_q <= older_reached;
      older_blocks_q  <= older_blocks_next;
      newer_mask_q    <= newer_mask_q | release_mask;
      if (release_valid) begin
        newer_mark_q    <= queue_write_next;
        newer_reached_q <= 1'b0;
        newer_issue_q   <= blocks_next.issue;
        newer_engine_q  <= blocks_next.engine_first;
      end else begin
        newer_reached_q <= newer_reached;
        newer_issue_q   <= newer_blocks_next.issue;
        newer_engine_q  <= newer_blocks_next.engine_first;
      end
    end
  end

  // Tags with lines that may be queued or blocks that may be in flight
  assign hash_busy = older_mask_q | newer_mask_q;

  // The result tag and the line's own fields are not needed here
  logic unused_signals;
  assign unused_signals = ^{
    ghash_rd_result.tag,
    data_line.kind,
    data_line.meta_slot,
    data_line.tag
  };

endmodule
