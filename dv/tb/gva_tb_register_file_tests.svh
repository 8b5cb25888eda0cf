// Event counters, scratchpads, messages and anti-replay state under load and reset

localparam int STORM_CYCLES = 40000;
localparam int STORM_READ_INTERVAL = 400;
localparam int MONOTONIC_READS = 3000;
localparam int MONOTONIC_CLEAR_INTERVAL = 97;
localparam int REPLAY_CONTEXT = 2;
localparam int RACE_CONTEXT = 4;

// Events decided when a TLP is decoded, which a later register read of its side must include
event_e storm_decode_events[5] = '{
    EVENT_MALFORMED,
    EVENT_UNSUPPORTED_POSTED,
    EVENT_UR_SENT,
    EVENT_UNEXPECTED_CPL,
    EVENT_REGISTER_UNSUPPORTED
};

bit storm_on;
int storm_sent[2];

// Kinds of event TLP in the mix; +storm_picks=MASK narrows it to reproduce a failure
bit [8:0] storm_picks = '1;

// One short TLP that raises an event on side s
function automatic gva_tb_tlp storm_tlp(int s, int pick, int number);
  gva_tb_tlp tlp;
  gva_tb_tlp meta;
  case (pick)
    0: tlp = unsupported_write(s);
    1: tlp = new_request(s, FMT_TYPE_MRD32, 3, window_address(3, 64'h100), 1, 4'hF, 4'h0);
    2: begin
      tlp = new_request(s, FMT_TYPE_MWR32, 0, BAR0_BASE[s] | 64'(scratchpad_reg(9)), 3, 4'hF, 4'hF);
      fill(tlp, 3);
    end
    3: begin
      tlp = new_request(s, FMT_TYPE_MWR32, 1, window_address(1, 64'h3000), 1, 4'hF, 4'h1);
      fill(tlp, 1);
    end
    4: tlp = unexpected_completion(s);
    5: begin
      // A sealed piece that breaks the length rule, or a poisoned one
      if (s == SIDE_E) begin
        tlp = sealed_tlp(number % 4, 100 + number % 8, 0, 32);
      end else begin
        tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, BAR_BASE[4] |
                          (64'(FLIGHT_INBOUND_SEGMENT) << SEGMENT_LOG2) | 64'((100 + number % 8) * 256),
                          8, 4'hF, 4'hF);
        fill(tlp, 8);
      end
    end
    default: begin
      if (s == SIDE_E) begin
        tlp = sealed_tlp(number % 4, 110, 0, 64);
      end else begin
        tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, BAR_BASE[4] |
                          (64'(FLIGHT_INBOUND_SEGMENT) << SEGMENT_LOG2) | 64'(110 * 256), 16, 4'hF,
                          4'hF);
        fill(tlp, 16);
      end
      tlp.ep = 1;
    end
  endcase
  return tlp;
endfunction

// Keep side s busy with event TLPs; side H adds replays of one accepted record
task automatic storm_side(int s, gva_tb_tlp replay_data, gva_tb_tlp replay_meta);
  int number = 0;
  while (storm_on) begin
    if (env.cfg[s].requests.size() < 4) begin
      int pick = $urandom_range(8);
      while (!storm_picks[pick]) pick = $urandom_range(8);
      if (s == SIDE_H && pick >= 7) begin
        gva_tb_tlp data = new replay_data;
        gva_tb_tlp meta = new replay_meta;
        data.sop_cycle = 0;
        data.eop_cycle = 0;
        meta.sop_cycle = 0;
        meta.eop_cycle = 0;
        send(SIDE_H, data);
        send(SIDE_H, meta);
      end else begin
        send(s, storm_tlp(s, (pick >= 7) ? $urandom_range(4) : pick, number));
      end
      number++;
      storm_sent[s]++;
    end
    @(posedge clk);
  end
endtask

// Counters of both sides, side H's counters seen from side E, and per-context counts
task automatic storm_read_all();
  for (int e = 0; e < 16; e++) begin
    reg_read(SIDE_E, counter_reg(e));
    reg_read(SIDE_H, counter_reg(e));
    reg_read(SIDE_E, peer_counter_reg(e));
  end
  for (int c = 0; c < 4; c++) reg_read(SIDE_E, ctx_seal_reg(c, CTX_DROP_COUNT));
  reg_read(SIDE_E, ctx_seal_reg(FLIGHT_INBOUND_CONTEXT, CTX_DROP_COUNT));
  reg_read(SIDE_E, ctx_seal_reg(FLIGHT_INBOUND_CONTEXT, CTX_REPLAY_COUNT));
endtask

// Events on many counters of both sides in nearly every cycle, counts against the model
task automatic test_counter_storm();
  gva_tb_tlp data;
  gva_tb_tlp meta;
  longint start;
  watchdog_limit = 2000000;
  void'($value$plusargs("storm_picks=%h", storm_picks));
  fetch_setup();
  flight_inbound_setup();
  set_noise(0, 100, 100);
  progress("one accepted inbound record to replay");
  flight_inbound(0, data, meta);
  send(SIDE_H, data);
  send(SIDE_H, meta);
  wait_idle();
  storm_on = 1;
  storm_sent[0] = 0;
  storm_sent[1] = 0;
  fork
    storm_side(SIDE_E, data, meta);
    storm_side(SIDE_H, data, meta);
  join_none
  start = cycle;
  progress($sformatf("events on both sides for %0d cycles", STORM_CYCLES));
  while (cycle - start < STORM_CYCLES) begin
    wait_cycles(STORM_READ_INTERVAL);
    if ((cycle - start) % (10 * STORM_READ_INTERVAL) < STORM_READ_INTERVAL)
      progress($sformatf("%0d and %0d event TLPs queued so far on sides E and H",
                         storm_sent[SIDE_E], storm_sent[SIDE_H]));

    // Counters of decode events, read on their own side between the events
    foreach (storm_decode_events[k]) begin
      reg_read(SIDE_E, counter_reg(storm_decode_events[k]));
      reg_read(SIDE_H, counter_reg(storm_decode_events[k]));
    end
  end
  storm_on = 0;
  progress($sformatf("%0d and %0d event TLPs sent on sides E and H", storm_sent[SIDE_E],
                     storm_sent[SIDE_H]));
  wait_idle(FLIGHT_IDLE_LIMIT);
  wait_cycles(IN_VERIFY_SETTLE);
  storm_read_all();
  wait_idle();

  // The counts again after a clear of every counter on both sides
  progress("clearing every counter and counting again");
  for (int e = 0; e < 16; e++) begin
    reg_write(SIDE_E, counter_reg(e), 32'h0);
    reg_write(SIDE_H, counter_reg(e), 32'h0);
  end
  read_back();
  reg_read(SIDE_H, REG_ID);
  wait_idle();
  storm_on = 1;
  fork
    storm_side(SIDE_E, data, meta);
    storm_side(SIDE_H, data, meta);
  join_none
  wait_cycles(STORM_CYCLES / 4);
  storm_on = 0;
  wait_idle(FLIGHT_IDLE_LIMIT);
  wait_cycles(IN_VERIFY_SETTLE);
  storm_read_all();
  wait_idle();
endtask

// Accesses of one monotonic run in the order they were sent: reads and clears of counters
class monotonic_access;
  gva_tb_tlp tlp;
  int counter_index;
  bit clear;
endclass

// Values of side s's register reads by request, from the scoreboard's record
function automatic void monotonic_check(int side, monotonic_access accesses[$], string label);
  bit [31:0] value_of[gva_tb_tlp];
  bit [31:0] floor[16];
  int reads = 0;
  int missing = 0;
  int backward = 0;
  foreach (env.scoreboard.register_requests[side][i])
  value_of[env.scoreboard.register_requests[side][i]] = env.scoreboard.register_values[side][i];
  foreach (floor[k]) floor[k] = 0;
  foreach (accesses[i]) begin
    monotonic_access access = accesses[i];
    if (access.clear) begin
      floor[access.counter_index] = 0;
      continue;
    end
    if (!value_of.exists(access.tlp)) begin
      missing++;
      continue;
    end
    reads++;
    if (value_of[access.tlp] < floor[access.counter_index]) begin
      backward++;
      if (backward <= 4)
        env.scoreboard.check(0, $sformatf("%s: counter %0d read %0d after an earlier read of %0d",
                                          label, access.counter_index, value_of[access.tlp],
                                          floor[access.counter_index]));
    end else begin
      floor[access.counter_index] = value_of[access.tlp];
    end
  end
  progress($sformatf("%s: %0d reads in order, %0d went backward, %0d without a value", label,
                     reads, backward, missing));
  env.scoreboard.check(backward == 0 && missing == 0 && reads > 0, $sformatf(
                       "%s: %0d of %0d reads went backward and %0d had no value",
                       label, backward, reads, missing));
endfunction

// Reads of counters on side reader while side events raises them, with clears when asked
task automatic monotonic_run(int reader, int events, bit clears, string label);
  monotonic_access accesses[$];
  int reads = 0;
  int number = 0;
  bit turn = 0;
  longint start = cycle;
  env.scoreboard.register_requests[reader].delete();
  env.scoreboard.register_values[reader].delete();
  env.scoreboard.keep_register_values = 1;
  progress($sformatf("%s: %0d counter reads", label, MONOTONIC_READS));
  while (reads < MONOTONIC_READS) begin
    bit read_turn = 1;
    if (reader == events) begin
      turn = !turn;
      read_turn = turn;
    end
    if (env.cfg[events].requests.size() < 3 && (reader != events || !read_turn)) begin
      send(events, storm_tlp(events, (number % 5 == 4) ? 1 : 0, number));
      number++;
    end
    if (env.cfg[reader].requests.size() < 3 && read_turn) begin
      monotonic_access access = new();
      int index = (reads % 4 == 3) ? int'(EVENT_UR_SENT) : int'(EVENT_UNSUPPORTED_POSTED);
      bit [13:0] offset = (reader == events) ? counter_reg(index) : peer_counter_reg(index);
      if (clears && reads % MONOTONIC_CLEAR_INTERVAL == MONOTONIC_CLEAR_INTERVAL - 1) begin
        access.clear = 1;
        access.counter_index = int'(EVENT_UNSUPPORTED_POSTED);
        reg_write(reader, counter_reg(access.counter_index), 32'h0);
        access.tlp = env.cfg[reader].requests[$];
        accesses.push_back(access);
        access = new();
      end
      access.counter_index = index;
      reg_read(reader, offset);
      access.tlp = env.cfg[reader].requests[$];
      accesses.push_back(access);
      reads++;
    end
    @(posedge clk);
  end
  progress($sformatf("%s: %0d reads and %0d event TLPs offered in %0d cycles", label, reads,
                     number, cycle - start));
  wait_idle(FLIGHT_IDLE_LIMIT);
  env.scoreboard.keep_register_values = 0;
  monotonic_check(reader, accesses, label);
endtask

// A counter read as often as the link allows while its events occur never goes backward
task automatic test_counter_monotonic();
  setup_windows(0);
  set_noise(0, 100, 100);
  monotonic_run(SIDE_E, SIDE_H, 0, "side H events, side E reads");
  monotonic_run(SIDE_E, SIDE_E, 1, "side E events and reads with clears");
  monotonic_run(SIDE_H, SIDE_H, 1, "side H events and reads with clears");
  for (int e = 0; e < 16; e++) begin
    reg_read(SIDE_E, counter_reg(e));
    reg_read(SIDE_E, peer_counter_reg(e));
  end
  wait_idle();
endtask

// One record with a chosen counter, which must close without a dropped piece
task automatic replay_send(int c, bit [63:0] counter);
  int closed = env.model.inbound.records_closed;
  int dropped = env.model.inbound.pieces_dropped;
  in_send_counter(c, counter);
  env.scoreboard.check(env.model.inbound.records_closed == closed + 1 &&
                       env.model.inbound.pieces_dropped == dropped, $sformatf(
                       "context %0d counter %0d: %0d records closed and %0d pieces dropped, expected one and none",
                       c, counter, env.model.inbound.records_closed - closed,
                       env.model.inbound.pieces_dropped - dropped));
endtask

// Records of one context with counters around the mark, one at a time
task automatic replay_edges(int c, bit [63:0] mark);
  bit [63:0] counters[$];
  counters = '{mark, mark - 64, mark - 63, mark - 63, mark, mark - 1, mark - 62, mark + 64, mark,
               mark + 1, mark + 1, mark + 65, mark + 1, mark + 2};
  progress($sformatf("context %0d counters around a mark of %0d", c, mark));
  foreach (counters[i]) replay_send(c, counters[i]);
  reg_read(SIDE_E, ctx_seal_reg(c, CTX_REPLAY_MARK_LO), 2);
  reg_read(SIDE_E, ctx_seal_reg(c, CTX_REPLAY_COUNT));
  wait_idle();
endtask

// Sixteen records of one context closed back to back by one metadata TLP
task automatic replay_burst(int c, bit [63:0] mark);
  gva_tb_host_record group[$];
  bit [63:0] counters[16] = '{mark + 1, mark - 62, mark - 63, mark + 1, mark + 2, mark - 61,
                              mark + 66, mark + 2, mark + 3, mark + 3, mark + 66, mark + 67,
                              mark + 4, mark + 4, mark + 68, mark + 5};
  int first = in_take_numbers(c, 16);
  int closed = env.model.inbound.records_closed;
  int dropped = env.model.inbound.pieces_dropped;
  progress($sformatf("context %0d sixteen records closed back to back above a mark of %0d", c, mark));
  set_sizes(SIDE_H, SIZE_512, SIZE_512);
  for (int j = 0; j < 16; j++) begin
    group.push_back(in_new_record(c, first + j));
    group[j].counter = counters[j];
    in_seal(group[j]);
    send(SIDE_H, in_data_piece(group[j], 0, 4));
  end
  send(SIDE_H, in_meta_piece(group));
  wait_idle(40000);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  env.scoreboard.check(env.model.inbound.records_closed == closed + 16 &&
                       env.model.inbound.pieces_dropped == dropped, $sformatf(
                       "context %0d burst: %0d records closed and %0d pieces dropped, expected 16 and none",
                       c, env.model.inbound.records_closed - closed,
                       env.model.inbound.pieces_dropped - dropped));
  reg_read(SIDE_E, ctx_seal_reg(c, CTX_REPLAY_MARK_LO), 2);
  reg_read(SIDE_E, ctx_seal_reg(c, CTX_REPLAY_COUNT));
  wait_idle();
endtask

// A mark restore that races the close of a record of the same context by offset cycles
task automatic replay_race(int c, bit [63:0] mark, bit [63:0] counter, int offset,
                           output longint seen);
  bit [63:0] restore = mark + 100;
  gva_tb_host_record record = in_new_record(c);
  gva_tb_tlp low;
  gva_tb_tlp high;
  gva_tb_tlp meta;
  int closed = env.model.inbound.records_closed;
  int dropped = env.model.inbound.pieces_dropped;
  record.counter = counter;
  in_seal(record);
  send(SIDE_H, in_data_piece(record, 0, 4));
  in_wait_host_sent();
  reg_write(SIDE_E, ctx_seal_reg(c, CTX_REPLAY_MARK_LO), restore[31:0]);
  low = env.cfg[SIDE_E].requests[$];
  wait_taken(low);
  wait_cycles(8);
  high = new_request(SIDE_E, FMT_TYPE_MWR32, 0, BAR0_BASE[SIDE_E] | 64'(ctx_seal_reg(
                     c, CTX_REPLAY_MARK_HI)), 1, 4'hF, 4'h0);
  high.payload.push_back(restore[63:32]);
  meta = in_meta_one(record);
  @(negedge clk);
  if (offset >= 0) begin
    send(SIDE_E, high);
    wait_cycles(offset);
    send(SIDE_H, meta);
  end else begin
    send(SIDE_H, meta);
    wait_cycles(-offset);
    send(SIDE_E, high);
  end
  wait_taken(high);
  wait_taken(meta);
  seen = meta.eop_cycle - high.eop_cycle;
  wait_idle(40000);
  env.scoreboard.check(env.model.inbound.records_closed == closed + 1 &&
                       env.model.inbound.pieces_dropped == dropped, $sformatf(
                       "racing record of context %0d: %0d closed and %0d pieces dropped, expected one and none",
                       c, env.model.inbound.records_closed - closed,
                       env.model.inbound.pieces_dropped - dropped));

  // Outcomes that hold in either order. A record at or above the restored value may have
  // raised the mark before the restore executed, which then leaves the window below unmarked.
  replay_send(c, counter);
  if (counter < restore) begin
    replay_send(c, restore);
    replay_send(c, mark + 75);
  end
  reg_read(SIDE_E, ctx_seal_reg(c, CTX_REPLAY_MARK_LO), 2);
  reg_read(SIDE_E, ctx_seal_reg(c, CTX_REPLAY_STATUS));
  wait_idle();
endtask

// Anti-replay window edges, back-to-back records and mark restores racing records
task automatic test_sealed_replay_edge();
  bit [63:0] marks[7] = '{100, 191, 255, 4095, 64'hFFFF_FFFF, 64'h1_0000_0000, 64'h1_0000_003F};
  bit [63:0] mark;
  longint seen;
  int earliest = 1000;
  int latest = -1000;
  watchdog_limit = 4000000;
  gcm_self_check();
  in_model_self_check();
  in_setup();
  foreach (marks[i]) replay_edges(REPLAY_CONTEXT, marks[i]);
  replay_burst(REPLAY_CONTEXT + 1, 500);
  replay_burst(REPLAY_CONTEXT + 1, 564);
  replay_burst(REPLAY_CONTEXT + 1, 64'hFFFF_FFF0);

  // Restore to the mark plus 100 while a record closes, for counters that pass in either order
  // and for counters whose outcome depends on the order
  replay_send(RACE_CONTEXT, 1000);
  mark = 1000;
  for (int k = 0; k < 24; k++) begin
    int offset = -44 + 2 * k;
    bit [63:0] counters[4] = '{mark + 105, mark + 50, mark + 100, mark - 10};
    bit [63:0] counter = counters[k%4];
    progress($sformatf("restore to %0d against counter %0d, record closed %0d cycles after it",
                       mark + 100, counter, offset));
    replay_race(RACE_CONTEXT, mark, counter, offset, seen);
    progress($sformatf("record closed %0d cycles after the restore was taken", seen));
    if (seen < earliest) earliest = int'(seen);
    if (seen > latest) latest = int'(seen);
    mark = (counter > mark + 100) ? counter : mark + 100;
    mark += 10;
    replay_send(RACE_CONTEXT, mark);
  end
  progress($sformatf("records closed from %0d to %0d cycles after the restore, %0d open outcomes",
                     earliest, latest, env.model.inbound.restore_races));
  in_finish();
endtask

// Traffic that fills counters, scratchpads, messages and marks, then reset in the middle of it
// with accesses offered in the first cycle after reset
task automatic test_register_file_reset();
  gva_tb_host_record record;
  in_setup();
  set_noise(10, 70, 80);
  for (int round = 0; round < 3; round++) begin
    progress($sformatf("traffic before reset %0d", round));
    for (int i = 0; i < 16; i++) begin
      reg_write(SIDE_E, scratchpad_reg(i), $urandom());
      reg_write(SIDE_H, message_out_reg(i % 4), $urandom());
      reg_write(SIDE_E, message_out_reg(i % 4), $urandom());
      send(i % 2, unsupported_write(i % 2));
      send(i % 2, new_request(i % 2, FMT_TYPE_MRD32, 3, window_address(3, 64'h80), 1, 4'hF, 4'h0));
    end
    for (int c = 0; c < 4; c++) in_send_full(in_new_record(c));
    reg_write(SIDE_E, ctx_seal_reg(5, CTX_REPLAY_MARK_LO), 32'd7000);
    reg_write(SIDE_E, ctx_seal_reg(5, CTX_REPLAY_MARK_HI), 32'd0);
    for (int i = 0; i < 8; i++) send(SIDE_E, storm_tlp(SIDE_E, 0, i));
    wait_cycles(200 + 90 * round);
    progress("reset");
    @(negedge clk);
    rst_n = 1'b0;
    env.reset();
    wait_cycles(5);

    // Offered in the first cycle after reset
    send(SIDE_H, unsupported_write(SIDE_H));
    reg_read(SIDE_E, counter_reg(EVENT_UNSUPPORTED_POSTED));
    reg_read(SIDE_E, counter_reg(EVENT_UR_SENT));
    reg_read(SIDE_E, peer_counter_reg(EVENT_UNSUPPORTED_POSTED));
    reg_read(SIDE_E, scratchpad_reg(0), 2);
    reg_read(SIDE_E, scratchpad_reg(14), 2);
    reg_read(SIDE_E, message_in_reg(0), 2);
    reg_read(SIDE_E, REG_MESSAGE_STATUS);
    reg_read(SIDE_E, ctx_seal_reg(5, CTX_REPLAY_MARK_LO), 2);
    reg_read(SIDE_E, ctx_seal_reg(5, CTX_REPLAY_STATUS));
    reg_read(SIDE_E, ctx_seal_reg(0, CTX_REPLAY_MARK_LO), 2);
    reg_read(SIDE_E, ctx_seal_reg(0, CTX_REPLAY_COUNT));
    reg_read(SIDE_E, ctx_seal_reg(0, CTX_DROP_COUNT));
    reg_read(SIDE_E, HOLD_STATUS);
    reg_read(SIDE_H, counter_reg(EVENT_UNSUPPORTED_POSTED));
    reg_read(SIDE_H, counter_reg(EVENT_UR_SENT));
    reg_read(SIDE_H, scratchpad_reg(3));
    reg_read(SIDE_H, message_in_reg(1), 2);
    reg_read(SIDE_H, REG_MESSAGE_STATUS);
    reg_write(SIDE_E, scratchpad_reg(6), 32'h6000_0000 | 32'(round));
    reg_read(SIDE_E, scratchpad_reg(6));
    reg_write(SIDE_E, message_out_reg(2), 32'h2000_0000 | 32'(round));
    reg_read(SIDE_E, REG_ID);
    reg_read(SIDE_H, message_in_reg(2));
    @(negedge clk);
    rst_n = 1'b1;
    wait_idle();
    for (int e = 0; e < 16; e++) begin
      reg_read(SIDE_E, counter_reg(e));
      reg_read(SIDE_H, counter_reg(e));
    end
    for (int i = 0; i < 16; i++) reg_read(SIDE_H, scratchpad_reg(i));
    wait_idle();

    // The anti-replay state starts empty: a record with counter 0 of every context passes
    in_setup();
    for (int c = 0; c < 4; c++) begin
      record = in_new_record(c);
      record.counter = 0;
      in_seal(record);
      in_send_full(record);
    end
    wait_idle(40000);
  end
  in_finish();
endtask

function automatic bit is_register_file_test(string name);
  return name inside {"counter_storm", "counter_monotonic", "sealed_replay_edge",
                      "register_file_reset"};
endfunction

task automatic run_register_file_test(string name);
  case (name)
    "counter_storm": test_counter_storm();
    "counter_monotonic": test_counter_monotonic();
    "sealed_replay_edge": test_sealed_replay_edge();
    "register_file_reset": test_register_file_reset();
    default: $fatal(1, "unknown register-file test %s", name);
  endcase
endtask
