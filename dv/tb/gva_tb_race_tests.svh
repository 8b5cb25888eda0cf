// Record index, read-end and grace-end tests

// Two plain segments of side H that become sealed segments of one context, two segments apart,
// so that records with one number in both differ by 256 in their index
localparam int PAIR_CONTEXT = 9;
localparam int PAIR_SEGMENT_LOW = 22;
localparam int PAIR_SEGMENT_HIGH = 24;

// Cycles after its last piece on H RX by which a record pair must have left E TX. A pair that
// waits for the hold timeout misses it by far.
localparam int PAIR_RELEASE_LIMIT = 3000;

// A read's Completer Abort leaves no later than the set completion timeout plus CPL_TIMEOUT_LATE_US
// microseconds plus CPL_TIMEOUT_LATE_CYCLES cycles after its sub-request left
localparam int CPL_TIMEOUT_LATE_US = 2;
localparam int CPL_TIMEOUT_LATE_CYCLES = 48;

// Completion timeout of the read-end test: 8 cycles per microsecond and 50 us
localparam int RACE_TIME_BASE = 8;
localparam int RACE_TIMEOUT_US = 50;
localparam int RACE_TIMEOUT_CYCLES = RACE_TIME_BASE * RACE_TIMEOUT_US;
localparam int RACE_TIMEOUT_LATEST = RACE_TIMEOUT_CYCLES + CPL_TIMEOUT_LATE_US * RACE_TIME_BASE +
    CPL_TIMEOUT_LATE_CYCLES;

// Cycles between a tag's timer and what the ports show of it: the sub-request leaves H TX after its
// issue, and the Completer Abort leaves E TX after the timeout
localparam int RACE_PORT_CYCLES = 16;

// Offsets of the ending event from the new read's issue
localparam int RACE_OFFSETS = 40;
localparam int RACE_OFFSET_FIRST = -20;

// Rounds allowed to see a timeout at every offset
localparam int RACE_TIMEOUT_ROUNDS = 1000;

// Grace ends no earlier than SEAL_GRACE microseconds after the rollover and no later than
// GRACE_LATE_US microseconds plus GRACE_LATE_CYCLES cycles after that
localparam int GRACE_LATE_US = 1;
localparam int GRACE_LATE_CYCLES = 17;

// Time base of the grace test, and the grace periods it runs
localparam int GRACE_TIME_BASE = 64;
localparam int GRACE_CONTEXT = 6;

// Grace periods whose end is measured and printed
localparam int GRACE_PROBE_US[4] = '{12, 40, 40, 100};

// Cycles after the model takes a register write by which the bridge applies it
localparam int GRACE_WRITE_CYCLES = 16;

// Rollover offsets around the end of the previous grace period
localparam int GRACE_ROLLOVER_OFFSETS = 20;
localparam int GRACE_ROLLOVER_FIRST = -10;

// Zeroize offsets around the end of grace
localparam int GRACE_ZEROIZE_OFFSETS = 20;
localparam int GRACE_ZEROIZE_FIRST = -10;

// Record pairs of one context

function automatic gva_tb_host_record pair_record(int segment, int number, bit forged);
  gva_tb_host_record record = in_new_record(PAIR_CONTEXT, number);
  record.segment = segment;
  in_seal(record);
  if (forged) begin
    record.tag ^= 128'h1 << $urandom_range(127);
    gcm_metadata(record.counter, record.epoch, record.tag, record.metadata);
  end
  return record;
endfunction

// Send the data pieces of every record granule by granule, the records interleaved, then the
// metadata of each in the given order
task automatic pair_send(gva_tb_host_record records[$], int meta_order[$], bit reverse_granules);
  gva_tb_tlp last;
  for (int step = 0; step < 4; step++) begin
    int granule = reverse_granules ? 3 - step : step;
    foreach (records[r]) send(SIDE_H, in_data_piece(records[r], granule, 1));
  end
  foreach (meta_order[m]) begin
    last = in_meta_one(records[meta_order[m]]);
    send(SIDE_H, last);
  end
  wait_taken(last);
endtask

