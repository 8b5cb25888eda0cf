// Posted writes and completions passing a read that waits for its NPH credit

localparam int PASS_ROUNDS = 4;
localparam int PASS_NPH_LIMIT = 2;
localparam int PASS_CREDIT_DELAY = 3000;
localparam int PASS_QUIET = 60;
localparam int PASS_WRITE_AFTER = 150;
localparam int PASS_WRITE_BYTES = 64;
localparam int PASS_WAIT_LIMIT = 8000;
localparam bit [63:0] PASS_OFFSET = 64'h0070_0000;

// A TLP that may pass the waiting read must be offered within 48 cycles of its last beat on RX,
// and the waiting read within 48 cycles of the NPH limit rise that lets it go. Forwarding gives
// 12 cycles from RX to TX for a plain write, and Sealed reads gives 32 cycles for the first
// completion of a record, which is also decrypted on the way, so a plain TLP that is not held
// back needs less. The rest covers a TLP of up to five beats that TX may still be sending, and
// the bound stays far below the 3,000 cycles of a credit return.
localparam int PASS_BOUND = 48;

typedef enum int {
  PASS_COMPLETION,
  PASS_WRITE,
  PASS_UR,
  PASS_REGISTER
} pass_kind_e;

// A TLP first offered on TX, or taken whole on RX, with its cycles
class pass_seen;
  gva_tb_tlp tlp;
  longint first;
  longint taken = -1;
endclass

bit pass_watching;
pass_seen pass_tx[2][$];
pass_seen pass_rx[2][$];
bit pass_tx_held[2];
bit [127:0] pass_rx_header[2];
bit [7:0] pass_nph_limit[2];
longint pass_nph_rise[2][$];

function automatic string pass_kind_name(pass_kind_e kind);
  case (kind)
    PASS_COMPLETION: return "completion of a read through window 1";
    PASS_WRITE: return "64-byte posted write";
    PASS_UR: return "UR completion of a read of BAR 3";
    default: return "register-read completion";
  endcase
endfunction

