// Multi-beat TLPs held on TX over repeated link falls, at the formal sizes

localparam int FALLS_SPREAD = 3;
localparam int FALLS_FIRST_AFTER = 3;
localparam int FALLS_DOWN_MIN = 200;
localparam int FALLS_DOWN_MAX = 300;
localparam int FALLS_UP_MIN = 20;
localparam int FALLS_UP_MAX = 60;
localparam int FALLS_SETTLE = 100;
localparam int FALLS_WAIT_LIMIT = 8000;
localparam int FALLS_DWORDS = 16;
localparam int FALLS_WINDOW_LOG2 = 20;
localparam bit [63:0] FALLS_RX_BASE = 64'h0000_0040_0000_0000;
localparam bit [63:0] FALLS_TARGET[2] = '{64'h0000_0000_5000_0000, 64'h0000_0000_3000_0000};

typedef enum int {
  FALLS_WRITE,
  FALLS_COMPLETION,
  FALLS_REGISTER
} falls_kind_e;

function automatic string falls_kind_name(falls_kind_e kind, int lost);
  case (kind)
    FALLS_WRITE: return (lost == SIDE_H) ? "an outbound 64-byte write" : "an inbound 64-byte write";
    FALLS_COMPLETION: return "a 64-byte read completion";
    default: return "a 2-DW register-read completion";
  endcase
endfunction

function automatic string falls_ready_text(int offset);
  if (offset == 0) return "ready rising in the cycle of the last fall";
  return $sformatf("ready rising %0d cycle%s %s the last fall", (offset < 0) ? -offset : offset,
                   (offset == 1 || offset == -1) ? "" : "s", (offset < 0) ? "before" : "after");
endfunction

// Beats taken on each TX port, and the link and ready as the bridge sampled them
class falls_beat;
  longint cycle;
  gva_beat_t beat;
endclass

bit falls_watching;
falls_beat falls_beats[2][$];
bit falls_up[2] = '{1, 1};
bit falls_ready[2];
bit falls_last_valid[2];
bit falls_last_ready[2];
longint falls_fall[2];
longint falls_rise[2];
longint falls_ready_rise[2];
longint falls_offer[2];
bit falls_sending[2];

for (genvar side = 0; side < 2; side++) begin : g_falls_monitor
  always @(posedge clk) begin
    bit up;
    bit ready;
    bit valid;
    if (rst_n && falls_watching) begin
      up = status[side].link_up === 1'b1;
      ready = tx_ready[side] === 1'b1;
      valid = tx_valid[side] === 1'b1;
      if (!up && falls_up[side]) falls_fall[side] = flap_cycle;
      if (up && !falls_up[side]) falls_rise[side] = flap_cycle;
      falls_up[side] = up;
      if (ready && !falls_ready[side]) falls_ready_rise[side] = flap_cycle;
      falls_ready[side] = ready;
      if (valid && tx_beat[side].sop && !(falls_last_valid[side] && !falls_last_ready[side]))
        falls_offer[side] = flap_cycle;
      falls_last_valid[side] = valid;
      falls_last_ready[side] = ready;
      if (valid && ready) begin
        falls_beat taken;
        taken = new();
        taken.cycle = flap_cycle;
        taken.beat = tx_beat[side];
        falls_beats[side].push_back(taken);
      end
    end
  end
end

// TLPs framed from the beats taken on a port, with the beats that fit no frame
class falls_frames;
  gva_tb_tlp whole[$];
  gva_tb_tlp nullified[$];
  falls_beat stray[$];
  falls_beat nested[$];
  gva_tb_tlp open;
endclass

function automatic falls_frames falls_parse(int side, int since);
  falls_frames frames = new();
  gva_tb_tlp tlp = null;
  for (int i = since; i < falls_beats[side].size(); i++) begin
    falls_beat taken = falls_beats[side][i];
    if (taken.beat.sop) begin
      if (tlp != null) frames.nested.push_back(taken);
      tlp = new();
      tlp.header = taken.beat.data;
      tlp.unpack();
      tlp.sop_cycle = taken.cycle;
    end else if (tlp == null) begin
      frames.stray.push_back(taken);
      continue;
    end else begin
      for (int lane = 0; lane < 4; lane++) tlp.payload.push_back(taken.beat.data[32*lane+:32]);
    end
    tlp.beats_seen++;
    if (taken.beat.eop) begin
      tlp.eop_cycle = taken.cycle;
      tlp.nullified = taken.beat.nullify;
      if (tlp.nullified) frames.nullified.push_back(tlp);
      else frames.whole.push_back(tlp);
      tlp = null;
    end
  end
  frames.open = tlp;
  return frames;
endfunction

