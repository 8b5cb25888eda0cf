// Inbound sealed-record tests

localparam int IN_RECORDS_PER_SEGMENT = 1 << (SEGMENT_LOG2 - 8);
localparam bit [63:0] IN_APERTURE = 64'h1 << (LUT_LOG2 - 1);
localparam int IN_PERF_RECORDS = 2000;
localparam bit [63:0] IN_METADATA_BASE = 64'h0000_0000_3000_0000;
localparam int IN_METADATA_LOG2 = 22;
localparam int IN_STALL_RECORDS = 64;

// Record as the host seals it
class gva_tb_host_record;
  int context_id;
  int segment;
  int number;
  bit [63:0] counter;
  bit [31:0] epoch;
  bit [255:0] key;
  bit [31:0] salt;
  logic [7:0] plaintext[256];
  logic [7:0] ciphertext[256];
  logic [127:0] tag;
  logic [7:0] metadata[32];

  function bit [63:0] index();
    return 64'(segment) * 64'(IN_RECORDS_PER_SEGMENT) + 64'(number);
  endfunction
endclass

// Host view of each context
bit [255:0] host_key[NUM_CONTEXTS][2];
bit [31:0] host_salt[NUM_CONTEXTS];
bit [63:0] host_counter[NUM_CONTEXTS];
bit [31:0] host_epoch[NUM_CONTEXTS];
int host_slot[NUM_CONTEXTS];
int host_number[NUM_CONTEXTS];
bit host_salts_made;
int outbound_number[NUM_CONTEXTS];

function automatic int in_segment(int context_id);
  return (context_id < 12) ? 52 + context_id : 32 + context_id;
endfunction

function automatic bit [255:0] host_random_key();
  bit [255:0] key;
  for (int i = 0; i < 8; i++) key[32*i+:32] = $urandom();
  return key;
endfunction

// Seal a record under the host's current key, epoch and counter of its context
function automatic void in_seal(gva_tb_host_record record);
  gcm_seal_record(record.key, record.salt, record.counter, record.index(), 4'(record.context_id),
                  record.epoch, record.plaintext, record.ciphertext, record.tag);
  gcm_metadata(record.counter, record.epoch, record.tag, record.metadata);
endfunction

function automatic gva_tb_host_record in_new_record(int context_id, int number = -1);
  gva_tb_host_record record = new();
  record.context_id = context_id;
  record.segment = in_segment(context_id);
  if (number < 0) begin
    number = host_number[context_id];
    host_number[context_id] = (host_number[context_id] + 1) % IN_RECORDS_PER_SEGMENT;
  end
  record.number = number;
  record.counter = host_counter[context_id];
  host_counter[context_id]++;
  record.epoch = host_epoch[context_id];
  record.key = host_key[context_id][host_slot[context_id]];
  record.salt = host_salt[context_id];
  for (int i = 0; i < 256; i++) record.plaintext[i] = 8'($urandom());
  in_seal(record);
  return record;
endfunction

// First of count consecutive record numbers inside one 512-byte metadata block
function automatic int in_take_numbers(int context_id, int count);
  int first = host_number[context_id];
  if (first % 16 + count > 16) first = (first / 16 + 1) * 16;
  if (first + count > IN_RECORDS_PER_SEGMENT) first = 0;
  host_number[context_id] = (first + count) % IN_RECORDS_PER_SEGMENT;
  return first;
endfunction

// Data piece of granules first to first + count - 1, or a copy with other bytes
function automatic gva_tb_tlp in_data_piece(gva_tb_host_record record, int first, int count,
                                            bit garbage = 0);
  bit [63:0] address = segment_address(record.segment, 64'(record.number) * 256 + 64'(first * 64));
  gva_tb_tlp tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, address, count * 16, 4'hF, 4'hF);
  for (int i = 0; i < count * 16; i++) begin
    bit [31:0] word;
    for (int b = 0; b < 4; b++) word[8*b+:8] = record.ciphertext[first*64+4*i+b];
    if (garbage) word ^= $urandom() | 32'h1;
    tlp.payload.push_back(word);
  end
  return tlp;
endfunction

// Metadata piece of records with consecutive numbers in one segment
function automatic gva_tb_tlp in_meta_piece(gva_tb_host_record records[$]);
  bit [63:0] address = BAR_BASE[4] | IN_APERTURE | (records[0].index() * 32);
  gva_tb_tlp tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, address, records.size() * 8, 4'hF, 4'hF);
  foreach (records[r])
  for (int i = 0; i < 8; i++)
  tlp.payload.push_back({
    records[r].metadata[4*i+3],
    records[r].metadata[4*i+2],
    records[r].metadata[4*i+1],
    records[r].metadata[4*i]
  });
  return tlp;
endfunction

function automatic gva_tb_tlp in_meta_one(gva_tb_host_record record);
  gva_tb_host_record one[$];
  one.push_back(record);
  return in_meta_piece(one);
endfunction

task automatic in_send_full(gva_tb_host_record record);
  send(SIDE_H, in_data_piece(record, 0, 4));
  send(SIDE_H, in_meta_one(record));
endtask

// Wait until side H has sent every queued TLP, while releases may be held back
task automatic in_wait_host_sent();
  while (env.cfg[SIDE_H].requests.size() > 0 || env.rx_busy[SIDE_H] != 0) @(posedge clk);
endtask

task automatic wait_taken(gva_tb_tlp tlp, int limit = 20000);
  int waited = 0;
  while (tlp.eop_cycle == 0 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
endtask

// Key port with the host's copy of the keys
task automatic in_key_write(int context_id, int slot, bit [255:0] key, bit refused = 0);
  key_write(context_id, slot, key);
  wait_key_ready();
  if (!refused) host_key[context_id][slot] = key;
endtask

task automatic in_zeroize(int context_id);
  key_zeroize(context_id);
  env.model.inbound.zeroize(context_id);
  wait_key_ready();
endtask

// Withhold every enclave posted header credit, so that no release can leave
task automatic in_block_enclave(bit block);
  if (block) begin
    env.cfg[SIDE_E].window[0] = 0;
    wait_cycles(40);
    env.cfg[SIDE_E].withhold[0] = 1;
  end else begin
    env.cfg[SIDE_E].withhold[0] = 0;
    env.cfg[SIDE_E].window[0] = 16;
  end
endtask

// Give the model a metadata TLP of several records at its first beat, because a record that one
// of its parts closes can be released before the TLP's last beat
bit in_watching;

task automatic in_watch_metadata();
  gva_tb_tlp seen;
  forever begin
    gva_tb_tlp tlp;
    @(posedge clk);
    tlp = u_ctl_h.rx_tlp;
    if (!u_ctl_h.rx_active || tlp == null || tlp == seen) continue;
    if (tlp.sop_cycle == 0 || tlp.eop_cycle != 0) continue;
    seen = tlp;
    if (tlp.classify() != TLP_MWR || tlp.bar != 4 || (tlp.address & IN_APERTURE) == 0) continue;
    if (tlp.length_dw() <= 8) continue;
    env.model.rx_tlp(SIDE_H, tlp);
    env.probe_rx.push_back(tlp);
  end
endtask

// Windows, sealed segments of side H, salts and a key in slot 0 of every context
task automatic in_setup(bit load_keys = 1);
  if (!in_watching) begin
    in_watching = 1;
    fork
      in_watch_metadata();
    join_none
  end
  setup_windows();
  for (int c = 0; c < NUM_CONTEXTS; c++) begin
    int n = in_segment(c);
    set_segment(SIDE_H, n, 12'h00F | 12'(c) << 8, segment_base(SIDE_H, n), 0);
  end
  if (!host_salts_made) begin
    for (int c = 0; c < NUM_CONTEXTS; c++) host_salt[c] = {8'hA0, 16'($urandom()), 8'(c)};
    host_salts_made = 1;
  end
  for (int c = 0; c < NUM_CONTEXTS; c++) begin
    reg_write(SIDE_E, ctx_key_reg(c, CTX_SALT_SEND), 32'h5E00_0000 | 32'(c));
    reg_write(SIDE_E, ctx_key_reg(c, CTX_SALT_RECEIVE), host_salt[c]);
    host_epoch[c] = 0;
    host_slot[c]  = 0;
  end
  read_back();
  if (load_keys) begin
    progress("loading a key into slot 0 of every context");
    for (int c = 0; c < NUM_CONTEXTS; c++) in_key_write(c, 0, host_random_key());
  end
  wait_idle();
endtask

// Counters of side H, hold and quarantine state, and every context's counts
task automatic in_read_state();
  event_e events[8] = '{
      EVENT_SEALED_DROP,
      EVENT_POISON_DROP,
      EVENT_LINK_DOWN_DROP,
      EVENT_HOLD_TIMEOUT,
      EVENT_TAG_FAIL,
      EVENT_REPLAY,
      EVENT_HOLD_FULL_DROP,
      EVENT_ZEROIZE_DISCARD
  };
  wait_idle(200000);
  wait_cycles(IN_VERIFY_SETTLE);
  foreach (events[e]) reg_read(SIDE_E, 14'h300 + 14'(4 * int'(events[e])));
  reg_read(SIDE_E, HOLD_STATUS);
  reg_read(SIDE_E, QUARANTINE_STATUS);
  reg_read(SIDE_E, KEY_STATUS);
  for (int c = 0; c < NUM_CONTEXTS; c++) begin
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_DROP_COUNT));
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_TAG_FAIL_COUNT));
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_REPLAY_COUNT));
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_QUARANTINE_FAILS));
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_REPLAY_MARK_LO), 2);
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_REPLAY_STATUS));
    reg_read(SIDE_E, ctx_key_reg(c, CTX_HOLDS));
  end
  wait_idle(200000);