// Sample both sides at each rising edge, as the bridge samples them
function void pass_sample();
  if (!rst_n || !pass_watching) return;
  for (int side = 0; side < 2; side++) begin
    logic valid;
    logic ready;
    gva_beat_t beat;
    logic link_up;
    logic rx_valid;
    logic rx_ready;
    gva_beat_t rx_beat;
    gva_tx_credit_t credit;

    // First offer of each TLP on TX, and the cycle TX takes its sop beat
    flap_port(side, valid, ready, beat, link_up);
    if (valid === 1'b1 && beat.sop && !pass_tx_held[side]) begin
      pass_seen seen = new();
      seen.tlp = new();
      seen.tlp.header = beat.data;
      seen.tlp.unpack();
      seen.first = cycle;
      pass_tx[side].push_back(seen);
    end
    if (valid === 1'b1 && ready === 1'b1 && beat.sop && pass_tx[side].size() > 0)
      pass_tx[side][$].taken = cycle;
    pass_tx_held[side] = valid === 1'b1 && ready !== 1'b1;

    // TLPs taken whole on RX
    rx_valid = (side == SIDE_E) ? ectl_brg_rx_valid : hctl_brg_rx_valid;
    rx_ready = (side == SIDE_E) ? brg_ectl_rx_ready : brg_hctl_rx_ready;
    rx_beat = (side == SIDE_E) ? ectl_brg_rx_beat : hctl_brg_rx_beat;
    if (rx_valid === 1'b1 && rx_ready === 1'b1) begin
      if (rx_beat.sop) pass_rx_header[side] = rx_beat.data;
      if (rx_beat.eop) begin
        pass_seen seen = new();
        seen.tlp = new();
        seen.tlp.header = pass_rx_header[side];
        seen.tlp.unpack();
        seen.first = cycle;
        pass_rx[side].push_back(seen);
      end
    end

    // Rises of the NPH limit on the port
    credit = (side == SIDE_E) ? ectl_brg_tx_credit : hctl_brg_tx_credit;
    if (credit.nph.limit != pass_nph_limit[side]) pass_nph_rise[side].push_back(cycle);
    pass_nph_limit[side] = credit.nph.limit;
  end
endfunction

// First offer on TX since an index of a completion of a request
function automatic pass_seen pass_find_completion(int side, int since, gva_tb_tlp request);
  for (int i = since; i < pass_tx[side].size(); i++)
  if (pass_tx[side][i].tlp.classify() == TLP_CPL &&
      pass_tx[side][i].tlp.requester_id == request.requester_id &&
      pass_tx[side][i].tlp.tag == request.tag)
    return pass_tx[side][i];
  return null;
endfunction

// First offer on TX since an index of a request at an offset of direct window 1
function automatic pass_seen pass_find_request(int side, int since, tlp_class_e kind,
                                               bit [63:0] offset);
  bit [63:0] mask = (64'h1 << DIRECT1_LOG2) - 1;
  for (int i = since; i < pass_tx[side].size(); i++)
  if (pass_tx[side][i].tlp.classify() == kind && (pass_tx[side][i].tlp.address & mask) == offset)
    return pass_tx[side][i];
  return null;
endfunction

// Wait until a request is offered on TX, up to a number of cycles
task automatic pass_wait_request(int side, int since, tlp_class_e kind, bit [63:0] offset,
                                 int limit, output pass_seen seen);
  int waited = 0;
  seen = pass_find_request(side, since, kind, offset);
  while (seen == null && waited < limit) begin
    wait_cycles(1);
    waited++;
    seen = pass_find_request(side, since, kind, offset);
  end
endtask

// NPH credits of a controller that are still to come back
function automatic int pass_nph_out(int side);
  gva_tb_tx_credit link = race_link(side);
  int out = 0;
  foreach (link.returns[i]) out += link.returns[i].amount[CREDIT_NPH];
  return out;
endfunction

// Let every NPH credit of both controllers come back
task automatic pass_credits_back(string what);
  int waited = 0;
  while (pass_nph_out(SIDE_E) + pass_nph_out(SIDE_H) > 0 &&
         waited < PASS_CREDIT_DELAY + PASS_WAIT_LIMIT) begin
    wait_cycles(1);
    waited++;
  end
  env.scoreboard.check(pass_nph_out(SIDE_E) + pass_nph_out(SIDE_H) == 0, $sformatf(
                       "testbench: %s: NPH credits still out %0d cycles later", what, waited));
  wait_cycles(4);
endtask

// Check that a TLP that may pass was offered within the bound of its last beat on RX
function automatic void pass_check(string what, pass_kind_e kind, pass_seen offered,
                                   longint available, longint second_first, int side);
  string name = pass_kind_name(kind);
  if (available < 0) begin
    env.scoreboard.check(0, $sformatf("testbench: %s: the %s never reached RX", what, name));
    return;
  end
  if (offered == null) begin
    env.scoreboard.check(0, $sformatf("%s: the %s, taken on RX in cycle %0d, was never offered on side %0d TX",
                                      what, name, available, side));
    return;
  end
  progress($sformatf("%s: %s offered in cycle %0d, %0d cycles after its last beat on RX%s",
                     what, name, offered.first, offered.first - available,
                     (second_first >= 0 && offered.first > second_first) ? ", after the waiting read" : ""));
  env.scoreboard.check(offered.first - available <= PASS_BOUND, $sformatf(
                       "%s: %s offered on side %0d TX %0d cycles after its last beat on RX (cycle %0d), bound %0d, while the second read waited for its NPH credit%s",
                       what, name, side, offered.first - available, available, PASS_BOUND,
                       (second_first >= 0) ? $sformatf(" until cycle %0d", second_first) : ""));
endfunction

// One round: two reads toward the waiting side, the first offered and the second held, an own read
// of the waiting side's controller that takes the last NPH credit, and TLPs that must pass
task automatic pass_round(int waiting, int round, bit with_ur, bit with_register);
  int requester = 1 - waiting;
  bit [63:0] offset = PASS_OFFSET + 64'(round) * 64'h1000;
  int tx_since = pass_tx[waiting].size();
  int rx_since = pass_rx[requester].size();
  int rise_since = pass_nph_rise[waiting].size();
  int after_commit = $urandom_range(4, 2);
  int ur_after = $urandom_range(120, 60);
  int register_after = $urandom_range(120, 60);
  int waited;
  longint commit;
  longint rise;
  longint credit_rise = -1;
  longint answer_available = -1;
  gva_tb_tlp first;
  gva_tb_tlp second;
  gva_tb_tlp own_side_read;
  gva_tb_tlp write;
  gva_tb_tlp refused;
  gva_tb_tlp register_read;
  pass_seen first_seen;
  pass_seen second_seen;
  string what = $sformatf("side %0d TX round %0d", waiting, round);
  progress($sformatf("%s: reads from side %0d wait for NPH credit, passing a completion and a write%s%s",
                     what, requester, with_ur ? ", a UR completion" : "",
                     with_register ? ", a register-read completion" : ""));
  pass_credits_back(what);
  env.cfg[waiting].tx_ready_pct = 0;
  env.cfg[requester].completion_delay_min = 40;
  env.cfg[requester].completion_delay_max = 60;
  wait_cycles(4);

  // The first read is offered on TX and waits for ready
  first = new_request(requester, FMT_TYPE_MRD32, 2, window_address(2, offset), 1, 4'hF, 4'h0);
  send(requester, first);
  pass_wait_request(waiting, tx_since, TLP_MRD, offset, PASS_WAIT_LIMIT, first_seen);
  env.scoreboard.check(first_seen != null, $sformatf(
                       "%s: the first read was never offered on side %0d TX", what, waiting));
  if (first_seen == null) return;

  // The second read waits inside the bridge behind it
  second = new_request(requester, FMT_TYPE_MRD32, 2, window_address(2, offset + 64'h40), 1, 4'hF,
                       4'h0);
  send(requester, second);
  waited = 0;
  while (second.eop_cycle == 0 && waited < PASS_WAIT_LIMIT) begin
    wait_cycles(1);
    waited++;
  end
  wait_cycles(PASS_QUIET);

  // The controller commits a read of its own, which fits only beside the shown sop beat, and
  // sends a read toward the other side's memory in the same cycle
  race_link(waiting).own_asked.push_back(OWN_READ);
  own_side_read = new_request(waiting, FMT_TYPE_MRD32, 2, window_address(2, offset + 64'h80), 1,
                              4'hF, 4'h0);
  send(waiting, own_side_read);
  waited = 0;
  while (race_link(waiting).own_asked.size() > 0 && waited < 20) begin
    flap_step();
    waited++;
  end
  env.scoreboard.check(race_link(waiting).own_asked.size() == 0 &&
                           race_link(waiting).asked_shown[CREDIT_NPH] == 1, $sformatf(
                       "testbench: %s: own read not committed beside the shown first read", what));
  race_link(waiting).own_asked.delete();
  commit = cycle;

  // Raise ready 2 to 4 cycles later. Ready set after an edge is taken up at the next edge, and the
  // beat moves at the one after.
  while (cycle < commit + after_commit - 2) flap_step();
  env.cfg[waiting].tx_ready_pct = 100;
  rise = commit + after_commit;

  // Send the bridge's own completions and the write at their offsets
  while (cycle < rise + PASS_WRITE_AFTER) begin
    wait_cycles(1);
    if (with_ur && cycle == rise + ur_after) begin
      refused = new_request(waiting, FMT_TYPE_MRD32, 3, BAR_BASE[3] | 64'h100, 1, 4'hF, 4'h0);
      send(waiting, refused);
    end
    if (with_register && cycle == rise + register_after) begin
      register_read = new_request(waiting, FMT_TYPE_MRD32, 0, BAR0_BASE[waiting] | 64'(REG_ID), 1,
                                  4'hF, 4'h0);
      send(waiting, register_read);
    end
  end
  write = new_request(requester, FMT_TYPE_MWR32, 2, window_address(2, offset + 64'h100),
                      PASS_WRITE_BYTES / 4, 4'hF, 4'hF);
  fill(write, PASS_WRITE_BYTES / 4);
  send(requester, write);

  // The second read leaves once a credit is back
  pass_wait_request(waiting, tx_since, TLP_MRD, offset + 64'h40,
                    PASS_CREDIT_DELAY + PASS_WAIT_LIMIT, second_seen);
  for (int i = rise_since; i < pass_nph_rise[waiting].size() && credit_rise < 0; i++)
    if (pass_nph_rise[waiting][i] > commit) credit_rise = pass_nph_rise[waiting][i];
  wait_idle(PASS_WAIT_LIMIT);
  env.scoreboard.check(first_seen.taken == rise, $sformatf(
                       "testbench: %s: the first read was taken in cycle %0d, not %0d cycles after the own read in cycle %0d",
                       what, first_seen.taken, after_commit, commit));
  env.scoreboard.check(second_seen != null, $sformatf(
                       "%s: the second read was never offered on side %0d TX", what, waiting));
  if (second_seen != null) begin
    progress($sformatf("%s: own read committed in cycle %0d, other read taken on RX in cycle %0d, first read taken in cycle %0d, NPH limit rose in cycle %0d, second read offered in cycle %0d",
                       what, commit, own_side_read.sop_cycle, first_seen.taken, credit_rise,
                       second_seen.first));
    env.scoreboard.check(credit_rise >= 0 && second_seen.first - credit_rise <= PASS_BOUND,
                         $sformatf(
                         "%s: the second read was offered in cycle %0d, the NPH limit rose in cycle %0d, bound %0d",
                         what, second_seen.first, credit_rise, PASS_BOUND));
  end

  // Every passing TLP was offered soon after it became available
  for (int i = rx_since; i < pass_rx[requester].size() && answer_available < 0; i++)
    if (pass_rx[requester][i].tlp.classify() == TLP_CPL)
      answer_available = pass_rx[requester][i].first;
  pass_check(what, PASS_COMPLETION, pass_find_completion(waiting, tx_since, own_side_read),
             answer_available, (second_seen != null) ? second_seen.first : -1, waiting);
  pass_check(what, PASS_WRITE, pass_find_request(waiting, tx_since, TLP_MWR, offset + 64'h100),
             (write.eop_cycle > 0) ? write.eop_cycle : -1,
             (second_seen != null) ? second_seen.first : -1, waiting);
  if (with_ur)
    pass_check(what, PASS_UR, pass_find_completion(waiting, tx_since, refused),
               (refused.eop_cycle > 0) ? refused.eop_cycle : -1,
               (second_seen != null) ? second_seen.first : -1, waiting);
  if (with_register)
    pass_check(what, PASS_REGISTER, pass_find_completion(waiting, tx_since, register_read),
               (register_read.eop_cycle > 0) ? register_read.eop_cycle : -1,
               (second_seen != null) ? second_seen.first : -1, waiting);
endtask

// Reads toward each side held by its NPH credit, with every kind of TLP that must pass them
task automatic test_read_credit_pass();
  progress($sformatf("NPH limit %0d, every other type infinite and credits returned %0d cycles late on both TX ports",
                     PASS_NPH_LIMIT, PASS_CREDIT_DELAY));
  for (int side = 0; side < 2; side++) begin
    env.cfg[side].window[CREDIT_NPH] = PASS_NPH_LIMIT;
    foreach (env.cfg[side].infinite[t]) env.cfg[side].infinite[t] = t != CREDIT_NPH;
    env.cfg[side].own_within_credit = 1;
    env.cfg[side].own_tlp_pct = 0;
    env.cfg[side].credit_return_min = PASS_CREDIT_DELAY;
    env.cfg[side].credit_return_max = PASS_CREDIT_DELAY;
  end
  apply_reset(RESET_LOW_CYCLES);
  wait_cycles(80);
  setup_windows(0);
  set_noise(0, 100, 100);
  pass_watching = 1;
  for (int waiting = 0; waiting < 2; waiting++)
    for (int round = 0; round < PASS_ROUNDS; round++)
      pass_round(waiting, round + PASS_ROUNDS * waiting, round[0], round[1]);
  pass_credits_back("end of test");
endtask

function automatic bit is_read_pass_test(string name);
  return name inside {"read_credit_pass"};
endfunction

task automatic run_read_pass_test(string name);
  case (name)
    "read_credit_pass": test_read_credit_pass();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
