// Long credit holds: posted TLPs and completions pass a held request, which leaves once its
// credit returns

localparam int PROBE_KINDS = 3;
localparam int PROBE_WRITE = 0;
localparam int PROBE_READ = 1;
localparam int PROBE_COMPLETION = 2;
localparam int PROBE_SETTLE = 40;
localparam int PROBE_WRAP_WRITES = 2100;
localparam int PROBE_PASS_LIMIT = 60000;
localparam int PROBE_LEAVE_LIMIT = 1000;
localparam int PROBE_ANSWER_LIMIT = 5000;
localparam int PROBE_STUCK_LIMIT = 100000;
localparam int PROBE_PASSING_READS = 4;
localparam int PROBE_ENGINE_HOLD = 20000;
localparam int PROBE_ENGINE_GOAL = 20;
localparam int PROBE_HOST_DELAY = 600;
localparam int PROBE_FETCH_LIMIT = 20000;
localparam int PROBE_HOST_WRITES = 32;
localparam bit [63:0] PROBE_READ_OFFSET = 64'h1000;
localparam bit [63:0] PROBE_WRITE_OFFSET = 64'h4_0000;
localparam bit [63:0] PROBE_PASSING_OFFSET = 64'h8_0000;

// TLPs taken on each TX port, by kind, and the engine's writes on E TX
int probe_taken[2][PROBE_KINDS];
longint probe_last_cycle[2][PROBE_KINDS];
int probe_fill_writes;
int probe_status_writes;
int probe_host_writes;
longint probe_engine_last_cycle;
bit probe_watching;

function automatic int probe_kind(bit [7:0] fmt_type);
  if (fmt_type inside {8'h40, 8'h60}) return PROBE_WRITE;
  if (fmt_type inside {8'h00, 8'h20}) return PROBE_READ;
  if (fmt_type inside {8'h0A, 8'h4A}) return PROBE_COMPLETION;
  return -1;
endfunction

