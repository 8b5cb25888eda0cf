// Sealed-read ends, completion timeouts and the cipher under mixed load

localparam int FAULT2_TIME_BASE = 10;
localparam int FAULT2_TIMEOUT_US = 85;
localparam int FAULT2_TIMEOUT_CYCLES = FAULT2_TIME_BASE * FAULT2_TIMEOUT_US;
localparam int FAULT2_STALL_CYCLES = 279;
localparam int FAULT2_ANSWER_MARGIN = 40;
localparam int FAULT2_LATEST_EXTRA = 2 * FAULT2_TIME_BASE + 48;
localparam int FAULT2_WAIT_LIMIT = 6000;
localparam int FAULT2_CREDIT_NPH = 2;
localparam int FAULT2_MIX_CYCLES = 6000;
localparam int FAULT2_RANDOM_ROUNDS = 64;
localparam int FAULT2_SWEEP_DELAYS = 24;
localparam int FAULT2_SWEEP_READY = 8;
localparam int FAULT2_SETTLE_CYCLES = 16;

// Header beat of a TLP taken on a TX port
class fault2_seen;
  gva_tb_tlp tlp;
  longint cycle;
endclass

bit fault2_watching;
fault2_seen fault2_tx[2][$];

function automatic void fault2_take(int side, gva_beat_t beat);
  fault2_seen seen = new();
  seen.tlp = new();
  seen.tlp.header = beat.data;
  seen.tlp.unpack();
  seen.cycle = cycle;
  fault2_tx[side].push_back(seen);
endfunction

// H TX NPH limits of the last three samples, since the bridge uses a limit after registering it
bit [7:0] fault2_nph_limit[3];
bit fault2_nph_infinite[3];

// Is H TX free to take a queued host read: ready, nothing offered, an NPH credit by every recent
// limit, and no write toward the host that a read must wait for
function bit fault2_host_idle();
  int unsigned used = u_ctl_h.credit_consumed[CREDIT_NPH] +
      int'(hctl_brg_tx_credit.nph.own_consumed) + 1;
  bit room = 1;
  for (int i = 2; i > 0; i--) begin
    fault2_nph_limit[i] = fault2_nph_limit[i-1];
    fault2_nph_infinite[i] = fault2_nph_infinite[i-1];
  end
  fault2_nph_limit[0] = hctl_brg_tx_credit.nph.limit;
  fault2_nph_infinite[0] = hctl_brg_tx_credit.nph.infinite;
  foreach (fault2_nph_limit[i])
  if (!fault2_nph_infinite[i] && 8'(fault2_nph_limit[i] - 8'(used)) > 8'd128) room = 0;
  return env.cfg[SIDE_H].link_up && hctl_brg_tx_ready === 1'b1 && brg_hctl_tx_valid === 1'b0 &&
      room && env.scoreboard.writes_done[SIDE_H] >= env.scoreboard.writes_entered[SIDE_H];
endfunction

// Sample the header beats of both TX ports; a TLP cut off by nullify counts as never sent
function void fault2_sample();
  if (rst_n && env.model.sealed_read.settle_cycles > 0)
    env.model.sealed_read.host_tx_sample(fault2_host_idle());
  if (!rst_n || !fault2_watching) return;
  if (brg_ectl_tx_valid === 1'b1 && ectl_brg_tx_ready === 1'b1 && brg_ectl_tx_beat.sop &&
      !(brg_ectl_tx_beat.eop && brg_ectl_tx_beat.nullify))
    fault2_take(SIDE_E, brg_ectl_tx_beat);
  if (brg_hctl_tx_valid === 1'b1 && hctl_brg_tx_ready === 1'b1 && brg_hctl_tx_beat.sop &&
      !(brg_hctl_tx_beat.eop && brg_hctl_tx_beat.nullify))
    fault2_take(SIDE_H, brg_hctl_tx_beat);
endfunction

