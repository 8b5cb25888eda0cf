// Copy engine reference model and checks

localparam bit [13:0] COPY_RING_BASE_LO = 14'h700;
localparam bit [13:0] COPY_RING_BASE_HI = 14'h704;
localparam bit [13:0] COPY_RING_SIZE = 14'h708;
localparam bit [13:0] COPY_PRODUCER = 14'h70C;
localparam bit [13:0] COPY_CONSUMER = 14'h710;
localparam bit [13:0] COPY_CONTROL = 14'h714;
localparam bit [13:0] COPY_STATUS = 14'h718;
localparam bit [13:0] COPY_ERROR_CLEAR = 14'h71C;
localparam bit [13:0] COPY_RECORDS_SPILLED = 14'h720;
localparam bit [13:0] COPY_RECORDS_FILLED = 14'h724;
localparam bit [13:0] COPY_DESCRIPTORS_FAILED = 14'h728;
localparam bit [13:0] COPY_LAST = 14'h73C;

localparam int COPY_OP_SPILL = 1;
localparam int COPY_OP_FILL = 2;
localparam int COPY_DESC_BYTES = 32;
localparam int COPY_RECORD_BYTES = 256;
localparam int COPY_READ_BYTES = 4096;
localparam int COPY_FETCH_MAX = 4;

localparam int COPY_IDLE = 0;
localparam int COPY_RUNNING = 1;
localparam int COPY_STOPPING = 2;
localparam int COPY_STOPPED = 3;

localparam int CAUSE_NONE = 0;
localparam int CAUSE_FORMAT = 1;
localparam int CAUSE_WINDOW = 2;
localparam int CAUSE_SEGMENT = 3;
localparam int CAUSE_PLAIN = 4;
localparam int CAUSE_ENABLE = 5;
localparam int CAUSE_ABORTED = 6;
localparam int CAUSE_NO_KEY = 7;
localparam int CAUSE_QUARANTINE = 8;
localparam int CAUSE_EXHAUSTED = 9;
localparam int CAUSE_TIMEOUT = 10;
localparam int CAUSE_CPL_ERROR = 11;
localparam int CAUSE_LINK_DOWN = 12;
localparam int CAUSE_CANCELLED = 13;
localparam int CAUSE_MALFORMED = 14;

// Engine event counters, in register order
localparam int COPY_EVENT_SPILLED = 0;
localparam int COPY_EVENT_FILLED = 1;
localparam int COPY_EVENT_FAILED = 2;

// Cycles by which an engine event seen at the ports may trail or lead what a register shows
localparam int COPY_MARGIN = 64;

// Cycles after bus master enable falls in which an internal request already on its way may leave
localparam int COPY_BME_MARGIN = 200;

function automatic string copy_cause_name(int cause);
  string names[15] = '{
      "NONE",
      "FORMAT",
      "WINDOW",
      "SEGMENT",
      "PLAIN",
      "ENABLE",
      "ABORTED",
      "NO_KEY",
      "QUARANTINE",
      "EXHAUSTED",
      "TIMEOUT",
      "CPL_ERROR",
      "LINK_DOWN",
      "CANCELLED",
      "MALFORMED"
  };
  if (cause >= 0 && cause < 15) return names[cause];
  return $sformatf("cause %0d", cause);
endfunction

typedef class gva_tb_copy_desc;

// One record of a descriptor, or an enclave record of a context that the engine shares
class gva_tb_copy_record;
  gva_tb_copy_desc owner;
  int number;
  int context_id;
  bit [63:0] index;
  bit [63:0] window_offset;
  bit [63:0] host_address;
  bit [63:0] metadata_address;
  bit [63:0] enclave_address;
  logic [7:0] plaintext[COPY_RECORD_BYTES];
  bit [2:0] tc;
  bit [2:0] attr;

  // Enclave record: highest metadata counter of its context on H TX before its first piece
  bit floor_valid;
  bit [63:0] counter_floor;

  // Static outcome: 0 or the cause this record fails with
  int predicted;

  // Spill progress
  int source_bytes;
  longint source_in_cycle = -1;
  logic [7:0] cipher[COPY_RECORD_BYTES];
  bit cipher_have[COPY_RECORD_BYTES];
  int cipher_bytes;
  bit sealed;
  longint sealed_cycle;

  // Fill progress
  int read_number = -1;
  int written_bytes;
  bit written_byte[COPY_RECORD_BYTES];
  bit written;
  longint written_cycle;
endclass

// One descriptor as the engine fetched it
class gva_tb_copy_desc;
  int index;
  bit [31:0] dw[8];
  int operation;
  bit irq_flag;
  int length;
  bit [63:0] enclave_address;
  bit [63:0] window_offset;
  bit format_error;
  gva_tb_copy_record records[$];
  longint fetch_cycle;
  bit retired;

  // Fill reads: first record and record count of each, and the sealed-read model's view of it
  int read_first[$];
  int read_count[$];
  gva_tb_sr_request reads[$];

  // Failures the ports showed or that link and key events made possible
  int dynamic_record = -1;
  int dynamic_cause;
  bit loose;
  bit loose_cause[16];

  function int first_predicted(output int cause);
    cause = CAUSE_NONE;
    if (format_error) begin
      cause = CAUSE_FORMAT;
      return 0;
    end
    foreach (records[k])
    if (records[k].predicted != CAUSE_NONE) begin
      cause = records[k].predicted;
      return k;
    end
    return -1;
  endfunction

  function int records_done();
    int count = 0;
    foreach (records[k]) begin
      if (operation == COPY_OP_SPILL && records[k].sealed) count++;
      if (operation == COPY_OP_FILL && records[k].written) count++;
    end
    return count;
  endfunction

  function int prefix_done();
    foreach (records[k]) begin
      if (operation == COPY_OP_SPILL && !records[k].sealed) return k;
      if (operation == COPY_OP_FILL && !records[k].written) return k;
    end
    return records.size();
  endfunction
endclass

// Engine read on E TX: descriptor fetch or spill source
class gva_tb_copy_enclave_read;
  bit [7:0] tag;
  int bytes;
  int received;
  gva_tb_copy_record record;
endclass

// Register evidence of engine writes that had entered tx_order(E) by a cycle
class gva_tb_copy_evidence;
  longint cycle;
  int fill_records;
  int statuses;
endclass

