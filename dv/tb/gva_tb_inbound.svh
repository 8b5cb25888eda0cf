// Inbound sealed-record model

localparam int IN_HOLD_BUFFERS = 16;
localparam int IN_RECORD_BYTES = 256;
localparam int IN_GRANULE_BYTES = 64;
localparam int IN_METADATA_BYTES = 32;
localparam int IN_WINDOW = 64;
localparam int IN_LUT_LOG2_LIMIT = 41;

// A closed record has surely passed verify and anti-replay this many cycles after it closed
localparam int IN_VERIFY_SETTLE = 1000;

// A closed record normally reaches verify within this many cycles
localparam int IN_VERIFY_LATENCY = 300;

// Cycles between a TLP's eop on RX and the bridge acting on it
localparam int IN_INGRESS_MARGIN = 32;

// A mark restore may execute before or after the anti-replay check of a record of its context
// that closed this many cycles before the restore was taken
localparam int IN_RESTORE_RACE = 64;

// Posted TLPs that the enclave TX queue holds while its credits are withheld
localparam int IN_TX_QUEUE_TLPS = 4;

// A record is hashed for 18 blocks, one a cycle, and its result and anti-replay check take five
// more cycles, so its release starts no earlier than this many cycles after it closes
localparam int IN_RELEASE_EARLIEST = 23;

// Cycles between a key port transfer and the model hearing of it
localparam int IN_KEY_PORT_MARGIN = 2;

// Release of an accepted record while enclave credits are withheld
typedef enum int {
  RELEASE_WAITING,
  RELEASE_MAYBE,
  RELEASE_FINISHED
} release_phase_e;

// One record as held by the bridge, from its first piece to its outcome
class gva_tb_in_record;
  int context_id;
  int segment;
  bit [63:0] record_index;
  bit [7:0] data[IN_RECORD_BYTES];
  bit [3:0] granules;
  bit have_metadata;
  bit [7:0] metadata[IN_METADATA_BYTES];
  longint first_cycle;
  longint close_cycle;

  // Outcome, decided when the record closes
  bit [63:0] counter;
  bit [31:0] epoch;
  int slot = -1;
  bit passed;
  bit accepted;
  bit uncertain;
  bit finished;
  bit [63:0] destination;
  bit [7:0] plaintext[IN_RECORD_BYTES];
  gva_tb_posted_expect releases[$];

  function bit complete();
    return granules == 4'hF && have_metadata;
  endfunction
endclass

// Anti-replay window of one context: accepted counters, and counters whose acceptance a
// zeroize or link down left open
class gva_tb_in_window;
  bit accepted[bit [63:0]];
  bit uncertain[bit [63:0]];
  bit restored;
  bit [63:0] restored_mark;
  longint quarantine_cycle = -1000000;
endclass

