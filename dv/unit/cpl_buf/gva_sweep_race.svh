// Races against the timeout sweep

typedef enum int {
  RACE_LINK_DOWN,
  RACE_LAST_COMPLETION,
  RACE_NEW_ISSUE,
  RACE_LONG_COMPLETION
} race_e;

localparam bdf_t RaceRequester = 16'hDFFE;
localparam logic [63:0] RaceAddress = 64'h0000_0009_8000_0040;
localparam int RaceTimeoutUs = 50;
localparam int RaceBytes = 16;
localparam int RaceLongBytes = 64;

bit            race_active = 1'b0;
gva_cpl_desc_t race_headers    [$];
int            race_timeouts = 0;
int            race_unexpected = 0;

// Completions to the requester and timeouts counted during a race, called by the testbench at
// each clock edge in place of its model
task automatic race_watch();
  if (cpb_txo_valid && txo_cpb_ready && cpb_txo_beat.sop) race_headers.push_back(cpb_txo_desc);
  if (npt_requester_events[EVENT_CPL_TIMEOUT]) race_timeouts++;
  if (npt_completer_events[EVENT_UNEXPECTED_CPL]) race_unexpected++;
endtask

// Wait for the clock edge that starts the given cycle
task automatic race_wait_for(longint target);
  @(negedge clk);
  check(cycle < target, $sformatf("race: cycle %0d already passed", target));
  while (cycle < target - 1) @(negedge clk);
  @(posedge clk);
endtask

// First cycle at or after the earliest one in which the sweep visits a tag
task automatic race_next_visit(input int index, input longint earliest, output longint visit);
  int pointer;
  @(negedge clk);
  pointer = int'(dut.u_np_track.u_tags.u_sweep.sweep_tag_q);
  visit = cycle + longint'((index - pointer + int'(NUM_TAGS)) % int'(NUM_TAGS));
  while (visit < earliest) visit += longint'(NUM_TAGS);
endtask

// Microsecond ticks in consecutive cycles
task automatic race_ticks(int count);
  repeat (count) begin
    @(posedge clk);
    svc_npt_tick_us <= 1'b1;
  end
  @(posedge clk);
  svc_npt_tick_us <= 1'b0;
endtask

// Offer a read at the edge that starts a cycle, and return the cycle of its issue
task automatic race_offer(input bdf_t requester, input longint at, input int bytes,
                          output longint issued);
  gva_desc_t request;
  request = '0;
  request.hdr.kind = KIND_MRD;
  request.hdr.length_dw = 10'(bytes / 4);
  request.hdr.requester_id = requester;
  request.hdr.tag = 8'hFE;
  request.hdr.first_be = 4'hF;
  request.hdr.last_be = 4'hF;
  request.hdr.address = RaceAddress[63:2];
  request.verdict = VERDICT_FORWARD;
  request.pnum = pnum_t'(7);
  race_wait_for(at);
  rxp_npt_valid <= 1'b1;
  rxp_npt_desc  <= request;
  issued = -1;
  do begin
    @(negedge clk);
    if (dut.u_np_track.issue && issued < 0) issued = cycle;
  end while (!npt_rxp_ready);
  @(posedge clk);
  rxp_npt_valid <= 1'b0;
  while (issued < 0) begin
    @(negedge clk);
    if (dut.u_np_track.issue) issued = cycle;
  end
endtask

// Bridge tag of the sub-request at the completer, returned once TX has reported it sent,
// because its timeout starts there
task automatic race_catch(input int bytes, output logic [7:0] bridge_tag);
  @(negedge clk);
  while (!npt_txo_valid) @(negedge clk);
  bridge_tag = npt_txo_desc.hdr.tag;
  check(npt_txo_desc.hdr.length_dw == 10'(bytes / 4), "race: sub-request length");
  while (!txo_npt_sent_valid) @(negedge clk);
endtask

// Send the one completion of the read, with its header checked in the given cycle
task automatic race_complete(input logic [7:0] bridge_tag, input longint check_cycle,
                             input int bytes);
  gva_cpl_desc_t completion;
  gva_beat_t beat;
  completion = '0;
  completion.hdr.status = CPL_SC;
  completion.hdr.requester_id = COMPLETER_BDF;
  completion.hdr.completer_id = 16'h0001;
  completion.hdr.tag = bridge_tag;
  completion.hdr.lower_addr = RaceAddress[6:0];
  completion.hdr.byte_count = 12'(bytes);
  completion.hdr.length_dw = 10'(bytes / 4);
  completion.hdr.with_data = 1'b1;
  race_wait_for(check_cycle - 1);
  for (int b = 0; b <= bytes / 16; b++) begin
    beat = '0;
    beat.sop = (b == 0);
    beat.eop = (b == bytes / 16);
    beat.data = (b == 0) ? 128'(completion) : {8{16'hA5C3}};
    rxp_cpl_valid <= 1'b1;
    rxp_cpl_beat <= beat;
    rxp_cpl_desc <= completion;
    @(negedge clk);
    check(cpl_rxp_ready, "race: completion beat not taken in its cycle");
    @(posedge clk);
  end
  rxp_cpl_valid <= 1'b0;
endtask

// Count the final completions of a read, and check that there is exactly one
task automatic race_finals(input bdf_t requester, input string what, output int data_count,
                           output int status_count);
  data_count   = 0;
  status_count = 0;
  foreach (race_headers[i]) begin
    if (race_headers[i].hdr.requester_id != requester) continue;
    if (race_headers[i].hdr.status == CPL_SC) data_count++;
    else status_count++;
  end
  check(data_count + status_count == 1, $sformatf(
        "%s: %0d final completions (%0d SC, %0d other), expected exactly one",
        what,
        data_count + status_count,
        data_count,
        status_count
        ));
