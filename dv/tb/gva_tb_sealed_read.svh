// Sealed-read model and host completion shaping

localparam int SR_RECORD_BYTES = 256;
localparam int SR_METADATA_BYTES = 32;
localparam int SR_GROUP_RECORDS = 8;
localparam int SR_SMALL_GROUP_RECORDS = 4;
localparam bit [15:0] SR_HOST_COMPLETER = 16'h0200;

// A finished sealed read is forgotten this many cycles after its last host completion
localparam int SR_FORGET_CYCLES = 1000;

// Cycles within which a record's tag check follows its data, or its slot hold ends after the read
localparam int SR_CHECK_MARGIN = 100;

// Sealed reads in progress at once, and metadata groups in flight or waiting over all of them
localparam int SR_READS_IN_PROGRESS = 4;
localparam int SR_GROUPS_IN_FLIGHT = 4;

// Fault that the host puts on a metadata or data read
typedef enum int {
  SR_FAULT_POISON,
  SR_FAULT_UR,
  SR_FAULT_CA,
  SR_FAULT_SILENT
} sr_fault_e;

// Order in which host completions are returned to the bridge
typedef enum int {
  SR_ORDER_ARRIVAL,
  SR_ORDER_RANDOM,
  SR_ORDER_INTERLEAVE
} sr_order_e;

typedef class gva_tb_sr_request;

// Record as the enclave sealed it, and the host addresses it is placed at
class gva_tb_sealed_record;
  int context_id;
  bit [63:0] index;
  bit [255:0] key;
  bit [31:0] salt;
  bit [63:0] counter;
  bit [31:0] epoch;
  logic [7:0] plaintext[SR_RECORD_BYTES];
  logic [7:0] ciphertext[SR_RECORD_BYTES];
  logic [127:0] tag;
  logic [7:0] metadata[SR_METADATA_BYTES];
  bit [63:0] data_address;
  bit [63:0] metadata_address;
endclass

// Planned fault, used once by the first host read of its record
class gva_tb_sr_fault;
  bit metadata;
  bit [63:0] record_index;
  sr_fault_e kind;
endclass

// One record touched by a sealed read; bytes are counted from the request's first DW
class gva_tb_sr_record;
  bit [63:0] index;
  bit [63:0] data_address;
  bit [63:0] metadata_address;
  int first_byte;
  int end_byte;
  int metadata_read;
  int data_reads[$];
  longint arrival_cycle;

  // Key slot that the record's epoch selects, and its hold on it in CTX_HOLDS
  bit [31:0] epoch;
  int slot = -1;
  bit holding;
  longint hold_cycle;
endclass

// Host read that a sealed read is expected to issue
class gva_tb_sr_host_read;
  gva_tb_sr_request owner;
  bit metadata;
  int first_record;
  int record_count;
  int half = -1;
  bit [63:0] address;
  int bytes;
  bit issued;
  bit [7:0] tag;
  int received;
  bit finished;
  bit silent;
  longint finish_cycle;
  gva_tb_sub tag_entry;
endclass

// Enclave read of a sealed segment, from request to final completion
class gva_tb_sr_request;
  gva_tb_tlp request;
  int context_id;
  bit [63:0] lower;
  gva_tb_read read;
  gva_tb_sr_record records[$];
  gva_tb_sr_host_read host_reads[$];
  int required_writes;
  int fail_record = -1;
  event_e fail_event;
  longint done_cycle;

  // First cycle in which the model has seen the final completion on E TX
  longint end_cycle;

  // Cycle in which H TX had settled after the end, so that nothing issued before it can still wait
  longint settle_cycle;
endclass

// Completions of one host read waiting in the shaping pool
class gva_tb_sr_pending;
  bit [7:0] tag;
  bit data_read;
  longint since;
  gva_tb_tlp completions[$];
endclass