class gva_tb_inbound;
  gva_tb_model model;
  gva_tb_in_window windows[NUM_CONTEXTS];
  gva_tb_in_record open[$];
  gva_tb_in_record closed[$];
  bit [7:0] released_bytes[bit [63:0]];
  bit released_unknown[bit [63:0]];

  // Set by a test while the enclave's posted credits are withheld, so that no release can start
  bit release_blocked;

  // Window in which grace may end, in percent of SEAL_GRACE and extra microseconds after it. A
  // test that checks the end of grace sets them from the specification.
  int grace_end_early_percent = 50;
  int grace_end_late_percent = 150;
  int grace_end_late_us = 2;

  // Totals for the test report
  int records_closed;
  int records_released;
  int records_failed;
  int records_replayed;
  int pieces_dropped;
  int ambiguous;
  int restore_races;

  function new(gva_tb_model model);
    this.model = model;
    reset();
  endfunction

  function void reset();
    for (int c = 0; c < NUM_CONTEXTS; c++) windows[c] = new();
    open.delete();
    closed.delete();
    released_bytes.delete();
    released_unknown.delete();
    release_blocked = 0;
  endfunction

  // Report a stimulus whose outcome the specification leaves open; the test must avoid it
  function void test_error(string what);
    ambiguous++;
    model.scoreboard.check(0, $sformatf("testbench: outcome left open, %s", what));
  endfunction

  function longint us_cycles(int microseconds);
    return longint'(microseconds) * longint'(model.time_base);
  endfunction

  // Counters of side H and of one context
  function void count_context_drop(int context_id, bit certain);
    if (certain) begin
      if (model.seal.drop_count[context_id] != '1) model.seal.drop_count[context_id]++;
    end else begin
      model.seal.drop_slack[context_id]++;
    end
  endfunction

  function void count_drop(int context_id, event_e event_id, bit [127:0] header);
    pieces_dropped++;
    model.count(SIDE_H, event_id);
    model.log_error(SIDE_H, event_id, header);
    count_context_drop(context_id, 1);
  endfunction

  // Hold timeout of open buffers: freed no earlier than T and no later than 1.5 T + 2 us
  function void expire();
    longint limit = us_cycles(int'(model.seal.hold_timeout));
    longint latest = limit + limit / 2 + us_cycles(2) + IN_INGRESS_MARGIN;
    for (int i = open.size() - 1; i >= 0; i--) begin
      if (model.cycle - open[i].first_cycle > latest) begin
        model.count(SIDE_H, EVENT_HOLD_TIMEOUT);
        model.log_unknown(SIDE_H);
        count_context_drop(open[i].context_id, 0);
        open.delete(i);
      end
    end
  endfunction

  function bit timeout_open(gva_tb_in_record record);
    longint limit = us_cycles(int'(model.seal.hold_timeout));
    return model.cycle - record.first_cycle + IN_INGRESS_MARGIN >= limit;
  endfunction

  function int find_open(int context_id, bit [63:0] record_index);
    foreach (open[i])
    if (open[i].context_id == context_id && open[i].record_index == record_index) return i;
    return -1;
  endfunction

  // Data or metadata piece from side H
  function void piece(gva_tb_tlp tlp, bit upper, int segment, bit [63:0] offset, int window_log2);
    int bytes = tlp.length_dw() * 4;
    bit [63:0] half = 64'h1 << (window_log2 - 1);
    int segment_log2 = window_log2 - 7;
    int records_log2 = segment_log2 - 8;
    bit enables_ok = tlp.first_be == 4'hF && tlp.last_be == 4'hF;
    bit [11:0] control;
    int context_id;
    bit rules_ok;
    bit [63:0] first_record;
    int record_count;

    if (upper) begin
      bit [63:0] aperture = offset - half;
      first_record = aperture / IN_METADATA_BYTES;
      record_count = bytes / IN_METADATA_BYTES;
      segment = int'(first_record >> records_log2);
      control = (segment < NUM_SEGMENTS) ? model.segment_ctrl[SIDE_H][segment] : 12'h0;
      rules_ok = aperture % IN_METADATA_BYTES == 0 && bytes % IN_METADATA_BYTES == 0 &&
          (aperture % 512) + 64'(bytes) <= 512 && control[0] && control[1] && control[3] &&
          enables_ok;
    end else begin
      bit [63:0] in_record = offset % IN_RECORD_BYTES;
      control = model.segment_ctrl[SIDE_H][segment];
      first_record = (offset & (half - 1)) / IN_RECORD_BYTES;
      record_count = 1;
      rules_ok = in_record % IN_GRANULE_BYTES == 0 && bytes % IN_GRANULE_BYTES == 0 &&
          in_record + 64'(bytes) <= IN_RECORD_BYTES && enables_ok;
    end
    context_id = int'(control[11:8]);
    if (!model.cfg[SIDE_E].link_up) test_error("sealed piece while the enclave link is down");

    // A 32-bit record index covers a LUT window of at most 2^41 bytes
    if (window_log2 > IN_LUT_LOG2_LIMIT)
      test_error($sformatf("sealed piece through a LUT window of 2^%0d bytes", window_log2));

    // Poison decides ahead of the rules, and abandons the open record of the piece, or of its
    // first 32 bytes for metadata
    if (tlp.ep) begin
      bit sealed_segment = !upper || (control[0] && control[1] && control[3]);
      int found = find_open(context_id, first_record);
      pieces_dropped++;
      model.count(SIDE_H, EVENT_POISON_DROP);
      model.log_error(SIDE_H, EVENT_POISON_DROP, tlp.header);
      count_context_drop(context_id, sealed_segment);
      if (sealed_segment && found >= 0) open.delete(found);
      return;
    end

    // Rule breaks; metadata outside a sealed segment has no context of its own
    if (!rules_ok) begin
      if (upper && !(control[0] && control[1] && control[3])) begin
        pieces_dropped++;
        model.count(SIDE_H, EVENT_SEALED_DROP);
        model.log_error(SIDE_H, EVENT_SEALED_DROP, tlp.header);
        count_context_drop(context_id, 0);
      end else begin
        count_drop(context_id, EVENT_SEALED_DROP, tlp.header);
      end
      return;
    end

    // Quarantine
    if (quarantine_changing(context_id))
      test_error($sformatf("piece for context %0d while it may be entering quarantine", context_id));
    if (model.seal.quarantine[context_id]) begin
      // Whether an inbound drop sets the quarantine drop event is left open
      count_drop(context_id, EVENT_SEALED_DROP, tlp.header);
      model.seal.seal_event_unknown[SEAL_EVENT_QUARANTINE_DROP] = 1;
      if (!model.seal.seal_event_mask[SEAL_EVENT_QUARANTINE_DROP])
        model.seal.raise_event(SEAL_EVENT_QUARANTINE_DROP, 0);
      return;
    end

    // Write each record's part in record order. A part that finds every buffer open is dropped
    // with the rest of the piece, and the parts before it are kept.
    for (int r = 0; r < record_count; r++) begin
      bit [63:0] record_index = first_record + 64'(r);
      int found = find_open(context_id, record_index);
      gva_tb_in_record record;
      if (found >= 0 && timeout_open(open[found]))
        test_error($sformatf("piece of context %0d record %0d near its hold timeout", context_id,
                             record_index));
      if (found < 0 && open.size() >= IN_HOLD_BUFFERS) begin
        foreach (open[i])
        if (timeout_open(open[i]))
          test_error("piece that needs a buffer while an open one may be timing out");
        count_drop(context_id, EVENT_HOLD_FULL_DROP, tlp.header);
        return;
      end
      if (found < 0) begin
        record = new();
        record.context_id = context_id;
        record.record_index = record_index;
        record.segment = int'(record_index >> records_log2);
        record.first_cycle = model.cycle;
        open.push_back(record);
      end else begin
        record = open[found];
      end
      if (upper) begin
        for (int b = 0; b < IN_METADATA_BYTES; b++) begin
          int k = r * IN_METADATA_BYTES + b;
          record.metadata[b] = tlp.payload[k/4][8*(k%4)+:8];
        end
        record.have_metadata = 1;
      end else begin
        int start = int'(offset % IN_RECORD_BYTES);
        for (int k = 0; k < bytes; k++) record.data[start+k] = tlp.payload[k/4][8*(k%4)+:8];
        for (int g = start / IN_GRANULE_BYTES; g < (start + bytes) / IN_GRANULE_BYTES; g++)
        record.granules[g] = 1;
      end
      if (record.complete()) begin
        open.delete(find_open(context_id, record_index));
        close(record, segment_log2);
      end
    end
  endfunction

  // Grace as seen by a record that closes now: 0 ended, 1 running, 2 may be ending
  function int grace_state(int context_id);
    gva_tb_seal_context state = model.seal.ctx[context_id];
    longint length = us_cycles(int'(model.seal.seal_grace));
    longint age = model.cycle - state.grace_start;
    if (!state.grace_on) return 0;
    if (age + IN_VERIFY_LATENCY < length * grace_end_early_percent / 100) return 1;
    if (age > length * grace_end_late_percent / 100 + us_cycles(grace_end_late_us) + 64) return 0;
    return 2;
  endfunction

  // Anti-replay verdict with or without the counters whose acceptance is open
  function bit replay_accepts(gva_tb_in_window window, bit [63:0] value, bit with_uncertain);
    bit seen = window.restored;
    bit [63:0] mark = window.restored_mark;
    foreach (window.accepted[c]) begin
      if (!seen || c > mark) mark = c;
      seen = 1;
    end
    if (with_uncertain) begin
      foreach (window.uncertain[c]) begin
        if (!seen || c > mark) mark = c;
        seen = 1;
      end
    end
    if (!seen || value > mark) return 1;
    if (value == mark || mark - value >= IN_WINDOW) return 0;
    if (window.restored && value <= window.restored_mark) return 0;
    if (window.accepted.exists(value)) return 0;
    if (with_uncertain && window.uncertain.exists(value)) return 0;
    return 1;
  endfunction

  function void prune_window(gva_tb_in_window window);
    bit [63:0] mark = 0;
    bit [63:0] old[$];
    if (window.accepted.num() < 256) return;
    foreach (window.accepted[c]) if (c > mark) mark = c;
    foreach (window.accepted[c]) if (mark - c > 2 * IN_WINDOW) old.push_back(c);
    foreach (old[i]) window.accepted.delete(old[i]);
  endfunction

  // Mark of a window; known is cleared when an open counter could have raised it
  function bit window_seen(gva_tb_in_window window, output bit [63:0] mark, output bit known);
    bit seen = window.restored;
    bit seen_all;
    bit [63:0] mark_all;
    mark = window.restored_mark;
    foreach (window.accepted[c]) begin
      if (!seen || c > mark) mark = c;
      seen = 1;
    end
    seen_all = seen;
    mark_all = mark;
    foreach (window.uncertain[c]) begin
      if (!seen_all || c > mark_all) mark_all = c;
      seen_all = 1;
    end
    known = seen_all == seen && mark_all == mark;
    return seen;
  endfunction

  // Key slot that verifies a record of some epoch, or -1 for a tag failure
  function int select_slot(int context_id, bit [31:0] epoch);
    gva_tb_seal_context state = model.seal.ctx[context_id];
    int slot;
    int grace;
    if (state.salt_send == state.salt_receive) return -1;
    if (epoch == state.epoch) begin
      slot = int'(state.active);
    end else if (epoch == state.epoch - 1 && state.grace_on) begin
      grace = grace_state(context_id);
      if (grace == 2)
        test_error($sformatf("context %0d record of the previous epoch near the end of grace",
                             context_id));
      if (grace == 0) return -1;
      slot = int'(!state.active);
    end else begin
      return -1;
    end
    if (state.slot_loading[slot])
      test_error($sformatf("context %0d record verified while slot %0d is loading", context_id,
                           slot));
    if (!state.slot_valid[slot]) return -1;
    return slot;
  endfunction

  // Verify, anti-replay and release of a closed record
  function void close(gva_tb_in_record record, int segment_log2);
    gva_tb_in_window window = windows[record.context_id];
    gva_tb_seal_context state = model.seal.ctx[record.context_id];
    logic [7:0] ciphertext[IN_RECORD_BYTES];
    logic [7:0] plaintext[IN_RECORD_BYTES];
    logic [7:0] resealed[IN_RECORD_BYTES];
    logic [127:0] tag;
    logic [127:0] tag_seen;
    bit accept_certain;
    bit accept_open;
    records_closed++;
    record.close_cycle = model.cycle;
    for (int i = 0; i < 8; i++) record.counter[8*i+:8] = record.metadata[i];
    for (int i = 0; i < 4; i++) record.epoch[8*i+:8] = record.metadata[8+i];
    for (int i = 0; i < 16; i++) tag_seen[127-8*i-:8] = record.metadata[16+i];
    record.slot = select_slot(record.context_id, record.epoch);
    closed.push_back(record);

    // Tag check with the independent GCM: decrypt, seal again and compare the tag
    if (record.slot >= 0) begin
      for (int i = 0; i < IN_RECORD_BYTES; i++) ciphertext[i] = record.data[i];
      gcm_seal_record(state.key[record.slot], state.salt_receive, record.counter,
                      record.record_index, 4'(record.context_id), record.epoch, ciphertext,
                      plaintext, tag);
      gcm_seal_record(state.key[record.slot], state.salt_receive, record.counter,
                      record.record_index, 4'(record.context_id), record.epoch, plaintext,
                      resealed, tag);
      record.passed = tag === tag_seen;
      for (int i = 0; i < IN_RECORD_BYTES; i++) record.plaintext[i] = plaintext[i];
    end
    if (!record.passed) begin
      tag_failure(record);
      return;
    end

    // Anti-replay window
    accept_certain = replay_accepts(window, record.counter, 0);
    accept_open = replay_accepts(window, record.counter, 1);
    if (accept_certain != accept_open)
      test_error($sformatf(
                 "context %0d counter %0d depends on a record that a zeroize may have stopped",
                 record.context_id,
                 record.counter
                 ));
    if (!accept_certain) begin
      records_replayed++;
      model.count(SIDE_H, EVENT_REPLAY);
      model.log_unknown(SIDE_H);
      if (model.seal.replay_count[record.context_id] != '1)
        model.seal.replay_count[record.context_id]++;
      return;
    end
    window.accepted[record.counter] = 1;
    if (window.uncertain.exists(record.counter)) window.uncertain.delete(record.counter);
    prune_window(window);
    if (!model.seal.replay_status[record.context_id] ||
        record.counter > model.seal.replay_mark[record.context_id])
      model.seal.replay_mark[record.context_id] = record.counter;
    model.seal.replay_status[record.context_id] = 1;
    record.accepted = 1;
    model.seal.holds[record.context_id][record.slot]++;
    release_record(record, segment_log2);
  endfunction

  function bit quarantine_changing(int context_id);
    return model.cycle - windows[context_id].quarantine_cycle < IN_VERIFY_SETTLE;
  endfunction

  function void tag_failure(gva_tb_in_record record);
    int c = record.context_id;
    records_failed++;
    model.count(SIDE_H, EVENT_TAG_FAIL);
    model.log_unknown(SIDE_H);
    if (model.seal.tag_fail_count[c] != '1) model.seal.tag_fail_count[c]++;
    if (model.seal.quarantine_fails[c] != '1) model.seal.quarantine_fails[c]++;
    if (model.seal.quarantine_threshold != 0 &&
        model.seal.quarantine_fails[c] >= model.seal.quarantine_threshold &&
        !model.seal.quarantine[c]) begin
      model.seal.quarantine[c] = 1;
      windows[c].quarantine_cycle = model.cycle;
      model.seal.raise_event(SEAL_EVENT_QUARANTINE_ENTERED);
    end
  endfunction

  // Plaintext of an accepted record toward the enclave, split at its max payload size
  function void release_record(gva_tb_in_record record, int segment_log2);
    gva_tb_scoreboard scoreboard = model.scoreboard;
    bit [63:0] segment_mask = (64'h1 << segment_log2) - 1;
    bit [63:0] base = {model.segment_base[SIDE_H][record.segment], 12'h000};
    int mps = model.cfg[SIDE_E].mps_bytes();
    int piece_bytes = (mps < IN_RECORD_BYTES) ? mps : IN_RECORD_BYTES;
    int write_index = scoreboard.writes_entered[SIDE_E];
    records_released++;
    record.destination = (base & ~segment_mask) |
        ((record.record_index * IN_RECORD_BYTES) & segment_mask);
    scoreboard.writes_entered[SIDE_E]++;
    scoreboard.write_cycle[SIDE_E].push_back(model.cycle);
    scoreboard.write_required[SIDE_E].push_back(1);
    for (int done = 0; done < IN_RECORD_BYTES; done += piece_bytes) begin
      gva_tb_tlp tlp = new();
      bit [63:0] address = record.destination + 64'(done);
      tlp.fmt_type = (address[63:32] != 0) ? FMT_TYPE_MWR64 : FMT_TYPE_MWR32;
      tlp.length = 10'(piece_bytes / 4);
      tlp.requester_id = model.cfg[SIDE_E].bdf;
      tlp.first_be = 4'hF;
      tlp.last_be = 4'hF;
      tlp.address = address;
      for (int i = 0; i < piece_bytes / 4; i++) begin
        bit [31:0] word;
        for (int b = 0; b < 4; b++) word[8*b+:8] = record.plaintext[done+4*i+b];
        tlp.payload.push_back(word);
      end
      tlp.pack();
      scoreboard.expect_posted(SIDE_E, tlp, write_index, done + piece_bytes >= IN_RECORD_BYTES);
      record.releases.push_back(scoreboard.posted[SIDE_E][$]);
    end
    for (int i = 0; i < IN_RECORD_BYTES; i++) begin
      bit [63:0] address = record.destination + 64'(i);
      model.shadow[SIDE_E].write_byte(address, record.plaintext[i]);
      model.scoreboard.write_after_read(SIDE_E, address, record.plaintext[i]);
      released_bytes[address] = record.plaintext[i];
      if (released_unknown.exists(address)) released_unknown.delete(address);
    end
  endfunction

  function bit expected_on_e(gva_tb_posted_expect item);
    for (int k = 0; k < model.scoreboard.posted[SIDE_E].size(); k++)
    if (model.scoreboard.posted[SIDE_E][k] == item) return 1;
    return 0;
  endfunction

  function bit release_pending(gva_tb_in_record record);
    foreach (record.releases[i]) if (expected_on_e(record.releases[i])) return 1;
    return 0;
  endfunction

  // Observed pieces have left; a piece on its way counts as not started
  function bit release_started(gva_tb_in_record record);
    return record.releases.size() > 0 && !expected_on_e(record.releases[0]);
  endfunction

  // Position of an expected write on E TX, counting every expected write ahead of it or only
  // the required ones
  function int posted_position(gva_tb_posted_expect item, bit required_only);
    int position = 0;
    foreach (model.scoreboard.posted[SIDE_E][k]) begin
      gva_tb_posted_expect ahead = model.scoreboard.posted[SIDE_E][k];
      if (ahead == item) return position;
      if (!required_only || !ahead.optional) position++;
    end
    return -1;
  endfunction

  function bit release_waits(gva_tb_in_record record);
    return record.accepted && !record.uncertain && !record.finished && release_pending(record);
  endfunction

  // Phase of a release while enclave credits are withheld. It finishes once its last TLP fits in
  // the TX queue, and none starts behind a release that surely has not finished.
  function release_phase_e release_phase(gva_tb_in_record record);
    gva_tb_posted_expect last = record.releases[$];
    int most = posted_position(last, 0);
    if (record.finished) return RELEASE_FINISHED;
    if (most >= 0 && most < IN_TX_QUEUE_TLPS &&
        model.cycle - record.close_cycle > IN_VERIFY_SETTLE)
      return RELEASE_FINISHED;
    foreach (closed[i]) begin
      gva_tb_in_record earlier = closed[i];
      if (earlier == record) break;
      if (release_waits(earlier) &&
          posted_position(earlier.releases[$], 1) >= IN_TX_QUEUE_TLPS)
        return RELEASE_WAITING;
    end
    return RELEASE_MAYBE;
  endfunction

  // A release whose last TLP has entered the TX queue frees its slot's hold
  function void settle_releases();
    if (!release_blocked) return;
    foreach (closed[i]) begin
      gva_tb_in_record record = closed[i];
      if (!release_waits(record) || release_phase(record) != RELEASE_FINISHED) continue;
      record.finished = 1;
      if (record.slot >= 0) model.seal.holds[record.context_id][record.slot]--;
      record.slot = -1;
    end
  endfunction

  // A write seen on E TX may finish a release, which frees its slot's hold
  function void observe_enclave_write();
    for (int i = closed.size() - 1; i >= 0; i--) begin
      gva_tb_in_record record = closed[i];
      if (record.accepted && record.slot >= 0 && !record.uncertain && !release_pending(record)) begin
        model.seal.holds[record.context_id][record.slot]--;
        record.slot = -1;
      end
    end
    settle_releases();
    prune_closed();
  endfunction

  // Forget closed records that have finished
  function void prune_closed();
    for (int i = closed.size() - 1; i >= 0; i--) begin
      gva_tb_in_record record = closed[i];
      if (model.cycle - record.close_cycle > IN_VERIFY_SETTLE && !release_pending(record) &&
          !(record.accepted && record.slot >= 0))
        closed.delete(i);
    end
  endfunction

  // Hold count of a slot; known is cleared while a record may be in verify or may have handed
  // its release to the TX queue
  function int hold_count(int context_id, int slot, output bit known);
    known = 1;
    settle_releases();
    foreach (closed[i]) begin
      gva_tb_in_record record = closed[i];
      if (record.context_id != context_id) continue;
      if (!record.accepted && model.cycle - record.close_cycle < IN_VERIFY_SETTLE) known = 0;
      if (record.uncertain && release_pending(record)) known = 0;
      if (release_waits(record) && record.slot >= 0 &&
          (!release_blocked || release_phase(record) != RELEASE_WAITING))
        known = 0;
    end
    return model.seal.holds[context_id][slot];
  endfunction

  // Drop every record of a context whose release has not started. A release that has started
  // completes, or ends with nullify, so its TLPs may or may not leave.
  function void discard_context(int context_id, bit link_down);
    gva_tb_in_window window = windows[context_id];
    int certain = 0;
    int possible = 0;
    settle_releases();
    for (int i = open.size() - 1; i >= 0; i--) begin
      if (open[i].context_id == context_id) begin
        certain++;
        open.delete(i);
      end
    end
    foreach (closed[i]) begin
      gva_tb_in_record record = closed[i];
      longint age = model.cycle - record.close_cycle;
      bit dropped;
      if (record.context_id != context_id) continue;

      // A record in verify or anti-replay may or may not update the window
      if (age < IN_VERIFY_SETTLE && record.accepted) begin
        window.accepted.delete(record.counter);
        window.uncertain[record.counter] = 1;
      end
      if (!record.accepted || !release_pending(record) || record.uncertain) continue;

      // A release in the TX queue has finished and still leaves, unless the link flushes it
      if (record.finished && !link_down) continue;
      if (link_down) begin
        dropped = release_blocked && !release_started(record);
      end else if (release_blocked) begin
        dropped = age + IN_KEY_PORT_MARGIN < IN_RELEASE_EARLIEST ||
            release_phase(record) == RELEASE_WAITING;
      end else begin
        dropped = 0;
      end
      record.uncertain = 1;
      model.scoreboard.write_required[SIDE_E][record.releases[0].write_index] = 0;
      if (record.slot >= 0) model.seal.holds[context_id][record.slot]--;
      record.slot = -1;
      for (int b = 0; b < IN_RECORD_BYTES; b++) released_unknown[record.destination+64'(b)] = 1;
      if (dropped) begin
        // A piece of this release that still leaves fails the comparison
        foreach (record.releases[k]) begin
          record.releases[k].tlp.header = '1;
          record.releases[k].optional = 1;
        end
        certain++;
      end else begin
        foreach (record.releases[k]) record.releases[k].optional = 1;
        possible++;
      end
    end
    if (link_down) begin
      model.counter_slack[SIDE_H][EVENT_ZEROIZE_DISCARD] += certain + possible;
      model.counter_slack[SIDE_H][EVENT_LINK_DOWN_DROP] += certain + possible;
    end else begin
      for (int k = 0; k < certain; k++) model.count(SIDE_H, EVENT_ZEROIZE_DISCARD);
      model.counter_slack[SIDE_H][EVENT_ZEROIZE_DISCARD] += possible;
    end
    model.seal.drop_slack[context_id] += certain + possible;
    if (certain + possible > 0) model.log_unknown(SIDE_H);
  endfunction

  // Zeroize through the key port, called by a test right after the transfer
  function void zeroize(int context_id);
    discard_context(context_id, 0);
  endfunction

  function void link_change(int side, bit up);
    if (up) return;
    if (side == SIDE_E) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) discard_context(c, 1);
    end else begin
      foreach (open[i]) begin
        model.count(SIDE_H, EVENT_LINK_DOWN_DROP);
        count_context_drop(open[i].context_id, 0);
      end
      if (open.size() > 0) model.log_unknown(SIDE_H);
      open.delete();
    end
  endfunction

  // Register writes of side E that the window model follows
  function void register_write(bit [13:0] address, bit [31:0] data, bit [31:0] enables);
    int c = int'(address[9:6]);
    bit [63:0] mark;
    bit [63:0] value;
    bit known;
    bit seen;
    gva_tb_in_record racing[$];
    if (address < 14'h2800 || address >= 14'h2C00 || address[5:0] != 6'(CTX_REPLAY_MARK_HI)) return;
    seen = window_seen(windows[c], mark, known);
    if (!known) test_error($sformatf("mark restore of context %0d with an open window", c));
    value = {data & enables, model.seal.replay_mark_low_held[c]};

    // Records accepted shortly before the restore, at or below its value, would be replays if
    // the restore executed first; the mark is then judged without them
    foreach (closed[i]) begin
      gva_tb_in_record record = closed[i];
      if (record.context_id != c || !record.accepted || record.uncertain) continue;
      if (model.cycle - record.close_cycle >= IN_RESTORE_RACE || release_started(record)) continue;
      if (record.counter <= value) racing.push_back(record);
    end
    foreach (racing[i]) windows[c].accepted.delete(racing[i].counter);
    seen = window_seen(windows[c], mark, known);
    foreach (racing[i]) windows[c].accepted[racing[i].counter] = 1;
    if (seen && value <= mark) return;
    windows[c].restored = 1;
    windows[c].restored_mark = value;
    foreach (racing[i]) open_restore_race(c, racing[i]);
  endfunction

  // The outcome of a record that raced a restore is open: it may have been accepted and
  // released, or refused as a replay
  function void open_restore_race(int c, gva_tb_in_record record);
    windows[c].accepted.delete(record.counter);
    windows[c].uncertain[record.counter] = 1;
    record.uncertain = 1;
    model.scoreboard.write_required[SIDE_E][record.releases[0].write_index] = 0;
    foreach (record.releases[k]) record.releases[k].optional = 1;
    if (record.slot >= 0) model.seal.holds[c][record.slot]--;
    record.slot = -1;
    for (int b = 0; b < IN_RECORD_BYTES; b++) released_unknown[record.destination+64'(b)] = 1;
    model.counter_slack[SIDE_H][EVENT_REPLAY]++;
    model.seal.replay_slack[c]++;
    model.log_unknown(SIDE_H);
    restore_races++;
  endfunction

  // Register reads of side E that depend on the hold buffers or on open outcomes
  function bit register_read(bit [13:0] address, inout bit [31:0] care, output bit [31:0] value);
    int c = int'(address[9:6]);
    bit [63:0] mark;
    bit known;
    bit seen;
    value = '0;
    care  = '1;
    if (address == HOLD_STATUS) begin
      // Closed records hold their buffers until released and scrubbed
      settle_releases();
      prune_closed();
      value = 32'(IN_HOLD_BUFFERS - open.size());
      foreach (closed[i])
      if (model.cycle - closed[i].close_cycle < IN_VERIFY_SETTLE || release_pending(closed[i]))
        care = '0;
      foreach (open[i]) if (timeout_open(open[i])) care = '0;
      return 1;
    end
    if (address == QUARANTINE_STATUS) begin
      value = {16'h0, model.seal.quarantine};
      for (int q = 0; q < NUM_CONTEXTS; q++) if (quarantine_changing(q)) care[q] = 0;
      return 1;
    end
    if (address >= 14'h2000 && address < 14'h2400 && address[5:0] == 6'(CTX_HOLDS)) begin
      void'(hold_count(c, 0, known));
      if (known) return 0;
      care = '0;
      return 1;
    end
    if (address >= 14'h2800 && address < 14'h2C00 &&
        address[5:0] inside {6'(CTX_REPLAY_MARK_LO), 6'(CTX_REPLAY_MARK_HI), 6'(CTX_REPLAY_STATUS)}) begin
      seen = window_seen(windows[c], mark, known);
      if (known) return 0;
      care = '0;
      return 1;
    end
    return 0;
  endfunction

  // Every released byte in the enclave memory
  function void check_memory(gva_tb_memory memory);
    int wrong = 0;
    int checked = 0;
    foreach (released_bytes[address]) begin
      if (released_unknown.exists(address)) continue;
      checked++;
      if (memory.read_byte(address) !== released_bytes[address]) begin
        if (wrong < 4)
          $display("[%0t] enclave memory at %h is %02h, expected %02h", $time, address,
                   memory.read_byte(address), released_bytes[address]);
        wrong++;
      end
    end
    model.scoreboard.check(wrong == 0, $sformatf(
                           "enclave memory: %0d of %0d released bytes differ", wrong, checked));
  endfunction

  function void report();
    $display("[%0t] inbound model: %0d records closed, %0d released, %0d tag failures, %0d replays, %0d pieces dropped, %0d open",
             $time, records_closed, records_released, records_failed, records_replayed,
             pieces_dropped, open.size());
    foreach (open[i])
    $display("[%0t] inbound model: open record of context %0d index %0d, data %b, metadata %0d, since %0d",
             $time, open[i].context_id, open[i].record_index, open[i].granules,
             open[i].have_metadata, open[i].first_cycle);
  endfunction
endclass