endtask

// One race: the event lands in the cycle of the sweep's visit plus the offset. The race pauses
// the testbench's model and holds the tick, and the sweep's pointer is looked at only to place
// the event.
task automatic sweep_race(race_e kind, int offset);
  logic [7:0] bridge_tag;
  int index;
  longint offered;
  longint issued;
  longint visit;
  int data_count;
  int status_count;
  int bytes;
  longint header;
  string what;

  what = $sformatf("race %s at %0d", kind.name(), offset);
  @(posedge clk);
  race_active = 1'b1;
  race_headers.delete();
  race_timeouts = 0;
  race_unexpected = 0;
  svc_npt_tick_us <= 1'b0;
  svc_npt_timeout_us <= 16'(RaceTimeoutUs);
  txo_npt_ready <= 1'b1;
  txo_cpb_ready <= 1'b1;
  rxp_cpl_valid <= 1'b0;
  rxp_npt_valid <= 1'b0;
  repeat (4) @(posedge clk);

  bytes = (kind == RACE_LONG_COMPLETION) ? RaceLongBytes : RaceBytes;

  if (kind == RACE_NEW_ISSUE) begin
    // A first read leaves its issue time on the index, and the time passes beyond the timeout
    // once the index is free again
    offered = cycle + 2;
    race_offer(RaceRequester - 16'd1, offered, RaceBytes, issued);
    race_catch(RaceBytes, bridge_tag);
    index = int'(bridge_tag) % int'(NUM_TAGS);
    race_complete(bridge_tag, cycle + 3, RaceBytes);
    repeat (40) @(posedge clk);
    race_ticks(RaceTimeoutUs + 4);

    // The second read is issued on the same index at the offset from a visit
    race_next_visit(index, cycle + 16, visit);
    race_offer(RaceRequester, visit + offset - (issued - offered), RaceBytes, issued);
    race_catch(RaceBytes, bridge_tag);
    check(int'(bridge_tag) % int'(NUM_TAGS) == index, $sformatf(
          "%s: issued on index %0d, expected %0d", what, bridge_tag % NUM_TAGS, index));
    check(issued == visit + offset, $sformatf(
          "%s: issued in cycle %0d, planned %0d", what, issued, visit + offset));

    // Two passes of the sweep must leave it open, then it completes
    repeat (3 * NUM_TAGS + 8) @(posedge clk);
    check(race_headers.size() == 1, $sformatf(
          "%s: the new read ended before its completion", what));
    race_complete(bridge_tag, cycle + 3, RaceBytes);
    repeat (40) @(posedge clk);
    race_finals(RaceRequester, what, data_count, status_count);
    check(data_count == 1 && race_timeouts == 0, $sformatf(
          "%s: the new read timed out (%0d timeouts)", what, race_timeouts));
    $display("sweep race: %s was issued %0d cycles from the visit and %0s", what, offset,
             (race_timeouts == 0) ? "kept" : "timed out");
  end else begin
    // The read reaches the age of the timeout, and the last tick comes right before the visit
    race_offer(RaceRequester, cycle + 2, bytes, issued);
    race_catch(bytes, bridge_tag);
    index = int'(bridge_tag) % int'(NUM_TAGS);
    race_ticks(RaceTimeoutUs);
    race_next_visit(index, cycle + 16, visit);

    // The last completion's header is checked in the cycle of the visit plus the offset, and
    // the long completion's header is taken in that cycle
    header = (kind == RACE_LONG_COMPLETION) ? visit + offset : visit + offset - 1;
    fork
      begin
        race_wait_for(visit - 1);
        svc_npt_tick_us <= 1'b1;
        @(posedge clk);
        svc_npt_tick_us <= 1'b0;
      end
      begin
        if (kind == RACE_LINK_DOWN) begin
          race_wait_for(visit + offset);
          completer_status.link_up <= 1'b0;
          repeat (20) @(posedge clk);
          completer_status.link_up <= 1'b1;
        end else begin
          race_complete(bridge_tag, header + 1, bytes);
        end
      end
    join
    repeat (60) @(posedge clk);
    race_finals(RaceRequester, what, data_count, status_count);
    if (kind == RACE_LINK_DOWN) begin
      check(status_count == 1, $sformatf("%s: no Completer Abort", what));
    end else begin
      // A completion whose header is taken before the visit keeps its tag and is forwarded.
      // Taken in the cycle of the visit or later, it is dropped and counted as unexpected.
      check(data_count == ((header < visit) ? 1 : 0), $sformatf(
            "%s: header %0d cycles from the visit ended the read with %0s",
            what,
            header - visit,
            (data_count == 1) ? "its data" : "a Completer Abort"
            ));
      check(race_unexpected == status_count, $sformatf(
            "%s: UNEXPECTED_CPL counted %0d times, with %0d Completer Aborts",
            what,
            race_unexpected,
            status_count
            ));
    end
    $display("sweep race: %s ended with %0s", what,
             (data_count == 1) ? "its data" : "a Completer Abort");
  end

  // Let an index that rests run out before the model takes over again
  race_ticks(4 * RaceTimeoutUs + 8 * NUM_TAGS);
  repeat (8) @(posedge clk);
  race_active = 1'b0;
endtask