// Address of a request header, decoded here so that no TLP object is made in the monitor
function automatic bit [63:0] probe_address(bit [127:0] header);
  if (header[29]) return {header[95:64], header[127:98], 2'b00};
  return {32'h0, header[95:66], 2'b00};
endfunction

function automatic void probe_count(int side, bit [127:0] header);
  int kind = probe_kind(header[31:24]);
  bit [63:0] address;
  if (kind < 0) return;
  probe_taken[side][kind]++;
  probe_last_cycle[side][kind] = cycle;
  if (side != SIDE_E || kind != PROBE_WRITE) return;
  address = probe_address(header);
  if (address >= COPY_TARGET_ADDRESS && address < COPY_TARGET_ADDRESS + 64'h100_0000) begin
    probe_fill_writes++;
    probe_engine_last_cycle = cycle;
  end else if (address >= COPY_RING_ADDRESS && address < COPY_RING_ADDRESS + 64'h1_0000) begin
    probe_status_writes++;
    probe_engine_last_cycle = cycle;
  end else begin
    probe_host_writes++;
  end
endfunction

// Count every sop beat that TX hands over
task automatic probe_monitor();
  forever begin
    @(posedge clk);
    if (rst_n && brg_ectl_tx_valid === 1'b1 && ectl_brg_tx_ready === 1'b1 && brg_ectl_tx_beat.sop)
      probe_count(SIDE_E, brg_ectl_tx_beat.data);
    if (rst_n && brg_hctl_tx_valid === 1'b1 && hctl_brg_tx_ready === 1'b1 && brg_hctl_tx_beat.sop)
      probe_count(SIDE_H, brg_hctl_tx_beat.data);
  end
endtask

task automatic probe_watch();
  if (probe_watching) return;
  probe_watching = 1;
  fork
    probe_monitor();
  join_none
endtask

// Withhold or return the credits of one type on a TX port. A window of zero keeps the limit at
// what the bridge has consumed, so no TLP of the type fits until the window comes back.
task automatic probe_hold(int side, int credit_type, bit hold);
  env.cfg[side].window[credit_type] = hold ? 0 : ((credit_type == CREDIT_NPH) ? 16 : 32);
  wait_cycles(PROBE_SETTLE);
endtask

function automatic int probe_writes_goal();
  int writes = PROBE_WRAP_WRITES;
  void'($value$plusargs("probe_writes=%d", writes));
  return writes;
endfunction

// One-DW posted writes from a side through its direct window 0, each at its own address
task automatic probe_write_burst(int side, int writes);
  for (int i = 0; i < writes; i++)
    write_dw(side, 1, window_address(1, PROBE_WRITE_OFFSET + 64'(4 * (i % 16384))), 1, 4'hF,
             4'h0);
endtask

// Wait until a count of TLPs of a kind has been taken on a TX port since a mark
task automatic probe_wait_taken(int side, int kind, int mark, int goal, int limit,
                                output int waited);
  waited = 0;
  while (probe_taken[side][kind] - mark < goal && waited < limit) begin
    @(posedge clk);
    waited++;
  end
endtask

// Wait until a request has been answered on its requester's TX
task automatic probe_wait_answer(int side, gva_tb_tlp tlp, int limit, string what, string since,
                                 longint since_cycle);
  while ((tlp.eop_cycle == 0 || env.scoreboard.completion_open(side, tlp)) &&
         cycle - since_cycle < limit)
    @(posedge clk);
  if (tlp.eop_cycle == 0 || env.scoreboard.completion_open(side, tlp))
    env.scoreboard.check(0, $sformatf("%s: not answered %0d cycles after %s", what, limit, since));
  else progress($sformatf("%s: answered by cycle %0d, %0d cycles after %s", what, cycle,
                          cycle - since_cycle, since));
endtask

// Tell a late request from a stuck one, with all traffic stopped
task automatic probe_stuck(int side, int kind, int mark, longint returned, string what);
  int waited;
  probe_wait_taken(side, kind, mark, 1, PROBE_STUCK_LIMIT, waited);
  if (probe_taken[side][kind] > mark)
    progress($sformatf("%s: left side %0d TX late, %0d cycles after its credit returned", what,
                       side, probe_last_cycle[side][kind] - returned));
  else
    progress($sformatf("%s: stuck, still on side %0d TX %0d cycles after its credit returned",
                       what, side, cycle - returned));
endtask

// Start each case from reset, so that a request stuck in one case does not hold up the next
task automatic probe_restart();
  apply_reset(RESET_LOW_CYCLES);
  wait_cycles(80);
  setup_windows(0);
endtask

// Read toward side egress, held by its NPH credits while posted writes of the same flow and
// completions toward egress pass it
task automatic probe_wrap_read_case(int egress);
  int requester = 1 - egress;
  int writes = probe_writes_goal();
  int marks[PROBE_KINDS];
  int waited;
  int passed_writes;
  int passed_completions;
  longint returned;
  string what = $sformatf("read toward side %0d", egress);
  gva_tb_tlp held;
  gva_tb_tlp passing[$];

  progress($sformatf("%s: NPH of side %0d TX withheld", what, egress));
  probe_hold(egress, CREDIT_NPH, 1);
  foreach (marks[k]) marks[k] = probe_taken[egress][k];

  // Held read
  held = new_request(requester, FMT_TYPE_MRD32, 1, window_address(1, PROBE_READ_OFFSET), 16, 4'hF,
                     4'hF);
  send(requester, held);
  wait_cycles(200);

  // Posted writes of the same flow, and reads whose completions go toward the held side
  progress($sformatf("%s: %0d posted writes of the same flow and %0d completions pass it", what,
                     writes, PROBE_PASSING_READS));
  probe_write_burst(requester, writes);
  for (int i = 0; i < PROBE_PASSING_READS; i++) begin
    gva_tb_tlp tlp = new_request(egress, FMT_TYPE_MRD32, 1,
                                 window_address(1, PROBE_PASSING_OFFSET + 64'(i * 64)), 16, 4'hF,
                                 4'hF);
    send(egress, tlp);
    passing.push_back(tlp);
  end
  probe_wait_taken(egress, PROBE_WRITE, marks[PROBE_WRITE], writes, PROBE_PASS_LIMIT, waited);
  probe_wait_taken(egress, PROBE_COMPLETION, marks[PROBE_COMPLETION], PROBE_PASSING_READS,
                   PROBE_ANSWER_LIMIT, waited);
  wait_cycles(500);
  passed_writes = probe_taken[egress][PROBE_WRITE] - marks[PROBE_WRITE];
  passed_completions = probe_taken[egress][PROBE_COMPLETION] - marks[PROBE_COMPLETION];
  progress($sformatf("%s: %0d of %0d writes and %0d of %0d completions left side %0d TX, %0d reads",
                     what, passed_writes, writes, passed_completions, PROBE_PASSING_READS, egress,
                     probe_taken[egress][PROBE_READ] - marks[PROBE_READ]));
  env.scoreboard.check(passed_writes == writes, $sformatf(
                       "%s: %0d of %0d posted writes passed the read held by NPH credits", what,
                       passed_writes, writes));
  env.scoreboard.check(passed_completions == PROBE_PASSING_READS, $sformatf(
                       "%s: %0d of %0d completions passed the read held by NPH credits", what,
                       passed_completions, PROBE_PASSING_READS));
  env.scoreboard.check(probe_taken[egress][PROBE_READ] == marks[PROBE_READ], $sformatf(
                       "testbench: %s: a read left side %0d TX while its NPH credits were withheld",
                       what, egress));
  foreach (passing[i])
    env.scoreboard.check(passing[i].eop_cycle != 0 && !env.scoreboard.completion_open(
                         egress, passing[i]), $sformatf(
                         "%s: read %0d from side %0d not answered while the read was held", what,
                         i, egress));
  if (passed_completions > 0)
    progress($sformatf("%s: last completion left side %0d TX in cycle %0d, last write in cycle %0d",
                       what, egress, probe_last_cycle[egress][PROBE_COMPLETION],
                       probe_last_cycle[egress][PROBE_WRITE]));

  // Return the credit and stop all traffic
  probe_hold(egress, CREDIT_NPH, 0);
  returned = cycle - PROBE_SETTLE;
  probe_wait_taken(egress, PROBE_READ, marks[PROBE_READ], 1, PROBE_LEAVE_LIMIT, waited);
  if (probe_taken[egress][PROBE_READ] > marks[PROBE_READ])
    progress($sformatf("%s: left side %0d TX %0d cycles after NPH returned", what, egress,
                       probe_last_cycle[egress][PROBE_READ] - returned));
  env.scoreboard.check(probe_taken[egress][PROBE_READ] > marks[PROBE_READ], $sformatf(
                       "%s: still held on side %0d TX %0d cycles after NPH returned, behind %0d posted writes",
                       what, egress, PROBE_LEAVE_LIMIT + PROBE_SETTLE, passed_writes));
  if (probe_taken[egress][PROBE_READ] == marks[PROBE_READ])
    probe_stuck(egress, PROBE_READ, marks[PROBE_READ], returned, what);
  probe_wait_answer(requester, held, PROBE_ANSWER_LIMIT, what, "NPH returned", returned);
  wait_idle(PROBE_ANSWER_LIMIT);
endtask

task automatic test_probe_pnum_wrap_read();
  setup_windows(0);
  probe_watch();
  probe_wrap_read_case(SIDE_H);
  probe_restart();
  probe_wrap_read_case(SIDE_E);
endtask

// Completion toward side requester, held by its CPLH credits while posted writes of the same
// flow keep coming
task automatic probe_wrap_completion_case(int requester);
  int completer = 1 - requester;
  int writes = probe_writes_goal();
  int marks[PROBE_KINDS];
  int waited;
  int passed_writes;
  longint returned;
  string what = $sformatf("completion toward side %0d", requester);
  gva_tb_tlp held;

  progress($sformatf("%s: CPLH of side %0d TX withheld", what, requester));
  probe_hold(requester, CREDIT_CPLH, 1);
  foreach (marks[k]) marks[k] = probe_taken[requester][k];

  // Read whose completion is held
  held = new_request(requester, FMT_TYPE_MRD32, 1, window_address(1, PROBE_READ_OFFSET), 16, 4'hF,
                     4'hF);
  send(requester, held);
  wait_cycles(400);

  // Posted writes of the flow that carries the completion
  progress($sformatf("%s: %0d posted writes of the same flow", what, writes));
  probe_write_burst(completer, writes);
  probe_wait_taken(requester, PROBE_WRITE, marks[PROBE_WRITE], writes, PROBE_PASS_LIMIT, waited);
  wait_cycles(500);
  passed_writes = probe_taken[requester][PROBE_WRITE] - marks[PROBE_WRITE];
  progress($sformatf("%s: %0d of %0d writes left side %0d TX, %0d completions", what,
                     passed_writes, writes, requester,
                     probe_taken[requester][PROBE_COMPLETION] - marks[PROBE_COMPLETION]));
  env.scoreboard.check(probe_taken[requester][PROBE_COMPLETION] == marks[PROBE_COMPLETION],
                       $sformatf(
                       "testbench: %s: a completion left side %0d TX while its CPLH credits were withheld",
                       what, requester));

  // Return the credit and stop all traffic
  probe_hold(requester, CREDIT_CPLH, 0);
  returned = cycle - PROBE_SETTLE;
  probe_wait_taken(requester, PROBE_COMPLETION, marks[PROBE_COMPLETION], 1, PROBE_LEAVE_LIMIT,
                   waited);
  if (probe_taken[requester][PROBE_COMPLETION] > marks[PROBE_COMPLETION])
    progress($sformatf("%s: left side %0d TX %0d cycles after CPLH returned", what, requester,
                       probe_last_cycle[requester][PROBE_COMPLETION] - returned));
  env.scoreboard.check(probe_taken[requester][PROBE_COMPLETION] > marks[PROBE_COMPLETION],
                       $sformatf(
                       "%s: still held on side %0d TX %0d cycles after CPLH returned, behind %0d posted writes",
                       what, requester, PROBE_LEAVE_LIMIT + PROBE_SETTLE, passed_writes));
  if (probe_taken[requester][PROBE_COMPLETION] == marks[PROBE_COMPLETION])
    probe_stuck(requester, PROBE_COMPLETION, marks[PROBE_COMPLETION], returned, what);
  probe_wait_answer(requester, held, PROBE_ANSWER_LIMIT, what, "CPLH returned", returned);
  wait_idle(PROBE_ANSWER_LIMIT);
endtask

task automatic test_probe_pnum_wrap_cpl();
  setup_windows(0);
  probe_watch();
  probe_wrap_completion_case(SIDE_H);
  probe_restart();
  probe_wrap_completion_case(SIDE_E);
endtask

// Engine fill writes leave E TX while a host read and a descriptor fetch wait for NPH credits.
// Either wait can be left out, and with both left out the hold alone must not slow the engine.
task automatic test_probe_engine_held_read();
  int fill_goal;
  int fill_mark;
  int status_mark;
  int read_mark;
  int waited = 0;
  int fill_seen;
  int status_seen;
  longint hold_start;
  longint returned;
  bit [15:0] held_from;
  gva_tb_tlp host_read;

  copy_setup(5);
  probe_watch();

  // Two fill writes per record, and fill data that comes back after the hold is in place
  set_sizes(SIDE_E, SIZE_128, SIZE_512);
  env.cfg[SIDE_H].completion_delay_min = PROBE_HOST_DELAY;
  env.cfg[SIDE_H].completion_delay_max = PROBE_HOST_DELAY;

  // Fetch two fill descriptors of 16 records each before the hold
  progress("two fill descriptors of 16 records fetched before the hold");
  copy_fill(COPY_FILL_CONTEXT, 0, 16);
  copy_fill(COPY_FILL_CONTEXT + 1, 0, 16);
  fill_goal = 2 * 16 * (256 / env.cfg[SIDE_E].mps_bytes());
  copy_produce();
  while (env.model.copy.next_fetch != copy_next && waited < PROBE_FETCH_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  env.scoreboard.check(env.model.copy.next_fetch == copy_next, $sformatf(
                       "testbench: descriptors fetched up to %0d of %0d in %0d cycles",
                       env.model.copy.next_fetch, copy_next, PROBE_FETCH_LIMIT));

  // Withhold NPH of E, then queue a host read and a fetch behind it
  fill_mark = probe_fill_writes;
  status_mark = probe_status_writes;
  progress($sformatf("NPH of side E TX withheld after %0d fill writes", fill_mark));
  probe_hold(SIDE_E, CREDIT_NPH, 1);
  hold_start = cycle;
  read_mark = probe_taken[SIDE_E][PROBE_READ];
  if (!$test$plusargs("probe_no_host_read")) begin
    progress("host read of enclave memory queued behind the hold");
    host_read = new_request(SIDE_H, FMT_TYPE_MRD32, 1, window_address(1, PROBE_READ_OFFSET), 16,
                            4'hF, 4'hF);
    send(SIDE_H, host_read);
  end
  held_from = copy_next;
  if (!$test$plusargs("probe_no_fetch")) begin
    progress("two more fill descriptors produced, so a fetch waits behind the hold");
    copy_fill(COPY_FILL_CONTEXT + 2, 0, 4);
    copy_fill(COPY_FILL_CONTEXT + 3, 0, 4);
    copy_produce();
  end

  // Hold for a long time and follow the engine's writes
  for (int step = 0; step < PROBE_ENGINE_HOLD / 2000; step++) begin
    wait_cycles(2000);
    progress($sformatf("held %0d cycles: %0d fill writes and %0d status writes left E TX, %0d reads",
                       cycle - hold_start, probe_fill_writes - fill_mark,
                       probe_status_writes - status_mark,
                       probe_taken[SIDE_E][PROBE_READ] - read_mark));
  end
  // Host writes toward the enclave during the hold
  begin
    int host_mark = probe_host_writes;
    int host_waited;
    progress($sformatf("%0d host posted writes toward the enclave during the hold", PROBE_HOST_WRITES));
    probe_write_burst(SIDE_H, PROBE_HOST_WRITES);
    host_waited = 0;
    while (probe_host_writes - host_mark < PROBE_HOST_WRITES && host_waited < PROBE_ANSWER_LIMIT) begin
      @(posedge clk);
      host_waited++;
    end
    progress($sformatf("%0d of %0d host writes left E TX during the hold", probe_host_writes - host_mark,
                       PROBE_HOST_WRITES));
    env.scoreboard.check(probe_host_writes - host_mark == PROBE_HOST_WRITES, $sformatf(
                         "%0d of %0d host posted writes left E TX in %0d cycles with NPH of E TX withheld",
                         probe_host_writes - host_mark, PROBE_HOST_WRITES, PROBE_ANSWER_LIMIT));
  end
  fill_seen = probe_fill_writes - fill_mark;
  status_seen = probe_status_writes - status_mark;
  progress($sformatf("engine writes during the hold: %0d fill writes of %0d, %0d status writes, last in cycle %0d",
                     fill_seen, fill_goal, status_seen, probe_engine_last_cycle));
  env.scoreboard.check(fill_seen >= PROBE_ENGINE_GOAL, $sformatf(
                       "only %0d fill writes left E TX in %0d cycles with NPH of E TX withheld, at least %0d expected",
                       fill_seen, PROBE_ENGINE_HOLD, PROBE_ENGINE_GOAL));
  env.scoreboard.check(fill_seen == fill_goal && status_seen == 2, $sformatf(
                       "%0d of %0d fill writes and %0d of 2 status writes of the fetched descriptors left E TX with NPH of E TX withheld",
                       fill_seen, fill_goal, status_seen));
  env.scoreboard.check(probe_taken[SIDE_E][PROBE_READ] == read_mark,
                       "testbench: a read left E TX while its NPH credits were withheld");

  // Return the credit: the host read, the fetch and the later descriptors complete
  progress("NPH of side E TX returned");
  probe_hold(SIDE_E, CREDIT_NPH, 0);
  returned = cycle - PROBE_SETTLE;
  if (host_read != null)
    probe_wait_answer(SIDE_H, host_read, PROBE_ANSWER_LIMIT, "host read held at E TX",
                      "NPH returned", returned);
  waited = 0;
  while (env.model.copy.next_fetch != copy_next && waited < PROBE_ANSWER_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (held_from != copy_next)
    progress($sformatf("descriptors %0d and %0d fetched %0d cycles after NPH returned", held_from,
                       held_from + 1, waited + PROBE_SETTLE));
  env.scoreboard.check(env.model.copy.next_fetch == copy_next, $sformatf(
                       "descriptor fetch held at E TX not sent %0d cycles after NPH returned",
                       PROBE_ANSWER_LIMIT));
  copy_wait_retired("after the hold");
  env.cfg[SIDE_H].completion_delay_min = 4;
  env.cfg[SIDE_H].completion_delay_max = 30;
  copy_finish();
endtask

function automatic bit is_probe_test(string name);
  return name inside {"probe_engine_held_read", "probe_pnum_wrap_read", "probe_pnum_wrap_cpl"};
endfunction

task automatic run_probe_test(string name);
  case (name)
    "probe_engine_held_read": test_probe_engine_held_read();
    "probe_pnum_wrap_read": test_probe_pnum_wrap_read();
    "probe_pnum_wrap_cpl": test_probe_pnum_wrap_cpl();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
