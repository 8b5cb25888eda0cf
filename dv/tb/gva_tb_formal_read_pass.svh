// Posted writes and completions passing a read that waits for its NPH credit, at the formal sizes

localparam int PASS_ROUNDS = 4;
localparam int PASS_NPH_LIMIT = 2;
localparam int PASS_CREDIT_DELAY = 3000;
localparam int PASS_QUIET = 60;
localparam int PASS_WRITE_AFTER = 150;
localparam int PASS_WRITE_BYTES = 64;
localparam int PASS_WAIT_LIMIT = 8000;
localparam bit [63:0] PASS_OFFSET = 64'h0070_0000;
localparam bit [63:0] PASS_REFUSED = 64'h0000_0000_A000_0100;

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

longint pass_cycle;
pass_seen pass_tx[2][$];
pass_seen pass_rx[2][$];
longint pass_nph_rise[2][$];
pass_kind_e pass_made[2][int];
int pass_made_done;
int pass_slow_side = -1;

function automatic string pass_kind_name(pass_kind_e kind);
  case (kind)
    PASS_COMPLETION: return "completion of a read through window 1";
    PASS_WRITE: return "64-byte posted write";
    PASS_UR: return "UR completion of a read of BAR 3";
    default: return "register-read completion";
  endcase
endfunction

