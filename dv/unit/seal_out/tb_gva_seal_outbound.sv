// Outbound sealing stage testbench

module tb_gva_seal_outbound #(
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES
);
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;
  import gva_copy_pkg::copy_outcome_e;
  import gva_copy_pkg::OUTCOME_SEALED;
  import gva_copy_pkg::OUTCOME_NO_KEY;
  import gva_copy_pkg::OUTCOME_QUARANTINE;
  import gva_copy_pkg::OUTCOME_EXHAUSTED;
  import gva_copy_pkg::OUTCOME_DISCARDED;
  import gva_copy_pkg::OUTCOME_REFUSED;

  localparam int VectorWords = 40;
  localparam int VectorCount = 64;
  localparam int WatchdogCycles = 20000;
  localparam int MaxTlpBeats = 40;
  localparam int Chunks = RECORD_BYTES / 64;
  localparam int Blocks = RECORD_BYTES / 16;
  localparam bit ProductSizes = (NUM_CONTEXTS == gva_pkg::NUM_CONTEXTS) &&
      (RECORD_BYTES == gva_pkg::RECORD_BYTES);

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

  // Expected TLP kinds
  localparam int ExpectExact = 0;
  localparam int ExpectMarker = 1;
  localparam int ExpectZeroize = 2;
  localparam int ExpectMalformed = 3;

  // Engine records
  localparam int EngineSealed = 0;
  localparam int EngineNoKey = 1;
  localparam int EngineExhausted = 2;
  localparam int EngineQuarantine = 3;
  localparam int EnginePoisoned = 4;
  localparam int EnginePartial = 5;
  localparam int EngineZeroize = 6;

  // Allocation answers of the key model
  localparam int AllocOk = 0;
  localparam int AllocNoKey = 1;
  localparam int AllocExhausted = 2;

  typedef struct packed {
    gva_beat_t beat;
    gva_desc_t desc;
  } rx_item_t;

  typedef struct packed {
    gva_beat_t beat;
    logic      check_data;
  } expect_beat_t;

  typedef struct packed {
    int        kind;
    gva_desc_t desc;
    logic      full_desc;
    int        beats;
    int        meta_beats;
  } expect_tlp_t;

  typedef struct packed {
    int status;
    int vector;
  } plan_t;

  typedef struct packed {
    longint  due;
    logic    allocate;
    context_t context_id;
  } lookup_pending_t;

  // Vector fields
  logic [255:0] vector_key[VectorCount];
  salt_t vector_salt[VectorCount];
  record_counter_t vector_counter[VectorCount];
  context_t vector_context[VectorCount];
  epoch_t vector_epoch[VectorCount];
  logic [63:0] vector_record[VectorCount];
  logic [127:0] vector_h[VectorCount];
  logic [127:0] vector_plain[VectorCount][16];
  logic [127:0] vector_cipher[VectorCount][16];
  logic [127:0] vector_tag[VectorCount];
  bit vector_usable[VectorCount];
  logic [127:0] vectors[VectorCount*VectorWords];

  // DUT ports
  logic clk;
  logic rst_n;
  logic rxp_seal_valid;
  gva_beat_t rxp_seal_beat;
  gva_desc_t rxp_seal_desc;
  logic seal_rxp_ready;
  logic seal_txo_valid;
  gva_beat_t seal_txo_beat;
  gva_desc_t seal_txo_desc;
  logic txo_seal_ready;
  logic [ADDR_W-1:0] metadata_base;
  logic [WINDOW_LOG2_W-1:0] metadata_size_log2;
  logic out_keys_lookup_valid;
  logic keys_out_lookup_ready;
  gva_key_lookup_t out_keys_lookup;
  logic keys_out_result_valid;
  gva_key_result_t keys_out_result;
  logic out_keys_record_done;
  context_t out_keys_record_context;
  logic out_keys_issue_busy;
  context_t out_keys_issue_context;
  logic [NUM_CONTEXTS-1:0] keys_seal_zeroize;
  logic [NUM_CONTEXTS-1:0] ctx_quarantined;
  logic out_aes_req_valid;
  logic aes_out_req_ready;
  aes_req_t out_aes_req;
  logic aes_out_rsp_valid;
  aes_rsp_t aes_out_rsp;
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
  gva_ctx_event_t out_ctx_event;
  gva_events_t seal_svc_events;
  gva_error_log_t seal_svc_error;
  gva_sec_events_t out_svc_sec_events;
  logic seal_copy_outcome_valid;
  logic [7:0] seal_copy_outcome_tag;
  copy_outcome_e seal_copy_outcome;

  // Engine ports of the other direction
  logic in_aes_req_valid;
  logic aes_in_req_ready;
  aes_req_t in_aes_req;
  logic aes_in_rsp_valid;
  aes_rsp_t aes_in_rsp;
  logic kld_aes_req_valid;
  logic aes_kld_req_ready;
  logic aes_kld_rsp_valid;
  aes_rsp_t aes_kld_rsp;
  logic aes_keys_rd_valid;
  logic [3:0] aes_keys_rd_context;
  logic aes_keys_rd_slot;
  logic [255:0] keys_aes_rd_key;
  logic keys_aes_rd_slot_valid;
  logic inb_ghash_blk_valid;
  gva_ghash_blk_t inb_ghash_blk;
  logic ghash_inb_blk_ready;
  logic ghash_inb_result_valid;
  gva_ghash_result_t ghash_inb_result;
  logic ghash_rd_blk_ready;
  logic ghash_rd_result_valid;
  gva_ghash_result_t ghash_rd_result;

  // Testbench state
  longint cycle;
  int watchdog;
  int errors;
  int tests_passed;
  int tests_failed;
  int checks;
  logic [31:0] rng_state;

  rx_item_t rx_queue[$];
  expect_tlp_t expect_queue[$];
  expect_beat_t expect_beats[$];
  int rx_gap_percent;
  int tx_stall_percent;
  int lookup_stall_percent;
  int lookup_latency_max;
  bit engine_load;
  pnum_t pnum_next;
  longint rx_first_sop_cycle;
  longint rx_last_cycle;
  longint tx_first_cycle;
  longint tx_last_cycle;
  int tx_beats;
  int rx_sops;
  longint last_rx_sop_cycle;
  longint last_tx_sop_cycle;

  // Expected engine outcomes in arrival order, either sealed or discarded where a zeroize races
  typedef struct packed {
    logic [7:0]    tag;
    copy_outcome_e outcome;
    logic          either;
  } outcome_expect_t;

  outcome_expect_t outcome_queue[$];
  int slot_pin[VectorCount];
  int last_sealed[NUM_CONTEXTS];

  // Key model
  logic [255:0] key_store[NUM_CONTEXTS][2];
  bit slot_ok[NUM_CONTEXTS][2];
  bit zeroized[NUM_CONTEXTS];
  bit next_slot[NUM_CONTEXTS];
  plan_t plan_queue[NUM_CONTEXTS][$];
  lookup_pending_t lookup_queue[$];
  gva_key_result_t result_queue[$];
  longint last_due;
  int allocations_ok[NUM_CONTEXTS];
  int records_done[NUM_CONTEXTS];

  // Reference record table
  bit model_open[NUM_CONTEXTS];
  logic [31:0] model_record[NUM_CONTEXTS];
  int model_next[NUM_CONTEXTS];
  int model_vector[NUM_CONTEXTS];
  bit model_quarantined[NUM_CONTEXTS];

  // Expected and seen events
  int expect_events[NUM_EVENTS];
  int seen_events[NUM_EVENTS];
  int expect_sec[3];
  int seen_sec[3];
  int seen_ctx_events;
  int expect_ctx_events;
  int seen_errors;
  int expect_any_drop;
  bit relaxed_events;

  // Observed TLP
  gva_beat_t observed[MaxTlpBeats];
  gva_desc_t observed_desc;
  int observed_count;
  int zeroize_follow;
  pnum_t zeroize_pnum;
  int zeroize_meta;

  // Random numbers
  function automatic int unsigned random_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int random_below(int limit);
    return int'(random_next() % limit);
  endfunction

  function automatic logic [127:0] random_word();
    return {random_next(), random_next(), random_next(), random_next()};
  endfunction

  // Reference multiply in GCM bit order
  function automatic logic [127:0] gf_mul(logic [127:0] x, logic [127:0] y);
    logic [127:0] z = '0;
    logic [127:0] v = y;
    for (int i = 127; i >= 0; i--) begin
      if (x[i]) z ^= v;
      v = v[0] ? ((v >> 1) ^ {8'he1, 120'h0}) : (v >> 1);
    end
    return z;
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    watchdog = watchdog + 1;
    if (watchdog > WatchdogCycles) begin
      $display("tb_gva_seal_outbound: %0d passed, %0d failed", tests_passed, tests_failed + 1);
      $fatal(1, "tb_gva_seal_outbound: watchdog expired at cycle %0d", cycle);
    end
  end

  // Design and engines
  gva_seal_outbound #(
      .NUM_CONTEXTS(NUM_CONTEXTS),
      .RECORD_BYTES(RECORD_BYTES)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rxp_seal_valid         (rxp_seal_valid),
      .rxp_seal_beat          (rxp_seal_beat),
      .rxp_seal_desc          (rxp_seal_desc),
      .seal_rxp_ready         (seal_rxp_ready),
      .seal_txo_valid         (seal_txo_valid),
      .seal_txo_beat          (seal_txo_beat),
      .seal_txo_desc          (seal_txo_desc),
      .txo_seal_ready         (txo_seal_ready),
      .metadata_base          (metadata_base),
      .metadata_size_log2     (metadata_size_log2),
      .out_keys_lookup_valid  (out_keys_lookup_valid),
      .keys_out_lookup_ready  (keys_out_lookup_ready),
      .out_keys_lookup        (out_keys_lookup),
      .keys_out_result_valid  (keys_out_result_valid),
      .keys_out_result        (keys_out_result),
      .out_keys_record_done   (out_keys_record_done),
      .out_keys_record_context(out_keys_record_context),
      .out_keys_issue_busy    (out_keys_issue_busy),
      .out_keys_issue_context (out_keys_issue_context),
      .keys_seal_zeroize      (keys_seal_zeroize),
      .ctx_quarantined        (ctx_quarantined),
      .out_aes_req_valid      (out_aes_req_valid),
      .aes_out_req_ready      (aes_out_req_ready),
      .out_aes_req            (out_aes_req),
      .aes_out_rsp_valid      (aes_out_rsp_valid),
      .aes_out_rsp            (aes_out_rsp),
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
      .out_ctx_event          (out_ctx_event),
      .seal_svc_events        (seal_svc_events),
      .seal_svc_error         (seal_svc_error),
      .out_svc_sec_events     (out_svc_sec_events),
      .seal_copy_outcome_valid(seal_copy_outcome_valid),
      .seal_copy_outcome_tag  (seal_copy_outcome_tag),
      .seal_copy_outcome      (seal_copy_outcome)
  );

  gva_aes_ctr u_aes (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .out_aes_req_valid     (out_aes_req_valid),
      .aes_out_req_ready     (aes_out_req_ready),
      .out_aes_req           (out_aes_req),
      .aes_out_rsp_valid     (aes_out_rsp_valid),
      .aes_out_rsp           (aes_out_rsp),
      .in_aes_req_valid      (in_aes_req_valid),
      .aes_in_req_ready      (aes_in_req_ready),
      .in_aes_req            (in_aes_req),
      .aes_in_rsp_valid      (aes_in_rsp_valid),
      .aes_in_rsp            (aes_in_rsp),
      .kld_aes_req_valid     (kld_aes_req_valid),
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
      .inb_ghash_key          ('0),
      .inb_ghash_ekj0         ('0),
      .inb_ghash_expected_tag ('0),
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

  // Load on the inbound side of both engines
  assign kld_aes_req_valid = 1'b0;
  assign in_aes_req_valid = engine_load;
  assign in_aes_req = '{context_id: 4'd0, slot: 1'b0, block: 128'h0, tag: 8'h0};
  assign inb_ghash_blk_valid = engine_load;
  assign inb_ghash_blk = '{data: 128'h1, first: 1'b1, last: 1'b1};

  // Key store read of the engine
  always @(posedge clk) begin
    if (aes_keys_rd_valid) begin
      keys_aes_rd_key <= key_store[aes_keys_rd_context][aes_keys_rd_slot];
      keys_aes_rd_slot_valid <= slot_ok[aes_keys_rd_context][aes_keys_rd_slot];
    end
  end

  // Lookups of the key store, answered in order after a random latency
  function automatic gva_key_result_t answer_lookup(context_t context_id, bit engine);
    gva_key_result_t result;
    plan_t plan;
    int vector;
    result = '0;
    if (zeroized[context_id]) begin
      result.status = LOOKUP_NO_KEY;
      return result;
    end
    if (plan_queue[context_id].size() == 0) begin
      $display("tb_gva_seal_outbound: ERROR cycle %0d: unplanned allocation for context %0d",
               cycle, context_id);
      errors++;
      result.status = LOOKUP_NO_KEY;
      return result;
    end
    plan = plan_queue[context_id].pop_front();
    if (plan.status == AllocNoKey) begin
      result.status = LOOKUP_NO_KEY;
      return result;
    end
    if (plan.status == AllocExhausted) begin
      result.status = LOOKUP_EXHAUSTED;
      return result;
    end
    vector = plan.vector;
    result.status = LOOKUP_OK;
    if (slot_pin[vector] >= 0) begin
      result.slot = slot_pin[vector][0];
    end else begin
      result.slot = next_slot[context_id];
      next_slot[context_id] = !next_slot[context_id];
    end
    key_store[context_id][result.slot] = vector_key[vector];
    slot_ok[context_id][result.slot] = 1'b1;
    result.epoch = vector_epoch[vector];
    result.counter = vector_counter[vector];
    result.salt = vector_salt[vector];
    result.h = vector_h[vector];
    result.h_squared = gf_mul(vector_h[vector], vector_h[vector]);
    if (!engine) allocations_ok[context_id]++;
    return result;
  endfunction

  always @(posedge clk) begin
    longint due;
    if (!rst_n) begin
      keys_out_lookup_ready <= 1'b0;
      keys_out_result_valid <= 1'b0;
    end else begin
      // Count reports first, because a report in the cycle of an allocation reaches the key store
      // in time for it
      if (out_keys_record_done) begin
        records_done[out_keys_record_context]++;
      end
      for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        if (keys_seal_zeroize[context_id]) records_done[context_id] = allocations_ok[context_id];
      end
      if (out_keys_lookup_valid && keys_out_lookup_ready) begin
        if (out_keys_lookup.op != LOOKUP_ALLOCATE) begin
          $display("tb_gva_seal_outbound: ERROR cycle %0d: lookup kind %0d", cycle,
                   out_keys_lookup.op);
          errors++;
        end
        if (!out_keys_lookup.engine &&
            records_done[out_keys_lookup.context_id] < allocations_ok[out_keys_lookup.context_id])
        begin
          $display("tb_gva_seal_outbound: ERROR cycle %0d: allocation of context %0d taken %s",
                   cycle, out_keys_lookup.context_id, "before its last record was reported done");
          errors++;
        end
        result_queue.push_back(answer_lookup(out_keys_lookup.context_id, out_keys_lookup.engine));
        due = cycle + 1 + random_below(lookup_latency_max);
        last_due = (due > last_due) ? due : last_due + 1;
        lookup_queue.push_back('{due: last_due, allocate: 1'b1,
                               context_id: out_keys_lookup.context_id});
      end
      keys_out_result_valid <= 1'b0;
      if (lookup_queue.size() != 0 && lookup_queue[0].due <= cycle) begin
        void'(lookup_queue.pop_front());
        keys_out_result_valid <= 1'b1;
        keys_out_result <= result_queue.pop_front();
      end
      keys_out_lookup_ready <= random_below(100) >= lookup_stall_percent;
    end
  end

  // Drive RX beats with random gaps
  always @(posedge clk) begin
    bit holding;
    if (!rst_n) begin
      rxp_seal_valid <= 1'b0;
    end else begin
      holding = rxp_seal_valid && !seal_rxp_ready;
      if (rxp_seal_valid && seal_rxp_ready) begin
        rx_last_cycle = cycle;
        if (rxp_seal_beat.sop) begin
          rx_sops++;
          last_rx_sop_cycle = cycle;
          if (rx_first_sop_cycle < 0) rx_first_sop_cycle = cycle;
        end
      end
      if (!holding) begin
        if (rx_queue.size() != 0 && random_below(100) >= rx_gap_percent) begin
          rx_item_t item;
          item = rx_queue.pop_front();
          rxp_seal_valid <= 1'b1;
          rxp_seal_beat  <= item.beat;
          rxp_seal_desc  <= item.desc;
        end else begin
          rxp_seal_valid <= 1'b0;
          rxp_seal_beat  <= '0;
        end
      end
    end
  end

  // Backpressure on TX
  always @(posedge clk) begin
    if (!rst_n) begin
      txo_seal_ready <= 1'b0;
    end else begin
      txo_seal_ready <= random_below(100) >= tx_stall_percent;
    end
  end

  // Count events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < NUM_EVENTS; index++) begin
        if (seal_svc_events[index]) seen_events[index]++;
      end
      if (out_svc_sec_events.no_key_drop) seen_sec[0]++;
      if (out_svc_sec_events.exhausted_drop) seen_sec[1]++;
      if (out_svc_sec_events.quarantined_drop) seen_sec[2]++;
      if (out_ctx_event.valid) begin
        seen_ctx_events++;
        if (out_ctx_event.kind != CTX_EVENT_DROP) begin
          $display("tb_gva_seal_outbound: ERROR cycle %0d: context event kind %0d", cycle,
                   out_ctx_event.kind);
          errors++;
        end
      end
      if (seal_svc_error.valid) seen_errors++;
    end
  end

  // Check the logged header of each drop against the header that entered with the TLP
  logic [DATA_W-1:0] sent_header[int];
  logic [DATA_W-1:0] tx_header;
  logic [DATA_W-1:0] drop_header;
  bit drop_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_seen = 1'b0;
    end else begin
      if (seal_svc_error.valid) begin
        if (!drop_seen) begin
          fail("error log without a marker or nullified beat in the cycle before");
        end else if (seal_svc_error.header != drop_header) begin
          fail($sformatf("error log header %h, expected %h", seal_svc_error.header, drop_header));
        end else begin
          checks++;
        end
      end
      if (rxp_seal_valid && seal_rxp_ready && rxp_seal_beat.sop) begin
        sent_header[int'(rxp_seal_desc.pnum)] = rxp_seal_beat.data;
      end
      drop_seen = 1'b0;
      if (seal_txo_valid && txo_seal_ready) begin
        if (seal_txo_beat.sop) tx_header = seal_txo_beat.data;
        if (seal_txo_desc.marker && sent_header.exists(int'(seal_txo_desc.pnum))) begin
          drop_seen   = 1'b1;
          drop_header = sent_header[int'(seal_txo_desc.pnum)];
        end else if (seal_txo_beat.nullify) begin
          drop_seen   = 1'b1;
          drop_header = tx_header;
        end
      end
    end
  end

  // Compare descriptors
  function automatic bit desc_matches(gva_desc_t seen, gva_desc_t expected, bit full);
    if (full) return seen == expected;
    return seen.hdr.address == expected.hdr.address &&
        seen.hdr.length_dw == expected.hdr.length_dw &&
        seen.hdr.first_be == expected.hdr.first_be && seen.hdr.last_be == expected.hdr.last_be &&
        seen.hdr.tc == expected.hdr.tc && seen.hdr.attr == expected.hdr.attr &&
        seen.hdr.poisoned == expected.hdr.poisoned && seen.hdr.kind == expected.hdr.kind &&
        seen.pnum == expected.pnum && seen.last == expected.last && seen.marker == expected.marker &&
        seen.internal == expected.internal && seen.hdr.tag == expected.hdr.tag;
  endfunction

  function automatic void fail(string message);
    $display("tb_gva_seal_outbound: ERROR cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Match an observed TLP against the exact beats at the head of the expected beats
  function automatic bit beats_match(int count, bit pop);
    bit ok = 1'b1;
    if (expect_beats.size() < count || observed_count != count) return 1'b0;
    for (int index = 0; index < count; index++) begin
      expect_beat_t expected = expect_beats[index];
      if (observed[index].sop != expected.beat.sop || observed[index].eop != expected.beat.eop ||
          observed[index].nullify != expected.beat.nullify)
        ok = 1'b0;
      if (expected.check_data && observed[index].data != expected.beat.data) ok = 1'b0;
    end
    if (ok && pop) begin
      for (int index = 0; index < count; index++) void'(expect_beats.pop_front());
    end
    return ok;
  endfunction

  function automatic void drop_beats(int count);
    for (int index = 0; index < count; index++) void'(expect_beats.pop_front());
  endfunction

  function automatic bit is_marker(pnum_t pnum);
    return observed_count == 1 && observed_desc.marker && observed_desc.last &&
        observed_desc.pnum == pnum && observed[0].sop && observed[0].eop;
  endfunction

  // Check one observed TLP
  function automatic void check_tlp();
    expect_tlp_t expected;
    checks++;
    if (zeroize_follow != 0) begin
      // After a zeroized data TLP with last clear, take its metadata or a marker
      if (is_marker(zeroize_pnum)) begin
        expect_events[EVENT_ZEROIZE_DISCARD] += 0;
        if (zeroize_meta > 0) drop_beats(zeroize_meta);
      end else if (zeroize_meta > 0 && observed_desc.pnum == zeroize_pnum && observed_desc.last &&
                   beats_match(
              zeroize_meta, 1'b1
          )) begin
      end else begin
        fail($sformatf("pnum %0d: neither metadata nor marker after last-clear TLP", zeroize_pnum));
        if (zeroize_meta > 0) drop_beats(zeroize_meta);
      end
      zeroize_follow = 0;
      return;
    end
    if (expect_queue.size() == 0) begin
      fail($sformatf("unexpected TLP pnum %0d marker %0d", observed_desc.pnum, observed_desc.marker
           ));
      return;
    end
    expected = expect_queue.pop_front();
    case (expected.kind)
      ExpectExact: begin
        if (!desc_matches(observed_desc, expected.desc, expected.full_desc)) begin
          fail($sformatf(
               "pnum %0d: descriptor differs (address %h/%h length %0d/%0d last %0d/%0d marker %0d)",
               expected.desc.pnum,
               observed_desc.hdr.address,
               expected.desc.hdr.address,
               observed_desc.hdr.length_dw,
               expected.desc.hdr.length_dw,
               observed_desc.last,
               expected.desc.last,
               observed_desc.marker
               ));
        end
        if (!beats_match(expected.beats, 1'b1)) begin
          fail($sformatf(
               "pnum %0d: %0d beats seen, %0d expected, or data differs",
               expected.desc.pnum,
               observed_count,
               expected.beats
               ));
          for (int index = 0; index < observed_count && index < expected.beats; index++) begin
            if (expect_beats[index].check_data && observed[index].data != expect_beats[index].beat.data)
              $display(
                  "  beat %0d seen %h expected %h",
                  index,
                  observed[index].data,
                  expect_beats[index].beat.data
              );
          end
          drop_beats(expected.beats);
        end
      end
      ExpectMarker: begin
        if (!is_marker(expected.desc.pnum)) begin
          fail($sformatf(
               "pnum %0d: expected a marker, saw %0d beats marker %0d pnum %0d",
               expected.desc.pnum,
               observed_count,
               observed_desc.marker,
               observed_desc.pnum
               ));
        end
      end
      ExpectMalformed: begin
        // A payload that disagrees with its length ends nullified
        if (!desc_matches(
                observed_desc, expected.desc, 1'b1
            ) || observed_count != expected.beats || !observed[observed_count-1].nullify) begin
          fail($sformatf(
               "pnum %0d: malformed sealed TLP not ended with nullify (%0d beats)",
               expected.desc.pnum,
               observed_count
               ));
        end
        if (!observed_desc.last) begin
          zeroize_follow = 1;
          zeroize_pnum   = expected.desc.pnum;
          zeroize_meta   = 0;
        end
      end
      default: begin
        // A zeroized TLP is discarded, nullified or sent whole
        if (is_marker(expected.desc.pnum)) begin
          drop_beats(expected.beats + expected.meta_beats);
          if (!expected.desc.internal) begin
            expect_any_drop++;
            expect_ctx_events++;
          end
        end else if (observed_desc.pnum == expected.desc.pnum && observed_count != 0 &&
                     observed[observed_count-1].nullify) begin
          drop_beats(expected.beats);
          if (!expected.desc.internal) begin
            expect_any_drop++;
            expect_ctx_events++;
          end
          if (!observed_desc.last) begin
            zeroize_follow = 1;
            zeroize_pnum   = expected.desc.pnum;
            zeroize_meta   = 0;
            drop_beats(expected.meta_beats);
          end
        end else if (desc_matches(
                observed_desc, expected.desc, 1'b1
            ) && beats_match(
                expected.beats, 1'b1
            )) begin
          if (expected.meta_beats > 0) begin
            zeroize_follow = 1;
            zeroize_pnum   = expected.desc.pnum;
            zeroize_meta   = expected.meta_beats;
          end
        end else begin
          fail($sformatf(
               "pnum %0d: zeroized TLP neither discarded, nullified nor intact", expected.desc.pnum
               ));
          drop_beats(expected.beats + expected.meta_beats);
        end
      end
    endcase
  endfunction

  // Collect TX TLPs
  always @(posedge clk) begin
    if (rst_n && seal_txo_valid && txo_seal_ready) begin
      tx_beats++;
      tx_last_cycle = cycle;
      if (tx_first_cycle < 0) tx_first_cycle = cycle;
      if (seal_txo_beat.sop) begin
        observed_count = 0;
        observed_desc = seal_txo_desc;
        last_tx_sop_cycle = cycle;
      end
      if (observed_count < MaxTlpBeats) begin
        observed[observed_count] = seal_txo_beat;
        observed_count++;
      end
      if (seal_txo_beat.eop) begin
        watchdog = 0;
        check_tlp();
      end
    end
  end

  // Build TLPs
  function automatic gva_desc_t plain_desc(int length_dw, logic [63:0] address);
    gva_desc_t desc;
    desc = '0;
    desc.hdr.kind = KIND_MWR;
    desc.hdr.tc = 3'(random_below(8));
    desc.hdr.attr = 3'(random_below(8));
    desc.hdr.length_dw = LENGTH_W'(length_dw);
    desc.hdr.requester_id = 16'(random_next());
    desc.hdr.first_be = 4'hF;
    desc.hdr.last_be = (length_dw == 1) ? 4'h0 : 4'hF;
    desc.hdr.address = address[63:2];
    desc.bar = 3'd1;
    desc.window = WIN_DIRECT0;
    desc.verdict = VERDICT_FORWARD;
    desc.pnum = pnum_next;
    desc.last = 1'b1;
    pnum_next++;
    return desc;
  endfunction

  function automatic void push_exact(gva_desc_t desc, bit full, int beats);
    expect_queue.push_back('{kind: ExpectExact, desc: desc, full_desc: full, beats: beats,
                           meta_beats: 0});
  endfunction

  function automatic void push_beat(gva_beat_t beat, bit check_data);
    expect_beats.push_back('{beat: beat, check_data: check_data});
  endfunction

  // A plain write of random size, or a marker
  function automatic void send_plain(int length_dw, bit aligned);
    gva_desc_t desc;
    gva_beat_t beat;
    logic [63:0] address;
    int lane;
    int beats;
    address = random_word();
    address[11:0] = 12'h000;
    if (!aligned) address[11:2] = 10'(random_below(4));
    desc  = plain_desc(length_dw, address);
    lane  = int'(address[3:2]);
    beats = 1 + (lane + length_dw + 3) / 4;
    beat  = '{data: random_word(), sop: 1'b1, eop: 1'b0, nullify: 1'b0};
    rx_queue.push_back('{beat: beat, desc: desc});
    push_beat(beat, 1'b1);
    for (int index = 1; index < beats; index++) begin
      beat = '{data: random_word(), sop: 1'b0, eop: index == beats - 1, nullify: 1'b0};
      rx_queue.push_back('{beat: beat, desc: '0});
      push_beat(beat, 1'b1);
    end
    push_exact(desc, 1'b1, beats);
  endfunction

  function automatic void send_marker();
    gva_desc_t desc;
    gva_beat_t beat;
    desc = '0;
    desc.pnum = pnum_next;
    desc.last = 1'b1;
    desc.marker = 1'b1;
    pnum_next++;
    beat = '{data: '0, sop: 1'b1, eop: 1'b1, nullify: 1'b0};
    rx_queue.push_back('{beat: beat, desc: desc});
    push_beat(beat, 1'b1);
    push_exact(desc, 1'b1, 1);
  endfunction

  // Address of a record's piece
  function automatic logic [63:0] piece_address(int vector, int first_chunk);
    return 64'h0000_0012_0000_0000 | (64'(vector_record[vector][15:0]) << $clog2(RECORD_BYTES)) |
        64'(first_chunk * 64);
  endfunction

  function automatic logic [63:0] metadata_address(logic [63:0] record_index);
    logic [63:0] mask;
    mask = ~(64'hFFFF_FFFF_FFFF_FFFF << metadata_size_log2);
    return (metadata_base & ~mask) | ((record_index << 5) & mask);
  endfunction

  // A sealed piece, with its expected result from the reference record table
  typedef struct packed {
    int vector;
    int first_chunk;
    int chunks;
    bit poisoned;
    int rule;
    int alloc;
    bit zeroize;
  } piece_t;

  function automatic void send_piece(piece_t piece);
    gva_desc_t desc;
    gva_desc_t expected;
    gva_beat_t beat;
    int vector;
    int context_id;
    int beats;
    int end_chunk;
    bit rule_break;
    bit sealed;
    bit final_piece;
    logic [63:0] address;
    int record_vector;
    vector = piece.vector;
    context_id = int'(vector_context[vector]);
    address = piece_address(vector, piece.first_chunk);
    desc = plain_desc(piece.chunks * 16, address);
    desc.bar = 3'd4;
    desc.window = WIN_LUT;
    desc.verdict = VERDICT_SEALED;
    desc.sealed = 1'b1;
    desc.context_id = context_t'(context_id);
    desc.record_index = vector_record[vector][31:0];
    desc.hdr.poisoned = piece.poisoned;
    end_chunk = piece.first_chunk + piece.chunks;
    beats = 1 + piece.chunks * 4;

    // Break a shape rule
    case (piece.rule)
      1: desc.hdr.address[4] = 1'b1;
      2: begin
        desc.hdr.length_dw = LENGTH_W'(piece.chunks * 16 - 4);
        beats = beats - 1;
      end
      3: desc.hdr.first_be = 4'h7;
      4: desc.hdr.last_be = 4'h3;
      5: beats = beats - 1 - random_below(piece.chunks * 4 - 1);
      6: beats = beats + 1;
      7: beats = 1;
      default: ;
    endcase
    rule_break = (piece.rule != 0 && piece.rule < 5) || end_chunk > Chunks;

    // Decide as the precedence table says
    sealed = 1'b0;
    final_piece = end_chunk == Chunks;
    record_vector = vector;
    if (piece.zeroize) begin
      sealed = 1'b1;
      if (piece.first_chunk == 0) begin
        plan_queue[context_id].push_back('{status: AllocOk, vector: vector});
        note_vector(context_id, vector);
      end
    end else if (piece.poisoned) begin
      expect_events[EVENT_POISON_DROP]++;
      model_open[context_id] = 1'b0;
    end else if (rule_break) begin
      expect_events[EVENT_SEALED_DROP]++;
    end else if (model_quarantined[context_id]) begin
      expect_events[EVENT_SEALED_DROP]++;
      expect_sec[2]++;
      model_open[context_id] = 1'b0;
    end else if (piece.first_chunk == 0) begin
      model_open[context_id] = 1'b0;
      plan_queue[context_id].push_back('{status: piece.alloc, vector: vector});
      note_vector(context_id, vector);
      if (piece.alloc == AllocNoKey) begin
        expect_events[EVENT_SEALED_DROP]++;
        expect_sec[0]++;
      end else if (piece.alloc == AllocExhausted) begin
        expect_events[EVENT_SEALED_DROP]++;
        expect_sec[1]++;
      end else begin
        sealed = 1'b1;
        model_open[context_id] = !final_piece;
      if (final_piece) last_sealed[context_id] = vector;
        model_record[context_id] = desc.record_index;
        model_next[context_id] = end_chunk;
        model_vector[context_id] = vector;
      end
    end else if (model_open[context_id] && model_record[context_id] == desc.record_index &&
                 model_next[context_id] == piece.first_chunk) begin
      sealed = 1'b1;
      record_vector = model_vector[context_id];
      model_next[context_id] = end_chunk;
      if (final_piece) begin
        model_open[context_id] = 1'b0;
        last_sealed[context_id] = record_vector;
      end
    end else begin
      expect_events[EVENT_SEALED_DROP]++;
    end
    if (!sealed) expect_ctx_events++;

    // Send the beats
    beat = '{
        data: random_word(),
        sop: 1'b1,
        eop: beats == 1,
        nullify: piece.rule >= 5 && beats == 1
    };
    rx_queue.push_back('{beat: beat, desc: desc});
    if (sealed) push_beat(beat, 1'b1);
    for (int index = 1; index < beats; index++) begin
      int block;
      block = piece.first_chunk * 4 + index - 1;
      beat = '{
          data: block_to_beat(vector_plain[vector][block%16]),
          sop: 1'b0,
          eop: index == beats - 1,
          nullify: piece.rule >= 5 && index == beats - 1
      };
      rx_queue.push_back('{beat: beat, desc: '0});
      if (sealed && piece.rule < 5) begin
        beat.data = block_to_beat(vector_cipher[record_vector][block%16]);
        push_beat(beat, 1'b1);
      end
    end

    // Expect ciphertext and metadata, or a marker
    if (!sealed) begin
      expect_queue.push_back('{kind: ExpectMarker, desc: desc, full_desc: 1'b0, beats: 0,
                             meta_beats: 0});
      return;
    end
    expected = desc;
    expected.last = !final_piece;
    if (piece.rule >= 5) begin
      void'(expect_beats.pop_back());
      expect_queue.push_back('{kind: ExpectMalformed, desc: expected, full_desc: 1'b1,
                             beats: beats, meta_beats: 0});
      return;
    end
    if (final_piece) begin
      gva_desc_t meta;
      meta = desc;
      meta.hdr.kind = KIND_MWR;
      meta.hdr.length_dw = 10'd8;
      meta.hdr.first_be = 4'hF;
      meta.hdr.last_be = 4'hF;
      meta.hdr.poisoned = 1'b0;
      address = metadata_address(64'(desc.record_index));
      meta.hdr.address = address[63:2];
      meta.last = 1'b1;
      meta.marker = 1'b0;
      if (piece.zeroize) begin
        expect_queue.push_back('{kind: ExpectZeroize, desc: expected, full_desc: 1'b1,
                               beats: beats, meta_beats: 3});
      end else begin
        push_exact(expected, 1'b1, beats);
        push_exact(meta, 1'b0, 3);
      end
      push_beat('{data: '0, sop: 1'b1, eop: 1'b0, nullify: 1'b0}, 1'b0);
      push_beat(
          '{
              data: {32'h0, vector_epoch[record_vector], vector_counter[record_vector]},
              sop: 1'b0,
              eop: 1'b0,
              nullify: 1'b0
          },
          1'b1);
      push_beat(
          '{
              data: block_to_beat(vector_tag[record_vector]),
              sop: 1'b0,
              eop: 1'b1,
              nullify: 1'b0
          },
          1'b1);
    end else if (piece.zeroize) begin
      expect_queue.push_back('{kind: ExpectZeroize, desc: expected, full_desc: 1'b1,
                             beats: beats, meta_beats: 0});
    end else begin
      push_exact(expected, 1'b1, beats);
    end
  endfunction

  // A whole record in one to four pieces, at most one per chunk
  function automatic void send_record(int vector, int pieces);
    int cuts  [5];
    int count;
    if (pieces > Chunks) pieces = Chunks;
    count   = 0;
    cuts[0] = 0;
    for (int chunk = 1; chunk < Chunks; chunk++) begin
      if (count < pieces - 1 && (random_below(
              Chunks - chunk
          ) < pieces - 1 - count || Chunks - chunk == pieces - 1 - count)) begin
        count++;
        cuts[count] = chunk;
      end
    end
    count++;
    cuts[count] = Chunks;
    for (int piece = 0; piece < count; piece++) begin
      send_piece('{vector: vector, first_chunk: cuts[piece], chunks: cuts[piece+1] - cuts[piece],
                 poisoned: 1'b0, rule: 0, alloc: AllocOk, zeroize: 1'b0});
    end
  endfunction

  // An engine spill record, one whole-record TLP. The reference table of the context's open
  // record is left alone, because the stage must leave it alone.
  function automatic void send_engine_record(int vector, int tag, int cause);
    gva_desc_t desc;
    gva_desc_t expected;
    gva_desc_t meta;
    gva_beat_t beat;
    int context_id;
    int beats;
    bit sealed;
    copy_outcome_e outcome;
    logic [63:0] address;
    context_id = int'(vector_context[vector]);
    address = piece_address(vector, 0);
    desc = plain_desc(Chunks * 16, address);
    desc.bar = 3'd4;
    desc.window = WIN_LUT;
    desc.verdict = VERDICT_SEALED;
    desc.sealed = 1'b1;
    desc.context_id = context_t'(context_id);
    desc.record_index = vector_record[vector][31:0];
    desc.internal = 1'b1;
    desc.hdr.tag = 8'(tag);
    desc.hdr.requester_id = '0;
    beats = 1 + Chunks * 4;

    // Decide in the stage's order: poison, shape, quarantine, key
    sealed = 1'b0;
    outcome = OUTCOME_REFUSED;
    if (cause == EnginePoisoned) begin
      desc.hdr.poisoned = 1'b1;
    end else if (cause == EnginePartial) begin
      if (Chunks > 1) begin
        desc.hdr.length_dw = 10'd16;
        beats = 5;
      end else begin
        desc.hdr.address[4] = 1'b1;
      end
    end else if (model_quarantined[context_id]) begin
      outcome = OUTCOME_QUARANTINE;
    end else if (cause == EngineNoKey) begin
      plan_queue[context_id].push_back('{status: AllocNoKey, vector: vector});
      outcome = OUTCOME_NO_KEY;
    end else if (cause == EngineExhausted) begin
      plan_queue[context_id].push_back('{status: AllocExhausted, vector: vector});
      outcome = OUTCOME_EXHAUSTED;
    end else begin
      plan_queue[context_id].push_back('{status: AllocOk, vector: vector});
      note_vector(context_id, vector);
      outcome = OUTCOME_SEALED;
      sealed = 1'b1;
      last_sealed[context_id] = vector;
    end
    outcome_queue.push_back('{tag: 8'(tag), outcome: outcome, either: cause == EngineZeroize});

    // Send the beats
    beat = '{data: random_word(), sop: 1'b1, eop: 1'b0, nullify: 1'b0};
    rx_queue.push_back('{beat: beat, desc: desc});
    if (sealed) push_beat(beat, 1'b1);
    for (int index = 1; index < beats; index++) begin
      beat = '{
          data: block_to_beat(vector_plain[vector][(index-1)%16]),
          sop: 1'b0,
          eop: index == beats - 1,
          nullify: 1'b0
      };
      rx_queue.push_back('{beat: beat, desc: '0});
      if (sealed) begin
        beat.data = block_to_beat(vector_cipher[vector][(index-1)%16]);
        push_beat(beat, 1'b1);
      end
    end
    if (!sealed) begin
      expect_queue.push_back('{kind: ExpectMarker, desc: desc, full_desc: 1'b0, beats: 0,
                             meta_beats: 0});
      return;
    end

    // Ciphertext, then the metadata write with the engine's tag and the last flag
    expected = desc;
    expected.last = 1'b0;
    meta = desc;
    meta.hdr.kind = KIND_MWR;
    meta.hdr.length_dw = 10'd8;
    meta.hdr.first_be = 4'hF;
    meta.hdr.last_be = 4'hF;
    meta.hdr.poisoned = 1'b0;
    address = metadata_address(64'(desc.record_index));
    meta.hdr.address = address[63:2];
    meta.last = 1'b1;
    if (cause == EngineZeroize) begin
      expect_queue.push_back('{kind: ExpectZeroize, desc: expected, full_desc: 1'b1,
                             beats: beats, meta_beats: 3});
    end else begin
      push_exact(expected, 1'b1, beats);
      push_exact(meta, 1'b0, 3);
    end
    push_beat('{data: '0, sop: 1'b1, eop: 1'b0, nullify: 1'b0}, 1'b0);
    push_beat('{data: {32'h0, vector_epoch[vector], vector_counter[vector]}, sop: 1'b0, eop: 1'b0,
              nullify: 1'b0}, 1'b1);
    push_beat('{data: block_to_beat(vector_tag[vector]), sop: 1'b0, eop: 1'b1, nullify: 1'b0},
              1'b1);
  endfunction

  // Check each engine outcome against the records sent
  always @(posedge clk) begin
    if (rst_n && seal_copy_outcome_valid) begin
      outcome_expect_t expected;
      if (outcome_queue.size() == 0) begin
        fail($sformatf("engine outcome %0d for tag %0d without an engine record",
                       seal_copy_outcome, seal_copy_outcome_tag));
      end else begin
        expected = outcome_queue.pop_front();
        if (seal_copy_outcome_tag != expected.tag) begin
          fail($sformatf("engine outcome for tag %0d, expected tag %0d", seal_copy_outcome_tag,
                         expected.tag));
        end else if (expected.either ? !(seal_copy_outcome inside {OUTCOME_SEALED,
                                                                   OUTCOME_DISCARDED}) :
                     (seal_copy_outcome != expected.outcome)) begin
          fail($sformatf("engine tag %0d: outcome %0d, expected %0d", expected.tag,
                         seal_copy_outcome, expected.outcome));
        end else begin
          checks++;
        end
      end
    end
  end

  // Wait until everything sent has left
  task automatic drain(int limit);
    int waited;
    waited = 0;
    while ((rx_queue.size() != 0 || expect_queue.size() != 0 || rxp_seal_valid ||
            zeroize_follow != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (40) @(posedge clk);
    if (outcome_queue.size() != 0) begin
      fail($sformatf("%0d engine outcomes never reported", outcome_queue.size()));
      outcome_queue.delete();
    end
    if (expect_queue.size() != 0) begin
      fail($sformatf("%0d TLPs never left", expect_queue.size()));
      expect_queue.delete();
      expect_beats.delete();
    end
  endtask

  // Compare event counts and close a test
  function automatic void check_events();
    int events_of_interest[4] = '{
        EVENT_SEALED_DROP,
        EVENT_POISON_DROP,
        EVENT_ZEROIZE_DISCARD,
        EVENT_UNSUPPORTED_POSTED
    };
    if (relaxed_events) begin
      int seen_drops;
      int expected_drops;
      seen_drops = seen_events[EVENT_SEALED_DROP] + seen_events[EVENT_ZEROIZE_DISCARD];
      expected_drops = expect_events[EVENT_SEALED_DROP] + expect_events[EVENT_ZEROIZE_DISCARD] +
          expect_any_drop;
      if (seen_drops != expected_drops) begin
        fail($sformatf(
             "%0d sealed and zeroize drops counted, expected %0d", seen_drops, expected_drops));
      end
      if (seen_events[EVENT_ZEROIZE_DISCARD] == 0) fail("no zeroize discard counted");
      if (seen_ctx_events != expect_ctx_events) begin
        fail($sformatf("%0d context drop events, expected %0d", seen_ctx_events, expect_ctx_events
             ));
      end
      return;
    end
    foreach (events_of_interest[index]) begin
      int event_id = events_of_interest[index];
      if (seen_events[event_id] != expect_events[event_id]) begin
        fail($sformatf(
             "event %0d counted %0d times, expected %0d",
             event_id,
             seen_events[event_id],
             expect_events[event_id]
             ));
      end
    end
    for (int index = 0; index < 3; index++) begin
      if (seen_sec[index] != expect_sec[index]) begin
        fail($sformatf(
             "sealed-path event %0d seen %0d times, expected %0d",
             index,
             seen_sec[index],
             expect_sec[index]
             ));
      end
    end
    if (seen_ctx_events != expect_ctx_events) begin
      fail($sformatf("%0d context drop events, expected %0d", seen_ctx_events, expect_ctx_events));
    end
    if (seen_errors != expect_ctx_events) begin
      fail($sformatf("%0d error logs, expected %0d", seen_errors, expect_ctx_events));
    end
  endfunction

  function automatic void check_records_done();
    for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      if (records_done[context_id] != allocations_ok[context_id]) begin
        fail($sformatf(
             "context %0d: %0d records done, %0d allocated",
             context_id,
             records_done[context_id],
             allocations_ok[context_id]
             ));
      end
    end
  endfunction

  task automatic clear_counts();
    for (int index = 0; index < NUM_EVENTS; index++) begin
      seen_events[index]   = 0;
      expect_events[index] = 0;
    end
    for (int index = 0; index < 3; index++) begin
      seen_sec[index]   = 0;
      expect_sec[index] = 0;
    end
    seen_ctx_events = 0;
    expect_ctx_events = 0;
    seen_errors = 0;
    expect_any_drop = 0;
    relaxed_events = 1'b0;
    for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      allocations_ok[context_id] = 0;
      records_done[context_id] = 0;
      model_open[context_id] = 1'b0;
      plan_queue[context_id].delete();
    end
  endtask

  task automatic finish_test(string name);
    check_events();
    if (errors == 0) begin
      tests_passed++;
      $display("tb_gva_seal_outbound: test %s passed (%0d TLPs checked)", name, checks);
    end else begin
      tests_failed++;
      $display("tb_gva_seal_outbound: test %s FAILED with %0d errors", name, errors);
    end
    errors = 0;
  endtask

  // Reset between tests so record tables start empty
  task automatic reset_dut(bit load = 1'b0);
    @(negedge clk);
    rst_n = 1'b0;
    engine_load = 1'b0;
    repeat (3) @(negedge clk);
    engine_load = load;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    clear_counts();
    rx_first_sop_cycle = -1;
    tx_first_cycle = -1;
    tx_beats = 0;
    rx_sops = 0;
    for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      zeroized[context_id] = 1'b0;
      model_quarantined[context_id] = 1'b0;
    end
    ctx_quarantined = '0;
    pnum_next = pnum_t'(random_next());
    outcome_queue.delete();
    foreach (slot_pin[index]) slot_pin[index] = -1;
    foreach (last_sealed[index]) last_sealed[index] = -1;
  endtask

  // Pick a usable vector whose context has no open record in the model
  // Keep the counters of a context's last records apart, as the key store would
  int recent_vectors[NUM_CONTEXTS][$];

  function automatic bit vector_recent(int vector);
    foreach (recent_vectors[vector_context[vector]][index]) begin
      if (vector_counter[recent_vectors[vector_context[vector]][index]] == vector_counter[vector])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void note_vector(int context_id, int vector);
    recent_vectors[context_id].push_back(vector);
    if (recent_vectors[context_id].size() > 3) void'(recent_vectors[context_id].pop_front());
  endfunction

  function automatic int pick_vector(bit avoid_open, int last_vector[NUM_CONTEXTS]);
    int vector;
    for (int attempt = 0; attempt < 1000; attempt++) begin
      vector = random_below(VectorCount);
      if (!vector_usable[vector]) continue;
      if (avoid_open && model_open[vector_context[vector]]) continue;
      if (last_vector[vector_context[vector]] == vector) continue;
      if (attempt < 500 && vector_recent(vector)) continue;
      return vector;
    end
    return 0;
  endfunction

  // Tests
  task automatic test_plain();
    longint latency;
    int tlps;
    reset_dut();
    rx_gap_percent   = 0;
    tx_stall_percent = 0;

    // Latency of one write through an idle stage
    repeat (5) @(posedge clk);
    send_plain(64, 1'b1);
    wait (tx_first_cycle >= 0);
    latency = tx_first_cycle - rx_first_sop_cycle;
    $display("tb_gva_seal_outbound: plain write, first beat in to first beat out: %0d cycles",
             latency);
    if (latency != 2) fail($sformatf("plain latency %0d, expected 2", latency));
    drain(2000);

    // Back-to-back 256-byte writes leave without idle beats
    tx_first_cycle = -1;
    tx_beats = 0;
    for (int index = 0; index < 32; index++) send_plain(64, 1'b1);
    drain(4000);
    $display("tb_gva_seal_outbound: 32 back-to-back 256-byte writes: %0d beats in %0d cycles",
             tx_beats, tx_last_cycle - tx_first_cycle + 1);
    if (tx_last_cycle - tx_first_cycle + 1 != tx_beats) fail("idle beats between plain writes");

    // Random writes and markers with gaps and backpressure
    rx_gap_percent   = 30;
    tx_stall_percent = 30;
    for (int index = 0; index < 300; index++) begin
      if (random_below(4) == 0) send_marker();
      else send_plain(1 + random_below(128), random_below(2) == 0);
    end
    drain(20000);
    finish_test("plain");
  endtask

  task automatic test_records(string name, int count, int max_pieces, int plain_percent, int gap,
                              int stall);
    int last_vector[NUM_CONTEXTS];
    reset_dut();
    rx_gap_percent   = gap;
    tx_stall_percent = stall;
    foreach (last_vector[index]) last_vector[index] = -1;
    for (int index = 0; index < count; index++) begin
      int vector;
      vector = pick_vector(1'b0, last_vector);
      last_vector[vector_context[vector]] = vector;
      send_record(vector, 1 + random_below(max_pieces));
      if (random_below(100) < plain_percent) send_plain(1 + random_below(64), 1'b0);
      if (random_below(100) < plain_percent) send_marker();
    end
    drain(200000);
    check_records_done();
    finish_test(name);
  endtask

  // Pieces of several records interleaved TLP by TLP
  task automatic test_interleave(int count);
    int last_vector[NUM_CONTEXTS];
    int active_vector[4];
    int active_next[4];
    int active_cuts[4][5];
    int active_pieces[4];
    int active_piece[4];
    int started;
    reset_dut();
    rx_gap_percent   = 20;
    tx_stall_percent = 20;
    foreach (last_vector[index]) last_vector[index] = -1;
    foreach (active_vector[index]) active_vector[index] = -1;
    started = 0;
    while (started < count || active_vector[0] >= 0 || active_vector[1] >= 0 ||
           active_vector[2] >= 0 || active_vector[3] >= 0) begin
      int lane;
      lane = random_below(4);
      if (active_vector[lane] < 0) begin
        int vector;
        int pieces;
        if (started >= count) continue;
        vector = pick_vector(1'b1, last_vector);
        if (model_open[vector_context[vector]]) continue;
        foreach (active_vector[other]) begin
          if (active_vector[other] >= 0 &&
              vector_context[active_vector[other]] == vector_context[vector])
            vector = -1;
        end
        if (vector < 0) continue;
        last_vector[vector_context[vector]] = vector;
        pieces = 1 + random_below(Chunks);
        active_cuts[lane][0] = 0;
        active_pieces[lane] = 0;
        for (int chunk = 1; chunk < Chunks; chunk++) begin
          if (active_pieces[lane] < pieces - 1 && random_below(2) == 0) begin
            active_pieces[lane]++;
            active_cuts[lane][active_pieces[lane]] = chunk;
          end
        end
        active_pieces[lane]++;
        active_cuts[lane][active_pieces[lane]] = Chunks;
        active_piece[lane] = 0;
        active_vector[lane] = vector;
        started++;
      end
      send_piece(
          '{vector: active_vector[lane], first_chunk: active_cuts[lane][active_piece[lane]],
          chunks: active_cuts[lane][active_piece[lane]+1] - active_cuts[lane][active_piece[lane]],
          poisoned: 1'b0, rule: 0, alloc: AllocOk, zeroize: 1'b0});
      active_piece[lane]++;
      if (active_piece[lane] == active_pieces[lane]) active_vector[lane] = -1;
      if (random_below(10) == 0) send_plain(1 + random_below(32), 1'b0);
    end
    drain(200000);
    check_records_done();
    finish_test("interleave");
  endtask

  // One case per row of the precedence table
  task automatic test_drops();
    int vector_a;
    int vector_b;
    int context_a;
    int last_vector[NUM_CONTEXTS];
    reset_dut();
    rx_gap_percent   = 10;
    tx_stall_percent = 10;
    foreach (last_vector[index]) last_vector[index] = -1;
    vector_a  = pick_vector(1'b0, last_vector);
    context_a = int'(vector_context[vector_a]);
    vector_b  = -1;
    for (int vector = 0; vector < VectorCount; vector++) begin
      if (vector_usable[vector] && vector != vector_a && vector_context[vector] == context_a &&
          vector_record[vector] != vector_record[vector_a])
        vector_b = vector;
    end
    if (vector_b < 0) vector_b = vector_a;
    $display("tb_gva_seal_outbound: drops on context %0d with vectors %0d and %0d", context_a,
             vector_a, vector_b);

    if (Chunks == 4) begin
      // Row 1: poison abandons the open record, so its next piece falls to row 8
      send_piece('{vector: vector_a, first_chunk: 0, chunks: 1, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      send_piece('{vector: vector_a, first_chunk: 1, chunks: 1, poisoned: 1, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      send_piece('{vector: vector_a, first_chunk: 1, chunks: 3, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      drain(20000);

      // Row 2: each shape rule, with the open record kept open
      send_piece('{vector: vector_a, first_chunk: 0, chunks: 1, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      for (int rule = 1; rule <= 4; rule++) begin
        send_piece('{vector: vector_a, first_chunk: 1, chunks: 1, poisoned: 0, rule: rule,
                   alloc: AllocOk, zeroize: 0});
      end
      send_piece('{vector: vector_a, first_chunk: 3, chunks: 2, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});

      // Row 8 keeps the record open, and row 7 then completes it
      send_piece('{vector: vector_a, first_chunk: 2, chunks: 1, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      send_piece('{vector: vector_a, first_chunk: 1, chunks: 3, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      drain(20000);

      // Row 3: quarantine abandons the open record
      send_piece('{vector: vector_a, first_chunk: 0, chunks: 2, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      drain(20000);
      ctx_quarantined[context_a]   = 1'b1;
      model_quarantined[context_a] = 1'b1;
      send_piece('{vector: vector_a, first_chunk: 2, chunks: 2, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      send_piece('{vector: vector_a, first_chunk: 0, chunks: 4, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      drain(20000);
      ctx_quarantined[context_a]   = 1'b0;
      model_quarantined[context_a] = 1'b0;

      // Rows 4 and 5: no key and exhausted, each abandoning the open record
      send_piece('{vector: vector_a, first_chunk: 0, chunks: 1, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      send_piece('{vector: vector_a, first_chunk: 0, chunks: 4, poisoned: 0, rule: 0,
                 alloc: AllocNoKey, zeroize: 0});
      send_piece('{vector: vector_a, first_chunk: 1, chunks: 3, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      send_piece('{vector: vector_a, first_chunk: 0, chunks: 2, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      send_piece('{vector: vector_a, first_chunk: 0, chunks: 4, poisoned: 0, rule: 0,
                 alloc: AllocExhausted, zeroize: 0});
      send_piece('{vector: vector_a, first_chunk: 2, chunks: 2, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      drain(20000);

      // Row 6: a new record abandons the open one
      send_piece('{vector: vector_a, first_chunk: 0, chunks: 1, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      send_piece('{vector: vector_b, first_chunk: 0, chunks: 4, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      send_piece('{vector: vector_a, first_chunk: 1, chunks: 3, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      drain(20000);
    end else begin
      // Records of fewer than four chunks: every row that needs no open record, each piece a
      // whole record
      send_piece('{vector: vector_a, first_chunk: 0, chunks: Chunks, poisoned: 1, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      for (int rule = 1; rule <= 4; rule++) begin
        send_piece('{vector: vector_a, first_chunk: 0, chunks: Chunks, poisoned: 0, rule: rule,
                   alloc: AllocOk, zeroize: 0});
      end
      send_piece('{vector: vector_a, first_chunk: 0, chunks: Chunks + 1, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      drain(20000);
      ctx_quarantined[context_a]   = 1'b1;
      model_quarantined[context_a] = 1'b1;
      send_piece('{vector: vector_a, first_chunk: 0, chunks: Chunks, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      drain(20000);
      ctx_quarantined[context_a]   = 1'b0;
      model_quarantined[context_a] = 1'b0;
      send_piece('{vector: vector_a, first_chunk: 0, chunks: Chunks, poisoned: 0, rule: 0,
                 alloc: AllocNoKey, zeroize: 0});
      send_piece('{vector: vector_a, first_chunk: 0, chunks: Chunks, poisoned: 0, rule: 0,
                 alloc: AllocExhausted, zeroize: 0});
      send_piece('{vector: vector_b, first_chunk: 0, chunks: Chunks, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      drain(20000);
    end
    check_records_done();
    if (seal_svc_error.header == '0) fail("error log header is zero");
    finish_test("drops");
  endtask

  // Sealed TLPs whose payload disagrees with the length field, on a record's last piece
  task automatic test_malformed(int count);
    int last_vector[NUM_CONTEXTS];
    reset_dut();
    rx_gap_percent   = 20;
    tx_stall_percent = 20;
    foreach (last_vector[index]) last_vector[index] = -1;
    for (int index = 0; index < count; index++) begin
      int vector;
      int first_chunk;
      vector = pick_vector(1'b0, last_vector);
      last_vector[vector_context[vector]] = vector;
      first_chunk = random_below(Chunks);
      if (first_chunk != 0) begin
        send_piece('{vector: vector, first_chunk: 0, chunks: first_chunk, poisoned: 0, rule: 0,
                   alloc: AllocOk, zeroize: 0});
      end
      send_piece('{vector: vector, first_chunk: first_chunk, chunks: Chunks - first_chunk,
                 poisoned: 0, rule: (random_below(3) == 0) ? 0 : 5 + random_below(2),
                 alloc: AllocOk, zeroize: 0});
      if (random_below(4) == 0) send_plain(1 + random_below(64), 1'b0);
    end
    drain(100000);

    // A failed piece that leaves its record open abandons the record. Records of fewer than
    // three chunks have no such piece.
    for (int index = 0; index < ((Chunks >= 3) ? 8 : 0); index++) begin
      int vector;
      int first_chunk;
      vector = pick_vector(1'b0, last_vector);
      last_vector[vector_context[vector]] = vector;
      first_chunk = 1 + random_below(Chunks - 2);
      send_piece('{vector: vector, first_chunk: 0, chunks: first_chunk, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      send_piece('{vector: vector, first_chunk: first_chunk, chunks: 1, poisoned: 0,
                 rule: 5 + random_below(2), alloc: AllocOk, zeroize: 0});
      drain(10000);
      model_open[vector_context[vector]] = 1'b0;
    end
    check_records_done();
    finish_test("malformed");
  endtask

  // A failed piece followed at once by a new record of its context. The failure must close only
  // the failed record, also when the new record's first piece is handed over in the cycle before
  // the failure reaches the decision stage. A plain write of 0 to 31 data beats in front of the
  // new record and the key latency vary, so that the two meet at every offset.
  task automatic test_failed_then_next(int rounds);
    int last_vector[NUM_CONTEXTS];
    reset_dut();
    rx_gap_percent = 0;
    tx_stall_percent = 0;
    foreach (last_vector[index]) last_vector[index] = -1;
    for (int index = 0; index < ((Chunks >= 3) ? rounds : 0); index++) begin
      int vector_a;
      int vector_b;
      int context_a;
      vector_a  = pick_vector(1'b0, last_vector);
      context_a = int'(vector_context[vector_a]);
      vector_b  = -1;
      for (int vector = 0; vector < VectorCount; vector++) begin
        if (vector_usable[vector] && vector != vector_a && vector_context[vector] == context_a &&
            vector != last_vector[context_a] && vector_record[vector] != vector_record[vector_a] &&
            (vector_b < 0 || random_below(
                2
            ) == 0))
          vector_b = vector;
      end
      if (vector_b < 0) continue;
      last_vector[context_a] = vector_b;
      lookup_latency_max = 1 + (index / 32) * 3;
      send_piece('{vector: vector_a, first_chunk: 0, chunks: 1, poisoned: 0, rule: 0,
                 alloc: AllocOk, zeroize: 0});
      send_piece('{vector: vector_a, first_chunk: 1, chunks: 1, poisoned: 0, rule: 5,
                 alloc: AllocOk, zeroize: 0});
      if (index % 32 != 0) send_plain(4 * (index % 32), 1'b1);
      send_record(vector_b, 2);
      drain(20000);
    end
    lookup_latency_max = 4;
    check_records_done();
    finish_test("failed_then_next");
  endtask

  // A whole record followed at once by the next record of its context. The key store must see
  // the first record reported done before it takes the second one's allocation, or a pending
  // rollover would miss the record boundary.
  task automatic test_record_boundary(int rounds);
    int last_vector[NUM_CONTEXTS];
    reset_dut();
    rx_gap_percent = 0;
    tx_stall_percent = 0;
    lookup_stall_percent = 0;
    lookup_latency_max = 2;
    foreach (last_vector[index]) last_vector[index] = -1;
    for (int index = 0; index < rounds; index++) begin
      int vector_a;
      int vector_b;
      int context_a;
      vector_a  = pick_vector(1'b0, last_vector);
      context_a = int'(vector_context[vector_a]);
      vector_b  = -1;
      for (int vector = 0; vector < VectorCount; vector++) begin
        if (vector_usable[vector] && vector != vector_a && vector_context[vector] == context_a &&
            vector != last_vector[context_a] && vector_record[vector] != vector_record[vector_a] &&
            (vector_b < 0 || random_below(2) == 0))
          vector_b = vector;
      end
      if (vector_b < 0) continue;
      last_vector[context_a] = vector_b;
      send_record(vector_a, (index % 2 == 0) ? Chunks : 1 + random_below(Chunks));
      send_record(vector_b, 1 + random_below(Chunks));
      drain(20000);
    end
    lookup_stall_percent = 10;
    lookup_latency_max = 4;
    check_records_done();
    finish_test("record_boundary");
  endtask

  // A record start of the header beat alone, followed in the next cycle by a new record of its
  // context, whose number then comes from the start just written
  task automatic test_start_then_next(int rounds);
    int last_vector[NUM_CONTEXTS];
    reset_dut();
    rx_gap_percent   = 0;
    tx_stall_percent = 10;
    foreach (last_vector[index]) last_vector[index] = -1;
    for (int index = 0; index < ((Chunks >= 2) ? rounds : 0); index++) begin
      int vector_a;
      int vector_b;
      int context_a;
      vector_a  = pick_vector(1'b0, last_vector);
      context_a = int'(vector_context[vector_a]);
      vector_b  = -1;
      for (int vector = 0; vector < VectorCount; vector++) begin
        if (vector_usable[vector] && vector != vector_a && vector_context[vector] == context_a &&
            vector != last_vector[context_a] && vector_record[vector] != vector_record[vector_a] &&
            (vector_b < 0 || random_below(
                2
            ) == 0))
          vector_b = vector;
      end
      if (vector_b < 0) continue;
      last_vector[context_a] = vector_b;
      send_piece('{vector: vector_a, first_chunk: 0, chunks: 1, poisoned: 0, rule: 7,
                 alloc: AllocOk, zeroize: 0});
      send_record(vector_b, 2);
      drain(20000);
    end
    check_records_done();
    finish_test("start_then_next");
  endtask

  // Zeroize one context while its records stream out
  task automatic test_zeroize(int rounds);
    int vector_a;
    int vector_b;
    int last_vector[NUM_CONTEXTS];
    reset_dut();
    relaxed_events   = 1'b1;
    rx_gap_percent   = 0;
    tx_stall_percent = 20;
    foreach (last_vector[index]) last_vector[index] = -1;
    for (int round = 0; round < rounds; round++) begin
      int context_a;
      int context_b;
      int wait_cycles;
      int records_a[$];
      int records_b[$];
      vector_a  = pick_vector(1'b0, last_vector);
      context_a = int'(vector_context[vector_a]);
      do vector_b = pick_vector(1'b0, last_vector); while (vector_context[vector_b] == context_a);
      context_b = int'(vector_context[vector_b]);
      for (int vector = 0; vector < VectorCount; vector++) begin
        if (!vector_usable[vector]) continue;
        if (vector_context[vector] == context_a && records_a.size() < 3)
          records_a.push_back(vector);
        if (vector_context[vector] == context_b && records_b.size() < 3)
          records_b.push_back(vector);
      end
      foreach (zeroized[index]) zeroized[index] = 1'b0;
      for (int record = 0; record < 3; record++) begin
        for (int piece = 0; piece < Chunks; piece++) begin
          if (record < records_a.size()) begin
            send_piece('{vector: records_a[record], first_chunk: piece, chunks: 1, poisoned: 0,
                       rule: 0, alloc: AllocOk, zeroize: 1});
          end
          if (record < records_b.size()) begin
            send_piece('{vector: records_b[record], first_chunk: piece, chunks: 1, poisoned: 0,
                       rule: 0, alloc: AllocOk, zeroize: 0});
          end
        end
      end

      // Pulse zeroize in the middle of a TLP of the context on TX
      wait_cycles = 0;
      while (wait_cycles < 5000) begin
        @(posedge clk);
        wait_cycles++;
        if (seal_txo_valid && !seal_txo_beat.sop && observed_count > 1 + round % ((Blocks > 4) ? 5 : 3) &&
            observed_desc.sealed && observed_desc.context_id == context_t'(context_a) &&
            !observed_desc.marker && observed_desc.hdr.length_dw != 10'd8)
          break;
      end
      keys_seal_zeroize[context_a] <= 1'b1;
      zeroized[context_a]   = 1'b1;
      slot_ok[context_a][0] = 1'b0;
      slot_ok[context_a][1] = 1'b0;
      @(posedge clk);
      keys_seal_zeroize <= '0;
      drain(40000);
      plan_queue[context_a].delete();
      model_open[context_a] = 1'b0;
    end
    for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      allocations_ok[context_id] = 0;
      records_done[context_id]   = 0;
    end
    finish_test("zeroize");
  endtask

  // Cycles per record with the stage alone on the engines, or sharing them
  task automatic test_throughput(string name, int count, int pieces, bit shared, int limit);
    int vector;
    int last_vector[NUM_CONTEXTS];
    longint span;
    real per_record;
    reset_dut(shared);
    if (pieces > Chunks) pieces = Chunks;
    rx_gap_percent = 0;
    tx_stall_percent = 0;
    lookup_stall_percent = 0;
    lookup_latency_max = 2;
    foreach (last_vector[index]) last_vector[index] = -1;
    vector = 0;
    for (int index = 0; index < count; index++) begin
      do
      vector = (vector + 1) % VectorCount;
      while (!vector_usable[vector] || last_vector[vector_context[vector]] == vector);
      last_vector[vector_context[vector]] = vector;
      for (int piece = 0; piece < pieces; piece++) begin
        send_piece('{vector: vector, first_chunk: piece * (Chunks / pieces),
                   chunks: Chunks / pieces, poisoned: 0, rule: 0, alloc: AllocOk, zeroize: 0});
      end
    end
    drain(count * 60 + 2000);
    span = tx_last_cycle - rx_first_sop_cycle + 1;
    per_record = real'(span) / real'(count);
    $display(
        "tb_gva_seal_outbound: %s: %0d records of %0d TLPs in %0d cycles, %0.2f cycles per record (limit %0d)",
        name, count, pieces, span, per_record, limit);
    // The limits hold for the product's sizes, and other sizes report the figure only
    if (ProductSizes && per_record > real'(limit)) begin
      fail($sformatf("%0.2f cycles per record", per_record));
    end
    lookup_stall_percent = 10;
    lookup_latency_max   = 4;
    check_records_done();
    finish_test(name);
  endtask

  // Engine records of the same context between every pair of pieces of an open record
  task automatic test_engine_between(int rounds);
    int last_vector[NUM_CONTEXTS];
    int tag;
    reset_dut();
    rx_gap_percent   = 20;
    tx_stall_percent = 20;
    foreach (last_vector[index]) last_vector[index] = -1;
    tag = 0;
    for (int round = 0; round < rounds; round++) begin
      int vector_a;
      int vector_e;
      int context_a;
      int others[$];
      vector_a  = pick_vector(1'b1, last_vector);
      context_a = int'(vector_context[vector_a]);
      last_vector[context_a] = vector_a;
      others.delete();
      for (int vector = 0; vector < VectorCount; vector++) begin
        if (vector_usable[vector] && vector != vector_a && vector_context[vector] == context_a &&
            vector_counter[vector] != vector_counter[vector_a])
          others.push_back(vector);
      end

      // Keep the open record's key in one slot and the engines' in the other. Two engine records
      // in a row never share a vector, because a key store never hands out a counter twice.
      slot_pin[vector_a] = 0;
      foreach (others[index]) slot_pin[others[index]] = 1;
      for (int piece = 0; piece < Chunks; piece++) begin
        send_piece('{vector: vector_a, first_chunk: piece, chunks: 1, poisoned: 0, rule: 0,
                   alloc: AllocOk, zeroize: 0});
        if (piece == Chunks - 1) break;
        vector_e = -1;
        for (int index = 0; index < others.size(); index++) begin
          if (last_sealed[context_a] < 0 ||
              vector_counter[others[index]] != vector_counter[last_sealed[context_a]]) begin
            vector_e = others[index];
            others.delete(index);
            others.push_back(vector_e);
            break;
          end
        end
        if (vector_e >= 0) begin
          send_engine_record(vector_e, tag, EngineSealed);
        end else begin
          vector_e = vector_a;
          send_engine_record(vector_e, tag, EngineNoKey);
        end
        tag++;
        if (round % 3 == 1) begin
          send_engine_record(vector_e, tag, EngineNoKey + (piece % 2));
          tag++;
          send_engine_record(vector_e, tag, EnginePoisoned + (piece % 2));
          tag++;
        end
      end
      drain(40000);
      foreach (slot_pin[index]) slot_pin[index] = -1;
      last_vector[context_a] = last_sealed[context_a];
    end
    check_records_done();
    finish_test("engine_between");
  endtask

  // Every outcome of an engine record, with enclave traffic around it
  task automatic test_engine_outcomes(int rounds);
    int last_vector[NUM_CONTEXTS];
    int tag;
    int round_sealed[NUM_CONTEXTS];
    reset_dut();
    rx_gap_percent   = 10;
    tx_stall_percent = 20;
    foreach (last_vector[index]) last_vector[index] = -1;
    foreach (round_sealed[index]) round_sealed[index] = -1;
    tag = 100;
    for (int round = 0; round < rounds; round++) begin
      int vector;
      int context_id;

      // Avoid the counters of both records the context sealed last, since the zeroized one
      // may have ended before its J0
      for (int attempt = 0; attempt < 100; attempt++) begin
        vector = pick_vector(1'b1, last_vector);
        if (round_sealed[vector_context[vector]] < 0 ||
            vector_counter[vector] != vector_counter[round_sealed[vector_context[vector]]])
          break;
      end
      context_id = int'(vector_context[vector]);
      last_vector[context_id] = vector;
      for (int cause = EngineSealed; cause <= EnginePartial; cause++) begin
        if (cause == EngineQuarantine) begin
          drain(20000);
          ctx_quarantined[context_id]  = 1'b1;
          model_quarantined[context_id] = 1'b1;
        end
        send_engine_record(vector, tag, cause);
        tag++;
        if (cause == EngineQuarantine) begin
          drain(20000);
          ctx_quarantined[context_id]  = 1'b0;
          model_quarantined[context_id] = 1'b0;
        end
        if (random_below(2) == 0) send_plain(1 + random_below(64), 1'b0);
        if (random_below(4) == 0) send_marker();
      end
      drain(20000);

      // Zeroize while the record is on TX: discarded or, if it already left, sealed. A vector of
      // the context with another counter is used, as a key store would hand out.
      begin
        int sealed_vector;
        sealed_vector = vector;
        for (int other = 0; other < VectorCount; other++) begin
          if (vector_usable[other] && vector_context[other] == context_id &&
              vector_counter[other] != vector_counter[sealed_vector]) begin
            vector = other;
          end
        end
        if (vector == sealed_vector) begin
          $display("tb_gva_seal_outbound: context %0d has one usable vector, no zeroize round",
                   context_id);
          continue;
        end
      end
      round_sealed[context_id] = last_sealed[context_id];
      last_vector[context_id] = vector;
      send_engine_record(vector, tag, EngineZeroize);
      tag++;
      for (int wait_cycles = 0; wait_cycles < 5000; wait_cycles++) begin
        if (seal_txo_valid && seal_txo_desc.internal && !seal_txo_beat.sop &&
            observed_count > 1 + round % ((Blocks > 4) ? 4 : 2))
          break;
        @(posedge clk);
      end
      keys_seal_zeroize[context_id] <= 1'b1;
      zeroized[context_id] = 1'b1;
      slot_ok[context_id][0] = 1'b0;
      slot_ok[context_id][1] = 1'b0;
      @(posedge clk);
      keys_seal_zeroize <= '0;
      drain(20000);
      zeroized[context_id] = 1'b0;
      plan_queue[context_id].delete();
    end
    for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      allocations_ok[context_id] = 0;
      records_done[context_id]   = 0;
    end
    // Engine drops are reported to the engine only, so nothing is counted or logged
    finish_test("engine_outcomes");
  endtask

  // Cycles per engine record with the stage alone on the engines
  task automatic test_engine_throughput(int count, int limit);
    int vector;
    longint span;
    real per_record;
    reset_dut();
    rx_gap_percent = 0;
    tx_stall_percent = 0;
    lookup_stall_percent = 0;
    lookup_latency_max = 2;
    vector = 0;
    for (int index = 0; index < count; index++) begin
      do
      vector = (vector + 1) % VectorCount;
      while (!vector_usable[vector] || last_sealed[vector_context[vector]] == vector);
      send_engine_record(vector, index, EngineSealed);
    end
    drain(count * 60 + 2000);
    span = tx_last_cycle - rx_first_sop_cycle + 1;
    per_record = real'(span) / real'(count);
    $display(
        "tb_gva_seal_outbound: engine_throughput: %0d engine records in %0d cycles, %0.2f cycles per record (limit %0d)",
        count, span, per_record, limit);
    if (ProductSizes && per_record > real'(limit)) begin
      fail($sformatf("%0.2f cycles per engine record", per_record));
    end
    lookup_stall_percent = 10;
    lookup_latency_max   = 4;
    check_records_done();
    finish_test("engine_throughput");
  endtask

  // Parse the vectors
  task automatic load_vectors();
    string vector_file;
    if (!$value$plusargs("vectors=%s", vector_file)) vector_file = "dv/tests/cases/gcm_records.hex";
    for (int index = 0; index < VectorCount * VectorWords; index++) vectors[index] = 'x;
    $readmemh(vector_file, vectors);
    if ($isunknown(vectors[VectorCount*VectorWords-1])) begin
      $fatal(1, "tb_gva_seal_outbound: cannot read %s", vector_file);
    end
    for (int vector = 0; vector < VectorCount; vector++) begin
      logic [127:0] aad;
      int base;
      base = vector * VectorWords;
      vector_key[vector] = {vectors[base+WordKeyHigh], vectors[base+WordKeyLow]};
      vector_salt[vector] = vectors[base+WordJ0][127:96];
      vector_counter[vector] = vectors[base+WordJ0][95:32];
      aad = block_to_beat(vectors[base+WordAad]);
      vector_record[vector] = aad[63:0];
      vector_context[vector] = context_t'(aad[64+:CONTEXT_W] % NUM_CONTEXTS);
      vector_epoch[vector] = aad[127:96];
      vector_h[vector] = vectors[base+WordH];
      for (int block = 0; block < 16; block++) begin
        vector_plain[vector][block]  = vectors[base+WordPlain+block];
        vector_cipher[vector][block] = vectors[base+WordCipher+block];
      end
      vector_tag[vector] = vectors[base+WordTag];

      // Tag of the record at the sizes under test, from the vector's H and E(K, J0), with the
      // context taken into range. At the product's sizes it must equal the vector's tag.
      if (!ProductSizes) aad[64+:8] = 8'(vector_context[vector]);
      begin
        logic [127:0] hash = '0;
        hash = gf_mul(hash ^ block_to_beat(aad), vector_h[vector]);
        for (int block = 0; block < Blocks; block++) begin
          hash = gf_mul(hash ^ vector_cipher[vector][block], vector_h[vector]);
        end
        hash = gf_mul(hash ^ {64'd128, 64'(RECORD_BYTES * 8)}, vector_h[vector]);
        hash ^= vectors[base+WordEkj0];
        if (ProductSizes && hash != vector_tag[vector]) begin
          $fatal(1, "tb_gva_seal_outbound: reference tag of vector %0d differs from the file",
                 vector);
        end
        vector_tag[vector] = hash;
      end
      vector_usable[vector] = vector_record[vector][63:32] == '0 && aad[71:68] == '0 &&
          vectors[base+WordJ0][31:0] == 32'd1 && aad[95:72] == '0;
    end
  endtask

  initial begin
    int unsigned seed;
    int usable;
    string only;
    cycle = 0;
    watchdog = 0;
    errors = 0;
    tests_passed = 0;
    tests_failed = 0;
    checks = 0;
    zeroize_follow = 0;
    last_due = 0;
    engine_load = 1'b0;
    rx_gap_percent = 0;
    tx_stall_percent = 0;
    lookup_stall_percent = 10;
    lookup_latency_max = 4;
    keys_seal_zeroize = '0;
    ctx_quarantined = '0;
    metadata_base = 64'h0000_0080_0004_0000;
    metadata_size_log2 = 6'd16;

    // Make a falling edge, so the asynchronous reset takes effect whatever the initial state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      next_slot[context_id] = 1'b0;
      slot_ok[context_id][0] = 1'b0;
      slot_ok[context_id][1] = 1'b0;
      key_store[context_id][0] = '0;
      key_store[context_id][1] = '0;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed == 0) ? 32'h1 : seed;
    load_vectors();
    usable = 0;
    foreach (vector_usable[index]) usable += vector_usable[index];
    $display("tb_gva_seal_outbound: seed %0d, %0d of %0d vectors usable", seed, usable,
             VectorCount);

    // Run one test alone when +test names it
    if ($value$plusargs("test=%s", only)) begin
      if (only == "record_boundary") test_record_boundary(32);
      else $fatal(1, "tb_gva_seal_outbound: unknown test %s", only);
    end else begin
      test_plain();
      test_records("one_piece", 40, 1, 20, 20, 20);
      test_records("split", 80, 4, 20, 20, 30);
      test_interleave(60);
      test_drops();
      test_zeroize(6);
      test_malformed(60);
      test_failed_then_next(64);
      test_start_then_next(16);
      test_record_boundary(32);
      test_engine_between(24);
      test_engine_outcomes(6);
      test_throughput("throughput_one", 2000, 1, 1'b0, 24);
      test_throughput("throughput_four", 2000, 4, 1'b0, 24);
      test_throughput("shared_one", 500, 1, 1'b1, 40);
      test_throughput("shared_four", 500, 4, 1'b1, 40);
      test_engine_throughput(2000, 24);
    end

    $display("tb_gva_seal_outbound: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "tb_gva_seal_outbound: failures");
    $finish;
  end

endmodule
