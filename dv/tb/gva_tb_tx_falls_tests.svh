// Multi-beat TLPs held on TX over repeated link falls

localparam int FALLS_SPREAD = 3;
localparam int FALLS_FIRST_AFTER = 3;
localparam int FALLS_DOWN_MIN = 200;
localparam int FALLS_DOWN_MAX = 300;
localparam int FALLS_UP_MIN = 20;
localparam int FALLS_UP_MAX = 60;
localparam int FALLS_SETTLE = 100;
localparam int FALLS_WAIT_LIMIT = 8000;
localparam int FALLS_BYTES = 64;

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

function void falls_sample();
  if (!rst_n || !falls_watching) return;
  for (int side = 0; side < 2; side++) begin
    logic valid;
    logic ready;
    gva_beat_t beat;
    logic link_up;
    flap_port(side, valid, ready, beat, link_up);
    if (link_up !== 1'b1 && falls_up[side]) falls_fall[side] = cycle;
    if (link_up === 1'b1 && !falls_up[side]) falls_rise[side] = cycle;
    falls_up[side] = link_up === 1'b1;
    if (ready === 1'b1 && !falls_ready[side]) falls_ready_rise[side] = cycle;
    falls_ready[side] = ready === 1'b1;
    if (valid === 1'b1 && beat.sop && !(falls_last_valid[side] && !falls_last_ready[side]))
      falls_offer[side] = cycle;
    falls_last_valid[side] = valid === 1'b1;
    falls_last_ready[side] = ready === 1'b1;
    if (valid === 1'b1 && ready === 1'b1) begin
      falls_beat taken = new();
      taken.cycle = cycle;
      taken.beat  = beat;
      falls_beats[side].push_back(taken);
    end
  end
endfunction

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

// Is the header beat of a multi-beat TLP of a kind offered on a TX port
function automatic bit falls_offered(int side, falls_kind_e kind);
  logic valid;
  logic ready;
  gva_beat_t beat;
  logic link_up;
  gva_tb_tlp tlp = new();
  flap_port(side, valid, ready, beat, link_up);
  if (valid !== 1'b1 || !beat.sop || beat.eop) return 0;
  tlp.header = beat.data;
  tlp.unpack();
  return tlp.classify() == ((kind == FALLS_WRITE) ? TLP_MWR : TLP_CPL);
endfunction

// Send the request whose TLP leaves on the lost side's TX
task automatic falls_send(int lost, falls_kind_e kind, bit [63:0] offset);
  case (kind)
    FALLS_WRITE: access_bytes(1 - lost, 1, 2, window_address(2, offset), FALLS_BYTES);
    FALLS_COMPLETION: access_bytes(lost, 0, 2, window_address(2, offset), FALLS_BYTES);
    default: reg_read(lost, REG_ID, 2);
  endcase
endtask

function automatic string falls_cycles(falls_beat beats[$], longint fall);
  string text = "";
  foreach (beats[i])
    text = {text, $sformatf("%s%0d (%0d after the last fall, eop %0b, nullify %0b)",
                            (i > 0) ? ", " : "", beats[i].cycle, beats[i].cycle - fall,
                            beats[i].beat.eop, beats[i].beat.nullify)};
  return text;
endfunction

function automatic string falls_ready_text(int offset);
  if (offset == 0) return "ready rising in the cycle of the last fall";
  return $sformatf("ready rising %0d cycle%s %s the last fall", (offset < 0) ? -offset : offset,
                   (offset == 1 || offset == -1) ? "" : "s", (offset < 0) ? "before" : "after");
endfunction

// One round: the TLP's header waits on TX, the link falls, rises and falls again (and once more
// when falls is 3), and ready rises offset cycles from the last fall
task automatic falls_round(int round, int lost, falls_kind_e kind, int offset, int falls,
                           ref int nullified_total, ref int stray_total);
  bit [63:0] window_offset = 64'h6_0000 + 64'(round) * 64'h1000;
  bit [127:0] held_header;
  int since;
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
  gva_tb_tlp after;
  string what = $sformatf("round %0d, side %0d TX holds %s, %0d falls, %s", round, lost,
                          falls_kind_name(kind, lost), falls, falls_ready_text(offset));
  progress(what);

  // Hold the lost side's TX and bring it the TLP
  env.cfg[lost].tx_ready_pct = 0;
  repeat (4) flap_step();
  since = falls_beats[lost].size();
  falls_send(lost, kind, window_offset);
  while (!falls_offered(lost, kind) && waited < FALLS_WAIT_LIMIT) begin
    flap_step();
    waited++;
  end
  env.scoreboard.check(waited < FALLS_WAIT_LIMIT, $sformatf(
                       "%s: no header offered on side %0d TX in %0d cycles", what, lost,
                       FALLS_WAIT_LIMIT));
  if (waited >= FALLS_WAIT_LIMIT) begin
    env.cfg[lost].tx_ready_pct = 100;
    wait_idle(FALLS_WAIT_LIMIT);
    return;
  end
  held_header = (lost == SIDE_E) ? brg_ectl_tx_beat.data : brg_hctl_tx_beat.data;
  held = new();
  held.header = held_header;
  held.unpack();
  repeat (FALLS_FIRST_AFTER - 1) flap_step();
  while (env.rx_busy[lost] != 0) flap_step();
  offered = falls_offer[lost];

  // Take the link down and up again, and raise ready around the last fall
  for (int fall = 1; fall <= falls; fall++) begin
    bit last = fall == falls;
    if (last && offset < 0) begin
      env.cfg[lost].tx_ready_pct = 100;
      repeat (-offset) flap_step();
    end
    env.set_link(lost, 0);
    if (last && offset >= 0) begin
      repeat (offset) flap_step();
      env.cfg[lost].tx_ready_pct = 100;
    end
    while (falls_up[lost]) flap_step();
    last_fall = falls_fall[lost];
    if (fall == 1) first_fall = last_fall;
    if (last) break;
    down = $urandom_range(FALLS_DOWN_MAX, FALLS_DOWN_MIN);
    up = $urandom_range(FALLS_UP_MAX, FALLS_UP_MIN);
    while (cycle < last_fall + down) flap_step();
    env.set_link(lost, 1);
    while (!falls_up[lost]) flap_step();
    last_rise = falls_rise[lost];
    while (cycle < last_rise + up) flap_step();
  end
  while (cycle < last_fall + FALLS_SPREAD + 2) flap_step();
  ready_rise = falls_ready_rise[lost];
  progress($sformatf("%s: header %s offered in cycle %0d, link_up fell in cycles %0d and %0d, ready rose in cycle %0d",
                     what, held.describe(), offered, first_fall, last_fall, ready_rise));
  env.scoreboard.check(first_fall - offered == FALLS_FIRST_AFTER && ready_rise - last_fall == offset,
                       $sformatf(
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
  while (cycle < last_fall + down) flap_step();
  env.set_link(lost, 1);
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
  falls_send(lost, kind, window_offset + 64'h800);
  wait_idle(FALLS_WAIT_LIMIT);
  frames = falls_parse(lost, since);
  nullified_total += frames.nullified.size();
  stray_total += frames.stray.size();

  // Check the framing on the lost side's TX
  env.scoreboard.check(frames.stray.size() == 0, $sformatf(
                       "%s: %0d beats taken on side %0d TX outside a TLP, in cycles %s",
                       what, frames.stray.size(), lost, falls_cycles(frames.stray, last_fall)));
  env.scoreboard.check(frames.nested.size() == 0, $sformatf(
                       "%s: %0d sop beats taken on side %0d TX inside a TLP, in cycles %s",
                       what, frames.nested.size(), lost, falls_cycles(frames.nested, last_fall)));
  env.scoreboard.check(frames.open == null, $sformatf(
                       "%s: side %0d TX left a TLP open after its sop beat in cycle %0d", what, lost,
                       (frames.open != null) ? frames.open.sop_cycle : 0));
  env.scoreboard.check(frames.nullified.size() == 1, $sformatf(
                       "%s: side %0d TX ended %0d TLPs with nullify, expected the held one",
                       what, lost, frames.nullified.size()));
  if (frames.nullified.size() > 0)
    env.scoreboard.check(frames.nullified[0].header == held_header, $sformatf(
                         "%s: side %0d TX nullified %s, not the held %s", what, lost,
                         frames.nullified[0].describe(), held.describe()));

  // Check that the TLP sent after link up leaves whole, once
  env.scoreboard.check(frames.whole.size() == 1, $sformatf(
                       "%s: side %0d TX sent %0d whole TLPs, expected the one sent after link up",
                       what, lost, frames.whole.size()));
  if (frames.whole.size() > 0) begin
    after = frames.whole[0];
    env.scoreboard.check(after.classify() == held.classify() && after.has_data() &&
                             after.sop_cycle > last_rise && after.header != held_header, $sformatf(
                         "%s: side %0d TX sent %s whole in cycle %0d, expected a new TLP of the held kind after link up in cycle %0d",
                         what, lost, after.describe(), after.sop_cycle, last_rise));
  end
  env.scoreboard.check(env.scoreboard.pending_count() == 0, $sformatf(
                       "%s: %0d expectations still open", what, env.scoreboard.pending_count()));
endtask

task automatic test_tx_two_falls();
  int round = 0;
  int nullified_total = 0;
  int stray_total = 0;
  setup_windows(0);
  set_noise(0, 100, 100);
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

function automatic bit is_tx_falls_test(string name);
  return name inside {"tx_two_falls"};
endfunction

task automatic run_tx_falls_test(string name);
  case (name)
    "tx_two_falls": test_tx_two_falls();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
