// Inbound record stage testbench

module tb_gva_seal_inbound #(
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES
);
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;

  localparam int VectorWords = 40;
  localparam int VectorCount = 64;
  localparam int WatchdogCycles = 2_000_000;
  localparam int VectorBlocks = 16;
  localparam int Blocks = RECORD_BYTES / 16;
  localparam int Quarters = RECORD_BYTES / 64;
  localparam int FreeCountW = $clog2(NUM_HOLD_BUFFERS) + 1;
  localparam bit ProductSizes = (NUM_CONTEXTS == gva_pkg::NUM_CONTEXTS) &&
      (NUM_HOLD_BUFFERS == gva_pkg::NUM_HOLD_BUFFERS) && (RECORD_BYTES == gva_pkg::RECORD_BYTES);
  localparam logic [127:0] Reduction = {8'he1, 120'h0};
  localparam longint unsigned PlainBase = 64'h0000_0100_0000_0000;
  localparam longint unsigned RecordBase = 64'h0000_0080_0000_0000;
  localparam longint unsigned MetaBase = 64'h0000_0000_8000_0000;

  // Vector word offsets
  localparam int WordKeyHigh = 0;
  localparam int WordKeyLow = 1;
  localparam int WordJ0 = 2;
  localparam int WordAad = 3;
  localparam int WordH = 4;
  localparam int WordEkj0 = 5;
  localparam int WordPlain = 6;
  localparam int WordCipher = 22;
  localparam int WordTag = 39;

  typedef logic [127:0] block_t;

  // One record and its expected outcome
  typedef struct {
    int              context_id;
    int              slot;
    longint unsigned counter;
    int unsigned     epoch;
    int unsigned     index;
    int unsigned     salt;
    logic [255:0]    key;
    block_t          plain[VectorBlocks];
    block_t          cipher[VectorBlocks];
    block_t          tag;
    longint unsigned address;
  } record_t;

  // One TLP for the driver
  typedef struct {
    gva_desc_t    desc;
    logic [127:0] data[$];
    bit           nullify;
  } tlp_t;

  // Expected release
  typedef struct {
    longint unsigned address;
    int              pnum;
    block_t          plain[VectorBlocks];
  } release_t;

  logic                                 clk;
  logic                                 rst_n;

  // DUT ports
  logic                                 rxp_seal_valid;
  gva_beat_t                            rxp_seal_beat;
  gva_desc_t                            rxp_seal_desc;
  logic                                 seal_rxp_ready;
  logic                                 seal_txo_valid;
  gva_beat_t                            seal_txo_beat;
  gva_desc_t                            seal_txo_desc;
  logic                                 txo_seal_ready;
  logic                                 host_link_up;
  logic                                 tick_us;
  logic              [            15:0] ctx_hold_timeout_us;
  logic                                 inb_keys_lookup_valid;
  logic                                 keys_inb_lookup_ready;
  gva_key_lookup_t                      inb_keys_lookup;
  logic                                 keys_inb_result_valid;
  gva_key_result_t                      keys_inb_result;
  logic                                 inb_keys_release_valid;
  gva_slot_ref_t                        inb_keys_release;
  logic              [NUM_CONTEXTS-1:0] keys_seal_zeroize;
  logic              [NUM_CONTEXTS-1:0] ctx_quarantined;
  logic                                 ctx_inb_mark_valid;
  context_t                             ctx_inb_mark_context;
  record_counter_t                      ctx_inb_mark;
  context_t                             ctx_inb_read_context;
  record_counter_t                      inb_ctx_read_mark;
  logic                                 inb_ctx_read_fresh;
  logic                                 inb_ctx_read_seen;
  logic                                 in_aes_req_valid;
  logic                                 aes_in_req_ready;
  aes_req_t                             in_aes_req;
  logic                                 aes_in_rsp_valid;
  aes_rsp_t                             aes_in_rsp;
  logic                                 inb_ghash_blk_valid;
  gva_ghash_blk_t                       inb_ghash_blk;
  logic                                 ghash_inb_blk_ready;
  gva_ghash_key_t                       inb_ghash_key;
  gva_ghash_word_t                      inb_ghash_ekj0;
  gva_ghash_word_t                      inb_ghash_expected_tag;
  logic                                 ghash_inb_result_valid;
  gva_ghash_result_t                    ghash_inb_result;
  gva_ctx_event_t                       inb_ctx_event;
  logic              [  FreeCountW-1:0] inb_ctx_free_buffers;
  gva_events_t                          seal_svc_events;
  gva_error_log_t                       seal_svc_error;
  logic                                 inbound_verify_waiting;

  // Engine ports
  logic                                 aes_keys_rd_valid;
  logic              [             3:0] aes_keys_rd_context;
  logic                                 aes_keys_rd_slot;
  logic              [           255:0] keys_aes_rd_key;
  logic                                 keys_aes_rd_slot_valid;
  logic                                 aes_out_req_ready;
  logic                                 aes_out_rsp_valid;
  aes_rsp_t                             aes_out_rsp;
  logic                                 aes_kld_req_ready;
  logic                                 aes_kld_rsp_valid;
  aes_rsp_t                             aes_kld_rsp;
  logic                                 ghash_out_blk_ready;
  logic                                 ghash_out_tag_valid;
  gva_ghash_word_t                      ghash_out_tag;
  logic                                 ghash_out_save_valid;
  gva_ghash_word_t                      ghash_out_save_state;
  logic                                 ghash_rd_blk_ready;
  logic                                 ghash_rd_result_valid;
  gva_ghash_result_t                    ghash_rd_result;

  gva_seal_inbound #(
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS),
      .RECORD_BYTES    (RECORD_BYTES)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_seal_valid        (rxp_seal_valid),
      .rxp_seal_beat         (rxp_seal_beat),
      .rxp_seal_desc         (rxp_seal_desc),
      .seal_rxp_ready        (seal_rxp_ready),
      .seal_txo_valid        (seal_txo_valid),
      .seal_txo_beat         (seal_txo_beat),
      .seal_txo_desc         (seal_txo_desc),
      .txo_seal_ready        (txo_seal_ready),
      .host_link_up          (host_link_up),
      .tick_us               (tick_us),
      .ctx_hold_timeout_us   (ctx_hold_timeout_us),
      .inb_keys_lookup_valid (inb_keys_lookup_valid),
      .keys_inb_lookup_ready (keys_inb_lookup_ready),
      .inb_keys_lookup       (inb_keys_lookup),
      .keys_inb_result_valid (keys_inb_result_valid),
      .keys_inb_result       (keys_inb_result),
      .inb_keys_release_valid(inb_keys_release_valid),
      .inb_keys_release      (inb_keys_release),
      .keys_seal_zeroize     (keys_seal_zeroize),
      .ctx_quarantined       (ctx_quarantined),
      .ctx_inb_mark_valid    (ctx_inb_mark_valid),
      .ctx_inb_mark_context  (ctx_inb_mark_context),
      .ctx_inb_mark          (ctx_inb_mark),
      .ctx_inb_read_context  (ctx_inb_read_context),
      .inb_ctx_read_mark     (inb_ctx_read_mark),
      .inb_ctx_read_fresh    (inb_ctx_read_fresh),
      .inb_ctx_read_seen     (inb_ctx_read_seen),
      .in_aes_req_valid      (in_aes_req_valid),
      .aes_in_req_ready      (aes_in_req_ready),
      .in_aes_req            (in_aes_req),
      .aes_in_rsp_valid      (aes_in_rsp_valid),
      .aes_in_rsp            (aes_in_rsp),
      .inb_ghash_blk_valid   (inb_ghash_blk_valid),
      .inb_ghash_blk         (inb_ghash_blk),
      .ghash_inb_blk_ready   (ghash_inb_blk_ready),
      .inb_ghash_key         (inb_ghash_key),
      .inb_ghash_ekj0        (inb_ghash_ekj0),
      .inb_ghash_expected_tag(inb_ghash_expected_tag),
      .ghash_inb_result_valid(ghash_inb_result_valid),
      .ghash_inb_result      (ghash_inb_result),
      .inb_ctx_event         (inb_ctx_event),
      .inb_ctx_free_buffers  (inb_ctx_free_buffers),
      .seal_svc_events       (seal_svc_events),
      .seal_svc_error        (seal_svc_error),
      .inbound_verify_waiting(inbound_verify_waiting)
  );

  gva_aes_ctr u_aes (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .out_aes_req_valid     (1'b0),
      .aes_out_req_ready     (aes_out_req_ready),
      .out_aes_req           ('0),
      .aes_out_rsp_valid     (aes_out_rsp_valid),
      .aes_out_rsp           (aes_out_rsp),
      .in_aes_req_valid      (in_aes_req_valid),
      .aes_in_req_ready      (aes_in_req_ready),
      .in_aes_req            (in_aes_req),
      .aes_in_rsp_valid      (aes_in_rsp_valid),
      .aes_in_rsp            (aes_in_rsp),
      .kld_aes_req_valid     (1'b0),
      .aes_kld_req_ready     (aes_kld_req_ready),
      .kld_aes_req           ('0),
      .aes_kld_rsp_valid     (aes_kld_rsp_valid),
      .aes_kld_rsp           (aes_kld_rsp),
      .aes_keys_rd_valid     (aes_keys_rd_valid),
      .aes_keys_rd_context   (aes_keys_rd_context),
      .aes_keys_rd_slot      (aes_keys_rd_slot),
      .keys_aes_rd_key       (keys_aes_rd_key),
      .keys_aes_rd_slot_valid(keys_aes_rd_slot_valid),
      .keys_aes_hold         (1'b0)
  );

  gva_ghash u_ghash (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .out_ghash_blk_valid    (1'b0),
      .out_ghash_blk          ('0),
      .ghash_out_blk_ready    (ghash_out_blk_ready),
      .out_ghash_key          ('0),
      .out_ghash_ekj0         ('0),
      .out_ghash_restore_state('0),
      .ghash_out_tag_valid    (ghash_out_tag_valid),
      .ghash_out_tag          (ghash_out_tag),
      .ghash_out_save_valid   (ghash_out_save_valid),
      .ghash_out_save_state   (ghash_out_save_state),
      .inb_ghash_blk_valid    (inb_ghash_blk_valid),
      .inb_ghash_blk          (inb_ghash_blk),
      .ghash_inb_blk_ready    (ghash_inb_blk_ready),
      .inb_ghash_key          (inb_ghash_key),
      .inb_ghash_ekj0         (inb_ghash_ekj0),
      .inb_ghash_expected_tag (inb_ghash_expected_tag),
      .ghash_inb_result_valid (ghash_inb_result_valid),
      .ghash_inb_result       (ghash_inb_result),
      .rd_ghash_blk_valid     (1'b0),
      .rd_ghash_blk           ('0),
      .ghash_rd_blk_ready     (ghash_rd_blk_ready),
      .rd_ghash_key           ('0),
      .rd_ghash_ekj0          ('0),
      .rd_ghash_expected_tag  ('0),
      .ghash_rd_result_valid  (ghash_rd_result_valid),
      .ghash_rd_result        (ghash_rd_result)
  );

  // Bookkeeping
  logic [127:0] vectors[VectorCount*VectorWords];
  logic [7:0] sbox[256];
  int unsigned rng_state;
  longint cycle;
  int checks;
  int errors;
  int tests_passed;
  int tests_failed;
  int test_errors;
  int outside_errors;
  bit in_test;

  // Stimulus and expectations
  tlp_t send_queue[$];
  int next_pnum;
  int retired_pnum;
  release_t expected_releases[$];
  tlp_t expected_plain[$];
  int releases_seen;
  int markers_seen;
  int nullified_seen;
  int plain_seen;
  int ready_percent;
  int input_gap_percent;
  int event_count[NUM_EVENTS];
  int ctx_event_count[3];
  longint last_release_cycle;

  // Key store model
  logic [255:0] store_key[NUM_CONTEXTS][2];
  bit store_valid[NUM_CONTEXTS][2];
  int store_active[NUM_CONTEXTS];
  int unsigned store_epoch[NUM_CONTEXTS];
  int unsigned store_salt[NUM_CONTEXTS];
  int holds[NUM_CONTEXTS][2];
  int lookup_delay_max;

  // Anti-replay model
  longint unsigned model_mark[NUM_CONTEXTS];
  logic [63:0] model_window[NUM_CONTEXTS];
  bit model_seen[NUM_CONTEXTS];

  // Clock, watchdog and time base
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("tb_gva_seal_inbound: watchdog expired at cycle %0d", cycle);
      $display("tb_gva_seal_inbound: %0d passed, %0d failed", tests_passed, tests_failed + 1);
      $fatal(1, "tb_gva_seal_inbound: watchdog");
    end
  end

  // Deterministic random numbers, the same in every simulator
  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % 32'(high - low + 1));
  endfunction

  function automatic block_t rand_block();
    return {rand32(), rand32(), rand32(), rand32()};
  endfunction

  // Check helper
  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      test_errors++;
      if (!in_test) outside_errors++;
      $display("tb_gva_seal_inbound: ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // AES-256 reference
  function automatic logic [7:0] gf8_mul(logic [7:0] a, logic [7:0] b);
    logic [7:0] product = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= a;
      a = {a[6:0], 1'b0} ^ (a[7] ? 8'h1b : 8'h00);
    end
    return product;
  endfunction

  function automatic void build_sbox();
    for (int x = 0; x < 256; x++) begin
      logic [7:0] inverse = 8'h00;
      logic [7:0] value;
      for (int y = 1; y < 256; y++) begin
        if (gf8_mul(8'(x), 8'(y)) == 8'h01) inverse = 8'(y);
      end
      value = inverse ^ {inverse[6:0], inverse[7]} ^ {inverse[5:0], inverse[7:6]} ^
          {inverse[4:0], inverse[7:5]} ^ {inverse[3:0], inverse[7:4]} ^ 8'h63;
      sbox[x] = value;
    end
  endfunction

  function automatic logic [31:0] sub_word(logic [31:0] word);
    return {sbox[word[31:24]], sbox[word[23:16]], sbox[word[15:8]], sbox[word[7:0]]};
  endfunction

  function automatic block_t aes_encrypt(logic [255:0] key, block_t block);
    logic [31:0] words[60];
    logic [7:0] state[16];
    logic [7:0] next[16];
    logic [7:0] rcon = 8'h01;
    for (int i = 0; i < 8; i++) words[i] = key[255-32*i-:32];
    for (int i = 8; i < 60; i++) begin
      logic [31:0] temp = words[i-1];
      if (i % 8 == 0) begin
        temp = sub_word({temp[23:0], temp[31:24]}) ^ {rcon, 24'h0};
        rcon = gf8_mul(rcon, 8'h02);
      end else if (i % 8 == 4) begin
        temp = sub_word(temp);
      end
      words[i] = words[i-8] ^ temp;
    end
    for (int i = 0; i < 16; i++) state[i] = block[127-8*i-:8];
    for (int round = 0; round <= 14; round++) begin
      if (round > 0) begin
        // Substitute and shift rows
        for (int c = 0; c < 4; c++) begin
          for (int r = 0; r < 4; r++) next[4*c+r] = sbox[state[4*((c+r)%4)+r]];
        end
        // Mix columns except in the last round
        if (round < 14) begin
          for (int c = 0; c < 4; c++) begin
            logic [7:0] a0 = next[4*c];
            logic [7:0] a1 = next[4*c+1];
            logic [7:0] a2 = next[4*c+2];
            logic [7:0] a3 = next[4*c+3];
            next[4*c]   = gf8_mul(a0, 2) ^ gf8_mul(a1, 3) ^ a2 ^ a3;
            next[4*c+1] = a0 ^ gf8_mul(a1, 2) ^ gf8_mul(a2, 3) ^ a3;
            next[4*c+2] = a0 ^ a1 ^ gf8_mul(a2, 2) ^ gf8_mul(a3, 3);
            next[4*c+3] = gf8_mul(a0, 3) ^ a1 ^ a2 ^ gf8_mul(a3, 2);
          end
        end
        state = next;
      end
      for (int c = 0; c < 4; c++) begin
        for (int r = 0; r < 4; r++) state[4*c+r] ^= words[4*round+c][31-8*r-:8];
      end
    end
    for (int i = 0; i < 16; i++) block[127-8*i-:8] = state[i];
    return block;
  endfunction

  // GF(2^128) multiply in GCM bit order
  function automatic block_t gf_mul(block_t x, block_t y);
    block_t z = '0;
    block_t v = y;
    for (int i = 0; i < 128; i++) begin
      if (x[127-i]) z ^= v;
      v = v[0] ? (v >> 1) ^ Reduction : v >> 1;
    end
    return z;
  endfunction

  // Seal a record of the given number of blocks with the reference
  function automatic void seal_record(ref record_t record, input int blocks = Blocks);
    block_t h = aes_encrypt(record.key, '0);
    block_t y = '0;
    y = gf_mul(y ^ aad_block(64'(record.index), context_t'(record.context_id), record.epoch), h);
    for (int i = 0; i < blocks; i++) begin
      record.cipher[i] = record.plain[i] ^
          aes_encrypt(record.key, counter_block(record.salt, record.counter, 32'(i + 2)));
      y = gf_mul(y ^ record.cipher[i], h);
    end
    y = gf_mul(y ^ length_block(16 * blocks), h);
    record.tag = y ^ aes_encrypt(record.key, counter_block(record.salt, record.counter, 32'd1));
  endfunction

  // Record from a vector of the file
  function automatic record_t vector_record(int vector);
    record_t record;
    logic [127:0] aad = vectors[vector*VectorWords+WordAad];
    logic [127:0] j0 = vectors[vector*VectorWords+WordJ0];
    logic [127:0] aad_beat = block_to_beat(aad);
    record.key = {vectors[vector*VectorWords+WordKeyHigh], vectors[vector*VectorWords+WordKeyLow]};
    record.salt = j0[127:96];
    record.counter = j0[95:32];
    record.index = aad_beat[31:0];
    record.context_id = int'(aad_beat[67:64]);
    record.epoch = aad_beat[127:96];
    record.slot = 0;
    for (int i = 0; i < VectorBlocks; i++) begin
      record.plain[i]  = vectors[vector*VectorWords+WordPlain+i];
      record.cipher[i] = vectors[vector*VectorWords+WordCipher+i];
    end
    record.tag = vectors[vector*VectorWords+WordTag];
    record.address = RecordBase + 64'(vector) * 64'h1000;
    return record;
  endfunction

  // Vector record at the sizes under test. Below the product's sizes the record keeps the first
  // blocks of the vector, whose ciphertext does not depend on the record size, takes a context
  // that exists, and gets its tag from the reference.
  function automatic record_t sized_vector_record(int vector);
    record_t record = vector_record(vector);
    if (!ProductSizes) begin
      record.context_id = record.context_id % NUM_CONTEXTS;
      seal_record(record);
    end
    return record;
  endfunction

  // Context of a test at the sizes under test
  function automatic int test_context(int context_id);
    return context_id % NUM_CONTEXTS;
  endfunction

  // Random record of a context under its stored key
  function automatic record_t random_record(int context_id, longint unsigned counter,
                                            int unsigned index);
    record_t record;
    record.context_id = context_id;
    record.slot = store_active[context_id];
    record.key = store_key[context_id][record.slot];
    record.salt = store_salt[context_id];
    record.epoch = store_epoch[context_id];
    record.counter = counter;
    record.index = index;
    for (int i = 0; i < Blocks; i++) record.plain[i] = rand_block();
    record.address = RecordBase + 64'(context_id) * 64'h100_0000 + 64'(index) * RECORD_BYTES;
    seal_record(record);
    return record;
  endfunction

  // Load a context's key
  function automatic void load_key(int context_id, logic [255:0] key, int unsigned salt,
                                   int unsigned epoch);
    store_active[context_id] = 0;
    store_key[context_id][0] = key;
    store_valid[context_id][0] = 1'b1;
    store_salt[context_id] = salt;
    store_epoch[context_id] = epoch;
  endfunction

  // Predict the anti-replay outcome and update the model
  function automatic bit replay_accept(int context_id, longint unsigned counter);
    longint unsigned mark = model_mark[context_id];
    if (!model_seen[context_id] || counter > mark) begin
      longint unsigned distance = counter - mark;
      model_window[context_id] = (!model_seen[context_id] || distance >= 64) ? 64'd1 :
          (model_window[context_id] << distance) | 64'd1;
      model_mark[context_id] = counter;
      model_seen[context_id] = 1'b1;
      return 1'b1;
    end
    if (mark - counter < 64 && !model_window[context_id][mark-counter]) begin
      model_window[context_id][mark-counter] = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Apply a mark restore to the model: the larger mark, and every counter up to the restored one
  function automatic void replay_restore(int context_id, longint unsigned value);
    longint unsigned mark = model_mark[context_id];
    if (!model_seen[context_id] || value > mark) begin
      model_mark[context_id]   = value;
      model_window[context_id] = '1;
      model_seen[context_id]   = 1'b1;
    end else if (mark - value < 64) begin
      model_window[context_id] |= ~64'd0 << (mark - value);
    end
  endfunction

  // Queue a TLP and return its posted number
  function automatic int queue_tlp(tlp_t tlp);
    tlp.desc.pnum = pnum_t'(next_pnum);
    tlp.desc.last = 1'b1;
    send_queue.push_back(tlp);
    next_pnum++;
    return next_pnum - 1;
  endfunction

  function automatic tlp_t data_piece(record_t record, int quarter, int quarters);
    tlp_t tlp;
    tlp.desc = '0;
    tlp.desc.hdr.kind = KIND_MWR;
    tlp.desc.hdr.address = 62'((record.address + 64'(quarter * 64)) >> 2);
    tlp.desc.hdr.length_dw = 10'(quarters * 16);
    tlp.desc.hdr.first_be = 4'hF;
    tlp.desc.hdr.last_be = 4'hF;
    tlp.desc.window = WIN_LUT;
    tlp.desc.verdict = VERDICT_SEALED;
    tlp.desc.sealed = 1'b1;
    tlp.desc.context_id = context_t'(record.context_id);
    tlp.desc.record_index = record.index;
    tlp.data.push_back(rand_block());
    for (int i = quarter * 4; i < (quarter + quarters) * 4; i++) begin
      tlp.data.push_back(block_to_beat(record.cipher[i]));
    end
    tlp.nullify = 1'b0;
    return tlp;
  endfunction

  // Metadata of consecutive records of one context
  function automatic tlp_t meta_piece(record_t records[$]);
    tlp_t tlp;
    tlp.desc = '0;
    tlp.desc.hdr.kind = KIND_MWR;
    tlp.desc.hdr.address = 62'((MetaBase + 64'(records[0].index) * 32) >> 2);
    tlp.desc.hdr.length_dw = 10'(records.size() * 8);
    tlp.desc.hdr.first_be = 4'hF;
    tlp.desc.hdr.last_be = 4'hF;
    tlp.desc.window = WIN_META;
    tlp.desc.verdict = VERDICT_METADATA;
    tlp.desc.sealed = 1'b1;
    tlp.desc.context_id = context_t'(records[0].context_id);
    tlp.desc.record_index = records[0].index;
    tlp.data.push_back(rand_block());
    foreach (records[i]) begin
      tlp.data.push_back({32'h0, records[i].epoch, records[i].counter});
      tlp.data.push_back(block_to_beat(records[i].tag));
    end
    tlp.nullify = 1'b0;
    return tlp;
  endfunction

  function automatic tlp_t plain_tlp(int beats);
    tlp_t tlp;
    tlp.desc = '0;
    tlp.desc.hdr.kind = KIND_MWR;
    tlp.desc.hdr.address = 62'((PlainBase + 64'(rand32() % 1024) * 256) >> 2);
    tlp.desc.hdr.length_dw = 10'(beats * 4);
    tlp.desc.hdr.first_be = 4'hF;
    tlp.desc.hdr.last_be = 4'hF;
    tlp.desc.hdr.tc = 3'(rand32());
    tlp.desc.window = WIN_DIRECT0;
    tlp.desc.verdict = VERDICT_FORWARD;
    for (int i = 0; i <= beats; i++) tlp.data.push_back(rand_block());
    tlp.nullify = 1'b0;
    return tlp;
  endfunction

  // Send a plain TLP and expect it unchanged
  task automatic send_plain(int beats);
    tlp_t tlp = plain_tlp(beats);
    tlp.desc.pnum = pnum_t'(queue_tlp(tlp));
    tlp.desc.last = 1'b1;
    expected_plain.push_back(tlp);
  endtask

  // Expect the outcome of a record closed by the TLP with this number
  function automatic void expect_close(record_t record, int pnum, bit tag_ok);
    release_t expected;
    if (tag_ok && replay_accept(record.context_id, record.counter)) begin
      expected.address = record.address;
      expected.pnum = pnum;
      expected.plain = record.plain;
      expected_releases.push_back(expected);
    end
  endfunction

  // Send a record's data in random pieces and its metadata at a random point
  task automatic send_record(record_t record, bit tag_ok, int plain_between);
    int pieces[$];
    int quarter = 0;
    int meta_slot;
    int pnum = -1;
    while (quarter < Quarters) begin
      int size = rand_range(1, Quarters - quarter);
      pieces.push_back(quarter * 8 + size);
      quarter += size;
    end
    pieces.shuffle();
    meta_slot = rand_range(0, pieces.size());
    for (int i = 0; i <= pieces.size(); i++) begin
      if (i == meta_slot) begin
        record_t group[$];
        group.push_back(record);
        pnum = queue_tlp(meta_piece(group));
      end
      if (i < pieces.size()) begin
        pnum = queue_tlp(data_piece(record, pieces[i] / 8, pieces[i] % 8));
        if (rand_range(0, 9) == 0 && i + 1 < pieces.size()) begin
          // Repeat a piece before the record closes
          pnum = queue_tlp(data_piece(record, pieces[i] / 8, pieces[i] % 8));
        end
      end
      for (int j = 0; j < plain_between; j++) send_plain(rand_range(1, 4));
    end
    expect_close(record, pnum, tag_ok);
  endtask

  // Key store: lookups with a random delay
  initial begin
    keys_inb_lookup_ready = 1'b0;
    keys_inb_result_valid = 1'b0;
    keys_inb_result = '0;
    forever begin
      @(posedge clk);
      keys_inb_result_valid <= 1'b0;
      keys_inb_lookup_ready <= (rand_range(0, 3) != 0);
      if (rst_n && inb_keys_lookup_valid && keys_inb_lookup_ready) begin
        automatic gva_key_lookup_t lookup = inb_keys_lookup;
        automatic int context_id = int'(lookup.context_id);
        automatic int slot = store_active[context_id];
        keys_inb_lookup_ready <= 1'b0;
        repeat (rand_range(0, lookup_delay_max)) @(posedge clk);
        keys_inb_result <= '0;
        keys_inb_result.slot <= 1'(slot);
        keys_inb_result.salt <= store_salt[context_id];
        if (store_valid[context_id][slot] && lookup.epoch == store_epoch[context_id]) begin
          automatic block_t h = aes_encrypt(store_key[context_id][slot], '0);
          keys_inb_result.status <= LOOKUP_OK;
          keys_inb_result.h <= h;
          keys_inb_result.h_squared <= gf_mul(h, h);
          holds[context_id][slot]++;
        end else begin
          keys_inb_result.status <= store_valid[context_id][slot] ? LOOKUP_BAD_EPOCH : LOOKUP_NO_KEY;
          keys_inb_result.h <= rand_block();
          keys_inb_result.h_squared <= rand_block();
        end
        keys_inb_result_valid <= 1'b1;
      end
    end
  end

  // Key store: reads of the AES engine
  always @(posedge clk) begin
    if (aes_keys_rd_valid) begin
      keys_aes_rd_key <= store_key[aes_keys_rd_context][aes_keys_rd_slot];
      keys_aes_rd_slot_valid <= store_valid[aes_keys_rd_context][aes_keys_rd_slot];
    end
  end

  // Slot holds come back once
  always @(posedge clk) begin
    if (rst_n && inb_keys_release_valid) begin
      automatic int context_id = int'(inb_keys_release.context_id);
      automatic int slot = int'(inb_keys_release.slot);
      check(holds[context_id][slot] > 0, $sformatf(
            "hold release of context %0d slot %0d without a hold", context_id, slot));
      holds[context_id][slot]--;
    end
  end

  // Trace of the verify path
  bit trace;
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (inb_keys_lookup_valid && keys_inb_lookup_ready)
        $display(
            "TRACE %0d lookup ctx %0d epoch %h",
            cycle,
            inb_keys_lookup.context_id,
            inb_keys_lookup.epoch
        );
      if (keys_inb_result_valid)
        $display(
            "TRACE %0d result status %0d slot %0d salt %h",
            cycle,
            keys_inb_result.status,
            keys_inb_result.slot,
            keys_inb_result.salt
        );
      if (in_aes_req_valid && aes_in_req_ready)
        $display(
            "TRACE %0d aes ctx %0d slot %0d block %h tag %h",
            cycle,
            in_aes_req.context_id,
            in_aes_req.slot,
            in_aes_req.block,
            in_aes_req.tag
        );
      if (inb_ghash_blk_valid && ghash_inb_blk_ready)
        $display(
            "TRACE %0d ghash %h first %0d last %0d ekj0 %h tag %h",
            cycle,
            inb_ghash_blk.data,
            inb_ghash_blk.first,
            inb_ghash_blk.last,
            inb_ghash_ekj0,
            inb_ghash_expected_tag
        );
      if (ghash_inb_result_valid)
        $display(
            "TRACE %0d ghash result %h match %0d",
            cycle,
            ghash_inb_result.tag,
            ghash_inb_result.match
        );
      if (seal_svc_events != 0) $display("TRACE %0d events %b", cycle, seal_svc_events);
    end
  end

  // Count events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NUM_EVENTS; i++) begin
        if (seal_svc_events[i]) event_count[i]++;
      end
      if (inb_ctx_event.valid) ctx_event_count[int'(inb_ctx_event.kind)]++;
    end
  end

  // Input driver with random gaps between beats
  int driver_beat;
  initial begin
    rxp_seal_valid = 1'b0;
    rxp_seal_beat = '0;
    rxp_seal_desc = '0;
    driver_beat = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        // Reset discards the TLP being sent
        rxp_seal_valid <= 1'b0;
        driver_beat = 0;
      end else if (!(rxp_seal_valid && !seal_rxp_ready)) begin
        rxp_seal_valid <= 1'b0;
        if (send_queue.size() != 0 && rand_range(0, 99) >= input_gap_percent) begin
          gva_beat_t beat;
          beat.data = send_queue[0].data[driver_beat];
          beat.sop = (driver_beat == 0);
          beat.eop = (driver_beat + 1 == send_queue[0].data.size());
          beat.nullify = beat.eop && send_queue[0].nullify;
          rxp_seal_valid <= 1'b1;
          rxp_seal_beat  <= beat;
          rxp_seal_desc  <= send_queue[0].desc;
          driver_beat++;
          if (beat.eop) begin
            void'(send_queue.pop_front());
            driver_beat = 0;
          end
        end
      end
    end
  end

  // Output monitor
  gva_desc_t out_desc;
  logic [127:0] out_data[$];
  initial begin
    txo_seal_ready = 1'b0;
    forever begin
      @(posedge clk);
      txo_seal_ready <= (rand_range(0, 99) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && seal_txo_valid && txo_seal_ready) begin
      if (seal_txo_beat.sop) begin
        if (trace)
          $display(
              "TRACE %0d output number %0d marker %0d last %0d",
              cycle,
              seal_txo_desc.pnum,
              seal_txo_desc.marker,
              seal_txo_desc.last
          );
        out_desc = seal_txo_desc;
        out_data.delete();
        check(int'(seal_txo_desc.pnum) == (retired_pnum % (1 << PNUM_W)), $sformatf(
              "output number %0d, expected %0d", seal_txo_desc.pnum, retired_pnum));
      end else begin
        out_data.push_back(seal_txo_beat.data);
      end
      if (seal_txo_beat.eop) begin
        finish_output(seal_txo_beat.nullify);
      end
    end
  end

  function automatic void finish_output(bit nullify);
    longint unsigned address = {out_desc.hdr.address, 2'b00};
    if (out_desc.last) retired_pnum++;
    if (out_desc.marker) begin
      markers_seen++;
      return;
    end
    if (nullify) begin
      nullified_seen++;
      return;
    end
    if (address >= PlainBase) begin
      tlp_t expected;
      check(expected_plain.size() != 0, "plain TLP without an expectation");
      if (expected_plain.size() == 0) return;
      expected = expected_plain.pop_front();
      check(out_desc == expected.desc, "plain descriptor changed");
      check(out_data.size() + 1 == expected.data.size(), "plain length changed");
      for (int i = 0; i < out_data.size() && i + 1 < expected.data.size(); i++) begin
        check(out_data[i] == expected.data[i+1], "plain payload changed");
      end
      plain_seen++;
      return;
    end
    begin
      int found = -1;
      foreach (expected_releases[i]) begin
        if (found < 0 && expected_releases[i].address == address) found = i;
      end
      check(found >= 0, $sformatf("release to %h without an expectation", address));
      if (found < 0) return;
      check(expected_releases[found].pnum % (1 << PNUM_W) == int'(out_desc.pnum), $sformatf(
            "release number %0d, expected %0d", out_desc.pnum, expected_releases[found].pnum));
      check(
          out_desc.hdr.length_dw == 10'(RECORD_BYTES / 4) && out_desc.hdr.first_be == 4'hF &&
            out_desc.hdr.last_be == 4'hF && out_desc.hdr.tc == 0 && out_desc.hdr.attr == 0 &&
            !out_desc.hdr.poisoned && out_desc.hdr.kind == KIND_MWR,
          "release header");
      check(out_data.size() == Blocks, "release length");
      for (int i = 0; i < Blocks && i < out_data.size(); i++) begin
        check(out_data[i] == block_to_beat(expected_releases[found].plain[i]), $sformatf(
              "release plaintext beat %0d", i));
      end
      expected_releases.delete(found);
      releases_seen++;
      last_release_cycle = cycle;
    end
  endfunction

  // Wait until everything sent has retired
  task automatic drain(int limit);
    int waited = 0;
    while ((send_queue.size() != 0 || retired_pnum != next_pnum) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(retired_pnum == next_pnum, $sformatf("%0d numbers retired of %0d", retired_pnum, next_pnum
          ));
    repeat (5) @(posedge clk);
  endtask

  task automatic begin_test(string name);
    test_errors = 0;
    in_test = 1'b1;
    $display("tb_gva_seal_inbound: test %s at cycle %0d", name, cycle);
  endtask

  task automatic end_test(string name);
    check(expected_releases.size() == 0, $sformatf("%0d releases missing", expected_releases.size()
          ));
    check(expected_plain.size() == 0, "plain TLPs missing");
    expected_releases.delete();
    expected_plain.delete();
    in_test = 1'b0;
    if (test_errors == 0) begin
      tests_passed++;
      $display("tb_gva_seal_inbound: PASS %s", name);
    end else begin
      tests_failed++;
      $display("tb_gva_seal_inbound: FAIL %s (%0d errors)", name, test_errors);
    end
  endtask

  function automatic void clear_events();
    for (int i = 0; i < NUM_EVENTS; i++) event_count[i] = 0;
    for (int i = 0; i < 3; i++) ctx_event_count[i] = 0;
  endfunction

  // Reset the DUT and the models
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    send_queue.delete();
    next_pnum = 0;
    retired_pnum = 0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      model_seen[c] = 1'b0;
      model_mark[c] = 0;
      model_window[c] = 0;
      holds[c][0] = 0;
      holds[c][1] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (96) @(posedge clk);
    check(seal_rxp_ready, "input not ready 96 cycles after reset");
  endtask

  // Phase: the reference against the vector file
  task automatic test_reference();
    begin_test("reference model against the vectors");
    for (int v = 0; v < VectorCount; v++) begin
      record_t record = vector_record(v);
      record_t resealed = record;
      if (v == 1) continue;
      seal_record(resealed, VectorBlocks);
      check(aes_encrypt(record.key, '0) == vectors[v*VectorWords+WordH], "H of a vector");
      check(resealed.tag == record.tag, $sformatf("tag of vector %0d", v));
      check(resealed.cipher == record.cipher, $sformatf("ciphertext of vector %0d", v));
    end
    end_test("reference model against the vectors");
  endtask

  // Phase: every usable vector through the stage, one context at a time
  task automatic test_vectors();
    int order[$];
    begin_test("vector records");
    for (int v = 0; v < VectorCount; v++) begin
      // Vector 1 has a record index above 32 bits, which no translated TLP carries
      if (v != 1) order.push_back(v);
    end
    order.sort() with (vector_record(item).counter);
    foreach (order[i]) begin
      record_t record = sized_vector_record(order[i]);
      load_key(record.context_id, record.key, record.salt, record.epoch);
      send_record(record, 1'b1, rand_range(0, 1));
      drain(5000);
    end
    check(releases_seen > 0, "no release");
    end_test("vector records");
  endtask

  // Random keys for every context
  task automatic load_random_keys();
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      load_key(c, {rand_block(), rand_block()}, rand32(), rand32());
    end
  endtask

  // Phase: random records, forged tags, metadata groups and backpressure
  task automatic test_random(int count);
    longint unsigned counters[NUM_CONTEXTS];
    int unsigned indexes[NUM_CONTEXTS];
    begin_test("random records");
    clear_events();
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      counters[c] = {rand32(), rand32()} >> 2;
      indexes[c]  = 32'(c) * 32'h1000;
    end
    for (int n = 0; n < count; n++) begin
      int c = rand_range(0, NUM_CONTEXTS - 1);
      int kind = rand_range(0, 9);
      if (n % 50 == 0) begin
        ready_percent = rand_range(30, 100);
        input_gap_percent = rand_range(0, 40);
      end
      if (kind == 0) begin
        // Forged tag
        record_t record = random_record(c, counters[c]++, indexes[c]++);
        int flip = rand_range(0, 127);
        record.tag[flip] ^= 1'b1;
        send_record(record, 1'b0, 0);
      end else if (kind == 1) begin
        // One metadata piece closes two to four records, as many as there are buffers
        record_t group[$];
        int size = rand_range(2, (NUM_HOLD_BUFFERS < 4) ? NUM_HOLD_BUFFERS : 4);
        int pnum;
        indexes[c] = (indexes[c] + 15) & ~32'hF;
        for (int i = 0; i < size; i++) begin
          group.push_back(random_record(c, counters[c]++, indexes[c]++));
          void'(queue_tlp(data_piece(group[i], 0, Quarters)));
        end
        if (rand_range(0, 1) != 0) send_plain(2);
        pnum = queue_tlp(meta_piece(group));
        foreach (group[i]) expect_close(group[i], pnum, 1'b1);
      end else begin
        send_record(random_record(c, counters[c]++, indexes[c]++), 1'b1, rand_range(0, 1));
      end
      if (n % 200 == 199)
        $display("tb_gva_seal_inbound: %0d records sent, %0d released", n + 1, releases_seen);
      while (send_queue.size() > 40) @(posedge clk);
    end
    drain(200000);
    ready_percent = 100;
    input_gap_percent = 0;
    end_test("random records");
  endtask

  // Phase: replays at the mark, 63 and 64 below
  task automatic test_replay();
    int c = test_context(3);
    longint unsigned base = model_mark[test_context(3)] + 1000;
    longint unsigned mark;
    int replays;
    int carry_offsets[6] = '{0, 40, 40, 63, 64, 47};
    begin_test("anti-replay window");
    clear_events();
    send_record(random_record(c, base, 1), 1'b1, 0);
    send_record(random_record(c, base, 2), 1'b1, 0);
    send_record(random_record(c, base - 63, 3), 1'b1, 0);
    send_record(random_record(c, base - 63, 4), 1'b1, 0);
    send_record(random_record(c, base - 64, 5), 1'b1, 0);
    send_record(random_record(c, base - 1, 6), 1'b1, 0);
    send_record(random_record(c, base + 100, 7), 1'b1, 0);
    send_record(random_record(c, base + 37, 8), 1'b1, 0);
    send_record(random_record(c, base + 37, 9), 1'b1, 0);
    drain(20000);
    check(event_count[EVENT_REPLAY] == 4, $sformatf(
          "%0d replays counted, expected 4", event_count[EVENT_REPLAY]));
    check(ctx_event_count[int'(CTX_EVENT_REPLAY)] == 4, "replay context events");
    read_mark_back(c, mark);
    check(mark == base + 100 && inb_ctx_read_seen, "mark read-back");

    // A restored mark raises the window
    restore_mark(c, base + 200);
    repeat (6) @(posedge clk);
    read_mark_back(c, mark);
    check(mark == base + 200, "restored mark");
    send_record(random_record(c, base + 150, 10), 1'b1, 0);
    drain(20000);
    check(event_count[EVENT_REPLAY] == 5, "record below a restored mark is a replay");

    // The same window across a carry of the low half of the counter: restore just below the
    // carry, accept a counter just above it, and check counters on both sides
    clear_events();
    base = {model_mark[c][63:32] + 32'd2, 32'h0000_0020};
    restore_mark(c, {base[63:32] - 32'd1, 32'hFFFF_FFF0});
    repeat (6) @(posedge clk);
    replays = 0;
    foreach (carry_offsets[i]) begin
      int expected_before = expected_releases.size();
      send_record(random_record(c, base - 64'(carry_offsets[i]), 32'(11 + i)), 1'b1, 0);
      if (expected_releases.size() == expected_before) replays++;
    end
    drain(20000);
    check(replays == 3 && event_count[EVENT_REPLAY] == replays, $sformatf(
          "%0d replays across the low-half carry, expected %0d", event_count[EVENT_REPLAY], replays
          ));
    end_test("anti-replay window");
  endtask

  // Read a context's mark back, one cycle after the context is presented, or in the first cycle
  // after that in which the read is not stale
  task automatic read_mark_back(int context_id, output longint unsigned mark);
    @(negedge clk);
    ctx_inb_read_context = context_t'(context_id);
    @(negedge clk);
    while (!inb_ctx_read_fresh) @(negedge clk);
    mark = inb_ctx_read_mark;
  endtask

  // Restore a mark at the next clock edge and apply it to the model
  task automatic restore_mark(int context_id, longint unsigned value);
    @(negedge clk);
    ctx_inb_mark_valid = 1'b1;
    ctx_inb_mark_context = context_t'(context_id);
    ctx_inb_mark = value;
    @(negedge clk);
    ctx_inb_mark_valid = 1'b0;
    replay_restore(context_id, value);
  endtask

  // Cycle of the first GHASH block of the latest record and of the latest check offer, sampled
  // at the falling edge, where restores are driven
  longint first_block_cycle;
  longint check_offer_cycle;
  logic   check_offered;
  always @(negedge clk) begin
    if (rst_n && inb_ghash_blk_valid && ghash_inb_blk_ready && inb_ghash_blk.first)
      first_block_cycle = cycle;
    if (rst_n && dut.u_replay.check_valid && !check_offered) check_offer_cycle = cycle;
    check_offered = rst_n && dut.u_replay.check_valid;
  end

  // Send one record as a whole data piece and one metadata piece, returning the number
  function automatic int queue_record(record_t record);
    record_t group[$];
    void'(queue_tlp(data_piece(record, 0, Quarters)));
    group.push_back(record);
    return queue_tlp(meta_piece(group));
  endfunction

  // Expect a release of a record whose verdict the caller has decided
  function automatic void expect_release(record_t record, int pnum);
    release_t expected;
    expected.address = record.address;
    expected.pnum = pnum;
    expected.plain = record.plain;
    expected_releases.push_back(expected);
  endfunction

  // Phase: a restore at every offset from three cycles before to three after a check
  // Watch the mark read-back of one context every cycle while restores raise its mark. A read
  // is stale only in the cycle after a write of the context, and a fresh read gives the mark
  // before the restore until the restored one appears, never the older one after it.
  task automatic test_read_back_stale();
    int c = test_context(5);
    int stale_reads = 0;
    begin_test("mark read-back beside restores");
    for (int round = 0; round < 8; round++) begin
      longint unsigned old_mark;
      longint unsigned new_mark;
      bit seen_new;
      bit stale_q;
      @(negedge clk);
      ctx_inb_read_context = context_t'(c);
      repeat (2) @(negedge clk);
      check(inb_ctx_read_fresh, "read stale without a write");
      old_mark = inb_ctx_read_mark;
      new_mark = model_mark[c] + 10 + 64'(round);
      restore_mark(c, new_mark);
      seen_new = 1'b0;
      stale_q  = 1'b0;
      for (int wait_cycle = 0; wait_cycle < 8; wait_cycle++) begin
        if (!inb_ctx_read_fresh) begin
          check(!stale_q, "two stale reads in a row");
          stale_reads++;
        end else if (inb_ctx_read_mark == new_mark) begin
          seen_new = 1'b1;
        end else begin
          check(!seen_new && inb_ctx_read_mark == old_mark, $sformatf(
                "fresh read of %0h, expected %0h or %0h", inb_ctx_read_mark, old_mark, new_mark));
        end
        stale_q = !inb_ctx_read_fresh;
        @(negedge clk);
      end
      check(seen_new, "restored mark never read back");
    end
    check(stale_reads == 8, $sformatf("%0d stale reads in 8 restores", stale_reads));
    end_test("mark read-back beside restores");
  endtask

  task automatic test_restore_offsets();
    int c = test_context(12);
    int delta;
    int pnum;
    longint start;
    record_t warm;
    longint unsigned probes[3];
    begin_test("restore around a check of the same context");
    clear_events();

    // Learn the distance from the first GHASH block to the check offer
    restore_mark(c, model_mark[c] + 1000);
    warm = random_record(c, model_mark[c] + 1, 32'hA000);
    first_block_cycle = -1;
    start = cycle;
    expect_close(warm, queue_record(warm), 1'b1);
    while (first_block_cycle < start) @(negedge clk);
    while (check_offer_cycle < first_block_cycle) @(negedge clk);
    delta = int'(check_offer_cycle - first_block_cycle);
    $display("tb_gva_seal_inbound: check offered %0d cycles after the first GHASH block", delta);
    drain(5000);

    for (int offset = -3; offset <= 3; offset++) begin
      for (int scenario = 0; scenario < 2; scenario++) begin
        longint unsigned base = model_mark[c] + 1000;
        longint unsigned value = (scenario == 0) ? base + 95 : base + 105;
        longint unsigned restored = base + 100;
        record_t record = random_record(c, value, 32'hA010 + 32'((offset + 3) * 2 + scenario));
        longint restore_cycle;
        bit accept;
        int replays_before;

        restore_mark(c, base);
        repeat (6) @(posedge clk);
        replays_before = event_count[EVENT_REPLAY];
        first_block_cycle = -1;
        start = cycle;
        pnum = queue_record(record);

        // Drive the restore at the chosen distance from the expected check offer
        while (first_block_cycle < start) @(negedge clk);
        while (cycle < first_block_cycle + delta + offset) @(negedge clk);
        ctx_inb_mark_valid = 1'b1;
        ctx_inb_mark_context = context_t'(c);
        ctx_inb_mark = restored;
        restore_cycle = cycle;
        @(negedge clk);
        ctx_inb_mark_valid = 1'b0;

        // A restore in the cycle of the offer goes first, so expect the outcome of that order
        if (offset <= 0) replay_restore(c, restored);
        accept = replay_accept(c, value);
        if (offset > 0) replay_restore(c, restored);
        if (accept) expect_release(record, pnum);
        drain(5000);
        check(restore_cycle - check_offer_cycle == offset, $sformatf(
              "restore at offset %0d, wanted %0d", restore_cycle - check_offer_cycle, offset));
        check(event_count[EVENT_REPLAY] - replays_before == (accept ? 0 : 1), $sformatf(
              "offset %0d counter mark plus %0d: %s expected",
              offset,
              int'(value - restored),
              accept ? "accept" : "replay"
              ));

        // Probe the window below the restored mark, in the gap above it, and far below
        probes[0] = base + 99;
        probes[1] = base + 103;
        probes[2] = base + 90;
        foreach (probes[i]) begin
          int expected_before = expected_releases.size();
          replays_before = event_count[EVENT_REPLAY];
          send_record(random_record(
                      c, probes[i], 32'hA100 + 32'((offset + 3) * 8 + scenario * 4 + i)), 1'b1, 0);
          accept = expected_releases.size() > expected_before;
          drain(5000);
          check(event_count[EVENT_REPLAY] - replays_before == (accept ? 0 : 1), $sformatf(
                "offset %0d counter mark plus %0d: probe mark plus %0d",
                offset,
                int'(value - restored),
                int'(probes[i] - restored)
                ));
        end
      end
    end
    end_test("restore around a check of the same context");
  endtask

  // Phase: records of one context back to back, out of order, with repeats
  task automatic test_back_to_back();
    int c = test_context(13);
    longint unsigned base;
    record_t group[$];
    int pnum;
    begin_test("back-to-back records of one context");
    clear_events();
    base = model_mark[c] + 1000;
    for (int round = 0; round < 8; round++) begin
      int size = (NUM_HOLD_BUFFERS < 4) ? NUM_HOLD_BUFFERS : 4;
      longint unsigned counters[4];
      group.delete();
      // One metadata piece closes four records, or as many as there are buffers, which reach
      // the check one after another. A group below four repeats its first counter.
      counters[0] = base + 64'(rand_range(0, 70));
      counters[1] = base + 64'(rand_range(0, 70));
      counters[2] = counters[rand_range(0, 1)];
      counters[3] = base + 64'(rand_range(0, 70));
      if (size < 4) counters[1] = counters[0];
      for (int i = 0; i < size; i++) begin
        group.push_back(random_record(c, counters[i], 32'hB000 + 32'(round * 16 + i)));
        void'(queue_tlp(data_piece(group[i], 0, Quarters)));
      end
      pnum = queue_tlp(meta_piece(group));
      foreach (group[i]) expect_close(group[i], pnum, 1'b1);
      base += 40;
    end
    drain(50000);
    check(event_count[EVENT_REPLAY] != 0, "no replay among repeated counters");
    end_test("back-to-back records of one context");
  endtask

  // Phase: reset while the anti-replay pipeline updates, then the sweep and the first cycles
  task automatic test_replay_reset();
    int c = test_context(14);
    longint unsigned mark;
    longint sweep_cycles;
    int replays;
    record_t record;
    begin_test("reset during anti-replay updates");
    clear_events();
    for (int k = 0; k < NUM_CONTEXTS; k++) restore_mark(k, model_mark[k] + 5000);
    repeat (6) @(negedge clk);

    // Start a check and assert reset while it writes its entry
    record = random_record(c, model_mark[c] + 1, 32'hC000);
    expect_close(record, queue_record(record), 1'b1);
    while (!(dut.u_replay.write_valid_q && !dut.u_replay.op_restore_q)) @(negedge clk);
    expected_releases.delete();
    rst_n = 1'b0;
    send_queue.delete();
    next_pnum = 0;
    retired_pnum = 0;
    for (int k = 0; k < NUM_CONTEXTS; k++) begin
      model_seen[k] = 1'b0;
      model_mark[k] = 0;
      model_window[k] = 0;
      holds[k][0] = 0;
      holds[k][1] = 0;
    end
    repeat (3) @(negedge clk);

    // Offer a restore and a plain TLP in the first cycle after reset, which wait for the sweep
    // and the scrub
    send_plain(2);
    rst_n = 1'b1;
    ctx_inb_mark_valid = 1'b1;
    ctx_inb_mark_context = context_t'(c);
    ctx_inb_mark = 64'h55;
    @(negedge clk);
    ctx_inb_mark_valid = 1'b0;
    replay_restore(c, 64'h55);
    sweep_cycles = 0;
    while (dut.u_replay.sweep_active_q) begin
      check(!dut.u_replay.check_ready, "check ready during the sweep");
      sweep_cycles++;
      @(negedge clk);
    end
    check(sweep_cycles + 1 == NUM_CONTEXTS, $sformatf(
          "sweep of %0d cycles after reset", sweep_cycles + 1));

    // Restore in the first cycle after the sweep ends
    ctx_inb_mark_valid = 1'b1;
    ctx_inb_mark_context = context_t'(test_context(c + 1));
    ctx_inb_mark = 64'h77;
    @(negedge clk);
    ctx_inb_mark_valid = 1'b0;
    replay_restore(test_context(c + 1), 64'h77);
    repeat (4) @(negedge clk);

    // Every entry is cleared but the two restored ones
    for (int k = 0; k < NUM_CONTEXTS; k++) begin
      read_mark_back(k, mark);
      check(mark == model_mark[k] && inb_ctx_read_seen == model_seen[k], $sformatf(
            "context %0d reads mark %0h seen %0d after reset", k, mark, inb_ctx_read_seen));
    end
    repeat (96) @(posedge clk);
    check(seal_rxp_ready, "input not ready 96 cycles after reset");

    // The windows work from their cleared or restored state
    replays = 0;
    for (int k = 0; k < NUM_CONTEXTS; k++) begin
      int expected_before = expected_releases.size();
      send_record(random_record(k, 64'h60, 32'hC100 + 32'(k)), 1'b1, 0);
      if (expected_releases.size() == expected_before) replays++;
    end
    drain(50000);
    check(replays == 1 && event_count[EVENT_REPLAY] == replays, $sformatf(
          "%0d replays after reset, expected %0d", event_count[EVENT_REPLAY], replays));
    end_test("reset during anti-replay updates");
  endtask

  // Phase: every buffer closed while the output is stalled
  task automatic test_full_closed();
    begin_test("every buffer closed with the output stalled");
    clear_events();
    ready_percent = 0;
    for (int i = 0; i < NUM_HOLD_BUFFERS + 4; i++) begin
      record_t record = random_record(
          i % NUM_CONTEXTS, model_mark[i%NUM_CONTEXTS] + 1, 32'h8000 + 32'(i)
      );
      record_t group[$];
      int pnum;
      void'(queue_tlp(data_piece(record, 0, Quarters)));
      group.push_back(record);
      pnum = queue_tlp(meta_piece(group));
      expect_close(record, pnum, 1'b1);
    end
    repeat (3000) @(posedge clk);
    check(event_count[EVENT_HOLD_FULL_DROP] == 0, "drop while buffers are closed");
    check(send_queue.size() != 0, "the stage kept taking TLPs with every buffer closed");
    check(inb_ctx_free_buffers == 0, "free buffers with every buffer closed");
    // The verifier and the release queue behind it take seven records, so a closed record waits
    // for verify only when there are more buffers than that
    if (NUM_HOLD_BUFFERS > 7) begin
      check(inbound_verify_waiting, "no closed record waiting for verify with the output stalled");
    end
    ready_percent = 100;
    drain(50000);
    check(!inbound_verify_waiting, "a record waiting for verify after the drain");
    end_test("every buffer closed with the output stalled");
  endtask

  // Phase: every buffer open, then a new record is dropped
  task automatic test_full_open();
    int c = test_context(5);
    int first = (Quarters > 1) ? Quarters / 2 : 1;
    record_t records[$];
    begin_test("every buffer open");
    clear_events();
    for (int i = 0; i <= NUM_HOLD_BUFFERS; i++) begin
      records.push_back(random_record(c, model_mark[c] + 1 + 64'(i), 32'h9000 + 32'(i)));
      void'(queue_tlp(data_piece(records[i], 0, first)));
    end
    drain(5000);
    check(event_count[EVENT_HOLD_FULL_DROP] == 1, $sformatf(
          "%0d hold-full drops, expected 1", event_count[EVENT_HOLD_FULL_DROP]));
    check(seal_svc_error.cause == 4'(EVENT_HOLD_FULL_DROP), "hold-full drop logged");
    check(inb_ctx_free_buffers == 0, "free buffers");

    // The open records still complete
    for (int i = 0; i < NUM_HOLD_BUFFERS; i++) begin
      record_t group[$];
      int pnum;
      if (first < Quarters) void'(queue_tlp(data_piece(records[i], first, Quarters - first)));
      group.push_back(records[i]);
      pnum = queue_tlp(meta_piece(group));
      expect_close(records[i], pnum, 1'b1);
    end
    drain(50000);
    end_test("every buffer open");
  endtask

  // Phase: hold timeout frees open buffers in time
  task automatic test_timeout();
    longint start;
    longint freed;
    begin_test("hold timeout");
    clear_events();
    ctx_hold_timeout_us = 16'd10;
    repeat (30) @(posedge clk);
    void'(queue_tlp(data_piece(random_record(test_context(6), 64'h4000_0000, 32'h6000), 0, 1)));
    drain(2000);
    start = cycle;
    while (event_count[EVENT_HOLD_TIMEOUT] == 0 && cycle - start < 100000) @(posedge clk);
    freed = cycle - start;
    // The time base ticks every 20 cycles in this testbench
    check(freed >= 10 * 20 - 20 && freed <= (15 + 2) * 20 + 40, $sformatf(
          "hold timeout after %0d cycles", freed));
    check(event_count[EVENT_HOLD_TIMEOUT] == 1, "one hold timeout");
    repeat (40) @(posedge clk);
    check(inb_ctx_free_buffers == NUM_HOLD_BUFFERS, "buffer freed after timeout");
    ctx_hold_timeout_us = 16'd1000;
    end_test("hold timeout");
  endtask

  // Phase: zeroize a context with records in every state
  task automatic test_zeroize();
    int c = test_context(9);
    int nullified_before = nullified_seen;
    int pnum;
    record_t group[$];
    begin_test("zeroize in every buffer state");
    clear_events();
    ready_percent = 0;
    // One open record, then closed records that wait for the output
    void'(queue_tlp(data_piece(random_record(c, model_mark[c] + 1, 32'h7100), 0, 1)));
    for (int i = 0; i < 6; i++) begin
      record_t record = random_record(c, model_mark[c] + 1, 32'h7000 + 32'(i));
      void'(queue_tlp(data_piece(record, 0, Quarters)));
      group.delete();
      group.push_back(record);
      pnum = queue_tlp(meta_piece(group));
      expect_close(record, pnum, 1'b1);
    end
    repeat (rand_range(10, 300)) @(posedge clk);
    // Zeroize clears the slot as the key store does
    @(posedge clk);
    keys_seal_zeroize <= NUM_CONTEXTS'(1 << c);
    store_valid[c][0] = 1'b0;
    @(posedge clk);
    keys_seal_zeroize <= '0;
    ready_percent = 100;
    drain(50000);
    repeat (200) @(posedge clk);
    $display("tb_gva_seal_inbound: zeroize left %0d of 6 records unreleased, %0d nullified",
             expected_releases.size(), nullified_seen - nullified_before);
    // Each unreleased record is discarded, fails for the cleared key, or is nullified
    check(
        event_count[EVENT_ZEROIZE_DISCARD] + event_count[EVENT_TAG_FAIL] +
              (nullified_seen - nullified_before) == 1 + expected_releases.size(),
        "zeroize outcomes counted");
    // Zeroized records may or may not have been released, but never twice
    expected_releases.delete();
    // A piece that arrived after the zeroize opened a buffer, which the hold timeout reclaims
    ctx_hold_timeout_us = 16'd10;
    repeat (500) @(posedge clk);
    ctx_hold_timeout_us = 16'd1000;
    check(inb_ctx_free_buffers == NUM_HOLD_BUFFERS, "every buffer freed after zeroize");
    for (int s = 0; s < 2; s++) check(holds[c][s] == 0, "slot holds released");
    // The context works again with a new key
    load_key(c, {rand_block(), rand_block()}, rand32(), rand32());
    model_seen[c] = 1'b1;
    send_record(random_record(c, model_mark[c] + 1000, 32'h7200), 1'b1, 0);
    drain(20000);
    end_test("zeroize in every buffer state");
  endtask

  // Phase: rule breaks, poison and quarantine
  task automatic test_drops();
    int c = test_context(2);
    int first = (Quarters > 1) ? Quarters / 2 : 1;
    record_t record;
    tlp_t tlp;
    begin_test("rule breaks, poison and quarantine");
    clear_events();
    record = random_record(c, 64'h6000_0000, 32'h5000);
    // Misaligned data piece
    tlp = data_piece(record, 0, 1);
    tlp.desc.hdr.address += 62'd4;
    void'(queue_tlp(tlp));
    // Bad byte enable
    tlp = data_piece(record, 1, 1);
    tlp.desc.hdr.first_be = 4'h7;
    void'(queue_tlp(tlp));
    // Metadata for a segment that is not sealed
    begin
      record_t group[$];
      group.push_back(record);
      tlp = meta_piece(group);
      tlp.desc.sealed = 1'b0;
      void'(queue_tlp(tlp));
    end
    drain(2000);
    check(event_count[EVENT_SEALED_DROP] == 3, $sformatf(
          "%0d sealed drops, expected 3", event_count[EVENT_SEALED_DROP]));
    check(ctx_event_count[int'(CTX_EVENT_DROP)] == 3, "drop context events");
    // Poison abandons the open record
    void'(queue_tlp(data_piece(record, 0, first)));
    tlp = data_piece(record, first % Quarters, 1);
    tlp.desc.hdr.poisoned = 1'b1;
    void'(queue_tlp(tlp));
    drain(2000);
    repeat (40) @(posedge clk);
    check(event_count[EVENT_POISON_DROP] == 1, "poison drop counted");
    check(inb_ctx_free_buffers == NUM_HOLD_BUFFERS, "poisoned record abandoned");
    // Quarantine
    ctx_quarantined = NUM_CONTEXTS'(1 << c);
    void'(queue_tlp(data_piece(record, 0, Quarters)));
    drain(2000);
    check(event_count[EVENT_SEALED_DROP] == 4, "quarantine drop counted");
    check(inb_ctx_free_buffers == NUM_HOLD_BUFFERS, "quarantined piece takes no buffer");
    ctx_quarantined = '0;
    end_test("rule breaks, poison and quarantine");
  endtask

  // Phase: a record rewritten after close keeps its authenticated data
  task automatic test_rewrite_after_close();
    record_t record;
    record_t forged;
    record_t group[$];
    int pnum;
    begin_test("rewrite after close");
    ready_percent = 0;
    record = random_record(test_context(4), model_mark[test_context(4)] + 1, 32'h4000);
    void'(queue_tlp(data_piece(record, 0, Quarters)));
    group.push_back(record);
    pnum = queue_tlp(meta_piece(group));
    expect_close(record, pnum, 1'b1);
    forged = record;
    forged.cipher[0] ^= 128'h1;
    void'(queue_tlp(data_piece(forged, 0, 1)));
    repeat (200) @(posedge clk);
    ready_percent = 100;
    drain(20000);
    // The rewrite opened a new buffer, which now closes and fails its tag
    clear_events();
    if (Quarters > 1) void'(queue_tlp(data_piece(forged, 1, Quarters - 1)));
    group.delete();
    group.push_back(forged);
    void'(queue_tlp(meta_piece(group)));
    drain(20000);
    repeat (40) @(posedge clk);
    check(event_count[EVENT_TAG_FAIL] == 1, "rewritten record fails its tag");
    check(inb_ctx_free_buffers == NUM_HOLD_BUFFERS, "every buffer free");
    end_test("rewrite after close");
  endtask

  // Phase: cycles per record with only this direction
  task automatic test_throughput(int count);
    longint start;
    real per_record;
    record_t records[$];
    begin_test("throughput");
    ready_percent = 100;
    input_gap_percent = 0;
    lookup_delay_max = 1;
    for (int i = 0; i < count; i++) begin
      int c = i % NUM_CONTEXTS;
      records.push_back(random_record(c, 64'h10_0000_0000 + 64'(i), 32'h10000 + 32'(i)));
      if (i % 500 == 499) $display("tb_gva_seal_inbound: %0d records sealed", i + 1);
    end
    repeat (10) @(posedge clk);
    start = cycle;
    foreach (records[i]) begin
      record_t group[$];
      int pnum;
      void'(queue_tlp(data_piece(records[i], 0, Quarters)));
      group.push_back(records[i]);
      pnum = queue_tlp(meta_piece(group));
      expect_close(records[i], pnum, 1'b1);
      while (send_queue.size() > 8) @(posedge clk);
    end
    drain(count * 100);
    per_record = real'(last_release_cycle - start) / real'(count);
    $display("tb_gva_seal_inbound: throughput %0d records in %0d cycles, %.1f cycles per record",
             count, last_release_cycle - start, per_record);
    // The target holds for the product's sizes, and other sizes report the figure only
    if (ProductSizes) begin
      check(per_record <= 24.0, $sformatf("%.1f cycles per record, target 24", per_record));
    end
    lookup_delay_max = 3;
    end_test("throughput");
  endtask

  // Time base
  initial begin
    tick_us = 1'b0;
    forever begin
      repeat (19) @(posedge clk);
      tick_us <= 1'b1;
      @(posedge clk);
      tick_us <= 1'b0;
    end
  end

  // Assert reset with a falling edge before the first clock edge, so that no monitor or
  // assertion ever samples the random start state
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #1
    if (seal_rxp_ready || seal_txo_valid) begin
      $fatal(1, "tb_gva_seal_inbound: outputs active in the first reset");
    end
  end

  // Every monitor and checker samples at a rising clock edge, so none sees the random start state
  // as long as the first edge falls inside the first reset
  initial begin
    @(posedge clk);
    if (rst_n !== 1'b0) begin
      $fatal(1, "tb_gva_seal_inbound: first clock edge outside the first reset");
    end
  end

  initial begin
    int unsigned seed;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed == 0) ? 32'h1 : seed * 32'h9e3779b9;
    for (int i = 0; i < VectorCount * VectorWords; i++) vectors[i] = 'x;
    $readmemh("dv/tests/cases/gcm_records.hex", vectors);
    if ($isunknown(vectors[VectorCount*VectorWords-1])) begin
      $fatal(1, "tb_gva_seal_inbound: cannot read the vector file");
    end
    $display("tb_gva_seal_inbound: seed %0d", seed);
    build_sbox();
    cycle = 0;
    checks = 0;
    errors = 0;
    outside_errors = 0;
    in_test = 1'b0;
    tests_passed = 0;
    tests_failed = 0;
    ready_percent = 100;
    input_gap_percent = 0;
    lookup_delay_max = 3;
    host_link_up = 1'b1;
    ctx_hold_timeout_us = 16'd1000;
    keys_seal_zeroize = '0;
    ctx_quarantined = '0;
    ctx_inb_mark_valid = 1'b0;
    ctx_inb_mark_context = '0;
    ctx_inb_mark = '0;
    ctx_inb_read_context = '0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      store_valid[c][0] = 1'b0;
      store_valid[c][1] = 1'b0;
      store_key[c][0]   = '0;
      store_key[c][1]   = '0;
      store_active[c]   = 0;
    end
    releases_seen = 0;
    markers_seen = 0;
    nullified_seen = 0;
    plain_seen = 0;

    test_reference();
    reset_dut();
    test_vectors();
    load_random_keys();
    test_random(300);
    test_replay();
    test_restore_offsets();
    test_read_back_stale();
    test_back_to_back();
    test_full_closed();
    test_full_open();
    test_rewrite_after_close();
    test_timeout();
    test_drops();
    test_zeroize();
    test_replay_reset();
    reset_dut();
    load_random_keys();
    test_throughput(2000);

    // Checks outside a test, such as the ready check after each reset, count as one failed test
    if (outside_errors != 0) begin
      tests_failed++;
      $display("tb_gva_seal_inbound: FAIL checks outside a test (%0d errors)", outside_errors);
    end
    $display("tb_gva_seal_inbound: %0d checks, %0d errors, %0d releases, %0d markers, %0d plain",
             checks, errors, releases_seen, markers_seen, plain_seen);
    $display("tb_gva_seal_inbound: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || errors != 0) $fatal(1, "tb_gva_seal_inbound: failures");
    $finish;
  end

endmodule
