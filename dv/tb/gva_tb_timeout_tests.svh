// Sealed-read timeouts while H TX holds a later read

localparam int TIMEOUT_TIME_BASE = 10;
localparam int TIMEOUT_SETTINGS_US[2] = '{86, 85};
localparam int TIMEOUT_HOLD_START = 760;
localparam int TIMEOUT_HOLD_END = 1328;
localparam int TIMEOUT_CREDIT_LEAD = 60;
localparam int TIMEOUT_LATEST_EXTRA = 2 * TIMEOUT_TIME_BASE + 48;
localparam int TIMEOUT_POSTED_WRITES = 4;
localparam int TIMEOUT_CREDIT_PH = 0;
localparam int TIMEOUT_CREDIT_NPH = 2;
localparam int TIMEOUT_WAIT_LIMIT = 8000;

typedef enum int {
  TIMEOUT_HOLD_READY,
  TIMEOUT_HOLD_CREDITS,
  TIMEOUT_HOLD_POSTED
} timeout_hold_e;

function automatic string timeout_hold_name(timeout_hold_e hold);
  case (hold)
    TIMEOUT_HOLD_READY: return "H TX ready low";
    TIMEOUT_HOLD_CREDITS: return "host NPH credits withheld";
    default: return "E-to-H posted writes ahead, host PH credits withheld";
  endcase
endfunction

// Sum of CPL_TIMEOUT over both sides, read through side E
task automatic timeout_count(output longint sum);
  bit [31:0] own;
  bit [31:0] peer;
  fetch_register(counter_reg(EVENT_CPL_TIMEOUT), own);
  fetch_register(peer_counter_reg(EVENT_CPL_TIMEOUT), peer);
  sum = longint'(own) + longint'(peer);
endtask

// Wait until the cycle count reaches a value
task automatic timeout_wait_until(longint when);
  while (cycle < when) @(posedge clk);
endtask