// Every release of the group has left E TX within the limit
task automatic pair_wait_released(string what);
  int waited = 0;
  while (env.scoreboard.posted[SIDE_E].size() > 0 && waited < PAIR_RELEASE_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  env.scoreboard.check(env.scoreboard.posted[SIDE_E].size() == 0, $sformatf(
                       "%s: %0d releases still due %0d cycles after the last piece",
                       what,
                       env.scoreboard.posted[SIDE_E].size(),
                       PAIR_RELEASE_LIMIT
                       ));
endtask

task automatic pair_read_counts();
  reg_read(SIDE_E, peer_counter_reg(EVENT_TAG_FAIL));
  reg_read(SIDE_E, peer_counter_reg(EVENT_HOLD_TIMEOUT));
  reg_read(SIDE_E, peer_counter_reg(EVENT_SEALED_DROP));
  reg_read(SIDE_E, peer_counter_reg(EVENT_HOLD_FULL_DROP));
  reg_read(SIDE_E, peer_counter_reg(EVENT_REPLAY));
  reg_read(SIDE_E, HOLD_STATUS);
  reg_read(SIDE_E, ctx_seal_reg(PAIR_CONTEXT, CTX_TAG_FAIL_COUNT));
  reg_read(SIDE_E, ctx_seal_reg(PAIR_CONTEXT, CTX_QUARANTINE_FAILS));
  reg_read(SIDE_E, ctx_seal_reg(PAIR_CONTEXT, CTX_DROP_COUNT));
  reg_read(SIDE_E, ctx_seal_reg(PAIR_CONTEXT, CTX_REPLAY_COUNT));
  reg_read(SIDE_E, ctx_seal_reg(PAIR_CONTEXT, CTX_REPLAY_MARK_LO), 2);
  wait_idle(40000);
endtask

// Two open records of one context whose indexes differ by 16, 64 or 256, pieces interleaved and
// both metadata pieces last; then the same with one of them forged
task automatic test_sealed_in_index_pairs();
  int distances[3] = '{16, 64, 256};
  int failed_before;
  int released_before;
  watchdog_limit = 3000000;
  gcm_self_check();
  in_model_self_check();
  in_setup();
  reg_write(SIDE_E, QUARANTINE_THRESHOLD, 32'd0);

  progress($sformatf(
           "segments %0d and %0d of side H sealed for context %0d",
           PAIR_SEGMENT_LOW,
           PAIR_SEGMENT_HIGH,
           PAIR_CONTEXT
           ));
  for (int n = PAIR_SEGMENT_LOW; n <= PAIR_SEGMENT_HIGH; n += 2)
    set_segment(SIDE_H, n, 12'h00F | 12'(PAIR_CONTEXT) << 8, segment_base(SIDE_H, n), 0);
  read_back();
  wait_idle();

  foreach (distances[d]) begin
    for (int variant = 0; variant < 6; variant++) begin
      gva_tb_host_record records[$];
      int meta_order[$];
      int forged = variant / 2 - 1;
      int number;
      int segment_second;
      int number_second;
      string what;

      // Record indexes a and a + distance
      if (distances[d] == 256) begin
        number = $urandom_range(IN_RECORDS_PER_SEGMENT - 1);
        segment_second = PAIR_SEGMENT_HIGH;
        number_second = number;
      end else begin
        number = $urandom_range(IN_RECORDS_PER_SEGMENT - 1 - distances[d]);
        segment_second = PAIR_SEGMENT_LOW;
        number_second = number + distances[d];
      end
      records.push_back(pair_record(PAIR_SEGMENT_LOW, number, forged == 0));
      records.push_back(pair_record(segment_second, number_second, forged == 1));
      meta_order = (variant % 2 == 0) ? '{0, 1} : '{1, 0};
      what = $sformatf(
          "indexes %0d and %0d, metadata %s first, %s",
          records[0].index(),
          records[1].index(),
          (variant % 2 == 0) ? "lower" : "higher",
          (forged < 0) ? "both authentic" : (forged == 0) ? "lower forged" : "higher forged"
      );
      progress(what);
      failed_before   = env.model.inbound.records_failed;
      released_before = env.model.inbound.records_released;
      pair_send(records, meta_order, (variant + d) % 2 == 1);
      pair_wait_released(what);
      env.scoreboard.check(
          env.model.inbound.records_failed - failed_before == ((forged < 0) ? 0 : 1), $sformatf(
          "%s: the model failed %0d records", what, env.model.inbound.records_failed - failed_before
          ));
      env.scoreboard.check(
          env.model.inbound.records_released - released_before == ((forged < 0) ? 2 : 1), $sformatf(
          "%s: the model released %0d records",
          what,
          env.model.inbound.records_released - released_before
          ));
      pair_read_counts();
    end
  end

  progress("four open records at indexes a, a + 16, a + 64 and a + 256, one forged");
  for (int round = 0; round < 4; round++) begin
    gva_tb_host_record records[$];
    int meta_order[$] = '{3, 1, 0, 2};
    int number = $urandom_range(IN_RECORDS_PER_SEGMENT - 65);
    records.push_back(pair_record(PAIR_SEGMENT_LOW, number, round == 0));
    records.push_back(pair_record(PAIR_SEGMENT_LOW, number + 16, round == 1));
    records.push_back(pair_record(PAIR_SEGMENT_LOW, number + 64, round == 2));
    records.push_back(pair_record(PAIR_SEGMENT_HIGH, number, round == 3));
    meta_order.shuffle();
    pair_send(records, meta_order, round % 2 == 1);
    pair_wait_released($sformatf("four records from index %0d, round %0d", records[0].index(), round
                       ));
    pair_read_counts();
  end
  in_finish();
endtask

// Reads whose tag ends while a new read is issued

typedef enum int {
  RACE_COMPLETION,
  RACE_LINK_DOWN,
  RACE_TIMEOUT
} race_end_e;

// Host addresses behind direct window 0 of side E: the old reads in a range that the model lets
// end with a Completer Abort, and the new reads elsewhere
localparam bit [63:0] RACE_OLD_OFFSET = 64'hB_0000;
localparam bit [63:0] RACE_NEW_OFFSET = 64'h8_0000;
localparam bit [63:0] RACE_HOST_BASE = 64'h0000_0000_4000_0000;

// Cycles from handing a read to the controller model to its sub-request on H TX, measured once
int race_issue_latency;

// Per ending kind: old reads ended with a Completer Abort, new reads on the old read's index, and
// the ending offsets seen
int race_aborted;
int race_same_index;
int race_offset_seen[int];

// Cycles from the old read's issue to its Completer Abort in the latest round, or -1
int race_last_age;

// UNEXPECTED_CPL of both sides after the latest round
longint race_unexpected;

// Issue of the newest new read, watched while the test drives the ending event
longint new_request_issue;
bit [7:0] new_request_tag;

task automatic race_watch_new(gva_tb_tlp request);
  longint issued;
  bit [7:0] tag;
  race_wait_issue(request, issued, tag);
  new_request_issue = issued;
  new_request_tag   = tag;
endtask

function automatic gva_tb_read race_read_of(gva_tb_tlp request);
  for (int i = env.scoreboard.reads[SIDE_H].size() - 1; i >= 0; i--)
  if (env.scoreboard.reads[SIDE_H][i].request == request) return env.scoreboard.reads[SIDE_H][i];
  return null;
endfunction

function automatic int race_sub_of(gva_tb_read read);
  foreach (env.scoreboard.subs[SIDE_H][i])
  if (env.scoreboard.subs[SIDE_H][i].read == read) return i;
  return -1;
endfunction

// Send a 64-byte read from side E and return its request
task automatic race_send_read(bit [63:0] offset, output gva_tb_tlp request);
  request = new_request(SIDE_E, FMT_TYPE_MRD32, 1, window_address(1, offset), 16, 4'hF, 4'hF);
  send(SIDE_E, request);
endtask

// Wait for the sub-request of a read on H TX, and give its cycle (-1 if none) and tag
task automatic race_wait_issue(gva_tb_tlp request, output longint issued, output bit [7:0] tag);
  gva_tb_read read = null;
  int found = -1;
  int waited = 0;
  issued = -1;
  tag = 0;
  while (found < 0 && waited < 400) begin
    @(posedge clk);
    waited++;
    if (read == null) read = race_read_of(request);
    if (read != null) found = race_sub_of(read);
  end
  if (found < 0) return;
  issued = env.cycle;
  tag = env.scoreboard.subs[SIDE_H][found].tag;
endtask

// Wait for the final completion of a read, and give its cycle and whether it was an error
task automatic race_wait_final(gva_tb_tlp request, int limit, output longint finished,
                               output bit aborted);
  gva_tb_read read = race_read_of(request);
  int waited = 0;
  finished = -1;
  aborted  = 0;
  while (waited < limit) begin
    if (read == null) read = race_read_of(request);
    if (read != null && read.done) break;
    if (read == null && !env.scoreboard.completion_open(SIDE_E, request) && request.eop_cycle != 0)
      break;
    @(posedge clk);
    waited++;
  end
  if (waited >= limit) return;
  finished = env.cycle;
  aborted  = (read == null) || read.delivered < read.total_bytes;
endtask

// Latency from handing a read to the controller model to its sub-request on H TX
task automatic race_measure_issue();
  gva_tb_tlp request;
  longint start;
  longint issued;
  bit [7:0] tag;
  wait_idle();
  @(posedge clk);
  start = env.cycle;
  race_send_read(RACE_NEW_OFFSET, request);
  race_wait_issue(request, issued, tag);
  env.scoreboard.check(issued >= 0, "first read of the read-end test never left H TX");
  race_issue_latency = int'(issued - start);
  progress(
      $sformatf(
      "a read leaves H TX %0d cycles after it is handed to the controller model", race_issue_latency
      ));
  wait_idle();
endtask

// Final completion of the old (0) and the new (1) read of a round, watched from the moment the read
// is sent, so that a completion that comes while the test drives the other read is timed exactly
longint race_final_cycle[2];
bit race_final_abort[2];

task automatic race_watch_final(int which, gva_tb_tlp request, int limit);
  longint finished;
  bit aborted;
  race_wait_final(request, limit, finished, aborted);
  race_final_cycle[which] = finished;
  race_final_abort[which] = aborted;
endtask

// One old read ended by its completion, link down or timeout while a new read is issued. The
// planned ending event comes end_after cycles after the old read's issue and offset cycles after
// the new read's issue. A timeout is not driven, and its offset is measured.
task automatic race_round(race_end_e kind, int offset, int end_after);
  gva_tb_tlp old_request;
  gva_tb_tlp new_request;
  longint old_issued;
  longint new_issued;
  longint new_target;
  longint end_cycle;
  longint age;
  bit [7:0] old_tag;
  bit [7:0] new_tag;
  int waited;
  gva_tb_tlp old_completion;
  string what = $sformatf(
      "%s at offset %0d, %0d cycles after the old read", kind.name(), offset, end_after
  );

  // Every index has been idle for longer than the timeout
  wait_cycles(RACE_TIMEOUT_CYCLES * 5 / 4 + 64);

  // The old read, answered only when the test says so
  env.cfg[SIDE_H].hold_completions = 1;
  race_final_cycle = '{-2, -2};
  race_send_read(RACE_OLD_OFFSET + 64'(offset + 64) * 64, old_request);
  fork
    race_watch_final(0, old_request, RACE_TIMEOUT_CYCLES * 4);
  join_none
  race_wait_issue(old_request, old_issued, old_tag);
  env.cfg[SIDE_H].hold_completions = 0;
  if (old_issued < 0) begin
    env.scoreboard.check(0, $sformatf("%s: old read never left H TX", what));
    return;
  end

  // The new read leaves H TX at the target cycle
  end_cycle  = old_issued + end_after;
  new_target = end_cycle - offset;
  while (env.cycle < new_target - race_issue_latency) @(posedge clk);
  race_send_read(RACE_NEW_OFFSET + 64'(offset + 64) * 64, new_request);
  new_request_issue = -1;
  fork
    race_watch_new(new_request);
    race_watch_final(1, new_request, RACE_TIMEOUT_CYCLES * 4);
  join_none

  // The ending event, or for a timeout nothing at all
  if (kind != RACE_TIMEOUT) begin
    while (env.cycle < end_cycle) @(posedge clk);
    if (kind == RACE_COMPLETION) begin
      foreach (env.cfg[SIDE_H].held[i])
      if (env.cfg[SIDE_H].held[i].tag == old_tag) old_completion = env.cfg[SIDE_H].held[i];
      void'(env.release_held(SIDE_H, old_tag, 4096));
    end else begin
      env.cfg[SIDE_H].held.delete();
      env.set_link(SIDE_H, 0);
    end
  end

  // Both reads end with exactly one final completion each; a second one fails in the scoreboard
  waited = 0;
  while ((race_final_cycle[0] == -2 || race_final_cycle[1] == -2) &&
         waited < RACE_TIMEOUT_CYCLES * 5) begin
    @(posedge clk);
    waited++;
  end
  env.scoreboard.check(race_final_cycle[0] >= 0, $sformatf(
                       "%s: old read got no final completion", what));
  env.scoreboard.check(race_final_cycle[1] >= 0, $sformatf(
                       "%s: new read got no final completion", what));
  if (kind != RACE_LINK_DOWN)
    env.scoreboard.check(!race_final_abort[1], $sformatf("%s: new read ended with an error", what));
  new_issued = new_request_issue;
  new_tag = new_request_tag;
  if (new_issued >= 0 && new_tag[4:0] == old_tag[4:0]) race_same_index++;
  age = race_final_cycle[0] - old_issued;
  race_last_age = (race_final_cycle[0] >= 0 && race_final_abort[0]) ? int'(age) : -1;
  $display(
      "[%0t] %s: %s, old tag %02h out %0d, %s at %0d, after %0d, new tag %02h out %0d, %s, old completion in at %0d",
      $time, test_name, what, old_tag, old_issued, race_final_abort[0] ? "abort" : "data",
      race_final_cycle[0], age, new_tag, new_issued, race_final_abort[1] ? "abort" : "data",
      (old_completion != null) ? old_completion.eop_cycle : -1);

  // Time of the timeout, from the sub-request on H TX to the Completer Abort on E TX
  if (race_final_abort[0] && race_final_cycle[0] >= 0) begin
    race_aborted++;
    if (kind == RACE_TIMEOUT && new_issued >= 0)
      race_offset_seen[int'(race_final_cycle[0]-new_issued)] = 1;
    if (kind != RACE_LINK_DOWN || race_final_cycle[0] < end_cycle)
      env.scoreboard.check(age >= RACE_TIMEOUT_CYCLES - RACE_PORT_CYCLES, $sformatf(
                           "%s: old read aborted %0d cycles after its issue, timeout %0d",
                           what,
                           age,
                           RACE_TIMEOUT_CYCLES
                           ));
    if (kind == RACE_TIMEOUT)
      env.scoreboard.check(age <= RACE_TIMEOUT_LATEST + RACE_PORT_CYCLES, $sformatf(
                           "%s: old read timed out %0d cycles after its issue, at most %0d allowed",
                           what,
                           age,
                           RACE_TIMEOUT_LATEST + RACE_PORT_CYCLES
                           ));
  end else if (kind == RACE_TIMEOUT) begin
    env.scoreboard.check(0, $sformatf("%s: old read to a silent completer was not aborted", what));
  end

  // The old read's completion is either forwarded or dropped as unexpected, never both or neither
  if (kind == RACE_COMPLETION) begin
    longint unexpected_now;
    counter_sum(EVENT_UNEXPECTED_CPL, unexpected_now);
    env.scoreboard.check(unexpected_now - race_unexpected == (race_final_abort[0] ? 1 : 0),
                         $sformatf(
                         "%s: old read ended with %s and UNEXPECTED_CPL rose by %0d",
                         what,
                         race_final_abort[0] ? "a Completer Abort" : "its data",
                         unexpected_now - race_unexpected
                         ));
    race_unexpected = unexpected_now;
  end

  // Link back up after the flush
  if (kind == RACE_LINK_DOWN) begin
    wait_cycles(200);
    env.set_link(SIDE_H, 1);
    wait_cycles(60);
  end
  wait_cycles(100);
endtask

// Every one of the 32 tags toward the host can be taken again, and every read completes
task automatic race_tags_idle(string what);
  int waited = 0;

  // An index whose generation would wrap rests for a full timeout period, so wait that out before
  // the timeout is lengthened for the slow return of 32 held reads
  wait_idle();
  wait_cycles(RACE_TIMEOUT_CYCLES * 3);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd5000);
  read_back();
  wait_idle();
  set_sizes(SIDE_E, SIZE_256, SIZE_4096);
  env.cfg[SIDE_H].hold_completions = 1;
  for (int i = 0; i < 8; i++)
    access_bytes(SIDE_E, 0, 1, window_address(1, 64'h4_0000 + 64'(i * 4096)), 4096);
  while (env.scoreboard.subs[SIDE_H].size() < 32 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(200);
  env.scoreboard.check(env.scoreboard.subs[SIDE_H].size() == 32, $sformatf(
                       "after %s %0d reads outstanding toward side H, expected all 32 tags",
                       what,
                       env.scoreboard.subs[SIDE_H].size()
                       ));
  progress(
      $sformatf(
      "after %s: %0d tags toward side H in use at once", what, env.scoreboard.subs[SIDE_H].size()));
  env.cfg[SIDE_H].hold_completions = 0;
  while (env.cfg[SIDE_H].held.size() > 0) begin
    env.cfg[SIDE_H].completions.push_back(env.cfg[SIDE_H].held.pop_front());
    env.cfg[SIDE_H].completion_due.push_back(env.cycle);
  end
  wait_idle(80000);
  set_sizes(SIDE_E, SIZE_256, SIZE_512);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'(RACE_TIMEOUT_US));
  read_back();
  wait_idle();
endtask

// A read to a silent completer with nothing else going on times out within the bound
task automatic race_lone_timeouts();
  longint timeouts_before;
  longint timeouts_after;
  int aborted = 0;
  counter_sum(EVENT_CPL_TIMEOUT, timeouts_before);
  env.cfg[SIDE_H].error_silent = 1;
  for (int round = 0; round < 8; round++) begin
    gva_tb_tlp request;
    longint issued;
    longint finished;
    bit [7:0] tag;
    bit was_aborted;
    int limit = RACE_TIMEOUT_LATEST + RACE_PORT_CYCLES;
    wait_cycles(RACE_TIMEOUT_CYCLES * 5 / 4 + 64 + 37 * round);
    race_send_read(RACE_OLD_OFFSET + 64'(round) * 64, request);
    race_wait_issue(request, issued, tag);
    race_wait_final(request, RACE_TIMEOUT_CYCLES * 20, finished, was_aborted);
    progress($sformatf(
             "lone read with tag %02h to a silent completer ended after %0d cycles",
             tag,
             (finished < 0) ? -1 : finished - issued
             ));
    env.scoreboard.check(finished >= 0 && was_aborted, $sformatf(
                         "lone read with tag %02h got no Completer Abort in %0d cycles",
                         tag,
                         RACE_TIMEOUT_CYCLES * 20
                         ));
    if (finished < 0) continue;
    aborted++;
    env.scoreboard.check(
        finished - issued >= RACE_TIMEOUT_CYCLES - RACE_PORT_CYCLES && finished - issued <= limit,
        $sformatf(
        "lone read with tag %02h timed out %0d cycles after its issue, expected %0d to %0d",
        tag,
        finished - issued,
        RACE_TIMEOUT_CYCLES - RACE_PORT_CYCLES,
        limit
        ));
  end
  wait_idle();
  counter_sum(EVENT_CPL_TIMEOUT, timeouts_after);
  env.scoreboard.check(timeouts_after - timeouts_before == longint'(aborted), $sformatf(
                       "CPL_TIMEOUT of both sides rose by %0d for %0d lone reads aborted",
                       timeouts_after - timeouts_before,
                       aborted
                       ));
endtask

task automatic test_read_end_race();
  race_end_e kinds[3] = '{RACE_TIMEOUT, RACE_COMPLETION, RACE_LINK_DOWN};
  watchdog_limit = 2000000;
  setup_windows();
  set_noise(0, 100, 100);
  set_sizes(SIDE_E, SIZE_256, SIZE_512);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  env.cfg[SIDE_H].completion_delay_min = 4;
  env.cfg[SIDE_H].completion_delay_max = 4;
  reg_write(SIDE_E, REG_TIME_BASE, 32'(RACE_TIME_BASE));
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'(RACE_TIMEOUT_US));
  read_back();
  race_measure_issue();

  // Old reads may end with a Completer Abort, and a silent completer never answers them
  env.cfg[SIDE_H].error_base  = RACE_HOST_BASE + RACE_OLD_OFFSET;
  env.cfg[SIDE_H].error_limit = RACE_HOST_BASE + RACE_OLD_OFFSET + 64'h1_0000;
  env.model.expect_timeouts   = 1;

  race_lone_timeouts();
  foreach (kinds[k]) begin
    longint timeouts_before;
    longint timeouts_after;
    longint unexpected_before;
    longint unexpected_after;
    string  offsets = "";
    counter_sum(EVENT_CPL_TIMEOUT, timeouts_before);
    counter_sum(EVENT_UNEXPECTED_CPL, unexpected_before);
    race_unexpected = unexpected_before;
    env.cfg[SIDE_H].error_silent = kinds[k] != RACE_COMPLETION;

    // A controller delivers nothing once its link is down, so no completion may be on its way
    // when the host link drops
    env.cfg[SIDE_H].completion_delay_min = (kinds[k] == RACE_LINK_DOWN) ? 300 : 4;
    env.cfg[SIDE_H].completion_delay_max = env.cfg[SIDE_H].completion_delay_min;
    race_aborted = 0;
    race_same_index = 0;
    race_offset_seen.delete();
    progress($sformatf("old reads ended by %s", kinds[k].name()));

    // A timeout cannot be placed, and its age moves with the timer's phase, so the new read is
    // aimed at the first offset not yet seen from a spread of likely ages until every offset has
    // been seen
    if (kinds[k] == RACE_TIMEOUT) begin
      int rounds = 0;
      int missing = RACE_OFFSETS;
      while (missing > 0 && rounds < RACE_TIMEOUT_ROUNDS) begin
        int offset = RACE_OFFSET_FIRST;
        while (race_offset_seen.exists(offset)) offset++;
        race_round(
            kinds[k], offset,
            RACE_TIMEOUT_CYCLES + 4 + rounds % (RACE_TIMEOUT_LATEST - RACE_TIMEOUT_CYCLES - 3));
        rounds++;
        missing = 0;
        for (int i = 0; i < RACE_OFFSETS; i++)
        if (!race_offset_seen.exists(RACE_OFFSET_FIRST + i)) missing++;
      end
      env.scoreboard.check(missing == 0, $sformatf(
                           "testbench: %0d of %0d offsets of a timeout from a new read's issue not reached in %0d rounds",
                           missing,
                           RACE_OFFSETS,
                           rounds
                           ));
      progress($sformatf("every timeout offset reached in %0d rounds", rounds));
    end
    for (int pass = 0; pass < 2 && kinds[k] != RACE_TIMEOUT; pass++) begin
      for (int i = 0; i < RACE_OFFSETS; i++) begin
        // The ending event moves across the earliest timeout a cycle at a time, with the new read
        // fixed in the first pass and moving against it in the second
        int offset = (pass == 0) ? RACE_OFFSET_FIRST + i : RACE_OFFSET_FIRST + RACE_OFFSETS - 1 - i;
        int end_after = RACE_TIMEOUT_CYCLES - 10 + i;

        // The bridge may time out an old read whose completion is on its way, and then drops the
        // completion as unexpected
        if (kinds[k] == RACE_COMPLETION) env.model.counter_slack[SIDE_H][EVENT_UNEXPECTED_CPL]++;
        race_round(kinds[k], offset, end_after);
      end
    end
    wait_idle(40000);
    counter_sum(EVENT_CPL_TIMEOUT, timeouts_after);
    counter_sum(EVENT_UNEXPECTED_CPL, unexpected_after);
    if (kinds[k] != RACE_LINK_DOWN)
      env.scoreboard.check(timeouts_after - timeouts_before == longint'(race_aborted), $sformatf(
                           "%s: CPL_TIMEOUT of both sides rose by %0d for %0d reads aborted",
                           kinds[k].name(),
                           timeouts_after - timeouts_before,
                           race_aborted
                           ));
    if (kinds[k] == RACE_COMPLETION)
      env.scoreboard.check(unexpected_after - unexpected_before == longint'(race_aborted),
                           $sformatf(
                           "%s: UNEXPECTED_CPL rose by %0d for %0d late completions",
                           kinds[k].name(),
                           unexpected_after - unexpected_before,
                           race_aborted
                           ));
    foreach (race_offset_seen[o]) offsets = {offsets, $sformatf(" %0d", o)};
    progress($sformatf(
             "%s: %0d old reads aborted, %0d new reads on the old read's index",
             kinds[k].name(),
             race_aborted,
             race_same_index
             ));
    if (kinds[k] == RACE_TIMEOUT)
      progress($sformatf("timeouts seen at offsets from the new read's issue:%s", offsets));
    race_tags_idle($sformatf("reads ended by %s", kinds[k].name()));
  end
  env.cfg[SIDE_H].error_silent = 0;
  env.cfg[SIDE_H].error_base = '1;
  env.cfg[SIDE_H].error_limit = '0;
  env.model.expect_timeouts = 0;
endtask

// End of grace

// Grace length of the current SEAL_GRACE in cycles, and the latest end that the specification
// allows, both counted from the rollover as the model took it
longint grace_length;
longint grace_latest;

function automatic longint grace_age();
  return env.cycle - env.model.seal.ctx[GRACE_CONTEXT].grace_start;
endfunction

// Record of the current or the previous epoch of the grace context
function automatic gva_tb_host_record grace_record(bit previous);
  gva_tb_host_record record = in_new_record(GRACE_CONTEXT);
  if (previous) begin
    record.epoch = host_epoch[GRACE_CONTEXT] - 1;
    record.key   = host_key[GRACE_CONTEXT][1-host_slot[GRACE_CONTEXT]];
    in_seal(record);
  end
  return record;
endfunction

// Close a record whose data is already in by sending its metadata, timed so that it closes at the
// given age of grace
task automatic grace_close_at(gva_tb_host_record record, longint age);
  gva_tb_tlp metadata = in_meta_one(record);
  while (grace_age() < age - 4) @(posedge clk);
  send(SIDE_H, metadata);
  wait_taken(metadata);
  progress($sformatf(
           "record of epoch %0d closed %0d cycles into grace of %0d cycles",
           record.epoch,
           metadata.eop_cycle - env.model.seal.ctx[GRACE_CONTEXT].grace_start,
           grace_length
           ));
endtask

// Read CTX_KEY_STATUS and compare the bits that the test knows with the value returned
task automatic grace_status_check(bit [31:0] expected, bit [31:0] care, string what);
  env.scoreboard.keep_register_values = 1;
  env.scoreboard.register_values[SIDE_E].delete();
  env.scoreboard.register_requests[SIDE_E].delete();
  reg_read(SIDE_E, ctx_key_reg(GRACE_CONTEXT, CTX_KEY_STATUS));
  wait_idle();
  env.scoreboard.keep_register_values = 0;
  if (env.scoreboard.register_values[SIDE_E].size() != 1) begin
    env.scoreboard.check(0, $sformatf("%s: CTX_KEY_STATUS read returned no value", what));
    return;
  end
  env.scoreboard.check((env.scoreboard.register_values[SIDE_E][0] & care) == (expected & care),
                       $sformatf(
                       "%s: CTX_KEY_STATUS reads %08h, expected %08h under mask %08h",
                       what,
                       env.scoreboard.register_values[SIDE_E][0],
                       expected,
                       care
                       ));
endtask

// Read the grace bit of CTX_KEY_STATUS, and give the cycles in which the read was taken on RX and
// its completion left TX
task automatic grace_bit_read(output bit running, output longint taken, output longint answered);
  gva_tb_tlp request = new_request(
      SIDE_E,
      FMT_TYPE_MRD32,
      0,
      BAR0_BASE[SIDE_E] | 64'(ctx_key_reg(
          GRACE_CONTEXT, CTX_KEY_STATUS
      )),
      1,
      4'hF,
      4'h0
  );
  int waited = 0;
  env.scoreboard.keep_register_values = 1;
  env.scoreboard.register_values[SIDE_E].delete();
  env.scoreboard.register_requests[SIDE_E].delete();
  send(SIDE_E, request);
  while (env.scoreboard.register_values[SIDE_E].size() == 0 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  env.scoreboard.keep_register_values = 0;
  running = 0;
  taken = request.eop_cycle;
  answered = -1;
  env.scoreboard.check(env.scoreboard.register_values[SIDE_E].size() > 0,
                       "CTX_KEY_STATUS read of the grace context not answered");
  if (env.scoreboard.register_values[SIDE_E].size() == 0) return;
  running  = env.scoreboard.register_values[SIDE_E][0][4];
  answered = env.cycle;
endtask

// Judge one read of the grace bit. A read answered before grace can have ended must find it
// running, and a read taken after its latest end must find it ended. Returns 1 when judged.
function automatic bit grace_bit_judge(bit running, longint taken, longint answered, string what);
  longint start = env.model.seal.ctx[GRACE_CONTEXT].grace_start;
  if (answered >= 0 && answered < start + grace_length) begin
    env.scoreboard.check(running, $sformatf(
                         "%s: grace bit read 0 by a read answered %0d cycles into grace of %0d",
                         what,
                         answered - start,
                         grace_length
                         ));
    return 1;
  end
  if (answered >= 0 && taken > start + grace_latest + GRACE_WRITE_CYCLES) begin
    env.scoreboard.check(!running, $sformatf(
                         "%s: grace bit read 1 by a read taken %0d cycles after a rollover with grace of %0d, latest end %0d",
                         what,
                         taken - start,
                         grace_length,
                         grace_latest + GRACE_WRITE_CYCLES
                         ));
    return 1;
  end
  return 0;
endfunction

// A read of the grace bit shortly before the earliest end must find grace running
task automatic grace_running_check(string what);
  bit running;
  longint taken;
  longint answered;
  while (grace_age() < grace_length - 200) @(posedge clk);
  grace_bit_read(running, taken, answered);
  env.scoreboard.check(grace_bit_judge(running, taken, answered, what), $sformatf(
                       "testbench: %s: grace bit read answered too late to judge", what));
endtask

// Load both slots of the grace context, the active one last, and roll over
task automatic grace_rollover(int grace_us);
  int active = host_slot[GRACE_CONTEXT];
  if (env.model.seal.ctx[GRACE_CONTEXT].slot_valid[1-active] == 0)
    in_key_write(GRACE_CONTEXT, 1 - active, host_random_key());
  if (env.model.seal.ctx[GRACE_CONTEXT].slot_valid[active] == 0)
    in_key_write(GRACE_CONTEXT, active, host_random_key());
  reg_write(SIDE_E, SEAL_GRACE, 32'(grace_us));
  read_back();
  grace_length = longint'(grace_us) * GRACE_TIME_BASE;
  grace_latest = grace_length + longint'(GRACE_LATE_US) * GRACE_TIME_BASE + GRACE_LATE_CYCLES;
  reg_write(SIDE_E, ctx_key_reg(GRACE_CONTEXT, CTX_CONTROL), 32'h1);
  read_back();
  host_epoch[GRACE_CONTEXT]++;
  host_slot[GRACE_CONTEXT] = 1 - active;
  env.scoreboard.check(env.model.seal.ctx[GRACE_CONTEXT].grace_on, $sformatf(
                       "rollover of context %0d not taken by the model", GRACE_CONTEXT));
endtask

// Records of the previous epoch closed just before and just after grace ends
task automatic grace_edge_round(int grace_us);
  gva_tb_host_record early;
  gva_tb_host_record past;
  gva_tb_host_record current;
  int failed_before = env.model.inbound.records_failed;
  int released_before = env.model.inbound.records_released;
  progress($sformatf("rollover with a grace period of %0d us", grace_us));
  grace_rollover(grace_us);
  early = grace_record(1);
  past = grace_record(1);
  current = grace_record(0);
  send(SIDE_H, in_data_piece(early, 0, 4));
  send(SIDE_H, in_data_piece(past, 0, 4));
  wait_idle();
  grace_status_check(32'h10, 32'h10, $sformatf("grace of %0d us running", grace_us));

  // Verified before grace ends, so accepted
  grace_close_at(early, grace_length - IN_VERIFY_LATENCY - 40);
  wait_cycles(IN_VERIFY_LATENCY);
  env.scoreboard.check(
      env.model.inbound.records_released == released_before + 1, $sformatf(
      "record of the previous epoch closed before the end of %0d us not released", grace_us));

  // Closed after the latest end of grace, so a tag failure
  grace_close_at(past, grace_latest + 80);
  grace_status_check(32'h00, 32'h10, $sformatf("grace of %0d us ended", grace_us));
  env.scoreboard.check(
      env.model.inbound.records_failed == failed_before + 1, $sformatf(
      "record of the previous epoch closed after the end of %0d us not failed", grace_us));
  in_send_full(current);
  wait_idle(40000);
  grace_read_counts();
endtask

task automatic grace_read_counts();
  reg_read(SIDE_E, peer_counter_reg(EVENT_TAG_FAIL));
  reg_read(SIDE_E, peer_counter_reg(EVENT_ZEROIZE_DISCARD));
  reg_read(SIDE_E, HOLD_STATUS);
  reg_read(SIDE_E, KEY_REFUSAL);
  reg_read(SIDE_E, SEAL_EVENT);
  reg_read(SIDE_E, ctx_key_reg(GRACE_CONTEXT, CTX_KEY_STATUS));
  reg_read(SIDE_E, ctx_key_reg(GRACE_CONTEXT, CTX_EPOCH));
  reg_read(SIDE_E, ctx_seal_reg(GRACE_CONTEXT, CTX_TAG_FAIL_COUNT));
  reg_read(SIDE_E, ctx_seal_reg(GRACE_CONTEXT, CTX_DROP_COUNT));
  wait_idle(40000);
endtask

// A zeroize at an offset from the nominal end of grace: grace ends, both slots are cleared, an
// open record is dropped, and a key write to the previous slot is taken
task automatic grace_zeroize_round(int grace_us, int offset, ref int spread_low,
                                   ref int spread_high);
  gva_tb_host_record early;
  gva_tb_host_record open_record;
  gva_tb_host_record late;
  longint target;
  longint taken;
  int failed_before;
  progress($sformatf("zeroize planned %0d cycles from the end of grace", offset));
  grace_rollover(grace_us);
  early = grace_record(1);
  open_record = grace_record(1);
  send(SIDE_H, in_data_piece(early, 0, 4));
  send(SIDE_H, in_data_piece(open_record, 0, 3));
  wait_idle();

  // A full grace period after a rollover that follows a zeroize near the end of grace
  grace_close_at(early, grace_length - IN_VERIFY_LATENCY - 40);
  grace_running_check($sformatf("rollover before a zeroize planned at %0d", offset));
  wait_idle();

  // Zeroize with the transfer at the offset; ready follows valid within a few cycles when idle
  target = env.model.seal.ctx[GRACE_CONTEXT].grace_start + grace_length + longint'(offset);
  while (env.cycle < target - 2) @(posedge clk);
  key_zeroize(GRACE_CONTEXT);
  taken = env.model.seal.zeroize_cycle[GRACE_CONTEXT] - env.model.seal.ctx[GRACE_CONTEXT].grace_start -
      grace_length;
  if (taken < spread_low) spread_low = int'(taken);
  if (taken > spread_high) spread_high = int'(taken);
  env.model.inbound.zeroize(GRACE_CONTEXT);
  wait_key_ready();
  wait_cycles(ZEROIZE_CYCLES);

  // Grace, both slots and any pending rollover are gone
  grace_status_check(32'h00, 32'h1B, $sformatf("zeroize %0d cycles from the end of grace", taken));

  // A record of the previous epoch now fails for want of a key
  failed_before = env.model.inbound.records_failed;
  late = grace_record(1);
  in_send_full(late);
  wait_idle(40000);
  env.scoreboard.check(env.model.inbound.records_failed == failed_before + 1, $sformatf(
                       "record of the previous epoch after a zeroize %0d cycles from the end of grace not failed",
                       taken
                       ));

  // The previous slot takes a key at once, since grace has ended, and then the active one
  in_key_write(GRACE_CONTEXT, 1 - host_slot[GRACE_CONTEXT], host_random_key());
  in_key_write(GRACE_CONTEXT, host_slot[GRACE_CONTEXT], host_random_key());
  grace_status_check(32'h03, 32'h1B, $sformatf(
                     "both slots loaded after a zeroize %0d cycles from the end of grace", taken));
  in_send_full(grace_record(0));
  wait_idle(40000);
  grace_read_counts();
endtask

// A second rollover at an offset from the end of the first grace period starts a full grace
// period of its own
task automatic grace_rollover_round(int grace_us, int offset, ref int spread_low,
                                    ref int spread_high);
  gva_tb_host_record early;
  gva_tb_host_record stale;
  longint first_start;
  longint target;
  longint taken;
  int failed_before;
  progress($sformatf("second rollover planned %0d cycles from the end of grace", offset));
  grace_rollover(grace_us);
  first_start = env.model.seal.ctx[GRACE_CONTEXT].grace_start;

  // Records of the epoch that the second rollover makes previous, and of the one before it
  early = grace_record(0);
  stale = grace_record(1);
  send(SIDE_H, in_data_piece(early, 0, 4));
  send(SIDE_H, in_data_piece(stale, 0, 4));
  wait_idle();

  // Second rollover with the register write taken at the offset from the end of grace
  target = first_start + grace_length + longint'(offset);
  while (env.cycle < target - 3) @(posedge clk);
  reg_write(SIDE_E, ctx_key_reg(GRACE_CONTEXT, CTX_CONTROL), 32'h1);
  read_back();
  host_epoch[GRACE_CONTEXT]++;
  host_slot[GRACE_CONTEXT] = 1 - host_slot[GRACE_CONTEXT];
  taken = env.model.seal.ctx[GRACE_CONTEXT].grace_start - first_start - grace_length;
  if (taken < spread_low) spread_low = int'(taken);
  if (taken > spread_high) spread_high = int'(taken);

  // The new grace runs its full length, and the epoch two back fails at once
  failed_before = env.model.inbound.records_failed;
  send(SIDE_H, in_meta_one(stale));
  wait_idle();
  env.scoreboard.check(env.model.inbound.records_failed == failed_before + 1, $sformatf(
                       "record two epochs back after a second rollover %0d cycles from the end of grace not failed",
                       taken
                       ));
  grace_close_at(early, grace_length - IN_VERIFY_LATENCY - 40);
  grace_running_check($sformatf("second rollover %0d cycles from the end of grace", taken));
  wait_idle();
  in_send_full(grace_record(0));
  wait_idle(40000);
  grace_read_counts();
endtask

// Poll the grace bit after a rollover, judge every read and print when it clears
task automatic grace_end_probe(int grace_us);
  longint cleared = -1;
  int failed_before;
  grace_rollover(grace_us);
  failed_before = env.scoreboard.failed;
  while (grace_age() < grace_length - 64) @(posedge clk);
  while (cleared < 0 && grace_age() < 2 * grace_length + 64 * GRACE_TIME_BASE) begin
    bit running;
    longint taken;
    longint answered;
    grace_bit_read(running, taken, answered);

    // Judge the reads up to the first one that fails, and only measure after it
    if (env.scoreboard.failed == failed_before)
      void'(grace_bit_judge(running, taken, answered, $sformatf("grace of %0d us", grace_us)));
    if (answered >= 0 && !running) cleared = taken - env.model.seal.ctx[GRACE_CONTEXT].grace_start;
  end
  wait_idle();
  $display(
      "sealed_grace_edge: grace of %0d us (%0d cycles) read as ended from %0d cycles after the rollover",
      grace_us, grace_length, cleared);
endtask

task automatic test_sealed_grace_edge();
  int spread_low = 1000000;
  int spread_high = -1000000;
  watchdog_limit = 3000000;
  gcm_self_check();
  in_model_self_check();
  in_setup();
  reg_write(SIDE_E, REG_TIME_BASE, 32'(GRACE_TIME_BASE));
  reg_write(SIDE_E, HOLD_TIMEOUT, 32'd60000);
  reg_write(SIDE_E, QUARANTINE_THRESHOLD, 32'd0);
  reg_write(SIDE_E, KEY_REFUSAL, 32'h8000_0000);
  read_back();
  wait_idle();

  // The model takes grace to end no earlier than SEAL_GRACE microseconds and no later than
  // GRACE_LATE_US after that, with its own margin of cycles
  env.model.inbound.grace_end_early_percent = 100;
  env.model.inbound.grace_end_late_percent = 100;
  env.model.inbound.grace_end_late_us = GRACE_LATE_US;

  for (int i = 0; i < 2; i++) grace_edge_round(12);
  for (int i = 0; i < GRACE_ZEROIZE_OFFSETS; i++)
    grace_zeroize_round(12, GRACE_ZEROIZE_FIRST + i, spread_low, spread_high);
  progress($sformatf(
           "zeroize transfers landed from %0d to %0d cycles after the nominal end of grace",
           spread_low,
           spread_high
           ));

  spread_low  = 1000000;
  spread_high = -1000000;
  for (int i = 0; i < GRACE_ROLLOVER_OFFSETS; i++)
    grace_rollover_round(12, GRACE_ROLLOVER_FIRST + i, spread_low, spread_high);
  progress($sformatf(
           "second rollovers landed from %0d to %0d cycles after the nominal end of grace",
           spread_low,
           spread_high
           ));

  // A longer grace period last, so that its counts do not shift the earlier comparisons
  for (int i = 0; i < 2; i++) grace_edge_round(40);
  foreach (GRACE_PROBE_US[i]) grace_end_probe(GRACE_PROBE_US[i]);
  env.model.inbound.grace_end_early_percent = 50;
  env.model.inbound.grace_end_late_percent = 150;
  env.model.inbound.grace_end_late_us = 2;
  in_finish();
endtask

function automatic bit is_race_test(string name);
  return name inside {"sealed_in_index_pairs", "read_end_race", "sealed_grace_edge"};
endfunction

task automatic run_race_test(string name);
  case (name)
    "sealed_in_index_pairs": test_sealed_in_index_pairs();
    "read_end_race": test_read_end_race();
    "sealed_grace_edge": test_sealed_grace_edge();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
