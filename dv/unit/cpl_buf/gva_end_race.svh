// Races of a sealed read's end against the walker's next step

typedef enum int {
  END_CPL_ERROR,
  END_POISON,
  END_VERIFY_FAIL,
  END_TIMEOUT,
  END_COMPLETER_DOWN,
  END_REQUESTER_DOWN
} end_kind_e;

typedef enum int {
  STEP_METADATA,
  STEP_RECORD_START,
  STEP_DATA_HELD,
  STEP_SECOND_HALF
} race_step_e;

// Cycles from the pick of a completion in the model to the end it causes
localparam int EndRaceCplLatency = 2;
// Cycles from the end to the Completer Abort's header at the output
localparam int EndRaceAbortBound = 64;
// Offset that holds the host link far beyond the end
localparam int EndRaceHeld = -300;
localparam int EndRaceTimeoutUs = 50;
localparam int EndRaceArmLimit = 50000;
localparam string EndKindName[6] = '{
    "completer error",
    "poisoned completion",
    "verifier fail",
    "timeout",
    "completer link fall",
    "requester link fall"
};
localparam string RaceStepName[4] = '{
    "metadata read",
    "data read with its record start",
    "data read after its record start",
    "second half"
};

// Key of a sub-request of a read: a metadata read by its first record, a data read by its
// record and half
function automatic int sub_key(int id, logic [63:0] address);
  int first;
  if ((address >> METADATA_LOG2) == (METADATA_REGION >> METADATA_LOG2)) begin
    first = int'((address & ((64'd1 << METADATA_LOG2) - 1)) >> 5) - index_of(req_start[id]);
    return 1000 + (first & ((1 << (METADATA_LOG2 - 5)) - 1));
  end
  return 2 * int'(address / RECORD_BYTES - req_start[id] / RECORD_BYTES) +
      int'(HALVES && (address % RECORD_BYTES) == RECORD_BYTES / 2);
endfunction

