// Copy engine tests

// Enclave memory of the ring, the spill sources and the fill targets, apart from every window
localparam bit [63:0] COPY_RING_ADDRESS = 64'h0000_0009_0000_0000;
localparam bit [63:0] COPY_SOURCE_ADDRESS = 64'h0000_000A_0000_0000;
localparam bit [63:0] COPY_TARGET_ADDRESS = 64'h0000_000B_0000_0000;
localparam int COPY_VECTOR = 9;
localparam int COPY_READ_LIMIT = 20000;
localparam int COPY_WAIT_LIMIT = 400000;

// Round trip of 1 us on both links, at 533 cycles per microsecond
localparam int COPY_ROUND_TRIP = 533;
localparam int COPY_PERF_RECORDS = 2000;
localparam real COPY_SPILL_GOAL_CYCLES = 24.0;
localparam real COPY_FILL_GOAL_GBPS = 45.0;

// Contexts of engine spill, engine fill and the enclave's own sealed traffic
localparam int COPY_SPILL_CONTEXT = 0;
localparam int COPY_FILL_CONTEXT = 4;
localparam int COPY_ENCLAVE_CONTEXT = 8;

// Plain segment of side E that the standard setup leaves valid with both enables
localparam int COPY_PLAIN_SEGMENT = 5;

bit [15:0] copy_next;

