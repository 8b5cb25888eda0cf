// Sealed-read tests

localparam int SR_RECORDS = SEALED_RECORDS_PER_SEGMENT;
localparam int SR_STATE_WAIT = 200000;

// Epoch and key slot that the testbench expects each context to seal with
bit [31:0] sr_epoch[SEAL_CONTEXTS];
int sr_slot[SEAL_CONTEXTS];

function automatic bit [63:0] sr_index(int c, int r);
  return 64'(sealed_segment(c)) * SR_RECORDS + 64'(r);
endfunction

function automatic bit [31:0] sr_send_salt(int c);
  return 32'h5E00_0000 | 32'(c);
endfunction

function automatic bit [31:0] sr_receive_salt(int c);
  return 32'hAE00_0000 | 32'(c);
endfunction

// Seal record r of context c under the key, send salt and epoch that the testbench loaded, with a
// random counter, and place it in host memory unless asked not to
function automatic gva_tb_sealed_record sr_make(int c, int r, bit place = 1,
                                                bit [31:0] epoch_step = 0);
  logic [7:0] plaintext[SR_RECORD_BYTES];
  gva_tb_sealed_record record;
  for (int i = 0; i < SR_RECORD_BYTES; i++) plaintext[i] = 8'($urandom());
  record = env.model.sealed_read.seal_record(c, sr_index(c, r), plaintext,
                                             context_key[c][sr_slot[c]], sr_send_salt(c),
                                             {$urandom(), $urandom()}, sr_epoch[c] + epoch_step);
  if (place) env.model.sealed_read.place(record);
  return record;
endfunction

// Fresh contents for records first to first + count - 1 of a context
task automatic sr_fill(int c, int first, int count);
  for (int r = first; r < first + count; r++) void'(sr_make(c, r));
endtask

// Enclave read of bytes from offset of record r on; the request may span records
task automatic sr_read(int c, int r, int offset, int bytes);
  access_bytes(SIDE_E, 0, 4, record_address(c, r, offset), bytes);
endtask

// Random read inside records 0 to records - 1 of a context, within one 4 KiB page
task automatic sr_random_read(int c, int records, int max_bytes);
  int start = $urandom_range(records * SR_RECORD_BYTES - 1);
  int room = 4096 - start % 4096;
  int bytes = $urandom_range(max_bytes, 1);
  if (start + bytes > records * SR_RECORD_BYTES) bytes = records * SR_RECORD_BYTES - start;
  if (bytes > room) bytes = room;
  sr_read(c, start / SR_RECORD_BYTES, start % SR_RECORD_BYTES, bytes);
endtask

// Plain read toward the host through a direct window
task automatic sr_plain_read(int max_bytes);
  random_access(SIDE_E, 0, ($urandom_range(1) == 0) ? 1 : 2, max_bytes);
endtask

// Outbound setup with a key in slot 0 of every context, and enclave reads of up to 4 KiB
task automatic sr_setup();
  sr_model_self_check();
  sealed_setup();
  foreach (sr_epoch[c]) begin
    sr_epoch[c] = 0;
    sr_slot[c]  = 0;
  end
  set_sizes(SIDE_E, SIZE_256, SIZE_4096);
  env.model.sealed_read.set_order(SR_ORDER_ARRIVAL);
endtask

// Counters that sealed reads touch on both sides, and every context's counts and holds
task automatic sr_read_state();
  event_e events[7] = '{
      EVENT_TAG_FAIL,
      EVENT_SEALED_DROP,
      EVENT_POISON_DROP,
      EVENT_CPL_ERROR,
      EVENT_UR_SENT,
      EVENT_UNEXPECTED_CPL,
      EVENT_CPL_TIMEOUT
  };
  wait_idle(SR_STATE_WAIT);
  wait_cycles(SR_CHECK_MARGIN);
  foreach (events[e]) begin
    reg_read(SIDE_E, counter_reg(events[e]));
    reg_read(SIDE_E, peer_counter_reg(events[e]));
  end
  reg_read(SIDE_E, SEAL_EVENT);
  reg_read(SIDE_E, QUARANTINE_STATUS);
  reg_read(SIDE_E, KEY_STATUS);
  for (int c = 0; c < SEAL_CONTEXTS; c++) begin
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_DROP_COUNT));
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_TAG_FAIL_COUNT));
    reg_read(SIDE_E, ctx_seal_reg(c, CTX_QUARANTINE_FAILS));
    reg_read(SIDE_E, ctx_key_reg(c, CTX_HOLDS));
  end
  wait_idle(SR_STATE_WAIT);
endtask

task automatic sr_finish();
  sr_read_state();
  env.model.sealed_read.report();
endtask

// Self-check of the sealed-read model on a private copy, with the testbench acting as the bridge

