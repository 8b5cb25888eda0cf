// Sealed-path reference model

// Global sealed-path registers of side E
localparam bit [13:0] VECTOR_SEAL = 14'h05C;
localparam bit [13:0] SEAL_EVENT = 14'h078;
localparam bit [13:0] SEAL_EVENT_MASK = 14'h07C;
localparam bit [13:0] SEAL_GRACE = 14'h640;
localparam bit [13:0] SEAL_LIMIT_LO = 14'h644;
localparam bit [13:0] SEAL_LIMIT_HI = 14'h648;
localparam bit [13:0] KEY_REFUSAL = 14'h650;
localparam bit [13:0] KEY_STATUS = 14'h654;
localparam bit [13:0] HOLD_TIMEOUT = 14'h6A0;
localparam bit [13:0] QUARANTINE_THRESHOLD = 14'h6A4;
localparam bit [13:0] QUARANTINE_STATUS = 14'h6A8;
localparam bit [13:0] HOLD_STATUS = 14'h6AC;

// Per-context key registers
localparam bit [13:0] CTX_KEY_BASE = 14'h2000;
localparam bit [13:0] CTX_SALT_SEND = 14'h00;
localparam bit [13:0] CTX_SALT_RECEIVE = 14'h04;
localparam bit [13:0] CTX_EPOCH = 14'h08;
localparam bit [13:0] CTX_KEY_STATUS = 14'h0C;
localparam bit [13:0] CTX_COUNTER_LO = 14'h10;
localparam bit [13:0] CTX_COUNTER_HI = 14'h14;
localparam bit [13:0] CTX_CONTROL = 14'h18;
localparam bit [13:0] CTX_HOLDS = 14'h1C;

// Per-context seal registers
localparam bit [13:0] CTX_SEAL_BASE = 14'h2800;
localparam bit [13:0] CTX_REPLAY_MARK_LO = 14'h00;
localparam bit [13:0] CTX_REPLAY_MARK_HI = 14'h04;
localparam bit [13:0] CTX_REPLAY_STATUS = 14'h08;
localparam bit [13:0] CTX_DROP_COUNT = 14'h10;
localparam bit [13:0] CTX_TAG_FAIL_COUNT = 14'h14;
localparam bit [13:0] CTX_REPLAY_COUNT = 14'h18;
localparam bit [13:0] CTX_QUARANTINE_FAILS = 14'h1C;

// SEAL_EVENT bits
localparam int SEAL_EVENT_KEY_REFUSED = 0;
localparam int SEAL_EVENT_NO_KEY = 1;
localparam int SEAL_EVENT_EXHAUSTED = 2;
localparam int SEAL_EVENT_QUARANTINE_DROP = 3;
localparam int SEAL_EVENT_QUARANTINE_ENTERED = 4;

// KEY_REFUSAL reasons
localparam int REFUSAL_ACTIVE = 1;
localparam int REFUSAL_GRACE = 2;
localparam int REFUSAL_HELD = 3;

localparam int SEAL_CONTEXTS = 16;
localparam int KEY_LOAD_CYCLES = 200;
localparam int ZEROIZE_CYCLES = 16;
localparam int KEY_READY_CYCLES = 8;
localparam int RESET_SCRUB_CYCLES = 96;
localparam int LINK_ZEROIZE_CYCLES = 80;

// Cycles around a zeroize in which a sealed TLP may see the old or the new key state
localparam int ZEROIZE_MARGIN = 48;

function automatic bit [13:0] ctx_key_reg(int c, bit [13:0] offset);
  return CTX_KEY_BASE + 14'('h40 * c) + offset;
endfunction

function automatic bit [13:0] ctx_seal_reg(int c, bit [13:0] offset);
  return CTX_SEAL_BASE + 14'('h40 * c) + offset;
endfunction

// Key and outbound record state of one context
class gva_tb_seal_context;
  bit [255:0] key[2];
  bit slot_valid[2];
  bit slot_loading[2];
  bit active;
  bit [31:0] epoch;
  bit [63:0] counter;
  bit [31:0] salt_send;
  bit [31:0] salt_receive;
  bit rollover_pending;
  bit grace_on;
  longint grace_start;

  // Open outbound record
  bit open;
  bit [63:0] open_index;
  int open_next;
  bit [255:0] open_key;
  bit [31:0] open_salt;
  bit [63:0] open_counter;
  bit [31:0] open_epoch;
  logic [7:0] open_plain[256];
  logic [7:0] open_stream[256];

  function bit enabled();
    return slot_valid[active];
  endfunction

  function gva_tb_seal_context copy();
    gva_tb_seal_context twin = new this;
    return twin;
  endfunction