class gva_tb_copy;
  gva_tb_model model;
  gva_tb_scoreboard scoreboard;

  // Registers
  bit [63:0] ring_base;
  int ring_log2;
  bit [15:0] producer;
  bit enable;
  bit irq_enable;
  bit [4:0] vector;

  // Engine progress as the ports show it
  bit [15:0] next_fetch;
  bit [15:0] next_retire;
  gva_tb_copy_desc descs[int];
  int statuses_seen;
  int retire_history_count[$];
  longint retire_history_cycle[$];

  // Stop after an error: cause and failing index, and whether it may be missing
  bit episode;
  int episode_cause;
  bit [15:0] episode_index;
  bit episode_open;
  bit stopped_seen;

  // A pending count above the ring size stops the engine once the fetched descriptors retire
  bit producer_overrun;

  // Status writes that an enclave link down may have flushed after their descriptors retired
  int flushed_slack;

  // Contexts whose records the lazy checker owns, and records by host address
  bit shared_context[SEAL_CONTEXTS];
  gva_tb_copy_record host_data[bit [63:0]];
  gva_tb_copy_record host_metadata[bit [63:0]];
  gva_tb_copy_record enclave_open[SEAL_CONTEXTS];
  bit counter_used[SEAL_CONTEXTS][bit [63:0]];
  int planned[SEAL_CONTEXTS];

  // Engine reads toward the enclave
  gva_tb_copy_enclave_read enclave_reads[$];

  // Counter events and clears
  longint event_cycle[3][$];
  longint clear_cycle[3];
  bit [31:0] last_value[3];
  bit last_valid[3];
  int event_slack[3];
  bit filled_cleared;

  // Interrupts
  int irq_allowed;
  bit irq_owed;
  longint irq_owed_cycle;

  // Local stamp evidence
  gva_tb_copy_evidence evidence[$];
  int fill_records_seen;
  int fill_flush_slack;

  // Bus master enable history
  bit bme_seen = 1;
  longint bme_off_cycle;

  // Link state seen
  bit enclave_link_seen = 1;
  longint host_down_cycle = -1;

  // Print each engine TLP as the model takes it
  bit trace;

  // Totals for the report
  int records_spilled;
  int records_filled;
  int descriptors_retired;
  int descriptors_failed;
  int interrupts;
  int lazy_records;
  longint first_spill_cycle;
  longint last_spill_cycle;
  longint first_fill_cycle;
  longint last_fill_cycle;

  function new(gva_tb_model model);
    this.model = model;
    this.scoreboard = model.scoreboard;
    reset();
  endfunction

  function void reset();
    ring_base = '0;
    ring_log2 = 4;
    producer = '0;
    enable = 0;
    irq_enable = 0;
    vector = '0;
    next_fetch = '0;
    next_retire = '0;
    descs.delete();
    statuses_seen = 0;
    retire_history_count.delete();
    retire_history_cycle.delete();
    episode = 0;
    episode_open = 0;
    stopped_seen = 0;
    producer_overrun = 0;
    flushed_slack = 0;
    foreach (shared_context[c]) begin
      shared_context[c] = 0;
      enclave_open[c] = null;
      planned[c] = 0;
      counter_used[c].delete();
    end
    host_data.delete();
    host_metadata.delete();
    enclave_reads.delete();
    for (int e = 0; e < 3; e++) begin
      event_cycle[e].delete();
      clear_cycle[e] = -1000000;
      last_valid[e] = 0;
      event_slack[e] = 0;
    end
    filled_cleared = 0;
    irq_allowed = 0;
    irq_owed = 0;
    evidence.delete();
    fill_records_seen = 0;
    fill_flush_slack = 0;
    bme_seen = model.cfg[SIDE_E].bus_master_enable;
    enclave_link_seen = model.cfg[SIDE_E].link_up;
    host_down_cycle = -1;
  endfunction

  function int ring_size();
    return 1 << ring_log2;
  endfunction

  function bit [63:0] ring_start();
    bit [63:0] mask = (64'h1 << (ring_log2 + 5)) - 1;
    return ring_base & ~mask;
  endfunction

  function bit [63:0] slot_address(bit [15:0] index);
    return ring_start() + 64'(int'(index) % ring_size()) * COPY_DESC_BYTES;
  endfunction

  function bit in_ring(bit [63:0] address);
    return address >= ring_start() && address < ring_start() + 64'(ring_size() * COPY_DESC_BYTES);
  endfunction

  function bit owns(bit [13:0] address);
    return address >= COPY_RING_BASE_LO && address <= COPY_LAST;
  endfunction

  function void note(string what);
    if (trace) $display("[%0t] copy engine: %s", $time, what);
  endfunction

  function void fail(string what);
    scoreboard.check(0, $sformatf("copy engine: %s", what));
  endfunction

  function void expect_that(bit ok, string what);
    scoreboard.check(ok, $sformatf("copy engine: %s", what));
  endfunction

  // Register writes of side E; return 1 when the offset belongs to the engine
  function bit register_write(bit [13:0] address, bit [31:0] data, bit [31:0] enables);
    bit [31:0] value;
    bit quiet = !enable && in_flight() == 0 && (!episode || episode_open);
    if (!owns(address)) return 0;
    case (address)
      COPY_RING_BASE_LO: if (quiet) ring_base[31:0] = model.merge(ring_base[31:0], data, enables) & 32'hFFFF_FE00;
      COPY_RING_BASE_HI: if (quiet) ring_base[63:32] = model.merge(ring_base[63:32], data, enables);
      COPY_RING_SIZE: begin
        if (quiet) begin
          value = model.merge(32'(ring_log2), data, enables);
          ring_log2 = int'(value[3:0]);
          if (ring_log2 < 4) ring_log2 = 4;
          if (ring_log2 > 12) ring_log2 = 12;
        end
      end
      COPY_PRODUCER: begin
        value = model.merge({16'h0, producer}, data, enables);
        producer = value[15:0];
        producer_overrun = 16'(producer - next_retire) > 16'(ring_size());
        if (producer_overrun && !episode) raise_stop_irq();
      end
      COPY_CONSUMER: begin
        if (quiet && !episode) begin
          value = model.merge({16'h0, next_retire}, data, enables);
          next_retire = value[15:0];
          next_fetch = value[15:0];
          descs.delete();
        end
      end
      COPY_CONTROL: begin
        value = model.merge({19'h0, vector, 6'h0, irq_enable, enable}, data, enables);
        enable = value[0];
        irq_enable = value[1];
        vector = value[12:8];
      end
      COPY_ERROR_CLEAR: begin
        // The clear counts only in STOPPED, which the tests read before they clear
        if (data[0] && enables[0] && stopped_seen) begin
          stopped_seen = 0;
          if (episode) clear_episode();
        end
      end
      COPY_RECORDS_SPILLED, COPY_RECORDS_FILLED, COPY_DESCRIPTORS_FAILED: begin
        int e = int'(address - COPY_RECORDS_SPILLED) / 4;
        if (enables != 0) begin
          clear_cycle[e] = model.cycle;
          last_valid[e] = 0;
          if (e == COPY_EVENT_FILLED) filled_cleared = 1;
        end
      end
      default: ;
    endcase
    return 1;
  endfunction

  // Register reads of side E. Values that move with the engine are checked when the completion
  // leaves, so they carry no care bits here.
  function bit [31:0] register_read(bit [13:0] address, inout bit [31:0] care);
    care = '1;
    case (address)
      COPY_RING_BASE_LO: return {ring_base[31:9], 9'h0};
      COPY_RING_BASE_HI: return ring_base[63:32];
      COPY_RING_SIZE: return 32'(ring_log2);
      COPY_PRODUCER: return {16'h0, producer};
      COPY_CONTROL: return {19'h0, vector, 6'h0, irq_enable, enable};
      COPY_CONSUMER, COPY_STATUS, COPY_RECORDS_SPILLED, COPY_RECORDS_FILLED,
          COPY_DESCRIPTORS_FAILED: begin
        care = '0;
        return '0;
      end
      default: return '0;
    endcase
  endfunction

  // Descriptors that cannot have retired yet: a status write may wait in tx_order(E) behind
  // withheld credits, so only a descriptor with work left surely holds its slot
  function int surely_in_flight();
    int count = 0;
    foreach (descs[i]) begin
      gva_tb_copy_desc d = descs[i];
      bit open = 0;
      if (d.retired || d.format_error || d.loose || d.dynamic_record >= 0) continue;
      foreach (d.records[k]) begin
        if (d.operation == COPY_OP_SPILL && !d.records[k].sealed && d.records[k].predicted == 0)
          open = 1;
        if (d.operation == COPY_OP_FILL && d.records[k].predicted == 0 &&
            !read_in(d.reads[d.records[k].read_number]))
          open = 1;
      end
      count += open;
    end
    return count;
  endfunction

  // Has every host completion of a fill read arrived, or has the read ended early
  function bit read_in(gva_tb_sr_request sr);
    if (sr == null) return 0;
    if (sr.read.abort_at >= 0 || sr.read.may_abort || sr.read.done) return 1;
    foreach (sr.host_reads[h]) if (!sr.host_reads[h].finished) return 0;
    return 1;
  endfunction

  // A descriptor in flight with a failure the engine may already have found
  function bit failure_in_flight();
    int cause;
    foreach (descs[i]) begin
      gva_tb_copy_desc d = descs[i];
      if (d.retired) continue;
      if (d.format_error || d.loose || d.dynamic_record >= 0 || d.first_predicted(cause) >= 0)
        return 1;
    end
    return 0;
  endfunction

  function int in_flight();
    int count = 0;
    foreach (descs[i]) if (!descs[i].retired) count++;
    return count;
  endfunction

  function void start_episode(int cause, bit [15:0] index, bit open = 0);
    episode = 1;
    episode_cause = cause;
    episode_index = index;
    episode_open = open;
    stopped_seen = 0;
  endfunction

  // Error clear: the engine fetches again from CONSUMER, so descriptors that were fetched but never
  // retired run again from the start
  function void clear_episode();
    int drop[$];
    if (producer_overrun) producer_overrun = 16'(producer - next_retire) > 16'(ring_size());
    episode = 0;
    episode_open = 0;
    stopped_seen = 0;
    next_fetch = next_retire;
    foreach (descs[i]) if (!descs[i].retired) drop.push_back(i);
    foreach (drop[k]) forget(descs[drop[k]]);
  endfunction

  function void forget(gva_tb_copy_desc d);
    foreach (d.records[k]) begin
      gva_tb_copy_record record = d.records[k];
      if (host_data.exists(record.host_address) && host_data[record.host_address] == record)
        host_data.delete(record.host_address);
      if (host_metadata.exists(record.metadata_address) &&
          host_metadata[record.metadata_address] == record)
        host_metadata.delete(record.metadata_address);
      if (d.operation == COPY_OP_SPILL && !record.sealed && record.predicted == CAUSE_NONE &&
          planned[record.context_id] > 0)
        planned[record.context_id]--;
    end
    foreach (d.reads[r]) if (d.reads[r] != null) d.reads[r].read.done = 1;
    descs.delete(d.index);
  endfunction

  function void raise_stop_irq();
    if (!irq_enable) return;
    irq_allowed++;
    if (model.cfg[SIDE_E].link_up) begin
      irq_owed = 1;
      irq_owed_cycle = model.cycle;
    end
  endfunction

  // Descriptor as the enclave memory holds it, with the outcome of each record from the state now
  function gva_tb_copy_desc build(bit [15:0] index);
    gva_tb_copy_desc d = new();
    bit [63:0] address = slot_address(index);
    bit [63:0] last;
    for (int i = 0; i < 8; i++)
    for (int b = 0; b < 4; b++) d.dw[i][8*b+:8] = model.shadow[SIDE_E].read_byte(address + 64'(4 * i + b));
    d.index = int'(index);
    d.operation = int'(d.dw[0][3:0]);
    d.irq_flag = d.dw[0][8];
    d.length = int'(d.dw[0][31:16]);
    d.enclave_address = {d.dw[3], d.dw[2]};
    d.window_offset = {d.dw[5], d.dw[4]};
    d.fetch_cycle = model.cycle;
    last = d.enclave_address + 64'(d.length) * COPY_RECORD_BYTES - 1;
    d.format_error = !(d.operation inside {COPY_OP_SPILL, COPY_OP_FILL}) || d.dw[0][7:4] != 0 ||
        d.dw[0][15:9] != 0 || d.length == 0 || d.dw[1] != 0 || d.dw[7] != 0 ||
        d.enclave_address[7:0] != 0 || d.window_offset[7:0] != 0 || last < d.enclave_address;
    if (!d.format_error) begin
      for (int k = 0; k < d.length; k++) d.records.push_back(make_record(d, k));
      if (d.operation == COPY_OP_FILL) plan_reads(d);
    end

    // Records that start while the host link is down, or just after it returns, fail
    if (!model.cfg[SIDE_H].link_up || model.cycle - model.link_change_cycle[SIDE_H] < COPY_MARGIN)
      make_loose(d, 0);
    return d;
  endfunction

  function gva_tb_copy_record make_record(gva_tb_copy_desc d, int k);
    gva_tb_copy_record record = new();
    int window_log2 = int'(model.lut_size[SIDE_E]);
    bit [63:0] offset = d.window_offset + 64'(k) * COPY_RECORD_BYTES;
    bit [63:0] lower = offset & ((64'h1 << (window_log2 - 1)) - 1);
    bit [63:0] segment_mask = (64'h1 << (window_log2 - 7)) - 1;
    int segment = int'((offset >> (window_log2 - 7)) & 64'h3F);
    bit [11:0] control = model.segment_ctrl[SIDE_E][segment];
    bit is_fill = d.operation == COPY_OP_FILL;
    record.owner = d;
    record.number = k;
    record.window_offset = offset;
    record.enclave_address = d.enclave_address + 64'(k) * COPY_RECORD_BYTES;
    record.context_id = int'(control[11:8]);
    record.index = lower >> 8;
    record.host_address = ({model.segment_base[SIDE_E][segment], 12'h000} & ~segment_mask) |
        (offset & segment_mask);
    record.metadata_address = model.sealed_read.metadata_address(record.index);
    for (int i = 0; i < COPY_RECORD_BYTES; i++)
    record.plaintext[i] = model.shadow[SIDE_E].read_byte(record.enclave_address + 64'(i));

    // Refusals by decode, in the order the translation reports them
    if (!model.lut_enable[SIDE_E] || offset >= (64'h1 << (window_log2 - 1)))
      record.predicted = CAUSE_WINDOW;
    else if (!control[0]) record.predicted = CAUSE_SEGMENT;
    else if (!(is_fill ? control[2] : control[3])) record.predicted = CAUSE_ENABLE;
    else if (!control[1]) record.predicted = CAUSE_PLAIN;
    if (record.predicted != CAUSE_NONE || is_fill) return record;

    // Outcome of sealing, in the outbound stage's precedence
    begin
      gva_tb_seal_context state = model.seal.ctx[record.context_id];
      shared_context[record.context_id] = 1;
      if (model.seal.quarantine[record.context_id]) record.predicted = CAUSE_QUARANTINE;
      else if (!state.enabled() || state.salt_send == state.salt_receive)
        record.predicted = CAUSE_NO_KEY;
      else if (state.counter + 64'(planned[record.context_id]) >= model.seal.seal_limit)
        record.predicted = CAUSE_EXHAUSTED;
      else planned[record.context_id]++;
    end
    return record;
  endfunction

  // Fill reads of up to 4 KiB that never cross a 4 KiB boundary of the window offset
  function void plan_reads(gva_tb_copy_desc d);
    int k = 0;
    while (k < d.length) begin
      bit [63:0] offset = d.records[k].window_offset;
      int room = (COPY_READ_BYTES - int'(offset % COPY_READ_BYTES)) / COPY_RECORD_BYTES;
      int count = (room < d.length - k) ? room : d.length - k;
      d.read_first.push_back(k);
      d.read_count.push_back(count);
      d.reads.push_back(null);
      for (int i = k; i < k + count; i++) d.records[i].read_number = d.read_first.size() - 1;
      k += count;
    end
    for (int r = 0; r < d.read_first.size(); r++) begin
      int first = d.read_first[r];
      for (int i = first; i < first + d.read_count[r]; i++) begin
        gva_tb_copy_record record = d.records[i];
        if (record.predicted == CAUSE_NONE && !fill_record_passes(record))
          record.predicted = CAUSE_ABORTED;
      end
    end
  endfunction

  // Tag check of a fill record against the host image, with the key state now
  function bit fill_record_passes(gva_tb_copy_record record);
    gva_tb_seal_context state = model.seal.ctx[record.context_id];
    logic [7:0] ciphertext[SR_RECORD_BYTES];
    logic [7:0] plaintext[SR_RECORD_BYTES];
    logic [7:0] resealed[SR_RECORD_BYTES];
    logic [127:0] tag;
    logic [127:0] tag_seen;
    bit [63:0] counter;
    bit [31:0] epoch;
    int slot;
    if (model.seal.quarantine[record.context_id]) return 0;
    for (int i = 0; i < SR_RECORD_BYTES; i++)
    ciphertext[i] = model.shadow[SIDE_H].read_byte(record.host_address + 64'(i));
    for (int i = 0; i < 8; i++)
    counter[8*i+:8] = model.shadow[SIDE_H].read_byte(record.metadata_address + 64'(i));
    for (int i = 0; i < 4; i++)
    epoch[8*i+:8] = model.shadow[SIDE_H].read_byte(record.metadata_address + 64'(8 + i));
    for (int i = 0; i < 16; i++)
    tag_seen[127-8*i-:8] = model.shadow[SIDE_H].read_byte(record.metadata_address + 64'(16 + i));
    slot = model.sealed_read.select_slot(record.context_id, epoch);
    if (slot < 0) return 0;
    gcm_seal_record(state.key[slot], state.salt_send, counter, record.index,
                    4'(record.context_id), epoch, ciphertext, plaintext, tag);
    gcm_seal_record(state.key[slot], state.salt_send, counter, record.index,
                    4'(record.context_id), epoch, plaintext, resealed, tag);
    return tag === tag_seen;
  endfunction

  // E TX read: descriptor fetch or spill source; return 1 when it is the engine's
  function bit claim_enclave_read(gva_tb_tlp tlp);
    int bytes = tlp.request_bytes();
    if (in_ring(tlp.address) && (enable || in_flight() > 0 || descs.size() > 0 || episode))
      return fetch_read(tlp);
    foreach (descs[i]) begin
      gva_tb_copy_desc d = descs[i];
      if (d.operation != COPY_OP_SPILL || d.format_error) continue;
      if (tlp.address >= d.enclave_address &&
          tlp.address < d.enclave_address + 64'(d.length) * COPY_RECORD_BYTES) begin
        source_read(d, tlp);
        return 1;
      end
    end
    return 0;
  endfunction

  function void check_bus_master(gva_tb_tlp tlp);
    if (!model.cfg[SIDE_E].bus_master_enable && model.cycle - bme_off_cycle > COPY_BME_MARGIN)
      fail($sformatf("request %s %0d cycles after bus master enable fell", tlp.describe(),
                     model.cycle - bme_off_cycle));
  endfunction

  function void track_read(gva_tb_tlp tlp, gva_tb_copy_record record);
    gva_tb_copy_enclave_read read = new();
    read.tag = tlp.tag;
    read.bytes = tlp.request_bytes();
    read.record = record;
    enclave_reads.push_back(read);
  endfunction

  function bit fetch_read(gva_tb_tlp tlp);
    int count = tlp.length_dw() / 8;
    bit [63:0] expected;
    check_bus_master(tlp);

    // After an enclave link down the engine fetches from CONSUMER, which may be past status
    // writes that the link down flushed
    if (flushed_slack > 0 && !episode) begin
      int skip = int'(((tlp.address - ring_start()) / COPY_DESC_BYTES + 64'(ring_size()) -
                       64'(int'(next_fetch) % ring_size())) % 64'(ring_size()));
      if (skip <= flushed_slack) begin
        for (int i = 0; i < skip; i++) begin
          if (descs.exists(int'(next_retire))) descs.delete(int'(next_retire));
          next_retire++;
        end
        next_fetch = next_retire;
      end
      flushed_slack = 0;
    end
    expected = slot_address(next_fetch);
    note($sformatf("fetch %s", tlp.describe()));
    expect_that(!producer_overrun, $sformatf("descriptor fetch %s with the producer beyond the ring",
                                             tlp.describe()));
    expect_that(tlp.tc == 0 && tlp.attr == 0 && int'(tlp.address[7:0]) + count * 32 <= 256,
                $sformatf("descriptor fetch %s: TC, attributes or a 256-byte boundary",
                          tlp.describe()));
    expect_that(tlp.requester_id == model.cfg[SIDE_E].bdf && tlp.first_be == 4'hF &&
                tlp.last_be == 4'hF && tlp.length_dw() % 8 == 0 && count >= 1 &&
                count <= COPY_FETCH_MAX, $sformatf("descriptor fetch %s", tlp.describe()));
    expect_that(tlp.address == expected, $sformatf(
                "descriptor fetch %s, expected index %0d at %h", tlp.describe(), next_fetch, expected));
    expect_that(!episode || episode_open, $sformatf(
                "descriptor fetch %s while the engine is stopped", tlp.describe()));
    expect_that(int'(16'(producer - next_fetch)) >= count, $sformatf(
                "descriptor fetch %s past PRODUCER %0d", tlp.describe(), producer));
    expect_that(int'(next_fetch) % ring_size() + count <= ring_size(), $sformatf(
                "descriptor fetch %s past the end of the ring", tlp.describe()));
    expect_that(surely_in_flight() + count <= COPY_FETCH_MAX, $sformatf(
                "descriptor fetch %s with %0d descriptors surely in flight", tlp.describe(),
                surely_in_flight()));
    for (int i = 0; i < count; i++) begin
      gva_tb_copy_desc d = build(next_fetch);
      if (descs.exists(d.index)) forget(descs[d.index]);
      descs[d.index] = d;
      if (d.operation == COPY_OP_SPILL)
        foreach (d.records[k]) begin
          host_data[d.records[k].host_address] = d.records[k];
          host_metadata[d.records[k].metadata_address] = d.records[k];
        end
      next_fetch++;
    end
    track_read(tlp, null);
    return 1;
  endfunction

  function void source_read(gva_tb_copy_desc d, gva_tb_tlp tlp);
    int k = int'((tlp.address - d.enclave_address) / COPY_RECORD_BYTES);
    gva_tb_copy_record record = d.records[k];
    int offset = int'(tlp.address - record.enclave_address);
    int bytes = tlp.request_bytes();
    gva_tb_side_cfg cfg = model.cfg[SIDE_E];
    check_bus_master(tlp);
    note($sformatf("source read %s of record %0d of descriptor %0d", tlp.describe(), k, d.index));
    expect_that(tlp.requester_id == cfg.bdf && tlp.first_be == 4'hF && tlp.tc == 0 &&
                tlp.attr == 0 && (tlp.length_dw() == 1 || tlp.last_be == 4'hF) &&
                offset + bytes <= COPY_RECORD_BYTES,
                $sformatf("spill source read %s of record %0d", tlp.describe(), k));
    expect_that(record.source_bytes + bytes <= COPY_RECORD_BYTES, $sformatf(
                "spill source read %s repeats bytes of record %0d", tlp.describe(), k));
    check_operation_order(d, tlp);
    record.source_bytes += bytes;

    // The responder's error window fails the record
    if (tlp.address >= cfg.error_base && tlp.address < cfg.error_limit) begin
      int cause = (cfg.error_silent) ? CAUSE_TIMEOUT : CAUSE_CPL_ERROR;
      if (d.dynamic_record < 0 || k < d.dynamic_record) begin
        d.dynamic_record = k;
        d.dynamic_cause = cause;
      end
      if (cause == CAUSE_TIMEOUT) begin
        model.counter_slack[SIDE_E][EVENT_CPL_TIMEOUT]++;
        model.counter_slack[SIDE_H][EVENT_CPL_TIMEOUT]++;
      end else begin
        model.counter_slack[SIDE_E][EVENT_CPL_ERROR]++;
        model.counter_slack[SIDE_H][EVENT_CPL_ERROR]++;
      end
      model.log_unknown(SIDE_E);
      if (planned[record.context_id] > 0) planned[record.context_id]--;
    end
    track_read(tlp, record);
  endfunction

  // A descriptor whose operation differs from the previous one starts after every request of the
  // earlier descriptors has ended
  function void check_operation_order(gva_tb_copy_desc d, gva_tb_tlp tlp);
    bit switched = 0;
    int cause;
    for (int i = d.index - 1; i >= d.index - COPY_FETCH_MAX; i--) begin
      int key = i & 16'hFFFF;
      gva_tb_copy_desc earlier;
      if (!descs.exists(key)) continue;
      earlier = descs[key];
      if (earlier.format_error) continue;
      if (earlier.operation != d.operation) switched = 1;
      if (!switched || earlier.retired || earlier.loose || earlier.dynamic_record >= 0) continue;
      if (earlier.first_predicted(cause) >= 0) continue;
      foreach (earlier.reads[r])
      if (earlier.reads[r] == null) begin
        fail($sformatf("%s of descriptor %0d before fill read %0d of descriptor %0d was issued",
                       tlp.describe(), d.index, r, earlier.index));
        return;
      end
      foreach (earlier.records[k]) begin
        gva_tb_copy_record record = earlier.records[k];
        if (earlier.operation == COPY_OP_SPILL && !record.sealed) begin
          fail($sformatf("%s of descriptor %0d (%s) before spill record %0d of descriptor %0d ended",
                         tlp.describe(), d.index, (d.operation == COPY_OP_SPILL) ? "spill" : "fill",
                         k, earlier.index));
          return;
        end
      end
      foreach (earlier.reads[r])
      if (earlier.reads[r] != null)
        foreach (earlier.reads[r].host_reads[h])
        if (earlier.reads[r].host_reads[h].issued && !earlier.reads[r].host_reads[h].finished) begin
          fail($sformatf("%s of descriptor %0d before a fill read of descriptor %0d ended",
                         tlp.describe(), d.index, earlier.index));
          return;
        end
    end
  endfunction

  // Completion on E RX of an engine read; return 1 when it is the engine's
  function bit enclave_completion(gva_tb_tlp tlp);
    if (tlp.requester_id != model.cfg[SIDE_E].bdf) return 0;
    foreach (enclave_reads[i]) begin
      gva_tb_copy_enclave_read read = enclave_reads[i];
      if (read.tag != tlp.tag) continue;
      note($sformatf("completion on E RX %s", tlp.describe()));
      if (tlp.status != 3'(CPL_SC)) read.received = read.bytes;
      else read.received += tlp.length_dw() * 4 - int'(tlp.lower_addr[1:0]);
      if (read.received >= read.bytes) begin
        if (read.record != null) begin
          read.record.source_in_cycle = model.cycle;
          note($sformatf("source of record %0d of descriptor %0d in", read.record.number,
                         read.record.owner.index));
        end
        enclave_reads.delete(i);
      end
      return 1;
    end
    return 0;
  endfunction

  // Outbound sealed piece of a context that the engine shares, checked when its metadata leaves
  function void enclave_piece(gva_tb_tlp tlp, int c, bit [63:0] record_index, int record_offset,
                              bit [63:0] translated);
    gva_tb_copy_record record = enclave_open[c];
    gva_tb_seal_context state = model.seal.ctx[c];
    int bytes = tlp.length_dw() * 4;
    if (tlp.ep || record_offset % 64 != 0 || bytes % 64 != 0 || record_offset + bytes > 256 ||
        tlp.first_be != 4'hF || tlp.last_be != 4'hF || model.seal.quarantine[c] ||
        !state.enabled() || state.salt_send == state.salt_receive) begin
      fail($sformatf("testbench: sealed piece %s of shared context %0d is not a plain good case",
                     tlp.describe(), c));
      return;
    end
    if (record_offset == 0) begin
      record = new();
      record.context_id = c;
      record.index = record_index;
      record.host_address = translated;
      record.metadata_address = model.sealed_read.metadata_address(record_index);
      record.number = -1;
      record.floor_valid = model.seal.metadata_seen[c];
      record.counter_floor = model.seal.metadata_last_counter[c];
      enclave_open[c] = record;
      host_data[translated] = record;
      host_metadata[record.metadata_address] = record;
      state.counter++;
      lazy_records++;
    end else if (record == null || record.index != record_index ||
                 record.source_bytes != record_offset) begin
      fail($sformatf("testbench: sealed piece %s of shared context %0d out of order", tlp.describe(),
                     c));
      return;
    end
    for (int i = 0; i < bytes; i++) record.plaintext[record_offset+i] = tlp.payload[i/4][8*(i%4)+:8];
    record.source_bytes += bytes;
    record.tc = tlp.tc;
    record.attr = tlp.attr;
    if (record.source_bytes == 256) enclave_open[c] = null;
  endfunction

  // H TX write: ciphertext or metadata of an engine record or a shared context's record
  function bit claim_host_write(gva_tb_tlp tlp);
    bit [63:0] base = {tlp.address[63:8], 8'h00};
    gva_tb_copy_record record;
    if (host_metadata.exists(tlp.address) && tlp.length_dw() == 8) begin
      record = host_metadata[tlp.address];

      // Host link down may flush a record's data write while its metadata write, still behind
      // it in the outbound stage, is sent later. A metadata write counts as spilled in any case,
      // so a missing data write is reported on its own.
      if (!record.sealed && record.owner != null && record.cipher_bytes < COPY_RECORD_BYTES)
        expect_that(record.source_in_cycle >= 0 && host_down_cycle >= record.source_in_cycle,
                    $sformatf(
                    "H TX metadata %s of spill record %0d of descriptor %0d with %0d of its ciphertext bytes, and no host link down since its source arrived",
                    tlp.describe(), record.number, record.owner.index, record.cipher_bytes));
      if (!record.sealed && (record.cipher_bytes == COPY_RECORD_BYTES || record.owner != null))
      begin
        metadata_write(record, tlp);
        mirror_host(tlp);
        return 1;
      end
    end
    if (!host_data.exists(base)) return 0;
    record = host_data[base];
    if (record.sealed) return 0;
    cipher_piece(record, tlp);
    mirror_host(tlp);
    return 1;
  endfunction

  // Keep the model's host image equal to host memory, so that a later fill reads what was spilled
  function void mirror_host(gva_tb_tlp tlp);
    for (int i = 0; i < tlp.length_dw() * 4 && i / 4 < tlp.payload.size(); i++)
    model.shadow[SIDE_H].write_byte(tlp.address + 64'(i), tlp.payload[i/4][8*(i%4)+:8]);
  endfunction

  function void cipher_piece(gva_tb_copy_record record, gva_tb_tlp tlp);
    int offset = int'(tlp.address - record.host_address);
    int bytes = tlp.length_dw() * 4;
    bit same_as_plain = 1;
    bit [2:0] tc = (record.owner != null) ? 3'h0 : record.tc;
    bit [2:0] attr = (record.owner != null) ? 3'h0 : record.attr;
    note($sformatf("ciphertext %s of record %0d", tlp.describe(), record.index));
    expect_that(tlp.requester_id == model.cfg[SIDE_H].bdf && !tlp.ep && tlp.first_be == 4'hF &&
                (tlp.length_dw() == 1 || tlp.last_be == 4'hF) && offset + bytes <= 256 &&
                (record.owner == null || (tlp.tc == tc && tlp.attr == attr)),
                $sformatf("H TX sealed write header %s for record %0d", tlp.describe(), record.index));
    for (int i = 0; i < bytes && offset + i < 256; i++) begin
      bit [7:0] value = tlp.payload[i/4][8*(i%4)+:8];
      if (value !== record.plaintext[offset+i]) same_as_plain = 0;
      if (record.cipher_have[offset+i]) fail($sformatf(
            "H TX repeats byte %0d of record %0d", offset + i, record.index));
      if (!record.cipher_have[offset+i]) record.cipher_bytes++;
      record.cipher_have[offset+i] = 1;
      record.cipher[offset+i] = value;
    end
    if (same_as_plain)
      fail($sformatf("H TX write %s carries the plaintext of record %0d", tlp.describe(),
                     record.index));
    if (record.owner != null) check_source_read(record);
  endfunction

  function void check_source_read(gva_tb_copy_record record);
    if (record.source_bytes < COPY_RECORD_BYTES)
      fail($sformatf("H TX ciphertext of spill record %0d of descriptor %0d before its source was read",
                     record.number, record.owner.index));
  endfunction

  // Metadata write of a record: the ciphertext and tag must match the record under one key of its
  // context, and the counter must rise
  function void metadata_write(gva_tb_copy_record record, gva_tb_tlp tlp);
    int c = record.context_id;
    gva_tb_seal_context state = model.seal.ctx[c];
    bit [63:0] counter = {tlp.payload[1], tlp.payload[0]};
    bit [31:0] epoch = tlp.payload[2];
    logic [127:0] tag_seen;
    logic [255:0] keys[$];
    bit matched = 0;
    for (int i = 0; i < 16; i++) tag_seen[127-8*i-:8] = tlp.payload[4+i/4][8*(i%4)+:8];
    note($sformatf("metadata %s of record %0d, counter %0d", tlp.describe(), record.index, counter));
    expect_that(tlp.requester_id == model.cfg[SIDE_H].bdf && !tlp.ep && tlp.payload[3] == 0 &&
                (record.owner == null || (tlp.tc == 0 && tlp.attr == 0)), $sformatf(
                "H TX metadata header %s of record %0d", tlp.describe(), record.index));

    // Keys the context may have sealed with: the active slot, the other slot, the state before a
    // zeroize
    keys.push_back(state.key[state.active]);
    keys.push_back(state.key[!state.active]);
    if (model.seal.before_zeroize[c] != null) begin
      keys.push_back(model.seal.before_zeroize[c].key[0]);
      keys.push_back(model.seal.before_zeroize[c].key[1]);
    end
    foreach (keys[k]) begin
      logic [7:0] ciphertext[256];
      logic [127:0] tag;
      bit same = 1;
      if (matched) break;
      gcm_seal_record(keys[k], state.salt_send, counter, record.index, 4'(c), epoch,
                      record.plaintext, ciphertext, tag);
      if (tag !== tag_seen) continue;
      for (int i = 0; i < 256; i++)
      if (record.cipher_have[i] && ciphertext[i] !== record.cipher[i]) same = 0;
      if (!same) begin
        fail($sformatf("H TX ciphertext of record %0d of context %0d differs from the model",
                       record.index, c));
        matched = 1;
        break;
      end
      matched = 1;
    end
    expect_that(matched, $sformatf(
                "record %0d of context %0d: counter %0d epoch %0d tag matches no key of the context",
                record.index, c, counter, epoch));
    // Counters are taken as records start in the outbound stage, and an enclave record's metadata
    // leaves after its last piece, so engine records that started inside it may have left first
    expect_that(!counter_used[c].exists(counter), $sformatf(
                "context %0d metadata counter %0d used twice", c, counter));
    counter_used[c][counter] = 1;
    if (record.owner == null) begin
      if (record.floor_valid)
        expect_that(counter > record.counter_floor, $sformatf(
                    "context %0d enclave record metadata counter %0d, but %0d had left before it started",
                    c, counter, record.counter_floor));
    end else if (model.seal.metadata_seen[c]) begin
      expect_that(counter > model.seal.metadata_last_counter[c], $sformatf(
                  "context %0d metadata counter %0d after %0d", c, counter,
                  model.seal.metadata_last_counter[c]));
    end
    if (!model.seal.metadata_seen[c] || counter > model.seal.metadata_last_counter[c])
      model.seal.metadata_last_counter[c] = counter;
    model.seal.metadata_seen[c] = 1;
    if (state.counter < counter + 1) state.counter = counter + 1;
    record.sealed = 1;
    record.sealed_cycle = model.cycle;
    if (record.owner == null) return;
    if (planned[c] > 0) planned[c]--;
    records_spilled++;
    event_cycle[COPY_EVENT_SPILLED].push_back(model.cycle);
    if (first_spill_cycle == 0) first_spill_cycle = model.cycle;
    last_spill_cycle = model.cycle;
    expect_that(record.predicted == CAUSE_NONE || record.owner.loose ||
                record.owner.dynamic_record >= 0 || episode, $sformatf(
                "spill record %0d of descriptor %0d sealed, expected %s", record.number,
                record.owner.index, copy_cause_name(record.predicted)));
  endfunction

  // H TX read: make the sealed-read model's view of the fill read it starts
  function void prepare_host_read(gva_tb_tlp tlp);
    foreach (descs[i]) begin
      gva_tb_copy_desc d = descs[i];
      if (d.operation != COPY_OP_FILL || d.format_error || d.retired) continue;
      foreach (d.read_first[r]) begin
        gva_tb_copy_record first = d.records[d.read_first[r]];
        if (d.reads[r] != null || tlp.address != first.metadata_address) continue;
        check_bus_master(tlp);
        check_operation_order(d, tlp);
        d.reads[r] = fill_read(d, r);
        return;
      end
    end
  endfunction

  // Sealed read of one fill read, as the sealed-read model builds it for an enclave read
  function gva_tb_sr_request fill_read(gva_tb_copy_desc d, int r);
    gva_tb_sr_request sr = new();
    gva_tb_read read = new();
    gva_tb_tlp request = new();
    int first = d.read_first[r];
    int count = d.read_count[r];
    int window_log2 = int'(model.lut_size[SIDE_E]);
    int group_records = (model.cfg[SIDE_H].mrrs_bytes() <= 128) ? SR_SMALL_GROUP_RECORDS :
        SR_GROUP_RECORDS;
    bit halves = model.cfg[SIDE_H].mrrs_bytes() < SR_RECORD_BYTES;
    request.fmt_type = FMT_TYPE_MRD64;
    request.length = 10'(count * 64);
    request.first_be = 4'hF;
    request.last_be = 4'hF;
    request.address = d.records[first].window_offset;
    request.sop_cycle = model.cycle;
    request.eop_cycle = model.cycle;
    request.pack();
    read.source = SIDE_E;
    read.egress = SIDE_H;
    read.request = request;
    read.translated = request.address;
    read.length_bytes = count * COPY_RECORD_BYTES;
    read.total_bytes = read.length_bytes;
    read.dw_covered = new[count * 64];
    for (int i = 0; i < read.length_bytes; i++) read.data.push_back(8'h00);
    sr.request = request;
    sr.context_id = d.records[first].context_id;
    sr.lower = request.address & ((64'h1 << (window_log2 - 1)) - 1);
    sr.read = read;
    for (int k = first; k < first + count; k++) begin
      gva_tb_sr_record record = new();
      gva_tb_copy_record source = d.records[k];
      record.index = source.index;
      record.data_address = source.host_address;
      record.metadata_address = source.metadata_address;
      record.first_byte = (k - first) * COPY_RECORD_BYTES;
      record.end_byte = record.first_byte + COPY_RECORD_BYTES;
      if (k == first || source.index % group_records == 0) begin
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
    end
    foreach (sr.records[k]) model.sealed_read.judge(sr, k);
    model.sealed_read.requests.push_back(sr);
    return sr;
  endfunction

  // E TX write: fill data or a status word; return 1 when it is the engine's
  function bit claim_enclave_write(gva_tb_tlp tlp);
    if (in_ring(tlp.address) && tlp.length_dw() == 1 && tlp.address[4:0] == 5'd24 &&
        descs.size() > 0) begin
      status_write(tlp);
      return 1;
    end
    foreach (descs[i]) begin
      gva_tb_copy_desc d = descs[i];
      if (d.operation != COPY_OP_FILL || d.format_error) continue;
      if (tlp.address >= d.enclave_address &&
          tlp.address < d.enclave_address + 64'(d.length) * COPY_RECORD_BYTES) begin
        fill_write(d, tlp);
        return 1;
      end
    end
    return 0;
  endfunction

  function void fill_write(gva_tb_copy_desc d, gva_tb_tlp tlp);
    int k = int'((tlp.address - d.enclave_address) / COPY_RECORD_BYTES);
    gva_tb_copy_record record = d.records[k];
    int offset = int'(tlp.address - record.enclave_address);
    int bytes = tlp.length_dw() * 4;
    int limit = (model.cfg[SIDE_E].mps_bytes() < 256) ? model.cfg[SIDE_E].mps_bytes() : 256;
    gva_tb_sr_request sr = (record.read_number >= 0) ? d.reads[record.read_number] : null;
    int in_read;
    note($sformatf("fill write %s of record %0d of descriptor %0d", tlp.describe(), k, d.index));
    expect_that(tlp.requester_id == model.cfg[SIDE_E].bdf && !tlp.ep && tlp.first_be == 4'hF &&
                tlp.tc == 0 && tlp.attr == 0 &&
                (tlp.length_dw() == 1 || tlp.last_be == 4'hF) && bytes <= limit &&
                offset + bytes <= COPY_RECORD_BYTES, $sformatf(
                "fill write %s of record %0d of descriptor %0d", tlp.describe(), k, d.index));
    if (sr == null) begin
      fail($sformatf("fill write %s of record %0d of descriptor %0d before its sealed read",
                     tlp.describe(), k, d.index));
      return;
    end
    in_read = (k - d.read_first[record.read_number]) * COPY_RECORD_BYTES + offset;

    // No byte before the record's tag check could pass, and none of a failing record
    begin
      gva_tb_sr_record sealed = sr.records[k-d.read_first[record.read_number]];
      bit all_in = sr.host_reads[sealed.metadata_read].finished;
      foreach (sealed.data_reads[h]) if (!sr.host_reads[sealed.data_reads[h]].finished) all_in = 0;
      expect_that(all_in, $sformatf(
                  "fill write %s of record %0d of descriptor %0d before its ciphertext and tag were in",
                  tlp.describe(), k, d.index));
    end
    if (sr.read.abort_at >= 0 && in_read + bytes > sr.read.abort_at) begin
      fail($sformatf("fill write %s carries bytes of failing record %0d of descriptor %0d or later",
                     tlp.describe(), k, d.index));
      return;
    end
    for (int i = 0; i < bytes && offset + i < COPY_RECORD_BYTES; i++) begin
      bit [7:0] value = tlp.payload[i/4][8*(i%4)+:8];
      if (value !== sr.read.data[in_read+i]) begin
        fail($sformatf("fill write %s byte %0d is %02h, expected %02h", tlp.describe(), i, value,
                       sr.read.data[in_read+i]));
        break;
      end
    end
    for (int i = 0; i < bytes && offset + i < COPY_RECORD_BYTES; i++) begin
      if (record.written_byte[offset+i])
        fail($sformatf("fill write %s repeats byte %0d of record %0d", tlp.describe(), offset + i,
                       k));
      else record.written_bytes++;
      record.written_byte[offset+i] = 1;
    end
    if (record.written_bytes == COPY_RECORD_BYTES && !record.written) begin
      record.written = 1;
      record.written_cycle = model.cycle;
      records_filled++;
      fill_records_seen++;
      event_cycle[COPY_EVENT_FILLED].push_back(model.cycle);
      if (first_fill_cycle == 0) first_fill_cycle = model.cycle;
      last_fill_cycle = model.cycle;
    end
    for (int i = 0; i < tlp.length_dw(); i++)
    for (int b = 0; b < 4; b++)
    model.shadow[SIDE_E].write_byte(tlp.address + 64'(4 * i + b), tlp.payload[i][8*b+:8]);

    // A read whose records are all written has ended
    begin
      bit all_written = 1;
      for (int i = d.read_first[record.read_number];
           i < d.read_first[record.read_number] + d.read_count[record.read_number]; i++)
      if (!d.records[i].written) all_written = 0;
      if (all_written) sr.read.done = 1;
    end
  endfunction

  // Status word of the next descriptor in ring order
  function void status_write(gva_tb_tlp tlp);
    bit [15:0] index = next_retire;
    bit [31:0] word = tlp.payload[0];
    int cause = int'(word[7:4]);
    int records = int'(word[31:16]);
    gva_tb_copy_desc d;
    note($sformatf("status %08h of descriptor %0d", word, index));
    expect_that(tlp.requester_id == model.cfg[SIDE_E].bdf && !tlp.ep && tlp.first_be == 4'hF &&
                tlp.last_be == 4'h0 && tlp.tc == 0 && tlp.attr == 0, $sformatf(
                "status write header %s", tlp.describe()));
    expect_that(tlp.address == slot_address(index) + 64'd24, $sformatf(
                "status write %s, expected descriptor %0d at %h (ring order)", tlp.describe(), index,
                slot_address(index) + 64'd24));
    expect_that(word[0] && word[3:1] == 0 && word[15:8] == 0, $sformatf(
                "status word %08h of descriptor %0d", word, index));
    expect_that(model.cfg[SIDE_E].port_link_up ||
                tlp.offer_cycle <= model.cfg[SIDE_E].port_fall_cycle + 1, $sformatf(
                "status write of descriptor %0d offered %0d cycles after the enclave link fell",
                index, tlp.offer_cycle - model.cfg[SIDE_E].port_fall_cycle));
    if (!descs.exists(int'(index))) begin
      fail($sformatf("status write %s of descriptor %0d, which was never fetched", tlp.describe(),
                     index));
      next_retire++;
      return;
    end
    d = descs[int'(index)];
    judge_status(d, cause, records, word);
    d.retired = 1;
    next_retire++;
    statuses_seen++;
    descriptors_retired++;
    retire_history_count.push_back(statuses_seen);
    retire_history_cycle.push_back(model.cycle);
    if (cause != CAUSE_NONE) begin
      descriptors_failed++;
      event_cycle[COPY_EVENT_FAILED].push_back(model.cycle);
    end
    if (d.irq_flag && irq_enable) begin
      irq_allowed++;
      irq_owed = 1;
      irq_owed_cycle = model.cycle;
    end
    foreach (d.reads[r]) if (d.reads[r] != null) d.reads[r].read.done = 1;
    descs.delete(int'(index));
  endfunction

  // Cause and records done of a status word against what the model allows
  function void judge_status(gva_tb_copy_desc d, int cause, int records, bit [31:0] word);
    int predicted_cause;
    int predicted_record = d.first_predicted(predicted_cause);
    int done_prefix = d.prefix_done();
    string what = $sformatf("descriptor %0d (%s, %0d records) status %08h: %s, %0d records done",
                            d.index, (d.operation == COPY_OP_SPILL) ? "spill" :
                            (d.operation == COPY_OP_FILL) ? "fill" : "bad", d.length, word,
                            copy_cause_name(cause), records);
    bit ok;
    if (predicted_record < 0) predicted_record = d.length;
    if (d.dynamic_record >= 0 && d.dynamic_record < predicted_record) begin
      predicted_record = d.dynamic_record;
      predicted_cause = d.dynamic_cause;
    end

    // Every record counted as done was seen done at the ports before the status
    if (!d.format_error)
      expect_that(records <= done_prefix || (records <= d.length && d.loose && cause != CAUSE_NONE),
                  $sformatf("%s, but only %0d records were seen done", what, done_prefix));

    // Later descriptors of a stop are cancelled
    if (episode && !episode_open) begin
      expect_that(cause == CAUSE_CANCELLED, $sformatf("%s, expected CANCELLED after the stop at %0d",
                                                      what, episode_index));
      return;
    end
    if (cause == CAUSE_CANCELLED) begin
      fail($sformatf("%s with no earlier failure", what));
      return;
    end
    if (cause == CAUSE_NONE) begin
      ok = predicted_cause == CAUSE_NONE && records == d.length;
      expect_that(ok, $sformatf("%s, expected %s at record %0d", what,
                                copy_cause_name(predicted_cause), predicted_record));
      return;
    end
    ok = cause == predicted_cause && records == predicted_record;
    if (!ok && d.loose && d.loose_cause[cause] && records <= predicted_record) ok = 1;
    expect_that(ok, $sformatf("%s, expected %s at record %0d", what,
                              copy_cause_name(predicted_cause), predicted_record));
    start_episode(cause, 16'(d.index), 0);
    raise_stop_irq();
  endfunction

  // Interrupt of the engine's vector
  function void irq(int seen_vector);
    note($sformatf("interrupt vector %0d", seen_vector));
    interrupts++;
    expect_that(irq_allowed > 0, $sformatf(
                "interrupt vector %0d with no retired descriptor or stop to report", seen_vector));
    if (irq_allowed > 0) irq_allowed--;
    irq_owed = 0;
    add_evidence(0, statuses_seen);
  endfunction

  function bit owns_vector(int seen_vector);
    return (irq_enable || irq_allowed > 0) && seen_vector == int'(vector);
  endfunction

  function void add_evidence(int fill_records, int statuses);
    gva_tb_copy_evidence item = new();
    item.cycle = model.cycle;
    item.fill_records = fill_records;
    item.statuses = statuses;
    evidence.push_back(item);
  endfunction

  // An item that entered side E after engine writes that surely entered tx_order(E) leaves after them
  function void check_stamp(longint entered, string what);
    int need_fill = 0;
    int need_status = 0;
    foreach (evidence[i]) begin
      if (evidence[i].cycle >= entered) continue;
      if (evidence[i].fill_records > need_fill) need_fill = evidence[i].fill_records;
      if (evidence[i].statuses > need_status) need_status = evidence[i].statuses;
    end
    if (!model.cfg[SIDE_E].link_up || !enclave_link_seen) return;
    expect_that(fill_records_seen + fill_flush_slack >= need_fill && statuses_seen >= need_status,
                $sformatf(
                "%s passed engine writes: %0d fill records and %0d statuses entered before it, %0d and %0d sent",
                what, need_fill, need_status, fill_records_seen, statuses_seen));
  endfunction

  // Completion on E TX: check engine register values and the local stamp
  function void observe_completion(gva_tb_tlp tlp);
    gva_tb_cpl_expect item = null;
    foreach (scoreboard.completions[SIDE_E][i])
    if (item == null && scoreboard.completions[SIDE_E][i].request.requester_id == tlp.requester_id &&
        scoreboard.completions[SIDE_E][i].request.tag == tlp.tag)
      item = scoreboard.completions[SIDE_E][i];
    if (item == null) return;
    check_stamp(item.request.eop_cycle, $sformatf("completion %s", tlp.describe()));
    if (item.kind != EXPECT_REGISTER || tlp.status != 3'(CPL_SC)) return;
    for (int i = 0; i < item.request.length_dw() && i < tlp.payload.size(); i++) begin
      bit [13:0] address = {item.request.address[13:2], 2'b00} + 14'(4 * i);
      if (!owns(address)) continue;
      check_register(address, tlp.payload[i], item.request.eop_cycle);
    end
  endfunction

  function int retired_before(longint limit_cycle);
    int count = 0;
    foreach (retire_history_cycle[i])
    if (retire_history_cycle[i] < limit_cycle) count = retire_history_count[i];
    return count;
  endfunction

  function void check_register(bit [13:0] address, bit [31:0] value, longint entered);
    case (address)
      COPY_CONSUMER: begin
        // CONSUMER moves only after the status writes it covers, which leave E TX first
        int behind = int'(16'(next_retire - value[15:0]));
        int low = retired_before(entered - COPY_MARGIN);
        if (int'(16'(value[15:0] - next_retire)) <= flushed_slack) behind = 0;
        expect_that(value[31:16] == 0 && behind <= statuses_seen - low, $sformatf(
                    "COPY_CONSUMER read %08h, status writes seen up to index %0d (%0d of them since the read could miss)",
                    value, next_retire, statuses_seen - low));
        add_evidence(0, statuses_seen - behind);
      end
      COPY_STATUS: check_status(value, entered);
      COPY_RECORDS_SPILLED, COPY_RECORDS_FILLED, COPY_DESCRIPTORS_FAILED: begin
        int e = int'(address - COPY_RECORDS_SPILLED) / 4;
        check_counter(e, value, entered);
      end
      default: ;
    endcase
  endfunction

  function void check_status(bit [31:0] value, longint entered);
    int state = int'(value[1:0]);
    int cause = int'(value[7:4]);
    bit [15:0] index = value[31:16];
    expect_that(value[3:2] == 0 && value[15:8] == 0, $sformatf("COPY_STATUS read %08h", value));
    if (state == COPY_STOPPED && !episode && producer_overrun) begin
      expect_that(cause == CAUSE_FORMAT && index == next_retire, $sformatf(
                  "COPY_STATUS read %08h, expected a FORMAT stop at CONSUMER %0d for the producer",
                  value, next_retire));
      stopped_seen = 1;
      return;
    end
    if (state == COPY_STOPPED && episode && episode_cause == CAUSE_LINK_DOWN &&
        cause == CAUSE_LINK_DOWN && int'(16'(index - episode_index)) <= flushed_slack) begin
      stopped_seen = 1;
      return;
    end
    if (state == COPY_STOPPED) begin
      expect_that(episode, $sformatf("COPY_STATUS read %08h, STOPPED with no error", value));
      if (!episode) return;
      expect_that(cause == episode_cause && index == episode_index, $sformatf(
                  "COPY_STATUS read %08h, expected stop with %s at index %0d", value,
                  copy_cause_name(episode_cause), episode_index));
      stopped_seen = 1;
      add_evidence(0, statuses_seen);
      return;
    end
    // The engine shows STOPPING from the moment it finds an error, which can be before the
    // failing status write and before earlier descriptors retire
    if (state == COPY_STOPPING) begin
      expect_that(episode || producer_overrun || failure_in_flight(), $sformatf(
                  "COPY_STATUS read %08h, STOPPING with no error", value));
      return;
    end
    expect_that(cause == 0, $sformatf("COPY_STATUS read %08h, cause set while not stopped", value));
    expect_that(!stopped_seen, $sformatf(
                "COPY_STATUS read %08h after STOPPED was read and before an error clear", value));
  endfunction

  // Counter range: events surely counted before the read, up to events seen by its completion
  function void check_counter(int e, bit [31:0] value, longint entered);
    longint low = 0;
    longint high = event_slack[e];
    string names[3] = '{"COPY_RECORDS_SPILLED", "COPY_RECORDS_FILLED", "COPY_DESCRIPTORS_FAILED"};
    foreach (event_cycle[e][i]) begin
      longint at = event_cycle[e][i];
      if (at > clear_cycle[e] + COPY_MARGIN && at < entered - COPY_MARGIN) low++;
      if (at > clear_cycle[e] - COPY_MARGIN) high++;
    end
    if (e == COPY_EVENT_FAILED) high += in_flight();
    expect_that(longint'(value) >= low && longint'(value) <= high, $sformatf(
                "%s read %0d, expected %0d to %0d", names[e], value, low, high));
    if (last_valid[e])
      expect_that(value >= last_value[e], $sformatf("%s read %0d after %0d", names[e], value,
                                                    last_value[e]));
    last_value[e] = value;
    last_valid[e] = 1;
    if (e == COPY_EVENT_FILLED && !filled_cleared) add_evidence(int'(value), 0);
  endfunction

  function void make_loose(gva_tb_copy_desc d, bit enclave_link);
    d.loose = 1;
    d.loose_cause[CAUSE_LINK_DOWN] = 1;
    d.loose_cause[CAUSE_NO_KEY] = 1;
    if (!enclave_link) d.loose_cause[CAUSE_ABORTED] = 1;
  endfunction

  // Link changes
  function void link_change(int side, bit up);
    if (side == SIDE_E) begin
      enclave_link_seen = up;
      if (up) return;

      // Nothing in flight can leave: no status writes, and CONSUMER stays. A descriptor that
      // retired just before may have had its status write flushed.
      event_slack[COPY_EVENT_FILLED] += 64;

      // A fill record counted as entered may have had its writes flushed from E TX, and it never
      // has to leave
      foreach (descs[i])
      if (descs[i].operation == COPY_OP_FILL && !descs[i].format_error)
        foreach (descs[i].records[k])
        if (!descs[i].records[k].written && descs[i].records[k].read_number >= 0 &&
            descs[i].reads[descs[i].records[k].read_number] != null)
          fill_flush_slack++;
      event_slack[COPY_EVENT_FAILED] += in_flight();
      flushed_slack = in_flight();
      if (!episode) start_episode(CAUSE_LINK_DOWN, next_retire);
      irq_allowed++;
      irq_owed = 0;
      foreach (descs[i]) make_loose(descs[i], 1);
      return;
    end
    if (up) return;

    // Host link down: spill records flushed fail with LINK_DOWN, fill reads end with an abort
    host_down_cycle = model.cycle;
    foreach (descs[i]) make_loose(descs[i], 0);
  endfunction

  // Zeroize of a context: its records in flight may be discarded or fail their tag check
  function void zeroize(int c);
    foreach (descs[i])
    foreach (descs[i].records[k])
    if (descs[i].records[k].context_id == c) begin
      descs[i].loose = 1;
      descs[i].loose_cause[CAUSE_NO_KEY] = 1;
      descs[i].loose_cause[CAUSE_ABORTED] = 1;
    end
  endfunction

  // Every cycle: bus master enable edges
  function void tick();
    bit bme = model.cfg[SIDE_E].bus_master_enable;
    if (bme_seen && !bme) bme_off_cycle = model.cycle;
    bme_seen = bme;
  endfunction

  // End of test: interrupts owed and records that never left
  function void final_check();
    bit [63:0] open[$];
    expect_that(!irq_owed, $sformatf("interrupt owed since cycle %0d never requested",
                                     irq_owed_cycle));
    irq_owed = 0;

    // Ciphertext whose metadata never came, and shared enclave records never sealed
    foreach (host_data[address]) begin
      gva_tb_copy_record record = host_data[address];
      bit relaxed = record.owner != null && (record.owner.loose || record.owner.dynamic_record >= 0);
      if (record.sealed || relaxed) continue;
      if (record.cipher_bytes > 0 || (record.owner == null && record.source_bytes == 256))
        open.push_back(address);
    end
    foreach (open[i])
    fail($sformatf("record at host address %h has %0d ciphertext bytes on H TX and no metadata",
                   open[i], host_data[open[i]].cipher_bytes));
    host_data.delete();
    host_metadata.delete();
  endfunction

  function void report();
    $display("[%0t] copy engine model: %0d descriptors retired, %0d failed, %0d records spilled, %0d filled, %0d shared enclave records, %0d interrupts",
             $time, descriptors_retired, descriptors_failed, records_spilled, records_filled,
             lazy_records, interrupts);
  endfunction
endclass