// Completions that the bridge would send for bytes first to end - 1 of a read
function automatic void sr_emulate_completions(gva_tb_scoreboard board, gva_tb_tlp request,
                                               bit [7:0] data[$], int first, int finish,
                                               int corrupt = -1);
  int total = request.request_bytes();
  int start = request.first_byte_offset();
  int current = first;
  while (current < finish) begin
    gva_tb_tlp cpl = new();
    bit [63:0] address = request.address + 64'(current);
    int chunk_end = int'(((address / 64) + 1) * 64 - request.address);
    int lane = int'(address[1:0]);
    if (chunk_end > finish) chunk_end = finish;
    cpl.fmt_type = 8'h4A;
    cpl.tc = request.tc;
    cpl.attr = request.attr;
    cpl.requester_id = request.requester_id;
    cpl.tag = request.tag;
    cpl.completer_id = board.bdf[SIDE_E];
    cpl.byte_count = 12'(total - (current - start));
    cpl.lower_addr = address[6:0];
    cpl.length = 10'((chunk_end - current + lane + 3) / 4);
    for (int i = 0; i < cpl.length_dw(); i++) begin
      bit [31:0] word = '0;
      for (int b = 0; b < 4; b++) begin
        int k = current - lane + 4 * i + b;
        if (k >= 0 && k < data.size()) word[8*b+:8] = data[k] ^ ((k == corrupt) ? 8'h01 : 8'h00);
      end
      cpl.payload.push_back(word);
    end
    cpl.pack();
    board.observe_completion(SIDE_E, cpl);
    current = chunk_end;
  end
endfunction

// Issue every expected host read of the newest sealed read and return its completions
function automatic void sr_emulate_host(gva_tb_model check, int first_tag, bit stop_at_fault = 0);
  gva_tb_sr_request sr = check.sealed_read.requests[$];
  foreach (sr.host_reads[k]) begin
    gva_tb_sr_host_read expected = sr.host_reads[k];
    gva_tb_tlp tlp = new();
    tlp.fmt_type = (expected.address[63:32] != 0) ? FMT_TYPE_MRD64 : FMT_TYPE_MRD32;
    tlp.requester_id = check.cfg[SIDE_H].bdf;
    tlp.tag = 8'(first_tag + k);
    if (expected.half == 1) tlp.tag = sr.host_reads[k-1].tag;
    tlp.length = 10'(expected.bytes / 4);
    tlp.first_be = 4'hF;
    tlp.last_be = 4'hF;
    tlp.address = expected.address;
    tlp.pack();
    check.scoreboard.require(check.sealed_read.observe_host_read(tlp),
                             "sealed-read self-check: expected host read not claimed");
    while (check.cfg[SIDE_H].completions.size() > 0) begin
      gva_tb_tlp cpl = check.cfg[SIDE_H].completions.pop_front();
      void'(check.cfg[SIDE_H].completion_due.pop_front());
      check.rx_tlp(SIDE_H, cpl);
    end
    if (stop_at_fault && sr.fail_record >= 0) return;
  end
endfunction