// Wait for a read on a TX port at an address, seen from entry since on
task automatic fault2_wait_read(int side, int since, bit [63:0] address, output int index);
  int waited = 0;
  index = -1;
  while (index < 0 && waited < FAULT2_WAIT_LIMIT) begin
    for (int i = since; i < fault2_tx[side].size() && index < 0; i++)
    if (fault2_tx[side][i].tlp.classify() == TLP_MRD && fault2_tx[side][i].tlp.address == address)
      index = i;
    if (index < 0) begin
      @(posedge clk);
      waited++;
    end
  end
endtask

// Wait for the final completion of a request on the requester's TX port
task automatic fault2_wait_final(int side, int since, gva_tb_tlp request, int limit,
                                 output int index);
  int waited = 0;
  index = -1;
  while (index < 0 && waited < limit) begin
    for (int i = since; i < fault2_tx[side].size() && index < 0; i++) begin
      gva_tb_tlp tlp = fault2_tx[side][i].tlp;
      if (tlp.classify() == TLP_CPL && tlp.requester_id == request.requester_id &&
          tlp.tag == request.tag &&
          (tlp.status != 3'(CPL_SC) || fetch_byte_count(
              tlp
          ) <= tlp.length_dw() * 4 - int'(tlp.lower_addr[1:0])))
        index = i;
    end
    if (index < 0) begin
      @(posedge clk);
      waited++;
    end
  end
endtask

// Fault 4: a sealed read whose middle record fails its tag check

// Host reads held back by the directed sweep, and the release of every other one
bit fault2_release_on;
int fault2_release_since;
bit [63:0] fault2_hold_low;
bit [63:0] fault2_hold_high;
bit [63:0] fault2_meta_low;
bit [63:0] fault2_meta_high;

task automatic fault2_release_rest();
  forever begin
    @(posedge clk);
    if (!fault2_release_on) continue;
    for (int i = fault2_release_since; i < fetch_host_reads.size(); i++) begin
      fetch_host_read read = fetch_host_reads[i];
      if (read.released) continue;
      if (read.address >= fault2_hold_low && read.address < fault2_hold_high) continue;
      if (read.address >= fault2_meta_low && read.address < fault2_meta_high) continue;
      if (env.release_held(SIDE_H, read.tag, 1 << 20) > 0) read.released = 1;
    end
  end
endtask

// Directed sweeps of the end of a read against the next host read that becomes due. With halves
// (host max read request size 128), the second half of failing record k arrives, and the first
// half of record k + 1 follows after a swept delay, so that the second half of record k + 1
// becomes due around the cycle in which the read ends. With groups (512), a read of records 7 to
// 15 fails on record 7 and the metadata group of records 8 to 15 follows its data after the
// delay, so that the data read of record 8 becomes due then.
task automatic fault2_end_sweep(bit groups);
  fetch_clear();
  set_sizes(SIDE_H, SIZE_256, groups ? SIZE_512 : SIZE_128);
  env.cfg[SIDE_H].rcb = 64;
  env.cfg[SIDE_H].hold_completions = 1;
  for (int delay = 0; delay < FAULT2_SWEEP_DELAYS; delay++) begin
    for (int ready = 0; ready < FAULT2_SWEEP_READY; ready++) begin
      int ready_pct = (ready == 0) ? 100 : 100 - 10 * (ready % 7);
      int host_ready_pct = (ready < FAULT2_SWEEP_READY / 2) ? 100 : 95 - 10 * (ready % 4);
      int k = groups ? 7 : (delay * 7 + ready) % 15;
      int c = (delay + ready) % SEAL_CONTEXTS;
      int first = 16 * (delay % 8);
      int since = fetch_host_reads.size();
      int last_part;
      int next_read;
      fetch_track track;
      gva_tb_sealed_record record;
      longint released;
      longint late;
      bit [63:0] late_address;
      progress($sformatf(
               "%s sweep: context %0d record %0d of %0d to %0d fails, next %s %0d cycles behind it, enclave ready %0d%%, host ready %0d%%",
               groups ? "group" : "half",
               c,
               first + k,
               first,
               first + 15,
               groups ? "group" : "record",
               delay,
               ready_pct,
               host_ready_pct
               ));
      env.cfg[SIDE_E].tx_ready_pct = ready_pct;
      env.cfg[SIDE_H].tx_ready_pct = host_ready_pct;
      sr_fill(c, first, 16);
      record = sr_make(c, first + k, 0);
      record.metadata[16+$urandom_range(15)] ^= 8'(1 << $urandom_range(7));
      env.model.sealed_read.place(record);

      // Hold the data of record k and the next host read, release the rest
      fault2_hold_low = fetch_host_address(c, first + k);
      fault2_hold_high = fetch_host_address(c, first + k + (groups ? 1 : 2));
      fault2_meta_low = groups ? fetch_metadata_address(c, first + 8) : 0;
      fault2_meta_high = groups ? fetch_metadata_address(c, first + 16) : 0;
      fault2_release_since = since;
      fault2_release_on = 1;
      // The group read starts at record 7, so that no earlier record delays the end
      if (groups) fetch_read(c, first + k, 0, 9 * SR_RECORD_BYTES, track);
      else fetch_read(c, first, 0, 4096, track);
      if (groups) begin
        fetch_wait_read(since, 0, c, first + k, last_part);
        fetch_wait_read(since, 1, c, first + 8, next_read);
        late_address = fetch_host_address(c, first + 8);
      end else begin
        int first_half;
        fetch_wait_read(since, 0, c, first + k, first_half);
        fetch_release(first_half);
        fetch_wait_read(first_half + 1, 0, c, first + k, last_part);
        fetch_wait_read(since, 0, c, first + k + 1, next_read);
        late_address = fetch_host_address(c, first + k + 1) + 64'd128;
      end
      if (last_part >= 0) begin
        fetch_host_reads[last_part].released = 1;
        void'(env.release_held(SIDE_H, fetch_host_reads[last_part].tag, 1 << 20));
      end
      wait_cycles(delay);
      released = cycle;
      fetch_release(next_read);
      fault2_hold_low  = 0;
      fault2_hold_high = 0;
      fault2_meta_low  = 0;
      fault2_meta_high = 0;
      fetch_wait_final(track);

      // Where the end fell against the host read that became due
      late = -1;
      for (int i = next_read + 1; i < fetch_host_reads.size(); i++)
      if (fetch_host_reads[i].address == late_address) late = fetch_host_reads[i].cycle - released;
      progress($sformatf(
               "%s sweep: Completer Abort %0d cycles after the release, the read at %h %s",
               groups ? "group" : "half",
               track.final_cycle - released,
               late_address,
               (late < 0) ? "never issued" : $sformatf(
                   "left after %0d cycles", late
               )
               ));
      wait_idle(100000);
      fault2_release_on = 0;
      fetch_release_all();
      wait_idle(100000);
    end
  end
  env.cfg[SIDE_H].hold_completions = 0;
  fetch_release_all();
  set_noise(0, 100, 100);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
endtask

// Swept rounds: record k of a page has a changed tag, alone, with a read of the next page beside
// it, and with plain reads that take the host tags that the sealed reads leave free
task automatic test_sealed_read_middle_fail();
  sr_order_e orders[2] = '{SR_ORDER_ARRIVAL, SR_ORDER_RANDOM};
  size_code_e host_sizes[3] = '{SIZE_128, SIZE_256, SIZE_512};
  sr_setup();
  env.model.sealed_read.settle_cycles = FAULT2_SETTLE_CYCLES;

  // Turn quarantine off, since every context fails many reads
  reg_write(SIDE_E, QUARANTINE_THRESHOLD, 32'd0);
  read_back();
  for (int round = 0; round < FAULT2_RANDOM_ROUNDS; round++) begin
    int k = round % 16;
    int variant = (round / 16) % 4;
    bit beside = variant == 1 || variant == 2;
    bit plain = variant >= 2;
    int c = round % SEAL_CONTEXTS;
    int first = 32 * ((round / 16) % 4);
    int delay_min = $urandom_range(40, 2);
    bit tight = $urandom_range(1) == 1;
    gva_tb_sealed_record record;

    // Vary the host's read size, completion delays and ready, and the enclave's ready. Tight
    // delays bring the next record's data in while a record's tag check runs.
    set_sizes(SIDE_H, SIZE_256, host_sizes[$urandom_range(2)]);
    env.cfg[SIDE_H].completion_delay_min = delay_min;
    env.cfg[SIDE_H].completion_delay_max = delay_min +
        (tight ? $urandom_range(8, 0) : $urandom_range(400, 0));
    env.cfg[SIDE_H].tx_ready_pct = $urandom_range(100, 60);
    env.cfg[SIDE_E].tx_ready_pct = $urandom_range(100, 10);
    env.cfg[SIDE_H].rcb = ($urandom_range(1) == 0) ? 64 : 128;
    env.model.sealed_read.set_order(orders[$urandom_range(1)], $urandom_range(40, 5),
                                    $urandom_range(300, 50));
    progress($sformatf(
             "round %0d: context %0d records %0d to %0d, record %0d tag changed, host max read request %0d%s%s",
             round,
             c,
             first,
             first + 15,
             first + k,
             env.cfg[SIDE_H].mrrs_bytes(),
             beside ? ", next page read beside" : "",
             plain ? ", plain reads" : ""
             ));

    // Fresh records, one with a changed tag byte
    sr_fill(c, first, 32);
    record = sr_make(c, first + k, 0);
    record.metadata[16+$urandom_range(15)] ^= 8'(1 << $urandom_range(7));
    env.model.sealed_read.place(record);

    sr_read(c, first, 0, 4096);
    if (beside) sr_read(c, first + 16, 0, 4096);
    if (plain)
      for (int i = 0; i < 2; i++)
      access_bytes(SIDE_E, 0, 1, window_address(1, 64'h2_0000 + 64'(i * 4096)), 4096);
    wait_idle(100000);
  end
  env.model.sealed_read.set_order(SR_ORDER_ARRIVAL);
  set_noise(0, 100, 100);
  env.cfg[SIDE_H].completion_delay_min = 4;
  env.cfg[SIDE_H].completion_delay_max = 30;
  fork
    fault2_release_rest();
  join_none
  fault2_end_sweep(0);
  fault2_end_sweep(1);

  // Check the end check itself, and that H TX settled after ended reads so that it could run
  sr_end_self_check(FAULT2_SETTLE_CYCLES);
  env.scoreboard.check(
      env.model.sealed_read.reads_settled > 0,
      "H TX never settled after an ended sealed read, so the end check could not run");
  sr_finish();
endtask

// Fault 5: the completion timeout counted from the sub-request's departure

// One read through direct window 0 whose egress TX is held back while the sub-request waits.
// A silent completer must see the Completer Abort more than the set value after the sub-request
// left; an answer just inside that time must be forwarded.
task automatic fault2_timeout_case(int requester, bit answer, bit credits, int bytes);
  int egress = 1 - requester;
  bit [63:0] host_base = (requester == SIDE_E) ? 64'h0000_0000_4000_0000 : 64'h0000_0000_2000_0000;
  bit [63:0] offset = 64'h6_0000 + 64'($urandom_range(255)) * 64'h100;
  gva_tb_tlp request;
  int dwords = bytes / 4;
  int since_egress = fault2_tx[egress].size();
  int since_requester = fault2_tx[requester].size();
  int read_index;
  int final_index;
  longint left;
  longint unexpected_before;
  longint unexpected_after;
  string what = $sformatf(
      "side %0d read of %0d bytes, egress %s held %0d cycles, %s",
      requester,
      bytes,
      credits ? "NPH credits" : "TX ready",
      FAULT2_STALL_CYCLES,
      answer ? "completer answers inside the timeout" : "silent completer"
  );
  progress(what);
  counter_sum(EVENT_UNEXPECTED_CPL, unexpected_before);

  // Completer behaviour
  if (answer) begin
    env.cfg[egress].completion_delay_min = FAULT2_TIMEOUT_CYCLES - FAULT2_ANSWER_MARGIN;
    env.cfg[egress].completion_delay_max = FAULT2_TIMEOUT_CYCLES - FAULT2_ANSWER_MARGIN;
  end else begin
    env.cfg[egress].error_base = host_base + 64'h6_0000;
    env.cfg[egress].error_limit = host_base + 64'h7_0000;
    env.cfg[egress].error_silent = 1;
    env.model.expect_timeouts = 1;
  end

  // Hold the egress port back, then send the read
  if (credits) begin
    env.cfg[egress].window[FAULT2_CREDIT_NPH] = 0;
    wait_cycles(60);
  end else begin
    env.cfg[egress].tx_ready_pct = 0;
  end
  request = new_request(
      requester,
      FMT_TYPE_MRD32,
      1,
      window_address(
          1, offset
      ),
      dwords,
      4'hF,
      (dwords > 1) ? 4'hF : 4'h0
  );
  send(requester, request);
  wait_cycles(FAULT2_STALL_CYCLES);
  env.cfg[egress].tx_ready_pct = 100;
  env.cfg[egress].window[FAULT2_CREDIT_NPH] = 16;

  // Departure of the sub-request and the final completion
  fault2_wait_read(egress, since_egress, host_base + offset, read_index);
  env.scoreboard.check(read_index >= 0, $sformatf(
                       "%s: sub-request never left side %0d TX", what, egress));
  if (read_index < 0) return;
  left = fault2_tx[egress][read_index].cycle;
  fault2_wait_final(requester, since_requester, request, FAULT2_TIMEOUT_CYCLES * 4, final_index);
  env.scoreboard.check(final_index >= 0, $sformatf(
                       "%s: no final completion on side %0d TX", what, requester));
  if (final_index >= 0) begin
    gva_tb_tlp final_tlp = fault2_tx[requester][final_index].tlp;
    longint after = fault2_tx[requester][final_index].cycle - left;
    progress($sformatf(
             "%s: final completion with status %0d %0d cycles after the sub-request left",
             what,
             final_tlp.status,
             after
             ));
    if (answer) begin
      env.scoreboard.check(final_tlp.status == 3'(CPL_SC), $sformatf(
                           "%s: read ended with status %0d although its completer answered %0d cycles after the sub-request left, inside the timeout of %0d",
                           what,
                           final_tlp.status,
                           FAULT2_TIMEOUT_CYCLES - FAULT2_ANSWER_MARGIN,
                           FAULT2_TIMEOUT_CYCLES
                           ));
    end else begin
      env.scoreboard.check(
          final_tlp.status == 3'(CPL_CA), $sformatf(
          "%s: read ended with status %0d, expected a Completer Abort", what, final_tlp.status));
      env.scoreboard.check(after > FAULT2_TIMEOUT_CYCLES, $sformatf(
                           "%s: Completer Abort left %0d cycles after the sub-request left side %0d TX, the timeout requires more than %0d",
                           what,
                           after,
                           egress,
                           FAULT2_TIMEOUT_CYCLES
                           ));
      env.scoreboard.check(after <= FAULT2_TIMEOUT_CYCLES + FAULT2_LATEST_EXTRA, $sformatf(
                           "%s: Completer Abort left %0d cycles after the sub-request left, at most %0d allowed",
                           what,
                           after,
                           FAULT2_TIMEOUT_CYCLES + FAULT2_LATEST_EXTRA
                           ));
    end
  end
  wait_idle(FAULT2_TIMEOUT_CYCLES * 4);

  // The answer is forwarded, never counted as unexpected
  counter_sum(EVENT_UNEXPECTED_CPL, unexpected_after);
  if (answer)
    env.scoreboard.check(
        unexpected_after == unexpected_before, $sformatf(
        "%s: UNEXPECTED_CPL rose by %0d", what, unexpected_after - unexpected_before));

  // Restore the completer
  env.cfg[egress].completion_delay_min = 4;
  env.cfg[egress].completion_delay_max = 30;
  env.cfg[egress].error_silent = 0;
  env.cfg[egress].error_base = '1;
  env.cfg[egress].error_limit = '0;
  env.model.expect_timeouts = 0;
  wait_cycles(FAULT2_TIMEOUT_CYCLES);
