// Outbound sealing, key port and key state tests

localparam int SEALED_FIRST_SEGMENT = 32;
localparam bit [63:0] METADATA_HIGH_BASE = 64'h0000_0003_0000_0000;
localparam bit [63:0] METADATA_LOW_BASE = 64'h0000_0000_7000_0000;
localparam int METADATA_LOG2 = 20;
localparam int SEALED_RECORDS_PER_SEGMENT = 1 << (SEGMENT_LOG2 - 8);

logic [255:0] context_key[SEAL_CONTEXTS][2];

function automatic logic [255:0] random_key();
  logic [255:0] key;
  for (int i = 0; i < 8; i++) key[32*i+:32] = $urandom();
  return key;
endfunction

function automatic int sealed_segment(int c);
  return SEALED_FIRST_SEGMENT + c;
endfunction

// Address of a byte of record r of context c on side E
function automatic bit [63:0] record_address(int c, int r, int offset);
  return segment_address(sealed_segment(c), 64'(r * 256 + offset));
endfunction

task automatic set_metadata(bit [63:0] base, int size_log2);
  reg_write(SIDE_E, 14'h428, base[31:0]);
  reg_write(SIDE_E, 14'h42C, base[63:32]);
  reg_write(SIDE_E, 14'h430, 32'(size_log2) << 8);
endtask

task automatic set_salts(int c, bit [31:0] send_salt, bit [31:0] receive_salt);
  reg_write(SIDE_E, ctx_key_reg(c, CTX_SALT_SEND), send_salt);
  reg_write(SIDE_E, ctx_key_reg(c, CTX_SALT_RECEIVE), receive_salt);
endtask

task automatic load_key(int c, int slot);
  context_key[c][slot] = random_key();
  key_write(c, slot, context_key[c][slot]);
  wait_key_ready();
endtask

// Zeroize and wait until no later TLP can see the old key state
task automatic zeroize_settled(int c);
  key_zeroize(c);
  wait_key_ready();
  wait_cycles(ZEROIZE_MARGIN);
  read_back();
endtask

task automatic restore_counter(int c, bit [63:0] value);
  reg_write(SIDE_E, ctx_key_reg(c, CTX_COUNTER_LO), value[31:0]);
  reg_write(SIDE_E, ctx_key_reg(c, CTX_COUNTER_HI), value[63:32]);
endtask

// Windows, sealed segments for all contexts, metadata region, salts and keys
task automatic sealed_setup(bit keys = 1);
  gcm_self_check();
  setup_windows();
  progress("programming sealed segments, metadata region and salts");
  for (int c = 0; c < SEAL_CONTEXTS; c++)
  set_sealed_segment(sealed_segment(c), c, segment_base(SIDE_E, sealed_segment(c)), 1, 1, 0);
  set_metadata(METADATA_HIGH_BASE, METADATA_LOG2);
  for (int c = 0; c < SEAL_CONTEXTS; c++) set_salts(c, 32'h5E00_0000 | 32'(c), 32'hAE00_0000 | 32'(c));
  set_sizes(SIDE_E, SIZE_512, SIZE_512);
  read_back();
  read_seal_registers();
  if (keys) begin
    progress("loading a key into slot 0 of every context");
    for (int c = 0; c < SEAL_CONTEXTS; c++) load_key(c, 0);
    read_back();
  end
  wait_idle();
endtask

// One sealed write of some DWs at a record offset
function automatic gva_tb_tlp sealed_tlp(int c, int r, int offset, int bytes);
  gva_tb_tlp tlp = new_request(SIDE_E, FMT_TYPE_MWR32, 4, record_address(c, r, offset), bytes / 4,
                               4'hF, (bytes > 4) ? 4'hF : 4'h0);
  fill(tlp, bytes / 4);
  return tlp;
endfunction

task automatic sealed_write(int c, int r, int offset, int bytes);
  send(SIDE_E, sealed_tlp(c, r, offset, bytes));
endtask

// Random split of a record into 64-byte multiples
function automatic void random_pieces(int max_pieces, ref int pieces[$]);
  int left = 4;
  pieces.delete();
  while (left > 0) begin
    int units = $urandom_range(left, 1);
    if (pieces.size() + 1 == max_pieces) units = left;
    pieces.push_back(units * 64);
    left -= units;
  end
endfunction

task automatic sealed_record(int c, int r, int pieces[$]);
  int offset = 0;
  foreach (pieces[i]) begin
    sealed_write(c, r, offset, pieces[i]);
    offset += pieces[i];
  end
endtask

task automatic plain_write_mix();
  int bar = ($urandom_range(1) == 0) ? 1 : 2;
  random_access(SIDE_E, 1, bar, 256);
endtask

// Reset values of the global sealed-path registers and the salts, from both sides
task automatic read_seal_registers();
  bit [13:0] globals[12] = '{VECTOR_SEAL, SEAL_EVENT, SEAL_EVENT_MASK, SEAL_GRACE, SEAL_LIMIT_LO,
                             SEAL_LIMIT_HI, KEY_REFUSAL, KEY_STATUS, HOLD_TIMEOUT,
                             QUARANTINE_THRESHOLD, QUARANTINE_STATUS, HOLD_STATUS};
  foreach (globals[i]) begin
    reg_read(SIDE_E, globals[i]);
    reg_read(SIDE_H, globals[i]);
  end
  for (int c = 0; c < SEAL_CONTEXTS; c++) begin
    reg_read(SIDE_E, ctx_key_reg(c, CTX_SALT_SEND), 2);
    reg_read(SIDE_H, ctx_key_reg(c, CTX_SALT_SEND), 2);
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_REPLAY_MARK_LO), 2);
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_REPLAY_STATUS));
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_QUARANTINE_FAILS));
  end
  wait_idle();
