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

  // Credits of a compliant controller, and the port values that the bridge sampled
  gva_tb_tx_credit link;
  int tx_need[6];
  bit tx_need_counted;
  gva_tx_credit_t credit_q;
  logic [11:0] own_early[6];
  bit own_early_on;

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
    link.window = env.cfg[SIDE].window;
    link.infinite = env.cfg[SIDE].infinite;
    link.return_min = env.cfg[SIDE].credit_return_min;
    link.return_max = env.cfg[SIDE].credit_return_max;
    link.own_pct = env.cfg[SIDE].own_tlp_pct;
    link.restart();
    tx_need_counted = 0;
  endfunction

  // Whether a TLP gets the older check, which allows for own consumption of the last OWN_DELAY
  // cycles. The own writes of own_write_pct and irq_own_credit are committed without looking at
  // the credits, as a PCIe transmitter never may, so those controllers can overrun the link on
  // their own, and the exact check is kept for controllers that follow Credits. A TLP first
  // offered before the counts last started afresh gets the older check too, because the port
  // values of the new link say nothing about it.
  function automatic bit credit_check_lax();
    return env.cfg[SIDE].own_write_pct > 0 || env.cfg[SIDE].irq_own_credit ||
        !link.kept_since(tx_offer_cycle - 1);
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
      if (tx_need_counted) link.untake(tx_need);
      tx_need_counted = 0;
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
    gva_tb_tx_credit::need_of(tx_header, need);
    if (!cfg.port_link_up) foreach (need[t]) need[t] = 0;
    if (!credit_check_lax()) begin
      string problem = link.check(tx_offer_cycle, credit_consumed, need);
      env.scoreboard.check(problem == "", {problem, ": ", tlp.describe()});
      if (need[CREDIT_PH] > 0 && problem == "") begin
        gva_tx_credit_t seen = link.port_at(tx_offer_cycle - 1);
        int unsigned distance = (seen.ph.limit - (credit_consumed[CREDIT_PH] +
                                 seen.ph.own_consumed + need[CREDIT_PH])) % 256;
        if (!seen.ph.infinite && (cfg.ph_margin_min < 0 || distance < cfg.ph_margin_min))
          cfg.ph_margin_min = int'(distance);
      end
    end else begin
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
      end
    end
    for (int t = 0; t < 6; t++) credit_consumed[t] += need[t];
    if (cfg.own_within_credit && tx_need_counted) link.give_back(cycle, tx_need);
    tx_need_counted = 0;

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
      link.sample(cycle, tx_credit);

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
          if (env.cfg[SIDE].own_within_credit && env.cfg[SIDE].link_up) begin
            gva_tb_tx_credit::need_of(tx_header, tx_need);
            link.take(tx_need);
            tx_need_counted = 1;
          end
          if (tx_eop_cycle.size() > 0 && cycle - tx_eop_cycle[$] > 1)
            tx_idle_between += int'(cycle - tx_eop_cycle[$] - 1);
          tx_first_beat_cycle.push_back(cycle);
          tx_first_data_cycle.push_back(-1);
        end else if (!tx_in_tlp) begin
          env.scoreboard.check(0, $sformatf("side %0d TX beat outside a TLP (eop %0b, nullify %0b)",
                                            SIDE, tx_beat.eop, tx_beat.nullify));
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

      // Return credits per TLP for a compliant controller, whose own TLPs come at the negative edge
      if (env.cfg[SIDE].own_within_credit) begin
        link.tick(cycle);
        credit_limit = link.limit;
        credit_own = link.own;
      end else begin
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
      end
      env.tx_busy[SIDE] = tx_in_tlp;
    end
  end

  // Credit and status outputs
  always @(posedge clk) begin
    credit_q.ph.limit <= 8'(credit_limit[CREDIT_PH]);
    credit_q.ph.own_consumed <= 8'(credit_own[CREDIT_PH]);
    credit_q.ph.infinite <= env.cfg[SIDE].infinite[CREDIT_PH];
    credit_q.pd.limit <= 12'(credit_limit[CREDIT_PD]);
    credit_q.pd.own_consumed <= 12'(credit_own[CREDIT_PD]);
    credit_q.pd.infinite <= env.cfg[SIDE].infinite[CREDIT_PD];
    credit_q.nph.limit <= 8'(credit_limit[CREDIT_NPH]);
    credit_q.nph.own_consumed <= 8'(credit_own[CREDIT_NPH]);
    credit_q.nph.infinite <= env.cfg[SIDE].infinite[CREDIT_NPH];
    credit_q.npd.limit <= 12'(credit_limit[CREDIT_NPD]);
    credit_q.npd.own_consumed <= 12'(credit_own[CREDIT_NPD]);
    credit_q.npd.infinite <= env.cfg[SIDE].infinite[CREDIT_NPD];
    credit_q.cplh.limit <= 8'(credit_limit[CREDIT_CPLH]);
    credit_q.cplh.own_consumed <= 8'(credit_own[CREDIT_CPLH]);
    credit_q.cplh.infinite <= env.cfg[SIDE].infinite[CREDIT_CPLH];
    credit_q.cpld.limit <= 12'(credit_limit[CREDIT_CPLD]);
    credit_q.cpld.own_consumed <= 12'(credit_own[CREDIT_CPLD]);
    credit_q.cpld.infinite <= env.cfg[SIDE].infinite[CREDIT_CPLD];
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

  // Own TLPs of a compliant controller. Each is committed in the middle of a cycle, when TX shows
  // that cycle's beat, and own_consumed rises in the same cycle.
  always @(negedge clk) begin
    int need[6];
    int shown[6];
    own_kind_e kind;
    own_early_on = env != null && env.cfg[SIDE].own_within_credit;
    if (own_early_on && env.reset_seen && rst_n && env.cfg[SIDE].link_up &&
        link.own_asked.size() > 0) begin
      foreach (shown[t]) shown[t] = 0;
      if (tx_valid === 1'b1 && tx_beat.sop === 1'b1) gva_tb_tx_credit::need_of(tx_beat.data, shown);
      void'(link.try_asked(cycle + 1, shown));
    end else if (own_early_on && env.reset_seen && rst_n && env.cfg[SIDE].link_up &&
        $urandom_range(999) < link.own_pct) begin
      kind = link.pick_own(need);
      foreach (shown[t]) shown[t] = 0;
      if (tx_valid === 1'b1 && tx_beat.sop === 1'b1) gva_tb_tx_credit::need_of(tx_beat.data, shown);
      void'(link.try_own(cycle + 1, kind, need, shown));
    end
    foreach (own_early[t]) own_early[t] = 12'(link.own[t]);
  end

  // Own consumption on the port from the middle of the cycle in which it rose
  always_comb begin
    tx_credit = credit_q;
    if (own_early_on) begin
      tx_credit.ph.own_consumed = 8'(own_early[CREDIT_PH]);
      tx_credit.pd.own_consumed = own_early[CREDIT_PD];
      tx_credit.nph.own_consumed = 8'(own_early[CREDIT_NPH]);
      tx_credit.npd.own_consumed = own_early[CREDIT_NPD];
      tx_credit.cplh.own_consumed = 8'(own_early[CREDIT_CPLH]);
      tx_credit.cpld.own_consumed = own_early[CREDIT_CPLD];
    end
  end

  // Make the credit counts last, so that the processes above keep their random seeds
  initial link = new($sformatf("side %0d", SIDE));

endmodule
