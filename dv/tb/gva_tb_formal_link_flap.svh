// One-beat TLPs held on TX over a link down, at the formal sizes

localparam int FLAP_NPH = 0;
localparam int FLAP_CPLH = 1;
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
localparam int FLAP_WINDOW_LOG2 = 20;
localparam bit [63:0] FLAP_RX_BASE = 64'h0000_0000_9000_0000;
localparam bit [63:0] FLAP_TARGET[2] = '{64'h0000_0000_2000_0000, 64'h0000_0000_4000_0000};
localparam bit [15:0] FLAP_COMPLETER[2] = '{16'h0100, 16'h0200};

typedef enum int {
  FLAP_UP_ANSWERED,
  FLAP_UP_TIMEOUT,
  FLAP_DOWN_TAKEN
} flap_mode_e;

// Header beats taken on each TX port, with the link as the bridge sampled it
class flap_take;
  gva_tb_tlp tlp;
  longint cycle;
  bit link_up;
endclass

// Link partner of each TX port: NPH and CPLH consumed while link_up is high, each credit returned
// 600 cycles after the TLP that took it, and both counts started afresh while link_up is low
bit flap_finite;
bit flap_type_finite[2];
int flap_window[2] = '{FLAP_NPH_WINDOW, FLAP_CPLH_WINDOW};
int flap_consumed[2][2];
int flap_limit[2][2];
longint flap_due[2][2][$];
gva_tx_credit_t flap_credit[2];
longint flap_cycle;
bit flap_port_up[2] = '{1, 1};
longint flap_rise[2];
longint flap_fall[2];
flap_take flap_taken[2][$];

always @(negedge clk) flap_cycle++;

always_comb begin
  for (int side = 0; side < 2; side++) port_credit[side] = flap_finite ? flap_credit[side] : tx_credit;
end

function automatic int flap_type(gva_tb_tlp tlp);
  if (tlp.classify() == TLP_MRD) return FLAP_NPH;
  if (tlp.classify() == TLP_CPL) return FLAP_CPLH;
  return -1;
endfunction

for (genvar side = 0; side < 2; side++) begin : g_flap_partner
  always @(posedge clk) begin
    bit up;
    gva_tx_credit_t credit;
    up = rst_n && status[side].link_up === 1'b1;
    credit = tx_credit;
    if (up && !flap_port_up[side]) flap_rise[side] = flap_cycle;
    if (!up && flap_port_up[side]) flap_fall[side] = flap_cycle;
    flap_port_up[side] = up;

    // Count a take against the credits of the link it leaves on
    if (rst_n && tx_valid[side] === 1'b1 && tx_ready[side] === 1'b1 && tx_beat[side].sop) begin
      flap_take take;
      int t;
      take = new();
      take.tlp = new();
      take.tlp.header = tx_beat[side].data;
      take.tlp.unpack();
      take.cycle = flap_cycle;
      take.link_up = up;
      flap_taken[side].push_back(take);
      t = flap_type(take.tlp);
      if (t >= 0 && up) begin
        if (flap_finite && flap_type_finite[t])
          check(flap_consumed[side][t] + 1 <= flap_limit[side][t], $sformatf(
                "side %0d TX %s overruns %s credits: limit %0d, consumed %0d",
                side, take.tlp.describe(), (t == FLAP_NPH) ? "NPH" : "CPLH",
                flap_limit[side][t], flap_consumed[side][t]));
        flap_consumed[side][t]++;
        flap_due[side][t].push_back(flap_cycle + FLAP_CREDIT_DELAY);
      end
    end

    // Start afresh while the link is down, and return credits when due
    for (int t = 0; t < 2; t++) begin
      if (!up) begin
        flap_consumed[side][t] = 0;
        flap_limit[side][t] = flap_window[t];
        flap_due[side][t].delete();
      end
      while (flap_due[side][t].size() > 0 && flap_due[side][t][0] <= flap_cycle) begin
        void'(flap_due[side][t].pop_front());
        flap_limit[side][t]++;
      end
    end
    if (flap_type_finite[FLAP_NPH]) begin
      credit.nph.infinite = 1'b0;
      credit.nph.limit = 8'(flap_limit[side][FLAP_NPH]);
      credit.nph.own_consumed = '0;
    end
    if (flap_type_finite[FLAP_CPLH]) begin
      credit.cplh.infinite = 1'b0;
      credit.cplh.limit = 8'(flap_limit[side][FLAP_CPLH]);
      credit.cplh.own_consumed = '0;
    end
    flap_credit[side] <= credit;
  end