endclass

class gva_tb_seal_model;
  gva_tb_model model;
  gva_tb_seal_context ctx[SEAL_CONTEXTS];

  // State of each context just before its latest zeroize
  gva_tb_seal_context before_zeroize[SEAL_CONTEXTS];
  longint zeroize_cycle[SEAL_CONTEXTS];
  int zeroize_margin[SEAL_CONTEXTS];

  // Counter range after a record that may or may not have started
  bit [63:0] counter_high[SEAL_CONTEXTS];

  // Global registers
  bit [4:0] vector_seal;
  bit [4:0] seal_event;
  bit [4:0] seal_event_unknown;
  bit [4:0] seal_event_mask;
  bit [15:0] seal_grace;
  bit [63:0] seal_limit;
  bit [31:0] key_refusal;
  bit key_refusal_unknown;
  bit [15:0] hold_timeout;
  bit [7:0] quarantine_threshold;
  bit [15:0] quarantine;

  // Per-context registers
  bit [31:0] counter_low_held[SEAL_CONTEXTS];
  bit [63:0] replay_mark[SEAL_CONTEXTS];
  bit [31:0] replay_mark_low_held[SEAL_CONTEXTS];
  bit replay_status[SEAL_CONTEXTS];
  bit [15:0] drop_count[SEAL_CONTEXTS];
  int drop_slack[SEAL_CONTEXTS];
  bit [15:0] tag_fail_count[SEAL_CONTEXTS];
  int tag_fail_slack[SEAL_CONTEXTS];
  int quarantine_slack[SEAL_CONTEXTS];
  bit [15:0] replay_count[SEAL_CONTEXTS];
  int replay_slack[SEAL_CONTEXTS];
  bit [7:0] quarantine_fails[SEAL_CONTEXTS];
  int holds[SEAL_CONTEXTS][2];

  // Key port transfer being loaded
  bit key_busy;
  int key_context;
  int key_slot;

  // Host image of sealed bytes that every test checks at its end
  bit sealed_byte[bit [63:0]];
  bit [63:0] metadata_last_counter[SEAL_CONTEXTS];
  bit metadata_seen[SEAL_CONTEXTS];
  int metadata_context[bit [63:0]];
  int records_sealed;
  int records_abandoned;

  function new(gva_tb_model model);
    this.model = model;
    reset();
  endfunction

  function void reset();
    for (int c = 0; c < SEAL_CONTEXTS; c++) begin
      ctx[c] = new();
      before_zeroize[c] = null;
      zeroize_cycle[c] = -1000000;
      zeroize_margin[c] = ZEROIZE_MARGIN;
      counter_high[c] = '0;
      counter_low_held[c] = '0;
      replay_mark[c] = '0;
      replay_mark_low_held[c] = '0;
      replay_status[c] = 0;
      drop_count[c] = '0;
      drop_slack[c] = 0;
      tag_fail_count[c] = '0;
      replay_count[c] = '0;
      replay_slack[c] = 0;
      tag_fail_slack[c] = 0;
      quarantine_slack[c] = 0;
      quarantine_fails[c] = '0;
      holds[c][0] = 0;
      holds[c][1] = 0;
      metadata_seen[c] = 0;
    end
    set_vector(5'd4);
    seal_event = '0;
    seal_event_unknown = '0;
    seal_event_mask = 5'h1F;
    seal_grace = 16'd1000;
    seal_limit = '1;
    key_refusal = '0;
    key_refusal_unknown = 0;
    hold_timeout = 16'd1000;
    quarantine_threshold = 8'd16;
    quarantine = '0;
    key_busy = 0;
    metadata_context.delete();
    sealed_byte.delete();
  endfunction

  // Events and interrupt
  function void set_vector(bit [4:0] vector);
    model.scoreboard.irq_early_allowed[SIDE_E][vector_seal] = 0;
    vector_seal = vector;
    model.scoreboard.irq_early_allowed[SIDE_E][vector_seal] = 1;
  endfunction

  function void raise_event(int bit_index, bit certain = 1);
    bit was_set = seal_event[bit_index];
    if (certain) seal_event[bit_index] = 1;
    else seal_event_unknown[bit_index] = 1;
    if (!seal_event_mask[bit_index])
      model.scoreboard.expect_irq(SIDE_E, int'(vector_seal), VECTOR_SOURCE_SEAL,
                                  certain && !was_set, model.scoreboard.writes_before(
                                  SIDE_E, model.cycle - CROSS_SIDE_MARGIN));
  endfunction

  function void count_drop(int c, event_e event_id, bit [127:0] header);
    model.count(SIDE_E, event_id);
    model.log_error(SIDE_E, event_id, header);
    if (drop_count[c] != '1) drop_count[c]++;
  endfunction

  // Grace period: 0 ended, 1 running, 2 too close to its end to tell
  function int grace_state(int c);
    longint length = longint'(seal_grace) * longint'(model.time_base);
    longint age = model.cycle - ctx[c].grace_start;
    if (!ctx[c].grace_on) return 0;
    if (age < length - 64) return 1;
    if (age > length + length / 4 + 2 * longint'(model.time_base) + 64) begin
      ctx[c].grace_on = 0;
      return 0;
    end
    return 2;
  endfunction

  // Key port transfer, which register reads of side E in flight may see or miss
  function void key_taken(int c, int slot, bit zeroize, bit [255:0] key);
    gva_tb_cpl_expect reads[$];
    foreach (model.scoreboard.completions[SIDE_E][i])
    if (model.scoreboard.completions[SIDE_E][i].kind == EXPECT_REGISTER)
      reads.push_back(model.scoreboard.completions[SIDE_E][i]);
    key_apply(c, slot, zeroize, key);
    accept_later_state(reads);
  endfunction

  // Add the state after a key transfer as a second value of reads that were in flight
  function void accept_later_state(gva_tb_cpl_expect reads[$]);
    foreach (reads[k]) begin
      gva_tb_cpl_expect item = reads[k];
      bit [13:0] offset = {item.request.address[13:2], 2'b00};
      for (int i = 0; i < item.request.length_dw() && i < 2; i++) begin
        bit [13:0] address = offset + 14'(4 * i);
        bit [31:0] care;
        bit [31:0] value;
        if (!owns(address) || item.use_range[i]) continue;
        value = model.register_read(SIDE_E, address, care);
        if (value == item.data[i] && care == item.care[i]) continue;
        item.alt_value[i].push_back(value);
        item.alt_care[i].push_back(care);
      end
    end
  endfunction

  function void key_apply(int c, int slot, bit zeroize, bit [255:0] key);
    gva_tb_seal_context state = ctx[c];
    int reason = 0;
    int grace;

    // A new transfer means the previous load or zeroize has finished
    if (key_busy) key_ready();
    if (zeroize) begin
      zeroize_context(c, ZEROIZE_MARGIN);
      key_busy = 1;
      key_context = c;
      key_slot = -1;
      return;
    end
    grace = grace_state(c);
    if (grace == 2)
      $display("[%0t] seal model: key write to context %0d near the end of its grace period",
               $time, c);
    if (slot == state.active && state.enabled()) reason = REFUSAL_ACTIVE;
    else if (slot != state.active && grace != 0) reason = REFUSAL_GRACE;
    else if (holds[c][slot] != 0) reason = REFUSAL_HELD;
    if (reason inside {0, REFUSAL_HELD} && !model.sealed_read.holds_settled(c))
      model.sealed_read.test_error($sformatf(
                                   "key write to context %0d while a sealed read may take or end a slot hold",
                                   c));
    if (reason != 0) begin
      key_refusal = {1'b1, 11'h0, 4'(c), 7'h0, 1'(slot), 6'h0, 2'(reason)};
      raise_event(SEAL_EVENT_KEY_REFUSED);
      return;
    end
    state.slot_valid[slot] = 0;
    state.slot_loading[slot] = 1;
    state.key[slot] = key;
    key_busy = 1;
    key_context = c;
    key_slot = slot;
  endfunction

  // Ready rose again after a transfer
  function void key_ready();
    if (key_busy && key_slot >= 0 && ctx[key_context].slot_loading[key_slot]) begin
      ctx[key_context].slot_loading[key_slot] = 0;
      ctx[key_context].slot_valid[key_slot] = 1;
    end
    key_busy = 0;
  endfunction

  // Zeroize of one context by the key port or by the enclave link going down
  function void zeroize_context(int c, int margin);
    gva_tb_seal_context state = ctx[c];
    int pending = 0;
    model.sealed_read.zeroize(c);
    if (model.copy != null) model.copy.zeroize(c);
    if (state.enabled() || state.open) before_zeroize[c] = state.copy();
    zeroize_cycle[c] = model.cycle;
    zeroize_margin[c] = margin;
    if (state.open) records_abandoned++;
    state.open = 0;
    state.key[0] = '0;
    state.key[1] = '0;
    state.slot_valid[0] = 0;
    state.slot_valid[1] = 0;
    state.slot_loading[0] = 0;
    state.slot_loading[1] = 0;
    state.rollover_pending = 0;
    state.grace_on = 0;

    // Sealed TLPs still in the outbound stage are discarded or nullified
    for (int i = 0; i < model.scoreboard.posted[SIDE_H].size(); i++) begin
      gva_tb_posted_expect item = model.scoreboard.posted[SIDE_H][i];
      if (item.seal_context == c && !item.optional) begin
        item.optional = 1;
        if (item.write_index < model.scoreboard.write_required[SIDE_H].size())
          model.scoreboard.write_required[SIDE_H][item.write_index] = 0;
        pending++;
        forget_sealed(item.tlp);
      end
    end
    if (pending > 0) begin
      model.counter_slack[SIDE_E][EVENT_ZEROIZE_DISCARD] += pending;
      drop_slack[c] += pending;
      model.log_unknown(SIDE_E);
    end
  endfunction

  function void link_down();
    for (int c = 0; c < SEAL_CONTEXTS; c++)
    zeroize_context(c, LINK_ZEROIZE_CYCLES + ZEROIZE_MARGIN);
  endfunction

  // Record boundary: a pending rollover takes effect
  function void boundary(int c);
    gva_tb_seal_context state = ctx[c];
    if (!state.rollover_pending) return;
    state.rollover_pending = 0;
    state.active = !state.active;
    state.epoch++;
    state.grace_on = 1;
    state.grace_start = model.cycle;
  endfunction

  function void abandon(gva_tb_seal_context state, int c);
    if (!state.open) return;
    state.open = 0;
    if (state == ctx[c]) begin
      records_abandoned++;
      boundary(c);
    end
  endfunction

  // Outbound sealed TLP taken on side E RX
  function void outbound(gva_tb_tlp tlp, int c, bit [63:0] record_index, int record_offset,
                         bit [63:0] translated);
    int bytes = tlp.length_dw() * 4;
    bit rule_break;
    bit near_zeroize;
    rule_break = record_offset % 64 != 0 || bytes % 64 != 0 || record_offset + bytes > 256 ||
        tlp.first_be != 4'hF || tlp.last_be != 4'hF;
    near_zeroize = zeroize_cycle[c] + longint'(zeroize_margin[c]) > tlp.sop_cycle;

    // Poison and rule breaks do not depend on the key state
    if (tlp.ep) begin
      count_drop(c, EVENT_POISON_DROP, tlp.header);
      abandon(ctx[c], c);
      if (before_zeroize[c] != null) before_zeroize[c].open = 0;
      return;
    end
    if (rule_break) begin
      count_drop(c, EVENT_SEALED_DROP, tlp.header);
      return;
    end

    // Near a zeroize the TLP sees the old or the new state
    if (near_zeroize && before_zeroize[c] != null) begin
      gva_tb_seal_context old_state = before_zeroize[c];
      decide(old_state, c, tlp, record_index, record_offset, translated, 0);
      if (old_state.counter > counter_high[c]) counter_high[c] = old_state.counter;
      model.counter_slack[SIDE_E][EVENT_SEALED_DROP]++;
      model.counter_slack[SIDE_E][EVENT_ZEROIZE_DISCARD]++;
      drop_slack[c]++;
      seal_event_unknown[SEAL_EVENT_NO_KEY] = 1;
      if (!seal_event_mask[SEAL_EVENT_NO_KEY]) raise_event(SEAL_EVENT_NO_KEY, 0);
      model.log_unknown(SIDE_E);
      ctx[c].open = 0;
      return;
    end
    decide(ctx[c], c, tlp, record_index, record_offset, translated, 1);
  endfunction

  // Outcome per the precedence of outbound sealed TLPs
  function void decide(gva_tb_seal_context state, int c, gva_tb_tlp tlp, bit [63:0] record_index,
                       int record_offset, bit [63:0] translated, bit certain);
    int bytes = tlp.length_dw() * 4;
    bit real_state = (state == ctx[c]);
    if (quarantine[c]) begin
      if (real_state) begin
        count_drop(c, EVENT_SEALED_DROP, tlp.header);
        raise_event(SEAL_EVENT_QUARANTINE_DROP);
      end
      abandon(state, c);
      return;
    end
    if (record_offset == 0) begin
      if (!state.enabled() || state.salt_send == state.salt_receive) begin
        if (real_state) begin
          count_drop(c, EVENT_SEALED_DROP, tlp.header);
          raise_event(SEAL_EVENT_NO_KEY);
        end
        abandon(state, c);
        return;
      end
      if (state.counter >= seal_limit) begin
        if (real_state) begin
          count_drop(c, EVENT_SEALED_DROP, tlp.header);
          raise_event(SEAL_EVENT_EXHAUSTED);
        end
        abandon(state, c);
        return;
      end
      if (real_state && counter_high[c] > state.counter)
        model.scoreboard.check(0, $sformatf(
                               "testbench: context %0d starts a record while its counter is %0d or up to %0d",
                               c,
                               state.counter,
                               counter_high[c]
                               ));
      abandon(state, c);
      if (real_state) boundary(c);
      state.open = 1;
      state.open_index = record_index;
      state.open_next = 0;
      state.open_key = state.key[state.active];
      state.open_salt = state.salt_send;
      state.open_counter = state.counter;
      state.open_epoch = state.epoch;
      gcm_keystream(state.open_key, state.open_salt, state.open_counter, state.open_stream);
      state.counter++;
    end else if (!(state.open && state.open_index == record_index &&
                   state.open_next == record_offset)) begin
      if (real_state) count_drop(c, EVENT_SEALED_DROP, tlp.header);
      return;
    end
    seal_tlp(state, c, tlp, record_offset, translated, certain);
  endfunction

  // Ciphertext TLP and, at the end of a record, its metadata write
  function void seal_tlp(gva_tb_seal_context state, int c, gva_tb_tlp tlp, int record_offset,
                         bit [63:0] translated, bit certain);
    gva_tb_tlp sealed = new();
    int bytes = tlp.length_dw() * 4;
    sealed.fmt_type = tlp.fmt_type;
    sealed.sop_cycle = tlp.sop_cycle;
    sealed.eop_cycle = tlp.eop_cycle;
    sealed.tc = tlp.tc;
    sealed.attr = tlp.attr;
    sealed.length = tlp.length;
    sealed.first_be = 4'hF;
    sealed.last_be = 4'hF;
    for (int i = 0; i < tlp.length_dw(); i++) begin
      bit [31:0] word;
      for (int b = 0; b < 4; b++) begin
        int index = record_offset + 4 * i + b;
        state.open_plain[index] = tlp.payload[i][8*b+:8];
        word[8*b+:8] = tlp.payload[i][8*b+:8] ^ state.open_stream[index];
      end
      sealed.payload.push_back(word);
    end
    sealed.pack();
    emit(sealed, translated, c, certain);
    state.open_next = record_offset + bytes;
    if (state.open_next < 256) return;

    // Record complete
    begin
      logic [7:0] ciphertext[256];
      logic [127:0] tag;
      logic [7:0] metadata[32];
      gva_tb_tlp write = new();
      bit [63:0] address;
      bit [63:0] mask = (64'h1 << model.metadata_size) - 1;
      gcm_seal_record(state.open_key, state.open_salt, state.open_counter, state.open_index,
                      4'(c), state.open_epoch, state.open_plain, ciphertext, tag);
      for (int i = 0; i < bytes; i++)
      if (ciphertext[record_offset+i] !== (state.open_plain[record_offset+i] ^
                                           state.open_stream[record_offset+i]))
        model.scoreboard.check(0, "testbench: keystream and record model differ");
      gcm_metadata(state.open_counter, state.open_epoch, tag, metadata);
      address = (model.metadata_base & ~mask) | ((64'd32 * state.open_index) & mask);
      write.fmt_type = FMT_TYPE_MWR32;
      write.sop_cycle = tlp.sop_cycle;
      write.eop_cycle = tlp.eop_cycle;
      write.tc = tlp.tc;
      write.attr = tlp.attr;
      write.length = 10'd8;
      write.first_be = 4'hF;
      write.last_be = 4'hF;
      for (int i = 0; i < 8; i++)
      write.payload.push_back({metadata[4*i+3], metadata[4*i+2], metadata[4*i+1], metadata[4*i]});
      write.pack();
      metadata_context[address] = c;
      emit(write, address, c, certain);
      state.open = 0;
      if (state == ctx[c]) begin
        records_sealed++;
        boundary(c);
      end
    end
  endfunction

  // Expected write toward the host, tagged with its context
  function void emit(gva_tb_tlp tlp, bit [63:0] address, int c, bit certain);
    int first = model.scoreboard.posted[SIDE_H].size();

    // Drop a write toward a host link that is down, near the change as a flush instead
    if (!model.cfg[SIDE_H].link_up) begin
      if (!certain || model.cycle - model.link_change_cycle[SIDE_H] < CROSS_SIDE_MARGIN) begin
        model.counter_slack[SIDE_E][EVENT_LINK_DOWN_DROP]++;
        model.counter_low_slack[SIDE_E][EVENT_LINK_DOWN_DROP]++;
      end else begin
        model.count(SIDE_E, EVENT_LINK_DOWN_DROP);
      end
      return;
    end
    model.forward_write(SIDE_E, tlp, address);
    for (int i = first; i < model.scoreboard.posted[SIDE_H].size(); i++) begin
      model.scoreboard.posted[SIDE_H][i].seal_context = c;
      if (!certain) model.scoreboard.posted[SIDE_H][i].optional = 1;
    end
    if (!certain) model.scoreboard.write_required[SIDE_H][$] = 0;
    for (int i = 0; i < tlp.length_dw() * 4; i++) begin
      if (certain) sealed_byte[address+64'(i)] = 1;
      else sealed_byte.delete(address + 64'(i));
    end
  endfunction

  function void forget_sealed(gva_tb_tlp tlp);
    for (int i = 0; i < tlp.length_dw() * 4; i++) sealed_byte.delete(tlp.address + 64'(i));
  endfunction

  // Metadata seen on side H TX: counters of a context strictly increase
  function void observe_host_write(gva_tb_tlp tlp);
    bit [63:0] counter;
    int c = -1;
    if (!metadata_context.exists(tlp.address) || tlp.length_dw() != 8) return;
    for (int i = 0; i < model.scoreboard.posted[SIDE_H].size() && i < 64 && c < 0; i++)
    if (model.scoreboard.same_write(model.scoreboard.posted[SIDE_H][i].tlp, tlp))
      c = model.scoreboard.posted[SIDE_H][i].seal_context;
    if (c < 0) begin
      check_epoch(tlp);
      return;
    end
    counter = {tlp.payload[1], tlp.payload[0]};
    if (metadata_seen[c])
      model.scoreboard.check(counter > metadata_last_counter[c], $sformatf(
                             "context %0d metadata counter %0d after %0d",
                             c,
                             counter,
                             metadata_last_counter[c]
                             ));
    metadata_seen[c] = 1;
    metadata_last_counter[c] = counter;
  endfunction

  // Name the rule when a metadata write that differs from the model carries another epoch
  function void check_epoch(gva_tb_tlp tlp);
    foreach (model.scoreboard.posted[SIDE_H][i]) begin
      gva_tb_posted_expect item = model.scoreboard.posted[SIDE_H][i];
      if (i >= 64) break;
      if (item.seal_context < 0 || item.tlp.address != tlp.address ||
          item.tlp.length_dw() != 8 || item.tlp.payload.size() != 8)
        continue;
      model.scoreboard.check(tlp.payload[2] == item.tlp.payload[2], $sformatf(
                             "context %0d metadata write %s carries epoch %0d, expected epoch %0d: a record takes the epoch and slot in effect when it starts, and a pending rollover takes effect at the record boundary before it (Keys, epochs and counters)",
                             item.seal_context, tlp.describe(), tlp.payload[2],
                             item.tlp.payload[2]));
      return;
    end
  endfunction

  function bit owns(bit [13:0] address);
    return (address >= 14'h640 && address < 14'h800) || (address >= 14'h2000 && address < 14'h2C00)
        || address inside {VECTOR_SEAL, SEAL_EVENT, SEAL_EVENT_MASK};
  endfunction

  // Register writes of side E; return 1 when the offset belongs to the sealed path
  function bit register_write(bit [13:0] address, bit [31:0] data, bit [31:0] enables);
    bit [31:0] value;
    int c = int'(address[9:6]);
    bit [13:0] offset = {8'h0, address[5:0]};
    case (address) inside
      VECTOR_SEAL: begin
        value = model.merge({27'h0, vector_seal}, data, enables);
        set_vector(value[4:0]);
      end
      SEAL_EVENT: begin
        value = data & enables;
        seal_event &= ~value[4:0];
        seal_event_unknown &= ~value[4:0];
      end
      SEAL_EVENT_MASK: begin
        value = model.merge({27'h0, seal_event_mask}, data, enables);
        for (int i = 0; i < 5; i++) begin
          if (seal_event_mask[i] && !value[i] && (seal_event[i] || seal_event_unknown[i]))
            model.scoreboard.expect_irq(SIDE_E, int'(vector_seal), VECTOR_SOURCE_SEAL,
                                        seal_event[i], 0);
        end
        seal_event_mask = value[4:0];
      end
      SEAL_GRACE: begin
        value = model.merge({16'h0, seal_grace}, data, enables);
        seal_grace = value[15:0];
      end
      SEAL_LIMIT_LO: seal_limit[31:0] = model.merge(seal_limit[31:0], data, enables);
      SEAL_LIMIT_HI: seal_limit[63:32] = model.merge(seal_limit[63:32], data, enables);
      KEY_REFUSAL: begin
        if (data[31] && enables[31]) begin
          key_refusal = '0;
          key_refusal_unknown = 0;
        end
      end
      HOLD_TIMEOUT: begin
        value = model.merge({16'h0, hold_timeout}, data, enables);
        hold_timeout = value[15:0];
      end
      QUARANTINE_THRESHOLD: begin
        value = model.merge({24'h0, quarantine_threshold}, data, enables);
        quarantine_threshold = value[7:0];
      end
      QUARANTINE_STATUS: begin
        value = data & enables;
        for (int q = 0; q < SEAL_CONTEXTS; q++) begin
          if (value[q]) begin
            quarantine[q] = 0;
            quarantine_fails[q] = '0;
            quarantine_slack[q] = 0;
          end
        end
      end
      [14'h2000 : 14'h23FF]: ctx_key_write(c, offset, data, enables);
      [14'h2800 : 14'h2BFF]: ctx_seal_write(c, offset, data, enables);
      default: return (address >= 14'h640 && address < 14'h800);
    endcase
    return 1;
  endfunction

  function void ctx_key_write(int c, bit [13:0] offset, bit [31:0] data, bit [31:0] enables);
    gva_tb_seal_context state = ctx[c];
    case (offset)
      CTX_SALT_SEND: state.salt_send = model.merge(state.salt_send, data, enables);
      CTX_SALT_RECEIVE: state.salt_receive = model.merge(state.salt_receive, data, enables);
      CTX_COUNTER_LO: counter_low_held[c] = model.merge(counter_low_held[c], data, enables);
      CTX_COUNTER_HI: begin
        bit [63:0] restored = {model.merge(32'h0, data, enables), counter_low_held[c]};
        if (restored > state.counter) state.counter = restored;
        if (state.counter > counter_high[c]) counter_high[c] = '0;
      end
      CTX_CONTROL: begin
        if (data[0] && enables[0] && state.slot_valid[!state.active]) begin
          state.rollover_pending = 1;
          if (!state.open) boundary(c);
        end
      end
      default: ;
    endcase
  endfunction

  function void ctx_seal_write(int c, bit [13:0] offset, bit [31:0] data, bit [31:0] enables);
    case (offset)
      CTX_REPLAY_MARK_LO:
      replay_mark_low_held[c] = model.merge(replay_mark_low_held[c], data, enables);
      CTX_REPLAY_MARK_HI: begin
        bit [63:0] restored = {model.merge(32'h0, data, enables), replay_mark_low_held[c]};
        if (restored > replay_mark[c] || !replay_status[c]) replay_mark[c] = restored;
        replay_status[c] = 1;
      end
      CTX_DROP_COUNT: begin
        drop_count[c] = '0;
        drop_slack[c] = 0;
      end
      CTX_TAG_FAIL_COUNT: begin
        tag_fail_count[c] = '0;
        tag_fail_slack[c]  = 0;
      end
      CTX_REPLAY_COUNT: begin
        replay_count[c] = '0;
        replay_slack[c] = 0;
      end
      default: ;
    endcase
  endfunction

  // Register reads of side E
  function bit [31:0] register_read(bit [13:0] address, inout bit [31:0] care);
    int c = int'(address[9:6]);
    bit [13:0] offset = {8'h0, address[5:0]};
    bit [31:0] value = '0;
    care = '1;
    case (address) inside
      VECTOR_SEAL: return {27'h0, vector_seal};
      SEAL_EVENT: begin
        care = ~{27'h0, seal_event_unknown};
        return {27'h0, seal_event};
      end
      SEAL_EVENT_MASK: return {27'h0, seal_event_mask};
      SEAL_GRACE: return {16'h0, seal_grace};
      SEAL_LIMIT_LO: return seal_limit[31:0];
      SEAL_LIMIT_HI: return seal_limit[63:32];
      KEY_REFUSAL: begin
        if (key_refusal_unknown) care = '0;
        return key_refusal;
      end
      KEY_STATUS: begin
        for (int k = 0; k < SEAL_CONTEXTS; k++) value[k] = ctx[k].enabled();
        return value;
      end
      HOLD_TIMEOUT: return {16'h0, hold_timeout};
      QUARANTINE_THRESHOLD: return {24'h0, quarantine_threshold};
      QUARANTINE_STATUS: return {16'h0, quarantine};
      HOLD_STATUS: return 32'(NUM_HOLD_BUFFERS);
      [14'h2000 : 14'h23FF]: return ctx_key_read(c, offset, care);
      [14'h2800 : 14'h2BFF]: begin
        case (offset)
          CTX_REPLAY_MARK_LO: return replay_mark[c][31:0];
          CTX_REPLAY_MARK_HI: return replay_mark[c][63:32];
          CTX_REPLAY_STATUS: return {31'h0, replay_status[c]};
          CTX_DROP_COUNT: return {16'h0, drop_count[c]};
          CTX_TAG_FAIL_COUNT: return {16'h0, tag_fail_count[c]};
          CTX_REPLAY_COUNT: return {16'h0, replay_count[c]};
          CTX_QUARANTINE_FAILS: return {24'h0, quarantine_fails[c]};
          default: return '0;
        endcase
      end
      default: return '0;
    endcase
  endfunction

  function bit [31:0] ctx_key_read(int c, bit [13:0] offset, inout bit [31:0] care);
    gva_tb_seal_context state = ctx[c];
    case (offset)
      CTX_SALT_SEND: return state.salt_send;
      CTX_SALT_RECEIVE: return state.salt_receive;
      CTX_EPOCH: return state.epoch;
      CTX_KEY_STATUS: begin
        if (grace_state(c) == 2) care[4] = 0;

        // A slot being loaded turns valid at any time up to the load bound
        for (int slot = 0; slot < 2; slot++) if (state.slot_loading[slot]) care[slot] = 0;
        if (counter_high[c] > state.counter) care[5] = 0;
        return {
          25'h0,
          state.open,
          state.counter >= seal_limit,
          grace_state(c) == 1,
          state.rollover_pending,
          state.active,
          state.slot_valid[1],
          state.slot_valid[0]
        };
      end
      CTX_COUNTER_LO: begin
        if (counter_high[c] > state.counter) care = '0;
        return state.counter[31:0];
      end
      CTX_COUNTER_HI: begin
        if (counter_high[c][63:32] != state.counter[63:32]) care = '0;
        return state.counter[63:32];
      end
      CTX_HOLDS: return {18'h0, 6'(holds[c][1]), 2'h0, 6'(holds[c][0])};
      default: return '0;
    endcase
  endfunction

  // Range of a per-context counter read; return 1 when the read is a range
  function bit read_range(bit [13:0] address, output bit [31:0] low, output bit [31:0] high);
    int c = int'(address[9:6]);
    if (address >= 14'h2800 && address < 14'h2C00 && address[5:0] == 6'(CTX_DROP_COUNT) &&
        drop_slack[c] > 0) begin
      low  = 32'(drop_count[c]);
      high = low + 32'(drop_slack[c]);
      if (high > 32'hFFFF) high = 32'hFFFF;
      return 1;
    end
    if (address >= 14'h2800 && address < 14'h2C00 && address[5:0] == 6'(CTX_TAG_FAIL_COUNT) &&
        tag_fail_slack[c] > 0) begin
      low  = 32'(tag_fail_count[c]);
      high = low + 32'(tag_fail_slack[c]);
      if (high > 32'hFFFF) high = 32'hFFFF;
      return 1;
    end
    if (address >= 14'h2800 && address < 14'h2C00 && address[5:0] == 6'(CTX_QUARANTINE_FAILS) &&
        quarantine_slack[c] > 0) begin
      low  = 32'(quarantine_fails[c]);
      high = low + 32'(quarantine_slack[c]);
      if (high > 32'hFF) high = 32'hFF;
      return 1;
    end
    if (address >= 14'h2800 && address < 14'h2C00 && address[5:0] == 6'(CTX_REPLAY_COUNT) &&
        replay_slack[c] > 0) begin
      low  = 32'(replay_count[c]);
      high = low + 32'(replay_slack[c]);
      if (high > 32'hFFFF) high = 32'hFFFF;
      return 1;
    end
    return 0;
  endfunction
endclass
