// GHASH engine testbench

module tb_gva_ghash;
  import gva_ghash_pkg::*;

  localparam int VectorWords = 40;
  localparam int VectorCount = 64;
  localparam int RecordBlocks = 18;
  localparam int WatchdogCycles = 20000;
  localparam int Clients = int'(GhashClients);
  localparam int Out = int'(GhashClientOut);
  localparam int Inb = int'(GhashClientInb);
  localparam int Rd = int'(GhashClientRd);
  localparam gva_ghash_word_t Reduction = {8'he1, 120'h0};

  // Vector word offsets
  localparam int WordH = 4;
  localparam int WordEkj0 = 5;
  localparam int WordAad = 3;
  localparam int WordCipher = 22;
  localparam int WordLength = 38;
  localparam int WordTag = 39;

  typedef struct {
    gva_ghash_word_t data;
    bit first;
    bit last;
    bit pause;
    bit resume;
    int record;
    int gap;
    gva_ghash_key_t key;
    gva_ghash_word_t ekj0;
    gva_ghash_word_t expected;
  } item_t;

  typedef struct {
    gva_ghash_word_t tag;
    bit match;
  } result_t;

  typedef struct {
    gva_ghash_word_t state;
    int record;
  } save_t;

  logic clk;
  logic rst_n;

  logic out_ghash_blk_valid;
  gva_ghash_out_blk_t out_ghash_blk;
  logic ghash_out_blk_ready;
  gva_ghash_key_t out_ghash_key;
  gva_ghash_word_t out_ghash_ekj0;
  gva_ghash_word_t out_ghash_restore_state;
  logic ghash_out_tag_valid;
  gva_ghash_word_t ghash_out_tag;
  logic ghash_out_save_valid;
  gva_ghash_word_t ghash_out_save_state;

  logic inb_ghash_blk_valid;
  gva_ghash_blk_t inb_ghash_blk;
  logic ghash_inb_blk_ready;
  gva_ghash_key_t inb_ghash_key;
  gva_ghash_word_t inb_ghash_ekj0;
  gva_ghash_word_t inb_ghash_expected_tag;
  logic ghash_inb_result_valid;
  gva_ghash_result_t ghash_inb_result;

  logic rd_ghash_blk_valid;
  gva_ghash_out_blk_t rd_ghash_blk;
  logic ghash_rd_blk_ready;
  gva_ghash_key_t rd_ghash_key;
  gva_ghash_word_t rd_ghash_ekj0;
  gva_ghash_word_t rd_ghash_expected_tag;
  gva_ghash_word_t rd_ghash_restore_state;
  logic ghash_rd_result_valid;
  gva_ghash_result_t ghash_rd_result;
  logic ghash_rd_save_valid;
  gva_ghash_word_t ghash_rd_save_state;

  logic [Clients-1:0] tb_valid;
  logic [Clients-1:0] tb_ready;
  logic [Clients-1:0] tb_result_valid;

  gva_ghash_word_t vectors[VectorCount*VectorWords];
  item_t items[Clients][$];
  result_t expected_results[Clients][$];
  save_t expected_saves[Clients][$];
  gva_ghash_word_t saved_state[int];
  int accept_cycles[Clients][$];
  int result_cycles[Clients][$];
  int grant_trace[$];
  bit both_trace[$];
  gva_ghash_word_t record_blocks[$];

  int cycle;
  int watchdog;
  int errors;
  int checks;
  int tests_passed;
  int tests_failed;
  int test_errors;
  int errors_in_tests;
  bit trace_enable;
  bit ignore_results;
  bit drive_in_reset;
  int unsigned rng_state;
  int unsigned junk_state;

  gva_ghash dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .out_ghash_blk_valid    (out_ghash_blk_valid),
      .out_ghash_blk          (out_ghash_blk),
      .ghash_out_blk_ready    (ghash_out_blk_ready),
      .out_ghash_key          (out_ghash_key),
      .out_ghash_ekj0         (out_ghash_ekj0),
      .out_ghash_restore_state(out_ghash_restore_state),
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
      .rd_ghash_blk_valid     (rd_ghash_blk_valid),
      .rd_ghash_blk           (rd_ghash_blk),
      .ghash_rd_blk_ready     (ghash_rd_blk_ready),
      .rd_ghash_key           (rd_ghash_key),
      .rd_ghash_ekj0          (rd_ghash_ekj0),
      .rd_ghash_expected_tag  (rd_ghash_expected_tag),
      .rd_ghash_restore_state (rd_ghash_restore_state),
      .ghash_rd_result_valid  (ghash_rd_result_valid),
      .ghash_rd_result        (ghash_rd_result),
      .ghash_rd_save_valid    (ghash_rd_save_valid),
      .ghash_rd_save_state    (ghash_rd_save_state)
  );

  assign tb_valid = {rd_ghash_blk_valid, inb_ghash_blk_valid, out_ghash_blk_valid};
  assign tb_ready = {ghash_rd_blk_ready, ghash_inb_blk_ready, ghash_out_blk_ready};
  assign tb_result_valid = {ghash_rd_result_valid, ghash_inb_result_valid, ghash_out_tag_valid};

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    watchdog <= watchdog + 1;
    if (watchdog > WatchdogCycles) begin
      $fatal(1, "tb_gva_ghash: watchdog expired after %0d cycles", watchdog);
    end
  end

  // Reference multiply, bit-serial in GCM bit order
  function automatic gva_ghash_word_t gf_mul(gva_ghash_word_t x, gva_ghash_word_t y);
    gva_ghash_word_t z = '0;
    gva_ghash_word_t v = y;
    for (int i = 0; i < 128; i++) begin
      if (x[127-i]) z ^= v;
      v = v[0] ? (v >> 1) ^ Reduction : v >> 1;
    end
    return z;
  endfunction

  function automatic gva_ghash_word_t ghash_model(gva_ghash_word_t h, gva_ghash_word_t start,
                                                  int from, int count);
    gva_ghash_word_t y = start;
    for (int i = from; i < from + count; i++) begin
      y = gf_mul(y ^ record_blocks[i], h);
    end
    return y;
  endfunction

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

  function automatic gva_ghash_word_t rand_word();
    return {rand32(), rand32(), rand32(), rand32()};
  endfunction

  function automatic gva_ghash_word_t junk_word();
    junk_state = junk_state * 32'd1664525 + 32'd1013904223;
    return {4{junk_state}};
  endfunction

  function automatic gva_ghash_key_t make_key(gva_ghash_word_t h);
    return '{h_squared: gf_mul(h, h), h: h};
  endfunction

  // Driver helpers
  task automatic drive_idle(int client);
    case (client)
      Out: begin
        out_ghash_blk_valid <= 1'b0;
        out_ghash_blk <= '{
            data: junk_word(),
            first: 1'b1,
            last: 1'b1,
            pause: 1'b1,
            resume: 1'b1
        };
        out_ghash_ekj0 <= junk_word();
      end
      Inb: begin
        inb_ghash_blk_valid <= 1'b0;
        inb_ghash_blk <= '{data: junk_word(), first: 1'b1, last: 1'b1};
        inb_ghash_ekj0 <= junk_word();
        inb_ghash_expected_tag <= junk_word();
      end
      default: begin
        rd_ghash_blk_valid <= 1'b0;
        rd_ghash_blk <= '{
            data: junk_word(),
            first: 1'b1,
            last: 1'b1,
            pause: 1'b1,
            resume: 1'b1
        };
        rd_ghash_ekj0 <= junk_word();
        rd_ghash_expected_tag <= junk_word();
      end
    endcase
  endtask

  task automatic drive_item(int client, item_t item);
    gva_ghash_word_t ekj0;
    gva_ghash_word_t expected;
    ekj0 = item.last ? item.ekj0 : junk_word();
    expected = item.last ? item.expected : junk_word();
    case (client)
      Out: begin
        out_ghash_blk_valid <= 1'b1;
        out_ghash_blk <= '{
            data: item.data,
            first: item.first,
            last: item.last,
            pause: item.pause,
            resume: item.resume
        };
        out_ghash_key <= item.key;
        out_ghash_ekj0 <= ekj0;
        out_ghash_restore_state <= item.resume ? saved_state[item.record] : junk_word();
      end
      Inb: begin
        inb_ghash_blk_valid <= 1'b1;
        inb_ghash_blk <= '{data: item.data, first: item.first, last: item.last};
        inb_ghash_key <= item.key;
        inb_ghash_ekj0 <= ekj0;
        inb_ghash_expected_tag <= expected;
      end
      default: begin
        rd_ghash_blk_valid <= 1'b1;
        rd_ghash_blk <= '{
            data: item.data,
            first: item.first,
            last: item.last,
            pause: item.pause,
            resume: item.resume
        };
        rd_ghash_key <= item.key;
        rd_ghash_ekj0 <= ekj0;
        rd_ghash_expected_tag <= expected;
        rd_ghash_restore_state <= item.resume ? saved_state[item.record] : junk_word();
      end
    endcase
  endtask

  // Drive one client from its queue
  task automatic run_driver(int client);
    item_t item;
    bit taken;
    @(posedge clk);
    forever begin
      if ((!rst_n && !drive_in_reset) || items[client].size() == 0) begin
        drive_idle(client);
        @(posedge clk);
      end else begin
        item = items[client].pop_front();
        if (item.gap > 0) begin
          drive_idle(client);
          repeat (item.gap) @(posedge clk);
        end
        while (item.resume && !saved_state.exists(
            item.record
        )) begin
          drive_idle(client);
          @(posedge clk);
        end
        drive_item(client, item);
        if (item.resume) saved_state.delete(item.record);
        taken = 1'b0;
        while (!taken) begin
          @(negedge clk);
          if (!rst_n && !drive_in_reset) break;
          taken = rst_n && tb_ready[client];
          @(posedge clk);
        end

        // Forget the old state once a new save is on its way
        if (taken && item.pause && !item.last) saved_state.delete(item.record);
      end
    end
  endtask

  // Monitor handshakes and results
  always @(negedge clk) begin
    int granted;
    result_t got;
    result_t want;
    save_t saved;
    if (rst_n) begin
      granted = -1;
      for (int client = 0; client < Clients; client++) begin
        if (tb_valid[client] && tb_ready[client]) begin
          accept_cycles[client].push_back(cycle);
          granted = client;
        end
      end
      if (trace_enable) begin
        grant_trace.push_back(granted);
        both_trace.push_back(tb_valid[Out] && (tb_valid[Inb] || tb_valid[Rd]));
      end

      for (int client = 0; client < Clients; client++) begin
        if (tb_result_valid[client] && !ignore_results) begin
          result_cycles[client].push_back(cycle);
          case (client)
            Out: got = '{tag: ghash_out_tag, match: 1'b0};
            Inb: got = '{tag: ghash_inb_result.tag, match: ghash_inb_result.match};
            default: got = '{tag: ghash_rd_result.tag, match: ghash_rd_result.match};
          endcase
          if (expected_results[client].size() == 0) begin
            errors++;
            $error("tb_gva_ghash: client %0d gave an unexpected result %h", client, got.tag);
          end else begin
            want = expected_results[client].pop_front();
            if (got.tag !== want.tag || (client != Out && got.match !== want.match)) begin
              errors++;
              $error("tb_gva_ghash: client %0d tag %h match %0d, expected %h match %0d", client,
                     got.tag, got.match, want.tag, want.match);
            end else begin
              checks++;
            end
          end
        end
      end

      for (int client = 0; client < Clients; client++) begin
        logic save_valid;
        gva_ghash_word_t save_state;
        save_valid = client == Out ? ghash_out_save_valid : client == Rd ? ghash_rd_save_valid : 1'b0;
        save_state = client == Out ? ghash_out_save_state : ghash_rd_save_state;
        if (save_valid && !ignore_results) begin
          if (expected_saves[client].size() == 0) begin
            errors++;
            $error("tb_gva_ghash: client %0d gave an unexpected save %h", client, save_state);
          end else begin
            saved = expected_saves[client].pop_front();
            if (save_state !== saved.state) begin
              errors++;
              $error("tb_gva_ghash: client %0d record %0d saved %h, expected %h", client,
                     saved.record, save_state, saved.state);
            end else begin
              checks++;
            end
            saved_state[saved.record] = save_state;
          end
        end
      end
    end else if (cycle > 0) begin
      if (tb_ready != '0 || tb_result_valid != '0 || ghash_out_save_valid || ghash_rd_save_valid)
      begin
        errors++;
        $error("tb_gva_ghash: ready or result asserted in reset");
      end
    end
  end

  // Queue record_blocks as one record of a client
  task automatic queue_record(int client, gva_ghash_word_t h, gva_ghash_word_t ekj0, bit pass,
                              int max_gap);
    item_t item;
    result_t want;
    gva_ghash_word_t tag;
    int count;
    count = record_blocks.size();
    tag   = ghash_model(h, '0, 0, count) ^ ekj0;
    for (int i = 0; i < count; i++) begin
      item = '{
          data: record_blocks[i],
          first: i == 0,
          last: i == count - 1,
          pause: 1'b0,
          resume: 1'b0,
          record: 0,
          gap: max_gap > 0 && rand32() % 2 == 0 ? rand_range(1, max_gap) : 0,
          key: make_key(h),
          ekj0: ekj0,
          expected: pass ? tag : tag ^ (gva_ghash_word_t'(1) << rand_range(0, 127))
      };
      items[client].push_back(item);
    end
    want = '{tag: tag, match: pass};
    expected_results[client].push_back(want);
  endtask

  // Load a vector's hashed blocks into record_blocks
  function automatic void load_vector(int index);
    int base = index * VectorWords;
    record_blocks.delete();
    record_blocks.push_back(vectors[base+WordAad]);
    for (int i = 0; i < 16; i++) record_blocks.push_back(vectors[base+WordCipher+i]);
    record_blocks.push_back(vectors[base+WordLength]);
  endfunction

  task automatic queue_vector(int client, int index, bit pass);
    item_t item;
    result_t want;
    int base = index * VectorWords;
    gva_ghash_word_t tag = vectors[base+WordTag];
    load_vector(index);
    for (int i = 0; i < RecordBlocks; i++) begin
      item = '{
          data: record_blocks[i],
          first: i == 0,
          last: i == RecordBlocks - 1,
          pause: 1'b0,
          resume: 1'b0,
          record: index,
          gap: 0,
          key: make_key(vectors[base+WordH]),
          ekj0: vectors[base+WordEkj0],
          expected: pass ? tag : tag ^ {64'h1, 64'h0}
      };
      items[client].push_back(item);
    end
    want = '{tag: tag, match: pass};
    expected_results[client].push_back(want);
  endtask

  task automatic queue_random_record(int client, int min_blocks, int max_blocks, int max_gap);
    int count = rand_range(min_blocks, max_blocks);
    record_blocks.delete();
    for (int i = 0; i < count; i++) record_blocks.push_back(rand_word());
    queue_record(client, rand_word(), rand_word(), rand32() % 2 == 0, max_gap);
  endtask

  function automatic bit drained();
    for (int client = 0; client < Clients; client++) begin
      if (items[client].size() != 0 || expected_results[client].size() != 0) return 1'b0;
    end
    return expected_saves[Out].size() == 0 && expected_saves[Rd].size() == 0;
  endfunction

  task automatic wait_drain();
    while (!drained()) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic clear_logs();
    for (int client = 0; client < Clients; client++) begin
      accept_cycles[client].delete();
      result_cycles[client].delete();
    end
    grant_trace.delete();
    both_trace.delete();
  endtask

  task automatic start_test(string name);
    $display("tb_gva_ghash: test %s", name);
    test_errors = errors;
    watchdog = 0;
    clear_logs();
  endtask

  task automatic end_test(string name);
    errors_in_tests += errors - test_errors;
    if (errors == test_errors && drained()) begin
      tests_passed++;
      $display("tb_gva_ghash: test %s passed (%0d checks so far)", name, checks);
    end else begin
      tests_failed++;
      $display("tb_gva_ghash: test %s FAILED (%0d errors)", name, errors - test_errors);
    end
  endtask

  function automatic void check(bit condition, string what);
    if (condition) begin
      checks++;
    end else begin
      errors++;
      $error("tb_gva_ghash: %s", what);
    end
  endfunction

  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Tests
  task automatic test_model_against_vectors();
    gva_ghash_word_t tag;
    int base;
    start_test("model_vs_vectors");
    for (int index = 0; index < VectorCount; index++) begin
      base = index * VectorWords;
      load_vector(index);
      tag = ghash_model(vectors[base+WordH], '0, 0, RecordBlocks) ^ vectors[base+WordEkj0];
      check(tag == vectors[base+WordTag], $sformatf("model tag of vector %0d", index));
    end
    end_test("model_vs_vectors");
  endtask

  task automatic test_lone_client(int client);
    string name = $sformatf("lone_client_%0d", client);
    int span;
    int blocks;
    start_test(name);
    for (int index = 0; index < VectorCount; index++) begin
      queue_vector(client, index, client == Out || index % 2 == 0);
    end
    wait_drain();
    blocks = accept_cycles[client].size();
    span   = accept_cycles[client][blocks-1] - accept_cycles[client][0] + 1;
    $display("tb_gva_ghash: client %0d alone: %0d blocks in %0d cycles, %0.3f multiplies per cycle",
             client, blocks, span, real'(blocks) / real'(span));
    check(blocks == VectorCount * RecordBlocks && span == blocks, $sformatf(
          "client %0d alone is not one block per cycle", client));
    check(result_cycles[client][VectorCount-1] - accept_cycles[client][blocks-1] == 2,
          "result is not two cycles after the last block");
    end_test(name);
  endtask

  task automatic test_two_directions(int inbound_client);
    string name = $sformatf("two_directions_%0d", inbound_client);
    int alternations;
    int both_cycles;
    int span_out;
    int span_in;
    start_test(name);
    trace_enable = 1'b1;
    for (int index = 0; index < VectorCount / 2; index++) begin
      queue_vector(Out, index, 1'b1);
      queue_vector(inbound_client, VectorCount - 1 - index, 1'b1);
    end
    wait_drain();
    trace_enable = 1'b0;
    alternations = 0;
    both_cycles  = 0;
    for (int i = 1; i < grant_trace.size(); i++) begin
      if (both_trace[i] && both_trace[i-1]) begin
        both_cycles++;
        if (grant_trace[i] >= 0 && grant_trace[i-1] >= 0 && grant_trace[i] != grant_trace[i-1]) begin
          alternations++;
        end
      end
    end
    span_out = accept_cycles[Out][$] - accept_cycles[Out][0] + 1;
    span_in  = accept_cycles[inbound_client][$] - accept_cycles[inbound_client][0] + 1;
    $display(
        "tb_gva_ghash: two directions: %0d of %0d cycles alternate; outbound %0.3f, inbound %0.3f blocks per cycle",
        alternations, both_cycles, real'(accept_cycles[Out].size()) / real'(span_out),
        real'(accept_cycles[inbound_client].size()) / real'(span_in));
    check(both_cycles > 1000 && alternations == both_cycles, "directions do not alternate");
    end_test(name);
  endtask

  task automatic test_three_random();
    start_test("three_random");
    for (int record = 0; record < 60; record++) begin
      for (int client = 0; client < Clients; client++) begin
        queue_random_record(client, 1, 24, client == Rd ? 6 : 3);
      end
    end
    wait_drain();
    $display("tb_gva_ghash: random traffic: %0d, %0d, %0d blocks", accept_cycles[Out].size(),
             accept_cycles[Inb].size(), accept_cycles[Rd].size());
    end_test("three_random");
  endtask

  task automatic test_inbound_priority();
    int read_done;
    int inbound_before;
    start_test("inbound_priority");
    for (int index = 0; index < 4; index++) begin
      queue_vector(Inb, index, 1'b1);
      queue_vector(Rd, index + 4, 1'b1);
    end
    wait_drain();
    read_done = accept_cycles[Rd][$];
    inbound_before = 0;
    for (int i = 0; i < accept_cycles[Inb].size(); i++) begin
      if (accept_cycles[Inb][i] < read_done) inbound_before++;
    end
    $display("tb_gva_ghash: inbound verifier took %0d blocks before the sealed reads finished",
             inbound_before);
    check(inbound_before == 0, "sealed-read verifier did not go first");
    end_test("inbound_priority");
  endtask

  task automatic test_mode_switch();
    start_test("mode_switch");
    for (int round = 0; round < 8; round++) begin
      record_blocks.delete();
      for (int i = 0; i < 40; i++) record_blocks.push_back(rand_word());
      queue_record(Out, rand_word(), rand_word(), 1'b1, 0);
      repeat (rand_range(2, 9)) @(posedge clk);
      queue_random_record(Rd, 1, 5, 0);
      queue_random_record(Inb, 2, 7, 4);
      wait_drain();
    end
    end_test("mode_switch");
  endtask

  task automatic test_save_restore();
    int pieces[int];
    int cut[int][$];
    int open[$];
    int next_record;
    int record;
    int pick;
    int previous;
    int from;
    int to;
    gva_ghash_word_t h[int];
    gva_ghash_word_t ekj0[int];
    gva_ghash_word_t blocks[int][$];
    item_t item;
    result_t want;
    save_t saved;
    start_test("save_restore");
    next_record = 100;
    previous = -1;
    for (int piece_count = 0; piece_count < 120; piece_count++) begin
      if (open.size() < 3) begin
        record = next_record++;
        open.push_back(record);
        h[record] = rand_word();
        ekj0[record] = rand_word();
        for (int i = 0; i < RecordBlocks; i++) blocks[record].push_back(rand_word());
        pieces[record] = rand_range(1, 4);
        cut[record].push_back(0);
        for (int i = 1; i < pieces[record]; i++)
        cut[record].push_back(i * RecordBlocks / pieces[record]);
        cut[record].push_back(RecordBlocks);
      end
      pick = rand_range(0, open.size() - 1);
      record = open[pick];
      from = cut[record].pop_front();
      to = cut[record][0];
      record_blocks = blocks[record];
      for (int i = from; i < to; i++) begin
        item = '{
            data: blocks[record][i],
            first: i == 0 || (i == from && (record != previous || rand32() % 2 == 0)),
            last: i == RecordBlocks - 1,
            pause: i == to - 1 && to != RecordBlocks,
            resume: i == from && from != 0,
            record: record,
            gap: rand32() % 4 == 0 ? rand_range(1, 3) : 0,
            key: make_key(h[record]),
            ekj0: ekj0[record],
            expected: '0
        };
        if (item.resume && !item.first) item.resume = 1'b0;
        items[Out].push_back(item);
      end
      if (to == RecordBlocks) begin
        want = '{tag: ghash_model(h[record], '0, 0, RecordBlocks) ^ ekj0[record], match: 1'b0};
        expected_results[Out].push_back(want);
        open.delete(pick);
        previous = -1;
      end else begin
        saved = '{state: ghash_model(h[record], '0, 0, to), record: record};
        expected_saves[Out].push_back(saved);
        previous = record;
      end
      if (rand32() % 3 == 0) queue_random_record(Inb, 1, 20, 2);
    end
    while (open.size() != 0) begin
      record = open.pop_front();
      record_blocks = blocks[record];
      from = cut[record].pop_front();
      for (int i = from; i < RecordBlocks; i++) begin
        item = '{
            data: blocks[record][i],
            first: i == from,
            last: i == RecordBlocks - 1,
            pause: 1'b0,
            resume: i == from && from != 0,
            record: record,
            gap: 0,
            key: make_key(h[record]),
            ekj0: ekj0[record],
            expected: '0
        };
        items[Out].push_back(item);
      end
      want = '{tag: ghash_model(h[record], '0, 0, RecordBlocks) ^ ekj0[record], match: 1'b0};
      expected_results[Out].push_back(want);
    end
    wait_drain();
    end_test("save_restore");
  endtask

  // Sealed-read client in H-only mode: every block saves, and a change of record restores
  task automatic test_read_hash_only();
    int open[$];
    int position[int];
    int next_record;
    int record;
    int pick;
    int previous;
    int switches;
    gva_ghash_word_t h[int];
    gva_ghash_word_t ekj0[int];
    gva_ghash_word_t blocks[int][$];
    item_t item;
    result_t want;
    save_t saved;
    bit pass;
    start_test("read_hash_only");
    next_record = 5000;
    previous = -1;
    switches = 0;
    for (int step = 0; step < 600; step++) begin
      if (open.size() < 4 && (open.size() == 0 || rand32() % 4 == 0)) begin
        record = next_record++;
        open.push_back(record);
        h[record] = rand_word();
        ekj0[record] = rand_word();
        position[record] = 0;
        for (int i = 0; i < RecordBlocks; i++) blocks[record].push_back(rand_word());
      end

      // Take one block of a random open record
      pick = rand_range(0, open.size() - 1);
      record = open[pick];
      record_blocks = blocks[record];
      item = '{
          data: blocks[record][position[record]],
          first: position[record] == 0 || record != previous,
          last: position[record] == RecordBlocks - 1,
          pause: position[record] != RecordBlocks - 1,
          resume: position[record] != 0 && record != previous,
          record: record,
          gap: rand32() % 5 == 0 ? rand_range(1, 2) : 0,
          key: make_key(h[record]),
          ekj0: ekj0[record],
          expected: '0
      };
      if (item.resume) switches++;
      position[record]++;
      if (item.last) begin
        pass = rand32() % 2 == 0;
        want = '{tag: ghash_model(h[record], '0, 0, RecordBlocks) ^ ekj0[record], match: pass};
        item.expected = pass ? want.tag : ~want.tag;
        expected_results[Rd].push_back(want);
        open.delete(pick);
        previous = -1;
      end else begin
        saved = '{state: ghash_model(h[record], '0, 0, position[record]), record: record};
        expected_saves[Rd].push_back(saved);
        previous = record;
      end
      items[Rd].push_back(item);
      if (rand32() % 4 == 0) queue_random_record(Out, 2, 30, 0);
    end
    while (open.size() != 0) begin
      record = open.pop_front();
      record_blocks = blocks[record];
      for (int i = position[record]; i < RecordBlocks; i++) begin
        item = '{
            data: blocks[record][i],
            first: i == 0 || i == position[record],
            last: i == RecordBlocks - 1,
            pause: i != RecordBlocks - 1,
            resume: i != 0 && i == position[record],
            record: record,
            gap: 0,
            key: make_key(h[record]),
            ekj0: ekj0[record],
            expected: '0
        };
        if (item.last) begin
          want = '{tag: ghash_model(h[record], '0, 0, RecordBlocks) ^ ekj0[record], match: 1'b1};
          item.expected = want.tag;
          expected_results[Rd].push_back(want);
        end else begin
          saved = '{state: ghash_model(h[record], '0, 0, i + 1), record: record};
          expected_saves[Rd].push_back(saved);
        end
        items[Rd].push_back(item);
      end
    end
    wait_drain();
    $display("tb_gva_ghash: H-only reads: %0d blocks, %0d record switches restored",
             accept_cycles[Rd].size(), switches);
    check(switches > 50, "too few record switches in the H-only test");
    end_test("read_hash_only");
  endtask

  task automatic test_tag_timing();
    int latency[2][2];
    int first_accept;
    start_test("tag_timing");
    for (int busy = 0; busy < 2; busy++) begin
      for (int pass = 0; pass < 2; pass++) begin
        clear_logs();
        if (busy == 1) begin
          for (int index = 0; index < 3; index++) queue_vector(Out, index, 1'b1);
        end
        queue_vector(Inb, 7, pass == 1);
        wait_drain();
        first_accept = accept_cycles[Inb][0];
        latency[busy][pass] = result_cycles[Inb][0] - first_accept;
      end
      $display("tb_gva_ghash: %s: pass %0d cycles, fail %0d cycles from first block to result",
               busy == 1 ? "with outbound traffic" : "alone", latency[busy][1], latency[busy][0]);
      check(latency[busy][0] == latency[busy][1], "tag pass and fail take different times");
    end
    end_test("tag_timing");
  endtask

  task automatic test_reset();
    item_t item;
    result_t want;
    gva_ghash_word_t tag;
    int release_cycle;
    start_test("reset");
    for (int client = 0; client < Clients; client++) begin
      for (int record = 0; record < 4; record++) queue_random_record(client, 10, 20, 1);
    end
    repeat (rand_range(20, 40)) @(posedge clk);
    ignore_results = 1'b1;
    #1 rst_n = 1'b0;
    for (int client = 0; client < Clients; client++) begin
      items[client].delete();
      expected_results[client].delete();
    end
    expected_saves[Out].delete();
    expected_saves[Rd].delete();
    repeat (3) @(posedge clk);

    // Present a record on every client from the first cycle after reset
    drive_in_reset = 1'b1;
    for (int client = 0; client < Clients; client++) begin
      record_blocks.delete();
      for (int i = 0; i < 5; i++) record_blocks.push_back(rand_word());
      queue_record(client, rand_word(), rand_word(), 1'b1, 0);
    end
    clear_logs();
    @(negedge clk);
    ignore_results = 1'b0;
    rst_n = 1'b1;
    release_cycle = cycle;
    wait_drain();
    drive_in_reset = 1'b0;
    $display("tb_gva_ghash: first block accepted %0d cycles after reset release",
             accept_cycles[Rd][0] - release_cycle);
    check(accept_cycles[Rd][0] - release_cycle <= 2,
          "first block after reset was not taken at once");

    // Reset with a result in flight
    record_blocks.delete();
    record_blocks.push_back(rand_word());
    tag = rand_word();
    item = '{
        data: record_blocks[0],
        first: 1'b1,
        last: 1'b1,
        pause: 1'b0,
        resume: 1'b0,
        record: 0,
        gap: 0,
        key: make_key(tag),
        ekj0: tag,
        expected: tag
    };
    items[Inb].push_back(item);
    while (accept_cycles[Inb].size() < 6) @(posedge clk);
    ignore_results = 1'b1;
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    ignore_results = 1'b0;
    repeat (4) @(posedge clk);
    check(result_cycles[Inb].size() == 1, "result survived a reset");
    end_test("reset");
  endtask

  initial begin
    string vector_file;
    int unsigned seed;
    rst_n = 1'b0;
    cycle = 0;
    watchdog = 0;
    errors = 0;
    errors_in_tests = 0;
    checks = 0;
    tests_passed = 0;
    tests_failed = 0;
    trace_enable = 1'b0;
    ignore_results = 1'b0;
    drive_in_reset = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state  = seed == 0 ? 32'h1 : seed;
    junk_state = ~rng_state;
    if (!$value$plusargs("vectors=%s", vector_file)) vector_file = "dv/tests/cases/gcm_records.hex";
    for (int i = 0; i < VectorCount * VectorWords; i++) vectors[i] = 'x;
    $readmemh(vector_file, vectors);
    if ($isunknown(vectors[VectorCount*VectorWords-1])) begin
      $fatal(1, "tb_gva_ghash: cannot read %s", vector_file);
    end
    $display("tb_gva_ghash: seed %0d, %0d vectors from %s", seed, VectorCount, vector_file);

    for (int client = 0; client < Clients; client++) drive_idle(client);
    out_ghash_key = '0;
    inb_ghash_key = '0;
    rd_ghash_key = '0;
    out_ghash_restore_state = '0;
    rd_ghash_restore_state = '0;
    fork
      run_driver(Out);
      run_driver(Inb);
      run_driver(Rd);
    join_none
    reset_dut(3);

    test_model_against_vectors();
    test_lone_client(Out);
    test_lone_client(Inb);
    test_lone_client(Rd);
    test_two_directions(Inb);
    test_two_directions(Rd);
    test_inbound_priority();
    test_mode_switch();
    test_three_random();
    test_save_restore();
    test_read_hash_only();
    test_tag_timing();
    test_reset();

    // Count errors found between tests as one more failure
    if (errors != errors_in_tests) begin
      tests_failed++;
      $display("tb_gva_ghash: %0d errors outside the tests", errors - errors_in_tests);
    end
    $display("tb_gva_ghash: %0d checks, %0d errors", checks, errors);
    $display("tb_gva_ghash: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "tb_gva_ghash: failures");
    $finish;
  end

endmodule