// Sub-request taken by the completer: hold the completions that the race times itself
task automatic end_race_note_sub(logic [7:0] tag, int id, logic [63:0] address);
  int key;
  if (end_race_id == 0 || id >= MAX_REQUESTS) return;
  if (end_race_blocker[id] && end_race_hold_blockers && sub_kind[tag] == SUB_META) begin
    end_race_cpl_hold[tag] = 1'b1;
    end_race_blocker_tags.push_back(int'(tag));
  end
  if (id != end_race_id) return;
  key = sub_key(id, address);
  end_race_key_tag[key] = int'(tag);
  foreach (end_race_hold_keys[k]) begin
    if (end_race_hold_keys[k] == key) end_race_cpl_hold[tag] = 1'b1;
  end
endtask

// Sub-request issued: the race read's by cycle, the others' after the end by count
task automatic end_race_note_issue(int id, longint issued, logic [63:0] address);
  if (end_race_id == 0) return;
  if (id == end_race_id) begin
    end_race_issues.push_back(issued);
    end_race_issue_key.push_back(sub_key(id, address));
  end else if (end_race_after >= 0 && issued >= end_race_after) begin
    end_race_others++;
  end
endtask

// The walker holds a step of the read of the given kind
function automatic bit end_race_pending(int id, race_step_e step);
  int kind;
  if (!dut.u_np_track.u_issue.gen_walk.u_walk.pend_q) return 1'b0;
  if (int'(dut.u_np_track.u_issue.gen_walk.u_walk.walk_request) != req_index[id]) return 1'b0;
  kind = int'(dut.u_np_track.u_issue.gen_walk.u_walk.pend_step_q);
  case (step)
    STEP_METADATA: return kind == 1;
    STEP_RECORD_START: return kind == 2 && !dut.u_np_track.u_issue.gen_walk.u_walk.pend_started_q;
    STEP_DATA_HELD: return kind == 2 && dut.u_np_track.u_issue.gen_walk.u_walk.pend_started_q;
    default: return kind == 3;
  endcase
endfunction

// Verifier tag whose record of the read has all its lines in and its result held, or -1
function automatic int end_race_result_tag(int index);
  for (int t = 0; t < NUM_TAGS; t++) begin
    if (stub_open[t] && stub_index[t] == index && stub_result_due[t]) return t;
  end
  return -1;
endfunction

// Cycle of the race read's issue of a sub-request, or -1
function automatic longint end_race_issued(int key);
  foreach (end_race_issue_key[i]) begin
    if (end_race_issue_key[i] == key) return end_race_issues[i];
  end
  return -1;
endfunction

// One race: the read's step waits at a gate that opens in a planned cycle, and the read ends in
// that cycle plus the offset. The model keeps running for the other reads.
task automatic end_race(end_kind_e kind, race_step_e step, int offset, bit engine);
  string  what;
  int     id;
  int     target_key;
  int     last_key;
  int     handle_key;
  int     handle_tag;
  int     verify_tag;
  int     record_index;
  bit     armed;
  bit     ticked;
  bit     needs_handle;
  longint start;
  longint end_at;
  longint release_at;
  longint last_at;
  longint pick_at;
  longint reported_at;
  longint issued;
  int     stamp;
  int     ticks;

  what = $sformatf(
      "%s at the %s of %s, offset %0d",
      EndKindName[kind],
      RaceStepName[step],
      engine ? "an engine read" : "an enclave read",
      offset
  );
  first_id_of_phase = next_id;
  end_race_issues.delete();
  end_race_issue_key.delete();
  end_race_key_tag.delete();
  end_race_hold_keys.delete();
  end_race_blocker_tags.delete();
  end_race_after  = -1;
  end_race_others = 0;
  set_sizes(256, (step == STEP_SECOND_HALF) ? 128 : 4096, 64);

  // Start with no tag resting, because the ticks that end a rest may be held during the race
  start = cycle;
  while (dut.u_np_track.tag_free_vector != '1 && cycle - start < EndRaceArmLimit) @(negedge clk);
  check(dut.u_np_track.tag_free_vector == '1, $sformatf("end race %s: tags still in use", what));
  end_race_txo_ready = 1'b1;
  end_race_txo_own = 1'b1;
  end_race_record_ready = 1'b1;
  end_race_record_own = 1'b1;
  if (kind == END_TIMEOUT) begin
    end_race_tick = 1'b0;
    end_race_tick_own = 1'b1;
  end
  @(negedge clk);

  // Steps: the one raced, the one left in the TX register ahead of it, and the earlier one
  // whose completion or result ends the read
  case (step)
    STEP_METADATA: begin
      target_key = 1000 + GROUP_RECORDS;
      last_key   = 2 * (GROUP_RECORDS - 1);
      handle_key = 2 * (GROUP_RECORDS - 2);
    end
    STEP_RECORD_START: begin
      target_key = 2;
      last_key   = -1;
      handle_key = 0;
    end
    STEP_DATA_HELD: begin
      target_key = 4;
      last_key   = 2;
      handle_key = 0;
    end
    default: begin
      target_key = 5;
      last_key   = 3;
      handle_key = 1;
    end
  endcase
  needs_handle = (kind == END_CPL_ERROR || kind == END_POISON || kind == END_TIMEOUT);
  if (needs_handle) end_race_hold_keys.push_back(handle_key);
  // The second halves leave in record order, so the first halves of records 1 and 2 are held
  // until the third record's first half is out and the second record's second half is issued
  if (step == STEP_SECOND_HALF) begin
    end_race_hold_keys.push_back(2);
    end_race_hold_keys.push_back(4);
  end

  // Reads that hold every metadata slot but one, so that the second group of the race read
  // waits for its first group to close
  end_race_hold_blockers = (step == STEP_METADATA);
  if (step == STEP_METADATA) begin
    for (int b = 0; b < WALK_GROUPS - 1; b++) begin
      end_race_blocker[make_read(1'b1, 0, RECORD_BYTES, FAULT_NONE, 0)] = 1'b1;
    end
  end
  id = make_read(1'b1, 0, (step == STEP_SECOND_HALF) ? 3 * RECORD_BYTES : 4096, FAULT_NONE, 0);
  req_engine[id] = engine;
  req_abort_ok[id] = !engine;
  end_race_id = id;
  record_index = index_of(req_start[id]) + handle_key / 2;
  if (kind == END_VERIFY_FAIL) end_race_result_index = record_index;

  // Close the gate behind the step before the raced one
  start = cycle;
  armed = 1'b0;
  ticked = 1'b0;
  handle_tag = -1;
  verify_tag = -1;
  stamp = 0;
  reported_at = -1;
  while (!armed && cycle - start < EndRaceArmLimit) begin
    @(negedge clk);
    if (step == STEP_RECORD_START) begin
      if (npt_rd_record_valid && rd_npt_record_ready &&
          int'(npt_rd_record.record_index) == index_of(
              req_start[id]
          )) begin
        end_race_record_ready = 1'b0;
      end
    end else if (dut.u_np_track.sub_issue && id_of(
            dut.u_np_track.u_issue.issue_desc.hdr.requester_id
        ) == id && sub_key(
            id, {dut.u_np_track.u_issue.issue_desc.hdr.address, 2'b00}
        ) == last_key) begin
      end_race_txo_ready = 1'b0;
    end

    // Let the held first halves go in their turn
    if (step == STEP_SECOND_HALF) begin
      if (end_race_key_tag.exists(4) && end_race_key_tag.exists(2)) begin
        end_race_cpl_hold[end_race_key_tag[2]] = 1'b0;
      end
      if (!end_race_txo_ready && end_race_key_tag.exists(4)) begin
        end_race_cpl_hold[end_race_key_tag[4]] = 1'b0;
      end
    end

    // The handle's send time is the last one that the final ticks age past the timeout
    if (end_race_key_tag.exists(handle_key)) handle_tag = end_race_key_tag[handle_key];
    if (kind == END_TIMEOUT) begin
      end_race_tick = 1'b0;
      if (handle_tag >= 0 && !ticked && txo_npt_sent_valid &&
          int'(txo_npt_sent_tag) == handle_tag) begin
        stamp = int'(dut.u_np_track.u_tags.u_sweep.time_q);
        reported_at = cycle;
        end_race_tick = 1'b1;
        ticked = 1'b1;
      end
    end
    if (kind == END_VERIFY_FAIL) verify_tag = end_race_result_tag(record_index);

    armed = end_race_pending(id, step) &&
        ((step == STEP_RECORD_START) ? !rd_npt_record_ready : (npt_txo_valid && !txo_npt_ready));
    if (needs_handle) armed = armed && handle_tag >= 0;
    if (kind == END_TIMEOUT) armed = armed && ticked;
    if (kind == END_VERIFY_FAIL) armed = armed && verify_tag >= 0;
  end
  if (end_race_tick) @(negedge clk);
  end_race_tick = 1'b0;
  check(armed, $sformatf("end race %s: the step never waited at its gate", what));

  // Other reads follow, and the slot holders may have their metadata
  void'(make_read(1'b1, 0, 1024, FAULT_NONE, 0));
  void'(make_read(1'b0, 4, 600, FAULT_NONE, 0));
  end_race_hold_blockers = 1'b0;
  foreach (end_race_blocker_tags[b]) end_race_cpl_hold[end_race_blocker_tags[b]] = 1'b0;

  // Plan the end, and open the gate at the end less the offset
  ticks = 0;
  case (kind)
    END_CPL_ERROR, END_POISON: begin
      item_t first;
      int    found;
      // Only the handle's completions are sent until the end, from a free port. A completer
      // error is one UR or CA completion in place of the data.
      end_race_cpl_alone = handle_tag;
      while (send_active || rxp_cpl_valid) @(negedge clk);
      pick_at = cycle + 4;
      end_at  = pick_at + EndRaceCplLatency;
      found   = 0;
      for (int i = items.size() - 1; i >= 0; i--) begin
        if (int'(items[i].tag) != handle_tag) continue;
        items[i].ready = pick_at;
        items[i].poisoned = 1'b1;
        first = items[i];
        found++;
        if (kind == END_CPL_ERROR) items.delete(i);
      end
      check(found > 0, $sformatf("end race %s: no completion held for the read", what));
      if (kind == END_CPL_ERROR) begin
        first.hi = first.lo;
        first.status = (offset % 2 == 0) ? CPL_UR : CPL_CA;
        first.poisoned = 1'b0;
        items.push_back(first);
        sub_items_left[handle_tag] = 1;
      end
      end_race_cpl_hold[handle_tag] = 1'b0;
    end
    END_VERIFY_FAIL: begin
      end_race_result_alone = verify_tag;
      while (result_valid_q || rd_npt_result_valid) @(negedge clk);
      end_at = cycle + 4;
      stub_result_pass[verify_tag] = 1'b0;
      stub_result_at[verify_tag] = end_at - 1;
      req_fail_byte[id] = longint'(record_index - INDEX_BASE) * RECORD_BYTES + SEALED_BASE;
      end_race_result_index = -1;
    end
    END_TIMEOUT: begin
      // Every tag sent up to the handle has its data, so that only the handle ages past the
      // timeout. The last tick comes right before the sweep's visit of the handle's tag.
      begin
        bit older;
        do begin
          @(negedge clk);
          older = 1'b0;
          for (int t = 0; t < 256; t++) begin
            if (sub_live[t] && t != handle_tag && sub_sent_at[t] >= 0 && sub_sent_at[t] <= reported_at)
              older = 1'b1;
          end
        end while (older && cycle - start < 2 * EndRaceArmLimit);
        check(!older, $sformatf(
              "end race %s: tags sent before the handle never got their data", what));
      end
      repeat (8) @(negedge clk);
      ticks = stamp + EndRaceTimeoutUs + 1 - int'(dut.u_np_track.u_tags.u_sweep.time_q);
      end_at = cycle + longint'((handle_tag % NUM_TAGS - int'(dut.u_np_track.u_tags.u_sweep.sweep_tag_q) +
                                 NUM_TAGS) % NUM_TAGS);
      while (end_at < cycle + ticks + 4) end_at += NUM_TAGS;
    end
    END_COMPLETER_DOWN: begin
      cfg_hold_completions = 1'b1;
      while (send_active || rxp_cpl_valid) @(negedge clk);
      end_at = cycle + 4;
    end
    default: begin
      end_at = cycle + 4;
    end
  endcase
  release_at = end_at - offset;
  end_race_after = end_at;
  last_at = (end_at > release_at) ? end_at : release_at;
  check(release_at > cycle, $sformatf("end race %s: gate planned in the past", what));

  // Run to the end and the opening of the gate, cycle by cycle
  while (cycle < last_at + 2) begin
    longint next;
    next = cycle + 1;
    if (next == release_at) begin
      if (step == STEP_RECORD_START) end_race_record_ready = 1'b1;
      else end_race_txo_ready = 1'b1;
    end
    if (kind == END_TIMEOUT) end_race_tick = (next >= end_at - ticks) && (next < end_at);
    @(posedge clk);
    if (next == end_at && kind == END_COMPLETER_DOWN) begin
      completer_status.link_up <= 1'b0;
      for (int r = first_id_of_phase; r != next_id; r = (r == MAX_REQUESTS - 1) ? 1 : r + 1) begin
        req_abort_ok[r] = 1'b1;
      end
    end
    if (next == end_at && kind == END_REQUESTER_DOWN) begin
      requester_status.link_up <= 1'b0;
      requester_down_cycle = end_at;
      for (int r = first_id_of_phase; r != next_id; r = (r == MAX_REQUESTS - 1) ? 1 : r + 1) begin
        if (req_sent[r] && !req_engine[r]) req_excused[r] = 1'b1;
      end
    end
    @(negedge clk);
  end
  end_race_tick = 1'b0;
  end_race_cpl_alone = -1;
  end_race_result_alone = -1;

  repeat (40) @(negedge clk);

  // The step and the end as planned
  if (engine && kind == END_REQUESTER_DOWN) begin
    check(req_end_cycle[id] < 0, $sformatf(
          "end race %s: the engine read ended in cycle %0d", what, req_end_cycle[id]));
  end else begin
    check(req_end_cycle[id] == end_at, $sformatf(
          "end race %s: the read ended in cycle %0d, planned %0d", what, req_end_cycle[id], end_at
          ));
  end
  issued = end_race_issued(target_key);
  if (offset > 0 || (engine && kind == END_REQUESTER_DOWN)) begin
    check(issued == release_at, $sformatf(
          "end race %s: the step was issued in cycle %0d, planned %0d", what, issued, release_at));
  end else begin
    check(issued < 0, $sformatf(
          "end race %s: the step was issued in cycle %0d, the read ended in cycle %0d",
          what,
          issued,
          end_at
          ));
  end
  foreach (end_race_issues[i]) begin
    check(end_race_issues[i] < end_at || (engine && kind == END_REQUESTER_DOWN), $sformatf(
          "end race %s: a host read issued in cycle %0d, the read ended in cycle %0d",
          what,
          end_race_issues[i],
          end_at
          ));
  end

  // Release the ports and the holds, and bring the links back
  if (kind == END_TIMEOUT && handle_tag >= 0) begin
    // The expired tag's data never comes
    for (int i = items.size() - 1; i >= 0; i--) begin
      if (int'(items[i].tag) == handle_tag) items.delete(i);
    end
    sub_live[handle_tag] = 1'b0;
  end
  for (int t = 0; t < 256; t++) end_race_cpl_hold[t] = 1'b0;
  end_race_txo_own = 1'b0;
  end_race_record_own = 1'b0;
  if (kind == END_COMPLETER_DOWN) begin
    items.delete();
    for (int t = 0; t < 256; t++) sub_live[t] = 1'b0;
    repeat (100) @(negedge clk);
    @(posedge clk);
    completer_status.link_up <= 1'b1;
    cfg_hold_completions = 1'b0;
  end
  if (kind == END_REQUESTER_DOWN) begin
    while (items.size() > 0 || send_active) @(negedge clk);
    repeat (40) @(negedge clk);
    @(posedge clk);
    requester_status.link_up <= 1'b1;
  end
  if (kind == END_TIMEOUT) begin
    // Ticks come back once no tag sent in the frozen time can age past the timeout
    begin
      bit live;
      do begin
        @(negedge clk);
        live = 1'b0;
        for (int t = 0; t < 256; t++) live |= sub_live[t];
      end while (live && cycle - end_at < EndRaceArmLimit);
    end
    repeat (8) @(negedge clk);
    end_race_tick_own = 1'b0;
  end

  drain($sformatf("end race %s", what), 200000);
  if (kind == END_COMPLETER_DOWN || kind == END_REQUESTER_DOWN) begin
    expect_data_tag.delete();
    expect_data_index.delete();
  end
  settle($sformatf("end race %s", what));
  requester_down_cycle = -1;

  // The abort leaves without waiting for host reads, and the other reads went on
  if (kind != END_REQUESTER_DOWN) begin
    check(req_abort_cycle[id] >= end_at && req_abort_cycle[id] <= end_at + EndRaceAbortBound,
          $sformatf(
          "end race %s: Completer Abort in cycle %0d, %0d cycles after the end",
          what,
          req_abort_cycle[id],
          req_abort_cycle[id] - end_at
          ));
  end
  if (kind != END_COMPLETER_DOWN && kind != END_REQUESTER_DOWN) begin
    check(end_race_others > 0, $sformatf("end race %s: no other read issued after the end", what));
  end
  if (engine && kind == END_REQUESTER_DOWN) begin
    $display("end race: %s: step issued %0d cycles after its gate opened, the read went on", what,
             issued - release_at);
  end else begin
    $display("end race: %s: %0s, %0s", what, (issued < 0) ? "step not issued" : $sformatf
             ("step issued %0d cycles before the end", end_at - issued),
             (kind == END_REQUESTER_DOWN) ? "no completion" : $sformatf
             ("Completer Abort %0d cycles after the end", req_abort_cycle[id] - end_at));
  end
  end_race_id = 0;
  for (int r = 0; r < MAX_REQUESTS; r++) end_race_blocker[r] = 1'b0;
endtask

// A read ends by a UR completion or a poisoned completion of its second record while the fail of
// its first record is offered in that cycle or up to three cycles later. The read counts the
// case that ends it, so the verifier must never take that fail.
task automatic end_race_late_fail(end_kind_e kind, int delay);
  string  what;
  int     id;
  int     handle_tag;
  int     verify_tag;
  longint start;
  longint pick_at;
  longint end_at;

  what = $sformatf("fail offered %0d cycles after a %s", delay, EndKindName[kind]);
  first_id_of_phase = next_id;
  end_race_key_tag.delete();
  end_race_hold_keys.delete();
  end_race_hold_keys.push_back(2);
  set_sizes(256, 4096, 64);
  id = make_read(1'b1, 0, 2 * RECORD_BYTES, FAULT_NONE, 0);
  req_abort_ok[id] = 1'b1;
  end_race_id = id;
  end_race_result_index = index_of(req_start[id]);

  // The first record's result and the second record's data held
  start = cycle;
  handle_tag = -1;
  verify_tag = -1;
  while ((handle_tag < 0 || verify_tag < 0) && cycle - start < EndRaceArmLimit) begin
    @(negedge clk);
    if (end_race_key_tag.exists(2)) handle_tag = end_race_key_tag[2];
    verify_tag = end_race_result_tag(index_of(req_start[id]));
  end
  check(handle_tag >= 0 && verify_tag >= 0, $sformatf("end race %s: nothing held", what));

  // Plan the completion and the fail on free ports
  end_race_cpl_alone = handle_tag;
  end_race_result_alone = verify_tag;
  while (send_active || rxp_cpl_valid || result_valid_q || rd_npt_result_valid) @(negedge clk);
  pick_at = cycle + 4;
  end_at  = pick_at + EndRaceCplLatency;
  for (int i = items.size() - 1; i >= 0; i--) begin
    if (int'(items[i].tag) != handle_tag) continue;
    items[i].ready = pick_at;
    if (kind == END_POISON) begin
      items[i].poisoned = 1'b1;
    end else begin
      items[i].hi = items[i].lo;
      items[i].status = CPL_UR;
      for (int j = items.size() - 1; j > i; j--) begin
        if (int'(items[j].tag) == handle_tag) items.delete(j);
      end
      sub_items_left[handle_tag] = 1;
    end
  end
  end_race_cpl_hold[handle_tag] = 1'b0;
  stub_result_pass[verify_tag] = 1'b0;
  stub_result_at[verify_tag] = end_at + delay - 1;
  end_race_result_index = -1;
  while (cycle < end_at + delay + 40) @(negedge clk);
  end_race_cpl_alone = -1;
  end_race_result_alone = -1;

  check(req_end_cycle[id] == end_at, $sformatf(
        "end race %s: the read ended in cycle %0d, planned %0d", what, req_end_cycle[id], end_at));
  check(stub_fails_of_read[id] == 0, $sformatf(
        "end race %s: the verifier took the fail of a read that had ended", what));
  drain($sformatf("end race %s", what), 200000);
  settle($sformatf("end race %s", what));
  $display("end race: %s: the read ended in its planned cycle, %0d fails taken", what,
           stub_fails_of_read[id]);
  end_race_id = 0;
endtask

// A sealed read ends in the cycle in which the walker would issue its next step, or up to three
// cycles before or after it: by a completer error, a poisoned completion, a verifier fail, a
// timeout or a link fall, at a metadata read, at a data read with or after its record start and
// at a second half. Its step must not be issued in or after the cycle of the end, its Completer
// Abort must not wait for the host link, and the other reads go on. A requester link fall must
// not stop a copy engine read.
task automatic end_races();
  int timeouts;
  begin
    start_phase("end races");
    cfg_txo_ready_percent = 100;
    cfg_cpb_ready_percent = 100;
    cfg_record_ready_percent = 100;
    cfg_line_ready_percent = 100;
    cfg_copy_ready_percent = 100;
    cfg_verify_waiting_percent = 0;
    cfg_delay_max = 40;
    cfg_result_delay_max = 4;
    cfg_busy_delay_max = 4;
    svc_npt_timeout_us <= 16'(EndRaceTimeoutUs);
    seen_poison = 0;
    expect_poison = 0;
    seen_errors = 0;
    expect_errors = 0;
    seen_timeouts = 0;
    timeouts = 0;
    for (int step = 0; step < 4; step++) begin
      if (race_step_e'(step) == STEP_SECOND_HALF && !HALVES) begin
        $display("tb_gva_read_dir_sealed: no second halves at %0d-byte records", RECORD_BYTES);
        continue;
      end
      for (int kind = 0; kind < 6; kind++) begin
        for (int offset = -3; offset <= 3; offset++) begin
          end_race(end_kind_e'(kind), race_step_e'(step), offset, 1'b0);
          if (end_kind_e'(kind) == END_TIMEOUT) timeouts++;
        end
      end
      for (int offset = -3; offset <= 3; offset++) begin
        end_race(END_REQUESTER_DOWN, race_step_e'(step), offset, 1'b1);
      end
    end

    // A fail offered at or after an end by another case
    for (int delay = 0; delay <= 3; delay++) begin
      end_race_late_fail(END_CPL_ERROR, delay);
      end_race_late_fail(END_POISON, delay);
    end

    // The host link held for 300 cycles past the end
    for (int kind = 0; kind < 6; kind++) begin
      end_race(end_kind_e'(kind), STEP_DATA_HELD, EndRaceHeld, 1'b0);
      if (end_kind_e'(kind) == END_TIMEOUT) timeouts++;
    end
    count_check("end races");
    check(seen_timeouts == timeouts, $sformatf(
          "end races: %0d timeouts counted, %0d planned", seen_timeouts, timeouts));
    cfg_delay_max = 120;
    cfg_result_delay_max = 20;
    cfg_busy_delay_max = 20;
    svc_npt_timeout_us <= 16'd50;
  end
endtask