endtask

// The second half of a sealed record at a host max read request size of 128 waits in H TX while
// H TX ready is held low, and the host never answers it
task automatic fault2_half_timeout();
  int c = 5;
  int r = 3;
  int since;
  int metadata;
  int first_half;
  int second_half;
  longint after;
  fetch_track track;
  string what = $sformatf(
      "second half of a sealed record, H TX ready held %0d cycles, silent completer",
      FAULT2_STALL_CYCLES
  );
  progress(what);
  set_sizes(SIDE_H, SIZE_256, SIZE_128);
  fetch_clear();
  env.cfg[SIDE_H].hold_completions = 1;
  sr_fill(c, r, 1);
  since = fetch_host_reads.size();
  fetch_read(c, r, 0, SR_RECORD_BYTES, track);
  fetch_wait_read(since, 1, c, r, metadata);
  fetch_release(metadata);
  fetch_wait_read(since, 0, c, r, first_half);
  env.cfg[SIDE_H].tx_ready_pct = 0;
  fetch_release(first_half);
  wait_cycles(FAULT2_STALL_CYCLES);
  env.cfg[SIDE_H].tx_ready_pct = 100;
  fetch_wait_read(first_half + 1, 0, c, r, second_half);
  if (second_half < 0) return;

  // The host never answers the second half
  wait_cycles(1);
  env.cfg[SIDE_H].held.delete();
  fetch_model_timeout(track);
  fetch_wait_final(track, FAULT2_TIMEOUT_CYCLES * 4);
  after = track.final_cycle - fetch_host_reads[second_half].cycle;
  progress($sformatf(
           "%s: final completion with status %0d %0d cycles after the second half left",
           what,
           track.final_status,
           after
           ));
  env.scoreboard.check(track.finals == 1 && track.final_status == 3'(CPL_CA), $sformatf(
                       "%s: %0d final completions, status %0d, expected one Completer Abort",
                       what,
                       track.finals,
                       track.final_status
                       ));
  env.scoreboard.check(track.finals == 0 || after > FAULT2_TIMEOUT_CYCLES, $sformatf(
                       "%s: Completer Abort left %0d cycles after the second half left H TX, the timeout requires more than %0d",
                       what,
                       after,
                       FAULT2_TIMEOUT_CYCLES
                       ));
  env.scoreboard.check(track.finals == 0 || after <= FAULT2_TIMEOUT_CYCLES + FAULT2_LATEST_EXTRA,
                       $sformatf(
                       "%s: Completer Abort left %0d cycles after the second half left, at most %0d allowed",
                       what,
                       after,
                       FAULT2_TIMEOUT_CYCLES + FAULT2_LATEST_EXTRA
                       ));
  env.cfg[SIDE_H].hold_completions = 0;
  wait_idle(FAULT2_TIMEOUT_CYCLES * 4);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  wait_cycles(FAULT2_TIMEOUT_CYCLES);
