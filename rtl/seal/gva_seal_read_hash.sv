// Sealed-read hash
module gva_seal_read_hash
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_read_pkg::*;
  import gva_ghash_pkg::*;
#(
    localparam int unsigned LINE_DEPTH = 16,
    localparam int unsigned LINE_PTR_W = $clog2(LINE_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Data lines
    input  logic         data_line_valid,
    input  gva_rd_line_t data_line,
    output logic         line_ready,

    // Per-record words
    input logic                              start_valid,
    input tag_index_t                        start_tag,
    input logic                              record_write_valid,
    input tag_index_t                        record_write_tag,
    input gva_rd_record_word_t               record_write_data,
    input logic                              lookup_done_valid,
    input tag_index_t                        lookup_done_tag,
    input logic                              lookup_done_ok,
    input logic                [BLOCK_W-1:0] lookup_done_h,
    input logic                [BLOCK_W-1:0] lookup_done_h_squared,
    input logic                              ekj0_write_valid,
    input tag_index_t                        ekj0_write_tag,
    input logic                [BLOCK_W-1:0] ekj0_write_data,

    // Record state of the verifier
    input logic [NUM_TAGS-1:0] dead,
    input logic [NUM_TAGS-1:0] aes_pending,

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
    output logic                      check_valid,
    output tag_index_t                check_tag,
    output logic                      check_match,
    output logic       [NUM_TAGS-1:0] hash_busy
);

  localparam int unsigned LAST_LINE = (SLOT_BYTES / DATA_BYTES) - 1;

  typedef enum logic [1:0] {
    BLOCK_AAD          = 2'd0,
    BLOCK_DATA         = 2'd1,
    BLOCK_LENGTH       = 2'd2,
    BLOCK_LENGTH_TIMES = 2'd3
  } block_kind_e;

  typedef logic [NUM_TAGS-1:0] tag_mask_t;

  // Lowest set bit of a tag mask
  function automatic tag_index_t first_tag(tag_mask_t mask);
    tag_index_t index;
    index = '0;
    for (int tag = NUM_TAGS - 1; tag >= 0; tag--) begin
      if (mask[tag]) begin
        index = tag_index_t'(tag);
      end
    end
    return index;
  endfunction

  // Line queue: tags and line numbers in flops, data in a register file
  tag_index_t                    queue_tag_q      [LINE_DEPTH];
  logic       [LINE_INDEX_W-1:0] queue_line_q     [LINE_DEPTH];
  logic       [    LINE_PTR_W:0] queue_count_q;
  logic       [  LINE_PTR_W-1:0] queue_write_q;
  logic       [  LINE_PTR_W-1:0] queue_read_q;
  logic                          line_ready_q;
  logic                          queue_push;
  logic                          queue_pop;
  logic       [    LINE_PTR_W:0] queue_count_next;
  logic       [      DATA_W-1:0] queue_read_data;

  assign line_ready = line_ready_q;
  assign queue_push = data_line_valid;
  assign queue_count_next = queue_count_q + (LINE_PTR_W + 1)'(queue_push) -
      (LINE_PTR_W + 1)'(queue_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_write_q <= '0;
      queue_read_q  <= '0;
      line_ready_q  <= 1'b0;
    end else begin
      queue_count_q <= queue_count_next;
      line_ready_q  <= queue_count_next < (LINE_PTR_W + 1)'(LINE_DEPTH);
      if (queue_push) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
    end
  end

  // Entries are reset so that the busy decode never sees unknown tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < LINE_DEPTH; entry++) begin
        queue_tag_q[entry]  <= '0;
        queue_line_q[entry] <= '0;
      end
    end else if (queue_push) begin
      queue_tag_q[queue_write_q]  <= data_line.tag;
      queue_line_q[queue_write_q] <= data_line.line;
    end
  end

  // Load stage: pick the next block and read its words
  tag_index_t  save_tag;
  logic        times_save;
  logic        issue_valid_q;
  block_kind_e issue_kind_q;
  tag_index_t  issue_tag_q;
  logic        issue_final_q;
  logic        load_final;
  tag_mask_t   times_due_q;
  tag_mask_t   times_ready_q;
  tag_mask_t   times_candidates;
  tag_mask_t   final_ready;
  logic        issue_fire;
  logic        load_enable;
  logic        load;
  block_kind_e load_kind;
  tag_index_t  load_tag;
  tag_mask_t   aad_due_q;
  tag_mask_t   hashing_q;
  tag_mask_t   length_due_q;
  tag_mask_t   length_ready;
  tag_mask_t   aad_ready;
  logic        head_valid;
  tag_index_t  head_tag;
  logic        head_last;
  logic        head_discard;
  logic        head_ready;

  assign head_valid = queue_count_q != '0;
  assign head_tag = queue_tag_q[queue_read_q];
  assign head_last = queue_line_q[queue_read_q] == LINE_INDEX_W'(LAST_LINE);
  assign head_discard = head_valid && dead[head_tag];
  assign head_ready = head_valid && !dead[head_tag] && hashing_q[head_tag];
  assign length_ready = length_due_q & ~aes_pending & ~dead;
  assign aad_ready = aad_due_q & ~dead;
  assign times_candidates = times_due_q & ~dead;
  assign final_ready = times_ready_q & ~aes_pending;
  assign load_enable = !issue_valid_q || issue_fire;

  // Finish records first, then open new ones, then hash lines
  always_comb begin
    load = 1'b0;
    load_kind = BLOCK_DATA;
    load_tag = head_tag;
    if (length_ready != '0) begin
      load = load_enable;
      load_kind = BLOCK_LENGTH;
      load_tag = first_tag(length_ready);
    end else if (aad_ready != '0) begin
      load = load_enable;
      load_kind = BLOCK_AAD;
      load_tag = first_tag(aad_ready);
    end else if (times_candidates != '0) begin
      load = load_enable;
      load_kind = BLOCK_LENGTH_TIMES;
      load_tag = first_tag(times_candidates);
    end else if (head_ready) begin
      load = load_enable;
    end
  end

  // The last line ends the record itself once its keystream and L times H are in
  assign load_final = head_last && final_ready[head_tag];

  assign queue_pop  = head_discard || (load && load_kind == BLOCK_DATA);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aad_due_q     <= '0;
      hashing_q     <= '0;
      length_due_q  <= '0;
      times_due_q   <= '0;
      times_ready_q <= '0;
    end else begin
      if (start_valid) begin
        aad_due_q[start_tag]     <= 1'b0;
        hashing_q[start_tag]     <= 1'b0;
        length_due_q[start_tag]  <= 1'b0;
        times_due_q[start_tag]   <= 1'b0;
        times_ready_q[start_tag] <= 1'b0;
      end
      if (lookup_done_valid && lookup_done_ok) begin
        aad_due_q[lookup_done_tag]   <= 1'b1;
        times_due_q[lookup_done_tag] <= 1'b1;
      end
      if (load && load_kind == BLOCK_LENGTH_TIMES) begin
        times_due_q[load_tag] <= 1'b0;
      end
      if (times_save) begin
        times_ready_q[save_tag] <= 1'b1;
      end
      if (load && load_kind == BLOCK_AAD) begin
        aad_due_q[load_tag] <= 1'b0;
        hashing_q[load_tag] <= 1'b1;
      end
      if (load && load_kind == BLOCK_DATA && head_last && !load_final) begin
        length_due_q[load_tag] <= 1'b1;
      end
      if (load && load_kind == BLOCK_LENGTH) begin
        length_due_q[load_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      issue_kind_q  <= BLOCK_DATA;
      issue_tag_q   <= '0;
      issue_final_q <= 1'b0;
    end else if (load) begin
      issue_valid_q <= 1'b1;
      issue_kind_q  <= load_kind;
      issue_tag_q   <= load_tag;
      issue_final_q <= load_kind == BLOCK_DATA && load_final;
    end else if (issue_fire) begin
      issue_valid_q <= 1'b0;
    end
  end

  // Per-record words, read when a block is loaded
  gva_rd_record_word_t               record_word;
  gva_ghash_key_t                    key_word;
  logic                [BLOCK_W-1:0] times_word;
  logic                [BLOCK_W-1:0] ekj0_word;
  logic                [BLOCK_W-1:0] partial_word;
  tag_index_t                        partial_tag;
  logic                              partial_reread;

  gva_ram_1r1w #(
      .WIDTH($bits(gva_rd_record_word_t)),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_32x46")
  ) u_record_words (
      .clk         (clk),
      .write_enable(record_write_valid),
      .write_addr  (record_write_tag),
      .write_data  (record_write_data),
      .read_enable (load),
      .read_addr   (load_tag),
      .read_data   (record_word)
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
      .write_addr  (queue_write_q),
      .write_data  (data_line.data),
      .read_enable (load && load_kind == BLOCK_DATA),
      .read_addr   (queue_read_q),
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
  logic       chain_valid_q;
  tag_index_t chain_tag_q;
  logic       engine_valid_q[2];
  tag_index_t engine_tag_q  [2];
  logic       engine_times_q[2];
  logic       issue_fresh;
  logic       issue_first;
  logic       issue_resume;
  logic       save_pending;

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
        chain_valid_q <= !rd_ghash_blk.last && (issue_kind_q != BLOCK_LENGTH_TIMES);
        chain_tag_q   <= issue_tag_q;
      end
      engine_valid_q[0] <= issue_fire;
      engine_valid_q[1] <= engine_valid_q[0];
      engine_tag_q[0]   <= issue_tag_q;
      engine_tag_q[1]   <= engine_tag_q[0];
      engine_times_q[0] <= issue_fire && (issue_kind_q == BLOCK_LENGTH_TIMES);
      engine_times_q[1] <= engine_times_q[0];
    end
  end

  assign save_tag = engine_tag_q[1];
  assign times_save = ghash_rd_save_valid && engine_times_q[1];

  // Present the block; a resumed record waits for a save still on its way
  assign issue_fresh = (issue_kind_q == BLOCK_AAD) || (issue_kind_q == BLOCK_LENGTH_TIMES);
  assign issue_first = issue_fresh || !chain_valid_q || (chain_tag_q != issue_tag_q);
  assign issue_resume = issue_first && !issue_fresh;
  assign save_pending = engine_valid_q[1] && (engine_tag_q[1] == issue_tag_q);

  always_comb begin
    rd_ghash_blk.first  = issue_first;
    rd_ghash_blk.resume = issue_resume;
    rd_ghash_blk.last   = (issue_kind_q == BLOCK_LENGTH) || issue_final_q;
    rd_ghash_blk.pause  = !rd_ghash_blk.last;
    unique case (issue_kind_q)
      BLOCK_AAD:
      rd_ghash_blk.data =
          aad_block(64'(record_word.record_index), record_word.context_id, record_word.epoch);
      BLOCK_DATA: rd_ghash_blk.data = beat_to_block(queue_read_data);
      default: rd_ghash_blk.data = LENGTH_BLOCK;
    endcase
  end

  assign rd_ghash_blk_valid = issue_valid_q && !(issue_resume && (save_pending || partial_stale_q));
  assign issue_fire = rd_ghash_blk_valid && ghash_rd_blk_ready;
  // The last line takes H squared and adds L times H to E(K,J0) in place of a length block
  assign rd_ghash_key = '{
          h_squared: key_word.h,
          h: issue_final_q ? key_word.h_squared : key_word.h
      };
  assign rd_ghash_ekj0 = issue_final_q ? (ekj0_word ^ times_word) : ekj0_word;
  assign rd_ghash_expected_tag = record_word.expected;
  assign rd_ghash_restore_state = partial_word;

  // Tag check of the last block
  assign check_valid = ghash_rd_result_valid;
  assign check_tag = engine_tag_q[1];
  assign check_match = ghash_rd_result.match;

  // Tags with a line queued or a block in flight
  always_comb begin
    hash_busy = '0;
    for (int entry = 0; entry < LINE_DEPTH; entry++) begin
      if (LINE_PTR_W'(entry - int'(queue_read_q)) < queue_count_q[LINE_PTR_W-1:0] ||
          queue_count_q[LINE_PTR_W]) begin
        hash_busy[queue_tag_q[entry]] = 1'b1;
      end
    end
    if (issue_valid_q) begin
      hash_busy[issue_tag_q] = 1'b1;
    end
    for (int stage = 0; stage < 2; stage++) begin
      if (engine_valid_q[stage]) begin
        hash_busy[engine_tag_q[stage]] = 1'b1;
      end
    end
  end

  // The result tag and the line's own fields are not needed here
  logic unused_signals;
  assign unused_signals = ^{ghash_rd_result.tag, data_line.kind, data_line.meta_slot};

endmodule