// One round: a one-record sealed read of record r whose data read the host never answers, and a
// later read, plain or of record r + 1, that E RX takes while H TX is held from T + 760 to T + 1328,
// where T is the cycle in which the data read left H TX
task automatic timeout_round(int round, int timeout_us, timeout_hold_e hold, bit later_sealed);
  int c = round % SEAL_CONTEXTS;
  int r = 2 + 4 * round;
  int set_cycles = TIMEOUT_TIME_BASE * timeout_us;
  bit [63:0] plain_offset = 64'h7_0000 + 64'(round) * 64'h100;
  bit [63:0] silent_low = fetch_host_address(c, r);
  int since = fetch_host_reads.size();
  int data_index;
  int later_index;
  int later_since;
  longint left;
  longint after;
  longint timeouts_before;
  longint timeouts_after;
  fetch_track victim;
  fetch_track later;
  string what = $sformatf(
      "round %0d: CPL_TIMEOUT %0d, context %0d record %0d silent, %s, later %s",
      round,
      timeout_us,
      c,
      r,
      timeout_hold_name(hold),
      later_sealed ? $sformatf("sealed read of record %0d", r + 1) : "plain 4-DW read"
  );
  progress(what);
  timeout_count(timeouts_before);

  // Place records r and r + 1, and silence the host for the data of record r
  fetch_place_range(c, r, 2, 0, 0);
  env.cfg[SIDE_H].error_base = silent_low;
  env.cfg[SIDE_H].error_limit = silent_low + 64'(SR_RECORD_BYTES);
  env.cfg[SIDE_H].error_silent = 1;

  // Send the sealed read and wait for its data read
  fetch_read(c, r, 0, SR_RECORD_BYTES, victim);
  fetch_wait_read(since, 0, c, r, data_index);
  if (data_index < 0) return;
  left = fetch_host_reads[data_index].cycle;
  progress($sformatf("%s: data read left H TX in cycle %0d", what, left));

  // Hold H TX, then send the later read and any posted writes ahead of it. Credits are withheld
  // 60 cycles early, because the controller model moves its limits at random cycles.
  if (hold == TIMEOUT_HOLD_CREDITS) begin
    timeout_wait_until(left + TIMEOUT_HOLD_START - TIMEOUT_CREDIT_LEAD);
    env.cfg[SIDE_H].window[TIMEOUT_CREDIT_NPH] = 0;
  end else if (hold == TIMEOUT_HOLD_POSTED) begin
    timeout_wait_until(left + TIMEOUT_HOLD_START - TIMEOUT_CREDIT_LEAD);
    env.cfg[SIDE_H].window[TIMEOUT_CREDIT_PH] = 0;
  end
  timeout_wait_until(left + TIMEOUT_HOLD_START);
  if (hold == TIMEOUT_HOLD_READY) env.cfg[SIDE_H].tx_ready_pct = 0;
  if (hold == TIMEOUT_HOLD_POSTED)
    for (int i = 0; i < TIMEOUT_POSTED_WRITES; i++)
      write_dw(SIDE_E, 1, window_address(1, plain_offset + 64'h8_0000 + 64'(16 * i)), 4, 4'hF, 4'hF);
  later_since = fetch_host_reads.size();
  if (later_sealed) fetch_read(c, r + 1, 0, SR_RECORD_BYTES, later);
  else fetch_plain_read(plain_offset, 16, later);

  // Release H TX
  timeout_wait_until(left + TIMEOUT_HOLD_END);
  env.cfg[SIDE_H].tx_ready_pct = 100;
  env.cfg[SIDE_H].window[TIMEOUT_CREDIT_NPH] = 16;
  env.cfg[SIDE_H].window[TIMEOUT_CREDIT_PH] = 16;
  progress($sformatf("%s: H TX released in cycle %0d", what, cycle));

  // Check the Completer Abort against the timeout bound
  fetch_wait_final(victim, TIMEOUT_WAIT_LIMIT);
  fetch_wait_final(later, TIMEOUT_WAIT_LIMIT);
  after = victim.final_cycle - left;
  progress($sformatf(
           "%s: Completer Abort in cycle %0d, %0d cycles after the data read left H TX, allowed %0d to %0d",
           what,
           victim.final_cycle,
           after,
           set_cycles + 1,
           set_cycles + TIMEOUT_LATEST_EXTRA
           ));
  fetch_expect(victim, 1);
  env.scoreboard.check(victim.finals == 0 || after > set_cycles, $sformatf(
                       "%s: Completer Abort left E TX %0d cycles after the data read left H TX, the timeout requires more than %0d",
                       what,
                       after,
                       set_cycles
                       ));
  env.scoreboard.check(victim.finals == 0 || after <= set_cycles + TIMEOUT_LATEST_EXTRA, $sformatf(
                       "%s: Completer Abort left E TX %0d cycles after the data read left H TX, at most %0d allowed",
                       what,
                       after,
                       set_cycles + TIMEOUT_LATEST_EXTRA
                       ));

  // Check that the later read was held past the bound and then answered
  if (later_sealed) fetch_wait_read(later_since, 1, c, r + 1, later_index);
  else fetch_wait_plain(later_since, plain_offset, TIMEOUT_WAIT_LIMIT, later_index);
  env.scoreboard.check(later.request.eop_cycle != 0 &&
                           later.request.eop_cycle < left + set_cycles, $sformatf(
                       "testbench: %s: later read taken on E RX in cycle %0d, not before the timeout",
                       what,
                       later.request.eop_cycle
                       ));
  env.scoreboard.check(later_index >= 0 && fetch_host_reads[later_index].cycle >
                           left + set_cycles + TIMEOUT_LATEST_EXTRA, $sformatf(
                       "testbench: %s: the later read's first host read left H TX in cycle %0d, it was not held past the bound",
                       what,
                       (later_index >= 0) ? fetch_host_reads[later_index].cycle : -1
                       ));
  if (later_index >= 0)
    progress($sformatf(
             "%s: later read's first host read left H TX in cycle %0d, its final completion in cycle %0d",
             what,
             fetch_host_reads[later_index].cycle,
             later.final_cycle
             ));
  fetch_expect(later, 0);

  // Check the timeout count once the traffic has settled
  wait_idle(TIMEOUT_WAIT_LIMIT * 4);
  env.cfg[SIDE_H].error_silent = 0;
  env.cfg[SIDE_H].error_base = '1;
  env.cfg[SIDE_H].error_limit = '0;
  env.scoreboard.check(victim.finals == 1, $sformatf(
                       "%s: %0d final completions for the sealed read after the traffic settled",
                       what,
                       victim.finals
                       ));
  timeout_count(timeouts_after);
  env.scoreboard.check(timeouts_after - timeouts_before == 1, $sformatf(
                       "%s: CPL_TIMEOUT rose by %0d over both sides, expected one",
                       what,
                       timeouts_after - timeouts_before
                       ));
endtask

// Every hold and later read at two timeout settings
task automatic test_sealed_read_timeout_held();
  int round = 0;
  watchdog_limit = 2000000;
  sr_setup();
  fetch_clear();
  set_noise(0, 100, 100);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  reg_write(SIDE_E, REG_TIME_BASE, 32'(TIMEOUT_TIME_BASE));
  foreach (TIMEOUT_SETTINGS_US[setting]) begin
    reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'(TIMEOUT_SETTINGS_US[setting]));
    read_back();
    wait_idle();
    for (int hold = 0; hold < 3; hold++) begin
      for (int later_sealed = 0; later_sealed < 2; later_sealed++) begin
        timeout_round(round, TIMEOUT_SETTINGS_US[setting], timeout_hold_e'(hold), later_sealed == 1);
        round++;
      end
    end
  end
  reg_write(SIDE_E, REG_TIME_BASE, 32'd533);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd50000);
  read_back();
  sr_finish();
endtask

function automatic bit is_timeout_test(string name);
  return name inside {"sealed_read_timeout_held"};
endfunction

task automatic run_timeout_test(string name);
  case (name)
    "sealed_read_timeout_held": test_sealed_read_timeout_held();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
