// Long credit holds at the formal sizes: posted writes pass a held read or completion, which
// leaves once its credit returns

localparam int PROBE_KINDS = 3;
localparam int PROBE_WRITE = 0;
localparam int PROBE_READ = 1;
localparam int PROBE_COMPLETION = 2;
localparam int PROBE_WRAP_WRITES = 2100;
localparam int PROBE_PASSING_READS = 4;
localparam int PROBE_PASS_LIMIT = 60000;
localparam int PROBE_LEAVE_LIMIT = 1000;
localparam int PROBE_ANSWER_LIMIT = 5000;
localparam int PROBE_STUCK_LIMIT = 100000;
localparam bit [63:0] PROBE_READ_OFFSET = 64'h1000;
localparam bit [63:0] PROBE_WRITE_OFFSET = 64'h4_0000;
localparam bit [63:0] PROBE_PASSING_OFFSET = 64'h8_0000;

// TLPs taken on each TX port, by kind
int probe_taken[2][PROBE_KINDS];
longint probe_last_cycle[2][PROBE_KINDS];
process probe_processes[$];

function automatic int probe_kind(bit [7:0] fmt_type);
  if (fmt_type inside {8'h40, 8'h60}) return PROBE_WRITE;
  if (fmt_type inside {8'h00, 8'h20}) return PROBE_READ;
  if (fmt_type inside {8'h0A, 8'h4A}) return PROBE_COMPLETION;
  return -1;
endfunction

for (genvar side = 0; side < 2; side++) begin : g_probe_monitor
  always @(posedge clk) begin
    int kind;
    if (rst_n && tx_valid[side] === 1'b1 && tx_ready[side] === 1'b1 && tx_beat[side].sop) begin
      kind = probe_kind(tx_beat[side].data[31:24]);
      if (kind >= 0) begin
        probe_taken[side][kind]++;
        probe_last_cycle[side][kind] = cycle;
      end
    end
  end
end

function automatic int probe_writes_goal();
  int writes = PROBE_WRAP_WRITES;
  void'($value$plusargs("probe_writes=%d", writes));
  return writes;
endfunction

// One-DW write through direct window 0, with the write that the other side must see
task automatic probe_write(int side, bit [63:0] offset);
  int egress = 1 - side;
  bit [63:0] size = 64'h1 << RACE_WINDOW_LOG2[0];
  bit [63:0] base = RACE_TARGET[side][0] & ~(size - 1);
  gva_tb_tlp tlp = race_request(side, 1, 0, offset, 4);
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
  race_requests[side].push_back(tlp);
endtask

