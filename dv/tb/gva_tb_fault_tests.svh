// Rollover boundary, metadata fate and sealed-read count tests

localparam int FAULT_READ_LIMIT = 20000;

// Register values of one side, read in one burst and returned in request order
task automatic fault_read_registers(int side, bit [13:0] offsets[$], output bit [31:0] values[$]);
  gva_tb_tlp requests[$];
  int waited = 0;
  env.scoreboard.keep_register_values = 1;
  values.delete();
  foreach (offsets[i]) begin
    gva_tb_tlp tlp = new_request(
        side, FMT_TYPE_MRD32, 0, BAR0_BASE[side] | 64'(offsets[i]), 1, 4'hF, 4'h0
    );
    requests.push_back(tlp);
    values.push_back('0);
    send(side, tlp);
  end
  while (waited < FAULT_READ_LIMIT) begin
    int left = 0;
    foreach (requests[k]) begin
      if (requests[k] == null) continue;
      left++;
      foreach (env.scoreboard.register_requests[side][i]) begin
        if (env.scoreboard.register_requests[side][i] == requests[k]) begin
          values[k] = env.scoreboard.register_values[side][i];
          env.scoreboard.register_requests[side].delete(i);
          env.scoreboard.register_values[side].delete(i);
          requests[k] = null;
          left--;
          break;
        end
      end
    end
    if (left == 0) break;
    @(posedge clk);
    waited++;
  end
  env.scoreboard.keep_register_values = 0;
  env.scoreboard.check(waited < FAULT_READ_LIMIT, $sformatf(
                       "side %0d register burst of %0d reads not completed in %0d cycles", side,
                       offsets.size(), FAULT_READ_LIMIT));
endtask

// Rollover boundary

// Load the other slot of a context and open record r with its first TLP
task automatic rollover_open(int c, int r, int bytes);
  load_key(c, !env.model.seal.ctx[c].active);
  read_back();
  sealed_write(c, r, 0, bytes);
  wait_idle();
endtask

// Request the rollover and read it back as pending behind the open record
task automatic rollover_request(int c);
  gva_tb_seal_context state = env.model.seal.ctx[c];
  reg_write(SIDE_E, ctx_key_reg(c, CTX_CONTROL), 32'h1);
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
  reg_read(SIDE_E, ctx_key_reg(c, CTX_EPOCH));
  wait_idle();
  env.scoreboard.check(state.rollover_pending == state.open, $sformatf(
                       "testbench: context %0d rollover pending %0d with a record open %0d", c,
                       state.rollover_pending, state.open));
endtask

// Epoch and active slot of contexts after their new records
task automatic rollover_state(int contexts[$]);
  wait_idle();
  foreach (contexts[i]) begin
    reg_read(SIDE_E, ctx_key_reg(contexts[i], CTX_EPOCH));
    reg_read(SIDE_E, ctx_key_reg(contexts[i], CTX_KEY_STATUS));
    reg_read(SIDE_E, ctx_key_reg(contexts[i], CTX_COUNTER_LO), 2);
  end
  wait_idle();
endtask

// Queue sealed TLPs at once so that E RX takes them back to back
task automatic rollover_burst(gva_tb_tlp tlps[$]);
  foreach (tlps[i]) send(SIDE_E, tlps[i]);
  wait_idle();
endtask

task automatic test_sealed_rollover_boundary();
  gva_tb_tlp tlps[$];
  gva_tb_tlp poisoned;
  int several[$];
  sealed_setup();
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  set_noise(0, 100, 100);

  progress("record completed, then a new record right behind it");
  rollover_open(1, 20, 64);
  rollover_request(1);
  tlps = '{sealed_tlp(1, 20, 64, 192), sealed_tlp(1, 21, 0, 256)};
  rollover_burst(tlps);
  rollover_state('{1});

  progress("record abandoned by a poisoned TLP, then a new record right behind it");
  rollover_open(2, 20, 64);
  rollover_request(2);
  poisoned = sealed_tlp(2, 20, 64, 64);
  poisoned.ep = 1;
  tlps = '{poisoned, sealed_tlp(2, 21, 0, 256)};
  rollover_burst(tlps);
  rollover_state('{2});

  progress("record abandoned by the start of the next one");
  rollover_open(3, 20, 128);
  rollover_request(3);
  tlps = '{sealed_tlp(3, 21, 0, 256), sealed_tlp(3, 22, 0, 128), sealed_tlp(3, 22, 128, 128)};
  rollover_burst(tlps);
  rollover_state('{3});

  progress("a TLP that continues nothing, then the completing TLP and a new record");
  rollover_open(4, 20, 64);
  rollover_request(4);
  tlps = '{sealed_tlp(4, 20, 128, 64), sealed_tlp(4, 20, 64, 192), sealed_tlp(4, 21, 0, 128),
           sealed_tlp(4, 21, 128, 128)};
  rollover_burst(tlps);
  rollover_state('{4});

  progress("three contexts with records completed and started back to back");
  several = '{5, 6, 7};
  foreach (several[i]) rollover_open(several[i], 20, 64);
  foreach (several[i]) rollover_request(several[i]);
  tlps = '{sealed_tlp(5, 20, 64, 192), sealed_tlp(5, 21, 0, 256), sealed_tlp(6, 20, 64, 192),
           sealed_tlp(7, 20, 64, 192), sealed_tlp(7, 21, 0, 64), sealed_tlp(6, 21, 0, 256),
           sealed_tlp(7, 21, 64, 192)};
  rollover_burst(tlps);
  rollover_state(several);

  progress("four-TLP records on both sides of the boundary");
  rollover_open(8, 20, 64);
  rollover_request(8);
  tlps = '{sealed_tlp(8, 20, 64, 64), sealed_tlp(8, 20, 128, 64), sealed_tlp(8, 20, 192, 64),
           sealed_tlp(8, 21, 0, 64), sealed_tlp(8, 21, 64, 64), sealed_tlp(8, 21, 128, 64),
           sealed_tlp(8, 21, 192, 64)};
  rollover_burst(tlps);
  rollover_state('{8});

  progress("rollover with no record open takes effect at once");
  load_key(9, 1);
  read_back();
  rollover_request(9);
  tlps = '{sealed_tlp(9, 21, 0, 256)};
  rollover_burst(tlps);
  rollover_state('{9});
  read_seal_state();
  progress($sformatf("%0d records sealed, %0d abandoned", env.model.seal.records_sealed,
                     env.model.seal.records_abandoned));
endtask

// Metadata fate across host link flaps

localparam int FLAP_COUNT = 40;
localparam int FLAP_FIRST_SEGMENT = 40;
localparam int FLAP_SEGMENTS = 4;
localparam int FLAP_RECORDS = FLAP_SEGMENTS * SEALED_RECORDS_PER_SEGMENT;
localparam int FLAP_CONTEXTS[2] = '{1, 2};

bit flap_traffic_on;

// Address of a byte of record r of a flap context, in its own run of segments
function automatic bit [63:0] flap_address(int which, int r, int offset);
  int segment = FLAP_FIRST_SEGMENT + which * FLAP_SEGMENTS + r / SEALED_RECORDS_PER_SEGMENT;
  return segment_address(segment, 64'((r % SEALED_RECORDS_PER_SEGMENT) * 256 + offset));
endfunction

// Records of both contexts in one or two TLPs each, interleaved TLP by TLP
task automatic flap_stream();
  int next_record[2] = '{0, 0};
  int pieces[2][$];
  int offset[2] = '{0, 0};
  while (flap_traffic_on) begin
    int which = $urandom_range(1);
    gva_tb_tlp tlp;
    if (pieces[which].size() == 0) begin
      if (next_record[which] >= FLAP_RECORDS) begin
        env.scoreboard.check(0, $sformatf("testbench: flap context %0d ran out of records",
                                          FLAP_CONTEXTS[which]));
        flap_traffic_on = 0;
        break;
      end
      case ($urandom_range(3))
        0: pieces[which] = '{256};
        1: pieces[which] = '{128, 128};
        2: pieces[which] = '{64, 192};
        default: pieces[which] = '{192, 64};
      endcase
      offset[which] = 0;
      next_record[which]++;
    end
    tlp = new_request(SIDE_E, FMT_TYPE_MWR32, 4, flap_address(
                      which, next_record[which] - 1, offset[which]), pieces[which][0] / 4, 4'hF,
                      4'hF);
    fill(tlp, pieces[which][0] / 4);
    send(SIDE_E, tlp);
    offset[which] += pieces[which].pop_front();
    while (env.cfg[SIDE_E].requests.size() > 1) @(posedge clk);
    wait_cycles($urandom_range(10));
  end
endtask

task automatic test_sealed_meta_link_flap();
  int up_cycles;
  int down_cycles;
  sealed_setup();
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  set_noise(0, 100, 100);
  progress("sealed segments of the two flap contexts");
  for (int which = 0; which < 2; which++)
  for (int n = 0; n < FLAP_SEGMENTS; n++) begin
    int segment = FLAP_FIRST_SEGMENT + which * FLAP_SEGMENTS + n;
    set_sealed_segment(segment, FLAP_CONTEXTS[which], segment_base(SIDE_E, segment), 1, 1, 0);
  end
  read_back();
  wait_idle();
  env.fate = new(env.model);
  for (int which = 0; which < 2; which++) begin
    env.fate.watched[FLAP_CONTEXTS[which]] = 1;

    // Counters that dropped records took are unknown from here on
    env.model.seal.counter_high[FLAP_CONTEXTS[which]] = '1;
  end

  progress($sformatf("%0d host link flaps while records stream", FLAP_COUNT));
  flap_traffic_on = 1;
  fork
    flap_stream();
  join_none
  wait_cycles(300);
  for (int flap = 0; flap < FLAP_COUNT; flap++) begin
    up_cycles   = $urandom_range(500, 150);
    down_cycles = $urandom_range(120, 20);
    env.set_link(SIDE_H, 0);
    wait_cycles(down_cycles);
    env.set_link(SIDE_H, 1);
    if (flap % 10 == 9)
      progress($sformatf("flap %0d done, %0d lone metadata writes so far", flap + 1,
                         env.fate.lone_metadata));
    wait_cycles(up_cycles);
  end
  flap_traffic_on = 0;
  wait_idle(60000);
  wait_cycles(FATE_EDGE_CYCLES + FATE_METADATA_CYCLES);
  env.fate.final_check();
  env.fate.report();
  env.scoreboard.check(env.fate.rx_dropped > 0 && env.fate.records_sealed > 0, $sformatf(
                       "flap run saw %0d TLPs taken while the host link was down and %0d records sealed, both must be nonzero",
                       env.fate.rx_dropped, env.fate.records_sealed));
  for (int e = 0; e < 16; e++) reg_read(SIDE_E, counter_reg(e));
  for (int which = 0; which < 2; which++)
  reg_read(SIDE_E, ctx_seal_reg(FLAP_CONTEXTS[which], CTX_DROP_COUNT));
  wait_idle();
endtask

// Sealed-read failure counts

localparam int COUNT_PEER = 16;

// Event counters of side E, side H's counters through side E, and three counts of a context
task automatic count_snapshot(int c, output bit [31:0] values[$]);
  bit [13:0] offsets[$];
  for (int e = 0; e < 16; e++) offsets.push_back(counter_reg(e));
  for (int e = 0; e < 16; e++) offsets.push_back(peer_counter_reg(e));
  offsets.push_back(ctx_seal_reg(c, CTX_DROP_COUNT));
  offsets.push_back(ctx_seal_reg(c, CTX_TAG_FAIL_COUNT));
  offsets.push_back(ctx_seal_reg(c, CTX_QUARANTINE_FAILS));
  wait_idle(SR_STATE_WAIT);
  wait_cycles(SR_CHECK_MARGIN);
  fault_read_registers(SIDE_E, offsets, values);
endtask

// Clear the event counters of both sides and the context's counts, so that each case starts from
// zero whatever an earlier case left
task automatic count_clear(int c);
  for (int e = 0; e < 16; e++) begin
    reg_write(SIDE_E, counter_reg(e), 32'h0);
    reg_write(SIDE_H, counter_reg(e), 32'h0);
  end
  reg_write(SIDE_E, ctx_seal_reg(c, CTX_DROP_COUNT), 32'h0);
  reg_write(SIDE_E, ctx_seal_reg(c, CTX_TAG_FAIL_COUNT), 32'h0);
  reg_read(SIDE_H, REG_ID);
  read_back();
  wait_idle();
endtask

// One sealed read of records first to first + count - 1 with planned faults, and the rise of
// each counter of side E against the model's count of reads ended by each case
task automatic count_case(string label, int c, int first, int count);
  bit [31:0] earlier[$];
  bit [31:0] later[$];
  int ended[16];
  int planned = env.model.sealed_read.faults.size();
  progress(label);
  count_clear(c);
  count_snapshot(c, earlier);
  foreach (ended[e]) ended[e] = env.model.sealed_read.reads_ended[e];
  sr_read(c, first, 0, count * SR_RECORD_BYTES);
  wait_idle(100000);
  count_snapshot(c, later);
  foreach (ended[e]) ended[e] = env.model.sealed_read.reads_ended[e] - ended[e];
  env.scoreboard.check(env.model.sealed_read.faults.size() == 0, $sformatf(
                       "%s: %0d of %0d planned host faults never met a host read", label,
                       env.model.sealed_read.faults.size(), planned));
  env.model.sealed_read.faults.delete();
  for (int e = 0; e < 16; e++) begin
    int rise = int'(later[e] - earlier[e]);
    int peer_rise = int'(later[COUNT_PEER+e] - earlier[COUNT_PEER+e]);
    if (e == EVENT_CPL_TIMEOUT) begin
      if (ended[e] > 0)
        env.scoreboard.check(rise + peer_rise == ended[e], $sformatf(
                             "%s: CPL_TIMEOUT rose by %0d on side E and %0d on side H, expected %0d in all: a sealed read counts the case of the record that ends it once, however many of its records meet a case (Sealed reads)",
                             label, rise, peer_rise, ended[e]));
    end else if (e inside {EVENT_TAG_FAIL, EVENT_SEALED_DROP, EVENT_POISON_DROP, EVENT_CPL_ERROR})
    begin
      event_e id = event_e'(e);
      env.scoreboard.check(rise == ended[e], $sformatf(
                           "%s: %s on side E rose by %0d, expected %0d: a sealed read counts the case of the record that ends it once, however many of its records meet a case (Sealed reads)",
                           label, id.name().substr(6, id.name().len() - 1), rise, ended[e]));
    end
  end
  if (ended[EVENT_TAG_FAIL] > 0)
    env.scoreboard.check(int'(later[33] - earlier[33]) == ended[EVENT_TAG_FAIL] &&
                         int'(later[34] - earlier[34]) == ended[EVENT_TAG_FAIL], $sformatf(
                         "%s: CTX_TAG_FAIL_COUNT rose by %0d and CTX_QUARANTINE_FAILS by %0d, expected %0d (Sealed reads)",
                         label, later[33] - earlier[33], later[34] - earlier[34],
                         ended[EVENT_TAG_FAIL]));
endtask

// Error window of the host memory model over one record's data
task automatic count_window(int c, int r, bit poison, bit [2:0] status);
  bit [63:0] base = env.model.sealed_read.record_address(sr_index(c, r));
  env.cfg[SIDE_H].error_base = base;
  env.cfg[SIDE_H].error_limit = base + 64'(SR_RECORD_BYTES);
  env.cfg[SIDE_H].error_poison = poison;
  env.cfg[SIDE_H].error_status = status;
endtask

task automatic count_window_off();
  env.cfg[SIDE_H].error_base = '1;
  env.cfg[SIDE_H].error_limit = '0;
  env.cfg[SIDE_H].error_poison = 0;
  env.cfg[SIDE_H].error_status = 3'(CPL_SC);
endtask

// Forge the ciphertext of record r of context c in host memory
task automatic count_forge(int c, int r);
  gva_tb_sealed_record record = sr_make(c, r, 0);
  record.ciphertext[37] ^= 8'h08;
  env.model.sealed_read.place(record);
endtask

task automatic test_sealed_read_fail_count();
  sr_setup();
  set_noise(0, 100, 100);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  env.cfg[SIDE_H].rcb = 64;

  // Host completions come late enough that every data read of a read is out before the first
  // answer, so that each planned fault meets its host read
  env.cfg[SIDE_H].completion_delay_min = 60;
  env.cfg[SIDE_H].completion_delay_max = 80;
  for (int c = 0; c < SEAL_CONTEXTS; c++) sr_fill(c, 0, 12);
  wait_idle();

  // Poisoned completions
  count_window(0, 2, 1, 3'(CPL_SC));
  count_case("record 2 in four poisoned completions of 64 bytes", 0, 2, 2);
  count_window_off();
  env.model.sealed_read.add_fault(0, sr_index(1, 3), SR_FAULT_POISON);
  count_case("one poisoned data completion", 1, 2, 2);
  env.model.sealed_read.add_fault(0, sr_index(2, 2), SR_FAULT_POISON);
  env.model.sealed_read.add_fault(0, sr_index(2, 3), SR_FAULT_POISON);
  count_case("a poisoned data completion on each of two records", 2, 2, 2);
  env.model.sealed_read.add_fault(1, sr_index(3, 7), SR_FAULT_POISON);
  env.model.sealed_read.add_fault(1, sr_index(3, 8), SR_FAULT_POISON);
  count_case("poisoned metadata of two groups", 3, 7, 2);

  // Completer errors
  env.model.sealed_read.add_fault(0, sr_index(4, 2), SR_FAULT_UR);
  env.model.sealed_read.add_fault(0, sr_index(4, 3), SR_FAULT_UR);
  count_case("both data reads answered with UR", 4, 2, 2);
  env.model.sealed_read.add_fault(0, sr_index(5, 2), SR_FAULT_CA);
  env.model.sealed_read.add_fault(0, sr_index(5, 3), SR_FAULT_CA);
  count_case("both data reads answered with CA", 5, 2, 2);
  env.model.sealed_read.add_fault(0, sr_index(6, 3), SR_FAULT_UR);
  count_case("one data read answered with UR", 6, 2, 2);
  env.model.sealed_read.add_fault(0, sr_index(14, 2), SR_FAULT_CA);
  count_case("one data read answered with CA", 14, 2, 2);
  env.model.sealed_read.add_fault(1, sr_index(7, 7), SR_FAULT_CA);
  env.model.sealed_read.add_fault(1, sr_index(7, 8), SR_FAULT_CA);
  count_case("metadata of two groups answered with CA", 7, 7, 2);
  env.model.sealed_read.add_fault(0, sr_index(8, 2), SR_FAULT_UR);
  env.model.sealed_read.add_fault(0, sr_index(8, 3), SR_FAULT_UR);
  env.model.sealed_read.add_fault(0, sr_index(8, 4), SR_FAULT_UR);
  env.model.sealed_read.add_fault(0, sr_index(8, 5), SR_FAULT_UR);
  count_case("four data reads answered with UR", 8, 2, 4);

  // Tag failures
  count_forge(9, 3);
  count_case("one forged record", 9, 2, 2);
  count_forge(10, 2);
  count_forge(10, 3);
  count_case("two forged records", 10, 2, 2);

  // Completion timeouts on a short time base
  reg_write(SIDE_E, REG_TIME_BASE, 32'd2);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd50);
  read_back();
  env.model.sealed_read.add_fault(0, sr_index(11, 2), SR_FAULT_SILENT);
  count_case("one data read never answered", 11, 2, 2);
  env.model.sealed_read.add_fault(0, sr_index(12, 2), SR_FAULT_SILENT);
  env.model.sealed_read.add_fault(0, sr_index(12, 3), SR_FAULT_SILENT);
  count_case("two data reads never answered", 12, 2, 2);
  env.model.sealed_read.add_fault(1, sr_index(13, 7), SR_FAULT_SILENT);
  env.model.sealed_read.add_fault(1, sr_index(13, 8), SR_FAULT_SILENT);
  count_case("metadata of two groups never answered", 13, 7, 2);
  reg_write(SIDE_E, REG_TIME_BASE, 32'd533);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd50000);
  read_back();

  // Good reads of the same records afterwards
  progress("the same records read again without faults");
  sr_fill(0, 0, 12);
  sr_read(0, 2, 0, 2 * SR_RECORD_BYTES);
  sr_read(4, 7, 0, 2 * SR_RECORD_BYTES);
  wait_idle(100000);
  env.cfg[SIDE_H].completion_delay_min = 4;
  env.cfg[SIDE_H].completion_delay_max = 30;
  sr_finish();
endtask

function automatic bit is_fault_test(string name);
  return name inside {"sealed_rollover_boundary", "sealed_meta_link_flap", "sealed_read_fail_count"};
endfunction

task automatic run_fault_test(string name);
  case (name)
    "sealed_rollover_boundary": test_sealed_rollover_boundary();
    "sealed_meta_link_flap": test_sealed_meta_link_flap();
    "sealed_read_fail_count": test_sealed_read_fail_count();
    default: ;
  endcase
endtask
