// Expected traffic and comparison

// Cycles by which a sealed-path interrupt may come before the model sees its TLP end
localparam int IRQ_EARLY_CYCLES = 40;

typedef enum int {
  EXPECT_REGISTER,
  EXPECT_STATUS,
  EXPECT_READ
} expect_kind_e;

// Forwarded read as tracked from request to final completion
class gva_tb_read;
  int source;
  int egress;
  gva_tb_tlp request;
  bit [63:0] translated;
  int length_bytes;
  int start_offset;
  int total_bytes;
  bit [7:0] data[$];
  bit later_byte[int];
  bit [7:0] dw_covered[];
  int required_writes;
  int delivered;
  int piece_start[$];
  int piece_end[$];
  int piece_writes[$];
  bit poisoned;
  bit error_seen;
  bit [2:0] error_status;
  bit may_abort;
  bit optional;
  bit done;

  // A sub-request of the read had left when its completer's link fell, so the read had reached
  // the tag allocator and issues no more sub-requests
  bit abort_only;

  // A sealed read ends with a Completer Abort and returns no byte from this offset on
  int abort_at = -1;
endclass

// Sub-request seen on the egress side
class gva_tb_sub;
  gva_tb_read read;
  bit [63:0] address;
  int offset;
  int first_byte;
  int bytes_expected;
  int bytes_received;
  bit [15:0] requester_id;
  bit [7:0] tag;
  longint left_cycle;

  // Header held on TX over its completer's link down and taken after the link came back. Its read
  // has ended, and the tag stays in use until a completion for it, which is discarded, or a timeout.
  bit held;
endclass

// Completion expected on the requester side
class gva_tb_cpl_expect;
  expect_kind_e kind;
  int side;
  gva_tb_tlp request;
  bit [31:0] data[2];
  bit [31:0] care[2];
  bit use_range[2];
  bit [31:0] low[2];
  bit [31:0] high[2];
  bit allow_ur;
  bit allow_ca;
  gva_tb_read read;
  int required_writes;
  bit optional;
  int config_serial;

  // Counter read by each DW. Its upper bound is the highest count seen while the read is open,
  // and stops at a clear of the counter on the read's own side, which executes after the read.
  int counter_side[2] = '{-1, -1};
  int counter_index[2] = '{-1, -1};
  bit [31:0] counter_peak[2];
  bit counter_frozen[2];

  // Register reads whose value depends on the order of the two sides' accesses
  int access_seq;
  int track_key[2] = '{-1, -1};
  gva_tb_reg_pending_read track_read[2];
  bit [31:0] alt_value[2][$];
  bit [31:0] alt_care[2][$];

  // A forwarded read has no bound of its own here, except one that entered while its completer's
  // link was down, whose Completer Abort the bridge makes
  function bit order_ok(int writes_done, bit enabled);
    if (!enabled || optional) return 1;
    return writes_done >= required_writes;
  endfunction
endclass

// Interrupt event that a vector request must answer
class gva_tb_irq_event;
  int source;
  bit required;
  int required_writes;
  longint cycle;
endclass

// Posted write expected on one TX stream
class gva_tb_posted_expect;
  gva_tb_tlp tlp;
  int write_index;
  bit last_piece;
  bit optional;
  int seal_context = -1;
endclass