// 64-byte read through direct window 0, followed to its final completion
function automatic gva_tb_tlp probe_read(int side, bit [63:0] offset);
  bit [63:0] size = 64'h1 << RACE_WINDOW_LOG2[0];
  bit [63:0] base = RACE_TARGET[side][0] & ~(size - 1);
  gva_tb_tlp tlp = race_request(side, 0, 0, offset | 64'(RACE_READ_REGION), 64);
  race_read_t read;
  read.first = tlp.address;
  read.target = base | (read.first & (size - 1));
  read.target_side = 1 - side;
  read.total = 64;
  read.done = 0;
  race_reads[side][int'(tlp.tag)] = read;
  race_requests[side].push_back(tlp);
  return tlp;
endfunction

function automatic bit probe_open(int side, gva_tb_tlp tlp);
  return race_reads[side].exists(int'(tlp.tag));
endfunction

task automatic probe_wait_taken(int side, int kind, int mark, int goal, int limit);
  int waited = 0;
  while (probe_taken[side][kind] - mark < goal && waited < limit) begin
    @(posedge clk);
    waited++;
  end
endtask

// Reset under finite credits, with nothing withheld, and program direct window 0 of both sides
task automatic probe_restart();
  foreach (probe_processes[i]) probe_processes[i].kill();
  probe_processes.delete();
  foreach (race_requests[side]) begin
    race_requests[side].delete();
    race_completions[side].delete();
    race_due[side].delete();
    race_writes[side].delete();
    race_reads[side].delete();
  end
  for (int side = 0; side < 2; side++) begin
    race_link[side] = new($sformatf("side %0d", side));
    race_link[side].window = '{32, 512, 4, 16, 4, 64};
    race_link[side].own_pct = 0;
  end
  race_live = 1;
  race_rx_counting = 0;
  reset_bridge();
  for (int side = 0; side < 2; side++) begin
    reg_write(direct_base_lo_reg(side, 0), RACE_TARGET[side][0][31:0]);
    reg_write(direct_base_hi_reg(side, 0), RACE_TARGET[side][0][63:32]);
    reg_write(direct_ctrl_reg(side, 0), 32'(RACE_WINDOW_LOG2[0]) << 8 | 32'h1);
  end
  expect_register(SIDE_E, 14'h000, ID_VALUE, "ID after the window setup");
  for (int side = 0; side < 2; side++) begin
    race_ph[side] = RACE_PH_ADVERTISED;
    race_pd[side] = RACE_PD_ADVERTISED;
    race_nph[side] = RACE_NPH_ADVERTISED;
    race_seen[side].delete();
  end
  race_rx_counting = 1;

  // Start the senders and the follower afresh, after the register read of the setup
  for (int side = 0; side < 2; side++) begin
    automatic int sender = side;
    fork
      begin
        probe_processes.push_back(process::self());
        race_sender(sender);
      end
    join_none
  end
  fork
    begin
      probe_processes.push_back(process::self());
      race_follow();
    end
  join_none
  repeat (100) @(posedge clk);
endtask

// Withhold one credit type of a TX port and use up what is left of it with reads from the other
// side, whose completions or headers take the last credits
task automatic probe_hold(int side, int credit_type, string what);
  int mark;
  int spare;
  int kind = (credit_type == CREDIT_NPH) ? PROBE_READ : PROBE_COMPLETION;
  int requester = (credit_type == CREDIT_NPH) ? 1 - side : side;
  race_link[side].withhold[credit_type] = 1;
  spare = int'(race_link[side].limit[credit_type] - race_link[side].taken[credit_type]);
  mark = probe_taken[side][kind];
  for (int i = 0; i < spare; i++)
    void'(probe_read(requester, PROBE_PASSING_OFFSET + 64'h2000 + 64'(i * 64)));
  probe_wait_taken(side, kind, mark, spare, PROBE_ANSWER_LIMIT);
  check(probe_taken[side][kind] - mark == spare, $sformatf(
        "testbench: %s: %0d of %0d TLPs that use up the spare credits left side %0d TX", what,
        probe_taken[side][kind] - mark, spare, side));
  progress($sformatf("%s: %0d spare credits used up, the rest withheld", what, spare));
endtask

// The held TLP leaves once its credit returns, or is reported late or stuck
task automatic probe_release(int side, int credit_type, int kind, int mark, int passed_writes,
                             string what);
  longint returned = cycle;
  race_link[side].withhold[credit_type] = 0;
  probe_wait_taken(side, kind, mark, 1, PROBE_LEAVE_LIMIT);
  check(probe_taken[side][kind] > mark, $sformatf(
        "%s: still held on side %0d TX %0d cycles after its credit returned, behind %0d posted writes",
        what, side, PROBE_LEAVE_LIMIT, passed_writes));
  if (probe_taken[side][kind] == mark) probe_wait_taken(side, kind, mark, 1, PROBE_STUCK_LIMIT);
  if (probe_taken[side][kind] > mark)
    progress($sformatf("%s: left side %0d TX %0d cycles after its credit returned", what, side,
                       probe_last_cycle[side][kind] - returned));
  else
    progress($sformatf("%s: stuck, still on side %0d TX %0d cycles after its credit returned",
                       what, side, cycle - returned));
endtask

task automatic probe_settle(gva_tb_tlp held, int requester, string what);
  int waited = 0;
  while (!race_idle() && waited < PROBE_ANSWER_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  check(!probe_open(requester, held), $sformatf("%s: read %s never completed", what,
                                                held.describe()));
  check(race_idle(), $sformatf("%s: traffic still open %0d cycles after the release", what,
                               PROBE_ANSWER_LIMIT));
endtask

// Read toward side egress held by its NPH credits, with posted writes of the same flow and
// completions toward egress passing it
task automatic probe_wrap_read_case(int egress);
  int requester = 1 - egress;
  int writes = probe_writes_goal();
  int marks[PROBE_KINDS];
  int passed_writes;
  int passed_completions;
  string what = $sformatf("read toward side %0d", egress);
  gva_tb_tlp held;
  probe_restart();
  progress($sformatf("%s: NPH of side %0d TX withheld", what, egress));
  probe_hold(egress, CREDIT_NPH, what);
  foreach (marks[k]) marks[k] = probe_taken[egress][k];
  held = probe_read(requester, PROBE_READ_OFFSET);
  repeat (200) @(posedge clk);

  progress($sformatf("%s: %0d posted writes of the same flow and %0d completions pass it", what,
                     writes, PROBE_PASSING_READS));
  for (int i = 0; i < writes; i++)
    probe_write(requester, PROBE_WRITE_OFFSET + 64'(4 * (i % 16384)));
  for (int i = 0; i < PROBE_PASSING_READS; i++)
    void'(probe_read(egress, PROBE_PASSING_OFFSET + 64'(i * 64)));
  probe_wait_taken(egress, PROBE_WRITE, marks[PROBE_WRITE], writes, PROBE_PASS_LIMIT);
  probe_wait_taken(egress, PROBE_COMPLETION, marks[PROBE_COMPLETION], PROBE_PASSING_READS,
                   PROBE_ANSWER_LIMIT);
  repeat (500) @(posedge clk);
  passed_writes = probe_taken[egress][PROBE_WRITE] - marks[PROBE_WRITE];
  passed_completions = probe_taken[egress][PROBE_COMPLETION] - marks[PROBE_COMPLETION];
  progress($sformatf("%s: %0d of %0d writes and %0d of %0d completions left side %0d TX, %0d reads",
                     what, passed_writes, writes, passed_completions, PROBE_PASSING_READS, egress,
                     probe_taken[egress][PROBE_READ] - marks[PROBE_READ]));
  check(passed_writes == writes, $sformatf(
        "%s: %0d of %0d posted writes passed the read held by NPH credits", what, passed_writes,
        writes));
  check(passed_completions == PROBE_PASSING_READS, $sformatf(
        "%s: %0d of %0d completions passed the read held by NPH credits", what,
        passed_completions, PROBE_PASSING_READS));
  check(probe_taken[egress][PROBE_READ] == marks[PROBE_READ], $sformatf(
        "testbench: %s: a read left side %0d TX while its NPH credits were withheld", what, egress));

  // Return the credit with all traffic stopped
  probe_release(egress, CREDIT_NPH, PROBE_READ, marks[PROBE_READ], passed_writes, what);
  probe_settle(held, requester, what);
endtask

task automatic test_probe_pnum_wrap_read();
  probe_wrap_read_case(SIDE_H);
  probe_wrap_read_case(SIDE_E);
endtask

// Completion toward side requester held by its CPLH credits, with posted writes of the same flow
// coming behind it
task automatic probe_wrap_completion_case(int requester);
  int completer = 1 - requester;
  int writes = probe_writes_goal();
  int marks[PROBE_KINDS];
  int passed_writes;
  string what = $sformatf("completion toward side %0d", requester);
  gva_tb_tlp held;
  probe_restart();
  progress($sformatf("%s: CPLH of side %0d TX withheld", what, requester));
  probe_hold(requester, CREDIT_CPLH, what);
  foreach (marks[k]) marks[k] = probe_taken[requester][k];
  held = probe_read(requester, PROBE_READ_OFFSET);
  repeat (400) @(posedge clk);

  progress($sformatf("%s: %0d posted writes of the same flow", what, writes));
  for (int i = 0; i < writes; i++)
    probe_write(completer, PROBE_WRITE_OFFSET + 64'(4 * (i % 16384)));
  probe_wait_taken(requester, PROBE_WRITE, marks[PROBE_WRITE], writes, PROBE_PASS_LIMIT);
  repeat (500) @(posedge clk);
  passed_writes = probe_taken[requester][PROBE_WRITE] - marks[PROBE_WRITE];
  progress($sformatf("%s: %0d of %0d writes left side %0d TX, %0d completions", what,
                     passed_writes, writes, requester,
                     probe_taken[requester][PROBE_COMPLETION] - marks[PROBE_COMPLETION]));
  check(probe_taken[requester][PROBE_COMPLETION] == marks[PROBE_COMPLETION], $sformatf(
        "testbench: %s: a completion left side %0d TX while its CPLH credits were withheld", what,
        requester));

  // Return the credit with all traffic stopped
  probe_release(requester, CREDIT_CPLH, PROBE_COMPLETION, marks[PROBE_COMPLETION], passed_writes,
                what);
  probe_settle(held, requester, what);
endtask

task automatic test_probe_pnum_wrap_cpl();
  probe_wrap_completion_case(SIDE_H);
  probe_wrap_completion_case(SIDE_E);
endtask