function automatic string falls_cycles(falls_beat beats[$], longint fall);
  string text = "";
  foreach (beats[i])
    text = {text, $sformatf("%s%0d (%0d after the last fall, eop %0b, nullify %0b)",
                            (i > 0) ? ", " : "", beats[i].cycle, beats[i].cycle - fall,
                            beats[i].beat.eop, beats[i].beat.nullify)};
  return text;
endfunction

// Is the header beat of a multi-beat TLP of a kind offered on a TX port
function automatic bit falls_offered(int side, falls_kind_e kind);
  gva_tb_tlp tlp = new();
  if (tx_valid[side] !== 1'b1 || !tx_beat[side].sop || tx_beat[side].eop) return 0;
  tlp.header = tx_beat[side].data;
  tlp.unpack();
  return tlp.classify() == ((kind == FALLS_WRITE) ? TLP_MWR : TLP_CPL);
endfunction

function automatic bit [31:0] falls_word(bit [63:0] address);
  return {address[31:2], 2'b00} ^ 32'hC3C3_0000;
endfunction

// Send on RX without waiting for the bridge to take the last beat
task automatic falls_send(int side, gva_tb_tlp tlp);
  falls_sending[side] = 1;
  fork
    begin
      send(side, tlp);
      falls_sending[side] = 0;
    end
  join_none
  #0;
endtask

// Answer every read taken on the egress TX since an index with its data
task automatic falls_serve(int egress, ref int served);
  while (served < falls_beats[egress].size()) begin
    falls_beat taken = falls_beats[egress][served];
    gva_tb_tlp read = new();
    gva_tb_tlp cpl;
    served++;
    if (!taken.beat.sop) continue;
    read.header = taken.beat.data;
    read.unpack();
    if (read.classify() != TLP_MRD) continue;
    cpl = new();
    cpl.fmt_type = FMT_TYPE_CPLD;
    cpl.tc = read.tc;
    cpl.attr = read.attr;
    cpl.requester_id = read.requester_id;
    cpl.tag = read.tag;
    cpl.completer_id = PARTNER_ID[egress];
    cpl.status = 3'(CPL_SC);
    cpl.byte_count = 12'(read.length_dw() * 4);
    cpl.lower_addr = read.address[6:0];
    cpl.length = read.length;
    for (int i = 0; i < read.length_dw(); i++)
      cpl.payload.push_back(falls_word(read.address + 64'(4 * i)));
    while (falls_sending[egress]) flap_step();
    falls_send(egress, cpl);
  end
endtask

// Send the request whose TLP leaves on the lost side's TX
task automatic falls_request(int lost, falls_kind_e kind, bit [63:0] offset,
                             output gva_tb_tlp sent);
  case (kind)
    FALLS_WRITE: begin
      sent = request(1 - lost, FMT_TYPE_MWR32, 2, FALLS_RX_BASE | offset, FALLS_DWORDS);
      for (int i = 0; i < FALLS_DWORDS; i++) sent.payload.push_back($urandom());
      falls_send(1 - lost, sent);
    end
    FALLS_COMPLETION: begin
      sent = request(lost, FMT_TYPE_MRD32, 2, FALLS_RX_BASE | offset, FALLS_DWORDS);
      falls_send(lost, sent);
    end
    default: begin
      sent = request(lost, FMT_TYPE_MRD32, 0, BAR0_BASE[lost], 2);
      falls_send(lost, sent);
    end
  endcase
endtask

// Whether a TLP taken whole on the lost side's TX is the expected answer to what was sent
function automatic string falls_mismatch(int lost, falls_kind_e kind, gva_tb_tlp sent,
                                         gva_tb_tlp seen);
  bit [63:0] mask = (64'h1 << FALLS_WINDOW_LOG2) - 1;
  bit [31:0] expected[$];
  bit [63:0] target;
  int lane;
  case (kind)
    FALLS_WRITE: begin
      target = FALLS_TARGET[lost] | (sent.address & mask);
      if (seen.classify() != TLP_MWR || seen.address != target || seen.length != sent.length)
        return $sformatf("expected a write of %0d DW to %h", sent.length_dw(), target);
      expected = sent.payload;
      lane = int'(seen.address[3:2]);
    end
    FALLS_COMPLETION: begin
      target = FALLS_TARGET[1-lost] | (sent.address & mask);
      for (int i = 0; i < sent.length_dw(); i++) expected.push_back(falls_word(target + 64'(4 * i)));
      lane = int'(seen.lower_addr[3:2]);
    end
    default: begin
      expected.push_back(ID_VALUE);
      expected.push_back({7'h0, 1'(lost), 8'(HOLD_BUFFERS), 8'(TAGS), 8'(CONTEXTS)});
      lane = int'(seen.lower_addr[3:2]);
    end
  endcase
  if (kind != FALLS_WRITE &&
      (seen.classify() != TLP_CPL || seen.status != 3'(CPL_SC) || seen.tag != sent.tag ||
       seen.requester_id != sent.requester_id || seen.length_dw() != expected.size()))
    return $sformatf("expected the successful completion of %s", sent.describe());
  if (seen.payload.size() < lane + expected.size())
    return $sformatf("%0d payload DW, expected %0d at lane %0d", seen.payload.size(),
                     expected.size(), lane);
  foreach (expected[i])
    if (seen.payload[lane+i] != expected[i])
      return $sformatf("payload DW %0d is %08h, expected %08h", i, seen.payload[lane+i],
                       expected[i]);
  return "";
endfunction

// One round: the TLP's header waits on TX, the link falls, rises and falls again (and once more
// when falls is 3), and ready rises offset cycles from the last fall
task automatic falls_round(int round, int lost, falls_kind_e kind, int offset, int falls,
                           ref int nullified_total, ref int stray_total);
  bit [63:0] rx_offset = 64'h6_0000 + 64'(round) * 64'h1000;
  bit [127:0] held_header;
  int since;
  int served;
  int waited = 0;
  int down;
  int up;
  longint offered;
  longint first_fall;
  longint last_fall;
  longint last_rise;
  longint ready_rise;
  falls_frames frames;
  gva_tb_tlp held;
  gva_tb_tlp sent;
  gva_tb_tlp sent_after;
  string problem;
  string what = $sformatf("round %0d, side %0d TX holds %s, %0d falls, %s", round, lost,
                          falls_kind_name(kind, lost), falls, falls_ready_text(offset));
  progress(what);

  // Hold the lost side's TX and bring it the TLP
  tx_ready_pct[lost] = 0;
  repeat (4) flap_step();
  since = falls_beats[lost].size();
  served = falls_beats[1-lost].size();
  falls_request(lost, kind, rx_offset, sent);
  while (!falls_offered(lost, kind) && waited < FALLS_WAIT_LIMIT) begin
    falls_serve(1 - lost, served);
    flap_step();
    waited++;
  end
  check(waited < FALLS_WAIT_LIMIT, $sformatf(
        "%s: no header offered on side %0d TX in %0d cycles", what, lost, FALLS_WAIT_LIMIT));
  if (waited >= FALLS_WAIT_LIMIT) begin
    tx_ready_pct[lost] = 100;
    repeat (FALLS_SETTLE) flap_step();
    return;
  end
  held_header = tx_beat[lost].data;
  held = new();
  held.header = held_header;
  held.unpack();
  // The link is driven straight to the port here, so it falls at the edge after the step
  repeat (FALLS_FIRST_AFTER) flap_step();
  while (falls_sending[lost]) flap_step();
  offered = falls_offer[lost];

  // Take the link down and up again, and raise ready around the last fall
  for (int fall = 1; fall <= falls; fall++) begin
    bit last = fall == falls;
    if (last && offset < 0) begin
      tx_ready_pct[lost] = 100;
      repeat (-offset) flap_step();
    end
    status[lost].link_up = 1'b0;
    if (last && offset >= 0) begin
      repeat (offset) flap_step();
      tx_ready_pct[lost] = 100;
    end
    while (falls_up[lost]) flap_step();
    last_fall = falls_fall[lost];
    if (fall == 1) first_fall = last_fall;
    if (last) break;
    down = $urandom_range(FALLS_DOWN_MAX, FALLS_DOWN_MIN);
    up = $urandom_range(FALLS_UP_MAX, FALLS_UP_MIN);
    while (flap_cycle < last_fall + down) flap_step();
    status[lost].link_up = 1'b1;
    while (!falls_up[lost]) flap_step();
    last_rise = falls_rise[lost];
    while (flap_cycle < last_rise + up) flap_step();
  end
  while (flap_cycle < last_fall + FALLS_SPREAD + 2) flap_step();
  ready_rise = falls_ready_rise[lost];
  progress($sformatf("%s: header %s offered in cycle %0d, link_up fell in cycles %0d and %0d, ready rose in cycle %0d",
                     what, held.describe(), offered, first_fall, last_fall, ready_rise));
  check(first_fall - offered == FALLS_FIRST_AFTER && ready_rise - last_fall == offset, $sformatf(
        "testbench: %s: link_up fell %0d cycles after the offer and ready rose %0d cycles from the last fall",
        what, first_fall - offered, ready_rise - last_fall));

  // Watch the port while the link stays down, then bring it back
  waited = 0;
  frames = falls_parse(lost, since);
  while (frames.whole.size() + frames.nullified.size() == 0 && waited < FALLS_WAIT_LIMIT) begin
    flap_step();
    waited++;
    frames = falls_parse(lost, since);
  end
  repeat (FALLS_SETTLE) flap_step();
  down = $urandom_range(FALLS_DOWN_MAX, FALLS_DOWN_MIN);
  while (flap_cycle < last_fall + down) flap_step();
  status[lost].link_up = 1'b1;
  while (!falls_up[lost]) flap_step();
  last_rise = falls_rise[lost];
  repeat (20) flap_step();
  frames = falls_parse(lost, since);
  progress($sformatf("%s: %0d nullified and %0d whole TLPs, %0d beats outside a TLP, by link up in cycle %0d",
                     what, frames.nullified.size(), frames.whole.size(), frames.stray.size(),
                     last_rise));
  if (frames.nullified.size() > 0)
    progress($sformatf("%s: held TLP taken in cycles %0d to %0d, %0d beats, the last with nullify",
                       what, frames.nullified[0].sop_cycle, frames.nullified[0].eop_cycle,
                       frames.nullified[0].beats_seen));

  // Send the same kind of TLP again over the link that came back
  served = falls_beats[1-lost].size();
  falls_request(lost, kind, rx_offset + 64'h800, sent_after);
  waited = 0;
  while (frames.whole.size() == 0 && waited < FALLS_WAIT_LIMIT) begin
    falls_serve(1 - lost, served);
    flap_step();
    waited++;
    frames = falls_parse(lost, since);
  end
  repeat (FALLS_SETTLE) begin
    falls_serve(1 - lost, served);
    flap_step();
  end
  while (falls_sending[0] || falls_sending[1]) flap_step();
  frames = falls_parse(lost, since);
  nullified_total += frames.nullified.size();
  stray_total += frames.stray.size();

  // Check the framing on the lost side's TX
  check(frames.stray.size() == 0, $sformatf(
        "%s: %0d beats taken on side %0d TX outside a TLP, in cycles %s", what,
        frames.stray.size(), lost, falls_cycles(frames.stray, last_fall)));
  check(frames.nested.size() == 0, $sformatf(
        "%s: %0d sop beats taken on side %0d TX inside a TLP, in cycles %s", what,
        frames.nested.size(), lost, falls_cycles(frames.nested, last_fall)));
  check(frames.open == null, $sformatf(
        "%s: side %0d TX left a TLP open after its sop beat in cycle %0d", what, lost,
        (frames.open != null) ? frames.open.sop_cycle : 0));
  check(frames.nullified.size() == 1, $sformatf(
        "%s: side %0d TX ended %0d TLPs with nullify, expected the held one", what, lost,
        frames.nullified.size()));
  if (frames.nullified.size() > 0)
    check(frames.nullified[0].header == held_header, $sformatf(
          "%s: side %0d TX nullified %s, not the held %s", what, lost,
          frames.nullified[0].describe(), held.describe()));

  // Check that the TLP sent after link up leaves whole, once, with its data
  check(frames.whole.size() == 1, $sformatf(
        "%s: side %0d TX sent %0d whole TLPs, expected the one sent after link up", what, lost,
        frames.whole.size()));
  if (frames.whole.size() > 0) begin
    problem = falls_mismatch(lost, kind, sent_after, frames.whole[0]);
    check(problem == "" && frames.whole[0].sop_cycle > last_rise, $sformatf(
          "%s: side %0d TX sent %s whole in cycle %0d after link up in cycle %0d: %s", what, lost,
          frames.whole[0].describe(), frames.whole[0].sop_cycle, last_rise, problem));
  end
endtask

// Direct window 1 of each side toward the other side
task automatic falls_windows();
  for (int block = 0; block < 2; block++) begin
    reg_write(direct_base_lo_reg(block, 1), FALLS_TARGET[1-block][31:0]);
    reg_write(direct_base_hi_reg(block, 1), FALLS_TARGET[1-block][63:32]);
    reg_write(direct_ctrl_reg(block, 1), 32'(FALLS_WINDOW_LOG2) << 8 | 32'h1);
  end
  expect_register(SIDE_E, 14'h000, ID_VALUE, "ID after setup");
endtask

task automatic test_tx_two_falls();
  int round = 0;
  int nullified_total = 0;
  int stray_total = 0;
  watchdog = 2000000;
  falls_windows();
  falls_watching = 1;
  for (int lost = 1; lost >= 0; lost--)
  for (int kind = 0; kind < 3; kind++)
  for (int offset = -FALLS_SPREAD; offset <= FALLS_SPREAD; offset++) begin
    int falls = ((offset + FALLS_SPREAD + kind + lost) % 2 == 0) ? 2 : 3;
    falls_round(round, lost, falls_kind_e'(kind), offset, falls, nullified_total, stray_total);
    round++;
  end
  progress($sformatf("%0d rounds: %0d TLPs nullified, %0d beats outside a TLP", round,
                     nullified_total, stray_total));
endtask