endtask

task automatic test_read_timeout_tx_stall();
  watchdog_limit  = 2000000;
  fault2_watching = 1;
  sr_setup();
  set_noise(0, 100, 100);
  set_sizes(SIDE_E, SIZE_256, SIZE_512);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  reg_write(SIDE_E, REG_TIME_BASE, 32'(FAULT2_TIME_BASE));
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'(FAULT2_TIMEOUT_US));
  read_back();
  wait_idle();
  for (int requester = 0; requester < 2; requester++) begin
    for (int credits = 0; credits < 2; credits++) begin
      fault2_timeout_case(requester, 0, credits == 1, 16);
      fault2_timeout_case(requester, 1, credits == 1, 16);
    end
  end
  fault2_timeout_case(SIDE_E, 0, 0, 256);
  fault2_timeout_case(SIDE_E, 1, 0, 256);
  fault2_half_timeout();
  reg_write(SIDE_E, REG_TIME_BASE, 32'd533);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd50000);
  read_back();
endtask

// Fault 6: the cipher's request ports under every sealed stream at once

bit fault2_mix_on;
int fault2_mix_outbound;
int fault2_mix_inbound;
int fault2_mix_reads;

// Outbound records of one to four TLPs on four contexts
task automatic fault2_mix_outbound_stream();
  int number = 0;
  int pieces[$];
  while (fault2_mix_on) begin
    if (env.cfg[SIDE_E].requests.size() < 4) begin
      random_pieces(4, pieces);
      sealed_record(number % 4, 64 + (number / 4) % 64, pieces);
      number++;
      fault2_mix_outbound++;
    end
    @(posedge clk);
  end
endtask

// Inbound records of two contexts, each with its own rising counter
task automatic fault2_mix_inbound_stream();
  int number = 0;
  bit [63:0] counter[2] = '{64'd1000, 64'd1000};
  while (fault2_mix_on) begin
    if (env.cfg[SIDE_H].requests.size() < 4) begin
      int which = number % 2;
      int c = 4 + which;
      inbound_record(c, 52 + which, (number / 2) % 128, 0, counter[which],
                     env.model.seal.ctx[c].epoch);
      counter[which]++;
      number++;
      fault2_mix_inbound++;
    end
    @(posedge clk);
  end
endtask

// Enclave sealed reads of stable records of four more contexts
task automatic fault2_mix_read_stream();
  int number = 0;
  while (fault2_mix_on) begin
    int open = 0;
    foreach (env.model.sealed_read.requests[i])
    if (!env.model.sealed_read.requests[i].read.done) open++;
    if (env.cfg[SIDE_E].requests.size() < 8 && open < 4) begin
      int c = 8 + number % 4;
      int records = $urandom_range(8, 1);
      int first = 16 * $urandom_range(1) + $urandom_range(16 - records);
      sr_read(c, first, 0, 256 * records);
      number++;
      fault2_mix_reads++;
    end
    @(posedge clk);
  end
endtask

task automatic test_sealed_cipher_mix();
  watchdog_limit = 2000000;
  sr_setup();
  if (!in_watching) begin
    in_watching = 1;
    fork
      in_watch_metadata();
    join_none
  end
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  for (int which = 0; which < 2; which++)
    set_segment(SIDE_H, 52 + which, {4'(4 + which), 8'h0F}, segment_base(SIDE_H, 52 + which));
  for (int c = 8; c < 12; c++) sr_fill(c, 0, 32);
  wait_idle();
  set_noise(10, 90, 100);
  progress("outbound records, inbound records and sealed reads at once");
  fault2_mix_on = 1;
  fork
    fault2_mix_outbound_stream();
    fault2_mix_inbound_stream();
    fault2_mix_read_stream();
  join_none
  wait_cycles(FAULT2_MIX_CYCLES);
  fault2_mix_on = 0;
  wait_idle(200000);
  progress($sformatf(
           "%0d outbound records, %0d inbound records and %0d sealed reads sent",
           fault2_mix_outbound,
           fault2_mix_inbound,
           fault2_mix_reads
           ));
  set_noise(0, 100, 100);
  sr_finish();
  env.model.inbound.check_memory(env.memory[SIDE_E]);
endtask

function automatic bit is_fault_test2(string name);
  return name inside {"sealed_read_middle_fail", "read_timeout_tx_stall", "sealed_cipher_mix"};
endfunction

task automatic run_fault_test2(string name);
  case (name)
    "sealed_read_middle_fail": test_sealed_read_middle_fail();
    "read_timeout_tx_stall": test_read_timeout_tx_stall();
    "sealed_cipher_mix": test_sealed_cipher_mix();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
