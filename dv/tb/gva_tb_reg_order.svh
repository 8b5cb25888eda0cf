// Order of register accesses between the two sides

typedef enum int {
  REG_OP_MERGE,
  REG_OP_SET,
  REG_OP_CLEAR
} reg_op_e;

// Register write of one side whose place among the other side's accesses may still be open
class gva_tb_reg_op;
  int side;
  int seq;
  longint taken;
  longint settled;
  reg_op_e kind;
  bit [31:0] data;
  bit [31:0] enables;
endclass

// Register read still waiting for its completion
class gva_tb_reg_pending_read;
  int key;
  longint taken;
endclass

// Accesses of one side execute in arrival order, and a write has taken effect once a later read of
// its side has completed. Between the sides the order is free. A read therefore sees every write of
// its own side that arrived before it, every write of the other side that a completed read had
// settled before the read arrived, and possibly any other write of the other side taken before the
// read completed, in any interleaving that keeps those bounds.
class gva_tb_reg_order;
  localparam int KEY_SCRATCHPAD = 0;
  localparam int KEY_DOORBELL_STATUS = 16;
  localparam int KEY_MESSAGE_STATUS = 18;
  localparam int KEY_MESSAGE_IN = 20;
  localparam int NUM_KEYS = 28;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  bit [31:0] base[NUM_KEYS];
  gva_tb_reg_op ops[NUM_KEYS][$];
  gva_tb_reg_pending_read reads[$];
  int next_seq[2];
  int settled_seq[2];

  // Values reachable by one enumeration
  bit [31:0] found[$];
  bit visited[string];
  int found_min;

  function new();
    reset();
  endfunction

  function void reset();
    for (int k = 0; k < NUM_KEYS; k++) begin
      base[k] = '0;
      ops[k].delete();
    end
    reads.delete();
    next_seq = '{0, 0};
    settled_seq = '{0, 0};
  endfunction

  // Keys of the tracked registers; -1 for any other register
  function int key_of(int side, bit [13:0] address);
    if (address inside {[REG_SCRATCHPAD : REG_SCRATCHPAD_LAST]}) return KEY_SCRATCHPAD + address[5:2];
    if (address == REG_DOORBELL_STATUS) return KEY_DOORBELL_STATUS + side;
    if (address == REG_MESSAGE_STATUS) return KEY_MESSAGE_STATUS + side;
    if (address inside {[REG_MESSAGE_IN : REG_MESSAGE_IN_LAST]})
      return KEY_MESSAGE_IN + 4 * side + address[3:2];
    return -1;
  endfunction

  function int take_seq(int side);
    return next_seq[side]++;
  endfunction

  function bit settled(int side, int seq);
    return seq < settled_seq[side];
  endfunction

  function void add(int key, int side, int seq, longint taken, reg_op_e kind, bit [31:0] data,
                    bit [31:0] enables);
    gva_tb_reg_op op = new();
    op.side = side;
    op.seq = seq;
    op.taken = taken;
    op.settled = 0;
    op.kind = kind;
    op.data = data;
    op.enables = enables;
    ops[key].push_back(op);
  endfunction

  function gva_tb_reg_pending_read open_read(int key, longint taken);
    gva_tb_reg_pending_read read = new();
    read.key = key;
    read.taken = taken;
    reads.push_back(read);
    return read;
  endfunction

  function void close_read(gva_tb_reg_pending_read read);
    foreach (reads[i]) if (reads[i] == read) begin
      reads.delete(i);
      break;
    end
    fold(read.key);
  endfunction

  // A read of a side completed, so every earlier write of that side has taken effect
  function void read_done(int side, int seq, longint now);
    if (seq + 1 > settled_seq[side]) settled_seq[side] = seq + 1;
    for (int k = 0; k < NUM_KEYS; k++) begin
      foreach (ops[k][i])
      if (ops[k][i].side == side && ops[k][i].seq <= seq && ops[k][i].settled == 0)
        ops[k][i].settled = now;
      fold(k);
    end
  endfunction

  // A read that follows every write of a register fixes the order that the bridge took
  function void learn(int key, longint taken, bit [31:0] value);
    longint last = 0;
    foreach (ops[key][i]) begin
      if (ops[key][i].settled == 0 || ops[key][i].settled > taken) return;
      if (ops[key][i].settled > last) last = ops[key][i].settled;
    end
    foreach (reads[r]) if (reads[r].key == key && reads[r].taken < last) return;
    base[key] = value;
    ops[key].delete();
  endfunction

  function bit [31:0] apply(bit [31:0] value, gva_tb_reg_op op);
    case (op.kind)
      REG_OP_SET: return value | op.data;
      REG_OP_CLEAR: return value & ~op.data;
      default: return (value & ~op.enables) | (op.data & op.enables);
    endcase
  endfunction

  function bit precedes(gva_tb_reg_op first, gva_tb_reg_op second);
    return first.settled != 0 && first.settled <= second.taken;
  endfunction

  // Fold the oldest writes into the base once every open read and every other write follows them
  function void fold(int key);
    bit progress = 1;
    while (progress) begin
      progress = 0;
      for (int i = 0; i < ops[key].size() && !progress; i++) begin
        gva_tb_reg_op op = ops[key][i];
        bit ok = op.settled != 0;
        for (int j = 0; j < i && ok; j++) if (ops[key][j].side == op.side) ok = 0;
        for (int j = 0; j < ops[key].size() && ok; j++)
        if (ops[key][j].side != op.side && !precedes(op, ops[key][j])) ok = 0;
        foreach (reads[r]) if (reads[r].key == key && reads[r].taken < op.settled) ok = 0;
        if (ok) begin
          base[key] = apply(base[key], op);
          ops[key].delete(i);
          progress = 1;
        end
      end
    end
  endfunction

  // Every value that a read of a side, taken at one cycle and completed at another, may return
  function void values(int key, int side, int seq, longint taken, longint done,
                       ref bit [31:0] result[$]);
    gva_tb_reg_op own[$];
    gva_tb_reg_op peer[$];
    int peer_min = 0;
    int peer_max = 0;

    // Split the writes into those of the read's side and those of the other side
    foreach (ops[key][i]) begin
      gva_tb_reg_op op = ops[key][i];
      if (op.side == side) begin
        if (op.seq < seq) own.push_back(op);
      end else begin
        if (op.settled != 0 && op.settled <= taken) peer_min = peer.size() + 1;
        if (op.taken < done) peer_max = peer.size() + 1;
        peer.push_back(op);
      end
    end
    found.delete();
    visited.delete();

    // Walk the interleavings of the longest prefix once and take the value at every prefix length
    // from the shortest. A write of the other side that must come before a write of the read's side
    // settled before the read was taken, so it lies inside the shortest prefix, and a longer walk
    // therefore reaches exactly the values of each shorter prefix.
    while (peer.size() > peer_max) void'(peer.pop_back());
    found_min = peer_min;
    interleave(own, peer, 0, 0, base[key]);
    result = found;
  endfunction

  function void interleave(ref gva_tb_reg_op own[$], ref gva_tb_reg_op peer[$], input int i,
                           input int j, input bit [31:0] value);
    string state = $sformatf("%0d %0d %h", i, j, value);
    if (visited.exists(state)) return;
    visited[state] = 1;
    if (i == own.size() && j >= found_min && !(value inside {found})) found.push_back(value);
    if (i == own.size() && j == peer.size()) return;

    // Take the next write of either side unless a write of the other side must come first
    if (i < own.size() && (j == peer.size() || !precedes(peer[j], own[i])))
      interleave(own, peer, i + 1, j, apply(value, own[i]));
    if (j < peer.size() && (i == own.size() || !precedes(own[i], peer[j])))
      interleave(own, peer, i, j + 1, apply(value, peer[j]));
  endfunction
endclass