class gva_tb_scoreboard;
  int passed;
  int failed;
  int fail_limit = 20;
  string test_name;

  // A private scoreboard of a model self-check counts its planted mismatches without printing them
  bit quiet;

  gva_tb_posted_expect posted[2][$];
  gva_tb_cpl_expect completions[2][$];
  gva_tb_read reads[2][$];
  gva_tb_sub subs[2][$];
  int writes_entered[2];
  longint write_cycle[2][$];
  bit write_required[2][$];
  int writes_done[2];
  bit order_check[2];

  gva_tb_irq_event irq_events[2][32][$];

  // Vectors whose request may come before the model sees the end of the TLP that raised it, since
  // the bridge may decide a drop from the header
  bit irq_early_allowed[2][32];
  int irq_early[2][32];
  longint irq_early_cycle[2][32];
  int irq_spare[2][32];
  int irq_seen[2];

  // Reads ended with an error status, and sub-requests per tag index
  int read_errors[2];
  int tag_uses[2][32];

  // Control writes of side E and the newest one that a completed read-back covers
  int config_serial;
  int config_settled;
  int config_block_serial[2];

  gva_tb_reg_order reg_order = new();

  // Highest value each counter may show, kept by the environment every cycle
  bit [31:0] counter_high[2][16];

  // Register-read values in the order their completions left, kept while a test asks for them
  bit keep_register_values;
  gva_tb_tlp register_requests[2][$];
  bit [31:0] register_values[2][$];

  int bdf[2];
  int mps_bytes[2];
  int mrrs_bytes[2];
  longint cycle;

  // Completion timeout in clock cycles, kept by the environment every cycle
  longint timeout_cycles;

  function new();
    order_check[0] = 1;
    order_check[1] = 1;
  endfunction

  function void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (quiet) return;
      $display("[%0t] MISMATCH %s", $time, what);
      if (failed >= fail_limit) begin
        $display("%s: %0d passed, %0d failed (stopped at the failure limit)", test_name, passed,
                 failed);
        $fatal(1, "too many mismatches");
      end
    end
  endfunction

  // Per-cycle protocol check, counted only when it fails
  function void require(bit ok, string what);
    if (!ok) check(0, what);
  endfunction

  function void clear();
    for (int s = 0; s < 2; s++) begin
      posted[s].delete();
      completions[s].delete();
      reads[s].delete();
      subs[s].delete();
      writes_entered[s] = 0;
      write_cycle[s].delete();
      write_required[s].delete();
      writes_done[s] = 0;
      irq_seen[s] = 0;
      read_errors[s] = 0;
      for (int t = 0; t < 32; t++) tag_uses[s][t] = 0;
      for (int v = 0; v < 32; v++) begin
        irq_events[s][v].delete();
        irq_spare[s][v] = 0;
        irq_early[s][v] = 0;
      end
      config_block_serial[s] = 0;
    end
    config_serial  = 0;
    config_settled = 0;
    reg_order.reset();
  endfunction

  // A request through a window may rely only on control writes that were read back
  function void check_settled(int side, gva_tb_tlp tlp);
    require(config_settled >= config_block_serial[side], $sformatf(
            "side %0d request entered before its translation change was read back: %s",
            side,
            tlp.describe()
            ));
  endfunction

  function bit completion_open(int side, gva_tb_tlp request);
    for (int i = 0; i < completions[side].size(); i++)
    if (completions[side][i].request == request) return 1;
    return 0;
  endfunction

  function int irq_required_count(int side, int vector);
    int count = 0;
    for (int i = 0; i < irq_events[side][vector].size(); i++)
    if (irq_events[side][vector][i].required) count++;
    return count;
  endfunction

  // Count writes toward a side that entered before a cycle
  function int writes_before(int side, longint limit_cycle);
    int count = 0;
    for (int i = 0; i < write_cycle[side].size(); i++) begin
      if (write_cycle[side][i] < limit_cycle && write_required[side][i]) count = i + 1;
    end
    return count;
  endfunction

  // Mark everything still due toward a side as optional
  function void relax_side(int side);
    for (int i = 0; i < posted[side].size(); i++) posted[side][i].optional = 1;
    for (int i = 0; i < completions[side].size(); i++) completions[side][i].optional = 1;
    for (int i = 0; i < write_required[side].size(); i++) write_required[side][i] = 0;
    order_check[side] = 0;
  endfunction

  // Allow a Completer Abort on every read outstanding toward an egress side. A read that is still
  // in the NP ingress queue when the link comes back is forwarded instead, but one with a
  // sub-request out had left that queue.
  function void abort_reads(int egress);
    for (int i = 0; i < reads[egress].size(); i++) begin
      gva_tb_read read = reads[egress][i];
      read.may_abort = 1;
      if (read.done) continue;
      foreach (read.dw_covered[k]) if (read.dw_covered[k] != 0) read.abort_only = 1;
    end
  endfunction

  function int pending_count();
    int count = 0;
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < posted[s].size(); i++) if (!posted[s][i].optional) count++;
      for (int i = 0; i < completions[s].size(); i++) if (!completions[s][i].optional) count++;
      for (int v = 0; v < 32; v++) count += irq_required_count(s, v);
    end
    return count;
  endfunction

  // Report what never arrived, then forget it so that it is reported once
  function void report_pending();
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < posted[s].size(); i++)
      if (!posted[s][i].optional)
        check(0, $sformatf("side %0d TX never sent posted %s", s, posted[s][i].tlp.describe()));
      for (int i = 0; i < completions[s].size(); i++)
      if (!completions[s][i].optional)
        check(0, $sformatf(
              "side %0d TX never completed request %s", s, completions[s][i].request.describe()));
      for (int v = 0; v < 32; v++)
      for (int i = 0; i < irq_events[s][v].size(); i++)
      if (irq_events[s][v][i].required)
        check(0, $sformatf(
              "side %0d interrupt vector %0d never requested for the event at %0d",
              s,
              v,
              irq_events[s][v][i].cycle
              ));
      for (int v = 0; v < 32; v++)
      if (irq_early[s][v] > 0)
        check(0, $sformatf("side %0d interrupt vector %0d without an event", s, v));
      relax_side(s);
      for (int v = 0; v < 32; v++) begin
        irq_events[s][v].delete();
        irq_spare[s][v] = 0;
        irq_early[s][v] = 0;
      end
      order_check[s] = 1;
    end
  endfunction

  // Posted writes on one TX stream
  function void expect_posted(int side, gva_tb_tlp tlp, int write_index, bit last_piece);
    gva_tb_posted_expect item = new();
    item.tlp = tlp;
    item.write_index = write_index;
    item.last_piece = last_piece;
    posted[side].push_back(item);
  endfunction

  function void observe_posted(int side, gva_tb_tlp tlp);
    gva_tb_posted_expect item;
    bit same;
    while (posted[side].size() > 0) begin
      item = posted[side][0];
      same = same_write(item.tlp, tlp);
      if (same || !item.optional) break;
      void'(posted[side].pop_front());
    end
    if (posted[side].size() == 0) begin
      check(0, $sformatf("side %0d TX unexpected write %s", side, tlp.describe()));
      return;
    end
    item = posted[side].pop_front();
    check(same, $sformatf(
          "side %0d TX write %s, expected %s", side, tlp.describe(), item.tlp.describe()));
    if (same && item.last_piece && item.write_index + 1 > writes_done[side])
      writes_done[side] = item.write_index + 1;
  endfunction

  function bit same_write(gva_tb_tlp expected, gva_tb_tlp seen);
    if (expected.header != seen.header) return 0;
    if (expected.payload.size() != seen.payload.size()) return 0;
    foreach (expected.payload[i]) if (expected.payload[i] != seen.payload[i]) return 0;
    return 1;
  endfunction

  // Completions on the requester side
  function void expect_completion(gva_tb_cpl_expect item);
    completions[item.side].push_back(item);
  endfunction

  function void observe_completion(int side, gva_tb_tlp tlp);
    int found = -1;
    gva_tb_cpl_expect item;
    for (int i = 0; i < completions[side].size(); i++) begin
      if (found < 0 && completions[side][i].request.requester_id == tlp.requester_id &&
          completions[side][i].request.tag == tlp.tag)
        found = i;
    end
    if (found < 0) begin
      check(0, $sformatf("side %0d TX completion matches no request: %s", side, tlp.describe()));
      return;
    end
    item = completions[side][found];
    check(tlp.completer_id == bdf[side], $sformatf(
          "side %0d completer ID %04h, expected %04h", side, tlp.completer_id, bdf[side]));
    check(tlp.tc == item.request.tc && tlp.attr == item.request.attr, $sformatf(
          "side %0d completion TC/attr %0d/%0d, expected %0d/%0d",
          side,
          tlp.tc,
          tlp.attr,
          item.request.tc,
          item.request.attr
          ));
    if (item.order_ok(writes_done[side], order_check[side]) == 0)
      check(0, $sformatf(
            "side %0d completion passed a posted write (%0d of %0d written): %s",
            side,
            writes_done[side],
            item.required_writes,
            tlp.describe()
            ));
    case (item.kind)
      EXPECT_REGISTER: begin
        resolve_register_read(side, item);
        track_counter_peaks();
        for (int i = 0; i < 2; i++)
        if (item.counter_index[i] >= 0 && item.counter_peak[i] > item.high[i])
          item.high[i] = item.counter_peak[i];
        check_register_completion(side, item, tlp);
        if (keep_register_values && tlp.payload.size() > 0) begin
          register_requests[side].push_back(item.request);
          register_values[side].push_back(tlp.payload[0]);
        end
        learn_register_order(item, tlp);
        reg_order.read_done(side, item.access_seq, cycle);
        if (item.config_serial > config_settled) config_settled = item.config_serial;
        completions[side].delete(found);
      end
      EXPECT_STATUS: begin
        check(
            tlp.fmt_type == 8'h0A && ((tlp.status == 3'(CPL_UR) && item.allow_ur) ||
                                        (tlp.status == 3'(CPL_CA) && item.allow_ca)),
            $sformatf(
            "side %0d error completion %s, expected status%s%s",
            side,
            tlp.describe(),
            item.allow_ur ? " UR" : "",
            item.allow_ca ? " CA" : ""
            ));
        completions[side].delete(found);
      end
      default: begin
        if (check_read_completion(side, item, tlp)) completions[side].delete(found);
      end
    endcase
  endfunction

  // Raise the upper bound of every open counter read to the count of now
  function void track_counter_peaks();
    for (int s = 0; s < 2; s++)
    foreach (completions[s][k]) begin
      gva_tb_cpl_expect item = completions[s][k];
      if (item.kind != EXPECT_REGISTER) continue;
      for (int i = 0; i < 2; i++) begin
        bit [31:0] now;
        if (item.counter_index[i] < 0 || item.counter_frozen[i]) continue;
        now = counter_high[item.counter_side[i]][item.counter_index[i]];
        if (now > item.counter_peak[i]) item.counter_peak[i] = now;
      end
    end
  endfunction

  // A clear on side s executes after every open read of the same counter on side s, so those
  // reads keep the count from just before the clear as their bound
  function void freeze_counter_reads(int side, int index, bit [31:0] before_clear);
    foreach (completions[side][k]) begin
      gva_tb_cpl_expect item = completions[side][k];
      if (item.kind != EXPECT_REGISTER) continue;
      for (int i = 0; i < 2; i++)
      if (item.counter_side[i] == side && item.counter_index[i] == index &&
          !item.counter_frozen[i]) begin
        if (before_clear > item.counter_peak[i]) item.counter_peak[i] = before_clear;
        item.counter_frozen[i] = 1;
      end
    end
  endfunction

  // Values that a register read may return, now that its completion has been seen
  function void resolve_register_read(int side, gva_tb_cpl_expect item);
    for (int i = 0; i < 2; i++) begin
      bit [31:0] values[$];
      if (item.track_key[i] < 0) continue;
      reg_order.values(item.track_key[i], side, item.access_seq, item.request.eop_cycle, cycle,
                       values);
      reg_order.close_read(item.track_read[i]);
      if (values.size() == 0) continue;
      item.data[i] = values[0];
      for (int k = 1; k < values.size(); k++) begin
        item.alt_value[i].push_back(values[k]);
        item.alt_care[i].push_back(item.care[i]);
      end
    end
  endfunction

  function void learn_register_order(gva_tb_cpl_expect item, gva_tb_tlp tlp);
    for (int i = 0; i < 2; i++)
    if (item.track_key[i] >= 0 && item.alt_value[i].size() > 0 && i < tlp.payload.size() &&
        item.request.byte_enabled(i, 0) && item.request.byte_enabled(i, 1) &&
        item.request.byte_enabled(i, 2) && item.request.byte_enabled(i, 3))
      reg_order.learn(item.track_key[i], item.request.eop_cycle, tlp.payload[i]);
  endfunction

  function void check_register_completion(int side, gva_tb_cpl_expect item, gva_tb_tlp tlp);
    gva_tb_tlp request = item.request;
    int len = request.length_dw();
    bit ok;
    check(
        tlp.fmt_type == 8'h4A && tlp.status == 3'(CPL_SC) && tlp.length_dw() == len &&
              tlp.byte_count == 12'(request.request_bytes()) &&
              tlp.lower_addr == {request.address[6:2], 2'(request.first_byte_offset())},
        $sformatf("side %0d register completion %s for %s", side, tlp.describe(), request.describe()
        ));
    if (tlp.payload.size() != len) return;
    for (int i = 0; i < len; i++) begin
      bit [31:0] enables = '0;
      for (int b = 0; b < 4; b++) if (request.byte_enabled(i, b)) enables[8*b+:8] = 8'hFF;
      if (item.use_range[i]) ok = tlp.payload[i] >= item.low[i] && tlp.payload[i] <= item.high[i];
      else ok = ((tlp.payload[i] ^ item.data[i]) & enables & item.care[i]) == 0;
      foreach (item.alt_value[i][k])
      if (((tlp.payload[i] ^ item.alt_value[i][k]) & enables & item.alt_care[i][k]) == 0) ok = 1;
      if (item.use_range[i])
        check(ok, $sformatf(
              "side %0d register read %05h DW%0d returned %08h, expected %08h to %08h",
              side,
              request.address[13:0],
              i,
              tlp.payload[i],
              item.low[i],
              item.high[i]
              ));
      else
        check(ok, $sformatf(
              "side %0d register read %05h DW%0d returned %08h, expected %08h (care %08h)",
              side,
              request.address[13:0],
              i,
              tlp.payload[i],
              item.data[i],
              item.care[i] & enables
              ));
    end
  endfunction

  // Check one completion of a forwarded read; return 1 when the read is finished
  function bit check_read_completion(int side, gva_tb_cpl_expect item, gva_tb_tlp tlp);
    gva_tb_read read = item.read;
    int remaining = read.total_bytes - read.delivered;
    bit [63:0] current = read.translated + 64'(read.start_offset + read.delivered);
    int first_lane = int'(current[1:0]);
    int count;
    int need;
    if (tlp.status != 3'(CPL_SC)) begin
      check(
          tlp.fmt_type == 8'h0A &&
            ((read.error_seen && tlp.status == read.error_status) ||
             ((read.may_abort || read.abort_at >= 0) && tlp.status == 3'(CPL_CA))),
          $sformatf(
          "side %0d read ended with %s (error seen %0d status %0d, abort allowed %0d)",
          side,
          tlp.describe(),
          read.error_seen,
          read.error_status,
          read.may_abort
          ));
      read.done = 1;
      read_errors[side]++;

      // A timed-out or aborted read frees its tags, except that of a header held over a link down
      if (!read.error_seen) begin
        for (int i = subs[read.egress].size() - 1; i >= 0; i--)
        if (subs[read.egress][i].read == read && !subs[read.egress][i].held)
          subs[read.egress].delete(i);
      end
      return 1;
    end
    check(tlp.fmt_type == 8'h4A, $sformatf(
          "side %0d read completion without data: %s", side, tlp.describe()));
    check(tlp.byte_count == 12'(remaining) && tlp.lower_addr == current[6:0], $sformatf(
          "side %0d read completion byte count/lower address %0d/%02h, expected %0d/%02h",
          side,
          tlp.byte_count,
          tlp.lower_addr,
          remaining,
          current[6:0]
          ));
    check(tlp.length_dw() * 4 <= mps_bytes[side], $sformatf(
          "side %0d read completion of %0d DW exceeds max payload %0d",
          side,
          tlp.length_dw(),
          mps_bytes[side]
          ));
    count = tlp.length_dw() * 4 - first_lane;
    if (count > remaining) count = remaining;
    if (read.abort_at >= 0)
      check(read.start_offset + read.delivered + count <= read.abort_at, $sformatf(
            "side %0d sealed read %s returned bytes of its failing record at %h: %s",
            side,
            read.request.describe(),
            read.translated + 64'(read.abort_at),
            tlp.describe()
            ));
    if (count < remaining)
      check(((current + 64'(count)) & 64'h3F) == 0, $sformatf(
            "side %0d read completion ends at %h, not on a 64-byte boundary",
            side,
            current + 64'(count)
            ));
    if (!read.poisoned)
      check(!tlp.ep, $sformatf("side %0d read completion poisoned without cause", side));
    need = 0;
    foreach (read.piece_start[i])
    if (read.piece_start[i] < read.start_offset + read.delivered + count &&
        read.piece_end[i] > read.start_offset + read.delivered && read.piece_writes[i] > need)
      need = read.piece_writes[i];
    if (order_check[side] && !read.optional)
      check(writes_done[side] >= need, $sformatf(
            "side %0d read completion %s for %s passed a posted write (%0d of %0d written, next %s)",
            side,
            tlp.describe(),
            read.request.describe(),
            writes_done[side],
            need,
            (posted[side].size() > 0) ? posted[side][0].tlp.describe() : "none"
            ));
    if (!(read.request.length_dw() == 1 && read.request.first_be == 0)) begin
      for (int k = 0; k < count; k++) begin
        int offset = read.start_offset + read.delivered + k;
        int index = (first_lane + k) / 4;
        int lane = (first_lane + k) % 4;
        bit [7:0] seen = (index < tlp.payload.size()) ? tlp.payload[index][8*lane+:8] : 8'hxx;
        if (seen !== read.data[offset] && !later_write_seen(read, offset, seen)) begin
          check(0, $sformatf(
                "side %0d read data at %h is %02h, expected %02h",
                side,
                read.translated + 64'(offset),
                seen,
                read.data[offset]
                ));
          break;
        end
      end
    end
    passed++;
    read.delivered += count;
    if (read.delivered >= read.total_bytes) begin
      read.done = 1;
      return 1;
    end
    return 0;
  endfunction

  // Bytes written after a read entered are kept by offset and value
  function bit later_write_seen(gva_tb_read read, int offset, logic [7:0] seen);
    if ($isunknown(seen)) return 0;
    return read.later_byte.exists(offset * 256 + int'(seen));
  endfunction

  // Offer a byte written after a read entered to the read, whose sub-request for it has not left
  function void write_after_read(int egress, bit [63:0] address, bit [7:0] value);
    foreach (reads[egress][i]) begin
      gva_tb_read read = reads[egress][i];
      int offset;
      if (read.done || address < read.translated ||
          address >= read.translated + 64'(read.length_bytes))
        continue;
      offset = int'(address - read.translated);
      if (read.dw_covered[offset/4] == 0) read.later_byte[offset*256+int'(value)] = 1;
    end
  endfunction

  // Sub-request of a forwarded read on the egress side. A held header was offered by 1 cycle after
  // the egress link fell and taken after that; its read has ended or ends with a Completer Abort.
  // One taken while the link is still down is lost, and its tag is free again.
  function void observe_read(int side, gva_tb_tlp tlp, bit held = 0, bit lost = 0);
    gva_tb_read read;
    gva_tb_sub sub;
    int found = -1;
    int offset;
    int len = tlp.length_dw();
    int grain = (mrrs_bytes[side] < 256) ? mrrs_bytes[side] : 256;
    for (int i = 0; i < reads[side].size(); i++) begin
      if (found < 0 && !reads[side][i].done && !reads[side][i].abort_only &&
          tlp.address >= reads[side][i].translated &&
          tlp.address < reads[side][i].translated + 64'(reads[side][i].length_bytes)) begin
        offset = int'(tlp.address - reads[side][i].translated);
        if (reads[side][i].dw_covered[offset/4] == 0) found = i;
      end
    end

    // Match a held header to the newest read that the link down ended
    for (int i = reads[side].size() - 1; i >= 0 && found < 0 && held; i--) begin
      if (reads[side][i].may_abort && tlp.address >= reads[side][i].translated &&
          tlp.address < reads[side][i].translated + 64'(reads[side][i].length_bytes)) begin
        offset = int'(tlp.address - reads[side][i].translated);
        if (reads[side][i].dw_covered[offset/4] == 0) found = i;
      end
    end
    if (found < 0) begin
      check(0, $sformatf("side %0d TX unexpected read %s", side, tlp.describe()));
      return;
    end
    read   = reads[side][found];
    offset = int'(tlp.address - read.translated);
    check(
        tlp.requester_id == bdf[side] && tlp.tc == read.request.tc &&
              tlp.attr == read.request.attr && !tlp.ep,
        $sformatf("side %0d read header %s for %s", side, tlp.describe(), read.request.describe()));
    check(len * 4 <= mrrs_bytes[side] && offset + len * 4 <= read.length_bytes, $sformatf(
          "side %0d read of %0d DW exceeds max read request %0d or its request",
          side,
          len,
          mrrs_bytes[side]
          ));
    if (offset + len * 4 < read.length_bytes)
      check(
          ((tlp.address + 64'(len * 4)) % 64'(grain)) == 0, $sformatf(
          "side %0d sub-request %s does not end on a %0d-byte boundary", side, tlp.describe(), grain
          ));
    check(tlp.first_be == expected_first_be(read, offset, len) && tlp.last_be == expected_last_be(
          read, offset, len), $sformatf(
          "side %0d sub-request byte enables %h/%h for %s",
          side,
          tlp.first_be,
          tlp.last_be,
          read.request.describe()
          ));
    if (order_check[side] && !read.optional)
      check(writes_done[side] >= read.required_writes, $sformatf(
            "side %0d read %s passed a posted write (%0d of %0d written)",
            side,
            tlp.describe(),
            writes_done[side],
            read.required_writes
            ));
    check_tag_free(side, tlp);
    for (int i = 0; i < len && offset / 4 + i < read.dw_covered.size(); i++)
    read.dw_covered[offset/4+i] = 1;
    tag_uses[side][tlp.tag[4:0]]++;
    if (lost) return;
    sub = new();
    sub.read = read;
    sub.address = tlp.address;
    sub.offset = offset;
    sub.first_byte = tlp.first_byte_offset();
    sub.bytes_expected = tlp.request_bytes();
    sub.requester_id = tlp.requester_id;
    sub.tag = tlp.tag;
    sub.left_cycle = cycle;
    sub.held = held;
    subs[side].push_back(sub);
  endfunction

  // A new sub-request must not use the index of one still outstanding. A held header whose read has
  // ended may have timed out once the set value has passed since it left, and its index is free.
  function void check_tag_free(int side, gva_tb_tlp tlp);
    for (int i = subs[side].size() - 1; i >= 0; i--) begin
      if (subs[side][i].tag[4:0] != tlp.tag[4:0]) continue;
      if (subs[side][i].held && cycle - subs[side][i].left_cycle > timeout_cycles) begin
        subs[side].delete(i);
        continue;
      end
      check(0, $sformatf("side %0d tag index %0d reused while outstanding by %s (%s%02h left in cycle %0d)",
                         side, tlp.tag[4:0], tlp.describe(),
                         subs[side][i].held ? "header held over a link down, tag " : "tag ",
                         subs[side][i].tag, subs[side][i].left_cycle));
    end
  endfunction

  function bit [3:0] expected_first_be(gva_tb_read read, int offset, int len);
    int last_dw = read.length_bytes / 4 - 1;
    bit [3:0] value = (offset == 0) ? read.request.first_be : 4'hF;
    if (len == 1 && offset / 4 == last_dw && offset != 0) value = read.request.last_be;
    return value;
  endfunction

  function bit [3:0] expected_last_be(gva_tb_read read, int offset, int len);
    if (len == 1) return 4'h0;
    if (offset / 4 + len - 1 == read.length_bytes / 4 - 1) return read.request.last_be;
    return 4'hF;
  endfunction

  // Interrupts
  function void expect_irq(int side, int vector, int source, bit required, int required_writes);
    gva_tb_irq_event item = new();
    if (irq_early[side][vector] > 0) begin
      check(cycle - irq_early_cycle[side][vector] <= IRQ_EARLY_CYCLES, $sformatf(
            "side %0d interrupt vector %0d came %0d cycles before its event",
            side,
            vector,
            cycle - irq_early_cycle[side][vector]
            ));
      irq_early[side][vector]--;
      return;
    end
    item.source = source;
    item.required = required;
    item.required_writes = required_writes;
    item.cycle = cycle;
    irq_events[side][vector].push_back(item);
  endfunction

  function void observe_irq(int side, int vector);
    int closed = 0;
    bit satisfied;
    irq_seen[side]++;
    satisfied = irq_events[side][vector].size() > 0 &&
        (!order_check[side] || writes_done[side] >= irq_events[side][vector][0].required_writes);

    // A second request of a source whose events an earlier request already answered
    if (!satisfied && irq_spare[side][vector] > 0) begin
      irq_spare[side][vector]--;
      return;
    end
    if (irq_events[side][vector].size() == 0 && irq_early_allowed[side][vector]) begin
      irq_early[side][vector]++;
      irq_early_cycle[side][vector] = cycle;
      return;
    end
    if (irq_events[side][vector].size() == 0) begin
      check(0, $sformatf("side %0d unexpected interrupt vector %0d", side, vector));
      return;
    end
    check(satisfied, $sformatf(
          "side %0d interrupt %0d passed a posted write (%0d of %0d written, event at %0d, next %s)",
          side,
          vector,
          writes_done[side],
          irq_events[side][vector][0].required_writes,
          irq_events[side][vector][0].cycle,
          (posted[side].size() > 0) ? posted[side][0].tlp.describe() : "none"
          ));

    // Close the oldest event and every other one whose writes are done
    for (int i = irq_events[side][vector].size() - 1; i >= 0; i--) begin
      gva_tb_irq_event item = irq_events[side][vector][i];
      if (i == 0 || !order_check[side] || writes_done[side] >= item.required_writes) begin
        closed++;
        irq_events[side][vector].delete(i);
      end
    end

    // The model raises events before the bridge does, so each event closed here beside the answered
    // one may still bring its own request when the bridge did not merge it
    if (closed > 1) irq_spare[side][vector] += closed - 1;
    if (irq_spare[side][vector] > 4) irq_spare[side][vector] = 4;
  endfunction
endclass