// Sample both sides at each rising edge, as the bridge samples them
task automatic pass_watch();
  bit held[2];
  bit [127:0] header[2];
  bit [7:0] limit[2];
  forever begin
    @(posedge clk);
    pass_cycle++;
    for (int side = 0; side < 2; side++) begin
      // First offer of each TLP on TX, and the cycle TX takes its sop beat
      if (tx_valid[side] === 1'b1 && tx_beat[side].sop && !held[side]) begin
        pass_seen seen = new();
        seen.tlp = new();
        seen.tlp.header = tx_beat[side].data;
        seen.tlp.unpack();
        seen.first = pass_cycle;
        pass_tx[side].push_back(seen);
      end
      if (tx_valid[side] === 1'b1 && tx_ready[side] === 1'b1 && tx_beat[side].sop &&
          pass_tx[side].size() > 0)
        pass_tx[side][$].taken = pass_cycle;
      held[side] = tx_valid[side] === 1'b1 && tx_ready[side] !== 1'b1;

      // TLPs taken whole on RX
      if (rx_valid[side] === 1'b1 && rx_ready[side] === 1'b1) begin
        if (rx_beat[side].sop) header[side] = rx_beat[side].data;
        if (rx_beat[side].eop) begin
          pass_seen seen = new();
          seen.tlp = new();
          seen.tlp.header = header[side];
          seen.tlp.unpack();
          seen.first = pass_cycle;
          pass_rx[side].push_back(seen);
        end
      end

      // Rises of the NPH limit on the port
      if (race_credit[side].nph.limit != limit[side]) pass_nph_rise[side].push_back(pass_cycle);
      limit[side] = race_credit[side].nph.limit;
    end
  end
endtask

// Completion that the bridge made toward a requester
function automatic void pass_made_completion(int side, gva_tb_tlp cpl);
  pass_kind_e kind = pass_made[side][int'(cpl.tag)];
  bit ok = cpl.requester_id == PARTNER_ID[side] && cpl.completer_id == BRIDGE_ID[side] &&
      cpl.byte_count == 12'd4;
  if (kind == PASS_UR) ok &= cpl.status == 3'(CPL_UR) && !cpl.has_data();
  else
    ok &= cpl.status == 3'(CPL_SC) && cpl.length_dw() == 1 && cpl.payload.size() == 1 &&
        cpl.payload[0] == ID_VALUE;
  check(ok, $sformatf("side %0d TX %s %s", side, pass_kind_name(kind), cpl.describe()));
  pass_made[side].delete(int'(cpl.tag));
  pass_made_done++;
endfunction

// Sort what both TX ports took, and answer reads; the slow side answers 40 to 60 cycles late
task automatic pass_follow();
  forever begin
    @(posedge clk);
    for (int side = 0; side < 2; side++) begin
      while (race_seen[side].size() > 0) begin
        gva_tb_tlp tlp = race_seen[side].pop_front();
        case (tlp.classify())
          TLP_MWR: race_write(side, tlp);
          TLP_MRD: begin
            int since = race_due[side].size();
            int delay = $urandom_range(60, 40);
            race_complete(side, tlp);
            if (side == pass_slow_side)
              for (int i = since; i < race_due[side].size(); i++)
                race_due[side][i] = cycle + longint'(delay + 2 * (i - since));
          end
          TLP_CPL: begin
            if (tlp.requester_id == PARTNER_ID[side] && pass_made[side].exists(int'(tlp.tag)))
              pass_made_completion(side, tlp);
            else race_completion(side, tlp);
          end
          default: check(0, $sformatf("side %0d TX sent %s", side, tlp.describe()));
        endcase
      end
    end
  end
endtask

// Request through direct window 1 at an offset, with the TLP or the read that must follow
function automatic gva_tb_tlp pass_access(int side, bit write, bit [63:0] offset, int bytes);
  int egress = 1 - side;
  bit [63:0] size = 64'h1 << RACE_WINDOW_LOG2[1];
  bit [63:0] base = RACE_TARGET[side][1] & ~(size - 1);
  gva_tb_tlp tlp = race_request(side, write, 1, offset, bytes);
  if (write) begin
    gva_tb_tlp expected = new();
    expected.fmt_type = FMT_TYPE_MWR32;
    expected.address = base | (tlp.address & (size - 1));
    if (expected.address[63:32] != 0) expected.fmt_type[5] = 1'b1;
    expected.length = tlp.length;
    expected.first_be = tlp.first_be;
    expected.last_be = tlp.last_be;
    expected.requester_id = BRIDGE_ID[egress];
    expected.payload = tlp.payload;
    race_writes[egress].push_back(expected);
  end else begin
    race_read_t read;
    read.first = tlp.address + 64'(tlp.first_byte_offset());
    read.target = base | (read.first & (size - 1));
    read.target_side = egress;
    read.total = tlp.request_bytes();
    read.done = 0;
    race_reads[side][int'(tlp.tag)] = read;
  end
  race_requests[side].push_back(tlp);
  return tlp;
endfunction

// Read of a side that the bridge answers itself
function automatic gva_tb_tlp pass_self_read(int side, pass_kind_e kind);
  gva_tb_tlp tlp = (kind == PASS_UR) ? request(side, FMT_TYPE_MRD32, 3, PASS_REFUSED, 1) :
      request(side, FMT_TYPE_MRD32, 0, BAR0_BASE[side] | 64'h000, 1);
  tlp.pack();
  pass_made[side][int'(tlp.tag)] = kind;
  race_requests[side].push_back(tlp);
  return tlp;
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
  bit [63:0] mask = (64'h1 << RACE_WINDOW_LOG2[1]) - 1;
  for (int i = since; i < pass_tx[side].size(); i++)
  if (pass_tx[side][i].tlp.classify() == kind && (pass_tx[side][i].tlp.address & mask) == offset)
    return pass_tx[side][i];
  return null;
endfunction

// Cycle in which RX took the last beat of a request, or -1
function automatic longint pass_rx_end(int side, int since, gva_tb_tlp request);
  if (request == null) return -1;
  for (int i = since; i < pass_rx[side].size(); i++)
  if (pass_rx[side][i].tlp.classify() == request.classify() &&
      pass_rx[side][i].tlp.requester_id == request.requester_id &&
      pass_rx[side][i].tlp.tag == request.tag)
    return pass_rx[side][i].first;
  return -1;
endfunction

// Step to just after the next rising edge, where the state sampled at that edge is settled
task automatic pass_step();
  @(posedge clk);
  #1;
endtask

task automatic pass_wait_request(int side, int since, tlp_class_e kind, bit [63:0] offset,
                                 int limit, output pass_seen seen);
  int waited = 0;
  seen = pass_find_request(side, since, kind, offset);
  while (seen == null && waited < limit) begin
    @(posedge clk);
    waited++;
    seen = pass_find_request(side, since, kind, offset);
  end
endtask

// NPH credits of a controller that are still to come back
function automatic int pass_nph_out(int side);
  int out = 0;
  foreach (race_link[side].returns[i]) out += race_link[side].returns[i].amount[CREDIT_NPH];
  return out;
endfunction

// Let every NPH credit of both controllers come back
task automatic pass_credits_back(string what);
  int waited = 0;
  while (pass_nph_out(SIDE_E) + pass_nph_out(SIDE_H) > 0 &&
         waited < PASS_CREDIT_DELAY + PASS_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  check(pass_nph_out(SIDE_E) + pass_nph_out(SIDE_H) == 0, $sformatf(
        "testbench: %s: NPH credits still out %0d cycles later", what, waited));
  repeat (4) @(posedge clk);
endtask

function automatic bit pass_idle();
  return race_idle() && pass_made[SIDE_E].size() == 0 && pass_made[SIDE_H].size() == 0;
endfunction

// Check that a TLP that may pass was offered within the bound of its last beat on RX
function automatic void pass_check(string what, pass_kind_e kind, pass_seen offered,
                                   longint available, longint second_first, int side);
  string name = pass_kind_name(kind);
  if (available < 0) begin
    check(0, $sformatf("testbench: %s: the %s never reached RX", what, name));
    return;
  end
  if (offered == null) begin
    check(0, $sformatf("%s: the %s, taken on RX in cycle %0d, was never offered on side %0d TX",
                       what, name, available, side));
    return;
  end
  progress($sformatf("%s: %s offered in cycle %0d, %0d cycles after its last beat on RX%s",
                     what, name, offered.first, offered.first - available,
                     (second_first >= 0 && offered.first > second_first) ? ", after the waiting read" : ""));
  check(offered.first - available <= PASS_BOUND, $sformatf(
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
  int rx_since[2] = '{pass_rx[SIDE_E].size(), pass_rx[SIDE_H].size()};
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
  tx_ready_pct[waiting] = 0;
  pass_slow_side = requester;
  repeat (4) @(posedge clk);

  // The first read is offered on TX and waits for ready
  first = pass_access(requester, 0, offset, 4);
  pass_wait_request(waiting, tx_since, TLP_MRD, offset, PASS_WAIT_LIMIT, first_seen);
  check(first_seen != null, $sformatf("%s: the first read was never offered on side %0d TX", what,
                                      waiting));
  if (first_seen == null) return;

  // The second read waits inside the bridge behind it
  second = pass_access(requester, 0, offset + 64'h40, 4);
  waited = 0;
  while (pass_rx_end(requester, rx_since[requester], second) < 0 && waited < PASS_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  repeat (PASS_QUIET) @(posedge clk);

  // The controller commits a read of its own, which fits only beside the shown sop beat, and
  // sends a read toward the other side's memory in the same cycle
  race_link[waiting].own_asked.push_back(OWN_READ);
  own_side_read = pass_access(waiting, 0, offset + 64'h80, 4);
  waited = 0;
  while (race_link[waiting].own_asked.size() > 0 && waited < 20) begin
    pass_step();
    waited++;
  end
  check(race_link[waiting].own_asked.size() == 0 &&
            race_link[waiting].asked_shown[CREDIT_NPH] == 1, $sformatf(
        "testbench: %s: own read not committed beside the shown first read", what));
  race_link[waiting].own_asked.delete();
  commit = pass_cycle;

  // Raise ready 2 to 4 cycles later. Ready follows at the next falling edge, and the beat moves at
  // the rising edge after it.
  while (pass_cycle < commit + after_commit - 1) pass_step();
  tx_ready_pct[waiting] = 100;
  rise = commit + after_commit;

  // Send the bridge's own completions and the write at their offsets
  while (pass_cycle < rise + PASS_WRITE_AFTER) begin
    pass_step();
    if (with_ur && pass_cycle == rise + ur_after) refused = pass_self_read(waiting, PASS_UR);
    if (with_register && pass_cycle == rise + register_after)
      register_read = pass_self_read(waiting, PASS_REGISTER);
  end
  write = pass_access(requester, 1, offset + 64'h100, PASS_WRITE_BYTES);

  // The second read leaves once a credit is back
  pass_wait_request(waiting, tx_since, TLP_MRD, offset + 64'h40,
                    PASS_CREDIT_DELAY + PASS_WAIT_LIMIT, second_seen);
  for (int i = rise_since; i < pass_nph_rise[waiting].size() && credit_rise < 0; i++)
    if (pass_nph_rise[waiting][i] > commit) credit_rise = pass_nph_rise[waiting][i];
  waited = 0;
  while (!pass_idle() && waited < PASS_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  check(pass_idle(), $sformatf("%s: traffic still open %0d cycles after the second read", what,
                               waited));
  check(first_seen.taken == rise, $sformatf(
        "testbench: %s: the first read was taken in cycle %0d, not %0d cycles after the own read in cycle %0d",
        what, first_seen.taken, after_commit, commit));
  check(second_seen != null, $sformatf("%s: the second read was never offered on side %0d TX",
                                       what, waiting));
  if (second_seen != null) begin
    progress($sformatf("%s: own read committed in cycle %0d, other read taken on RX in cycle %0d, first read taken in cycle %0d, NPH limit rose in cycle %0d, second read offered in cycle %0d",
                       what, commit, pass_rx_end(waiting, rx_since[waiting], own_side_read),
                       first_seen.taken, credit_rise, second_seen.first));
    check(credit_rise >= 0 && second_seen.first - credit_rise <= PASS_BOUND, $sformatf(
          "%s: the second read was offered in cycle %0d, the NPH limit rose in cycle %0d, bound %0d",
          what, second_seen.first, credit_rise, PASS_BOUND));
  end

  // Every passing TLP was offered soon after it became available
  for (int i = rx_since[requester]; i < pass_rx[requester].size() && answer_available < 0; i++)
    if (pass_rx[requester][i].tlp.classify() == TLP_CPL)
      answer_available = pass_rx[requester][i].first;
  pass_check(what, PASS_COMPLETION, pass_find_completion(waiting, tx_since, own_side_read),
             answer_available, (second_seen != null) ? second_seen.first : -1, waiting);
  pass_check(what, PASS_WRITE, pass_find_request(waiting, tx_since, TLP_MWR, offset + 64'h100),
             pass_rx_end(requester, rx_since[requester], write),
             (second_seen != null) ? second_seen.first : -1, waiting);
  if (with_ur)
    pass_check(what, PASS_UR, pass_find_completion(waiting, tx_since, refused),
               pass_rx_end(waiting, rx_since[waiting], refused),
               (second_seen != null) ? second_seen.first : -1, waiting);
  if (with_register)
    pass_check(what, PASS_REGISTER, pass_find_completion(waiting, tx_since, register_read),
               pass_rx_end(waiting, rx_since[waiting], register_read),
               (second_seen != null) ? second_seen.first : -1, waiting);
endtask

// Reads toward each side held by its NPH credit, with every kind of TLP that must pass them
task automatic test_read_credit_pass();
  int writes = 0;
  int reads = 0;
  int made = 0;

  // Start both TX ports with a reset: NPH limit 2, every other type infinite, credits late
  for (int side = 0; side < 2; side++) begin
    race_link[side] = new($sformatf("side %0d", side));
    race_link[side].window = '{0, 0, PASS_NPH_LIMIT, 0, 0, 0};
    foreach (race_link[side].infinite[t]) race_link[side].infinite[t] = t != CREDIT_NPH;
    race_link[side].own_pct = 0;
    race_link[side].return_min = PASS_CREDIT_DELAY;
    race_link[side].return_max = PASS_CREDIT_DELAY;
  end
  progress($sformatf("NPH limit %0d, every other type infinite and credits returned %0d cycles late on both TX ports",
                     PASS_NPH_LIMIT, PASS_CREDIT_DELAY));
  race_live = 1;
  reset_bridge();

  // Program direct window 1 of each side
  progress("programming the direct windows");
  for (int side = 0; side < 2; side++) begin
    reg_write(direct_base_lo_reg(side, 1), RACE_TARGET[side][1][31:0]);
    reg_write(direct_base_hi_reg(side, 1), RACE_TARGET[side][1][63:32]);
    reg_write(direct_ctrl_reg(side, 1), 32'(RACE_WINDOW_LOG2[1]) << 8 | 32'h1);
  end
  expect_register(SIDE_E, 14'h000, ID_VALUE, "ID after the window setup");
  repeat (20) @(posedge clk);

  for (int side = 0; side < 2; side++) begin
    race_ph[side] = RACE_PH_ADVERTISED;
    race_pd[side] = RACE_PD_ADVERTISED;
    race_nph[side] = RACE_NPH_ADVERTISED;
    race_seen[side].delete();
  end
  race_rx_counting = 1;
  fork
    race_sender(SIDE_E);
    race_sender(SIDE_H);
    pass_follow();
    pass_watch();
  join_none
  for (int waiting = 0; waiting < 2; waiting++)
    for (int round = 0; round < PASS_ROUNDS; round++) begin
      pass_round(waiting, round + PASS_ROUNDS * waiting, round[0], round[1]);
      writes++;
      reads += 3;
      made += round[0] + round[1];
    end
  pass_credits_back("end of test");

  // Nothing was lost or sent twice
  check(race_writes_done == writes && race_reads_done == reads && pass_made_done == made,
        $sformatf("%0d of %0d writes, %0d of %0d reads and %0d of %0d bridge completions ended",
                  race_writes_done, writes, race_reads_done, reads, pass_made_done, made));
  progress($sformatf("%0d writes, %0d reads and %0d bridge completions ended", race_writes_done,
                     race_reads_done, pass_made_done));
endtask