endtask

task automatic in_finish();
  in_read_state();
  env.model.inbound.check_memory(env.memory[SIDE_E]);
  env.model.inbound.report();
endtask

// Reference model alone: records fed to a private model must give the host's plaintext
function automatic bit in_release_matches(gva_tb_scoreboard board, gva_tb_host_record record);
  gva_tb_posted_expect item;
  if (board.posted[SIDE_E].size() == 0) return 0;
  item = board.posted[SIDE_E].pop_front();
  for (int i = 0; i < 64; i++)
  for (int b = 0; b < 4; b++)
  if (item.tlp.payload[i][8*b+:8] !== record.plaintext[4*i+b]) return 0;
  return 1;
endfunction

task automatic in_model_self_check();
  gva_tb_side_cfg cfg_e = new();
  gva_tb_side_cfg cfg_h = new();
  gva_tb_scoreboard board = new();
  gva_tb_model check = new(cfg_e, cfg_h, board);
  gva_tb_host_record record;
  gva_tb_host_record forged;
  gva_tb_host_record pair[$];
  gva_tb_tlp tlp;
  int c = 5;
  int n = in_segment(c);
  bit [255:0] saved_key = host_key[c][0];
  bit [63:0] saved_counter = host_counter[c];
  cfg_e.bdf = env.cfg[SIDE_E].bdf;
  check.lut_enable[SIDE_H] = 1;
  check.lut_size[SIDE_H] = 6'(LUT_LOG2);
  check.segment_ctrl[SIDE_H][n] = 12'h00F | 12'(c) << 8;
  check.segment_base[SIDE_H][n] = segment_base(SIDE_H, n) >> 12;
  host_key[c][0] = host_random_key();
  host_salt[c] = 32'hA0C0_FFEE;
  check.seal.ctx[c].key[0] = host_key[c][0];
  check.seal.ctx[c].slot_valid[0] = 1;
  check.seal.ctx[c].salt_send = 32'h5E00_0005;
  check.seal.ctx[c].salt_receive = host_salt[c];

  // Pieces out of order, the release and its replay
  record = in_new_record(c);
  tlp = in_data_piece(record, 2, 2);
  tlp.pack();
  check.rx_tlp(SIDE_H, tlp);
  tlp = in_meta_one(record);
  tlp.pack();
  check.rx_tlp(SIDE_H, tlp);
  tlp = in_data_piece(record, 0, 2);
  tlp.pack();
  check.rx_tlp(SIDE_H, tlp);
  env.scoreboard.check(in_release_matches(board, record),
                       "inbound model self-check: release differs from the host plaintext");
  for (int k = 0; k < 2; k++) begin
    tlp = (k == 0) ? in_data_piece(record, 0, 4) : in_meta_one(record);
    tlp.pack();
    check.rx_tlp(SIDE_H, tlp);
  end
  env.scoreboard.check(board.posted[SIDE_E].size() == 0 && check.counter[SIDE_H][EVENT_REPLAY] == 1,
                       "inbound model self-check: replay not refused");

  // A forged tag, and two records closed by one metadata piece
  forged = in_new_record(c);
  forged.tag ^= 128'h1;
  gcm_metadata(forged.counter, forged.epoch, forged.tag, forged.metadata);
  pair.push_back(in_new_record(c, forged.number + 1));
  pair.push_back(in_new_record(c, forged.number + 2));
  foreach (pair[i]) begin
    tlp = in_data_piece(pair[i], 0, 4);
    tlp.pack();
    check.rx_tlp(SIDE_H, tlp);
  end
  for (int k = 0; k < 3; k++) begin
    tlp = (k == 0) ? in_data_piece(forged, 0, 4) : (k == 1) ? in_meta_one(forged) : in_meta_piece(pair);
    tlp.pack();
    check.rx_tlp(SIDE_H, tlp);
  end
  env.scoreboard.check(check.counter[SIDE_H][EVENT_TAG_FAIL] == 1 &&
                       in_release_matches(board, pair[0]) && in_release_matches(board, pair[1]),
                       "inbound model self-check: forged tag or shared metadata mispredicted");
  host_key[c][0] = saved_key;
  host_counter[c] = saved_counter;
  progress("inbound model self-check done");
endtask

