// Endpoint controller model

module gva_tb_ctl
  import gva_pkg::*;
  import gva_tb_pkg::*;
#(
    parameter int SIDE = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    output logic                   rx_valid,
    output gva_beat_t              rx_beat,
    output logic             [2:0] rx_bar,
    input  logic                   rx_ready,
    input  gva_rx_credit_t         rx_credit,
    input  logic                   tx_valid,
    input  gva_beat_t              tx_beat,
    output logic                   tx_ready,
    output gva_tx_credit_t         tx_credit,
    input  logic                   irq_valid,
    input  logic             [4:0] irq_vector,
    output logic                   irq_ready,
    output gva_link_status_t       status
);

  localparam int CREDIT_PH = 0;
  localparam int CREDIT_PD = 1;
  localparam int CREDIT_NPH = 2;
  localparam int CREDIT_NPD = 3;
  localparam int CREDIT_CPLH = 4;
  localparam int CREDIT_CPLD = 5;
  localparam int OWN_DELAY = 16;
  localparam int OWN_HISTORY = 1024;

  longint cycle;

  // RX injection state
  gva_tb_tlp rx_tlp;
  bit [127:0] rx_data[$];
  int rx_index;
  bit rx_active;
  bit in_reset;
  int reset_age;

  // TX sink state
  bit tx_in_tlp;
  bit [127:0] tx_header;
  bit [127:0] tx_data[$];
  longint tx_sop_cycle;
  longint tx_offer_cycle;
  bit tx_offer_open;
  bit tx_cut;
  bit tx_last_valid;
  bit tx_last_ready;
  gva_beat_t tx_last_beat;
  bit irq_last_valid;
  bit irq_last_ready;
  bit [4:0] irq_last_vector;

  // TX credit state, cumulative and unwrapped
  int unsigned credit_limit[6];
  int unsigned credit_consumed[6];
  int unsigned credit_own[6];
  int unsigned own_history[6][$];
  longint own_history_cycle[$];
  int unsigned used_history[6][$];

  // Statistics for the measurement test
  longint tx_first_beat_cycle[$];
  longint tx_first_data_cycle[$];
  longint tx_eop_cycle[$];
  longint rx_sop_cycle[$];
  int tx_idle_between;

  function automatic int credit_units(int dwords);
    return (dwords + 3) / 4;
  endfunction

  function automatic bit credit_ok(gva_tb_tlp tlp);
    tlp_class_e kind = tlp.classify();
    if (tlp.is_posted())
      return env.ph_available[SIDE] >= 1 && env.pd_available[SIDE] >= (tlp.has_data() ? credit_units(
          tlp.length_dw()
      ) : 0);
    if (kind == TLP_CPL || kind == TLP_CPL_LOCKED) return 1;
    return env.nph_available[SIDE] >= 1 &&
        (!tlp.has_data() || env.npd_available[SIDE] >= credit_units(
        tlp.length_dw()
    ));
  endfunction

  function automatic void take_credit(gva_tb_tlp tlp);
    tlp_class_e kind = tlp.classify();
    if (tlp.is_posted()) begin
      env.ph_available[SIDE]--;
      if (tlp.has_data()) env.pd_available[SIDE] -= credit_units(tlp.length_dw());
    end else if (kind != TLP_CPL && kind != TLP_CPL_LOCKED) begin
      env.nph_available[SIDE]--;
      if (tlp.has_data()) env.npd_available[SIDE] -= credit_units(tlp.length_dw());
    end
  endfunction

  // Pick the next TLP for RX
  function automatic void pick_next();
    gva_tb_side_cfg cfg = env.cfg[SIDE];
    bit completion_ready;
    bit request_ready;
    completion_ready = cfg.completions.size() > 0 && cfg.completion_due[0] <= cycle;
    request_ready = cfg.requests.size() > 0 && cfg.link_up && credit_ok(cfg.requests[0]);
    if (completion_ready && (!request_ready || $urandom_range(99) < cfg.completion_first_pct)) begin
      rx_tlp = cfg.completions.pop_front();
      void'(cfg.completion_due.pop_front());
    end else if (request_ready) begin
      rx_tlp = cfg.requests.pop_front();
      take_credit(rx_tlp);
    end else begin
      return;
    end
    rx_tlp.to_beats(rx_data);
    rx_index  = 0;
    rx_active = 1;
  endfunction

  // RX driver
  always @(posedge clk or negedge rst_n) begin
    if (!env.reset_seen || (!rst_n && !in_reset)) begin
      // Drop what was on offer when reset falls, since reset also drops its credit and its record
      rx_valid <= 1'b0;
      rx_beat  <= '0;
      rx_bar   <= '0;
      rx_active = 0;
      env.rx_busy[SIDE] = 0;
      in_reset = !rst_n;
      reset_age = 0;
    end else if (!rst_n) begin
      // Offer the first beat of a new TLP while reset is still low, when the test asks for it.
      // The TLP is picked two cycles into reset, after the environment has reset its credits.
      cycle = env.cycle;
      reset_age++;
      if (env.cfg[SIDE].offer_in_reset && reset_age >= 2) begin
        if (!rx_active) pick_next();
        if (rx_active) begin
          rx_valid <= 1'b1;
          rx_beat.data <= rx_data[0];
          rx_beat.sop <= 1'b1;
          rx_beat.eop <= (rx_data.size() == 1);
          rx_beat.nullify <= 1'b0;
          rx_bar <= rx_tlp.bar;
        end
      end
      env.rx_busy[SIDE] = rx_active;
    end else begin
      in_reset = 0;
      cycle = env.cycle;

      // Take credit releases
      if (rx_credit.ph_valid) env.ph_available[SIDE] += int'(rx_credit.ph_count);
      if (rx_credit.pd_valid) env.pd_available[SIDE] += int'(rx_credit.pd_count);
      if (rx_credit.nph_valid) env.nph_available[SIDE] += int'(rx_credit.nph_count);
      if (rx_credit.npd_valid) env.npd_available[SIDE] += int'(rx_credit.npd_count);

      // Complete the handshake
      if (rx_valid && rx_ready) begin
        if (rx_index == 0) begin
          rx_tlp.sop_cycle = cycle;
          rx_sop_cycle.push_back(cycle);
        end
        rx_index++;
        if (rx_index == rx_data.size()) begin
          rx_tlp.eop_cycle = cycle;
          rx_active = 0;
          env.rx_accepted(SIDE, rx_tlp);
        end
      end

      // Drive the next beat
      if (!(rx_valid && !rx_ready)) begin
        if (!rx_active) pick_next();
        if (rx_active && $urandom_range(99) >= env.cfg[SIDE].rx_gap_pct) begin
          rx_valid <= 1'b1;
          rx_beat.data <= rx_data[rx_index];
          rx_beat.sop <= (rx_index == 0);
          rx_beat.eop <= (rx_index == rx_data.size() - 1);
          rx_beat.nullify <= 1'b0;
          rx_bar <= rx_tlp.bar;
        end else begin
          rx_valid <= 1'b0;
        end
      end
      env.rx_busy[SIDE] = rx_active;
    end
  end

  // Start the credit counts afresh, as after reset or flow-control initialization
  function automatic void restart_credits();
    for (int t = 0; t < 6; t++) begin
      credit_consumed[t] = 0;
      credit_own[t] = 0;
      credit_limit[t] = env.cfg[SIDE].window[t];
      own_history[t].delete();
      used_history[t].delete();
    end
    own_history_cycle.delete();
  endfunction

  // Own consumption that the bridge could have seen by a cycle
  function automatic int unsigned own_before(int t, longint limit_cycle);
    for (int i = own_history_cycle.size() - 1; i >= 0; i--)
    if (own_history_cycle[i] <= limit_cycle) return own_history[t][i];
    return (own_history[t].size() > 0) ? own_history[t][0] : credit_own[t];
  endfunction

  // Check one TLP taken from TX
  function automatic void tx_finish(bit nullified);
    gva_tb_tlp tlp = new();
    gva_tb_side_cfg cfg = env.cfg[SIDE];
    tlp_class_e kind;
    int lane;
    int len;
    int need[6];
    bit [31:0] words[$];
    tlp.header = tx_header;
    tlp.unpack();
    tlp.sop_cycle = tx_sop_cycle;
    tlp.eop_cycle = cycle;
    tlp.offer_cycle = tx_offer_cycle;
    if (nullified) begin
      cfg.tx_nullified++;
      $display("[%0t] side %0d TX nullified %s", $time, SIDE, tlp.describe());
      return;
    end
    cfg.tx_tlps++;
    env.scoreboard.check(!tx_cut, $sformatf(
                         "side %0d TX sent %s whole, but link_up fell at %0d before its last beat was offered",
                         SIDE, tlp.describe(), cfg.port_fall_cycle));
    kind = tlp.classify();
    len  = tlp.length_dw();
    lane = tlp.first_lane();

    // Header format
    env.scoreboard.check(kind == TLP_MWR || kind == TLP_MRD || kind == TLP_CPL, $sformatf(
                         "side %0d TX header type %02h", SIDE, tlp.fmt_type));
    if (kind == TLP_MWR || kind == TLP_MRD)
      env.scoreboard.check(
          (tlp.header_dw() == 4) == (tlp.address[63:32] != 0), $sformatf(
          "side %0d TX %0dDW header for address %h", SIDE, tlp.header_dw(), tlp.address));
    if (tlp.header_dw() == 3)
      env.scoreboard.check(tx_header[127:96] == 0, $sformatf(
                           "side %0d TX 3DW header with DW3 %h", SIDE, tx_header[127:96]));

    // Payload
    for (int b = 0; b < tx_data.size(); b++)
    for (int l = 0; l < 4; l++) if (b > 0 || l >= lane) words.push_back(tx_data[b][32*l+:32]);
    if (tlp.has_data()) begin
      env.scoreboard.check(
          tx_data.size() == (lane + len + 3) / 4, $sformatf(
          "side %0d TX %0d data beats for %0d DW at lane %0d", SIDE, tx_data.size(), len, lane));
      for (int i = 0; i < len && i < words.size(); i++) tlp.payload.push_back(words[i]);
    end else begin
      env.scoreboard.check(tx_data.size() == 0, $sformatf(
                           "side %0d TX data beats on a TLP without data", SIDE));
    end

    // Sizes and boundaries
    if (kind == TLP_MWR || (kind == TLP_CPL && tlp.has_data()))
      env.scoreboard.check(
          len * 4 <= cfg.mps_bytes(), $sformatf(
          "side %0d TX %0d bytes over max payload %0d", SIDE, len * 4, cfg.mps_bytes()));
    if (kind == TLP_MRD)
      env.scoreboard.check(
          len * 4 <= cfg.mrrs_bytes(), $sformatf(
          "side %0d TX read of %0d bytes over max read request %0d", SIDE, len * 4, cfg.mrrs_bytes()
          ));
    if (kind == TLP_MWR || kind == TLP_MRD) begin
      env.scoreboard.check(int'(tlp.address[11:0]) + len * 4 <= 4096, $sformatf(
                           "side %0d TX request crosses 4 KiB: %s", SIDE, tlp.describe()));
      env.scoreboard.check(
          (len == 1 && tlp.last_be == 0) || (len > 1 && tlp.first_be != 0 && tlp.last_be != 0),
          $sformatf("side %0d TX byte enables break the rules: %s", SIDE, tlp.describe()));
    end

    // Credits, which a TLP taken while the bridge samples link_up low does not consume. One taken
    // once link_up is high again counts against the new link, even when it was offered before.
    foreach (need[t]) need[t] = 0;
    case (kind)
      TLP_MWR: begin
        need[CREDIT_PH] = 1;
        need[CREDIT_PD] = credit_units(len);
      end
      TLP_MRD: need[CREDIT_NPH] = 1;
      default: begin
        need[CREDIT_CPLH] = 1;
        need[CREDIT_CPLD] = tlp.has_data() ? credit_units(len) : 0;
      end
    endcase
    if (!cfg.port_link_up) foreach (need[t]) need[t] = 0;
    for (int t = 0; t < 6; t++) begin
      if (need[t] > 0 && !cfg.infinite[t]) begin
        int width = (t % 2 == 0) ? 8 : 12;
        int unsigned modulus = 1 << width;
        int unsigned own = own_before(t, tx_offer_cycle - OWN_DELAY);
        int unsigned distance = (credit_limit[t] - (credit_consumed[t] + own + need[t])) % modulus;
        if (t == CREDIT_PH && (cfg.ph_margin_min < 0 || distance < cfg.ph_margin_min))
          cfg.ph_margin_min = int'(distance);
        env.scoreboard.check(distance <= modulus / 2, $sformatf(
                             "side %0d TX credit type %0d overrun: limit %0d consumed %0d own %0d need %0d",
                             SIDE,
                             t,
                             credit_limit[t] % modulus,
                             credit_consumed[t],
                             own,
                             need[t]
                             ));
      end
      credit_consumed[t] += need[t];
    end

    env.tx_observed(SIDE, tlp);
  endfunction

  // TX sink
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !env.reset_seen) begin
      if (status.link_up === 1'b0 && env.cfg[SIDE].port_link_up)
        env.cfg[SIDE].port_fall_cycle = env.cycle;
      env.cfg[SIDE].port_link_up = status.link_up !== 1'b0;
      tx_ready <= 1'b0;
      tx_in_tlp = 0;
      tx_offer_open = 0;
      tx_cut = 0;
      tx_data.delete();
      tx_last_valid = 0;
      tx_last_ready = 0;
      restart_credits();
      env.tx_busy[SIDE] = 0;
    end else begin
      cycle = env.cycle;

      // Hold rule for valid and beat
      if (tx_last_valid && !tx_last_ready)
        env.scoreboard.require(tx_valid === 1'b1 && tx_beat === tx_last_beat, $sformatf(
                               "side %0d TX dropped or changed a beat before ready", SIDE));
      env.scoreboard.require(!$isunknown(tx_valid), $sformatf("side %0d TX valid unknown", SIDE));

      // Follow the link as the bridge samples it at this edge
      if (!status.link_up && env.cfg[SIDE].port_link_up) env.cfg[SIDE].port_fall_cycle = cycle;
      env.cfg[SIDE].port_link_up = status.link_up;

      // The bridge commits to a TLP when it first offers the sop beat. While the link is down it
      // may offer one only up to 1 cycle after the fall.
      if (tx_valid === 1'b1 && !(tx_last_valid && !tx_last_ready)) begin
        if (tx_beat.sop) begin
          tx_offer_cycle = cycle;
          tx_offer_open = !tx_beat.eop;
          tx_cut = 0;
          if (!status.link_up)
            env.scoreboard.check(cycle <= env.cfg[SIDE].port_fall_cycle + 1, $sformatf(
                                 "side %0d TX offered a TLP %0d cycles after link_up fell",
                                 SIDE, cycle - env.cfg[SIDE].port_fall_cycle));
        end else if (tx_beat.eop) begin
          tx_offer_open = 0;
        end
      end

      // A TLP whose beats were not all offered by 1 cycle after the fall must end with nullify
      if (cycle == env.cfg[SIDE].port_fall_cycle + 1 && tx_offer_open) tx_cut = 1;

      // Take a beat
      if (tx_valid && tx_ready) begin
        if (tx_beat.sop) begin
          env.scoreboard.check(!tx_in_tlp, $sformatf("side %0d TX sop inside a TLP", SIDE));
          tx_in_tlp = 1;
          tx_header = tx_beat.data;
          tx_data.delete();
          tx_sop_cycle = cycle;
          if (tx_eop_cycle.size() > 0 && cycle - tx_eop_cycle[$] > 1)
            tx_idle_between += int'(cycle - tx_eop_cycle[$] - 1);
          tx_first_beat_cycle.push_back(cycle);
          tx_first_data_cycle.push_back(-1);
        end else if (!tx_in_tlp) begin
          env.scoreboard.check(0, $sformatf("side %0d TX beat outside a TLP", SIDE));
        end else begin
          if (tx_data.size() == 0) tx_first_data_cycle[$] = cycle;
          tx_data.push_back(tx_beat.data);
        end
        if (tx_beat.nullify)
          env.scoreboard.check(tx_beat.eop, $sformatf("side %0d TX nullify without eop", SIDE));
        if (tx_beat.eop && tx_in_tlp) begin
          tx_in_tlp = 0;
          tx_eop_cycle.push_back(cycle);
          tx_finish(tx_beat.nullify);
        end
      end
      tx_last_valid = tx_valid;
      tx_last_ready = tx_ready;
      tx_last_beat  = tx_beat;
      tx_ready <= ($urandom_range(99) < env.cfg[SIDE].tx_ready_pct);

      // The bridge holds its consumed counts at zero while it samples link_up low, and both ends
      // count again from the initial limits once it samples link_up high
      if (!env.cfg[SIDE].port_link_up) restart_credits();

      // Return credits and add own writes
      if (env.cfg[SIDE].link_up && env.cfg[SIDE].own_write_pct > 0 && $urandom_range(
              999
          ) < env.cfg[SIDE].own_write_pct) begin
        credit_own[CREDIT_PH] += 1;
        credit_own[CREDIT_PD] += 1;
      end
      own_history_cycle.push_back(cycle);
      if (own_history_cycle.size() > OWN_HISTORY) void'(own_history_cycle.pop_front());
      for (int t = 0; t < 6; t++) begin
        own_history[t].push_back(credit_own[t]);
        if (own_history[t].size() > OWN_HISTORY) void'(own_history[t].pop_front());
        used_history[t].push_back(credit_consumed[t] + credit_own[t]);
        while (used_history[t].size() > env.cfg[SIDE].credit_return_delay + 1)
        void'(used_history[t].pop_front());
        if (!env.cfg[SIDE].withhold[t] && $urandom_range(3) == 0)
          credit_limit[t] = used_history[t][0] + env.cfg[SIDE].window[t];
      end
      env.tx_busy[SIDE] = tx_in_tlp;
    end
  end

  // Credit and status outputs
  always @(posedge clk) begin
    tx_credit.ph.limit <= 8'(credit_limit[CREDIT_PH]);
    tx_credit.ph.own_consumed <= 8'(credit_own[CREDIT_PH]);
    tx_credit.ph.infinite <= env.cfg[SIDE].infinite[CREDIT_PH];
    tx_credit.pd.limit <= 12'(credit_limit[CREDIT_PD]);
    tx_credit.pd.own_consumed <= 12'(credit_own[CREDIT_PD]);
    tx_credit.pd.infinite <= env.cfg[SIDE].infinite[CREDIT_PD];
    tx_credit.nph.limit <= 8'(credit_limit[CREDIT_NPH]);
    tx_credit.nph.own_consumed <= 8'(credit_own[CREDIT_NPH]);
    tx_credit.nph.infinite <= env.cfg[SIDE].infinite[CREDIT_NPH];
    tx_credit.npd.limit <= 12'(credit_limit[CREDIT_NPD]);
    tx_credit.npd.own_consumed <= 12'(credit_own[CREDIT_NPD]);
    tx_credit.npd.infinite <= env.cfg[SIDE].infinite[CREDIT_NPD];
    tx_credit.cplh.limit <= 8'(credit_limit[CREDIT_CPLH]);
    tx_credit.cplh.own_consumed <= 8'(credit_own[CREDIT_CPLH]);
    tx_credit.cplh.infinite <= env.cfg[SIDE].infinite[CREDIT_CPLH];
    tx_credit.cpld.limit <= 12'(credit_limit[CREDIT_CPLD]);
    tx_credit.cpld.own_consumed <= 12'(credit_own[CREDIT_CPLD]);
    tx_credit.cpld.infinite <= env.cfg[SIDE].infinite[CREDIT_CPLD];
    status <= env.cfg[SIDE].status();
  end

  // Interrupt port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !env.reset_seen) begin
      irq_ready <= 1'b0;
      irq_last_valid = 0;
      irq_last_ready = 0;
    end else begin
      if (irq_last_valid && !irq_last_ready)
        env.scoreboard.require(irq_valid === 1'b1 && irq_vector === irq_last_vector, $sformatf(
                               "side %0d interrupt request dropped or changed before ready", SIDE));
      if (irq_valid && irq_ready) begin
        env.irq_observed(SIDE, int'(irq_vector));

        // Send the MSI-X write, which takes one posted credit of each kind
        if (env.cfg[SIDE].irq_own_credit && env.cfg[SIDE].link_up) begin
          credit_own[CREDIT_PH] += 1;
          credit_own[CREDIT_PD] += 1;
        end
      end
      irq_last_valid  = irq_valid;
      irq_last_ready  = irq_ready;
      irq_last_vector = irq_vector;
      irq_ready <= ($urandom_range(99) < env.cfg[SIDE].irq_ready_pct);
    end
  end

endmodule