task automatic sr_model_self_check();
  gva_tb_side_cfg cfg_e = new();
  gva_tb_side_cfg cfg_h = new();
  gva_tb_scoreboard board = new();
  gva_tb_model check = new(cfg_e, cfg_h, board);
  gva_tb_sealed_read model = check.sealed_read;
  gva_tb_sealed_record records[3];
  gva_tb_tlp tlp;
  bit [7:0] data[$];
  logic [7:0] plaintext[SR_RECORD_BYTES];
  int c = 3;
  int n = sealed_segment(c);
  int failed;
  int expected_failures;
  bit [255:0] key = random_key();
  cfg_e.bdf = env.cfg[SIDE_E].bdf;
  cfg_h.bdf = env.cfg[SIDE_H].bdf;
  cfg_e.max_read_request = SIZE_4096;
  board.bdf[SIDE_E] = cfg_e.bdf;
  board.mps_bytes[SIDE_E] = 256;
  board.fail_limit = 1000;
  board.quiet = 1;
  model.host_memory = new(8'hA5);
  check.lut_enable[SIDE_E] = 1;
  check.lut_size[SIDE_E] = 6'(LUT_LOG2);
  check.segment_ctrl[SIDE_E][n] = 12'h00F | 12'(c) << 8;
  check.segment_base[SIDE_E][n] = segment_base(SIDE_E, n) >> 12;
  check.metadata_base = METADATA_HIGH_BASE;
  check.metadata_size = 6'(METADATA_LOG2);
  check.seal.ctx[c].key[0] = key;
  check.seal.ctx[c].slot_valid[0] = 1;
  check.seal.ctx[c].salt_send = sr_send_salt(c);
  check.seal.ctx[c].salt_receive = sr_receive_salt(c);
  for (int r = 0; r < 3; r++) begin
    for (int i = 0; i < SR_RECORD_BYTES; i++) plaintext[i] = 8'($urandom());
    records[r] = model.seal_record(c, sr_index(c, 7 + r), plaintext, key, sr_send_salt(c),
                                   64'(100 + r), 0);
    model.place(records[r]);
  end

  // Three records from byte 16 of the first: the plaintext comes back, and a wrong byte is caught
  for (int pass = 0; pass < 2; pass++) begin
    tlp = new_request(SIDE_E, FMT_TYPE_MRD32, 4, record_address(c, 7, 16), 188, 4'hF, 4'hF);
    tlp.pack();
    tlp.eop_cycle = 1;
    check.rx_tlp(SIDE_E, tlp);
    // Record 7 ends a group of eight, so records 8 and 9 share the second metadata read
    env.scoreboard.check(model.requests[$].host_reads.size() == 5 &&
                         model.requests[$].host_reads[0].bytes == 32 &&
                         model.requests[$].host_reads[0].address == records[0].metadata_address &&
                         model.requests[$].host_reads[1].address == records[0].data_address &&
                         model.requests[$].host_reads[2].bytes == 64 &&
                         model.requests[$].host_reads[2].address == records[1].metadata_address &&
                         model.requests[$].host_reads[4].address == records[2].data_address,
                         "sealed-read self-check: host reads of three records mispredicted");
    sr_emulate_host(check, 8 * pass);
    data.delete();
    for (int k = 0; k < 188 * 4; k++) data.push_back(records[(16 + k) / 256].plaintext[(16 + k) % 256]);
    failed = board.failed;
    sr_emulate_completions(board, tlp, data, 0, 188 * 4, (pass == 1) ? 300 : -1);
    env.scoreboard.check(board.failed - failed == pass && board.completions[SIDE_E].size() == 0,
                         $sformatf("sealed-read self-check: good read pass %0d gave %0d mismatches",
                                   pass, board.failed - failed));
  end

  // A forged middle record: the first record may come back, then one Completer Abort
  records[1].ciphertext[9] ^= 8'h20;
  model.place(records[1]);
  for (int pass = 0; pass < 2; pass++) begin
    gva_tb_tlp abort = new();
    tlp = new_request(SIDE_E, FMT_TYPE_MRD32, 4, record_address(c, 7, 0), 192, 4'hF, 4'hF);
    tlp.pack();
    tlp.eop_cycle = 1;
    check.rx_tlp(SIDE_E, tlp);
    sr_emulate_host(check, 16 + 8 * pass);
    data.delete();
    for (int k = 0; k < 768; k++) data.push_back(records[k / 256].plaintext[k % 256]);
    failed = board.failed;
    sr_emulate_completions(board, tlp, data, 0, (pass == 0) ? 256 : 320);
    abort.fmt_type = 8'h0A;
    abort.status = 3'(CPL_CA);
    abort.tc = tlp.tc;
    abort.attr = tlp.attr;
    abort.requester_id = tlp.requester_id;
    abort.tag = tlp.tag;
    abort.completer_id = board.bdf[SIDE_E];
    abort.pack();
    board.observe_completion(SIDE_E, abort);
    expected_failures = (pass == 0) ? 0 : 2;
    env.scoreboard.check(board.failed - failed == expected_failures &&
                         board.completions[SIDE_E].size() == 0, $sformatf(
                         "sealed-read self-check: forged record pass %0d gave %0d mismatches",
                         pass, board.failed - failed));
  end
  env.scoreboard.check(check.counter[SIDE_E][EVENT_TAG_FAIL] == 2 &&
                       check.seal.tag_fail_count[c] == 2 && check.seal.quarantine_fails[c] == 2,
                       "sealed-read self-check: tag failures not counted");

  // A poisoned data completion of the third record ends the read there
  records[1].ciphertext[9] ^= 8'h20;
  model.place(records[1]);
  model.add_fault(0, sr_index(c, 9), SR_FAULT_POISON);
  tlp = new_request(SIDE_E, FMT_TYPE_MRD32, 4, record_address(c, 7, 0), 192, 4'hF, 4'hF);
  tlp.pack();
  tlp.eop_cycle = 1;
  check.rx_tlp(SIDE_E, tlp);
  sr_emulate_host(check, 40);
  env.scoreboard.check(model.requests[$].read.abort_at == 512 &&
                       check.counter[SIDE_E][EVENT_POISON_DROP] == 1,
                       "sealed-read self-check: poisoned data completion mispredicted");
  env.scoreboard.check(board.failed == 3, $sformatf(
                       "sealed-read self-check: %0d mismatches on the private scoreboard, 3 planted",
                       board.failed));
  progress("sealed-read model self-check done");
endtask

// Issue one expected host read on a private model and take its completions
function automatic void sr_self_host_read(gva_tb_model check, gva_tb_sr_host_read expected,
                                          bit [7:0] tag, ref gva_tb_tlp completions[$]);
  gva_tb_tlp tlp = new();
  tlp.fmt_type = (expected.address[63:32] != 0) ? FMT_TYPE_MRD64 : FMT_TYPE_MRD32;
  tlp.requester_id = check.cfg[SIDE_H].bdf;
  tlp.tag = tag;
  tlp.length = 10'(expected.bytes / 4);
  tlp.first_be = 4'hF;
  tlp.last_be = 4'hF;
  tlp.address = expected.address;
  tlp.pack();
  check.scoreboard.require(check.sealed_read.observe_host_read(tlp),
                           "sealed-read end self-check: expected host read not claimed");
  while (check.cfg[SIDE_H].completions.size() > 0) begin
    completions.push_back(check.cfg[SIDE_H].completions.pop_front());
    void'(check.cfg[SIDE_H].completion_due.pop_front());
  end
endfunction

function automatic void sr_self_deliver(gva_tb_model check, ref gva_tb_tlp completions[$]);
  while (completions.size() > 0) check.rx_tlp(SIDE_H, completions.pop_front());
endfunction

// Self-check of the model's end check on a private copy. A read of records 7 to 11 fails on
// record 8 and ends with one Completer Abort. Its data read of record 9 may have been queued
// before the end and passes. Its data read of record 10 takes a tag that another read freed after
// the end, and that of record 11 leaves after H TX has settled, so both are caught.
task automatic sr_end_self_check(int settle);
  gva_tb_side_cfg cfg_e = new();
  gva_tb_side_cfg cfg_h = new();
  gva_tb_scoreboard board = new();
  gva_tb_model check = new(cfg_e, cfg_h, board);
  gva_tb_sealed_read model = check.sealed_read;
  gva_tb_sealed_record records[6];
  gva_tb_sr_request ended;
  gva_tb_sr_request other;
  gva_tb_tlp tlp;
  gva_tb_tlp abort = new();
  gva_tb_tlp completions[$];
  gva_tb_tlp held[$];
  logic [7:0] plaintext[SR_RECORD_BYTES];
  bit [7:0] data[$];
  bit [255:0] key = random_key();
  int indexes[6] = '{7, 8, 9, 10, 11, 16};
  int c = 3;
  int n = sealed_segment(c);
  int failed;
  cfg_e.bdf = env.cfg[SIDE_E].bdf;
  cfg_h.bdf = env.cfg[SIDE_H].bdf;
  cfg_e.max_read_request = SIZE_4096;
  board.bdf[SIDE_E] = cfg_e.bdf;
  board.mps_bytes[SIDE_E] = 256;
  board.fail_limit = 1000;
  board.quiet = 1;
  model.host_memory = new(8'hA5);
  model.settle_cycles = settle;
  check.lut_enable[SIDE_E] = 1;
  check.lut_size[SIDE_E] = 6'(LUT_LOG2);
  check.segment_ctrl[SIDE_E][n] = 12'h00F | 12'(c) << 8;
  check.segment_base[SIDE_E][n] = segment_base(SIDE_E, n) >> 12;
  check.metadata_base = METADATA_HIGH_BASE;
  check.metadata_size = 6'(METADATA_LOG2);
  check.seal.ctx[c].key[0] = key;
  check.seal.ctx[c].slot_valid[0] = 1;
  check.seal.ctx[c].salt_send = sr_send_salt(c);
  check.seal.ctx[c].salt_receive = sr_receive_salt(c);
  check.cycle = 10;

  // Records 7 to 11 and 16, with a changed ciphertext byte in record 8
  foreach (records[r]) begin
    for (int i = 0; i < SR_RECORD_BYTES; i++) plaintext[i] = 8'($urandom());
    records[r] = model.seal_record(c, sr_index(c, indexes[r]), plaintext, key, sr_send_salt(c),
                                   64'(200 + r), 0);
    if (r == 1) records[r].ciphertext[9] ^= 8'h20;
    model.place(records[r]);
  end

  // The read to end, and a read of record 16 whose metadata is held
  tlp = new_request(SIDE_E, FMT_TYPE_MRD32, 4, record_address(c, 7, 0), 320, 4'hF, 4'hF);
  tlp.pack();
  tlp.eop_cycle = 1;
  check.rx_tlp(SIDE_E, tlp);
  ended = model.requests[$];
  tlp = new_request(SIDE_E, FMT_TYPE_MRD32, 4, record_address(c, 16, 0), 64, 4'hF, 4'hF);
  tlp.pack();
  tlp.eop_cycle = 2;
  check.rx_tlp(SIDE_E, tlp);
  other = model.requests[$];
  env.scoreboard.check(ended.host_reads.size() == 7 && ended.host_reads[2].bytes == 128,
                       "sealed-read end self-check: host reads of records 7 to 11 mispredicted");
  if (ended.host_reads.size() != 7) return;

  // Both metadata groups and the data of records 7 and 8 arrive, and record 8 fails
  for (int k = 0; k < 4; k++) begin
    sr_self_host_read(check, ended.host_reads[k], 8'(1 + k), completions);
    sr_self_deliver(check, completions);
  end
  sr_self_host_read(check, other.host_reads[0], 8'd5, held);
  env.scoreboard.check(ended.fail_record == 1 && ended.read.abort_at == 256,
                       "sealed-read end self-check: failure of record 8 mispredicted");

  // Record 7 returns, then the Completer Abort, which the model sees end the read
  for (int k = 0; k < SR_RECORD_BYTES; k++) data.push_back(records[0].plaintext[k]);
  sr_emulate_completions(board, ended.request, data, 0, SR_RECORD_BYTES);
  abort.fmt_type = 8'h0A;
  abort.status = 3'(CPL_CA);
  abort.tc = ended.request.tc;
  abort.attr = ended.request.attr;
  abort.requester_id = ended.request.requester_id;
  abort.tag = ended.request.tag;
  abort.completer_id = board.bdf[SIDE_E];
  abort.pack();
  board.observe_completion(SIDE_E, abort);
  check.cycle++;
  model.tick();
  env.scoreboard.check(ended.read.done && ended.end_cycle != 0 && board.failed == 0, $sformatf(
                       "sealed-read end self-check: read not ended cleanly (%0d mismatches)",
                       board.failed));

  // Record 9 may have been queued before the end
  failed = board.failed;
  check.cycle++;
  sr_self_host_read(check, ended.host_reads[4], 8'd6, completions);
  env.scoreboard.check(board.failed == failed,
                       "sealed-read end self-check: a host read that may have been queued before the end was flagged");

  // Record 10 on the tag that record 16's metadata freed after the end
  check.cycle++;
  sr_self_deliver(check, held);
  failed = board.failed;
  check.cycle++;
  sr_self_host_read(check, ended.host_reads[5], 8'd5, completions);
  env.scoreboard.check(board.failed == failed + 1,
                       "sealed-read end self-check: a host read on a tag freed after the end was not flagged");

  // Record 11 after H TX has settled
  for (int i = 0; i < settle; i++) begin
    check.cycle++;
    model.host_tx_sample(1);
  end
  failed = board.failed;
  check.cycle++;
  sr_self_host_read(check, ended.host_reads[6], 8'd7, completions);
  env.scoreboard.check(board.failed == failed + 1,
                       "sealed-read end self-check: a host read after H TX settled was not flagged");
  progress("sealed-read end self-check done");
endtask

// Directed reads of one context: whole, partial, spanning records and groups, 4 KiB and 1 DW
task automatic sr_directed_reads(int c);
  sr_read(c, 0, 0, 256);
  sr_read(c, 5, 0, 256);
  sr_read(c, 1, 4, 100);
  sr_read(c, 2, 1, 3);
  sr_read(c, 3, 77, 179);
  sr_read(c, 6, 200, 112);
  sr_read(c, 3, 100, 600);
  sr_read(c, 3, 128, 300);
  sr_read(c, 6, 16, 900);
  sr_read(c, 7, 0, 2048);
  sr_read(c, 16, 0, 4096);
  sr_read(c, 0, 0, 4096);
  sr_read(c, 4, 8, 4);
  sr_read(c, 4, 13, 2);
  sr_read(c, 7, 255, 1);
  sr_read(c, 9, 0, 1);
  sr_read(c, 9, 6, 2);
  sr_read(c, 10, 252, 4);
endtask

// First data beat of a read's first completion against its first record's last host completion
task automatic sr_latency_reads();
  int worst = 0;
  set_noise(0, 100, 100);
  env.model.sealed_read.set_order(SR_ORDER_ARRIVAL);
  for (int i = 0; i < 8; i++) begin
    int c = i % 4;
    int first = u_ctl_e.tx_first_data_cycle.size();
    gva_tb_sr_request sr;
    int latency;
    sr_read(c, 2 + i, (i % 2) * 64, (i < 4) ? SR_RECORD_BYTES : 96);
    wait_idle(20000);
    sr = env.model.sealed_read.requests[$];
    env.scoreboard.check(u_ctl_e.tx_first_data_cycle.size() > first &&
                         sr.records[0].arrival_cycle > 0, $sformatf(
                         "sealed read %0d of the latency run has no completion or no record data", i
                         ));
    if (u_ctl_e.tx_first_data_cycle.size() <= first) continue;
    latency = int'(u_ctl_e.tx_first_data_cycle[first] - sr.records[0].arrival_cycle);
    if (latency > worst) worst = latency;
    env.scoreboard.check(latency <= 32, $sformatf(
                         "sealed read %0d: first data beat %0d cycles after its record's last host completion, limit 32",
                         i, latency));
  end
  progress($sformatf("worst first-beat latency of a record %0d cycles (limit 32)", worst));
  set_noise(10, 80, 100);
endtask

// Whole and partial records, spans, 4 KiB and 1-DW reads at every size pairing
task automatic test_sealed_read();
  size_code_e host_sizes[3] = '{SIZE_128, SIZE_256, SIZE_512};
  size_code_e payloads[2] = '{SIZE_128, SIZE_256};
  int pieces[$];
  sr_setup();
  set_noise(10, 80, 100);
  foreach (host_sizes[h]) begin
    foreach (payloads[p]) begin
      int c = (2 * h + p) % 8;
      set_sizes(SIDE_H, SIZE_256, host_sizes[h]);
      set_sizes(SIDE_E, payloads[p], SIZE_4096);
      env.cfg[SIDE_H].rcb = ((h + p) % 2 == 0) ? 64 : 128;
      progress($sformatf(
               "context %0d, host max read request %0d, enclave max payload %0d, host RCB %0d",
               c,
               env.cfg[SIDE_H].mrrs_bytes(),
               env.cfg[SIDE_E].mps_bytes(),
               env.cfg[SIDE_H].rcb
               ));
      sr_fill(c, 0, 32);
      sr_directed_reads(c);
      wait_idle(100000);
      progress("random reads of up to 4 KiB");
      for (int i = 0; i < 24; i++) sr_random_read(c, 32, (i % 3 == 0) ? 4096 : 300);
      wait_idle(100000);
    end
  end

  // Metadata region below 4 GiB, with low base bits that the mask drops
  progress("metadata region of 64 KiB below 4 GiB");
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  env.cfg[SIDE_H].rcb = 64;
  set_metadata(METADATA_LOW_BASE | 64'h1234, 16);
  read_back();
  for (int c = 8; c < 12; c++) begin
    sr_fill(c, 0, 16);
    sr_read(c, 0, 0, 4096);
    sr_read(c, 7, 40, 300);
  end
  wait_idle(100000);
  set_metadata(METADATA_HIGH_BASE, METADATA_LOG2);
  read_back();

  // Quiet link: a record's first completion follows its data within 32 cycles
  progress("latency of single reads on a quiet link");
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  set_sizes(SIDE_E, SIZE_256, SIZE_4096);
  sr_latency_reads();

  // Records sealed by the bridge and read back behind their writes
  progress("records written by the enclave and read back at once");
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  for (int i = 0; i < 16; i++) begin
    int c = 8 + i % 8;
    int r = 40 + i;
    random_pieces(4, pieces);
    sealed_record(c, r, pieces);
    sr_read(c, r, 0, 256);
    sr_read(c, r, 64 * (i % 4), 64);
  end
  wait_idle(100000);
  sr_finish();
endtask

// Run one failing read, then read the context's good records again
task automatic sr_forge_case(string label, int c, int first, int count);
  progress(label);
  sr_read(c, first, 0, count * SR_RECORD_BYTES);
  wait_idle(100000);
  sr_read(c, first, 0, SR_RECORD_BYTES);
  if (count > 1) sr_read(c, first + count - 1, 0, SR_RECORD_BYTES);
  wait_idle(100000);
endtask

// Forged records, missing keys, quarantine and completion errors, each ending one read
task automatic test_sealed_read_forge();
  gva_tb_sealed_record record;
  gva_tb_sealed_record moved;
  sr_setup();
  set_noise(10, 80, 100);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  env.cfg[SIDE_H].rcb = 64;
  for (int c = 0; c < SEAL_CONTEXTS; c++) sr_fill(c, 40, 3);
  wait_idle();

  // Record contents, each in the middle of a three-record read
  record = sr_make(0, 41, 0);
  record.ciphertext[77] ^= 8'h01;
  env.model.sealed_read.place(record);
  sr_forge_case("forged data", 0, 40, 3);

  record = sr_make(1, 41, 0);
  record.metadata[21] ^= 8'h80;
  env.model.sealed_read.place(record);
  sr_forge_case("forged metadata tag", 1, 40, 3);

  record = sr_make(2, 41, 0);
  record.metadata[0] ^= 8'h01;
  env.model.sealed_read.place(record);
  sr_forge_case("changed counter", 2, 40, 3);

  void'(sr_make(3, 41, 1, 1));
  sr_forge_case("epoch one above the current one", 3, 40, 3);

  void'(sr_make(4, 41, 1, '1));
  sr_forge_case("epoch one below the current one, no grace", 4, 40, 3);

  moved = sr_make(5, 44, 0);
  record = sr_make(5, 41, 0);
  moved.data_address = record.data_address;
  moved.metadata_address = record.metadata_address;
  env.model.sealed_read.place(moved);
  sr_forge_case("record moved to another index", 5, 40, 3);

  // Metadata bytes 12 to 15 are ignored
  record = sr_make(5, 41, 0);
  record.metadata[13] = 8'h5A;
  env.model.sealed_read.place(record);
  sr_forge_case("nonzero metadata bytes 12 to 15 pass", 5, 40, 3);
  sr_read_state();

  // Context state: no key, equal salts
  progress("no key after a zeroize");
  zeroize_settled(6);
  sr_read(6, 40, 0, SR_RECORD_BYTES);
  wait_idle(100000);
  wait_cycles(SR_CHECK_MARGIN);
  load_key(6, 0);
  read_back();
  sr_fill(6, 40, 3);
  sr_forge_case("new key after the zeroize", 6, 40, 3);

  progress("equal salts");
  set_salts(7, 32'h1234_5678, 32'h1234_5678);
  read_back();
  sr_read(7, 41, 0, SR_RECORD_BYTES);
  wait_idle(100000);
  set_salts(7, sr_send_salt(7), sr_receive_salt(7));
  read_back();
  sr_forge_case("distinct salts again", 7, 40, 3);
  sr_read_state();

  // Quarantine after two tag failures, then release
  progress("quarantine at a threshold of two");
  reg_write(SIDE_E, QUARANTINE_THRESHOLD, 32'd2);
  read_back();
  for (int i = 0; i < 2; i++) begin
    record = sr_make(8, 50 + i, 0);
    record.ciphertext[i] ^= 8'h10;
    env.model.sealed_read.place(record);
    sr_read(8, 50 + i, 0, SR_RECORD_BYTES);
    wait_idle(100000);
  end
  reg_read(SIDE_E, QUARANTINE_STATUS);
  reg_read(SIDE_E, SEAL_EVENT);
  wait_idle();
  progress("reads of a quarantined context");
  sr_read(8, 40, 0, SR_RECORD_BYTES);
  wait_idle(100000);
  sr_read(8, 40, 0, 3 * SR_RECORD_BYTES);
  wait_idle(100000);
  sr_read_state();
  reg_write(SIDE_E, QUARANTINE_STATUS, 32'h1 << 8);
  reg_write(SIDE_E, QUARANTINE_THRESHOLD, 32'd16);
  read_back();
  sr_forge_case("released context", 8, 40, 3);

  // Host completion errors on metadata and data reads
  env.model.sealed_read.add_fault(1, sr_index(9, 41), SR_FAULT_POISON);
  sr_forge_case("poisoned metadata completion", 9, 40, 3);
  env.model.sealed_read.add_fault(0, sr_index(10, 41), SR_FAULT_POISON);
  sr_forge_case("poisoned data completion", 10, 40, 3);
  env.model.sealed_read.add_fault(1, sr_index(11, 41), SR_FAULT_UR);
  sr_forge_case("metadata read answered with UR", 11, 40, 3);
  env.model.sealed_read.add_fault(1, sr_index(12, 40), SR_FAULT_CA);
  sr_forge_case("metadata read answered with CA", 12, 40, 3);
  env.model.sealed_read.add_fault(0, sr_index(13, 41), SR_FAULT_UR);
  sr_forge_case("data read answered with UR", 13, 40, 3);
  env.model.sealed_read.add_fault(0, sr_index(14, 42), SR_FAULT_CA);
  sr_forge_case("data read answered with CA", 14, 40, 3);
  sr_read_state();

  // The same errors when records are read in two halves
  progress("host max read request 128");
  set_sizes(SIDE_H, SIZE_256, SIZE_128);
  env.cfg[SIDE_H].rcb = 128;
  env.model.sealed_read.add_fault(0, sr_index(15, 41), SR_FAULT_POISON);
  sr_forge_case("poisoned first half of a record", 15, 40, 3);
  env.model.sealed_read.add_fault(1, sr_index(15, 42), SR_FAULT_POISON);
  sr_forge_case("poisoned metadata, four-record groups", 15, 40, 3);
  env.model.sealed_read.add_fault(0, sr_index(9, 40), SR_FAULT_CA);
  sr_forge_case("first half answered with CA", 9, 40, 3);
  record = sr_make(10, 42, 0);
  record.ciphertext[200] ^= 8'h04;
  env.model.sealed_read.place(record);
  sr_forge_case("forged second half", 10, 40, 3);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  env.cfg[SIDE_H].rcb = 64;
  sr_read_state();

  // Epochs across two rollovers: the previous epoch passes during grace and fails after it
  progress("rollover to slot 1: records of both epochs during grace");
  wait_cycles(SR_CHECK_MARGIN);
  load_key(12, 1);
  reg_write(SIDE_E, ctx_key_reg(12, CTX_CONTROL), 32'h1);
  read_back();
  sr_fill(12, 60, 2);
  sr_epoch[12] = 1;
  sr_slot[12] = 1;
  sr_fill(12, 62, 2);
  sr_read(12, 60, 0, 4 * SR_RECORD_BYTES);
  wait_idle(100000);
  sr_read(12, 61, 128, 2 * SR_RECORD_BYTES);
  wait_idle(100000);
  progress("rollover back to slot 0 with a grace of 2 us, reads after grace");
  reg_write(SIDE_E, SEAL_GRACE, 32'd2);
  reg_write(SIDE_E, ctx_key_reg(12, CTX_CONTROL), 32'h1);
  read_back();
  sr_epoch[12] = 2;
  sr_slot[12] = 0;
  wait_cycles(8 * 533);
  reg_read(SIDE_E, ctx_key_reg(12, CTX_KEY_STATUS));
  reg_read(SIDE_E, ctx_key_reg(12, CTX_EPOCH));
  wait_idle();
  sr_read(12, 62, 0, SR_RECORD_BYTES);
  wait_idle(100000);
  sr_read(12, 60, 0, SR_RECORD_BYTES);
  wait_idle(100000);
  sr_fill(12, 64, 2);
  sr_read(12, 64, 0, 2 * SR_RECORD_BYTES);
  wait_idle(100000);
  reg_write(SIDE_E, SEAL_GRACE, 32'd1000);
  read_back();

  // A record holds its slot from its data read until its tag check
  progress("slot hold while a record's data is held back");
  env.model.sealed_read.set_order(SR_ORDER_INTERLEAVE, 0, 1000000);
  sr_read(0, 40, 0, SR_RECORD_BYTES);
  wait_cycles(600);
  env.scoreboard.check(env.model.sealed_read.holds_settled(0) && env.model.seal.holds[0][0] == 1,
                       $sformatf("hold check cannot run: context 0 holds %0d, settled %0d",
                                 env.model.seal.holds[0][0],
                                 env.model.sealed_read.holds_settled(0)));
  reg_read(SIDE_E, ctx_key_reg(0, CTX_HOLDS));
  wait_cycles(300);
  env.model.sealed_read.set_order(SR_ORDER_ARRIVAL);
  wait_idle(100000);
  reg_read(SIDE_E, ctx_key_reg(0, CTX_HOLDS));
  wait_idle();

  // Host reads that are never answered time out like plain reads
  progress("metadata and data reads that time out");
  reg_write(SIDE_E, REG_TIME_BASE, 32'd2);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd50);
  read_back();
  env.model.sealed_read.add_fault(1, sr_index(13, 41), SR_FAULT_SILENT);
  sr_forge_case("metadata read never answered", 13, 40, 3);
  env.model.sealed_read.add_fault(0, sr_index(14, 41), SR_FAULT_SILENT);
  sr_forge_case("data read never answered", 14, 40, 3);
  reg_write(SIDE_E, REG_TIME_BASE, 32'd533);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd50000);
  read_back();
  sr_read_state();

  // Reads that never become sealed reads are refused with UR
  progress("refused reads: read enable clear, upper half on side E, host reads of sealed data");
  set_sealed_segment(sealed_segment(15), 15, segment_base(SIDE_E, sealed_segment(15)), 0, 1);
  sr_read(15, 40, 0, SR_RECORD_BYTES);
  read_dw(SIDE_E, 4, BAR_BASE[4] | (64'h1 << (LUT_LOG2 - 1)) | 64'h200, 8, 4'hF, 4'hF);
  read_dw(SIDE_H, 4, BAR_BASE[4] | (64'h1 << (LUT_LOG2 - 1)) | 64'h200, 8, 4'hF, 4'hF);
  read_dw(SIDE_H, 4, segment_address(SEGMENT_SEALED, 64'h300), 16, 4'hF, 4'hF);
  wait_idle();
  set_sealed_segment(sealed_segment(15), 15, segment_base(SIDE_E, sealed_segment(15)));
  sr_read(15, 40, 0, SR_RECORD_BYTES);
  sr_finish();
endtask

// Completion order, split and interleave, many reads at once, and host reads of 128 bytes
task automatic test_sealed_read_order();
  int rcbs[2] = '{64, 128};
  int pairs;
  sr_setup();
  set_noise(10, 80, 100);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  for (int c = 0; c < 8; c++) sr_fill(c, 0, 32);
  wait_idle();

  // Plain reads alone with host completions in random order
  env.cfg[SIDE_H].rcb = 64;
  env.model.sealed_read.set_order(SR_ORDER_RANDOM, 8, 400);
  progress("plain reads with host completions in random order");
  for (int i = 0; i < 16; i++) sr_plain_read(1024);
  wait_idle(200000);

  // Completions split at the RCB and returned in random legal order
  foreach (rcbs[k]) begin
    env.cfg[SIDE_H].rcb = rcbs[k];
    env.model.sealed_read.set_order(SR_ORDER_RANDOM, 8, 400, 30 * k);
    progress($sformatf("random completion order, host RCB %0d", rcbs[k]));
    for (int i = 0; i < 12; i++) begin
      sr_random_read(i % 8, 32, (i % 4 == 0) ? 4096 : 700);
      if (i % 3 == 0) sr_plain_read(512);
    end
    wait_idle(200000);
  end
  env.scoreboard.check(env.model.sealed_read.completions_reordered > 0,
                       "no host completion was returned out of order");

  // Two reads whose data completions come line by line: A0, B0, A1, B1
  env.cfg[SIDE_H].rcb = 64;
  env.model.sealed_read.set_order(SR_ORDER_INTERLEAVE, 0, 3000);
  progress("data completions of two sealed reads interleaved line by line");
  pairs = env.model.sealed_read.interleaved_pairs;
  sr_read(0, 3, 0, SR_RECORD_BYTES);
  sr_read(1, 7, 0, SR_RECORD_BYTES);
  wait_idle(100000);
  sr_read(2, 8, 0, 4 * SR_RECORD_BYTES);
  sr_read(3, 12, 16, 3 * SR_RECORD_BYTES);
  wait_idle(100000);
  set_sizes(SIDE_H, SIZE_256, SIZE_128);
  sr_read(4, 1, 0, 2 * SR_RECORD_BYTES);
  sr_read(5, 2, 0, 2 * SR_RECORD_BYTES);
  wait_idle(100000);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  env.scoreboard.check(env.model.sealed_read.interleaved_pairs > pairs, $sformatf(
                       "no two sealed data reads were outstanding together (%0d pairs)",
                       env.model.sealed_read.interleaved_pairs - pairs));
  progress($sformatf("%0d pairs of data reads interleaved",
                     env.model.sealed_read.interleaved_pairs - pairs));

  // Many sealed reads outstanding at once, plain reads mixed in, completions held back
  env.model.sealed_read.set_order(SR_ORDER_RANDOM, 4, 800);
  progress("sixteen sealed reads outstanding with plain reads mixed in");
  for (int i = 0; i < 16; i++) begin
    sr_read(i % 8, 16 * ((i / 8) % 2), 0, 4096);
    if (i % 4 == 0) sr_plain_read(1024);
  end
  wait_idle(400000);
  for (int i = 0; i < 24; i++) begin
    sr_random_read(i % 8, 32, 2048);
    if (i % 2 == 0) sr_plain_read(256);
  end
  wait_idle(400000);
  progress($sformatf("at most %0d sealed-read host reads were outstanding together",
                     env.model.sealed_read.most_outstanding));

  // Host max read request 128: four-record metadata groups and records in two halves
  set_sizes(SIDE_H, SIZE_256, SIZE_128);
  foreach (rcbs[k]) begin
    env.cfg[SIDE_H].rcb = rcbs[k];
    env.model.sealed_read.set_order(SR_ORDER_RANDOM, 6, 600);
    progress($sformatf("host max read request 128, RCB %0d, random order", rcbs[k]));
    for (int i = 0; i < 12; i++) begin
      sr_random_read(i % 8, 32, (i % 3 == 0) ? 4096 : 900);
      if (i % 3 == 1) sr_plain_read(512);
    end
    wait_idle(400000);
  end
  env.model.sealed_read.set_order(SR_ORDER_ARRIVAL);
  sr_finish();
endtask

function automatic bit sealed_read_test_known(string name);
  return name inside {"sealed_read", "sealed_read_forge", "sealed_read_order"};
endfunction

task automatic run_sealed_read_test(string name);
  case (name)
    "sealed_read": test_sealed_read();
    "sealed_read_forge": test_sealed_read_forge();
    "sealed_read_order": test_sealed_read_order();
    default: ;
  endcase
endtask
