// One-beat TLPs held on TX over a link down

localparam int FLAP_CREDIT_NPH = 2;
localparam int FLAP_CREDIT_CPLH = 4;
localparam int FLAP_NPH_WINDOW = 2;
localparam int FLAP_CPLH_WINDOW = 1;
localparam int FLAP_CREDIT_DELAY = 600;
localparam int FLAP_FALL_AFTER = 5;
localparam int FLAP_DOWN_CYCLES = 300;
localparam int FLAP_TAKE_WHILE_DOWN = 100;
localparam int FLAP_LATER_READS = 4;
localparam int FLAP_WAIT_LIMIT = 8000;
localparam int FLAP_TIME_BASE = 10;
localparam int FLAP_TIMEOUT_US = 50;
localparam int FLAP_TIMEOUT_CYCLES = FLAP_TIME_BASE * FLAP_TIMEOUT_US;
localparam int FLAP_TIMEOUT_LATEST = FLAP_TIMEOUT_CYCLES + 2 * FLAP_TIME_BASE + 48;

typedef enum int {
  FLAP_UP_ANSWERED,
  FLAP_UP_TIMEOUT,
  FLAP_DOWN_TAKEN
} flap_mode_e;

function automatic string flap_mode_name(flap_mode_e mode);
  case (mode)
    FLAP_UP_ANSWERED: return "taken after link up, answered later";
    FLAP_UP_TIMEOUT: return "taken after link up, never answered";
    default: return "taken while the link is down";
  endcase
endfunction

// Header beats taken on each TX port, with the link as the bridge sampled it
class flap_take;
  gva_tb_tlp tlp;
  longint cycle;
  bit link_up;
endclass

bit flap_watching;
flap_take flap_taken[2][$];
bit flap_port_up[2] = '{1, 1};
longint flap_rise_cycle[2];

function automatic void flap_port(int side, output logic valid, output logic ready,
                                  output gva_beat_t beat, output logic link_up);
  valid = (side == SIDE_E) ? brg_ectl_tx_valid : brg_hctl_tx_valid;
  ready = (side == SIDE_E) ? ectl_brg_tx_ready : hctl_brg_tx_ready;
  beat = (side == SIDE_E) ? brg_ectl_tx_beat : brg_hctl_tx_beat;
  link_up = (side == SIDE_E) ? ectl_brg_status.link_up : hctl_brg_status.link_up;
endfunction