end

// Step to just after the next rising edge, where the state sampled at that edge is settled
task automatic flap_step();
  @(posedge clk);
  #1;
endtask

function automatic bit flap_offered(int side, tlp_class_e kind);
  gva_tb_tlp tlp = new();
  if (tx_valid[side] !== 1'b1 || !tx_beat[side].sop || !tx_beat[side].eop) return 0;
  tlp.header = tx_beat[side].data;
  tlp.unpack();
  return tlp.classify() == kind;
endfunction

function automatic int flap_count(int side, int since, tlp_class_e kind, longint limit_cycle);
  int count = 0;
  for (int i = since; i < flap_taken[side].size(); i++)
  if (flap_taken[side][i].tlp.classify() == kind && flap_taken[side][i].cycle < limit_cycle) count++;
  return count;
endfunction

// Tag index and generation at the formal sizes, where the index takes the low bits it needs and
// the generation sits above it
localparam int FLAP_INDEX_BITS = $clog2(TAGS);

function automatic int flap_index(bit [7:0] tag);
  return int'(tag) % TAGS;
endfunction

function automatic int flap_generation(bit [7:0] tag);
  return (int'(tag) >> FLAP_INDEX_BITS) % 8;
endfunction

function automatic bit [31:0] flap_word(bit [63:0] address);
  return {address[31:2], 2'b00} ^ 32'h5A5A_0000;
endfunction

// One-DW completion of a one-DW read from the completer on the egress side
task automatic flap_answer(int egress, gva_tb_tlp read);
  gva_tb_tlp cpl = new();
  cpl.fmt_type = FMT_TYPE_CPLD;
  cpl.tc = read.tc;
  cpl.attr = read.attr;
  cpl.requester_id = read.requester_id;
  cpl.tag = read.tag;
  cpl.completer_id = FLAP_COMPLETER[egress];
  cpl.status = 3'(CPL_SC);
  cpl.byte_count = 12'd4;
  cpl.lower_addr = read.address[6:0];
  cpl.length = 10'd1;
  cpl.payload.push_back(flap_word(read.address));
  send(egress, cpl);
endtask

// Completions of a request taken on the requester's TX since an index
function automatic int flap_completions(int side, int since, gva_tb_tlp request,
                                        output gva_tb_tlp first);
  int count = 0;
  first = null;
  for (int i = since; i < tx_seen[side].size(); i++)
  if (tx_seen[side][i].classify() == TLP_CPL && tx_seen[side][i].tag == request.tag &&
      tx_seen[side][i].requester_id == request.requester_id) begin
    if (first == null) first = tx_seen[side][i];
    count++;
  end
  return count;
endfunction

// Let every credit come back, then make one type of both ports finite
task automatic flap_credits(int finite_type);
  flap_finite = 0;
  flap_type_finite = '{0, 0};
  repeat (FLAP_CREDIT_DELAY + 20) flap_step();
  if (finite_type < 0) return;
  flap_type_finite[finite_type] = 1;
  flap_finite = 1;
  repeat (4) flap_step();
endtask

// Hold the lost side's TX and take its link down 5 cycles after a one-beat TLP is offered
task automatic flap_hold_and_fall(int lost, tlp_class_e kind, string what, output longint fall);
  int waited = 0;
  fall = -1;
  while (!flap_offered(lost, kind) && waited < FLAP_WAIT_LIMIT) begin
    flap_step();
    waited++;
  end
  check(waited < FLAP_WAIT_LIMIT, $sformatf("%s: no one-beat TLP offered on side %0d TX", what, lost));
  if (waited >= FLAP_WAIT_LIMIT) return;
  progress($sformatf("%s: offered on side %0d TX in cycle %0d", what, lost, flap_cycle));
  repeat (FLAP_FALL_AFTER) flap_step();
  check(flap_offered(lost, kind), $sformatf(
        "testbench: %s: the TLP left before the link went down", what));
  status[lost].link_up = 1'b0;
  while (flap_port_up[lost]) flap_step();
  fall = flap_fall[lost];
  progress($sformatf("%s: side %0d link_up fell in cycle %0d", what, lost, fall));
endtask

// Take the held TLP while the link is down, or 2 to 4 cycles after link_up rises
task automatic flap_take_held(int lost, flap_mode_e mode, longint fall, string what,
                              output int index);
  int since = flap_taken[lost].size();
  int after_rise = $urandom_range(4, 2);
  int waited = 0;
  index = -1;
  if (mode == FLAP_DOWN_TAKEN) begin
    while (flap_cycle < fall + FLAP_TAKE_WHILE_DOWN) flap_step();
    tx_ready_pct[lost] = 100;
  end
  while (flap_cycle < fall + FLAP_DOWN_CYCLES) flap_step();
  status[lost].link_up = 1'b1;
  while (!flap_port_up[lost]) flap_step();

  // Ready follows at the next falling edge, and the beat moves at the rising edge after it
  if (mode != FLAP_DOWN_TAKEN) begin
    while (flap_cycle < flap_rise[lost] + after_rise - 1) flap_step();
    tx_ready_pct[lost] = 100;
  end
  while (flap_taken[lost].size() == since && waited < FLAP_WAIT_LIMIT) begin
    flap_step();
    waited++;
  end
  if (flap_taken[lost].size() == since) begin
    check(0, $sformatf("%s: the held TLP never left side %0d TX", what, lost));
    return;
  end
  index = since;
  progress($sformatf("%s: held %s taken in cycle %0d, link_up rose in cycle %0d", what,
                     flap_taken[lost][index].tlp.describe(), flap_taken[lost][index].cycle,
                     flap_rise[lost]));
  if (mode == FLAP_DOWN_TAKEN)
    check(!flap_taken[lost][index].link_up && flap_taken[lost][index].cycle < flap_rise[lost],
          $sformatf("testbench: %s: the held TLP was taken in cycle %0d, not while link_up was low",
                    what, flap_taken[lost][index].cycle));
  else
    check(flap_taken[lost][index].cycle == flap_rise[lost] + after_rise, $sformatf(
          "testbench: %s: the held TLP was taken %0d cycles after link_up rose, not %0d",
          what, flap_taken[lost][index].cycle - flap_rise[lost], after_rise));
endtask

// Counter of a side as the bridge returns it
task automatic flap_counter(int side, event_e event_id, output longint value);
  bit [31:0] word;
  bit timed_out;
  reg_read(side, counter_reg(event_id), word, timed_out);
  check(!timed_out, $sformatf("side %0d counter %0d not read", side, event_id));
  value = longint'(word);
endtask

// Answer the reads taken on the egress TX from an index on, up to a count of final completions
// of the given requests on the requester's TX, and check their data
task automatic flap_serve(input int egress, ref int served, input gva_tb_tlp requests[$],
                          input int since, input bit [7:0] held_tag, input bit held_out,
                          input longint held_cycle, input string what);
  int requester = 1 - egress;
  int waited = 0;
  int done = 0;
  while (done < requests.size() && waited < FLAP_WAIT_LIMIT) begin
    while (served < flap_taken[egress].size()) begin
      flap_take take = flap_taken[egress][served];
      served++;
      if (take.tlp.classify() != TLP_MRD) continue;
      if (held_out && flap_index(take.tlp.tag) == flap_index(held_tag) &&
          take.cycle - held_cycle <= FLAP_TIMEOUT_CYCLES)
        check(0, $sformatf(
              "%s: read with tag %02h used the index of the held header (tag %02h) %0d cycles after it left, while it was outstanding",
              what, take.tlp.tag, held_tag, take.cycle - held_cycle));
      flap_answer(egress, take.tlp);
    end
    flap_step();
    waited++;
    done = 0;
    foreach (requests[i]) begin
      gva_tb_tlp first;
      if (flap_completions(requester, since, requests[i], first) > 0) done++;
    end
  end
  check(done == requests.size(), $sformatf(
        "%s: %0d of %0d reads completed on side %0d TX", what, done, requests.size(), requester));
  foreach (requests[i]) begin
    gva_tb_tlp first;
    int count = flap_completions(requester, since, requests[i], first);
    bit [63:0] target = FLAP_TARGET[egress] |
        (requests[i].address & ((64'h1 << FLAP_WINDOW_LOG2) - 1));
    if (first == null) continue;
    check(count == 1 && first.status == 3'(CPL_SC) && first.payload.size() > int'(first.lower_addr[3:2]) &&
              first.payload[first.lower_addr[3:2]] == flap_word(target), $sformatf(
          "%s: read %s ended with %0d completions, first %s, expected its data %08h",
          what, requests[i].describe(), count, first.describe(), flap_word(target)));
  end
endtask

task automatic flap_read_case(int lost, flap_mode_e mode);
  int requester = 1 - lost;
  int round = int'(mode) + 3 * lost;
  bit [63:0] offset = 64'h3_0000 + 64'(round) * 64'h1000;
  int since_requester = tx_seen[requester].size();
  int take_index;
  int served;
  int early;
  int allowed;
  int waited = 0;
  longint fall;
  longint taken_cycle;
  longint unexpected_before;
  longint unexpected_after;
  bit [7:0] held_tag;
  gva_tb_tlp victim;
  gva_tb_tlp later[$];
  gva_tb_tlp first;
  string names[3] = '{"taken after link up, answered later", "taken after link up, never answered",
                      "taken while the link is down"};
  string what = $sformatf("side %0d link flap, read from side %0d %s", lost, requester, names[mode]);
  progress(what);
  flap_counter(lost, EVENT_UNEXPECTED_CPL, unexpected_before);
  if (mode == FLAP_UP_TIMEOUT) begin
    reg_write(REG_TIME_BASE, 32'(FLAP_TIME_BASE));
    reg_write(REG_CPL_TIMEOUT, 32'(FLAP_TIMEOUT_US));
    expect_register(SIDE_E, REG_CPL_TIMEOUT, 32'(FLAP_TIMEOUT_US), "CPL_TIMEOUT");
  end
  flap_credits(FLAP_NPH);
  tx_ready_pct[lost] = 0;
  repeat (4) flap_step();

  // The read's header waits on TX while the link goes down, and the read ends with an abort
  victim = request(requester, FMT_TYPE_MRD32, 1, FLAP_RX_BASE | offset, 1);
  send(requester, victim);
  flap_hold_and_fall(lost, TLP_MRD, what, fall);
  if (fall < 0) return;
  while (flap_completions(requester, since_requester, victim, first) == 0 && waited < FLAP_WAIT_LIMIT) begin
    flap_step();
    waited++;
  end
  check(first != null && first.status == 3'(CPL_CA), $sformatf(
        "%s: the read ended with %s at the link down, expected one Completer Abort", what,
        (first != null) ? first.describe() : "nothing"));

  // Take the held header, answer nothing for it yet, and send more reads
  flap_take_held(lost, mode, fall, what, take_index);
  if (take_index < 0) return;
  taken_cycle = flap_taken[lost][take_index].cycle;
  held_tag = flap_taken[lost][take_index].tlp.tag;
  served = take_index + 1;
  for (int i = 0; i < FLAP_LATER_READS; i++) begin
    gva_tb_tlp read = request(requester, FMT_TYPE_MRD32, 1,
                              FLAP_RX_BASE | (offset + 64'h100 * 64'(i + 1)), 1);
    send(requester, read);
    later.push_back(read);
  end
  flap_serve(lost, served, later, since_requester, held_tag, mode != FLAP_DOWN_TAKEN, taken_cycle,
             what);

  // No credit comes back before 600 cycles after the take
  early = flap_count(lost, take_index + 1, TLP_MRD, taken_cycle + FLAP_CREDIT_DELAY);
  allowed = (mode == FLAP_DOWN_TAKEN) ? FLAP_NPH_WINDOW : FLAP_NPH_WINDOW - 1;
  progress($sformatf("%s: %0d of %0d later reads left side %0d TX within %0d cycles of the take",
                     what, early, FLAP_LATER_READS, lost, FLAP_CREDIT_DELAY));
  check(early <= allowed, $sformatf(
        "%s: %0d later reads left side %0d TX before a credit came back, NPH limit %0d with the held header %s",
        what, early, lost, FLAP_NPH_WINDOW,
        (mode == FLAP_DOWN_TAKEN) ? "counted nowhere" : "counted against it"));

  // The completer answers the held read late, or a completion for a lost header comes anyway
  if (mode != FLAP_UP_TIMEOUT) flap_answer(lost, flap_taken[lost][take_index].tlp);
  repeat (200) flap_step();
  flap_counter(lost, EVENT_UNEXPECTED_CPL, unexpected_after);
  if (mode != FLAP_UP_TIMEOUT)
    check(unexpected_after - unexpected_before == (mode == FLAP_DOWN_TAKEN), $sformatf(
          "%s: UNEXPECTED_CPL of side %0d rose by %0d for the completion of the held header, expected %0d",
          what, lost, unexpected_after - unexpected_before, mode == FLAP_DOWN_TAKEN));
  check(flap_completions(requester, since_requester, victim, first) == 1, $sformatf(
        "%s: the held read got %0d completions, expected only its Completer Abort", what,
        flap_completions(requester, since_requester, victim, first)));

  // After a timeout the index is used again with the next generation. With as many reads as tags
  // held at the completer, every index is in use at once.
  if (mode == FLAP_UP_TIMEOUT) begin
    int reuse = -1;
    int reuse_since;
    gva_tb_tlp more[$];
    flap_credits(-1);
    while (flap_cycle < taken_cycle + FLAP_TIMEOUT_LATEST + 100) flap_step();
    for (int k = take_index + 1; k < served && reuse < 0; k++)
    if (flap_taken[lost][k].tlp.classify() == TLP_MRD &&
        flap_index(flap_taken[lost][k].tlp.tag) == flap_index(held_tag))
      reuse = k;
    reuse_since = flap_taken[lost].size();
    for (int i = 0; i < TAGS; i++) begin
      more.push_back(request(requester, FMT_TYPE_MRD32, 1,
                             FLAP_RX_BASE | (offset + 64'h800 + 64'h40 * 64'(i)), 1));
      send(requester, more[i]);
    end
    waited = 0;
    while (flap_count(lost, reuse_since, TLP_MRD, flap_cycle + 1) < TAGS && waited < FLAP_WAIT_LIMIT) begin
      flap_step();
      waited++;
    end
    for (int k = reuse_since; k < flap_taken[lost].size() && reuse < 0; k++)
    if (flap_taken[lost][k].tlp.classify() == TLP_MRD &&
        flap_index(flap_taken[lost][k].tlp.tag) == flap_index(held_tag))
      reuse = k;
    served = reuse_since;
    flap_serve(lost, served, more, since_requester, held_tag, 0, taken_cycle, what);
    check(reuse >= 0, $sformatf("%s: index %0d of the timed-out held header not used again with %0d reads at the completer",
                                what, flap_index(held_tag), TAGS));
    if (reuse >= 0) begin
      int next = (flap_generation(held_tag) + 1) % 8;
      progress($sformatf("%s: index %0d used again with tag %02h in cycle %0d", what,
                         flap_index(held_tag), flap_taken[lost][reuse].tlp.tag,
                         flap_taken[lost][reuse].cycle));
      check(flap_generation(flap_taken[lost][reuse].tlp.tag) == next, $sformatf(
            "%s: index %0d used again with tag %02h after the held header %02h timed out, expected generation %0d",
            what, flap_index(held_tag), flap_taken[lost][reuse].tlp.tag, held_tag, next));
    end
    reg_write(REG_TIME_BASE, 32'd533);
    reg_write(REG_CPL_TIMEOUT, 32'd50000);
    expect_register(SIDE_E, REG_CPL_TIMEOUT, 32'd50000, "CPL_TIMEOUT");
  end
  flap_credits(-1);
endtask

// Direct window 0 of each side toward the other side
task automatic flap_windows();
  for (int block = 0; block < 2; block++) begin
    reg_write(direct_base_lo_reg(block, 0), FLAP_TARGET[1-block][31:0]);
    reg_write(direct_base_hi_reg(block, 0), FLAP_TARGET[1-block][63:32]);
    reg_write(direct_ctrl_reg(block, 0), 32'(FLAP_WINDOW_LOG2) << 8 | 32'h1);
  end
  expect_register(SIDE_E, 14'h000, ID_VALUE, "ID after setup");
endtask

task automatic test_held_read_link_flap();
  watchdog = 2000000;
  flap_windows();
  for (int lost = 0; lost < 2; lost++)
    for (int mode = 0; mode < 3; mode++) flap_read_case(lost, flap_mode_e'(mode));
endtask

// The UR completion of an unsupported read from the side whose link goes down is held on its TX
task automatic flap_completion_case(int lost, bit down_taken);
  int take_index;
  int early;
  int allowed;
  longint fall;
  longint taken_cycle;
  gva_tb_tlp refused;
  gva_tb_tlp held;
  string what = $sformatf("side %0d link flap, UR completion %s", lost,
                          down_taken ? "taken while the link is down" : "taken after link up");
  progress(what);
  flap_credits(FLAP_CPLH);
  tx_ready_pct[lost] = 0;
  repeat (4) flap_step();

  // A read of BAR 3, which no window serves, gets a UR completion that waits on TX
  refused = request(lost, FMT_TYPE_MRD32, 3, 64'h0000_0000_A000_0100, 1);
  send(lost, refused);
  flap_hold_and_fall(lost, TLP_CPL, what, fall);
  if (fall < 0) return;
  flap_take_held(lost, down_taken ? FLAP_DOWN_TAKEN : FLAP_UP_ANSWERED, fall, what, take_index);
  if (take_index < 0) return;
  held = flap_taken[lost][take_index].tlp;
  taken_cycle = flap_taken[lost][take_index].cycle;
  check(held.tag == refused.tag && held.status == 3'(CPL_UR), $sformatf(
        "testbench: %s: held %s is not the UR completion of %s", what, held.describe(),
        refused.describe()));

  // Register reads whose completions need completion header credits
  for (int i = 0; i < 3; i++) expect_register(lost, 14'h000, ID_VALUE, $sformatf("ID read %0d", i));
  early = flap_count(lost, take_index + 1, TLP_CPL, taken_cycle + FLAP_CREDIT_DELAY);
  allowed = down_taken ? FLAP_CPLH_WINDOW : FLAP_CPLH_WINDOW - 1;
  progress($sformatf("%s: %0d of 3 register completions left side %0d TX within %0d cycles of the take",
                     what, early, lost, FLAP_CREDIT_DELAY));
  check(early <= allowed, $sformatf(
        "%s: %0d completions left side %0d TX before a credit came back, CPLH limit %0d with the held completion %s",
        what, early, lost, FLAP_CPLH_WINDOW, down_taken ? "counted nowhere" : "counted against it"));
  flap_credits(-1);
endtask

task automatic test_held_completion_link_flap();
  watchdog = 2000000;
  for (int lost = 0; lost < 2; lost++)
    for (int down_taken = 0; down_taken < 2; down_taken++) flap_completion_case(lost, down_taken == 1);
endtask