endtask

// Counters, key state and events of every context
task automatic read_seal_state();
  reg_read(SIDE_E, KEY_STATUS);
  reg_read(SIDE_E, KEY_REFUSAL);
  reg_read(SIDE_E, SEAL_EVENT);
  for (int c = 0; c < SEAL_CONTEXTS; c++) begin
    reg_read(SIDE_E, ctx_key_reg(c, CTX_EPOCH));
    reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
    reg_read(SIDE_E, ctx_key_reg(c, CTX_COUNTER_LO), 2);
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_DROP_COUNT));
  end
  for (int e = 0; e < 16; e++) reg_read(SIDE_E, 14'h200 + 14'(4 * e));
  wait_idle();
endtask

// Records of every context, one to four TLPs, plain writes mixed in
task automatic test_sealed_out();
  size_code_e sizes[3] = '{SIZE_128, SIZE_256, SIZE_512};
  int pieces[$];
  sealed_setup();
  foreach (sizes[m]) begin
    set_sizes(SIDE_H, sizes[m], SIZE_512);
    set_noise(15, 70, 80);
    env.cfg[SIDE_H].window[0] = 4 + $urandom_range(8);
    env.cfg[SIDE_H].window[1] = 48 + $urandom_range(64);
    env.cfg[SIDE_H].credit_return_delay = $urandom_range(20);
    progress($sformatf("host max payload %0d, one-TLP records", env.cfg[SIDE_H].mps_bytes()));
    for (int c = 0; c < SEAL_CONTEXTS; c++) begin
      pieces = '{256};
      sealed_record(c, $urandom_range(SEALED_RECORDS_PER_SEGMENT - 1), pieces);
      if ($urandom_range(2) == 0) plain_write_mix();
    end
    progress($sformatf("host max payload %0d, four-TLP records", env.cfg[SIDE_H].mps_bytes()));
    for (int c = 0; c < SEAL_CONTEXTS; c++) begin
      pieces = '{64, 64, 64, 64};
      sealed_record(c, $urandom_range(SEALED_RECORDS_PER_SEGMENT - 1), pieces);
      if ($urandom_range(2) == 0) plain_write_mix();
    end
    progress($sformatf("host max payload %0d, random splits", env.cfg[SIDE_H].mps_bytes()));
    for (int i = 0; i < 48; i++) begin
      random_pieces(4, pieces);
      sealed_record($urandom_range(SEAL_CONTEXTS - 1), $urandom_range(
                    SEALED_RECORDS_PER_SEGMENT - 1), pieces);
      if ($urandom_range(3) == 0) plain_write_mix();
    end
    wait_idle(60000);
    read_seal_state();
  end

  // Metadata below 4 GiB goes out with a 3DW header
  progress("metadata region below 4 GiB");
  set_metadata(METADATA_LOW_BASE, 16);
  read_back();
  for (int i = 0; i < 32; i++) begin
    random_pieces(4, pieces);
    sealed_record(i % SEAL_CONTEXTS, $urandom_range(SEALED_RECORDS_PER_SEGMENT - 1), pieces);
  end
  wait_idle(60000);

  // Enclave sealed reads of records that may never have been sealed, and a refused host read
  progress("sealed reads");
  for (int c = 0; c < 4; c++) read_dw(SIDE_E, 4, record_address(c, 1, 0), 16, 4'hF, 4'hF);
  read_dw(SIDE_H, 4, segment_address(SEGMENT_SEALED, 64'h100), 4, 4'hF, 4'hF);
  wait_idle();
  read_seal_state();
  progress($sformatf("%0d records sealed, %0d abandoned", env.model.seal.records_sealed,
                     env.model.seal.records_abandoned));
endtask

// A four-TLP record interleaved TLP by TLP with another context's record
task automatic test_sealed_interleave();
  sealed_setup();
  set_noise(10, 75, 100);
  for (int round = 0; round < 12; round++) begin
    int a = $urandom_range(SEAL_CONTEXTS - 1);
    int b = (a + 1 + $urandom_range(SEAL_CONTEXTS - 2)) % SEAL_CONTEXTS;
    int ra = $urandom_range(SEALED_RECORDS_PER_SEGMENT - 1);
    int rb = $urandom_range(SEALED_RECORDS_PER_SEGMENT - 1);
    set_sizes(SIDE_H, (round % 3 == 0) ? SIZE_128 : (round % 3 == 1) ? SIZE_256 : SIZE_512,
              SIZE_512);
    progress($sformatf("context %0d record %0d against context %0d record %0d", a, ra, b, rb));
    if (round % 2 == 0) begin
      // Four TLPs each, alternating
      for (int k = 0; k < 4; k++) begin
        sealed_write(a, ra, 64 * k, 64);
        sealed_write(b, rb, 64 * k, 64);
      end
    end else begin
      // One-TLP records of b between the TLPs of a
      for (int k = 0; k < 4; k++) begin
        sealed_write(a, ra, 64 * k, 64);
        sealed_write(b, (rb + k) % SEALED_RECORDS_PER_SEGMENT, 0, 256);
        if (k == 1) plain_write_mix();
      end
    end
    wait_idle();
  end
  read_seal_state();
endtask

// Drop of a sealed write with its counters, log and event
task automatic drop_case(gva_tb_tlp tlp);
  reg_write(SIDE_E, 14'h070, 32'h8000_0000);
  send(SIDE_E, tlp);
  wait_idle();
  reg_read(SIDE_E, 14'h070);
  reg_read(SIDE_E, 14'h080, 2);
  reg_read(SIDE_E, 14'h088, 2);
  reg_read(SIDE_E, SEAL_EVENT);
  reg_read(SIDE_E, 14'h200 + 14'(4 * EVENT_SEALED_DROP), 2);
  for (int c = 0; c < SEAL_CONTEXTS; c++) reg_read(SIDE_E, ctx_seal_reg(c, CTX_DROP_COUNT));
  wait_idle();
endtask

task automatic test_sealed_drops();
  gva_tb_tlp tlp;
  int c = 5;
  int r = 7;
  sealed_setup();

  // Unmask every sealed-path event on a vector of its own
  reg_write(SIDE_E, VECTOR_SEAL, 32'd11);
  reg_write(SIDE_E, SEAL_EVENT_MASK, 32'h0);
  read_back();

  progress("poisoned TLP at the start and inside a record");
  tlp = sealed_tlp(c, r, 0, 256);
  tlp.ep = 1;
  drop_case(tlp);
  sealed_write(c, r, 0, 64);
  sealed_write(c, r, 64, 64);
  tlp = sealed_tlp(c, r, 128, 64);
  tlp.ep = 1;
  drop_case(tlp);
  // The record was abandoned, so its last TLP has nothing to continue
  drop_case(sealed_tlp(c, r, 192, 64));

  progress("rule breaks keep the open record");
  sealed_write(c, r + 1, 0, 64);
  drop_case(sealed_tlp(c, r + 1, 96, 64));
  drop_case(sealed_tlp(c, r + 1, 64, 32));
  drop_case(sealed_tlp(c, r + 1, 192, 128));
  tlp = sealed_tlp(c, r + 1, 64, 64);
  tlp.first_be = 4'hE;
  drop_case(tlp);
  tlp = sealed_tlp(c, r + 1, 64, 64);
  tlp.last_be = 4'h7;
  drop_case(tlp);
  sealed_write(c, r + 1, 64, 192);
  wait_idle();

  progress("no key and equal salts");
  zeroize_settled(c);
  drop_case(sealed_tlp(c, r + 2, 0, 256));
  load_key(c, 0);
  set_salts(c, 32'h1234_5678, 32'h1234_5678);
  read_back();
  drop_case(sealed_tlp(c, r + 2, 0, 256));
  set_salts(c, 32'h1234_5678, 32'h8765_4321);
  read_back();
  sealed_write(c, r + 2, 0, 256);
  wait_idle();

  progress("exhaustion limit");
  reg_write(SIDE_E, SEAL_LIMIT_HI, 32'h0);
  reg_write(SIDE_E, SEAL_LIMIT_LO, 32'(env.model.seal.ctx[c].counter + 1));
  read_back();
  sealed_write(c, r + 3, 0, 256);
  wait_idle();
  drop_case(sealed_tlp(c, r + 4, 0, 256));
  reg_write(SIDE_E, SEAL_LIMIT_LO, 32'hFFFF_FFFF);
  reg_write(SIDE_E, SEAL_LIMIT_HI, 32'hFFFF_FFFF);
  read_back();

  progress("a new record abandons the open one");
  sealed_write(c, r + 5, 0, 64);
  sealed_write(c, r + 5, 64, 64);
  sealed_write(c, r + 6, 0, 128);
  drop_case(sealed_tlp(c, r + 5, 128, 128));
  sealed_write(c, r + 6, 128, 128);
  wait_idle();

  progress("TLPs that continue no record");
  sealed_write(c, r + 7, 0, 64);
  drop_case(sealed_tlp(c, r + 8, 64, 64));
  drop_case(sealed_tlp(c, r + 7, 128, 64));
  sealed_write(c, r + 7, 64, 64);
  sealed_write(c, r + 7, 128, 128);
  wait_idle();

  progress("quarantined context");
  quarantine_context(c);
  drop_case(sealed_tlp(c, r + 9, 0, 256));
  sealed_write(c + 1, r, 0, 256);
  wait_idle();
  reg_write(SIDE_E, QUARANTINE_STATUS, 32'(1) << c);
  read_back();
  sealed_write(c, r + 9, 0, 256);
  wait_idle();

  // Seal records while the host link is down: each takes its counter, and each data and
  // metadata write counts LINK_DOWN_DROP on side E
  progress("records sealed while the host link is down");
  env.set_link(SIDE_H, 0);
  wait_cycles(50);
  sealed_write(c + 2, r, 0, 256);
  sealed_write(c + 2, r + 1, 0, 128);
  sealed_write(c + 2, r + 1, 128, 128);
  wait_idle();
  read_seal_state();
  env.set_link(SIDE_H, 1);
  wait_cycles(50);
  sealed_write(c + 2, r + 2, 0, 256);
  wait_idle();

  reg_write(SIDE_E, SEAL_EVENT, 32'h1F);
  read_seal_state();
endtask

// Quarantine a context with one inbound record that fails its tag check
task automatic quarantine_context(int c);
  int segment = SEGMENT_SEALED;
  int record = 3;
  bit [63:0] lower = (64'(segment) << SEGMENT_LOG2) | 64'(record * 256);
  bit [63:0] index = lower >> 8;
  gva_tb_tlp tlp;
  set_segment(SIDE_H, segment, {4'(c), 8'h0F}, segment_base(SIDE_H, segment));
  reg_write(SIDE_E, QUARANTINE_THRESHOLD, 32'd1);
  read_back();
  tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, BAR_BASE[4] | lower, 64, 4'hF, 4'hF);
  fill(tlp, 64);
  send(SIDE_H, tlp);
  tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, BAR_BASE[4] | (64'h1 << (LUT_LOG2 - 1)) |
                    (64'd32 * index), 8, 4'hF, 4'hF);
  fill(tlp, 8);
  send(SIDE_H, tlp);
  wait_idle();
  wait_cycles(2000);
  reg_read(SIDE_E, QUARANTINE_STATUS);
  reg_read(SIDE_E, ctx_seal_reg(c, CTX_QUARANTINE_FAILS));
  reg_read(SIDE_E, ctx_seal_reg(c, CTX_TAG_FAIL_COUNT));
  reg_write(SIDE_E, QUARANTINE_THRESHOLD, 32'd16);
  read_back();
  wait_idle();
endtask

// Inbound record of context c sealed with its receive salt, which the inbound model follows
task automatic inbound_record(int c, int segment, int r, int slot, bit [63:0] counter,
                              bit [31:0] epoch);
  bit [63:0] lower = (64'(segment) << SEGMENT_LOG2) | 64'(r * 256);
  bit [63:0] index = lower >> 8;
  logic [7:0] plaintext[256];
  logic [7:0] ciphertext[256];
  logic [7:0] metadata[32];
  logic [127:0] tag;
  gva_tb_tlp data;
  gva_tb_tlp meta;
  for (int i = 0; i < 256; i++) plaintext[i] = 8'($urandom());
  gcm_seal_record(context_key[c][slot], env.model.seal.ctx[c].salt_receive, counter, index, 4'(c),
                  epoch, plaintext, ciphertext, tag);
  gcm_metadata(counter, epoch, tag, metadata);
  data = new_request(SIDE_H, FMT_TYPE_MWR32, 4, BAR_BASE[4] | lower, 64, 4'hF, 4'hF);
  for (int i = 0; i < 64; i++)
  data.payload.push_back({ciphertext[4*i+3], ciphertext[4*i+2], ciphertext[4*i+1], ciphertext[4*i]});
  meta = new_request(SIDE_H, FMT_TYPE_MWR32, 4, BAR_BASE[4] | (64'h1 << (LUT_LOG2 - 1)) |
                     (64'd32 * index), 8, 4'hF, 4'hF);
  for (int i = 0; i < 8; i++)
  meta.payload.push_back({metadata[4*i+3], metadata[4*i+2], metadata[4*i+1], metadata[4*i]});
  send(SIDE_H, data);
  send(SIDE_H, meta);
endtask

// Key refusals, load time, rollover, exhaustion, restore, zeroize and link events
task automatic test_sealed_keys();
  int c = 2;
  int pieces[$];
  bit [63:0] counter;
  sealed_setup();
  reg_write(SIDE_E, SEAL_EVENT_MASK, 32'h1E);
  reg_write(SIDE_E, VECTOR_SEAL, 32'd12);
  read_back();

  progress("refused write to the active slot");
  key_write(c, 0, random_key());
  wait_key_ready();
  reg_read(SIDE_E, KEY_REFUSAL);
  reg_read(SIDE_E, SEAL_EVENT);
  wait_idle();
  reg_write(SIDE_E, KEY_REFUSAL, 32'h8000_0000);
  reg_write(SIDE_E, SEAL_EVENT, 32'h1);
  reg_read(SIDE_E, KEY_REFUSAL);

  progress("rollover with a record in flight");
  reg_write(SIDE_E, SEAL_GRACE, 32'd20);
  load_key(c, 1);
  read_back();
  sealed_write(c, 10, 0, 64);
  sealed_write(c, 10, 64, 64);
  wait_idle();
  reg_write(SIDE_E, ctx_key_reg(c, CTX_CONTROL), 32'h1);
  read_back();
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
  reg_read(SIDE_E, ctx_key_reg(c, CTX_EPOCH));
  wait_idle();
  sealed_write(c, 10, 128, 128);
  wait_idle();
  read_back();
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
  reg_read(SIDE_E, ctx_key_reg(c, CTX_EPOCH));
  sealed_write(c, 11, 0, 256);
  wait_idle();

  progress("refused write to the previous slot in its grace period");
  key_write(c, 0, random_key());
  wait_key_ready();
  reg_read(SIDE_E, KEY_REFUSAL);
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
  wait_idle();
  reg_write(SIDE_E, KEY_REFUSAL, 32'h8000_0000);
  wait_cycles(20 * 533 * 5 / 4 + 2000);
  progress("write to the previous slot after its grace period");

  // Finish the status read before the key write, which would otherwise overtake it
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
  read_back();
  load_key(c, 0);
  reg_read(SIDE_E, KEY_REFUSAL);
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
  wait_idle();
  progress("two key writes back to back");
  key_write(13, 1, random_key());
  key_write(14, 1, random_key());
  wait_key_ready();
  $display("%s: worst time from a key write to the next transfer %0d cycles (bound %0d)", test_name,
           key_load_worst, KEY_LOAD_CYCLES + KEY_READY_CYCLES);

  progress("refused write to a slot whose record waits for release");
  held_slot_refusal(6);

  progress("exhaustion at one below the limit and at the limit");
  counter = env.model.seal.ctx[c].counter;
  reg_write(SIDE_E, SEAL_LIMIT_LO, 32'(counter + 2));
  reg_write(SIDE_E, SEAL_LIMIT_HI, 32'((counter + 2) >> 32));
  read_back();
  sealed_write(c, 12, 0, 256);
  wait_idle();
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
  sealed_write(c, 13, 0, 256);
  wait_idle();
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
  sealed_write(c, 14, 0, 256);
  wait_idle();
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
  reg_read(SIDE_E, SEAL_EVENT);
  reg_write(SIDE_E, SEAL_LIMIT_LO, 32'hFFFF_FFFF);
  reg_write(SIDE_E, SEAL_LIMIT_HI, 32'hFFFF_FFFF);
  read_back();

  progress("counter restore never lowers the counter");
  counter = env.model.seal.ctx[c].counter;
  restore_counter(c, counter - 1);
  reg_read(SIDE_E, ctx_key_reg(c, CTX_COUNTER_LO), 2);
  restore_counter(c, 64'h0000_0001_0000_0000 | 64'(counter));
  reg_read(SIDE_E, ctx_key_reg(c, CTX_COUNTER_LO), 2);
  read_back();
  sealed_write(c, 15, 0, 256);
  restore_counter(c, 64'h0);
  wait_idle();
  reg_read(SIDE_E, ctx_key_reg(c, CTX_COUNTER_LO), 2);
  wait_idle();

  progress("zeroize while a sealed TLP leaves");
  set_noise(0, 8, 100);
  sealed_write(c, 16, 0, 256);
  for (int r = 40; r < 43; r++) sealed_write(c, r, 0, 256);
  for (int i = 0; i < 5000 && !u_ctl_h.tx_in_tlp; i++) @(posedge clk);
  key_zeroize(c);
  wait_key_ready();
  wait_cycles(ZEROIZE_MARGIN);
  set_noise(0, 100, 100);
  wait_idle();
  restore_counter(c, env.model.seal.ctx[c].counter + 8);
  read_back();
  read_seal_state();

  progress("zeroize inside a four-TLP record");
  load_key(c, env.model.seal.ctx[c].active);
  read_back();
  sealed_write(c, 17, 0, 64);
  sealed_write(c, 17, 64, 64);
  wait_idle();
  zeroize_settled(c);
  sealed_write(c, 17, 128, 64);
  sealed_write(c, 17, 192, 64);
  wait_idle();
  load_key(c, env.model.seal.ctx[c].active);
  read_back();
  sealed_write(c, 18, 0, 256);
  wait_idle();
  read_seal_state();

  progress("enclave link down and up keeps the counter");
  for (int k = 0; k < 4; k++) begin
    pieces = '{64, 64, 128};
    sealed_record(k, 20, pieces);
  end
  wait_idle();
  env.set_link(SIDE_E, 0);
  wait_cycles(LINK_ZEROIZE_CYCLES + 40);
  reg_read(SIDE_H, 14'h050);
  wait_idle();
  env.set_link(SIDE_E, 1);
  wait_cycles(100);
  read_back();
  reg_read(SIDE_E, KEY_STATUS);
  wait_idle();
  for (int k = 0; k < 4; k++) begin
    int slot = env.model.seal.ctx[k].active;
    key_write(k, slot, context_key[k][slot]);
    wait_key_ready();
  end
  read_back();
  for (int k = 0; k < 4; k++) sealed_write(k, 21, 0, 256);
  wait_idle();
  read_seal_state();

  progress("a context with equal salts seals nothing");
  set_salts(9, 32'hC0DE_0009, 32'hC0DE_0009);
  read_back();
  sealed_write(9, 3, 0, 256);
  wait_idle();
  reg_read(SIDE_E, ctx_key_reg(9, CTX_COUNTER_LO), 2);
  set_salts(9, 32'hC0DE_0009, 32'hD0DE_0009);
  read_back();
  sealed_write(9, 3, 0, 256);
  wait_idle();
  read_seal_state();
endtask

// A verified record that cannot leave holds its slot past the grace period
task automatic held_slot_refusal(int c);
  int segment = 52;
  set_segment(SIDE_H, segment, {4'(c), 8'h0F}, segment_base(SIDE_H, segment));
  reg_write(SIDE_E, SEAL_GRACE, 32'd2);
  load_key(c, 1);
  read_back();
  wait_idle();

  // Hold back posted credits of E, so the releases back up into the hold buffers and no register
  // read can complete
  env.cfg[SIDE_E].window[0] = 0;
  wait_cycles(20);
  for (int r = 0; r < 6; r++)
  inbound_record(c, segment, r, 0, 64'(100 + r), env.model.seal.ctx[c].epoch);
  wait_cycles(4000);
  reg_write(SIDE_E, ctx_key_reg(c, CTX_CONTROL), 32'h1);
  wait_cycles(2 * 533 * 5 / 4 + 3000);
  key_write(c, 0, random_key());
  wait_key_ready();

  // Let the release go, then the slot may be written
  env.cfg[SIDE_E].window[0] = 16;
  wait_idle();
  reg_read(SIDE_E, KEY_REFUSAL);
  reg_read(SIDE_E, ctx_key_reg(c, CTX_HOLDS));
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
  wait_idle();
  reg_write(SIDE_E, KEY_REFUSAL, 32'h8000_0000);
  load_key(c, 0);
  reg_read(SIDE_E, KEY_REFUSAL);
  wait_idle();
endtask

// Reset in the middle of sealed traffic
task automatic test_sealed_reset();
  int pieces[$];
  sealed_setup();
  set_noise(10, 70, 90);
  for (int round = 0; round < 2; round++) begin
    progress($sformatf("sealed traffic before reset %0d", round));
    for (int i = 0; i < 24; i++) begin
      random_pieces(4, pieces);
      sealed_record(i % SEAL_CONTEXTS, i, pieces);
      if (i % 5 == 0) plain_write_mix();
    end
    wait_cycles(300 + 111 * round);
    progress("reset");
    @(negedge clk);
    rst_n = 1'b0;
    env.reset();
    wait_cycles(5);

    // Offered in the first cycle after reset
    sealed_write(3, 1, 0, 256);
    fork
      key_write(3, 0, context_key[3][0]);
    join_none
    @(negedge clk);
    rst_n = 1'b1;
    wait fork;
    wait_key_ready();
    wait_idle();
    reg_read(SIDE_E, ctx_key_reg(3, CTX_KEY_STATUS));
    reg_read(SIDE_E, ctx_key_reg(3, CTX_COUNTER_LO), 2);
    reg_read(SIDE_E, KEY_STATUS);
    wait_idle();

    // Restore the counters before the old keys are used again
    setup_windows();
    for (int c = 0; c < SEAL_CONTEXTS; c++)
    set_sealed_segment(sealed_segment(c), c, segment_base(SIDE_E, sealed_segment(c)), 1, 1, 0);
    set_metadata(METADATA_HIGH_BASE, METADATA_LOG2);
    for (int c = 0; c < SEAL_CONTEXTS; c++) begin
      set_salts(c, 32'h5E00_0000 | 32'(c), 32'hAE00_0000 | 32'(c));
      restore_counter(c, 64'h1000 * (round + 1));
    end
    read_back();
    for (int c = 0; c < SEAL_CONTEXTS; c++) begin
      if (c != 3) key_write(c, 0, context_key[c][0]);
      wait_key_ready();
    end
    read_back();
  end
  for (int i = 0; i < 24; i++) begin
    random_pieces(4, pieces);
    sealed_record(i % SEAL_CONTEXTS, i + 40, pieces);
  end
  wait_idle();
  read_seal_state();
endtask

// Throughput of sealed records, and plain latency beside them
task automatic sealed_rate(string label, int records, int pieces_per_record);
  int pieces[$];
  int tx_start;
  int tx_count;
  longint first_tx;
  longint last_tx;
  real rate;
  for (int i = 0; i < pieces_per_record; i++) pieces.push_back(256 / pieces_per_record);
  wait_idle();
  tx_start = u_ctl_h.tx_first_beat_cycle.size();
  u_ctl_h.tx_idle_between = 0;
  for (int i = 0; i < records; i++) begin
    sealed_record(i % SEAL_CONTEXTS, (i / SEAL_CONTEXTS) % SEALED_RECORDS_PER_SEGMENT, pieces);
    if (i % 200 == 199) progress($sformatf("%s: %0d records queued", label, i + 1));
    while (env.cfg[SIDE_E].requests.size() > 64) @(posedge clk);
  end
  wait_idle(200000);
  tx_count = u_ctl_h.tx_first_beat_cycle.size() - tx_start;
  env.scoreboard.check(tx_count == records * (pieces_per_record + 1), $sformatf(
                       "%s: %0d TLPs on H TX, expected %0d",
                       label,
                       tx_count,
                       records * (pieces_per_record + 1)
                       ));
  if (tx_count == 0) return;
  first_tx = u_ctl_h.tx_first_beat_cycle[tx_start];
  last_tx = u_ctl_h.tx_eop_cycle[$];
  rate = real'(last_tx - first_tx + 1) / records;
  $display("sealed_perf: outbound %s %0.2f cycles per record (target 24), %0d idle cycles on H TX",
           label, rate, u_ctl_h.tx_idle_between);
  env.scoreboard.check(rate <= 24.0, $sformatf(
                       "%s sealing takes %0.2f cycles per record, over 24", label, rate));
endtask

task automatic test_sealed_perf();
  int count = 64;
  int idle;
  longint latency;
  longint worst = 0;
  int rx_start;
  int tx_start;
  sealed_setup();
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  for (int t = 0; t < 6; t++) env.cfg[SIDE_H].infinite[t] = 1;
  set_noise(0, 100, 100);
  sealed_rate("one-TLP", 2000, 1);
  sealed_rate("four-TLP", 2000, 4);

  // Plain writes with sealed keys loaded and sealed records just drained
  progress($sformatf("%0d back-to-back 256-byte plain writes", count));
  rx_start = u_ctl_e.rx_sop_cycle.size();
  tx_start = u_ctl_h.tx_first_beat_cycle.size();
  for (int i = 0; i < count; i++)
  write_dw(SIDE_E, 1, window_address(1, 64'h4_0000 + 64'(i * 256)), 64, 4'hF, 4'hF);
  wait_idle();
  for (int i = 0; i < count; i++) begin
    latency = u_ctl_h.tx_first_beat_cycle[tx_start+i] - u_ctl_e.rx_sop_cycle[rx_start+i];
    if (latency > worst) worst = latency;
  end
  idle = int'(u_ctl_h.tx_eop_cycle[tx_start+count-1] - u_ctl_h.tx_first_beat_cycle[tx_start] + 1) -
      count * 17;
  $display("sealed_perf: plain write first-beat latency worst %0d cycles (target 12)", worst);
  $display("sealed_perf: %0d idle cycles between back-to-back plain writes (target 0)", idle);
  env.scoreboard.check(worst <= 12, $sformatf("plain first-beat latency %0d over 12", worst));
  env.scoreboard.check(idle == 0, $sformatf("%0d idle cycles between plain writes", idle));
endtask

// A piece that fails on output ends its own record, and the next record of the context is sealed
task automatic test_sealed_failed_piece();
  gva_tb_tlp tlp;
  int c = 7;
  int payload_dw[4] = '{20, 24, 12, 20};
  sealed_setup();
  reg_write(SIDE_E, counter_reg(EVENT_MALFORMED), 32'h0);
  reg_write(SIDE_E, counter_reg(EVENT_ZEROIZE_DISCARD), 32'h0);
  read_back();

  for (int round = 0; round < 4; round++) begin
    progress($sformatf("round %0d: a middle piece of %0d DW for 16, the next record behind it", round,
                       payload_dw[round]));

    // Hold H TX so that the next record is queued when the long piece reaches the output
    env.cfg[SIDE_H].tx_ready_pct = 0;
    sealed_write(c, 20 + 2 * round, 0, 64);
    tlp = new_request(SIDE_E, FMT_TYPE_MWR32, 4, record_address(c, 20 + 2 * round, 64), 16, 4'hF,
                      4'hF);
    fill(tlp, payload_dw[round]);
    send(SIDE_E, tlp);
    if (round >= 2) sealed_write(c + 1, 20 + 2 * round, 0, 256);
    sealed_write(c, 21 + 2 * round, 0, 256);
    wait_cycles(200 + 40 * round);
    env.cfg[SIDE_H].tx_ready_pct = 100;
    wait_idle();

    // Check counters, drops and key state of both contexts
    reg_read(SIDE_E, counter_reg(EVENT_MALFORMED));
    reg_read(SIDE_E, counter_reg(EVENT_ZEROIZE_DISCARD));
    reg_read(SIDE_E, counter_reg(EVENT_SEALED_DROP));
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_DROP_COUNT));
    reg_read(SIDE_E, ctx_seal_reg(c + 1, CTX_DROP_COUNT));
    reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
    reg_read(SIDE_E, ctx_key_reg(c, CTX_COUNTER_LO), 2);
    wait_idle();
  end

  // Leave the next record open across the failure, and finish it afterwards
  for (int round = 0; round < 2; round++) begin
    progress($sformatf("next record open across a middle piece of %0d DW for 16", payload_dw[round]));
    env.cfg[SIDE_H].tx_ready_pct = 0;
    sealed_write(c, 40 + 2 * round, 0, 64);
    tlp = new_request(SIDE_E, FMT_TYPE_MWR32, 4, record_address(c, 40 + 2 * round, 64), 16, 4'hF,
                      4'hF);
    fill(tlp, payload_dw[round]);
    send(SIDE_E, tlp);
    sealed_write(c, 41 + 2 * round, 0, 128);
    wait_cycles(200);
    env.cfg[SIDE_H].tx_ready_pct = 100;
    wait_idle();
    sealed_write(c, 41 + 2 * round, 128, 128);
    wait_idle();
    reg_read(SIDE_E, counter_reg(EVENT_ZEROIZE_DISCARD));
    reg_read(SIDE_E, counter_reg(EVENT_SEALED_DROP));
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_DROP_COUNT));
    reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
    wait_idle();
  end

  progress("the context seals on after the failed pieces");
  sealed_write(c, 30, 0, 128);
  sealed_write(c, 30, 128, 128);
  wait_idle();
  read_seal_state();
endtask

function automatic bit sealed_test_known(string name);
  return name inside {"sealed_out", "sealed_interleave", "sealed_drops", "sealed_keys",
                      "sealed_reset", "sealed_perf", "sealed_failed_piece"};
endfunction

task automatic run_sealed_test(string name);
  case (name)
    "sealed_out": test_sealed_out();
    "sealed_interleave": test_sealed_interleave();
    "sealed_drops": test_sealed_drops();
    "sealed_keys": test_sealed_keys();
    "sealed_reset": test_sealed_reset();
    "sealed_perf": test_sealed_perf();
    "sealed_failed_piece": test_sealed_failed_piece();
    default: ;
  endcase
endtask