// Sample both ports at each rising edge, as the bridge samples them
function void flap_sample();
  if (!rst_n || !flap_watching) return;
  for (int side = 0; side < 2; side++) begin
    logic valid;
    logic ready;
    gva_beat_t beat;
    logic link_up;
    flap_port(side, valid, ready, beat, link_up);
    if (link_up === 1'b1 && !flap_port_up[side]) flap_rise_cycle[side] = cycle;
    flap_port_up[side] = link_up === 1'b1;
    if (valid === 1'b1 && ready === 1'b1 && beat.sop) begin
      flap_take take = new();
      take.tlp = new();
      take.tlp.header = beat.data;
      take.tlp.unpack();
      take.cycle = cycle;
      take.link_up = link_up === 1'b1;
      flap_taken[side].push_back(take);
    end
  end
endfunction

// Step to just after the next rising edge, where the sampled state of that edge is settled
task automatic flap_step();
  @(posedge clk);
  #1;
endtask

// Is a one-beat TLP of a class offered on a TX port
function automatic bit flap_offered(int side, tlp_class_e kind);
  logic valid;
  logic ready;
  gva_beat_t beat;
  logic link_up;
  gva_tb_tlp tlp = new();
  flap_port(side, valid, ready, beat, link_up);
  if (valid !== 1'b1 || !beat.sop || !beat.eop) return 0;
  tlp.header = beat.data;
  tlp.unpack();
  return tlp.classify() == kind;
endfunction

// Takes of a class on a port after one index, and before a cycle
function automatic int flap_count(int side, int since, tlp_class_e kind, longint limit_cycle);
  int count = 0;
  for (int i = since; i < flap_taken[side].size(); i++)
  if (flap_taken[side][i].tlp.classify() == kind && flap_taken[side][i].cycle < limit_cycle) count++;
  return count;
endfunction

// Counter of one side as the bridge returns it
task automatic flap_counter(int side, event_e event_id, output longint value);
  env.scoreboard.keep_register_values = 1;
  env.scoreboard.register_values[side].delete();
  env.scoreboard.register_requests[side].delete();
  reg_read(side, counter_reg(event_id));
  wait_idle();
  env.scoreboard.keep_register_values = 0;
  env.scoreboard.check(env.scoreboard.register_values[side].size() == 1, $sformatf(
                       "side %0d counter %0d read returned no value", side, event_id));
  value = (env.scoreboard.register_values[side].size() > 0) ?
      longint'(env.scoreboard.register_values[side][0]) : -1;
endtask

// Hold one side's TX, bring it a TLP of a class, and take its link down 5 cycles after it is
// offered; return the fall cycle, or -1 when nothing was offered
task automatic flap_hold_and_fall(int lost, tlp_class_e kind, string what, output longint fall);
  int waited = 0;
  fall = -1;
  while (!flap_offered(lost, kind) && waited < FLAP_WAIT_LIMIT) begin
    flap_step();
    waited++;
  end
  env.scoreboard.check(waited < FLAP_WAIT_LIMIT, $sformatf(
                       "%s: no one-beat TLP offered on side %0d TX", what, lost));
  if (waited >= FLAP_WAIT_LIMIT) return;
  progress($sformatf("%s: offered on side %0d TX in cycle %0d", what, lost, cycle));
  repeat (FLAP_FALL_AFTER) flap_step();
  env.scoreboard.check(flap_offered(lost, kind), $sformatf(
                       "testbench: %s: the TLP left before the link went down", what));
  env.cfg[lost].requests.delete();
  while (env.rx_busy[lost] != 0) flap_step();
  env.set_link(lost, 0);
  while (flap_port_up[lost]) flap_step();
  fall = env.cfg[lost].port_fall_cycle;
  progress($sformatf("%s: side %0d link_up fell in cycle %0d", what, lost, fall));
endtask

// Take the held TLP while the link is down, or bring the link up and take it at a chosen cycle
// 2 to 4 cycles after the rise. Returns the index of the take.
task automatic flap_take_held(int lost, flap_mode_e mode, longint fall, string what,
                              output int index);
  int since = flap_taken[lost].size();
  int after_rise = $urandom_range(4, 2);
  int waited = 0;
  index = -1;
  if (mode == FLAP_DOWN_TAKEN) begin
    while (cycle < fall + FLAP_TAKE_WHILE_DOWN) flap_step();
    env.cfg[lost].tx_ready_pct = 100;
  end
  while (cycle < fall + FLAP_DOWN_CYCLES) flap_step();
  env.set_link(lost, 1);
  while (!flap_port_up[lost]) flap_step();

  // Ready set after an edge is taken up at the next edge, and the beat moves at the one after
  if (mode != FLAP_DOWN_TAKEN) begin
    while (cycle < flap_rise_cycle[lost] + after_rise - 2) flap_step();
    env.cfg[lost].tx_ready_pct = 100;
  end
  while (flap_taken[lost].size() == since && waited < FLAP_WAIT_LIMIT) begin
    flap_step();
    waited++;
  end
  if (flap_taken[lost].size() == since) begin
    env.scoreboard.check(0, $sformatf("%s: the held TLP never left side %0d TX", what, lost));
    return;
  end
  index = since;
  progress($sformatf("%s: held %s taken in cycle %0d, link_up rose in cycle %0d",
                     what, flap_taken[lost][index].tlp.describe(), flap_taken[lost][index].cycle,
                     flap_rise_cycle[lost]));
  if (mode == FLAP_DOWN_TAKEN)
    env.scoreboard.check(flap_taken[lost][index].cycle < flap_rise_cycle[lost] &&
                             !flap_taken[lost][index].link_up, $sformatf(
                         "testbench: %s: the held TLP was taken in cycle %0d, not while link_up was low",
                         what, flap_taken[lost][index].cycle));
  else
    env.scoreboard.check(flap_taken[lost][index].cycle == flap_rise_cycle[lost] + after_rise,
                         $sformatf(
                         "testbench: %s: the held TLP was taken %0d cycles after link_up rose, not %0d",
                         what, flap_taken[lost][index].cycle - flap_rise_cycle[lost], after_rise));
endtask

// A one-DW read from the requester through its direct window 0 toward the lost side is held on
// the lost side's TX over a link down
task automatic flap_read_case(int lost, flap_mode_e mode);
  int requester = 1 - lost;
  int round = int'(mode) + 3 * lost;
  bit [63:0] offset = 64'h3_0000 + 64'(round) * 64'h1000;
  int errors_before = env.scoreboard.read_errors[requester];
  int take_index;
  int since;
  int waited;
  int early;
  int allowed;
  longint fall;
  longint taken_cycle;
  longint unexpected_before;
  longint unexpected_after;
  bit [7:0] held_tag;
  gva_tb_tlp victim;
  gva_tb_tlp completion;
  string what = $sformatf(
      "side %0d link flap, read from side %0d %s", lost, requester, flap_mode_name(mode)
  );
  progress(what);

  // Clear the count of unexpected completions, so that an earlier case leaves no trace in it
  reg_write(lost, counter_reg(EVENT_UNEXPECTED_CPL), 32'h0);
  flap_counter(lost, EVENT_UNEXPECTED_CPL, unexpected_before);
  if (mode == FLAP_UP_TIMEOUT) begin
    reg_write(SIDE_E, REG_TIME_BASE, 32'(FLAP_TIME_BASE));
    reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'(FLAP_TIMEOUT_US));
    read_back();
    wait_idle();
  end

  // Small NPH limits after each flow-control initialization, credits returned late
  env.cfg[lost].window[FLAP_CREDIT_NPH] = FLAP_NPH_WINDOW;
  env.cfg[lost].credit_return_delay = FLAP_CREDIT_DELAY;
  env.cfg[lost].tx_ready_pct = 0;
  env.cfg[lost].hold_completions = 1;
  wait_cycles(FLAP_CREDIT_DELAY + 20);

  // The read's header waits on TX while the link goes down, and the read ends with an abort
  victim = new_request(requester, FMT_TYPE_MRD32, 1, window_address(1, offset), 1, 4'hF, 4'h0);
  send(requester, victim);
  flap_hold_and_fall(lost, TLP_MRD, what, fall);
  if (fall < 0) return;
  waited = 0;
  while (env.scoreboard.read_errors[requester] == errors_before && waited < FLAP_WAIT_LIMIT) begin
    flap_step();
    waited++;
  end
  env.scoreboard.check(env.scoreboard.read_errors[requester] == errors_before + 1, $sformatf(
                       "%s: the read ended with %0d error completions at the link down, expected one Completer Abort",
                       what, env.scoreboard.read_errors[requester] - errors_before));

  // Take the held header, keep its completion back, and send more reads
  flap_take_held(lost, mode, fall, what, take_index);
  if (take_index < 0) return;
  taken_cycle = flap_taken[lost][take_index].cycle;
  held_tag = flap_taken[lost][take_index].tlp.tag;
  env.cfg[lost].hold_completions = 0;
  if (mode == FLAP_UP_TIMEOUT) env.cfg[lost].held.delete();
  since = take_index + 1;
  for (int i = 0; i < FLAP_LATER_READS; i++)
    access_bytes(requester, 0, 1, window_address(1, offset + 64'h100 * 64'(i + 1)), 4);

  // No credit comes back before 600 cycles after the take, so the link carries the limit at most
  wait_idle(FLAP_WAIT_LIMIT);
  early = flap_count(lost, since, TLP_MRD, taken_cycle + FLAP_CREDIT_DELAY);
  allowed = (mode == FLAP_DOWN_TAKEN) ? FLAP_NPH_WINDOW : FLAP_NPH_WINDOW - 1;
  progress($sformatf("%s: %0d of %0d later reads left side %0d TX within %0d cycles of the take",
                     what, early, FLAP_LATER_READS, lost, FLAP_CREDIT_DELAY));
  env.scoreboard.check(early <= allowed, $sformatf(
                       "%s: %0d later reads left side %0d TX before a credit came back, NPH limit %0d with the held header %s",
                       what, early, lost, FLAP_NPH_WINDOW,
                       (mode == FLAP_DOWN_TAKEN) ? "counted nowhere" : "counted against it"));
  for (int i = since; i < flap_taken[lost].size(); i++) begin
    gva_tb_tlp tlp = flap_taken[lost][i].tlp;
    if (mode == FLAP_DOWN_TAKEN || tlp.classify() != TLP_MRD || tlp.tag[4:0] != held_tag[4:0])
      continue;
    if (mode == FLAP_UP_ANSWERED || flap_taken[lost][i].cycle - taken_cycle <= FLAP_TIMEOUT_CYCLES)
      env.scoreboard.check(0, $sformatf(
                           "%s: read with tag %02h used the index of the held header (tag %02h) %0d cycles after it left, while it was outstanding",
                           what, tlp.tag, held_tag, flap_taken[lost][i].cycle - taken_cycle));
  end

  // The completer answers the held read late, or a completion for a lost header comes anyway
  if (mode == FLAP_UP_ANSWERED) begin
    int released = env.release_held(lost, held_tag, 4096);
    env.scoreboard.check(released == 4, $sformatf(
                         "testbench: %s: %0d bytes of the held read released, expected 4", what, released));
  end
  if (mode == FLAP_DOWN_TAKEN) begin
    completion = env.new_completion(lost, flap_taken[lost][take_index].tlp, 8'h4A);
    completion.byte_count = 12'd4;
    completion.lower_addr = flap_taken[lost][take_index].tlp.address[6:0];
    completion.length = 10'd1;
    completion.payload.push_back($urandom());
    completion.pack();
    env.cfg[lost].completions.push_back(completion);
    env.cfg[lost].completion_due.push_back(cycle);
  end
  wait_idle(FLAP_WAIT_LIMIT);
  flap_counter(lost, EVENT_UNEXPECTED_CPL, unexpected_after);
  if (mode != FLAP_UP_TIMEOUT)
    env.scoreboard.check(unexpected_after - unexpected_before == (mode == FLAP_DOWN_TAKEN), $sformatf(
                         "%s: UNEXPECTED_CPL of side %0d rose by %0d for the completion of the held header, expected %0d",
                         what, lost, unexpected_after - unexpected_before, mode == FLAP_DOWN_TAKEN));

  // After a timeout the index is used again with the next generation. With one read more than
  // there are tags held at the completer, every free index is in use at once.
  if (mode == FLAP_UP_TIMEOUT) begin
    int reuse = -1;
    int reuse_since;
    int waited = 0;
    env.cfg[lost].window[FLAP_CREDIT_NPH] = 16;
    env.cfg[lost].credit_return_delay = 0;
    while (cycle < taken_cycle + FLAP_TIMEOUT_LATEST + 100) flap_step();
    for (int i = since; i < flap_taken[lost].size() && reuse < 0; i++)
    if (flap_taken[lost][i].tlp.classify() == TLP_MRD &&
        flap_taken[lost][i].tlp.tag[4:0] == held_tag[4:0])
      reuse = i;
    reuse_since = flap_taken[lost].size();
    env.cfg[lost].hold_completions = 1;
    for (int i = 0; i <= NUM_TAGS; i++)
      access_bytes(requester, 0, 1, window_address(1, offset + 64'h800 + 64'h40 * 64'(i)), 4);
    while (flap_count(lost, reuse_since, TLP_MRD, cycle + 1) < NUM_TAGS && waited < FLAP_WAIT_LIMIT) begin
      flap_step();
      waited++;
    end
    for (int i = reuse_since; i < flap_taken[lost].size() && reuse < 0; i++)
    if (flap_taken[lost][i].tlp.classify() == TLP_MRD &&
        flap_taken[lost][i].tlp.tag[4:0] == held_tag[4:0])
      reuse = i;
    env.cfg[lost].hold_completions = 0;
    while (env.cfg[lost].held.size() > 0)
      void'(env.release_held(lost, env.cfg[lost].held[0].tag, 1 << 20));
    wait_idle(FLAP_WAIT_LIMIT);
    env.scoreboard.check(reuse >= 0, $sformatf(
                         "%s: index %0d of the timed-out held header not used again with %0d reads at the completer",
                         what, held_tag[4:0], NUM_TAGS + 1));
    if (reuse >= 0) begin
      bit [2:0] next = held_tag[7:5] + 3'd1;
      progress($sformatf("%s: index %0d used again with tag %02h in cycle %0d", what,
                         held_tag[4:0], flap_taken[lost][reuse].tlp.tag,
                         flap_taken[lost][reuse].cycle));
      env.scoreboard.check(flap_taken[lost][reuse].tlp.tag[7:5] == next, $sformatf(
                           "%s: index %0d used again with tag %02h after the held header %02h timed out, expected generation %0d",
                           what, held_tag[4:0], flap_taken[lost][reuse].tlp.tag, held_tag, next));
    end
    reg_write(SIDE_E, REG_TIME_BASE, 32'd533);
    reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd50000);
    read_back();
  end

  // Restore the side
  env.cfg[lost].window[FLAP_CREDIT_NPH] = 16;
  env.cfg[lost].credit_return_delay = 0;
  wait_idle(FLAP_WAIT_LIMIT);
  env.scoreboard.check(env.scoreboard.read_errors[requester] == errors_before + 1, $sformatf(
                       "%s: %0d reads ended with an error, expected only the held one",
                       what, env.scoreboard.read_errors[requester] - errors_before));
endtask

task automatic test_held_read_link_flap();
  setup_windows(0);
  set_noise(0, 100, 100);
  flap_watching = 1;
  for (int lost = 0; lost < 2; lost++)
    for (int mode = 0; mode < 3; mode++) flap_read_case(lost, flap_mode_e'(mode));
endtask

// The UR completion of an unsupported read from the side whose link goes down is held on its TX
task automatic flap_completion_case(int lost, bit down_taken);
  flap_mode_e mode = down_taken ? FLAP_DOWN_TAKEN : FLAP_UP_ANSWERED;
  int take_index;
  int early;
  int allowed;
  longint fall;
  longint taken_cycle;
  gva_tb_tlp refused;
  string what = $sformatf(
      "side %0d link flap, UR completion %s", lost,
      down_taken ? "taken while the link is down" : "taken after link up"
  );
  progress(what);
  env.cfg[lost].window[FLAP_CREDIT_CPLH] = FLAP_CPLH_WINDOW;
  env.cfg[lost].credit_return_delay = FLAP_CREDIT_DELAY;
  env.cfg[lost].tx_ready_pct = 0;
  wait_cycles(FLAP_CREDIT_DELAY + 20);

  // A read of BAR 3, which no window serves, gets a UR completion that waits on TX
  refused = new_request(lost, FMT_TYPE_MRD32, 3, BAR_BASE[3] | 64'h100, 1, 4'hF, 4'h0);
  send(lost, refused);
  flap_hold_and_fall(lost, TLP_CPL, what, fall);
  if (fall < 0) return;
  flap_take_held(lost, mode, fall, what, take_index);
  if (take_index < 0) return;
  taken_cycle = flap_taken[lost][take_index].cycle;
  env.scoreboard.check(flap_taken[lost][take_index].tlp.tag == refused.tag &&
                           flap_taken[lost][take_index].tlp.status == 3'(CPL_UR), $sformatf(
                       "testbench: %s: held %s is not the UR completion of %s",
                       what, flap_taken[lost][take_index].tlp.describe(), refused.describe()));

  // Register reads whose completions need completion header credits
  for (int i = 0; i < 3; i++) reg_read(lost, scratchpad_reg(i));
  wait_idle(FLAP_WAIT_LIMIT);
  early = flap_count(lost, take_index + 1, TLP_CPL, taken_cycle + FLAP_CREDIT_DELAY);
  allowed = down_taken ? FLAP_CPLH_WINDOW : FLAP_CPLH_WINDOW - 1;
  progress($sformatf("%s: %0d of 3 register completions left side %0d TX within %0d cycles of the take",
                     what, early, lost, FLAP_CREDIT_DELAY));
  env.scoreboard.check(early <= allowed, $sformatf(
                       "%s: %0d completions left side %0d TX before a credit came back, CPLH limit %0d with the held completion %s",
                       what, early, lost, FLAP_CPLH_WINDOW,
                       down_taken ? "counted nowhere" : "counted against it"));
  env.cfg[lost].window[FLAP_CREDIT_CPLH] = 32;
  env.cfg[lost].credit_return_delay = 0;
  wait_idle(FLAP_WAIT_LIMIT);
endtask

task automatic test_held_completion_link_flap();
  setup_windows(0);
  set_noise(0, 100, 100);
  flap_watching = 1;
  for (int lost = 0; lost < 2; lost++)
    for (int down_taken = 0; down_taken < 2; down_taken++) flap_completion_case(lost, down_taken == 1);
endtask

// Reads that enter while their completer's link is down, in a burst across the link coming back.
// Each ends with one Completer Abort or, when still in the NP ingress queue at the rise, its data.
localparam int QUEUED_ROUNDS = 12;
localparam int QUEUED_BURST = 12;
localparam int QUEUED_DOWN_CYCLES = 60;

task automatic queued_round(int lost, int round, ref int entered_down, ref int forwarded_down);
  int requester = 1 - lost;
  int rise_after = $urandom_range(QUEUED_BURST + 4, 0);
  longint rise;
  gva_tb_tlp burst[$];
  env.cfg[lost].requests.delete();
  while (env.rx_busy[lost] != 0) flap_step();
  env.set_link(lost, 0);
  wait_cycles(QUEUED_DOWN_CYCLES);
  for (int i = 0; i < QUEUED_BURST; i++) begin
    gva_tb_tlp read = new_request(requester, FMT_TYPE_MRD32, 1,
                                  window_address(1, 64'h5_0000 + 64'(round * QUEUED_BURST + i) * 64'h40),
                                  1, 4'hF, 4'h0);
    send(requester, read);
    burst.push_back(read);
  end
  wait_cycles(rise_after);
  rise = cycle;
  env.set_link(lost, 1);
  wait_idle(FLAP_WAIT_LIMIT);
  foreach (burst[i]) begin
    gva_tb_read found = null;
    foreach (env.scoreboard.reads[lost][k])
    if (env.scoreboard.reads[lost][k].request == burst[i]) found = env.scoreboard.reads[lost][k];
    env.scoreboard.check(found != null && found.done, $sformatf(
                         "side %0d read %s of round %0d not tracked to its end", requester,
                         burst[i].describe(), round));
    if (found == null || burst[i].eop_cycle >= rise) continue;
    entered_down++;
    if (found.delivered >= found.total_bytes) forwarded_down++;
  end
endtask

task automatic test_link_down_queued_reads();
  int entered_down = 0;
  int forwarded_down = 0;
  setup_windows(0);
  set_noise(0, 100, 100);
  for (int lost = 0; lost < 2; lost++) begin
    progress($sformatf("bursts of reads toward side %0d across its link coming back", lost));
    for (int round = 0; round < QUEUED_ROUNDS; round++)
      queued_round(lost, round + QUEUED_ROUNDS * lost, entered_down, forwarded_down);
  end
  progress($sformatf("%0d reads entered while their completer's link was down, %0d of them forwarded with data after it came back",
                     entered_down, forwarded_down));
  env.scoreboard.check(forwarded_down > 0 && forwarded_down < entered_down, $sformatf(
                       "testbench: of %0d reads that entered while the link was down, %0d were forwarded, so the model's choice went unchecked",
                       entered_down, forwarded_down));
endtask

function automatic bit is_link_flap_test(string name);
  return name inside {"held_read_link_flap", "held_completion_link_flap", "link_down_queued_reads"};
endfunction

task automatic run_link_flap_test(string name);
  case (name)
    "held_read_link_flap": test_held_read_link_flap();
    "held_completion_link_flap": test_held_completion_link_flap();
    "link_down_queued_reads": test_link_down_queued_reads();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