// Window offset of record r of the sealed segment of context c
function automatic bit [63:0] copy_offset(int c, int r);
  return (64'(sealed_segment(c)) << SEGMENT_LOG2) | 64'(r * 256);
endfunction

function automatic bit [63:0] copy_source(int descriptor);
  return COPY_SOURCE_ADDRESS + 64'(descriptor) * 64'h1_0000;
endfunction

function automatic bit [63:0] copy_target(int descriptor);
  return COPY_TARGET_ADDRESS + 64'(descriptor) * 64'h1_0000;
endfunction

// Write enclave memory and the model's image of it
function automatic void copy_memory(bit [63:0] address, bit [7:0] value);
  env.memory[SIDE_E].write_byte(address, value);
  env.model.shadow[SIDE_E].write_byte(address, value);
endfunction

// Random plaintext of a spill source
function automatic void copy_plaintext(bit [63:0] address, int records);
  for (int i = 0; i < records * 256; i++) copy_memory(address + 64'(i), 8'($urandom()));
endfunction

// Descriptor at ring index, with its status word cleared
function automatic void copy_put(bit [15:0] index, int operation, int records, bit [63:0] enclave,
                                 bit [63:0] offset, bit irq_flag = 0, bit [31:0] dw0_extra = 0,
                                 bit [31:0] dw1 = 0, bit [31:0] dw7 = 0);
  bit [31:0] dw[8];
  bit [63:0] address = env.model.copy.slot_address(index);
  dw[0] = 32'(operation) | (32'(irq_flag) << 8) | (32'(records) << 16) | dw0_extra;
  dw[1] = dw1;
  dw[2] = enclave[31:0];
  dw[3] = enclave[63:32];
  dw[4] = offset[31:0];
  dw[5] = offset[63:32];
  dw[6] = '0;
  dw[7] = dw7;
  for (int i = 0; i < 8; i++)
  for (int b = 0; b < 4; b++) copy_memory(address + 64'(4 * i + b), dw[i][8*b+:8]);
endfunction

// Spill descriptor of records from record first of context c, with fresh plaintext
function automatic void copy_spill(int c, int first, int records, bit irq_flag = 0);
  bit [63:0] source = copy_source(int'(copy_next));
  copy_plaintext(source, records);
  copy_put(copy_next, COPY_OP_SPILL, records, source, copy_offset(c, first), irq_flag);
  copy_next++;
endfunction

// Fill descriptor of records sealed in host memory, with record forged made to fail its tag
function automatic void copy_fill(int c, int first, int records, bit irq_flag = 0,
                                  int forged = -1);
  for (int r = first; r < first + records; r++) begin
    gva_tb_sealed_record record = sr_make(c, r, 0);
    if (r - first == forged) record.tag ^= 128'h1;
    gcm_metadata(record.counter, record.epoch, record.tag, record.metadata);
    env.model.sealed_read.place(record);
  end
  copy_put(copy_next, COPY_OP_FILL, records, copy_target(int'(copy_next)), copy_offset(c, first),
           irq_flag);
  copy_next++;
endfunction

task automatic copy_produce();
  reg_write(SIDE_E, COPY_PRODUCER, 32'(copy_next));
endtask

// Register value of side E, taken from its completion
task automatic copy_read(bit [13:0] offset, output bit [31:0] value);
  gva_tb_tlp tlp = new_request(
      SIDE_E, FMT_TYPE_MRD32, 0, BAR0_BASE[SIDE_E] | 64'(offset), 1, 4'hF, 4'h0
  );
  int waited = 0;
  env.scoreboard.keep_register_values = 1;
  send(SIDE_E, tlp);
  value = '0;
  while (waited < COPY_READ_LIMIT) begin
    @(posedge clk);
    waited++;
    foreach (env.scoreboard.register_requests[SIDE_E][i]) begin
      if (env.scoreboard.register_requests[SIDE_E][i] == tlp) begin
        value = env.scoreboard.register_values[SIDE_E][i];
        env.scoreboard.register_requests[SIDE_E].delete(i);
        env.scoreboard.register_values[SIDE_E].delete(i);
        return;
      end
    end
  end
  env.scoreboard.check(0, $sformatf("copy engine register %03h not read back in %0d cycles",
                                    offset, COPY_READ_LIMIT));
endtask

// Ring, interrupt vector and enable
task automatic copy_program(int ring_log2, bit irq_enable = 1, bit [63:0] base = COPY_RING_ADDRESS);
  reg_write(SIDE_E, COPY_CONTROL, 32'(COPY_VECTOR) << 8);
  read_back();
  reg_write(SIDE_E, COPY_RING_BASE_LO, base[31:0]);
  reg_write(SIDE_E, COPY_RING_BASE_HI, base[63:32]);
  reg_write(SIDE_E, COPY_RING_SIZE, 32'(ring_log2));
  reg_write(SIDE_E, COPY_CONSUMER, 32'(copy_next));
  reg_write(SIDE_E, COPY_PRODUCER, 32'(copy_next));
  read_back();
  reg_write(SIDE_E, COPY_CONTROL, (32'(COPY_VECTOR) << 8) | (32'(irq_enable) << 1) | 32'h1);
  read_back();
endtask

// Self-check of the copy engine model on a private copy, with the testbench acting as the engine

function automatic gva_tb_tlp copy_check_tlp(bit [7:0] fmt_type, bit [63:0] address, int dwords,
                                             bit [15:0] requester, bit [7:0] tag = 0);
  gva_tb_tlp tlp = new();
  tlp.fmt_type = fmt_type;
  if (address[63:32] != 0) tlp.fmt_type[5] = 1'b1;
  tlp.length = 10'(dwords);
  tlp.requester_id = requester;
  tlp.tag = tag;
  tlp.first_be = 4'hF;
  tlp.last_be = (dwords > 1) ? 4'hF : 4'h0;
  tlp.address = address;
  return tlp;
endfunction

function automatic void copy_check_payload(gva_tb_tlp tlp, logic [7:0] bytes[$]);
  for (int i = 0; i < bytes.size() / 4; i++)
  tlp.payload.push_back({bytes[4*i+3], bytes[4*i+2], bytes[4*i+1], bytes[4*i]});
  tlp.pack();
endfunction

// Write one record as the engine would: ciphertext in two TLPs, then its metadata
function automatic void copy_check_spill_record(gva_tb_model check, gva_tb_copy_record record,
                                                bit [255:0] key, bit [31:0] salt,
                                                bit [63:0] counter, int corrupt = -1);
  logic [7:0] ciphertext[256];
  logic [127:0] tag;
  logic [7:0] metadata[32];
  logic [7:0] bytes[$];
  gva_tb_tlp tlp;
  gcm_seal_record(key, salt, counter, record.index, 4'(record.context_id), 0, record.plaintext,
                  ciphertext, tag);
  if (corrupt >= 0) ciphertext[corrupt] ^= 8'h01;
  for (int half = 0; half < 2; half++) begin
    bytes.delete();
    for (int i = 0; i < 128; i++) bytes.push_back(ciphertext[128*half+i]);
    tlp = copy_check_tlp(FMT_TYPE_MWR32, record.host_address + 64'(128 * half), 32,
                         check.cfg[SIDE_H].bdf);
    copy_check_payload(tlp, bytes);
    check.scoreboard.require(check.copy.claim_host_write(tlp),
                             "copy self-check: ciphertext not claimed");
  end
  gcm_metadata(counter, 0, tag, metadata);
  bytes.delete();
  foreach (metadata[i]) bytes.push_back(metadata[i]);
  tlp = copy_check_tlp(FMT_TYPE_MWR32, record.metadata_address, 8, check.cfg[SIDE_H].bdf);
  copy_check_payload(tlp, bytes);
  check.scoreboard.require(check.copy.claim_host_write(tlp), "copy self-check: metadata not claimed");
endfunction

function automatic void copy_check_status(gva_tb_model check, int index, bit [31:0] word);
  gva_tb_tlp tlp = copy_check_tlp(FMT_TYPE_MWR32, check.copy.slot_address(16'(index)) + 64'd24, 1,
                                  check.cfg[SIDE_E].bdf);
  tlp.payload.push_back(word);
  tlp.pack();
  check.scoreboard.require(check.copy.claim_enclave_write(tlp), "copy self-check: status not claimed");
endfunction

task automatic copy_model_self_check();
  gva_tb_side_cfg cfg_e = new();
  gva_tb_side_cfg cfg_h = new();
  gva_tb_scoreboard board = new();
  gva_tb_model check = new(cfg_e, cfg_h, board);
  gva_tb_copy copy = check.copy;
  gva_tb_sealed_record sealed[3];
  logic [7:0] plaintext[SR_RECORD_BYTES];
  logic [7:0] bytes[$];
  gva_tb_tlp tlp;
  bit [255:0] key = random_key();
  bit [63:0] ring = COPY_RING_ADDRESS;
  int c = 2;
  int f = 5;
  int planted = 0;
  cfg_e.bdf = env.cfg[SIDE_E].bdf;
  cfg_h.bdf = env.cfg[SIDE_H].bdf;
  board.bdf[SIDE_E] = cfg_e.bdf;
  board.bdf[SIDE_H] = cfg_h.bdf;
  board.fail_limit = 1000;
  board.quiet = !$test$plusargs("copy_check_verbose");
  check.sealed_read.host_memory = new(8'hA5);
  check.lut_enable[SIDE_E] = 1;
  check.lut_size[SIDE_E] = 6'(LUT_LOG2);
  check.metadata_base = METADATA_HIGH_BASE;
  check.metadata_size = 6'(METADATA_LOG2);
  for (int k = 0; k < 2; k++) begin
    int ctx = (k == 0) ? c : f;
    int n = sealed_segment(ctx);
    check.segment_ctrl[SIDE_E][n] = 12'h00F | 12'(ctx) << 8;
    check.segment_base[SIDE_E][n] = segment_base(SIDE_E, n) >> 12;
    check.seal.ctx[ctx].key[0] = key;
    check.seal.ctx[ctx].slot_valid[0] = 1;
    check.seal.ctx[ctx].salt_send = sr_send_salt(ctx);
    check.seal.ctx[ctx].salt_receive = sr_receive_salt(ctx);
  end
  void'(copy.register_write(COPY_RING_BASE_LO, ring[31:0], '1));
  void'(copy.register_write(COPY_RING_BASE_HI, ring[63:32], '1));
  void'(copy.register_write(COPY_RING_SIZE, 32'd4, '1));
  void'(copy.register_write(COPY_CONTROL, 32'(COPY_VECTOR) << 8 | 32'h3, '1));

  // Spill of two records with an interrupt, fill of two records, and a spill with a wrong byte
  for (int i = 0; i < 512; i++) check.shadow[SIDE_E].write_byte(COPY_SOURCE_ADDRESS + 64'(i), 8'($urandom()));
  for (int r = 0; r < 3; r++) begin
    for (int i = 0; i < SR_RECORD_BYTES; i++) plaintext[i] = 8'($urandom());
    sealed[r] = check.sealed_read.seal_record(f, sr_index(f, r), plaintext, key, sr_send_salt(f),
                                              64'(50 + r), 0);
    check.sealed_read.place(sealed[r]);
  end
  begin
    bit [31:0] dw[3][8];
    dw[0] = '{32'h0002_0101, 0, COPY_SOURCE_ADDRESS[31:0], COPY_SOURCE_ADDRESS[63:32],
              copy_offset(c, 0), 0, 0, 0};
    dw[1] = '{32'h0002_0002, 0, COPY_TARGET_ADDRESS[31:0], COPY_TARGET_ADDRESS[63:32],
              copy_offset(f, 0), 0, 0, 0};
    dw[2] = '{32'h0001_0001, 0, COPY_SOURCE_ADDRESS[31:0], COPY_SOURCE_ADDRESS[63:32],
              copy_offset(c, 8), 0, 0, 0};
    for (int d = 0; d < 3; d++)
    for (int i = 0; i < 8; i++)
    for (int b = 0; b < 4; b++)
    check.shadow[SIDE_E].write_byte(ring + 64'(32 * d + 4 * i + b), dw[d][i][8*b+:8]);
  end
  void'(copy.register_write(COPY_PRODUCER, 32'd3, '1));
  tlp = copy_check_tlp(FMT_TYPE_MRD32, ring, 24, cfg_e.bdf, 8'h10);
  tlp.pack();
  board.require(copy.claim_enclave_read(tlp), "copy self-check: fetch not claimed");
  board.require(copy.descs.size() == 3 && copy.descs[0].records.size() == 2 &&
                copy.descs[1].reads.size() == 1 && copy.descs[2].records[0].predicted == 0,
                "copy self-check: descriptors not built");
  for (int k = 0; k < 2; k++) begin
    tlp = copy_check_tlp(FMT_TYPE_MRD32, COPY_SOURCE_ADDRESS + 64'(256 * k), 64, cfg_e.bdf,
                         8'(k + 1));
    tlp.pack();
    board.require(copy.claim_enclave_read(tlp), "copy self-check: source read not claimed");
    copy_check_spill_record(check, copy.descs[0].records[k], key, sr_send_salt(c), 64'(7 + k));
  end
  copy_check_status(check, 0, 32'h0002_0001);
  copy.irq(COPY_VECTOR);

  // Fill: the host reads through the sealed-read model, then the plaintext in two halves each
  tlp = copy_check_tlp(FMT_TYPE_MRD32, sealed[0].metadata_address, 16, cfg_h.bdf);
  copy.prepare_host_read(tlp);
  sr_emulate_host(check, 30);
  for (int k = 0; k < 2; k++)
  for (int half = 0; half < 2; half++) begin
    bytes.delete();
    for (int i = 0; i < 128; i++) bytes.push_back(sealed[k].plaintext[128*half+i]);
    tlp = copy_check_tlp(FMT_TYPE_MWR32, COPY_TARGET_ADDRESS + 64'(256 * k + 128 * half), 32,
                         cfg_e.bdf);
    copy_check_payload(tlp, bytes);
    board.require(copy.claim_enclave_write(tlp), "copy self-check: fill write not claimed");
  end
  copy_check_status(check, 1, 32'h0002_0001);
  copy.check_register(COPY_CONSUMER, 32'd2, 0);

  // Planted: a wrong ciphertext byte, a status before its records, and a consumer ahead
  tlp = copy_check_tlp(FMT_TYPE_MRD32, COPY_SOURCE_ADDRESS, 64, cfg_e.bdf, 8'h20);
  tlp.pack();
  void'(copy.claim_enclave_read(tlp));
  copy_check_spill_record(check, copy.descs[2].records[0], key, sr_send_salt(c), 64'(9), 17);
  planted++;
  copy.check_register(COPY_CONSUMER, 32'd3, 0);
  planted++;
  copy_check_status(check, 2, 32'h0001_0001);
  board.require(copy.next_retire == 3 && copy.records_spilled == 3 && copy.records_filled == 2,
                "copy self-check: progress not followed");

  // Planted: a forged fill record written anyway; its status must then say ABORTED at record 0
  sealed[2].tag ^= 128'h4;
  gcm_metadata(sealed[2].counter, sealed[2].epoch, sealed[2].tag, sealed[2].metadata);
  check.sealed_read.place(sealed[2]);
  begin
    bit [31:0] dw[8] = '{32'h0001_0002, 0, COPY_TARGET_ADDRESS[31:0], COPY_TARGET_ADDRESS[63:32],
                         copy_offset(f, 2), 0, 0, 0};
    for (int i = 0; i < 8; i++)
    for (int b = 0; b < 4; b++)
    check.shadow[SIDE_E].write_byte(ring + 64'(32 * 3 + 4 * i + b), dw[i][8*b+:8]);
  end
  void'(copy.register_write(COPY_PRODUCER, 32'd4, '1));
  tlp = copy_check_tlp(FMT_TYPE_MRD32, ring + 64'd96, 8, cfg_e.bdf, 8'h11);
  tlp.pack();
  void'(copy.claim_enclave_read(tlp));
  board.require(copy.descs[3].records[0].predicted == CAUSE_ABORTED,
                "copy self-check: forged fill record not predicted to fail");
  tlp = copy_check_tlp(FMT_TYPE_MRD32, sealed[2].metadata_address, 8, cfg_h.bdf);
  copy.prepare_host_read(tlp);
  sr_emulate_host(check, 40);
  bytes.delete();
  for (int i = 0; i < 64; i++) bytes.push_back(sealed[2].plaintext[i]);
  tlp = copy_check_tlp(FMT_TYPE_MWR32, COPY_TARGET_ADDRESS, 16, cfg_e.bdf);
  copy_check_payload(tlp, bytes);
  void'(copy.claim_enclave_write(tlp));
  planted++;
  copy_check_status(check, 3, {16'd0, 8'h0, 4'(CAUSE_ABORTED), 4'h1});
  board.require(copy.episode && copy.episode_cause == CAUSE_ABORTED && copy.episode_index == 3,
                "copy self-check: stop not followed");
  copy.check_status({16'd3, 8'h0, 4'(CAUSE_ABORTED), 4'(COPY_STOPPED)}, 0);
  copy.irq(COPY_VECTOR);

  // An enclave record of a shared context in four pieces, sealed with the counter after the engine's
  begin
    gva_tb_tlp pieces[4];
    logic [7:0] record_plain[256];
    logic [7:0] ciphertext[256];
    logic [127:0] tag;
    logic [7:0] metadata[32];
    bit [63:0] lower = copy_offset(c, 20) & ((64'h1 << (LUT_LOG2 - 1)) - 1);
    bit [63:0] host = check.sealed_read.record_address(lower >> 8);
    for (int p = 0; p < 4; p++) begin
      pieces[p] = copy_check_tlp(FMT_TYPE_MWR64, segment_address(sealed_segment(c), 64'(20 * 256 + 64 * p)),
                                 16, cfg_e.bdf);
      for (int i = 0; i < 16; i++) pieces[p].payload.push_back($urandom());
      for (int i = 0; i < 64; i++) record_plain[64*p+i] = pieces[p].payload[i/4][8*(i%4)+:8];
      copy.enclave_piece(pieces[p], c, lower >> 8, 64 * p, host);
    end
    gcm_seal_record(key, sr_send_salt(c), 64'd12, lower >> 8, 4'(c), 0, record_plain, ciphertext,
                    tag);
    bytes.delete();
    for (int i = 0; i < 256; i++) bytes.push_back(ciphertext[i]);
    tlp = copy_check_tlp(FMT_TYPE_MWR32, host, 64, cfg_h.bdf);
    copy_check_payload(tlp, bytes);
    board.require(copy.claim_host_write(tlp), "copy self-check: enclave ciphertext not claimed");
    gcm_metadata(64'd12, 0, tag, metadata);
    bytes.delete();
    foreach (metadata[i]) bytes.push_back(metadata[i]);
    tlp = copy_check_tlp(FMT_TYPE_MWR32, check.sealed_read.metadata_address(lower >> 8), 8,
                         cfg_h.bdf);
    copy_check_payload(tlp, bytes);
    board.require(copy.claim_host_write(tlp), "copy self-check: enclave metadata not claimed");
  end
  copy.final_check();
  env.scoreboard.check(board.failed == planted, $sformatf(
                       "copy self-check: %0d mismatches on the private scoreboard, %0d planted",
                       board.failed, planted));
  progress("copy engine model self-check done");
endtask

// Standard setup: windows, sealed segments and keys, then the engine
task automatic copy_setup(int ring_log2 = 4);
  copy_model_self_check();
  sr_setup();
  set_sizes(SIDE_E, SIZE_256, SIZE_512);
  copy_next = '0;
  env.model.copy.trace = $test$plusargs("copy_trace");
  progress("programming the copy engine");
  copy_program(ring_log2);
  for (bit [13:0] a = COPY_RING_BASE_LO; a <= COPY_DESCRIPTORS_FAILED; a += 4) reg_read(SIDE_E, a);
  reg_read(SIDE_H, COPY_STATUS);
  reg_read(SIDE_H, COPY_CONTROL);
  wait_idle();
endtask

// Side traffic beside the engine, held while a round drains
bit copy_traffic_on;
bit copy_traffic_paused;

// Wait until the status writes of every descriptor up to copy_next have left E TX
task automatic copy_wait_retired(string what, int limit = COPY_WAIT_LIMIT);
  int waited = 0;
  while (env.model.copy.next_retire != copy_next && waited < limit) begin
    @(posedge clk);
    waited++;
    if (waited % 20000 == 0)
      progress($sformatf("%s: %0d of %0d descriptors retired, fetched up to %0d, %0d records spilled and %0d filled",
                         what, int'(env.model.copy.next_retire), int'(copy_next),
                         int'(env.model.copy.next_fetch), env.model.copy.records_spilled,
                         env.model.copy.records_filled));
  end
  env.scoreboard.check(env.model.copy.next_retire == copy_next, $sformatf(
                       "%s: descriptors retired up to %0d after %0d cycles, expected %0d", what,
                       env.model.copy.next_retire, limit, copy_next));
  // Hold the side traffic, because the idle wait needs quiet ports on both sides
  copy_traffic_paused = 1;
  wait_idle();
  copy_traffic_paused = 0;
endtask

// Poll COPY_STATUS until its state is the one wanted
task automatic copy_wait_state(int state, string what, int limit = COPY_WAIT_LIMIT);
  bit [31:0] value;
  int waited = 0;
  copy_read(COPY_STATUS, value);
  while (int'(value[1:0]) != state && waited < limit) begin
    wait_cycles(50);
    waited += 50;
    copy_read(COPY_STATUS, value);
  end
  env.scoreboard.check(int'(value[1:0]) == state, $sformatf(
                       "%s: COPY_STATUS %08h after %0d cycles, expected state %0d", what, value,
                       waited, state));
  progress($sformatf("%s: COPY_STATUS %08h", what, value));
endtask

// Read every engine register that moves
task automatic copy_read_state();
  bit [31:0] values[5];
  copy_read(COPY_CONSUMER, values[0]);
  copy_read(COPY_STATUS, values[1]);
  copy_read(COPY_RECORDS_SPILLED, values[2]);
  copy_read(COPY_RECORDS_FILLED, values[3]);
  copy_read(COPY_DESCRIPTORS_FAILED, values[4]);
  progress($sformatf("consumer %0d, status %08h, %0d records spilled, %0d filled, %0d descriptors failed",
                     values[0], values[1], values[2], values[3], values[4]));
  wait_idle();
endtask

// Stop with an error: wait for STOPPED, check it against the cause the case is written for, clear
// and see IDLE
task automatic copy_expect_stop(string what, int cause = -1);
  bit [31:0] value;
  copy_wait_state(COPY_STOPPED, what);
  copy_read(COPY_STATUS, value);
  if (cause >= 0)
    env.scoreboard.check(int'(value[7:4]) == cause, $sformatf(
                         "%s: stop cause %s, the case is written for %s", what,
                         copy_cause_name(int'(value[7:4])), copy_cause_name(cause)));
  copy_read_state();
  if (int'(value[1:0]) != COPY_STOPPED) return;
  reg_write(SIDE_E, COPY_ERROR_CLEAR, 32'h1);
  read_back();
  copy_wait_state(COPY_IDLE, {what, ", cleared"});
endtask

// Wait until the ring has retired or the engine found an error; a stop is checked and cleared
task automatic copy_settle(string what, int limit = COPY_WAIT_LIMIT);
  int waited = 0;
  while (env.model.copy.next_retire != copy_next && !env.model.copy.episode && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (env.model.copy.episode) copy_expect_stop(what);
  copy_wait_retired(what, limit);
endtask

// Load the keys the testbench sealed with again, after a zeroize of every context
task automatic copy_reload_keys();
  for (int c = 0; c < SEAL_CONTEXTS; c++) begin
    key_write(c, 0, context_key[c][0]);
    wait_key_ready();
  end
  read_back();
endtask

task automatic copy_finish();
  copy_read_state();
  wait_idle();
  env.model.copy.report();
endtask

// Spill of every record size and host max payload size, interrupts on some descriptors
task automatic test_copy_spill();
  size_code_e sizes[3] = '{SIZE_128, SIZE_256, SIZE_512};
  copy_setup();
  foreach (sizes[s]) begin
    set_sizes(SIDE_H, sizes[s], SIZE_512);
    progress($sformatf("spill with host max payload %0d", env.cfg[SIDE_H].mps_bytes()));
    for (int d = 0; d < 8; d++) begin
      copy_spill(COPY_SPILL_CONTEXT + d % 4, 16 * s + 2 * d, 1 + (d * 5) % 16, d % 3 == 0);
      if (d % 4 == 3) copy_produce();
      if (d % 4 == 3) copy_wait_retired($sformatf("spill batch %0d", d / 4));
    end
    copy_read_state();
  end
  copy_finish();
endtask

// Fill of aligned and unaligned spans, one and two reads each, at several sizes
task automatic test_copy_fill();
  size_code_e host_read[2] = '{SIZE_512, SIZE_128};
  size_code_e enclave_payload[2] = '{SIZE_256, SIZE_128};
  copy_setup();
  foreach (host_read[s]) begin
    set_sizes(SIDE_H, SIZE_256, host_read[s]);
    set_sizes(SIDE_E, enclave_payload[s], SIZE_512);
    progress($sformatf("fill with host max read request %0d and enclave max payload %0d",
                       env.cfg[SIDE_H].mrrs_bytes(), env.cfg[SIDE_E].mps_bytes()));
    copy_fill(COPY_FILL_CONTEXT, 0, 16, 1);
    copy_fill(COPY_FILL_CONTEXT + 1, 12, 8);
    copy_fill(COPY_FILL_CONTEXT + 2, 3, 1, 1);
    copy_fill(COPY_FILL_CONTEXT + 3, 30, 20);
    copy_produce();
    copy_wait_retired($sformatf("fill set %0d", s));
    copy_read_state();
  end
  copy_finish();
endtask

// Ring wrap with the producer moved by one descriptor and by the whole ring
task automatic test_copy_ring_wrap();
  bit [31:0] value;
  copy_setup(5);

  // Sizes below and above the range are clamped, and base bits below the ring size ignored
  reg_write(SIDE_E, COPY_CONTROL, 32'(COPY_VECTOR) << 8 | 32'h2);
  read_back();
  reg_write(SIDE_E, COPY_RING_SIZE, 32'd2);
  reg_read(SIDE_E, COPY_RING_SIZE);
  reg_write(SIDE_E, COPY_RING_SIZE, 32'd15);
  reg_read(SIDE_E, COPY_RING_SIZE);
  reg_write(SIDE_E, COPY_RING_SIZE, 32'd5);
  reg_write(SIDE_E, COPY_RING_BASE_LO, COPY_RING_ADDRESS[31:0] | 32'h0000_0200);
  reg_read(SIDE_E, COPY_RING_BASE_LO);
  read_back();
  reg_write(SIDE_E, COPY_CONTROL, 32'(COPY_VECTOR) << 8 | 32'h3);
  read_back();

  progress("producer moved by one, 70 times over a ring of 32");
  for (int i = 0; i < 70; i++) begin
    if (i % 2 == 0) copy_spill(COPY_SPILL_CONTEXT + i % 4, i % 64, 1 + i % 3, i % 5 == 0);
    else copy_fill(COPY_FILL_CONTEXT + i % 4, i % 64, 1 + i % 3, i % 5 == 1);
    copy_produce();
    if (i % 8 == 7) copy_wait_retired($sformatf("single steps to %0d", copy_next));
  end
  copy_wait_retired("single steps");
  copy_read(COPY_CONSUMER, value);

  progress("producer moved by the whole ring at once, three times");
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 32; i++) copy_spill(COPY_SPILL_CONTEXT + i % 4, 64 + i, 1, i == 31);
    copy_produce();
    copy_wait_retired($sformatf("whole ring %0d", round));
    copy_read_state();
  end
  copy_finish();
endtask

// Enclave and host traffic at full rate beside spill and fill, back-pressure on every port
int copy_traffic_count;

task automatic copy_side_traffic();
  int r = 0;
  while (copy_traffic_on) begin
    while (copy_traffic_paused) @(posedge clk);
    case ($urandom_range(5))
      0: random_access(SIDE_E, 1, ($urandom_range(1) == 0) ? 1 : 2, 256);
      1: random_access(SIDE_H, 1, ($urandom_range(1) == 0) ? 1 : 2, 256);
      2: random_access(SIDE_H, 0, ($urandom_range(1) == 0) ? 1 : 2, 512);
      3: sr_random_read(COPY_ENCLAVE_CONTEXT + $urandom_range(3), 32, 1024);
      4: begin
        int pieces[$];
        random_pieces(4, pieces);
        sealed_record(COPY_ENCLAVE_CONTEXT + 4 + $urandom_range(3), 64 + r % 64, pieces);
        r++;
      end
      default: random_access(SIDE_E, 0, ($urandom_range(1) == 0) ? 1 : 2, 256);
    endcase
    copy_traffic_count++;
    while (env.cfg[SIDE_E].requests.size() > 8 || env.cfg[SIDE_H].requests.size() > 8)
      @(posedge clk);
  end
endtask

task automatic test_copy_mixed();
  copy_setup(5);
  for (int c = COPY_ENCLAVE_CONTEXT; c < COPY_ENCLAVE_CONTEXT + 4; c++) sr_fill(c, 0, 32);
  set_noise(20, 70, 70);
  copy_traffic_on = 1;
  fork
    copy_side_traffic();
  join_none
  for (int round = 0; round < 4; round++) begin
    progress($sformatf("mixed round %0d", round));
    for (int d = 0; d < 8; d++) begin
      if ((d + round) % 3 == 0) copy_fill(COPY_FILL_CONTEXT + d % 4, 16 * round + d, 1 + d % 8, d == 7);
      else copy_spill(COPY_SPILL_CONTEXT + d % 4, 16 * round + d, 1 + (3 * d) % 8, d == 7);
    end
    copy_produce();
    copy_wait_retired($sformatf("mixed round %0d", round));
  end
  copy_traffic_on = 0;
  wait_idle(100000);
  set_noise(0, 100, 100);
  progress($sformatf("%0d enclave and host accesses beside the engine", copy_traffic_count));
  copy_finish();
  sr_read_state();
endtask

// Each error cause with its stop, then error clear and restart
task automatic copy_error_case(string what, int cause);
  copy_produce();
  copy_expect_stop(what, cause);
endtask

task automatic copy_good_run(string what);
  copy_spill(COPY_SPILL_CONTEXT, 100, 2, 1);
  copy_fill(COPY_FILL_CONTEXT, 100, 2, 1);
  copy_produce();
  copy_wait_retired(what);
endtask

task automatic test_copy_errors();
  bit [31:0] value;
  int c = COPY_SPILL_CONTEXT + 1;
  copy_setup(5);

  progress("format errors: operation, reserved bits, alignment, zero length");
  copy_put(copy_next, 3, 1, copy_source(0), copy_offset(c, 0));
  copy_next++;
  copy_error_case("unknown operation", CAUSE_FORMAT);
  copy_put(copy_next, COPY_OP_SPILL, 1, copy_source(0), copy_offset(c, 0), 0, 32'h0000_0020);
  copy_next++;
  copy_error_case("reserved bit of DW0", CAUSE_FORMAT);
  copy_put(copy_next, COPY_OP_SPILL, 1, copy_source(0), copy_offset(c, 0), 0, 0, 32'h1);
  copy_next++;
  copy_error_case("reserved DW1", CAUSE_FORMAT);
  copy_put(copy_next, COPY_OP_FILL, 1, copy_target(0) | 64'h40, copy_offset(c, 0));
  copy_next++;
  copy_error_case("misaligned enclave address", CAUSE_FORMAT);
  copy_put(copy_next, COPY_OP_SPILL, 1, copy_source(0), copy_offset(c, 0) | 64'h80);
  copy_next++;
  copy_error_case("misaligned window offset", CAUSE_FORMAT);
  copy_put(copy_next, COPY_OP_SPILL, 0, copy_source(0), copy_offset(c, 0));
  copy_next++;
  copy_error_case("zero length", CAUSE_FORMAT);
  copy_put(copy_next, COPY_OP_SPILL, 2, 64'hFFFF_FFFF_FFFF_FF00, copy_offset(c, 0));
  copy_next++;
  copy_error_case("enclave range wraps past 2^64", CAUSE_FORMAT);
  copy_good_run("run after format errors");

  progress("a failing spill descriptor cancels the next one");
  copy_spill(c, 0, 4);
  copy_put(copy_next, COPY_OP_SPILL, 2, copy_source(0), 64'h1 << (LUT_LOG2 - 1));
  copy_next++;
  copy_spill(c, 8, 4);
  copy_error_case("refused window, upper half", CAUSE_WINDOW);
  copy_good_run("run after the window case");

  progress("plain segment and missing write and read enables");
  copy_put(copy_next, COPY_OP_SPILL, 1, copy_source(0),
           64'(COPY_PLAIN_SEGMENT) << SEGMENT_LOG2);
  copy_next++;
  copy_error_case("plain segment", CAUSE_PLAIN);
  set_sealed_segment(sealed_segment(c), c, segment_base(SIDE_E, sealed_segment(c)), 1, 0);
  copy_spill(c, 0, 2);
  copy_error_case("missing write enable", CAUSE_ENABLE);
  set_sealed_segment(sealed_segment(c), c, segment_base(SIDE_E, sealed_segment(c)), 0, 1);
  copy_fill(c, 0, 2);
  copy_error_case("missing read enable", CAUSE_ENABLE);
  set_sealed_segment(sealed_segment(c), c, segment_base(SIDE_E, sealed_segment(c)), 1, 1);
  set_segment(SIDE_E, SEGMENT_INVALID, 12'h00C, segment_base(SIDE_E, SEGMENT_INVALID));
  copy_put(copy_next, COPY_OP_FILL, 1, copy_target(0), 64'(SEGMENT_INVALID) << SEGMENT_LOG2);
  copy_next++;
  copy_error_case("invalid segment", CAUSE_SEGMENT);
  copy_good_run("run after the segment cases");

  progress("tag failure in the middle of a fill, with a fill after it");
  copy_fill(COPY_FILL_CONTEXT + 1, 0, 8, 0, 3);
  copy_fill(COPY_FILL_CONTEXT + 1, 8, 4);
  copy_error_case("tag failure at record 3", CAUSE_ABORTED);
  copy_good_run("run after the tag failure");

  progress("quarantined context");
  quarantine_context(c);
  copy_spill(c, 20, 3);
  copy_error_case("quarantine", CAUSE_QUARANTINE);
  reg_write(SIDE_E, QUARANTINE_STATUS, 32'h1 << c);
  read_back();

  progress("missing key");
  zeroize_settled(c);
  copy_spill(c, 24, 2);
  copy_error_case("missing key", CAUSE_NO_KEY);
  load_key(c, 0);
  read_back();

  progress("exhausted counter");
  reg_read(SIDE_E, ctx_key_reg(c, CTX_COUNTER_LO));
  wait_idle();
  reg_write(SIDE_E, SEAL_LIMIT_LO, 32'(env.model.seal.ctx[c].counter + 1));
  reg_write(SIDE_E, SEAL_LIMIT_HI, 32'h0);
  read_back();
  copy_spill(c, 28, 3);
  copy_error_case("exhausted counter after one record", CAUSE_EXHAUSTED);
  reg_write(SIDE_E, SEAL_LIMIT_LO, 32'hFFFF_FFFF);
  reg_write(SIDE_E, SEAL_LIMIT_HI, 32'hFFFF_FFFF);
  read_back();

  progress("completion timeout and poisoned completion of a spill source");
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd100);
  read_back();
  env.cfg[SIDE_E].error_base = copy_source(int'(copy_next)) + 64'h100;
  env.cfg[SIDE_E].error_limit = copy_source(int'(copy_next)) + 64'h200;
  env.cfg[SIDE_E].error_silent = 1;
  copy_spill(c, 32, 4);
  copy_error_case("completion timeout at record 1", CAUSE_TIMEOUT);
  env.cfg[SIDE_E].error_silent = 0;
  env.cfg[SIDE_E].error_poison = 1;
  env.cfg[SIDE_E].error_base = copy_source(int'(copy_next)) + 64'h200;
  env.cfg[SIDE_E].error_limit = copy_source(int'(copy_next)) + 64'h300;
  copy_spill(c, 40, 4);
  copy_error_case("poisoned completion at record 2", CAUSE_CPL_ERROR);
  env.cfg[SIDE_E].error_poison = 0;
  env.cfg[SIDE_E].error_status = 3'(CPL_UR);
  env.cfg[SIDE_E].error_base = copy_source(int'(copy_next));
  env.cfg[SIDE_E].error_limit = copy_source(int'(copy_next)) + 64'h100;
  copy_spill(c, 48, 2);
  copy_error_case("unsupported-request completion at record 0", CAUSE_CPL_ERROR);
  env.cfg[SIDE_E].error_status = 3'(CPL_SC);
  env.cfg[SIDE_E].error_base = '1;
  env.cfg[SIDE_E].error_limit = '0;

  // Put the producer back before the clear, since the check repeats as fetching resumes
  progress("producer beyond the ring");
  reg_write(SIDE_E, COPY_PRODUCER, 32'(copy_next + 16'd33));
  copy_wait_state(COPY_STOPPED, "producer beyond the ring");
  copy_read(COPY_STATUS, value);
  env.scoreboard.check(int'(value[7:4]) == CAUSE_FORMAT && value[31:16] == copy_next, $sformatf(
                       "producer beyond the ring: COPY_STATUS %08h, expected FORMAT at %0d", value,
                       copy_next));
  copy_read_state();
  reg_write(SIDE_E, COPY_PRODUCER, 32'(copy_next));
  reg_write(SIDE_E, COPY_ERROR_CLEAR, 32'h1);
  read_back();
  copy_wait_state(COPY_IDLE, "producer beyond the ring, cleared");
  copy_good_run("run after every error");
  copy_finish();
endtask

// Host and enclave link down, zeroize, rollover and bus master enable around engine records
task automatic test_copy_links();
  copy_setup(5);

  progress("host link down with spill and fill descriptors in flight");
  for (int d = 0; d < 4; d++) begin
    if (d % 2 == 0) copy_spill(COPY_SPILL_CONTEXT + d, 0, 16);
    else copy_fill(COPY_FILL_CONTEXT + d, 0, 16);
  end
  copy_produce();
  wait_cycles(300);
  env.set_link(SIDE_H, 0);
  wait_cycles(600);
  env.set_link(SIDE_H, 1);
  wait_cycles(200);
  copy_settle("host link down");

  progress("enclave link down with fill descriptors in flight");
  for (int d = 0; d < 3; d++) copy_fill(COPY_FILL_CONTEXT + d, 20, 16);
  copy_produce();
  wait_cycles(400);
  env.set_link(SIDE_E, 0);
  wait_cycles(600);
  env.set_link(SIDE_E, 1);
  wait_cycles(200);
  copy_reload_keys();
  copy_settle("enclave link down");

  progress("zeroize of a spill context with records in flight");
  copy_spill(COPY_SPILL_CONTEXT + 2, 40, 16);
  copy_spill(COPY_SPILL_CONTEXT + 3, 40, 16);
  copy_produce();
  wait_cycles(150);
  key_zeroize(COPY_SPILL_CONTEXT + 2);
  wait_key_ready();
  copy_settle("zeroize");
  load_key(COPY_SPILL_CONTEXT + 2, 0);

  progress("rollover with spill and fill records of both epochs in flight");
  load_key(COPY_SPILL_CONTEXT + 1, 1);
  context_key[COPY_FILL_CONTEXT + 1][1] = random_key();
  key_write(COPY_FILL_CONTEXT + 1, 1, context_key[COPY_FILL_CONTEXT + 1][1]);
  wait_key_ready();
  copy_spill(COPY_SPILL_CONTEXT + 1, 60, 16);
  copy_fill(COPY_FILL_CONTEXT + 1, 60, 16);
  copy_produce();
  wait_cycles(100);
  reg_write(SIDE_E, ctx_key_reg(COPY_SPILL_CONTEXT + 1, CTX_CONTROL), 32'h1);
  reg_write(SIDE_E, ctx_key_reg(COPY_FILL_CONTEXT + 1, CTX_CONTROL), 32'h1);
  copy_spill(COPY_SPILL_CONTEXT + 1, 80, 16);
  copy_produce();
  copy_wait_retired("rollover");

  progress("bus master enable cleared in the middle of the ring");
  for (int d = 0; d < 6; d++) copy_spill(COPY_SPILL_CONTEXT + d % 4, 100 + 8 * (d / 4), 8);
  copy_produce();
  wait_cycles(200);
  env.cfg[SIDE_E].bus_master_enable = 0;
  wait_cycles(3000);
  env.cfg[SIDE_E].bus_master_enable = 1;
  copy_wait_retired("bus master enable restored");
  copy_finish();
endtask

// Reset in the middle of a ring, and a register access and a producer write right after it
task automatic test_copy_reset();
  bit [31:0] value;
  copy_setup(5);
  for (int d = 0; d < 12; d++) begin
    if (d % 3 == 2) copy_fill(COPY_FILL_CONTEXT + d % 4, 16 * d, 8);
    else copy_spill(COPY_SPILL_CONTEXT + d % 4, 16 * d, 8);
  end
  copy_produce();
  wait_cycles(1500);
  progress("reset in the middle of the ring");
  env.cfg[SIDE_E].offer_in_reset = 1;
  reg_read(SIDE_E, COPY_STATUS);
  reg_write(SIDE_E, COPY_PRODUCER, 32'h5);
  reg_read(SIDE_E, COPY_PRODUCER);
  reg_read(SIDE_E, COPY_CONTROL);
  apply_reset(RESET_LOW_CYCLES);
  env.cfg[SIDE_E].offer_in_reset = 0;
  wait_idle();
  copy_read(COPY_RING_BASE_LO, value);
  copy_read(COPY_RING_SIZE, value);
  copy_read_state();

  progress("a fresh ring after reset");
  sealed_setup();
  copy_next = '0;
  copy_program(4);
  copy_good_run("first ring after reset");
  copy_finish();
endtask

// Spill at enclave max payload 128 with source completions split at the 64-byte RCB
task automatic test_copy_spill_mps128();
  copy_setup(5);
  set_sizes(SIDE_E, SIZE_128, SIZE_512);
  env.cfg[SIDE_E].rcb = 64;
  copy_traffic_on = 1;
  fork
    while (copy_traffic_on) begin
      while (copy_traffic_paused) @(posedge clk);
      random_access(SIDE_E, 1, ($urandom_range(1) == 0) ? 1 : 2, 128);
      random_access(SIDE_H, 1, 1, 128);
      while (env.cfg[SIDE_E].requests.size() > 4) @(posedge clk);
    end
  join_none
  for (int round = 0; round < 4; round++) begin
    for (int d = 0; d < 4; d++) copy_spill(COPY_SPILL_CONTEXT + d, 16 * round, 16, d == 3);
    copy_produce();
    copy_wait_retired($sformatf("spill round %0d at enclave max payload 128", round));
  end
  copy_traffic_on = 0;
  wait_idle();
  copy_finish();
endtask

// An enclave four-TLP record with engine spill records of its context between its pieces. The
// enclave record lies in the range of a descriptor that is not running, because a record that the
// enclave writes must not be spilled.
task automatic test_copy_spill_interleave();
  int c = COPY_SPILL_CONTEXT + 2;
  int between = 0;
  copy_setup(6);
  env.model.copy.shared_context[c] = 1;
  for (int round = 0; round < 8; round++) begin
    int spilled;
    copy_spill(c, 16 * round, 16);
    copy_produce();
    wait_cycles(60);
    for (int p = 0; p < 4; p++) begin
      spilled = env.model.copy.records_spilled;
      sealed_write(c, 16 * ((round + 4) % 8) + round, 64 * p, 64);
      wait_cycles(40);
      if (p > 0 && env.model.copy.records_spilled > spilled) between++;
    end
    copy_wait_retired($sformatf("interleave round %0d", round));
  end
  progress($sformatf("%0d enclave pieces had engine records sealed after them", between));
  env.scoreboard.check(between > 0, "no engine record of the context came between enclave pieces");
  copy_finish();
endtask

// Host link down while spill records wait in tx_order(H) under withheld posted credits
task automatic test_copy_host_down_meta();
  copy_setup(5);
  for (int round = 0; round < 2; round++) begin
    progress($sformatf("withheld host posted credits, round %0d", round));
    env.cfg[SIDE_H].withhold[0] = 1;
    env.cfg[SIDE_H].withhold[1] = 1;
    copy_spill(COPY_SPILL_CONTEXT, 32 * round, 16);
    copy_spill(COPY_SPILL_CONTEXT + 1, 32 * round, 16);
    copy_produce();
    wait_cycles(2000);
    env.set_link(SIDE_H, 0);
    env.cfg[SIDE_H].withhold[0] = 0;
    env.cfg[SIDE_H].withhold[1] = 0;
    wait_cycles(500);
    env.set_link(SIDE_H, 1);
    copy_wait_state(COPY_STOPPED, "host link down under withheld credits", 100000);
    env.scoreboard.check(env.model.copy.episode && env.model.copy.episode_cause == CAUSE_LINK_DOWN,
                         "records flushed from tx_order(H) did not fail with LINK_DOWN");
    copy_read_state();
    reg_write(SIDE_E, COPY_ERROR_CLEAR, 32'h1);
    read_back();
    copy_wait_retired("after the flush");
  end
  copy_finish();
endtask

// Host reads and enclave sealed reads arriving while the engine holds every tag and walker entry
task automatic copy_timed_wait(gva_tb_tlp tlp, int side, int limit, string what);
  int waited = 0;
  while ((tlp.eop_cycle == 0 || env.scoreboard.completion_open(side, tlp)) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  progress($sformatf("%s completed after %0d cycles", what, waited));
  env.scoreboard.check(waited < limit, $sformatf("%s not completed in %0d cycles", what, limit));
endtask

task automatic test_copy_caps();
  gva_tb_tlp tlp;
  copy_setup(6);
  sr_fill(COPY_ENCLAVE_CONTEXT, 0, 16);

  progress("host reads of enclave memory while spill sources hold every tag");
  env.cfg[SIDE_E].completion_delay_min = 2000;
  env.cfg[SIDE_E].completion_delay_max = 2000;
  for (int d = 0; d < 4; d++) copy_spill(COPY_SPILL_CONTEXT + d, 0, 16);
  copy_produce();
  wait_cycles(600);
  for (int i = 0; i < 4; i++) begin
    tlp = new_request(SIDE_H, FMT_TYPE_MRD32, 1, window_address(1, 64'h1000 + 64'(i * 64)), 16,
                      4'hF, 4'hF);
    send(SIDE_H, tlp);
    copy_timed_wait(tlp, SIDE_H, 4600, $sformatf("host read %0d beside a full tag set", i));
  end
  copy_wait_retired("spill holding the tags");
  env.cfg[SIDE_E].completion_delay_min = 4;
  env.cfg[SIDE_E].completion_delay_max = 30;

  progress("enclave sealed reads while fill reads hold every walker entry");
  env.cfg[SIDE_H].completion_delay_min = 2000;
  env.cfg[SIDE_H].completion_delay_max = 2000;
  for (int d = 0; d < 8; d++) copy_fill(COPY_FILL_CONTEXT + d % 4, 16 * (d / 4), 16);
  copy_produce();
  wait_cycles(600);
  for (int i = 0; i < 3; i++) begin
    tlp = new_request(SIDE_E, FMT_TYPE_MRD32, 4, record_address(COPY_ENCLAVE_CONTEXT, i, 0), 64,
                      4'hF, 4'hF);
    send(SIDE_E, tlp);
    copy_timed_wait(tlp, SIDE_E, 10000, $sformatf("enclave sealed read %0d beside full walkers", i));
  end
  copy_wait_retired("fill holding the walker");
  env.cfg[SIDE_H].completion_delay_min = 4;
  env.cfg[SIDE_H].completion_delay_max = 30;
  copy_finish();
endtask

// Register reads and host reads of enclave memory in every cycle around engine writes held back
task automatic test_copy_local_stamp();
  copy_setup(5);
  for (int round = 0; round < 3; round++) begin
    progress($sformatf("engine writes held by withheld enclave posted credits, round %0d", round));
    copy_fill(COPY_FILL_CONTEXT + round, 0, 16, 1);
    copy_spill(COPY_SPILL_CONTEXT + round, 0, 2, 1);
    copy_fill(COPY_FILL_CONTEXT + round, 16, 8, 1);
    copy_produce();
    wait_cycles(200 + 300 * round);
    env.cfg[SIDE_E].withhold[0] = 1;
    env.cfg[SIDE_E].withhold[1] = 1;
    for (int i = 0; i < 1500; i++) begin
      if (env.cfg[SIDE_E].requests.size() < 2) begin
        case (i % 4)
          0: reg_read(SIDE_E, COPY_RECORDS_FILLED);
          1: reg_read(SIDE_E, COPY_CONSUMER);
          2: reg_read(SIDE_E, COPY_STATUS);
          default: reg_read(SIDE_E, REG_SCRATCHPAD);
        endcase
      end
      if (env.cfg[SIDE_H].requests.size() < 2)
        read_dw(SIDE_H, 1, window_address(1, 64'h2000 + 64'((i % 64) * 16)), 4, 4'hF, 4'hF);
      @(posedge clk);
      if (i == 1000) begin
        env.cfg[SIDE_E].withhold[0] = 0;
        env.cfg[SIDE_E].withhold[1] = 0;
      end
    end
    copy_wait_retired($sformatf("local stamp round %0d", round));
  end
  copy_finish();
endtask

// Spill cycles per record and fill throughput, each alone, with a 1 us round trip on both links
task automatic test_copy_perf();
  int descriptors = COPY_PERF_RECORDS / 16;
  longint cycles;
  real per_record;
  real gbps;
  copy_setup(7);
  for (int s = 0; s < 2; s++) begin
    env.cfg[s].completion_delay_min = COPY_ROUND_TRIP - 17;
    env.cfg[s].completion_delay_max = COPY_ROUND_TRIP - 17;
    env.cfg[s].rcb = 256;
    for (int t = 0; t < 6; t++) env.cfg[s].infinite[t] = 1;
  end
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  set_sizes(SIDE_E, SIZE_256, SIZE_512);

  progress($sformatf("spill of %0d records in %0d descriptors of 4 KiB", COPY_PERF_RECORDS,
                     descriptors));
  env.model.copy.first_spill_cycle = 0;
  for (int d = 0; d < descriptors; d++) copy_spill(d % 16, 16 * (d / 16), 16);
  copy_produce();
  copy_wait_retired("spill rate", 2000000);
  cycles = env.model.copy.last_spill_cycle - env.model.copy.first_spill_cycle + 1;
  per_record = real'(cycles) / COPY_PERF_RECORDS;
  $display("copy_perf: spill %0.2f cycles per record over %0d records (goal %0.0f)", per_record,
           COPY_PERF_RECORDS, COPY_SPILL_GOAL_CYCLES);
  env.scoreboard.check(env.model.copy.records_spilled >= COPY_PERF_RECORDS &&
                       per_record <= COPY_SPILL_GOAL_CYCLES, $sformatf(
                       "spill takes %0.2f cycles per record over %0d records, goal %0.0f",
                       per_record, env.model.copy.records_spilled, COPY_SPILL_GOAL_CYCLES));

  progress("placing sealed records for the fill");
  for (int d = 0; d < descriptors; d++)
  for (int r = 0; r < 16; r++) void'(sr_make(d % 16, 16 * (d / 16) + r));
  for (int d = 0; d < descriptors; d++) begin
    copy_put(copy_next, COPY_OP_FILL, 16, copy_target(int'(copy_next)),
             copy_offset(d % 16, 16 * (d / 16)));
    copy_next++;
  end
  progress($sformatf("fill of %0d records", COPY_PERF_RECORDS));
  env.model.copy.first_fill_cycle = 0;
  copy_produce();
  copy_wait_retired("fill rate", 2000000);
  cycles = env.model.copy.last_fill_cycle - env.model.copy.first_fill_cycle + 1;
  gbps = real'(COPY_PERF_RECORDS) * 256.0 * 8.0 * 0.533 / real'(cycles);
  $display("copy_perf: fill %0.2f Gb/s over %0d records (goal %0.0f)", gbps, COPY_PERF_RECORDS,
           COPY_FILL_GOAL_GBPS);
  env.scoreboard.check(env.model.copy.records_filled >= COPY_PERF_RECORDS &&
                       gbps >= COPY_FILL_GOAL_GBPS, $sformatf(
                       "fill reaches %0.2f Gb/s over %0d records, goal %0.0f", gbps,
                       env.model.copy.records_filled, COPY_FILL_GOAL_GBPS));
  for (int s = 0; s < 2; s++) begin
    env.cfg[s].completion_delay_min = 4;
    env.cfg[s].completion_delay_max = 30;
  end
  copy_finish();
endtask

function automatic bit is_copy_test(string name);
  return name inside {"copy_spill", "copy_fill", "copy_ring_wrap", "copy_mixed", "copy_errors",
                      "copy_links", "copy_reset", "copy_spill_mps128", "copy_spill_interleave",
                      "copy_host_down_meta", "copy_caps", "copy_local_stamp", "copy_perf"};
endfunction

task automatic run_copy_test(string name);
  case (name)
    "copy_spill": test_copy_spill();
    "copy_fill": test_copy_fill();
    "copy_ring_wrap": test_copy_ring_wrap();
    "copy_mixed": test_copy_mixed();
    "copy_errors": test_copy_errors();
    "copy_links": test_copy_links();
    "copy_reset": test_copy_reset();
    "copy_spill_mps128": test_copy_spill_mps128();
    "copy_spill_interleave": test_copy_spill_interleave();
    "copy_host_down_meta": test_copy_host_down_meta();
    "copy_caps": test_copy_caps();
    "copy_local_stamp": test_copy_local_stamp();
    "copy_perf": test_copy_perf();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
