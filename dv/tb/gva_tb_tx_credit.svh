// TX credits of one stream

// Credit types, in the order of gva_tx_credit_t
localparam int CREDIT_TYPES = 6;
localparam int CREDIT_PH = 0;
localparam int CREDIT_PD = 1;
localparam int CREDIT_NPH = 2;
localparam int CREDIT_NPD = 3;
localparam int CREDIT_CPLH = 4;
localparam int CREDIT_CPLD = 5;
localparam int CREDIT_HISTORY = 65536;

// Kinds of own TLP that a controller sends on the link beside the bridge's TLPs
typedef enum int {
  OWN_WRITE,
  OWN_READ,
  OWN_COMPLETION
} own_kind_e;

typedef struct {
  longint due;
  int amount[CREDIT_TYPES];
} credit_return_t;

// Credits as a compliant controller and its link partner count them, and the credit check of the
// bridge's TLPs against the values on the port
class gva_tb_tx_credit;
  string name;

  // Link partner: initial limits and the delay of each credit return
  int window[CREDIT_TYPES];
  bit infinite[CREDIT_TYPES];
  int return_min = 8;
  int return_max = 48;

  // Types whose returns are kept back until the flag clears
  bit withhold[CREDIT_TYPES];

  // Own TLPs: chance per cycle in per mille, and the largest payload in 4-DW units
  int own_pct;
  int own_units_max = 8;

  // Cumulative counts since the last flow-control initialization
  int unsigned limit[CREDIT_TYPES];
  int unsigned taken[CREDIT_TYPES];
  int unsigned own[CREDIT_TYPES];
  credit_return_t returns[$];

  // Port values in each cycle since the counts last started, as the bridge sampled them
  gva_tx_credit_t port[$];
  longint port_first;
  longint counts_first;
  bit counts_running;

  // Own TLPs committed, and the cycle of the last one, per kind, and bridge TLPs first offered
  // within race_window cycles after own_consumed of one of their types rose. With the smallest
  // limits an own TLP often takes the last credit, and the next bridge TLP of its type then waits
  // for a credit that comes back 8 or more cycles later, so the window is wider than that.
  int own_count[3];
  int race_window = 16;
  int races;
  longint own_last[3];
  longint own_last_cycle[CREDIT_TYPES];

  // Own TLPs that a test asks for, each committed in the first cycle in which it fits, with the
  // cycle of the latest such commit and the sop beat that TX showed then
  own_kind_e own_asked[$];
  longint asked_cycle = -1;
  int asked_shown[CREDIT_TYPES];

  function new(string name);
    this.name = name;
    foreach (own_last[k]) own_last[k] = -1;
    foreach (own_last_cycle[t]) own_last_cycle[t] = -1;
  endfunction

  static function int width(int t);
    return (t % 2 == 0) ? HDR_CREDIT_W : DATA_CREDIT_W;
  endfunction

  static function int units(int dwords);
    return (dwords + 3) / 4;
  endfunction

  // Credits of a TLP from its header. The fields are decoded here rather than through a TLP
  // object, because making an object draws on the calling process's random numbers.
  static function void need_of(bit [127:0] header, output int need[CREDIT_TYPES]);
    bit [7:0] fmt_type = header[31:24];
    int dwords = (header[9:0] == 0) ? 1024 : int'(header[9:0]);
    foreach (need[t]) need[t] = 0;
    case (fmt_type)
      8'h40, 8'h60: begin
        need[CREDIT_PH] = 1;
        need[CREDIT_PD] = units(dwords);
      end
      8'h00, 8'h20: need[CREDIT_NPH] = 1;
      default: begin
        need[CREDIT_CPLH] = 1;
        need[CREDIT_CPLD] = fmt_type[6] ? units(dwords) : 0;
      end
    endcase
  endfunction

  // The rule of Credits for a count that may have wrapped
  static function bit fits(int unsigned limit, int unsigned used, int t);
    int unsigned modulus = 1 << width(t);
    return ((limit - used) % modulus) <= modulus / 2;
  endfunction

  static function int unsigned port_limit(gva_tx_credit_t value, int t);
    case (t)
      CREDIT_PH: return value.ph.limit;
      CREDIT_PD: return value.pd.limit;
      CREDIT_NPH: return value.nph.limit;
      CREDIT_NPD: return value.npd.limit;
      CREDIT_CPLH: return value.cplh.limit;
      default: return value.cpld.limit;
    endcase
  endfunction

  static function int unsigned port_own(gva_tx_credit_t value, int t);
    case (t)
      CREDIT_PH: return value.ph.own_consumed;
      CREDIT_PD: return value.pd.own_consumed;
      CREDIT_NPH: return value.nph.own_consumed;
      CREDIT_NPD: return value.npd.own_consumed;
      CREDIT_CPLH: return value.cplh.own_consumed;
      default: return value.cpld.own_consumed;
    endcase
  endfunction

  static function bit port_infinite(gva_tx_credit_t value, int t);
    case (t)
      CREDIT_PH: return value.ph.infinite;
      CREDIT_PD: return value.pd.infinite;
      CREDIT_NPH: return value.nph.infinite;
      CREDIT_NPD: return value.npd.infinite;
      CREDIT_CPLH: return value.cplh.infinite;
      default: return value.cpld.infinite;
    endcase
  endfunction

  // Port value that the controller drives
  function gva_tx_credit_t drive();
    gva_tx_credit_t value;
    value.ph   = '{limit: HDR_CREDIT_W'(limit[0]), own_consumed: HDR_CREDIT_W'(own[0]),
                   infinite: infinite[0]};
    value.pd   = '{limit: DATA_CREDIT_W'(limit[1]), own_consumed: DATA_CREDIT_W'(own[1]),
                   infinite: infinite[1]};
    value.nph  = '{limit: HDR_CREDIT_W'(limit[2]), own_consumed: HDR_CREDIT_W'(own[2]),
                   infinite: infinite[2]};
    value.npd  = '{limit: DATA_CREDIT_W'(limit[3]), own_consumed: DATA_CREDIT_W'(own[3]),
                   infinite: infinite[3]};
    value.cplh = '{limit: HDR_CREDIT_W'(limit[4]), own_consumed: HDR_CREDIT_W'(own[4]),
                   infinite: infinite[4]};
    value.cpld = '{limit: DATA_CREDIT_W'(limit[5]), own_consumed: DATA_CREDIT_W'(own[5]),
                   infinite: infinite[5]};
    return value;
  endfunction

  // Start every count afresh, as after reset or flow-control initialization
  function void restart();
    foreach (limit[t]) begin
      limit[t] = window[t];
      taken[t] = 0;
      own[t]   = 0;
    end
    returns.delete();
    port.delete();
    counts_running = 0;
  endfunction

  // Keep the port value of one cycle
  function void sample(longint cycle, gva_tx_credit_t value);
    if (!counts_running) counts_first = cycle;
    if (port.size() == 0) port_first = cycle;
    counts_running = 1;
    port.push_back(value);
    if (port.size() > CREDIT_HISTORY) begin
      void'(port.pop_front());
      port_first++;
    end
  endfunction

  // Port value of a kept cycle
  function gva_tx_credit_t port_at(longint cycle);
    return port[cycle-port_first];
  endfunction

  // Whether the counts have run without a restart since a cycle
  function bit kept_since(longint cycle);
    return counts_running && cycle >= counts_first;
  endfunction

  // Check a bridge TLP whose sop beat TX first showed in cycle first. The bridge uses
  // own_consumed from the cycle after it is on the port, so the TLP must fit own_consumed of
  // cycle first - 1. Credits words the limit rule the same way, so the limit of cycle first - 1
  // is taken too. A bridge that decides by the limit of cycle first - 2 or earlier passes the same
  // check, because a link partner's limit never falls.
  function string check(longint first, int unsigned consumed[CREDIT_TYPES],
                        int need[CREDIT_TYPES]);
    gva_tx_credit_t value;
    if (first - 1 < port_first || first - 1 - port_first >= port.size())
      return $sformatf("%s credit check has no port values of cycle %0d", name, first - 1);
    value = port_at(first - 1);
    if (first - 1 - race_window >= port_first) begin
      gva_tx_credit_t earlier = port_at(first - 1 - race_window);
      bit raced = 0;
      foreach (need[t]) if (need[t] > 0 && port_own(value, t) != port_own(earlier, t)) raced = 1;
      races += raced;
    end
    for (int t = 0; t < CREDIT_TYPES; t++) begin
      int unsigned limit_seen = port_limit(value, t);
      int unsigned own_seen = port_own(value, t);
      if (need[t] == 0 || port_infinite(value, t)) continue;
      if (!fits(limit_seen, consumed[t] + own_seen + need[t], t))
        return $sformatf(
            "%s TX credit type %0d overrun: TLP first offered in cycle %0d with limit %0d and own %0d in cycle %0d%s, bridge consumed %0d, need %0d",
            name,
            t,
            first,
            limit_seen,
            own_seen,
            first - 1,
            (own_last_cycle[t] >= 0) ? $sformatf(" (own last raised in cycle %0d)", own_last_cycle[t]) : "",
            consumed[t],
            need[t]
        );
    end
    return "";
  endfunction

  // Count a bridge TLP whose sop beat was taken
  function void take(int need[CREDIT_TYPES]);
    foreach (need[t]) taken[t] += need[t];
  endfunction

  // Forget a TLP that the bridge nullified
  function void untake(int need[CREDIT_TYPES]);
    foreach (need[t]) taken[t] -= need[t];
  endfunction

  // Give the credits of a TLP back some cycles after it ended
  function void give_back(longint cycle, int need[CREDIT_TYPES]);
    credit_return_t back;
    back.due = cycle + longint'($urandom_range(return_max, return_min));
    foreach (need[t]) back.amount[t] = need[t];
    returns.push_back(back);
  endfunction

  // Raise the limits by the credits that are due, except those of withheld types
  function void tick(longint cycle);
    for (int i = 0; i < returns.size(); i++) begin
      if (returns[i].due <= cycle) begin
        bit kept = 0;
        foreach (limit[t]) begin
          if (withhold[t] && returns[i].amount[t] > 0) begin
            kept = 1;
          end else begin
            limit[t] += returns[i].amount[t];
            returns[i].amount[t] = 0;
          end
        end
        if (!kept) begin
          returns.delete(i);
          i--;
        end
      end
    end
  endfunction

  // Pick an own TLP of random kind and size
  function own_kind_e pick_own(output int need[CREDIT_TYPES]);
    own_kind_e kind = own_kind_e'($urandom_range(2));
    foreach (need[t]) need[t] = 0;
    case (kind)
      OWN_WRITE: begin
        need[CREDIT_PH] = 1;
        need[CREDIT_PD] = $urandom_range(own_units_max, 1);
      end
      OWN_READ: need[CREDIT_NPH] = 1;
      default: begin
        need[CREDIT_CPLH] = 1;
        need[CREDIT_CPLD] = $urandom_range(own_units_max, 0);
      end
    endcase
    return kind;
  endfunction

  // Smallest own TLP of a kind
  static function void need_of_kind(own_kind_e kind, output int need[CREDIT_TYPES]);
    foreach (need[t]) need[t] = 0;
    case (kind)
      OWN_WRITE: begin
        need[CREDIT_PH] = 1;
        need[CREDIT_PD] = 1;
      end
      OWN_READ: need[CREDIT_NPH] = 1;
      default: need[CREDIT_CPLH] = 1;
    endcase
  endfunction

  // Commit the oldest own TLP that a test asked for, when it fits
  function bit try_asked(longint cycle, int shown[CREDIT_TYPES]);
    int need[CREDIT_TYPES];
    if (own_asked.size() == 0) return 0;
    need_of_kind(own_asked[0], need);
    if (!try_own(cycle, own_asked[0], need, shown)) return 0;
    void'(own_asked.pop_front());
    asked_cycle = cycle;
    asked_shown = shown;
    return 1;
  endfunction

  // Commit an own TLP when the credits cover it after every TLP taken from the bridge and the
  // sop beat that TX shows now
  function bit try_own(longint cycle, own_kind_e kind, int need[CREDIT_TYPES],
                       int shown[CREDIT_TYPES]);
    foreach (need[t])
    if (need[t] > 0 && !infinite[t] && taken[t] + shown[t] + own[t] + need[t] > limit[t])
      return 0;
    foreach (need[t]) begin
      own[t] += need[t];
      if (need[t] > 0) own_last_cycle[t] = cycle;
    end
    give_back(cycle, need);
    own_count[kind]++;
    own_last[kind] = cycle;
    return 1;
  endfunction
endclass