// Send the pieces of some records in random order, with repeats and plain writes mixed in.
// Records listed next to each other with consecutive numbers may share one metadata TLP.
task automatic in_send_batch(gva_tb_host_record records[$], int plain_pct, int repeat_pct,
                             int group_pct);
  gva_tb_tlp tlps[$];
  int covers_first[$];
  int covers_last[$];
  int order[$];
  gva_tb_tlp ordered[$];
  int seq_first[$];
  int seq_last[$];
  int max_group = env.cfg[SIDE_H].mps_bytes() / 32;
  int r = 0;

  // Data pieces of each record
  foreach (records[k]) begin
    int g = 0;
    while (g < 4) begin
      int count = $urandom_range(4 - g, 1);
      tlps.push_back(in_data_piece(records[k], g, count));
      covers_first.push_back(k);
      covers_last.push_back(k);
      g += count;
    end
  end

  // Metadata, alone or for a run of records
  while (r < records.size()) begin
    gva_tb_host_record group[$];
    group.push_back(records[r]);
    while (r + group.size() < records.size() && group.size() < max_group &&
           $urandom_range(99) < group_pct) begin
      gva_tb_host_record next = records[r+group.size()];
      gva_tb_host_record last = group[$];
      if (next.context_id != last.context_id || next.number != last.number + 1 ||
          next.number % 16 == 0)
        break;
      group.push_back(next);
    end
    tlps.push_back(in_meta_piece(group));
    covers_first.push_back(r);
    covers_last.push_back(r + group.size() - 1);
    r += group.size();
  end

  // Random order
  foreach (tlps[i]) order.push_back(i);
  order.shuffle();
  foreach (order[i]) begin
    ordered.push_back(tlps[order[i]]);
    seq_first.push_back(covers_first[order[i]]);
    seq_last.push_back(covers_last[order[i]]);
  end

  // Repeats before the record closes: a copy with other bytes ahead of the real piece, or the
  // same piece again
  for (int i = 0; i < tlps.size(); i++) begin
    int position = -1;
    int close = 0;
    gva_tb_tlp copy;
    int k;
    if ($urandom_range(99) >= repeat_pct || covers_first[i] != covers_last[i]) continue;
    if (tlps[i].address & IN_APERTURE) continue;
    k = covers_first[i];
    foreach (ordered[j]) begin
      if (ordered[j] == tlps[i]) position = j;
      if (seq_first[j] <= k && seq_last[j] >= k) close = j;
    end

    // A repeat of the piece that closes the record would close it in its place
    if (position == close) continue;
    if ($urandom_range(1) == 0) begin
      int first = int'(tlps[i].address[7:0]) / 64;
      int place = $urandom_range(position);
      copy = in_data_piece(records[k], first, tlps[i].length_dw() / 16, 1);
      ordered.insert(place, copy);
      seq_first.insert(place, k);
      seq_last.insert(place, k);
    end else begin
      int place = $urandom_range(close);
      copy = new_request(SIDE_H, FMT_TYPE_MWR32, 4, tlps[i].address, tlps[i].length_dw(), 4'hF,
                         4'hF);
      copy.payload = tlps[i].payload;
      ordered.insert(place, copy);
      seq_first.insert(place, k);
      seq_last.insert(place, k);
    end
  end

  foreach (ordered[i]) begin
    if ($urandom_range(99) < plain_pct) random_access(SIDE_H, 1, 1 + $urandom_range(1), 256);
    send(SIDE_H, ordered[i]);
  end
endtask

// Records of random contexts, in runs of consecutive numbers per context
task automatic in_random_batch(int count, int plain_pct, int repeat_pct, int group_pct,
                               int contexts = NUM_CONTEXTS);
  gva_tb_host_record records[$];
  while (records.size() < count) begin
    int c = $urandom_range(contexts - 1);
    int run = $urandom_range((count - records.size() < 4) ? count - records.size() : 4, 1);
    int first = in_take_numbers(c, run);
    for (int j = 0; j < run; j++) records.push_back(in_new_record(c, first + j));
  end
  in_send_batch(records, plain_pct, repeat_pct, group_pct);
endtask

// A metadata TLP of four records meets fourteen open buffers of another context. The first two
// parts open the last free buffers, and the other two find every buffer open and are dropped
// together.
task automatic in_partial_metadata_case();
  gva_tb_host_record waiting[$];
  gva_tb_host_record group[$];
  int first = in_take_numbers(12, 4);
  progress("a metadata TLP that finds every buffer open part way through");
  for (int j = 0; j < IN_HOLD_BUFFERS - 2; j++) begin
    waiting.push_back(in_new_record(11));
    send(SIDE_H, in_data_piece(waiting[j], 0, 1));
  end
  for (int j = 0; j < 4; j++) group.push_back(in_new_record(12, first + j));
  send(SIDE_H, in_meta_piece(group));
  wait_idle(40000);
  reg_read(SIDE_E, HOLD_STATUS);
  reg_read(SIDE_E, 14'h300 + 14'(4 * int'(EVENT_HOLD_FULL_DROP)));
  reg_read(SIDE_E, ctx_seal_reg(12, CTX_DROP_COUNT));
  wait_idle();

  progress("the kept parts complete their records, and the dropped records are sent again");
  send(SIDE_H, in_data_piece(group[1], 0, 4));
  send(SIDE_H, in_data_piece(group[0], 0, 4));
  foreach (waiting[j]) begin
    send(SIDE_H, in_data_piece(waiting[j], 1, 3));
    send(SIDE_H, in_meta_one(waiting[j]));
  end
  void'(group.pop_front());
  void'(group.pop_front());
  foreach (group[j]) send(SIDE_H, in_data_piece(group[j], 0, 4));
  send(SIDE_H, in_meta_piece(group));
  wait_idle(40000);
  reg_read(SIDE_E, HOLD_STATUS);
  wait_idle();
endtask

// One metadata TLP completes two records, and a host read behind it waits for both releases
task automatic in_two_releases_case();
  gva_tb_host_record pair[$];
  int first = in_take_numbers(3, 2);
  progress("one metadata TLP closes two records while one enclave posted credit is left");
  set_sizes(SIDE_E, SIZE_256, SIZE_512);
  pair.push_back(in_new_record(3, first));
  pair.push_back(in_new_record(3, first + 1));
  env.cfg[SIDE_E].window[0] = 1;
  wait_cycles(40);
  env.cfg[SIDE_E].withhold[0] = 1;
  send(SIDE_H, in_data_piece(pair[0], 0, 4));
  send(SIDE_H, in_data_piece(pair[1], 0, 4));
  send(SIDE_H, in_meta_piece(pair));
  access_bytes(SIDE_H, 0, 1, window_address(1, 64'h8000), 64);
  wait_cycles(800);
  env.scoreboard.check(env.scoreboard.posted[SIDE_E].size() > 0,
                       "second release left although no posted credit was left");
  in_block_enclave(0);
  wait_idle(40000);
endtask

// Records from many contexts with pieces in random order
task automatic test_sealed_in();
  gva_tb_host_record record;
  gva_tb_host_record group[$];
  watchdog_limit = 4000000;
  gcm_self_check();
  in_model_self_check();
  in_setup();

  progress("one record per context, data then metadata");
  for (int c = 0; c < NUM_CONTEXTS; c++) in_send_full(in_new_record(c));
  wait_idle(40000);

  progress("metadata before, between and after the data pieces");
  record = in_new_record(1);
  send(SIDE_H, in_meta_one(record));
  send(SIDE_H, in_data_piece(record, 0, 2));
  send(SIDE_H, in_data_piece(record, 2, 2));
  record = in_new_record(1);
  send(SIDE_H, in_data_piece(record, 0, 1));
  send(SIDE_H, in_meta_one(record));
  send(SIDE_H, in_data_piece(record, 1, 3));
  record = in_new_record(1);
  send(SIDE_H, in_data_piece(record, 3, 1));
  send(SIDE_H, in_data_piece(record, 1, 1));
  send(SIDE_H, in_data_piece(record, 0, 1));
  send(SIDE_H, in_data_piece(record, 2, 1));
  send(SIDE_H, in_meta_one(record));
  wait_idle(40000);

  progress("repeated pieces overwrite the earlier ones");
  record = in_new_record(2);
  send(SIDE_H, in_data_piece(record, 0, 1, 1));
  send(SIDE_H, in_data_piece(record, 0, 1));
  send(SIDE_H, in_data_piece(record, 1, 1));
  send(SIDE_H, in_meta_one(record));
  send(SIDE_H, in_data_piece(record, 2, 1, 1));
  send(SIDE_H, in_data_piece(record, 1, 1));
  send(SIDE_H, in_data_piece(record, 2, 2));
  record = in_new_record(2);
  begin
    gva_tb_tlp forged = in_meta_one(record);
    forged.payload[7] ^= 32'h0100_0000;
    send(SIDE_H, forged);
  end
  send(SIDE_H, in_data_piece(record, 0, 3));
  send(SIDE_H, in_meta_one(record));
  send(SIDE_H, in_data_piece(record, 3, 1));
  wait_idle(40000);

  progress("eight records closed by one metadata TLP");
  begin
    int first = in_take_numbers(4, 8);
    group.delete();
    for (int j = 0; j < 8; j++) group.push_back(in_new_record(4, first + j));
    foreach (group[j]) send(SIDE_H, in_data_piece(group[j], 0, 4));
    send(SIDE_H, in_meta_piece(group));
  end
  wait_idle(40000);

  progress("sixteen records closed by one 512-byte metadata TLP");
  set_sizes(SIDE_H, SIZE_512, SIZE_512);
  begin
    int first = in_take_numbers(5, 16);
    group.delete();
    for (int j = 0; j < 16; j++) group.push_back(in_new_record(5, first + j));
    foreach (group[j]) begin
      send(SIDE_H, in_data_piece(group[j], 0, 2));
      send(SIDE_H, in_data_piece(group[j], 2, 2));
    end
    send(SIDE_H, in_meta_piece(group));
  end
  wait_idle(40000);

  progress("metadata of four records before their data");
  begin
    int first = in_take_numbers(6, 4);
    group.delete();
    for (int j = 0; j < 4; j++) group.push_back(in_new_record(6, first + j));
    send(SIDE_H, in_meta_piece(group));
    for (int j = 3; j >= 0; j--) send(SIDE_H, in_data_piece(group[j], 0, 4));
  end
  wait_idle(40000);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);

  in_partial_metadata_case();
  in_two_releases_case();

  for (int round = 0; round < 6; round++) begin
    size_code_e sizes[3] = '{SIZE_128, SIZE_256, SIZE_512};
    set_sizes(SIDE_E, sizes[round%3], SIZE_512);
    env.cfg[SIDE_E].window = (round % 2 == 0) ? '{2, 24, 16, 64, 32, 512} : '{16, 256, 16, 64, 32, 512};
    set_noise(5 * round, 100 - 8 * round, 100);
    progress($sformatf("random batches, enclave max payload %0d, round %0d",
                       env.cfg[SIDE_E].mps_bytes(), round));
    for (int batch = 0; batch < 8; batch++) in_random_batch($urandom_range(8, 1), 20, 15, 60);
    wait_idle(200000);
  end
  set_noise(0, 100, 100);
  env.cfg[SIDE_E].window = '{16, 256, 16, 64, 32, 512};
  in_finish();
endtask

// Forged tag, forged data, wrong epoch and missing key
task automatic test_sealed_in_forge();
  gva_tb_host_record forged;
  gva_tb_host_record next;
  gva_tb_host_record record;
  gva_tb_tlp tlp;
  watchdog_limit = 2000000;
  gcm_self_check();
  in_model_self_check();
  in_setup();

  progress("forged tag while the next record of the context is in flight");
  for (int round = 0; round < 4; round++) begin
    forged = in_new_record(1);
    next = in_new_record(1);
    forged.tag[round*8] ^= 1'b1;
    gcm_metadata(forged.counter, forged.epoch, forged.tag, forged.metadata);
    send(SIDE_H, in_data_piece(forged, 0, 4));
    send(SIDE_H, in_data_piece(next, 0, 2));
    send(SIDE_H, in_meta_one(forged));
    send(SIDE_H, in_data_piece(next, 2, 2));
    send(SIDE_H, in_meta_one(next));
    wait_idle(40000);
  end

  progress("forged tag and the authentic record with its counter right behind");
  forged = in_new_record(1);
  record = in_new_record(1, forged.number + 1);
  forged.tag ^= 128'h1;
  gcm_metadata(forged.counter, forged.epoch, forged.tag, forged.metadata);
  record.counter = forged.counter;
  in_seal(record);
  send(SIDE_H, in_data_piece(forged, 0, 4));
  send(SIDE_H, in_data_piece(record, 0, 4));
  send(SIDE_H, in_meta_one(forged));
  send(SIDE_H, in_meta_one(record));
  wait_idle(40000);

  progress("forged data");
  for (int round = 0; round < 4; round++) begin
    record = in_new_record(2);
    record.ciphertext[$urandom_range(255)] ^= 8'(1 << $urandom_range(7));
    in_send_full(record);
    in_send_full(in_new_record(2));
  end
  wait_idle(40000);

  progress("wrong epochs");
  record = in_new_record(3);
  record.epoch = 1;
  in_seal(record);
  in_send_full(record);
  record = in_new_record(3);
  record.epoch = 32'hFFFF_FFFF;
  in_seal(record);
  in_send_full(record);
  record = in_new_record(3);
  record.epoch = 0;
  record.metadata[8] = 8'h01;
  in_send_full(record);
  in_send_full(in_new_record(3));
  wait_idle(40000);

  progress("records of a context without a key and of one with equal salts");
  in_zeroize(7);
  in_send_full(in_new_record(7));
  record = in_new_record(7);
  in_send_full(record);
  wait_idle(40000);
  reg_write(SIDE_E, ctx_key_reg(8, CTX_SALT_SEND), host_salt[8]);
  read_back();
  in_send_full(in_new_record(8));
  wait_idle(40000);
  reg_write(SIDE_E, ctx_key_reg(8, CTX_SALT_SEND), 32'h5E00_0008);
  read_back();
  in_send_full(in_new_record(8));

  progress("a key in slot 0 again, and the record that failed for want of it");
  in_key_write(7, 0, host_random_key());
  record.key = host_key[7][0];
  in_seal(record);
  in_send_full(record);
  in_send_full(in_new_record(7));
  in_finish();
endtask

// Anti-replay window edges, back-to-back records and the mark restore after reset
task automatic in_send_counter(int context_id, bit [63:0] counter);
  gva_tb_host_record record = in_new_record(context_id);
  record.counter = counter;
  in_seal(record);
  in_send_full(record);
  wait_idle(40000);
endtask

task automatic test_sealed_in_replay();
  gva_tb_host_record group[$];
  gva_tb_host_record kept[$];
  bit [63:0] counters[$];
  bit [63:0] edge_counters[10] = '{100, 36, 37, 37, 100, 101, 99, 99, 38, 37};
  bit [63:0] below[5] = '{414, 380, 352, 351, 300};
  int first;
  watchdog_limit = 2000000;
  gcm_self_check();
  in_model_self_check();
  in_setup();

  progress("counters 64, 63 and 0 behind the mark");
  foreach (edge_counters[i]) in_send_counter(2, edge_counters[i]);
  reg_read(SIDE_E, ctx_seal_reg(2, CTX_REPLAY_MARK_LO), 2);
  reg_read(SIDE_E, ctx_seal_reg(2, CTX_REPLAY_COUNT));
  wait_idle();

  progress("two records with one counter closed by one metadata TLP");
  for (int round = 0; round < 3; round++) begin
    bit [63:0] pair_counters[3][2] = '{'{200, 200}, '{300, 301}, '{303, 302}};
    first = in_take_numbers(2, 2);
    group.delete();
    for (int j = 0; j < 2; j++) begin
      group.push_back(in_new_record(2, first + j));
      group[j].counter = pair_counters[round][j];
      in_seal(group[j]);
      send(SIDE_H, in_data_piece(group[j], 0, 4));
    end
    send(SIDE_H, in_meta_piece(group));
    wait_idle(40000);
  end

  progress("sixteen records closed back to back with counters out of order and one repeated");
  set_sizes(SIDE_H, SIZE_512, SIZE_512);
  for (int j = 0; j < 15; j++) counters.push_back(400 + j);
  counters.push_back(400 + $urandom_range(14));
  counters.shuffle();
  first = in_take_numbers(2, 16);
  group.delete();
  for (int j = 0; j < 16; j++) begin
    group.push_back(in_new_record(2, first + j));
    group[j].counter = counters[j];
    in_seal(group[j]);
    send(SIDE_H, in_data_piece(group[j], 0, 4));
  end
  send(SIDE_H, in_meta_piece(group));
  wait_idle(40000);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);

  progress("back-to-back records of one context through the window");
  for (int round = 0; round < 4; round++) begin
    in_random_batch(8, 0, 0, 100, 1);
    wait_idle(40000);
  end

  progress("a record of context 3 with counter 0, kept for after the reset");
  host_counter[3] = 0;
  kept.push_back(in_new_record(3));
  in_send_full(kept[0]);
  kept.push_back(in_new_record(2));
  kept[1].counter = 415;
  in_seal(kept[1]);
  in_send_full(kept[1]);
  wait_idle(40000);
  in_read_state();

  progress("reset, then restore the marks before the keys return");
  @(negedge clk);
  rst_n = 1'b0;
  env.reset();
  wait_cycles(8);
  @(negedge clk);
  rst_n = 1'b1;
  wait_cycles(120);
  in_setup(0);
  reg_read(SIDE_E, ctx_seal_reg(2, CTX_REPLAY_STATUS));
  reg_write(SIDE_E, ctx_seal_reg(2, CTX_REPLAY_MARK_LO), 32'd415);
  reg_write(SIDE_E, ctx_seal_reg(2, CTX_REPLAY_MARK_HI), 32'd0);
  reg_write(SIDE_E, ctx_seal_reg(3, CTX_REPLAY_MARK_LO), 32'd0);
  reg_write(SIDE_E, ctx_seal_reg(3, CTX_REPLAY_MARK_HI), 32'd0);
  reg_read(SIDE_E, ctx_seal_reg(2, CTX_REPLAY_STATUS));
  reg_read(SIDE_E, ctx_seal_reg(2, CTX_REPLAY_MARK_LO), 2);
  reg_read(SIDE_E, ctx_seal_reg(3, CTX_REPLAY_STATUS));

  // A restore that would lower the mark is ignored
  reg_write(SIDE_E, ctx_seal_reg(2, CTX_REPLAY_MARK_LO), 32'd300);
  reg_write(SIDE_E, ctx_seal_reg(2, CTX_REPLAY_MARK_HI), 32'd0);
  reg_read(SIDE_E, ctx_seal_reg(2, CTX_REPLAY_MARK_LO), 2);
  wait_idle();
  in_key_write(2, 0, kept[1].key);
  in_key_write(3, 0, kept[0].key);

  progress("replays after the restore, and the whole window below the mark seen");
  in_send_full(kept[0]);
  in_send_full(kept[1]);
  wait_idle(40000);
  foreach (below[i]) in_send_counter(2, below[i]);
  in_send_counter(2, 416);
  in_send_counter(2, 415);
  in_send_counter(3, 1);
  in_finish();
endtask

// Rollover, grace and the key write refused by a waiting release
task automatic test_sealed_in_rollover();
  gva_tb_host_record early[$];
  gva_tb_host_record record;
  bit [255:0] next_key;
  longint grace_cycles;
  watchdog_limit = 2000000;
  gcm_self_check();
  in_model_self_check();
  in_setup();
  reg_write(SIDE_E, 14'h600, 32'd10);
  reg_write(SIDE_E, HOLD_TIMEOUT, 32'd60000);
  reg_write(SIDE_E, SEAL_GRACE, 32'd400);
  reg_write(SIDE_E, SEAL_EVENT_MASK, 32'h1E);
  read_back();
  grace_cycles = 400 * 10;

  progress("slot 1 of context 4 loaded, records of epoch 0 in flight");
  in_key_write(4, 1, host_random_key());
  for (int j = 0; j < 2; j++) begin
    early.push_back(in_new_record(4));
    send(SIDE_H, in_data_piece(early[j], 0, 4));
  end
  wait_idle();

  progress("rollover to epoch 1 with both epochs in flight");
  reg_write(SIDE_E, ctx_key_reg(4, CTX_CONTROL), 32'h1);
  reg_read(SIDE_E, ctx_key_reg(4, CTX_EPOCH));
  read_back();
  host_epoch[4] = 1;
  host_slot[4]  = 1;
  for (int j = 0; j < 2; j++) begin
    record = in_new_record(4);
    send(SIDE_H, in_data_piece(record, 0, 2));
    send(SIDE_H, in_meta_one(early[j]));
    send(SIDE_H, in_data_piece(record, 2, 2));
    send(SIDE_H, in_meta_one(record));
  end
  begin
    // One more record of epoch 0 during grace
    host_epoch[4] = 0;
    host_slot[4]  = 0;
    in_send_full(in_new_record(4));
    host_epoch[4] = 1;
    host_slot[4]  = 1;
  end
  wait_idle();
  reg_read(SIDE_E, ctx_key_reg(4, CTX_KEY_STATUS));
  in_key_write(4, 0, host_random_key(), 1);
  reg_read(SIDE_E, KEY_REFUSAL);
  reg_read(SIDE_E, SEAL_EVENT);
  wait_idle();
  reg_write(SIDE_E, KEY_REFUSAL, 32'h8000_0000);
  reg_write(SIDE_E, SEAL_EVENT, 32'h1);

  progress("grace ends, and epoch 0 then fails");
  wait_cycles(int'(grace_cycles * 2 + 1200));
  reg_read(SIDE_E, ctx_key_reg(4, CTX_KEY_STATUS));
  host_epoch[4] = 0;
  host_slot[4] = 0;
  in_send_full(in_new_record(4));
  host_epoch[4] = 1;
  host_slot[4] = 1;
  in_send_full(in_new_record(4));
  wait_idle();

  progress("key write to the previous slot while a verified record waits, after grace");
  in_key_write(5, 1, host_random_key());
  in_block_enclave(1);
  env.model.inbound.release_blocked = 1;

  // Fill the enclave TX queue, so that the record of context 5 keeps its buffer and slot hold
  for (int j = 0; j < 5; j++) in_send_full(in_new_record(7));
  in_wait_host_sent();
  wait_cycles(IN_VERIFY_SETTLE + 200);
  record = in_new_record(5);
  in_send_full(record);
  in_wait_host_sent();
  wait_cycles(IN_VERIFY_SETTLE + 200);
  reg_write(SIDE_E, ctx_key_reg(5, CTX_CONTROL), 32'h1);
  wait_cycles(100);
  host_epoch[5] = 1;
  host_slot[5] = 1;
  wait_cycles(int'(grace_cycles * 2 + 1200));
  next_key = host_random_key();
  in_key_write(5, 0, next_key, 1);

  // These completions wait behind the held releases
  reg_read(SIDE_E, KEY_REFUSAL);
  reg_read(SIDE_E, ctx_key_reg(5, CTX_HOLDS));
  reg_read(SIDE_E, SEAL_EVENT);
  wait_cycles(400);
  in_block_enclave(0);
  env.model.inbound.release_blocked = 0;
  wait_idle(40000);
  wait_cycles(100);
  in_key_write(5, 0, next_key);
  reg_read(SIDE_E, ctx_key_reg(5, CTX_HOLDS));
  reg_read(SIDE_E, ctx_key_reg(5, CTX_KEY_STATUS));
  reg_write(SIDE_E, KEY_REFUSAL, 32'h8000_0000);
  reg_write(SIDE_E, SEAL_EVENT, 32'h1);
  in_send_full(in_new_record(5));
  wait_idle(40000);

  progress("both directions during a rollover");
  in_outbound_setup();
  in_probe_outbound();
  if (!in_outbound_sealing) begin
    env.scoreboard.check(0, "the outbound stage does not seal, so the rollover with both directions cannot run");
    reg_write(SIDE_E, 14'h600, 32'd533);
    read_back();
    in_finish();
    return;
  end
  in_key_write(6, 1, host_random_key());
  reg_write(SIDE_E, ctx_key_reg(6, CTX_CONTROL), 32'h1);
  read_back();
  host_epoch[6] = 1;
  host_slot[6]  = 1;
  for (int j = 0; j < 12; j++) begin
    in_outbound_record(6);
    in_outbound_record(1 + j % 3);
    if (j == 1 || j == 3) begin
      host_epoch[6] = 0;
      host_slot[6]  = 0;
    end
    in_send_full(in_new_record(6));
    host_epoch[6] = 1;
    host_slot[6]  = 1;
    in_send_full(in_new_record(1 + j % 3));
  end
  wait_idle(40000);
  reg_write(SIDE_E, 14'h600, 32'd533);
  read_back();
  in_finish();
endtask

// Sealed segments of side E and the metadata region, for traffic in the other direction
task automatic in_outbound_setup();
  reg_write(SIDE_E, 14'h428, IN_METADATA_BASE[31:0]);
  reg_write(SIDE_E, 14'h42C, IN_METADATA_BASE[63:32]);
  reg_write(SIDE_E, 14'h430, 32'(IN_METADATA_LOG2) << 8);
  for (int c = 0; c < NUM_CONTEXTS; c++)
  set_sealed_segment(in_segment(c), c, segment_base(SIDE_E, in_segment(c)), 1, 1, 0);
  read_back();
endtask

task automatic in_outbound_record(int context_id);
  int number = outbound_number[context_id];
  outbound_number[context_id] = (number + 1) % IN_RECORDS_PER_SEGMENT;
  write_dw(SIDE_E, 4, segment_address(in_segment(context_id), 64'(number) * 256), 64, 4'hF, 4'hF);
endtask

// Send one outbound record of context 15 past the model and see whether side H gets it sealed.
// The outbound stage may still pass sealed writes through unchanged, and the parts of a test that
// need both directions sealing are skipped while it does.
bit in_outbound_sealing;

task automatic in_probe_outbound();
  int number = outbound_number[15];
  gva_tb_tlp tlp;
  int waited = 0;
  bit plain;
  wait_idle();
  outbound_number[15] = (number + 1) % IN_RECORDS_PER_SEGMENT;
  tlp = new_request(SIDE_E, FMT_TYPE_MWR32, 4, segment_address(in_segment(15), 64'(number) * 256),
                    64, 4'hF, 4'hF);
  fill(tlp, 64);
  env.probe_tx.delete();
  env.probe_rx.push_back(tlp);
  env.probe_host = 1;
  send(SIDE_E, tlp);
  while (env.probe_tx.size() == 0 && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(400);
  env.probe_host = 0;
  plain = env.probe_tx.size() == 1 && env.probe_tx[0].payload == tlp.payload;

  // A sealing stage sends ciphertext and a metadata write, and uses the context's counter
  in_outbound_sealing = env.probe_tx.size() > 1 && !plain;
  if (in_outbound_sealing) env.model.seal.ctx[15].counter++;
  progress($sformatf("outbound probe: %0d writes on H TX%s, the outbound stage %s",
                     env.probe_tx.size(), plain ? " with the plaintext" : "",
                     in_outbound_sealing ? "seals" : "does not seal"));
endtask

// A data piece rewritten after its record closed
task automatic test_sealed_in_rewrite();
  gva_tb_host_record record;
  gva_tb_host_record other;
  gva_tb_tlp tlp;
  watchdog_limit = 2000000;
  gcm_self_check();
  in_model_self_check();
  in_setup();
  reg_write(SIDE_E, 14'h600, 32'd20);
  reg_write(SIDE_E, HOLD_TIMEOUT, 32'd50);
  read_back();

  progress("a data piece rewritten with other bytes before the release");
  in_block_enclave(1);
  record = in_new_record(6);
  in_send_full(record);
  tlp = in_data_piece(record, 0, 1, 1);
  send(SIDE_H, tlp);
  wait_taken(tlp);
  wait_cycles(300);
  in_block_enclave(0);
  wait_idle(40000);
  reg_read(SIDE_E, HOLD_STATUS);
  wait_idle();

  progress("the rewrite's buffer is reclaimed by the hold timeout");
  wait_cycles(int'(tlp.eop_cycle + 1000 * 3 / 2 + 40 + 200 - cycle));
  reg_read(SIDE_E, HOLD_STATUS);
  reg_read(SIDE_E, 14'h300 + 14'(4 * int'(EVENT_HOLD_TIMEOUT)));
  wait_idle();

  progress("the whole record written again after its release is a replay");
  in_block_enclave(1);
  record = in_new_record(6);
  in_send_full(record);
  in_send_full(record);
  wait_cycles(300);
  in_block_enclave(0);
  wait_idle(40000);

  progress("another authentic record at the same index after the close");
  in_block_enclave(1);
  record = in_new_record(6);
  other = in_new_record(6, record.number);
  send(SIDE_H, in_data_piece(record, 0, 4));
  send(SIDE_H, in_meta_one(record));
  send(SIDE_H, in_data_piece(other, 0, 2));
  send(SIDE_H, in_meta_one(other));
  send(SIDE_H, in_data_piece(other, 2, 2));
  wait_cycles(300);
  in_block_enclave(0);
  wait_idle(40000);

  progress("rewrites under noise");
  set_noise(20, 60, 100);
  for (int round = 0; round < 10; round++) begin
    record = in_new_record(round % 4);
    in_send_full(record);
    send(SIDE_H, in_data_piece(record, $urandom_range(3), 1, 1));
    send(SIDE_H, in_meta_one(record));
  end
  wait_idle(40000);
  set_noise(0, 100, 100);
  wait_cycles(1800);
  reg_write(SIDE_E, 14'h600, 32'd533);
  reg_write(SIDE_E, HOLD_TIMEOUT, 32'd1000);
  read_back();
  in_finish();
endtask

// Every hold buffer closed, then every hold buffer open
task automatic test_sealed_in_full();
  gva_tb_host_record records[$];
  gva_tb_host_record record;
  gva_tb_tlp stalled;
  gva_tb_tlp behind;
  int closed_count = 0;
  watchdog_limit = 2000000;
  gcm_self_check();
  in_model_self_check();
  in_setup();

  // Records that wait for credits may leave their buffers for the enclave's TX queue, so the
  // stall is looked for record by record instead of at the seventeenth
  progress("closed records wait for withheld enclave credits until host posted TLPs stall");
  in_block_enclave(1);
  stalled = null;
  for (int j = 0; j < IN_STALL_RECORDS && stalled == null; j++) begin
    gva_tb_tlp data;
    gva_tb_tlp meta;
    record = in_new_record(j % NUM_CONTEXTS);
    data = in_data_piece(record, 0, 4);
    meta = in_meta_one(record);
    send(SIDE_H, data);
    send(SIDE_H, meta);
    wait_taken(meta, 2000);
    if (meta.eop_cycle == 0) stalled = (data.eop_cycle == 0) ? data : meta;
    else closed_count++;
  end
  env.scoreboard.check(stalled != null, $sformatf(
                       "host posted TLPs still taken after %0d closed records", closed_count));
  progress($sformatf("host posted TLPs stall after %0d closed records", closed_count));

  progress("a plain write behind the stalled piece waits too, and nothing is dropped");
  random_access(SIDE_H, 1, 1, 64);
  behind = env.cfg[SIDE_H].requests[$];
  wait_cycles(2000);
  env.scoreboard.check(stalled == null || stalled.eop_cycle == 0 && behind.eop_cycle == 0,
                       "host posted TLPs taken while no hold buffer is free");
  reg_read(SIDE_E, 14'h300 + 14'(4 * int'(EVENT_HOLD_FULL_DROP)));
  in_block_enclave(0);
  wait_taken(behind, 40000);
  wait_idle(40000);

  progress("sixteen open records, and the seventeenth record's piece is dropped");
  for (int j = 0; j < 16; j++) begin
    records.push_back(in_new_record(j));
    send(SIDE_H, in_data_piece(records[j], 0, 1));
  end
  wait_idle(40000);
  reg_read(SIDE_E, HOLD_STATUS);
  record = in_new_record(3);
  send(SIDE_H, in_data_piece(record, 1, 1));
  wait_idle(40000);
  reg_read(SIDE_E, 14'h300 + 14'(4 * int'(EVENT_HOLD_FULL_DROP)));
  reg_read(SIDE_E, ctx_seal_reg(3, CTX_DROP_COUNT));
  wait_idle();

  progress("the open records complete, then the dropped record is sent whole");
  foreach (records[j]) begin
    send(SIDE_H, in_meta_one(records[j]));
    send(SIDE_H, in_data_piece(records[j], 1, 3));
  end
  wait_idle(40000);
  in_send_full(record);
  wait_idle(40000);

  progress("closed buffers under random credits, with plain writes behind");
  env.cfg[SIDE_E].window = '{1, 16, 16, 64, 32, 512};
  set_noise(0, 40, 100);
  for (int batch = 0; batch < 6; batch++) in_random_batch(8, 30, 0, 50);
  wait_idle(200000);
  env.cfg[SIDE_E].window = '{16, 256, 16, 64, 32, 512};
  set_noise(0, 100, 100);
  in_finish();
endtask

// Hold timeout, quarantine, zeroize, link events, poison, rule breaks and reset
task automatic test_sealed_in_events();
  gva_tb_host_record record;
  gva_tb_host_record held;
  gva_tb_host_record waiting;
  gva_tb_host_record open_record;
  gva_tb_host_record records[$];
  gva_tb_tlp tlp;
  longint opened;
  watchdog_limit = 3000000;
  gcm_self_check();
  in_model_self_check();
  in_setup();

  progress("hold timeout of 10 us at 20 cycles per us");
  reg_write(SIDE_E, 14'h600, 32'd20);
  reg_write(SIDE_E, HOLD_TIMEOUT, 32'd10);
  read_back();
  wait_cycles(IN_VERIFY_SETTLE);
  record = in_new_record(7);
  tlp = in_data_piece(record, 0, 3);
  send(SIDE_H, tlp);
  wait_taken(tlp);
  opened = tlp.eop_cycle;
  wait_cycles(int'(opened + 120 - cycle));
  reg_read(SIDE_E, HOLD_STATUS);
  wait_cycles(int'(opened + 450 - cycle));
  reg_read(SIDE_E, HOLD_STATUS);
  reg_read(SIDE_E, 14'h300 + 14'(4 * int'(EVENT_HOLD_TIMEOUT)));
  wait_idle();

  progress("a new record at the same index finds a scrubbed buffer");
  record = in_new_record(7, record.number);
  tlp = in_meta_one(record);
  send(SIDE_H, in_data_piece(record, 3, 1));
  send(SIDE_H, tlp);
  wait_taken(tlp);
  wait_cycles(80);
  reg_read(SIDE_E, HOLD_STATUS);
  wait_cycles(int'(tlp.eop_cycle + 450 - cycle));
  reg_read(SIDE_E, HOLD_STATUS);
  wait_idle();
  in_send_full(record);
  wait_idle();
  reg_write(SIDE_E, 14'h600, 32'd533);
  reg_write(SIDE_E, HOLD_TIMEOUT, 32'd1000);
  read_back();

  progress("quarantine after three tag failures, and its release");
  reg_write(SIDE_E, QUARANTINE_THRESHOLD, 32'd3);
  reg_write(SIDE_E, SEAL_EVENT_MASK, 32'h0F);
  read_back();
  for (int j = 0; j < 3; j++) begin
    record = in_new_record(8);
    record.tag ^= 128'h8000;
    gcm_metadata(record.counter, record.epoch, record.tag, record.metadata);
    in_send_full(record);
    wait_idle();
    reg_read(SIDE_E, ctx_seal_reg(8, CTX_QUARANTINE_FAILS));
  end
  wait_cycles(IN_VERIFY_SETTLE + 100);
  reg_read(SIDE_E, QUARANTINE_STATUS);
  reg_read(SIDE_E, SEAL_EVENT);
  record = in_new_record(8);
  in_send_full(record);
  wait_idle();
  reg_read(SIDE_E, ctx_seal_reg(8, CTX_DROP_COUNT));
  reg_write(SIDE_E, QUARANTINE_STATUS, 32'h100);
  read_back();
  in_send_full(record);
  wait_idle();
  reg_read(SIDE_E, QUARANTINE_STATUS);
  reg_read(SIDE_E, ctx_seal_reg(8, CTX_QUARANTINE_FAILS));
  reg_write(SIDE_E, SEAL_EVENT, 32'h10);
  reg_write(SIDE_E, SEAL_EVENT_MASK, 32'h1F);
  reg_write(SIDE_E, QUARANTINE_THRESHOLD, 32'd16);
  read_back();

  progress("poisoned piece abandons its open record");
  record = in_new_record(13);
  send(SIDE_H, in_data_piece(record, 0, 1));
  send(SIDE_H, in_data_piece(record, 1, 1));
  tlp = in_data_piece(record, 2, 1);
  tlp.ep = 1;
  send(SIDE_H, tlp);
  send(SIDE_H, in_data_piece(record, 2, 2));
  send(SIDE_H, in_meta_one(record));
  wait_idle();
  wait_cycles(300);
  send(SIDE_H, in_data_piece(record, 0, 2));
  wait_idle();

  progress("pieces that break the rules of the sealed path");
  record = in_new_record(14);
  begin
    bit [63:0] base = segment_address(record.segment, 64'(record.number) * 256);
    bit [63:0] meta = BAR_BASE[4] | IN_APERTURE | (record.index() * 32);
    bit [63:0] block_end = BAR_BASE[4] | IN_APERTURE | ((record.index() * 32) | 64'h1E0);
    tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, base + 32, 16, 4'hF, 4'hF);
    fill(tlp, 16);
    refused_case(SIDE_H, tlp);
    tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, base, 8, 4'hF, 4'hF);
    fill(tlp, 8);
    refused_case(SIDE_H, tlp);
    tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, base + 192, 32, 4'hF, 4'hF);
    fill(tlp, 32);
    refused_case(SIDE_H, tlp);
    tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, base, 16, 4'h7, 4'hF);
    fill(tlp, 16);
    refused_case(SIDE_H, tlp);
    tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, base + 64, 16, 4'hF, 4'h3);
    fill(tlp, 16);
    refused_case(SIDE_H, tlp);
    tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, meta + 16, 8, 4'hF, 4'hF);
    fill(tlp, 8);
    refused_case(SIDE_H, tlp);
    tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, meta, 12, 4'hF, 4'hF);
    fill(tlp, 12);
    refused_case(SIDE_H, tlp);
    tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, block_end, 16, 4'hF, 4'hF);
    fill(tlp, 16);
    refused_case(SIDE_H, tlp);
    tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, meta, 8, 4'hF, 4'hE);
    fill(tlp, 8);
    refused_case(SIDE_H, tlp);

    // Metadata of a plain and of an invalid segment
    tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, BAR_BASE[4] | IN_APERTURE | 64'h40, 8, 4'hF, 4'hF);
    fill(tlp, 8);
    refused_case(SIDE_H, tlp);
    tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4,
                      BAR_BASE[4] | IN_APERTURE | (64'(SEGMENT_INVALID * IN_RECORDS_PER_SEGMENT) * 32),
                      8, 4'hF, 4'hF);
    fill(tlp, 8);
    refused_case(SIDE_H, tlp);
  end
  in_send_full(record);
  wait_idle();
  reg_read(SIDE_E, ctx_seal_reg(14, CTX_DROP_COUNT));
  wait_idle();

  progress("zeroize with a released record in the TX queue, one open and one in verify");
  in_block_enclave(1);
  env.model.inbound.release_blocked = 1;
  held = in_new_record(9);
  in_send_full(held);
  in_wait_host_sent();
  wait_cycles(IN_VERIFY_SETTLE + 100);
  reg_read(SIDE_E, ctx_key_reg(9, CTX_HOLDS));
  open_record = in_new_record(9);
  send(SIDE_H, in_data_piece(open_record, 0, 1));
  waiting = in_new_record(9);
  tlp = in_meta_one(waiting);
  send(SIDE_H, in_data_piece(waiting, 0, 4));
  send(SIDE_H, tlp);
  wait_taken(tlp);
  in_zeroize(9);
  wait_cycles(300);
  in_block_enclave(0);
  env.model.inbound.release_blocked = 0;
  wait_idle(40000);
  reg_read(SIDE_E, 14'h300 + 14'(4 * int'(EVENT_ZEROIZE_DISCARD)));
  reg_read(SIDE_E, ctx_key_reg(9, CTX_HOLDS));
  reg_read(SIDE_E, ctx_key_reg(9, CTX_KEY_STATUS));
  wait_idle();
  in_key_write(9, host_slot[9], host_key[9][host_slot[9]]);

  progress("zeroize of a verified record that waits behind a full enclave TX queue");
  in_block_enclave(1);
  env.model.inbound.release_blocked = 1;
  for (int j = 0; j < 5; j++) in_send_full(in_new_record(2));
  in_wait_host_sent();
  wait_cycles(IN_VERIFY_SETTLE + 100);
  waiting = in_new_record(9);
  in_send_full(waiting);
  in_wait_host_sent();
  wait_cycles(IN_VERIFY_SETTLE + 100);
  in_zeroize(9);
  wait_cycles(300);
  in_block_enclave(0);
  env.model.inbound.release_blocked = 0;
  wait_idle(40000);
  reg_read(SIDE_E, 14'h300 + 14'(4 * int'(EVENT_ZEROIZE_DISCARD)));
  reg_read(SIDE_E, ctx_key_reg(9, CTX_HOLDS));
  wait_idle();
  in_key_write(9, host_slot[9], host_key[9][host_slot[9]]);
  in_send_full(held);
  in_send_full(in_new_record(9));
  wait_idle(40000);

  progress("host link down with open buffers");
  records.delete();
  for (int j = 0; j < 3; j++) begin
    records.push_back(in_new_record(12));
    send(SIDE_H, in_data_piece(records[j], 0, 2));
  end
  wait_idle();
  env.set_link(SIDE_H, 0);
  wait_cycles(300);
  env.set_link(SIDE_H, 1);
  wait_cycles(100);
  reg_read(SIDE_E, 14'h300 + 14'(4 * int'(EVENT_LINK_DOWN_DROP)));
  reg_read(SIDE_E, HOLD_STATUS);
  wait_idle();
  foreach (records[j]) in_send_full(records[j]);
  wait_idle(40000);

  progress("reset in mid-traffic, and a sealed piece offered in the first cycle after it");
  for (int batch = 0; batch < 3; batch++) in_random_batch(6, 20, 10, 50);
  wait_cycles($urandom_range(400, 100));
  @(negedge clk);
  rst_n = 1'b0;
  env.reset();
  wait_cycles(5);
  send(SIDE_H, in_data_piece(in_new_record(0), 0, 4));
  reg_read(SIDE_H, 14'h000);
  @(negedge clk);
  rst_n = 1'b1;
  wait_idle();
  reg_read(SIDE_H, 14'h200 + 14'(4 * int'(EVENT_UNSUPPORTED_POSTED)));
  wait_idle();
  in_setup();
  for (int batch = 0; batch < 3; batch++) in_random_batch(6, 20, 10, 50);
  wait_idle(40000);

  progress("enclave link down with records open, waiting for release and in verify");
  in_block_enclave(1);
  env.model.inbound.release_blocked = 1;
  held = in_new_record(10);
  in_send_full(held);
  in_wait_host_sent();
  wait_cycles(IN_VERIFY_SETTLE + 100);
  send(SIDE_H, in_data_piece(in_new_record(11), 0, 2));
  waiting = in_new_record(10);
  tlp = in_meta_one(waiting);
  send(SIDE_H, in_data_piece(waiting, 0, 4));
  send(SIDE_H, tlp);
  wait_taken(tlp);
  env.set_link(SIDE_E, 0);
  wait_cycles(300);
  reg_read(SIDE_H, 14'h200 + 14'(4 * int'(EVENT_ZEROIZE_DISCARD)));
  reg_read(SIDE_H, 14'h200 + 14'(4 * int'(EVENT_LINK_DOWN_DROP)));
  wait_idle();
  env.set_link(SIDE_E, 1);
  in_block_enclave(0);
  env.model.inbound.release_blocked = 0;
  wait_cycles(200);
  wait_idle(40000);
  for (int c = 0; c < NUM_CONTEXTS; c++)
  in_key_write(c, host_slot[c], host_key[c][host_slot[c]]);
  in_send_full(held);
  in_send_full(in_new_record(10));
  in_send_full(in_new_record(11));
  in_finish();
endtask

// Throughput of inbound records, alone and with outbound sealing
task automatic in_perf_run(bit both, output real inbound, output real outbound);
  gva_tb_host_record records[$];
  gva_tb_tlp tlps[$];
  int rx_start;
  int tx_start;
  int out_rx_start;
  int out_tx_start;
  longint first;
  longint last;
  for (int r = 0; r < IN_PERF_RECORDS; r += 8) begin
    gva_tb_host_record group[$];
    int c = (r / 8) % NUM_CONTEXTS;
    int number = in_take_numbers(c, 8);
    for (int j = 0; j < 8; j++) group.push_back(in_new_record(c, number + j));
    foreach (group[j]) tlps.push_back(in_data_piece(group[j], 0, 4));
    tlps.push_back(in_meta_piece(group));
  end
  wait_idle();
  rx_start = u_ctl_h.rx_sop_cycle.size();
  tx_start = u_ctl_e.tx_eop_cycle.size();
  out_rx_start = u_ctl_e.rx_sop_cycle.size();
  out_tx_start = u_ctl_h.tx_eop_cycle.size();
  foreach (tlps[i]) send(SIDE_H, tlps[i]);
  if (both) for (int r = 0; r < IN_PERF_RECORDS; r++) in_outbound_record(r % NUM_CONTEXTS);
  wait_idle(400000);
  first = u_ctl_h.rx_sop_cycle[rx_start];
  last = u_ctl_e.tx_eop_cycle[$];
  inbound = real'(last - first + 1) / IN_PERF_RECORDS;
  outbound = 0.0;
  if (both) begin
    first = u_ctl_e.rx_sop_cycle[out_rx_start];
    last = u_ctl_h.tx_eop_cycle[$];
    outbound = real'(last - first + 1) / IN_PERF_RECORDS;
  end
  env.scoreboard.check(u_ctl_e.tx_eop_cycle.size() - tx_start >= IN_PERF_RECORDS, $sformatf(
                       "%0d of %0d records released", u_ctl_e.tx_eop_cycle.size() - tx_start,
                       IN_PERF_RECORDS));
endtask

task automatic test_sealed_in_perf();
  real inbound;
  real outbound;
  watchdog_limit = 4000000;
  gcm_self_check();
  in_model_self_check();
  in_setup();
  set_sizes(SIDE_E, SIZE_256, SIZE_512);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  for (int s = 0; s < 2; s++) for (int t = 0; t < 6; t++) env.cfg[s].infinite[t] = 1;
  set_noise(0, 100, 100);

  progress($sformatf("%0d inbound records, only the inbound direction sealing", IN_PERF_RECORDS));
  in_perf_run(0, inbound, outbound);
  $display("sealed_in_perf: inbound %0.2f cycles per record", inbound);
  env.scoreboard.check(inbound <= 24.0, $sformatf(
                       "inbound %0.2f cycles per record, target 24", inbound));

  progress($sformatf("%0d records each way, both directions sealing", IN_PERF_RECORDS));
  in_outbound_setup();
  for (int c = 0; c < NUM_CONTEXTS; c++) outbound_number[c] = 0;
  in_probe_outbound();
  if (!in_outbound_sealing) begin
    env.scoreboard.check(0, "the outbound stage does not seal, so both directions cannot be measured");
    in_finish();
    return;
  end
  in_perf_run(1, inbound, outbound);
  $display("sealed_in_perf: inbound %0.2f cycles per record with outbound sealing", inbound);
  $display("sealed_in_perf: outbound %0.2f cycles per record with inbound sealing", outbound);
  env.scoreboard.check(inbound <= 40.0, $sformatf(
                       "inbound %0.2f cycles per record with both directions, target 40", inbound));
  env.scoreboard.check(outbound <= 40.0, $sformatf(
                       "outbound %0.2f cycles per record with both directions, target 40", outbound
                       ));
  in_finish();
endtask

function automatic bit is_inbound_test(string name);
  string names[8] = '{
      "sealed_in",
      "sealed_in_forge",
      "sealed_in_replay",
      "sealed_in_rollover",
      "sealed_in_rewrite",
      "sealed_in_full",
      "sealed_in_events",
      "sealed_in_perf"
  };
  foreach (names[i]) if (names[i] == name) return 1;
  return 0;
endfunction

task automatic run_inbound_test(string name);
  case (name)
    "sealed_in": test_sealed_in();
    "sealed_in_forge": test_sealed_in_forge();
    "sealed_in_replay": test_sealed_in_replay();
    "sealed_in_rollover": test_sealed_in_rollover();
    "sealed_in_rewrite": test_sealed_in_rewrite();
    "sealed_in_full": test_sealed_in_full();
    "sealed_in_events": test_sealed_in_events();
    "sealed_in_perf": test_sealed_in_perf();
    default: $fatal(1, "unknown inbound test %s", name);
  endcase
endtask