class gva_tb_sealed_read;
  gva_tb_model model;
  gva_tb_memory host_memory;
  gva_tb_sr_request requests[$];
  gva_tb_sr_fault faults[$];

  // Completion shaping of every host read while the order is not SR_ORDER_ARRIVAL. Random order
  // releases one completion of a random read with release_pct chance a cycle; the oldest read is
  // released once it has waited hold_cycles. Interleave pairs data reads line by line. A
  // completion covers more than one RCB unit, up to the host's max payload size, with merge_pct.
  sr_order_e order = SR_ORDER_ARRIVAL;
  int release_pct = 10;
  int hold_cycles = 300;
  int merge_pct = 0;
  gva_tb_sr_pending pool[$];

  // Check of an ended read that needs H TX samples from the test, off at 0. A host read of the
  // read was surely issued after its end when its tag index was freed after the final completion
  // left E TX, or when it leaves after H TX has settled: settle_cycles cycles in a row, all after
  // that completion, of H TX ready with nothing offered, a free NPH credit and no write toward
  // the host waiting. Any read queued toward H TX by then would have been offered.
  int settle_cycles;
  int host_idle_run;
  longint tag_freed[32];
  int reads_settled;
  int after_end;
  longint latest_after_end;

  // Totals for the test report
  int reads_seen;
  int reads_failing;
  int records_seen;
  int host_reads_seen;
  int completions_reordered;
  int interleaved_pairs;
  int faults_applied;
  int most_outstanding;
  int most_requests_open;
  int most_groups_open;
  int ambiguous;

  // Failing reads by the case that ends each one
  int reads_ended[16];

  // Set while the records of a read that entered during a host link down are judged
  bit judging_open;

  function new(gva_tb_model model);
    this.model = model;
    reset();
  endfunction

  function void reset();
    requests.delete();
    faults.delete();
    pool.delete();
    host_idle_run = 0;
    foreach (tag_freed[i]) tag_freed[i] = 0;
  endfunction

  // Report a stimulus whose outcome the specification leaves open; the test must avoid it
  function void test_error(string what);
    ambiguous++;
    model.scoreboard.check(0, $sformatf("testbench: sealed-read outcome left open, %s", what));
  endfunction

  // Addresses of a record from the enclave's LUT and metadata settings
  function bit [63:0] record_address(bit [63:0] record_index);
    int segment_log2 = int'(model.lut_size[SIDE_E]) - 7;
    bit [63:0] segment_mask = (64'h1 << segment_log2) - 1;
    bit [63:0] offset = record_index * SR_RECORD_BYTES;
    int segment = int'((offset >> segment_log2) & 64'h3F);
    return ({model.segment_base[SIDE_E][segment], 12'h000} & ~segment_mask) | (offset & segment_mask);
  endfunction

  function bit [63:0] metadata_address(bit [63:0] record_index);
    bit [63:0] mask = (64'h1 << model.metadata_size) - 1;
    return (model.metadata_base & ~mask) | ((64'(SR_METADATA_BYTES) * record_index) & mask);
  endfunction

  // Seal a record with the given key state; addresses follow the current settings
  function gva_tb_sealed_record seal_record(int context_id, bit [63:0] record_index,
                                            logic [7:0] plaintext[SR_RECORD_BYTES],
                                            bit [255:0] key, bit [31:0] salt,
                                            bit [63:0] counter, bit [31:0] epoch);
    gva_tb_sealed_record record = new();
    record.context_id = context_id;
    record.index = record_index;
    record.key = key;
    record.salt = salt;
    record.counter = counter;
    record.epoch = epoch;
    record.plaintext = plaintext;
    gcm_seal_record(key, salt, counter, record_index, 4'(context_id), epoch, plaintext,
                    record.ciphertext, record.tag);
    gcm_metadata(counter, epoch, record.tag, record.metadata);
    record.data_address = record_address(record_index);
    record.metadata_address = metadata_address(record_index);
    return record;
  endfunction

  // Write a record's ciphertext and metadata into host memory and the model's image of it
  function void place(gva_tb_sealed_record record);
    for (int i = 0; i < SR_RECORD_BYTES; i++)
    write_host(record.data_address + 64'(i), record.ciphertext[i]);
    for (int i = 0; i < SR_METADATA_BYTES; i++)
    write_host(record.metadata_address + 64'(i), record.metadata[i]);
  endfunction

  function void write_host(bit [63:0] address, bit [7:0] value);
    host_memory.write_byte(address, value);
    model.shadow[SIDE_H].write_byte(address, value);
  endfunction

  // Plan a fault on the next metadata or data read of a record
  function void add_fault(bit metadata, bit [63:0] record_index, sr_fault_e kind);
    gva_tb_sr_fault fault = new();
    fault.metadata = metadata;
    fault.record_index = record_index;
    fault.kind = kind;
    faults.push_back(fault);
  endfunction

  // Change the completion order; the pool is emptied in arrival order first
  function void set_order(sr_order_e value, int chance = 10, int hold = 300, int merge = 0);
    while (pool.size() > 0) release_all(0);
    order = value;
    release_pct = chance;
    hold_cycles = hold;
    merge_pct = merge;
  endfunction

  // Key slot that opens a record of some epoch, or -1 for a tag failure
  function int select_slot(int context_id, bit [31:0] epoch);
    gva_tb_seal_context state = model.seal.ctx[context_id];
    int slot;
    int grace;
    if (state.salt_send == state.salt_receive) return -1;
    if (epoch == state.epoch) begin
      slot = int'(state.active);
    end else if (epoch == state.epoch - 1 && state.grace_on) begin
      grace = model.inbound.grace_state(context_id);
      if (grace == 2) test_error($sformatf("context %0d read of the previous epoch near grace end",
                                           context_id));
      if (grace == 0) return -1;
      slot = int'(!state.active);
    end else begin
      return -1;
    end
    if (state.slot_loading[slot])
      test_error($sformatf("context %0d read while slot %0d is loading", context_id, slot));
    if (!state.slot_valid[slot]) return -1;
    return slot;
  endfunction

  // Enclave read of a sealed segment taken on side E RX
  function void request(gva_tb_tlp tlp, int context_id, bit [63:0] offset, int window_log2);
    gva_tb_sr_request sr = new();
    gva_tb_read read = new();
    gva_tb_cpl_expect item = new();
    int len = tlp.length_dw();
    int group_records = (model.cfg[SIDE_H].mrrs_bytes() <= 128) ? SR_SMALL_GROUP_RECORDS :
        SR_GROUP_RECORDS;
    bit halves = model.cfg[SIDE_H].mrrs_bytes() < SR_RECORD_BYTES;
    bit [63:0] first_index;
    bit [63:0] last_index;

    // Host link down: one Completer Abort when the read reaches the tag allocator while the link
    // is down, as for a plain read, or the read goes ahead when it is still in the NP ingress queue
    // once the link is back
    bit entered_down = !model.cfg[SIDE_H].link_up || model.link_rising(SIDE_H);
    if (entered_down) begin
      model.counter_slack[SIDE_E][EVENT_UR_SENT]++;
      model.counter_slack[SIDE_E][EVENT_CPL_TIMEOUT]++;
      model.log_unknown(SIDE_E);
    end
    if (window_log2 > 41)
      test_error($sformatf("sealed read through a LUT window of 2^%0d bytes", window_log2));
    if (model.metadata_size < 8)
      test_error($sformatf("sealed read with a metadata region of 2^%0d bytes", model.metadata_size));
    reads_seen++;

    // Expected completions, compared byte by byte from the request's first DW
    read.source = SIDE_E;
    read.egress = SIDE_H;
    read.request = tlp;
    read.translated = tlp.address;
    read.length_bytes = len * 4;
    read.start_offset = tlp.first_byte_offset();
    read.total_bytes = tlp.request_bytes();
    read.dw_covered = new[len];
    read.required_writes = model.scoreboard.writes_entered[SIDE_H];
    read.may_abort = entered_down;
    for (int i = 0; i < read.length_bytes; i++) read.data.push_back(8'h00);
    sr.request = tlp;
    sr.context_id = context_id;
    sr.lower = offset & ((64'h1 << (window_log2 - 1)) - 1);
    sr.read = read;
    sr.required_writes = read.required_writes;

    // Records, metadata groups and data reads in address order
    first_index = (sr.lower + 64'(read.start_offset)) / SR_RECORD_BYTES;
    last_index = (sr.lower + 64'(read.start_offset + read.total_bytes - 1)) / SR_RECORD_BYTES;
    for (bit [63:0] index = first_index; index <= last_index; index++) begin
      gva_tb_sr_record record = new();
      longint from = longint'(index * SR_RECORD_BYTES) - longint'(sr.lower);
      longint till = from + SR_RECORD_BYTES;
      if (from < read.start_offset) from = read.start_offset;
      if (till > read.start_offset + read.total_bytes) till = read.start_offset + read.total_bytes;
      record.index = index;
      record.data_address = record_address(index);
      record.metadata_address = metadata_address(index);
      record.first_byte = int'(from);
      record.end_byte = int'(till);
      if (index == first_index || index % group_records == 0) begin
        gva_tb_sr_host_read group = new();
        group.owner = sr;
        group.metadata = 1;
        group.first_record = sr.records.size();
        group.address = record.metadata_address;
        sr.host_reads.push_back(group);
      end
      record.metadata_read = sr.host_reads.size() - 1;
      while (!sr.host_reads[record.metadata_read].metadata) record.metadata_read--;
      sr.host_reads[record.metadata_read].record_count++;
      sr.host_reads[record.metadata_read].bytes += SR_METADATA_BYTES;
      for (int h = 0; h < (halves ? 2 : 1); h++) begin
        gva_tb_sr_host_read data = new();
        data.owner = sr;
        data.first_record = sr.records.size();
        data.record_count = 1;
        data.half = halves ? h : -1;
        data.bytes = halves ? SR_RECORD_BYTES / 2 : SR_RECORD_BYTES;
        data.address = record.data_address + 64'(h * data.bytes);
        record.data_reads.push_back(sr.host_reads.size());
        sr.host_reads.push_back(data);
      end
      sr.records.push_back(record);
      records_seen++;
    end

    // Verdict of each record from the host image as it stands
    judging_open = entered_down;
    foreach (sr.records[r]) judge(sr, r);
    judging_open = 0;
    item.kind = EXPECT_READ;
    item.side = SIDE_E;
    item.request = tlp;
    item.read = read;
    if (entered_down)
      item.required_writes = model.scoreboard.writes_before(SIDE_E, tlp.sop_cycle - CROSS_SIDE_MARGIN);
    model.scoreboard.expect_completion(item);
    requests.push_back(sr);
  endfunction

  // Tag check of one record: decrypt with the independent GCM, seal again and compare the tag
  function void judge(gva_tb_sr_request sr, int r);
    gva_tb_sr_record record = sr.records[r];
    gva_tb_seal_context state = model.seal.ctx[sr.context_id];
    logic [7:0] ciphertext[SR_RECORD_BYTES];
    logic [7:0] plaintext[SR_RECORD_BYTES];
    logic [7:0] resealed[SR_RECORD_BYTES];
    logic [127:0] tag;
    logic [127:0] tag_seen;
    bit [63:0] counter;
    bit [31:0] epoch;
    bit passed = 0;
    int slot;
    for (int i = 0; i < SR_RECORD_BYTES; i++)
    ciphertext[i] = model.shadow[SIDE_H].read_byte(record.data_address + 64'(i));
    for (int i = 0; i < 8; i++)
    counter[8*i+:8] = model.shadow[SIDE_H].read_byte(record.metadata_address + 64'(i));
    for (int i = 0; i < 4; i++)
    epoch[8*i+:8] = model.shadow[SIDE_H].read_byte(record.metadata_address + 64'(8 + i));
    for (int i = 0; i < 16; i++)
    tag_seen[127-8*i-:8] = model.shadow[SIDE_H].read_byte(record.metadata_address + 64'(16 + i));
    slot = select_slot(sr.context_id, epoch);
    record.epoch = epoch;
    record.slot = slot;
    if (model.seal.quarantine[sr.context_id]) begin
      fail(sr, r, EVENT_SEALED_DROP);
      return;
    end
    if (slot >= 0) begin
      gcm_seal_record(state.key[slot], state.salt_send, counter, record.index, 4'(sr.context_id),
                      epoch, ciphertext, plaintext, tag);
      gcm_seal_record(state.key[slot], state.salt_send, counter, record.index, 4'(sr.context_id),
                      epoch, plaintext, resealed, tag);
      passed = tag === tag_seen;
    end
    if (!passed) begin
      fail(sr, r, EVENT_TAG_FAIL);
      return;
    end
    for (int b = record.first_byte; b < record.end_byte; b++)
    sr.read.data[b] = plaintext[int'((sr.lower + 64'(b)) % SR_RECORD_BYTES)];
  endfunction

  // First failing record of a read: one Completer Abort, and its event counted once
  function void fail(gva_tb_sr_request sr, int r, event_e event_id);
    int c = sr.context_id;

    // A read that entered while the host link was down may end with a Completer Abort before any
    // record is checked, so the record's case may go uncounted
    if (judging_open) begin
      if (sr.fail_record < 0 || r < sr.fail_record) begin
        sr.fail_record = r;
        sr.fail_event = event_id;
        sr.read.abort_at = sr.records[r].first_byte;
      end
      model.counter_slack[SIDE_E][event_id]++;
      model.log_unknown(SIDE_E);
      if (event_id == EVENT_TAG_FAIL) begin
        model.seal.tag_fail_slack[c]++;
        model.seal.quarantine_slack[c]++;
        if (model.seal.quarantine_threshold != 0 &&
            model.seal.quarantine_fails[c] + 1 >= model.seal.quarantine_threshold)
          test_error($sformatf("read of context %0d one failure from quarantine while the host link is down",
                               c));
      end else begin
        model.seal.drop_slack[c]++;
      end
      return;
    end

    // Count a read's case once. A later record with the same case counts nothing and moves the
    // abort to the earlier record. Two different cases leave open which record ends the read.
    if (sr.fail_record >= 0) begin
      if (event_id == sr.fail_event) begin
        if (r < sr.fail_record) begin
          sr.fail_record = r;
          sr.read.abort_at = sr.records[r].first_byte;
        end
        return;
      end
      test_error($sformatf("records %0d and %0d of one read fail with different cases",
                           sr.fail_record, r));
      if (r > sr.fail_record) return;
    end
    if (sr.fail_record < 0) begin
      reads_failing++;
      reads_ended[event_id]++;
    end
    sr.fail_record = r;
    sr.fail_event = event_id;
    sr.read.abort_at = sr.records[r].first_byte;
    model.log_unknown(SIDE_E);
    if (event_id != EVENT_CPL_TIMEOUT) model.count(SIDE_E, event_id);
    case (event_id)
      EVENT_TAG_FAIL: begin
        if (model.seal.tag_fail_count[c] != '1) model.seal.tag_fail_count[c]++;
        if (model.seal.quarantine_fails[c] != '1) model.seal.quarantine_fails[c]++;
        if (model.seal.quarantine_threshold != 0 &&
            model.seal.quarantine_fails[c] >= model.seal.quarantine_threshold &&
            !model.seal.quarantine[c]) begin
          model.seal.quarantine[c] = 1;
          model.inbound.windows[c].quarantine_cycle = model.cycle;
          model.seal.raise_event(SEAL_EVENT_QUARANTINE_ENTERED);
        end
      end
      EVENT_SEALED_DROP: begin
        if (model.seal.drop_count[c] != '1) model.seal.drop_count[c]++;
      end
      EVENT_CPL_TIMEOUT: begin
        // As for plain reads, the side that counts a timeout is left open
        model.counter_slack[SIDE_E][EVENT_CPL_TIMEOUT]++;
        model.counter_slack[SIDE_H][EVENT_CPL_TIMEOUT]++;
        model.log_unknown(SIDE_H);
      end
      default: begin
        // Whether an aborted read also counts as a dropped TLP of the context is left open
        model.seal.drop_slack[c]++;
        model.log_unknown(SIDE_H);
      end
    endcase
  endfunction

  // Does an address belong to sealed reads: the metadata region or a record being read
  function bit sealed_address(bit [63:0] address);
    bit [63:0] mask = (64'h1 << model.metadata_size) - 1;
    if (model.metadata_size >= 8 && (address & ~mask) == (model.metadata_base & ~mask)) return 1;
    foreach (requests[i])
    foreach (requests[i].records[r])
    if (address >= requests[i].records[r].data_address &&
        address < requests[i].records[r].data_address + SR_RECORD_BYTES)
      return 1;
    return 0;
  endfunction

  // Read on side H TX; return 1 when it belongs to a sealed read, and answer it
  function bit observe_host_read(gva_tb_tlp tlp);
    gva_tb_scoreboard board = model.scoreboard;
    gva_tb_sr_host_read read = null;
    gva_tb_sr_request sr;
    gva_tb_sr_record record;
    int bytes = tlp.length_dw() * 4;

    // Reads of one record by two requests look alike, so prefer one that may be issued now, then
    // one of a read that has not ended. Skip host reads that a link down closed. An ended read
    // stays in the list for a while with its unissued reads, so that a late issue is caught.
    for (int pass = 0; pass < 3 && read == null; pass++) begin
      foreach (requests[i]) begin
        foreach (requests[i].host_reads[k]) begin
          gva_tb_sr_host_read candidate = requests[i].host_reads[k];
          if (read == null && !candidate.issued && !candidate.finished &&
              candidate.address == tlp.address && candidate.bytes == bytes &&
              (pass == 2 || (pass == 1 && !requests[i].read.done) || may_issue(candidate, tlp)))
            read = candidate;
        end
      end
    end
    if (read == null) begin
      if (!sealed_address(tlp.address)) return 0;
      board.check(0, $sformatf("side 1 TX sealed-read host read matches no metadata group or record: %s",
                               tlp.describe()));
      respond(null, tlp);
      return 1;
    end
    sr = read.owner;
    record = sr.records[read.first_record];
    host_reads_seen++;

    // Header, tag and issue order
    board.check(tlp.requester_id == model.cfg[SIDE_H].bdf && !tlp.ep && tlp.first_be == 4'hF &&
                tlp.last_be == 4'hF, $sformatf(
                "side 1 TX sealed-read %s read header %s", read.metadata ? "metadata" : "data",
                tlp.describe()));
    board.check_tag_free(SIDE_H, tlp);
    if (!read.metadata) begin
      gva_tb_sr_host_read group = sr.host_reads[record.metadata_read];
      board.check(group.finished, $sformatf(
                  "side 1 TX data read of record %0d before its metadata group arrived: %s",
                  record.index, tlp.describe()));
    end
    if (read.half == 1) begin
      gva_tb_sr_host_read first = sr.host_reads[record.data_reads[0]];
      board.check(first.finished, $sformatf(
                  "side 1 TX second half of record %0d before the first half arrived: %s",
                  record.index, tlp.describe()));
      board.check(tlp.tag == first.tag, $sformatf(
                  "side 1 TX second half of record %0d with tag %02h, first half had %02h",
                  record.index, tlp.tag, first.tag));
    end
    if (board.order_check[SIDE_H])
      board.check(board.writes_done[SIDE_H] >= sr.required_writes, $sformatf(
                  "side 1 sealed-read host read %s passed a posted write (%0d of %0d written)",
                  tlp.describe(), board.writes_done[SIDE_H], sr.required_writes));
    check_queue_order(sr.request, tlp);
    check_ended(read, tlp);
    if (!read.metadata && read.half != 1) check_record_order(read, tlp);

    // The slot is looked up when the data read is issued; the model looked it up at the request.
    // A read that a zeroize has left free to abort needs no second look.
    if (!read.metadata && read.half != 1 && !sr.read.may_abort &&
        select_slot(sr.context_id, record.epoch) != record.slot)
      test_error($sformatf("context %0d key state changed between a read and its data read of record %0d",
                           sr.context_id, record.index));
    read.issued = 1;
    read.tag = tlp.tag;
    if (read.metadata) check_groups(tlp);
    if (!read.metadata && record.slot >= 0 && !record.holding) begin
      model.seal.holds[sr.context_id][record.slot]++;
      record.holding = 1;
      record.hold_cycle = model.cycle;
    end
    begin
      int outstanding = 0;
      foreach (requests[i])
      foreach (requests[i].host_reads[k])
      if (requests[i].host_reads[k].issued && !requests[i].host_reads[k].finished) outstanding++;
      if (outstanding > most_outstanding) most_outstanding = outstanding;
    end

    // Hold the tag index in the scoreboard so that plain reads see it in use
    read.tag_entry = new();
    read.tag_entry.address = tlp.address;
    read.tag_entry.requester_id = tlp.requester_id;
    read.tag_entry.tag = tlp.tag;
    board.subs[SIDE_H].push_back(read.tag_entry);
    respond(read, tlp);
    return 1;
  endfunction

  // Is a sealed read surely in progress: not ended, not failed and with a host read still to issue
  function bit surely_open(gva_tb_sr_request sr);
    if (sr.read.done || sr.read.may_abort || sr.fail_record >= 0) return 0;
    foreach (sr.host_reads[k]) if (!sr.host_reads[k].issued) return 1;
    return 0;
  endfunction

  // A host read of a later read leaves only after that read left the NP queue, which a sealed read
  // does while fewer than four sealed reads are in progress, and a plain read behind at most four
  function void check_queue_order(gva_tb_tlp later, gva_tb_tlp host_read);
    int earlier = 0;
    int limit = SR_READS_IN_PROGRESS;
    foreach (requests[i]) if (requests[i].request == later) limit = SR_READS_IN_PROGRESS - 1;
    foreach (requests[i])
    if (requests[i].request.sop_cycle < later.sop_cycle && surely_open(requests[i])) earlier++;
    model.scoreboard.check(earlier <= limit, $sformatf(
                           "side 1 TX %s while %0d earlier sealed reads are in progress, at most %0d allowed",
                           host_read.describe(), earlier, limit));
  endfunction

  // No host read of a sealed read that has ended. A read that passed has none left to issue. After
  // a Completer Abort a host read issued before the end may still wait in H TX, so only one whose
  // metadata group or first half arrived after the abort left E TX surely came too late, and with
  // the end check on, also one on a tag freed after that or one that follows a settled H TX.
  function void check_ended(gva_tb_sr_host_read read, gva_tb_tlp tlp);
    gva_tb_sr_request sr = read.owner;
    gva_tb_sr_record record = sr.records[read.first_record];
    gva_tb_sr_host_read needed = null;
    longint ended = (sr.end_cycle != 0) ? sr.end_cycle : model.cycle;
    bit late;
    if (!sr.read.done) return;
    if (read.half == 1) needed = sr.host_reads[record.data_reads[0]];
    else if (!read.metadata) needed = sr.host_reads[record.metadata_read];
    late = sr.read.abort_at < 0 && !sr.read.may_abort && !sr.read.error_seen;
    if (needed != null && needed.finished && needed.finish_cycle > ended) late = 1;
    model.scoreboard.check(!late, $sformatf(
                           "side 1 TX %s for the sealed read %s after it ended",
                           tlp.describe(), sr.request.describe()));
    if (settle_cycles > 0 && !late && sr.end_cycle != 0) begin
      bit reused = tag_freed[tlp.tag[4:0]] >= sr.end_cycle;
      bit settled = sr.settle_cycle != 0 && sr.settle_cycle < model.cycle;
      model.scoreboard.check(!reused && !settled, $sformatf(
                             "side 1 TX %s for the sealed read %s, ended by cycle %0d, was issued after its end: %s",
                             tlp.describe(), sr.request.describe(), sr.end_cycle,
                             reused ? $sformatf("its tag index was freed in cycle %0d",
                                                tag_freed[tlp.tag[4:0]]) :
                                      $sformatf("H TX had settled in cycle %0d", sr.settle_cycle)));
      after_end++;
      if (model.cycle - sr.end_cycle > latest_after_end)
        latest_after_end = model.cycle - sr.end_cycle;
    end
  endfunction

  // One H TX sample from the test: mark every ended read whose settling run started after its end
  function void host_tx_sample(bit idle);
    if (settle_cycles == 0) return;
    host_idle_run = idle ? host_idle_run + 1 : 0;
    if (host_idle_run < settle_cycles) return;
    foreach (requests[i]) begin
      gva_tb_sr_request sr = requests[i];
      if (sr.end_cycle != 0 && sr.settle_cycle == 0 &&
          model.cycle - longint'(host_idle_run) + 1 >= sr.end_cycle) begin
        sr.settle_cycle = model.cycle;
        reads_settled++;
      end
    end
  endfunction

  // Data reads of new records of one sealed read leave in record order
  function void check_record_order(gva_tb_sr_host_read read, gva_tb_tlp tlp);
    gva_tb_sr_request sr = read.owner;
    for (int r = read.first_record + 1; r < sr.records.size(); r++)
    if (sr.host_reads[sr.records[r].data_reads[0]].issued) begin
      model.scoreboard.check(0, $sformatf(
                             "side 1 TX data read %s of record %0d after that of record %0d of the same sealed read",
                             tlp.describe(), sr.records[read.first_record].index, sr.records[r].index));
      break;
    end
  endfunction

  // Metadata groups in flight or waiting for their records, over every sealed read in progress.
  // A group surely counts from its host read until each of its records has its data read out, and
  // groups of a read that has ended or failed are left out, because when they are let go is open.
  function void check_groups(gva_tb_tlp tlp);
    int groups = 0;
    foreach (requests[i]) begin
      gva_tb_sr_request sr = requests[i];
      if (sr.read.done || sr.read.may_abort || sr.fail_record >= 0) continue;
      foreach (sr.host_reads[k]) begin
        gva_tb_sr_host_read group = sr.host_reads[k];
        bit waiting = 0;
        if (!group.metadata || !group.issued) continue;
        for (int r = group.first_record; r < group.first_record + group.record_count; r++)
        if (!sr.host_reads[sr.records[r].data_reads[0]].issued) waiting = 1;
        if (!group.finished || waiting) groups++;
      end
    end
    if (groups > most_groups_open) most_groups_open = groups;
    model.scoreboard.check(groups <= SR_GROUPS_IN_FLIGHT, $sformatf(
                           "side 1 TX metadata read %s makes %0d groups in flight or waiting, at most %0d allowed",
                           tlp.describe(), groups, SR_GROUPS_IN_FLIGHT));
  endfunction

  function bit may_issue(gva_tb_sr_host_read read, gva_tb_tlp tlp);
    gva_tb_sr_request sr = read.owner;
    gva_tb_sr_record record = sr.records[read.first_record];
    gva_tb_sr_host_read first = sr.host_reads[record.data_reads[0]];
    if (sr.read.done) return 0;
    if (read.metadata) return 1;
    if (!sr.host_reads[record.metadata_read].finished) return 0;
    if (read.half == 1) return first.finished && first.tag == tlp.tag;
    return 1;
  endfunction

  function gva_tb_tlp new_completion(gva_tb_tlp request, bit [7:0] fmt_type);
    gva_tb_tlp cpl = new();
    cpl.fmt_type = fmt_type;
    cpl.tc = request.tc;
    cpl.attr = request.attr;
    cpl.requester_id = request.requester_id;
    cpl.tag = request.tag;
    cpl.completer_id = SR_HOST_COMPLETER;
    cpl.status = 3'(CPL_SC);
    return cpl;
  endfunction

  function gva_tb_sr_fault take_fault(gva_tb_sr_host_read read);
    foreach (faults[i]) begin
      gva_tb_sr_fault fault = faults[i];
      bit [63:0] first = read.owner.records[read.first_record].index;
      if (fault.metadata == read.metadata && fault.record_index >= first &&
          fault.record_index < first + 64'(read.record_count)) begin
        faults.delete(i);
        return fault;
      end
    end
    return null;
  endfunction

  // Completions of a host read, split at the RCB, with a planned fault
  function void respond(gva_tb_sr_host_read read, gva_tb_tlp request);
    gva_tb_side_cfg cfg = model.cfg[SIDE_H];
    int remaining = request.request_bytes();
    bit [63:0] current = request.address + 64'(request.first_byte_offset());
    bit [63:0] finish = current + 64'(remaining);
    bit [63:0] poison_at = '1;
    longint due = model.cycle + longint'($urandom_range(
        cfg.completion_delay_max, cfg.completion_delay_min
    ));
    gva_tb_sr_fault fault = (read != null) ? take_fault(read) : null;
    bit in_error = request.address >= cfg.error_base && request.address < cfg.error_limit;
    bit poison_all = 0;
    if (!cfg.link_up) return;

    // The responder's error window applies to sealed-read host reads as well
    if (fault == null && read != null && in_error) begin
      fault = new();
      fault.metadata = read.metadata;
      fault.record_index = read.owner.records[read.first_record].index;
      if (cfg.error_silent) fault.kind = SR_FAULT_SILENT;
      else if (cfg.error_status == 3'(CPL_UR)) fault.kind = SR_FAULT_UR;
      else if (cfg.error_status != 3'(CPL_SC)) fault.kind = SR_FAULT_CA;
      else if (cfg.error_poison) fault.kind = SR_FAULT_POISON;
      else fault = null;
      poison_all = fault != null && fault.kind == SR_FAULT_POISON;
    end
    if (fault != null && fault.kind == SR_FAULT_SILENT) begin
      faults_applied++;
      read.silent = 1;
      fail(read.owner, read.first_record, EVENT_CPL_TIMEOUT);
      return;
    end
    if (fault != null) begin
      faults_applied++;
      if (fault.kind != SR_FAULT_POISON) begin
        gva_tb_tlp cpl = new_completion(request, 8'h0A);
        cpl.status = (fault.kind == SR_FAULT_UR) ? 3'(CPL_UR) : 3'(CPL_CA);
        cpl.byte_count = 12'(remaining);
        cpl.lower_addr = current[6:0];
        cpl.length = 0;
        cpl.pack();
        deliver(cpl, due, read);
        fail(read.owner, read.first_record, EVENT_CPL_ERROR);
        return;
      end

      // Poison the completion that carries the record's first byte
      poison_at = read.metadata ? read.address + 64'(SR_METADATA_BYTES) * (fault.record_index -
          read.owner.records[read.first_record].index) : read.address;
    end
    while (remaining > 0) begin
      gva_tb_tlp cpl = new_completion(request, 8'h4A);
      bit [63:0] chunk_end = (current / 64'(cfg.rcb) + 1) * 64'(cfg.rcb);
      bit [63:0] first_dw = {current[63:2], 2'b00};
      int dwords;
      while (chunk_end < finish && chunk_end + 64'(cfg.rcb) - first_dw <= 64'(cfg.mps_bytes()) &&
             $urandom_range(99) < merge_pct)
        chunk_end += 64'(cfg.rcb);
      if (chunk_end > finish) chunk_end = finish;
      dwords = int'((chunk_end - first_dw + 3) / 4);
      cpl.byte_count = 12'(remaining);
      cpl.lower_addr = current[6:0];
      cpl.length = 10'(dwords);
      for (int i = 0; i < dwords; i++) begin
        bit [31:0] word;
        for (int b = 0; b < 4; b++) word[8*b+:8] = host_memory.read_byte(first_dw + 64'(4 * i + b));
        cpl.payload.push_back(word);
      end
      if (poison_at >= current && poison_at < chunk_end) begin
        int first = read.first_record;
        cpl.ep = 1;
        if (read.metadata) first += int'((current - read.address) / SR_METADATA_BYTES);
        fail(read.owner, first, EVENT_POISON_DROP);
      end
      if (poison_all) cpl.ep = 1;
      cpl.pack();
      deliver(cpl, due, read);
      remaining -= int'(chunk_end - current);
      current = chunk_end;
      due += 2;
    end
  endfunction

  // Completion toward H RX, straight or through the shaping pool
  function void deliver(gva_tb_tlp cpl, longint due, gva_tb_sr_host_read read);
    gva_tb_side_cfg cfg = model.cfg[SIDE_H];
    if (cfg.hold_completions) begin
      cfg.held.push_back(cpl);
    end else if (order == SR_ORDER_ARRIVAL) begin
      cfg.completions.push_back(cpl);
      cfg.completion_due.push_back(due);
    end else begin
      pool_add(cpl, read != null && !read.metadata);
    end
  endfunction

  function bit shaping();
    return order != SR_ORDER_ARRIVAL;
  endfunction

  // Completion of any host read kept for reordering, by its tag
  function void pool_add(gva_tb_tlp cpl, bit data_read);
    gva_tb_sr_pending entry;
    foreach (pool[i]) begin
      if (pool[i].tag == cpl.tag) begin
        pool[i].completions.push_back(cpl);
        return;
      end
    end
    entry = new();
    entry.tag = cpl.tag;
    entry.data_read = data_read;
    entry.since = model.cycle;
    entry.completions.push_back(cpl);
    pool.push_back(entry);
  endfunction

  function void send_now(gva_tb_tlp cpl);
    model.cfg[SIDE_H].completions.push_back(cpl);
    model.cfg[SIDE_H].completion_due.push_back(model.cycle);
  endfunction

  function void release_one(int i);
    send_now(pool[i].completions.pop_front());
    if (i != 0) completions_reordered++;
    if (pool[i].completions.size() == 0) pool.delete(i);
  endfunction

  function void release_all(int i);
    while (pool[i].completions.size() > 0) send_now(pool[i].completions.pop_front());
    pool.delete(i);
  endfunction

  // Two data reads released line by line: A0, B0, A1, B1 and so on
  function void interleave(int a, int b);
    gva_tb_sr_pending first = pool[a];
    gva_tb_sr_pending second = pool[b];
    while (first.completions.size() > 0 || second.completions.size() > 0) begin
      if (first.completions.size() > 0) send_now(first.completions.pop_front());
      if (second.completions.size() > 0) send_now(second.completions.pop_front());
    end
    interleaved_pairs++;
    for (int i = pool.size() - 1; i >= 0; i--)
    if (pool[i] == first || pool[i] == second) pool.delete(i);
  endfunction

  // Every cycle: release pooled completions, and forget finished reads
  function void tick();
    int data_entries[$];
    case (order)
      SR_ORDER_RANDOM: begin
        if (pool.size() > 0 && model.cycle - pool[0].since > hold_cycles) release_one(0);
        else if (pool.size() > 0 && $urandom_range(99) < release_pct)
          release_one($urandom_range(pool.size() - 1));
      end
      SR_ORDER_INTERLEAVE: begin
        for (int i = pool.size() - 1; i >= 0; i--) if (!pool[i].data_read) release_all(i);
        foreach (pool[i]) data_entries.push_back(i);
        if (data_entries.size() >= 2) interleave(data_entries[0], data_entries[1]);
        else if (pool.size() > 0 && model.cycle - pool[0].since > hold_cycles) release_all(0);
      end
      default: while (pool.size() > 0) release_all(0);
    endcase
    count_open();
    forget();
  endfunction

  // Sealed reads that have a host read out and no final completion yet
  function void count_open();
    int count = 0;
    foreach (requests[i]) begin
      bit started = 0;
      if (requests[i].read.done) continue;
      foreach (requests[i].host_reads[k]) if (requests[i].host_reads[k].issued) started = 1;
      count += started;
    end
    if (count > most_requests_open) most_requests_open = count;
  endfunction

  function void forget();
    for (int i = requests.size() - 1; i >= 0; i--) begin
      gva_tb_sr_request sr = requests[i];
      bit open = 0;
      if (!sr.read.done) continue;
      if (sr.end_cycle == 0) sr.end_cycle = model.cycle;

      // A host read that was never answered timed out, and its tag is free again
      foreach (sr.host_reads[k]) begin
        if (sr.host_reads[k].silent && !sr.host_reads[k].finished) begin
          sr.host_reads[k].finished = 1;
          release_tag(sr.host_reads[k]);
        end
      end
      foreach (sr.host_reads[k]) if (sr.host_reads[k].issued && !sr.host_reads[k].finished) open = 1;
      if (open) continue;
      if (sr.done_cycle == 0) begin
        sr.done_cycle = model.cycle;
        foreach (sr.records[r]) end_hold(sr, sr.records[r]);
      end
      if (model.cycle - sr.done_cycle > SR_FORGET_CYCLES) requests.delete(i);
    end
  endfunction

  // A record's slot hold ends at its tag check or when its read ends
  function void end_hold(gva_tb_sr_request sr, gva_tb_sr_record record);
    if (!record.holding) return;
    model.seal.holds[sr.context_id][record.slot]--;
    record.holding = 0;
    record.hold_cycle = model.cycle;
  endfunction

  // Is the slot hold count of a context fixed: no record of an open read may take or end a hold
  function bit holds_settled(int context_id);
    foreach (requests[i]) begin
      gva_tb_sr_request sr = requests[i];
      if (sr.context_id != context_id) continue;
      if (sr.done_cycle != 0 && model.cycle - sr.done_cycle < SR_CHECK_MARGIN) return 0;
      foreach (sr.records[r]) begin
        gva_tb_sr_record record = sr.records[r];
        bit data_issued = sr.host_reads[record.data_reads[0]].issued;
        bit metadata_in = sr.host_reads[record.metadata_read].finished;
        if (model.cycle - record.hold_cycle < SR_CHECK_MARGIN) return 0;
        if (sr.read.done) continue;
        if (metadata_in && !data_issued) return 0;
      end
    end
    return 1;
  endfunction

  // Zeroize of a context: a read in flight may pass or end with a Completer Abort at any record
  // whose tag check has not surely been made
  function void zeroize(int context_id);
    foreach (requests[i]) begin
      gva_tb_sr_request sr = requests[i];
      if (sr.context_id != context_id || sr.read.done) continue;
      sr.read.may_abort = 1;
      model.seal.tag_fail_slack[context_id]++;
      model.seal.quarantine_slack[context_id]++;
      model.counter_slack[SIDE_E][EVENT_TAG_FAIL]++;
      model.log_unknown(SIDE_E);
      if (model.seal.quarantine_threshold != 0 &&
          model.seal.quarantine_fails[context_id] + 1 >= model.seal.quarantine_threshold)
        test_error($sformatf("zeroize of context %0d under a read one failure from quarantine",
                             context_id));
    end
  endfunction

  // Register reads of side E that sealed reads leave open; return 1 with care cleared
  function bit register_read(bit [13:0] address, inout bit [31:0] care, output bit [31:0] value);
    int c = int'(address[9:6]);
    value = '0;
    if (address >= 14'h2000 && address < 14'h2400 && address[5:0] == 6'(CTX_HOLDS) &&
        !holds_settled(c)) begin
      care = '0;
      return 1;
    end
    return 0;
  endfunction

  function void release_tag(gva_tb_sr_host_read read);
    foreach (model.scoreboard.subs[SIDE_H][i])
    if (model.scoreboard.subs[SIDE_H][i] == read.tag_entry) begin
      model.scoreboard.subs[SIDE_H].delete(i);
      break;
    end
  endfunction

  // Completion on H RX; return 1 when it answers a sealed read's host read
  function bit completion(gva_tb_tlp tlp);
    gva_tb_sr_host_read read = null;
    gva_tb_sr_request sr;
    int bytes;
    foreach (requests[i])
    foreach (requests[i].host_reads[k]) begin
      gva_tb_sr_host_read candidate = requests[i].host_reads[k];
      if (read == null && candidate.issued && !candidate.finished && candidate.tag == tlp.tag &&
          tlp.requester_id == model.cfg[SIDE_H].bdf)
        read = candidate;
    end
    if (read == null) return 0;
    sr = read.owner;
    if (tlp.status != 3'(CPL_SC)) begin
      read.received = read.bytes;
    end else begin
      bytes = tlp.length_dw() * 4 - int'(tlp.lower_addr[1:0]);
      read.received += bytes;
    end
    if (read.received < read.bytes) return 1;
    read.finished = 1;
    read.finish_cycle = model.cycle;
    tag_freed[read.tag[4:0]] = model.cycle;
    release_tag(read);

    // A record whose data is all in may leave, after every posted write toward E before it
    if (!read.metadata) begin
      gva_tb_sr_record record = sr.records[read.first_record];
      bit all_in = 1;
      foreach (record.data_reads[d]) if (!sr.host_reads[record.data_reads[d]].finished) all_in = 0;
      if (all_in) begin
        end_hold(sr, record);
        record.arrival_cycle = tlp.eop_cycle;
        sr.read.piece_start.push_back(record.first_byte);
        sr.read.piece_end.push_back(record.end_byte);
        sr.read.piece_writes.push_back(model.scoreboard.writes_entered[SIDE_E]);
      end
    end
    return 1;
  endfunction

  // Host link down: every open sealed read may end with a Completer Abort, and the host reads out
  // are never answered. A read without a host read out may still be in the NP ingress queue and go
  // ahead once the link is back, but one that has issued a host read ends with the abort.
  function void link_down();
    foreach (requests[i]) begin
      bit started = 0;
      requests[i].read.may_abort = 1;
      foreach (requests[i].host_reads[k]) if (requests[i].host_reads[k].issued) started = 1;
      foreach (requests[i].host_reads[k])
      if (started || requests[i].host_reads[k].issued) requests[i].host_reads[k].finished = 1;
    end
    pool.delete();
  endfunction

  function void report();
    $display("[%0t] sealed-read model: %0d reads of %0d records, %0d expected to abort, %0d host reads, %0d faults applied, %0d completions reordered, %0d interleaved pairs, at most %0d reads and %0d groups open",
             $time, reads_seen, records_seen, reads_failing, host_reads_seen, faults_applied,
             completions_reordered, interleaved_pairs, most_requests_open, most_groups_open);
    if (settle_cycles > 0)
      $display("[%0t] sealed-read end check: %0d ended reads saw H TX settle, %0d host reads of ended reads left after the end, the latest %0d cycles after it",
               $time, reads_settled, after_end, latest_after_end);
  endfunction
endclass
