// Record fate across host link events

// Cycles around a change of the host link in which a sealed TLP may be forwarded or dropped
localparam int FATE_EDGE_CYCLES = 128;

// Cycles within which the metadata write follows the data TLP that completed its record
localparam int FATE_METADATA_CYCLES = 256;

// One enclave record of a watched context, from its TLPs on E RX to its writes on H TX
class gva_tb_fate_record;
  int context_id;
  bit [63:0] index;
  bit [63:0] data_address;
  bit [63:0] metadata_address;
  logic [7:0] plaintext[256];
  bit plain_have[256];
  logic [7:0] cipher[256];
  bit cipher_have[256];

  // Every TLP of the record taken on E RX with the host link up and away from its changes
  bit rx_clear = 1;
  int rx_bytes;
  longint rx_last_cycle;

  // The data TLP that completed the record on H TX, and the metadata write behind it
  longint completed_cycle = -1;
  bit metadata_seen;
  bit excused;
  bit reported;
endclass

// Checks that a record's metadata write shares the fate of the data TLP that completed it. The
// ciphertext and tag are checked once the metadata write gives the counter and epoch.
class gva_tb_fate;
  gva_tb_model model;
  bit watched[SEAL_CONTEXTS];
  gva_tb_fate_record by_data[bit [63:0]];
  gva_tb_fate_record by_metadata[bit [63:0]];
  gva_tb_fate_record records[$];
  bit counter_used[SEAL_CONTEXTS][bit [63:0]];
  bit counter_seen[SEAL_CONTEXTS];
  bit [63:0] counter_last[SEAL_CONTEXTS];
  bit host_up = 1;
  longint host_change_cycle = -1000000;

  // Totals for the test report
  int rx_tlps;
  int rx_dropped;
  int records_sealed;
  int records_flushed;
  int lone_metadata;
  int missing_metadata;

  function new(gva_tb_model model);
    this.model = model;
  endfunction

  function void reset();
    for (int c = 0; c < SEAL_CONTEXTS; c++) begin
      watched[c] = 0;
      counter_used[c].delete();
      counter_seen[c] = 0;
    end
    by_data.delete();
    by_metadata.delete();
    records.delete();
  endfunction

  function bit near_change();
    return model.cycle - host_change_cycle < FATE_EDGE_CYCLES;
  endfunction

  // E RX: take a sealed write of a watched context; return 1 when it is one
  function bit enclave_tlp(gva_tb_tlp tlp);
    int window_log2 = int'(model.lut_size[SIDE_E]);
    bit [63:0] offset;
    bit [63:0] lower;
    bit [63:0] segment_mask;
    bit [63:0] translated;
    bit [11:0] control;
    int segment;
    int record_offset;
    int c;
    bit [63:0] index;
    gva_tb_fate_record record;
    if (tlp.bar != 3'd4 || tlp.classify() != TLP_MWR || !model.lut_enable[SIDE_E]) return 0;
    offset = tlp.address & ((64'h1 << window_log2) - 1);
    if (offset[window_log2-1]) return 0;
    segment = int'((offset >> (window_log2 - 7)) & 64'h3F);
    control = model.segment_ctrl[SIDE_E][segment];
    c = int'(control[11:8]);
    if (control[3:0] != 4'hF || !watched[c]) return 0;
    lower = offset & ((64'h1 << (window_log2 - 1)) - 1);
    index = lower >> 8;
    record_offset = int'(lower[7:0]);
    segment_mask = (64'h1 << (window_log2 - 7)) - 1;
    translated = ({model.segment_base[SIDE_E][segment], 12'h000} & ~segment_mask) |
        (offset & segment_mask);
    if (tlp.ep || record_offset % 64 != 0 || tlp.length_dw() % 16 != 0 ||
        record_offset + tlp.length_dw() * 4 > 256 || tlp.first_be != 4'hF || tlp.last_be != 4'hF) begin
      model.scoreboard.check(0, $sformatf(
                             "testbench: sealed TLP %s of watched context %0d is not a plain good case",
                             tlp.describe(), c));
      return 1;
    end
    rx_tlps++;
    if (!by_data.exists(translated - 64'(record_offset))) begin
      record = new();
      record.context_id = c;
      record.index = index;
      record.data_address = translated - 64'(record_offset);
      record.metadata_address = model.sealed_read.metadata_address(index);
      by_data[record.data_address] = record;
      by_metadata[record.metadata_address] = record;
      records.push_back(record);
    end
    record = by_data[translated - 64'(record_offset)];
    for (int i = 0; i < tlp.length_dw() * 4; i++) begin
      record.plaintext[record_offset+i] = tlp.payload[i/4][8*(i%4)+:8];
      record.plain_have[record_offset+i] = 1;
    end
    record.rx_bytes += tlp.length_dw() * 4;
    record.rx_last_cycle = model.cycle;

    // Well inside a down period the TLP is dropped and counted. Near a change it may be
    // forwarded or dropped, and a record with such a TLP may be broken in two, so that its later
    // TLPs continue nothing.
    if (!host_up) rx_dropped++;
    if (!host_up && !near_change()) begin
      model.count(SIDE_E, EVENT_LINK_DOWN_DROP);
      if (model.seal.drop_count[c] != '1) model.seal.drop_count[c]++;
      model.log_unknown(SIDE_E);
    end else if (!host_up || near_change()) begin
      model.counter_slack[SIDE_E][EVENT_LINK_DOWN_DROP]++;
      model.seal.drop_slack[c]++;
      model.log_unknown(SIDE_E);
    end
    if (!host_up || near_change() || !record.rx_clear) begin
      model.counter_slack[SIDE_E][EVENT_SEALED_DROP]++;
      model.seal.drop_slack[c]++;
    end
    if (!host_up || near_change()) record.rx_clear = 0;
    return 1;
  endfunction

  // H TX: a data or metadata write of a watched record; return 1 when it is one
  function bit host_write(gva_tb_tlp tlp);
    bit [63:0] base = {tlp.address[63:8], 8'h00};
    gva_tb_fate_record record;
    int offset;
    int bytes = tlp.length_dw() * 4;
    if (by_metadata.exists(tlp.address) && tlp.length_dw() == 8) begin
      metadata_write(by_metadata[tlp.address], tlp);
      return 1;
    end
    if (!by_data.exists(base)) return 0;
    record = by_data[base];
    offset = int'(tlp.address - base);
    model.scoreboard.check(tlp.requester_id == model.cfg[SIDE_H].bdf && !tlp.ep &&
                           tlp.first_be == 4'hF && tlp.last_be == 4'hF && offset % 4 == 0 &&
                           offset + bytes <= 256 && tlp.payload.size() * 4 == bytes, $sformatf(
                           "H TX sealed write header %s of record %0d", tlp.describe(), record.index));
    for (int i = 0; i < bytes && offset + i < 256 && i / 4 < tlp.payload.size(); i++) begin
      record.cipher[offset+i] = tlp.payload[i/4][8*(i%4)+:8];
      record.cipher_have[offset+i] = 1;
    end
    model.scoreboard.check(record.metadata_seen == 0, $sformatf(
                           "H TX data write %s of record %0d of context %0d after its metadata write",
                           tlp.describe(), record.index, record.context_id));
    if (offset + bytes == 256) begin
      record.completed_cycle = model.cycle;

      // A TLP that was offered when the host link fell can leave whole after it, even once the
      // link is back, while the metadata write behind it is dropped or flushed
      if (!record.excused && tlp.offer_cycle <= model.cfg[SIDE_H].port_fall_cycle + 1) begin
        record.excused = 1;
        records_flushed++;
      end
    end
    return 1;
  endfunction

  // Metadata write: the data TLP that completed the record must have left H TX before it
  function void metadata_write(gva_tb_fate_record record, gva_tb_tlp tlp);
    int c = record.context_id;
    gva_tb_seal_context state = model.seal.ctx[c];
    bit [63:0] counter = {tlp.payload[1], tlp.payload[0]};
    bit [31:0] epoch = tlp.payload[2];
    logic [127:0] tag_seen;
    bit matched = 0;
    bit complete = record.completed_cycle >= 0;
    for (int i = 0; i < 16; i++) tag_seen[127-8*i-:8] = tlp.payload[4+i/4][8*(i%4)+:8];
    if (!complete) lone_metadata++;
    model.scoreboard.check(complete, $sformatf(
                           "H TX metadata write %s of record %0d of context %0d without the data TLP that completed the record: the metadata write is sent right behind that TLP and shares its fate, so it is dropped or flushed with it (Outbound sealing, Link events)",
                           tlp.describe(), record.index, c));
    model.scoreboard.check(!record.metadata_seen, $sformatf(
                           "H TX metadata write %s of record %0d of context %0d sent twice",
                           tlp.describe(), record.index, c));
    model.scoreboard.check(tlp.requester_id == model.cfg[SIDE_H].bdf && !tlp.ep &&
                           tlp.payload[3] == 0 && tlp.first_be == 4'hF && tlp.last_be == 4'hF,
                           $sformatf("H TX metadata header %s of record %0d", tlp.describe(),
                                     record.index));
    record.metadata_seen = 1;
    if (!complete) return;

    // Tag and ciphertext under one slot of the context, with the counter and epoch it carries
    for (int i = 0; i < 256; i++)
    if (!record.plain_have[i]) begin
      model.scoreboard.check(0, $sformatf(
                             "record %0d of context %0d sealed while byte %0d never arrived on E RX",
                             record.index, c, i));
      return;
    end
    for (int slot = 0; slot < 2 && !matched; slot++) begin
      logic [7:0] ciphertext[256];
      logic [127:0] tag;
      gcm_seal_record(state.key[slot], state.salt_send, counter, record.index, 4'(c), epoch,
                      record.plaintext, ciphertext, tag);
      if (tag !== tag_seen) continue;
      matched = 1;
      for (int i = 0; i < 256; i++)
      if (record.cipher_have[i] && ciphertext[i] !== record.cipher[i]) begin
        model.scoreboard.check(0, $sformatf(
                               "H TX ciphertext byte %0d of record %0d of context %0d differs from the model",
                               i, record.index, c));
        break;
      end
    end
    model.scoreboard.check(matched, $sformatf(
                           "record %0d of context %0d: counter %0d epoch %0d tag matches no key of the context",
                           record.index, c, counter, epoch));
    model.scoreboard.check(!counter_used[c].exists(counter), $sformatf(
                           "context %0d metadata counter %0d used twice", c, counter));
    if (counter_seen[c])
      model.scoreboard.check(counter > counter_last[c], $sformatf(
                             "context %0d metadata counter %0d after %0d", c, counter,
                             counter_last[c]));
    counter_used[c][counter] = 1;
    counter_seen[c] = 1;
    counter_last[c] = counter;
    if (state.counter <= counter) state.counter = counter + 1;
    records_sealed++;
  endfunction

  // Every cycle: a completed record whose metadata write is overdue while the host link stayed up,
  // and a record taken well inside an up period that never reached H TX whole
  function void tick();
    bit up = model.cfg[SIDE_H].link_up;
    if (up != host_up) begin
      host_up = up;
      host_change_cycle = model.cycle;
    end
    for (int i = records.size() - 1; i >= 0; i--) begin
      gva_tb_fate_record record = records[i];
      if (record.metadata_seen || record.excused || record.reported) begin
        records.delete(i);
        continue;
      end

      // A link down may flush the metadata write of a record that completed before it
      if (!up) begin
        if (record.completed_cycle < 0 && model.cycle - record.rx_last_cycle < FATE_EDGE_CYCLES)
          record.rx_clear = 0;
        if (record.completed_cycle >= 0) begin
          record.excused = 1;
          records_flushed++;
        end
        continue;
      end
      if (record.completed_cycle >= 0 &&
          model.cycle - record.completed_cycle > FATE_METADATA_CYCLES) begin
        record.reported = 1;
        missing_metadata++;
        model.scoreboard.check(0, $sformatf(
                               "record %0d of context %0d: the data TLP that completed it left H TX at %0d, and no metadata write followed in %0d cycles with the host link up (Outbound sealing)",
                               record.index, record.context_id, record.completed_cycle,
                               FATE_METADATA_CYCLES));
      end else if (record.completed_cycle < 0 && record.rx_clear && record.rx_bytes == 256 &&
                   model.cycle - record.rx_last_cycle > FATE_EDGE_CYCLES + FATE_METADATA_CYCLES) begin
        record.reported = 1;
        model.scoreboard.check(0, $sformatf(
                               "record %0d of context %0d taken on E RX with the host link up never completed on H TX",
                               record.index, record.context_id));
      end
    end
  endfunction

  // End of the test: every completed record has its metadata write, unless a link down excused it
  function void final_check();
    foreach (records[i]) begin
      gva_tb_fate_record record = records[i];
      if (record.metadata_seen || record.excused || record.reported) continue;
      if (record.completed_cycle >= 0)
        model.scoreboard.check(0, $sformatf(
                               "record %0d of context %0d completed on H TX without its metadata write at the end of the test",
                               record.index, record.context_id));
      else if (record.rx_clear && record.rx_bytes == 256)
        model.scoreboard.check(0, $sformatf(
                               "record %0d of context %0d taken on E RX with the host link up never completed on H TX",
                               record.index, record.context_id));
    end
  endfunction

  function void report();
    $display("[%0t] record fate: %0d TLPs taken, %0d while the host link was down, %0d records sealed with their metadata, %0d completed records flushed, %0d lone metadata writes, %0d missing",
             $time, rx_tlps, rx_dropped, records_sealed, records_flushed, lone_metadata,
             missing_metadata);
  endfunction
endclass
