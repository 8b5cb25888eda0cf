// Testbench environment shared by the controller models and the tests

class gva_tb_env;
  gva_tb_side_cfg cfg[2];
  gva_tb_scoreboard scoreboard;
  gva_tb_model model;
  gva_tb_memory memory[2];

  // Record fate checker, made only by the tests that use it so that the random stream of every
  // other test stays as it was
  gva_tb_fate fate;
  longint cycle;
  int rx_busy[2];
  int tx_busy[2];

  // Set once rst_n has fallen; before that the bridge outputs hold random start values
  bit reset_seen;

  // Probe writes kept from the model, and the writes side H sent while a probe runs
  gva_tb_tlp probe_rx[$];
  gva_tb_tlp probe_tx[$];
  bit probe_host;

  // Per-side credit state of the RX link partner
  int ph_available[2];
  int pd_available[2];
  int nph_available[2];
  int npd_available[2];

  function new();
    for (int s = 0; s < 2; s++) cfg[s] = new();
    cfg[0].bdf = 16'h0A00;
    cfg[1].bdf = 16'h0B00;
    scoreboard = new();
    gcm_scoreboard = scoreboard;
    model = new(cfg[0], cfg[1], scoreboard);
    memory[0] = new(8'h3C);
    memory[1] = new(8'hA5);
    model.sealed_read.host_memory = memory[SIDE_H];
    reset_credits();
  endfunction

  function void reset_credits();
    for (int s = 0; s < 2; s++) begin
      ph_available[s]  = cfg[s].ph_advertised;
      pd_available[s]  = cfg[s].pd_advertised;
      nph_available[s] = cfg[s].nph_advertised;
      npd_available[s] = 64;
    end
  endfunction

  // Bridge reset: every queue and expectation is dropped
  function void reset();
    for (int s = 0; s < 2; s++) cfg[s].flush();
    scoreboard.clear();
    model.reset();
    if (fate != null) fate.reset();
    reset_credits();
  endfunction

  function void update_sizes();
    for (int s = 0; s < 2; s++) begin
      scoreboard.bdf[s] = cfg[s].bdf;
      scoreboard.mps_bytes[s] = cfg[s].mps_bytes();
      scoreboard.mrrs_bytes[s] = cfg[s].mrrs_bytes();
    end
  endfunction

  function void tick(longint now);
    cycle = now;
    model.cycle = now;
    scoreboard.cycle = now;
    scoreboard.timeout_cycles = longint'(model.cpl_timeout) * longint'(model.time_base);
    update_sizes();
    model.sealed_read.tick();
    model.copy.tick();
    if (fate != null) fate.tick();
    for (int s = 0; s < 2; s++)
    for (int e = 0; e < 16; e++) begin
      longint high = longint'(model.counter[s][e]) + longint'(model.counter_slack[s][e]);
      scoreboard.counter_high[s][e] = (high > longint'(32'hFFFF_FFFF)) ? '1 : 32'(high);
    end
    scoreboard.track_counter_peaks();
  endfunction

  function void set_link(int side, bit up);
    cfg[side].link_up = up;
    if (!up) cfg[side].flush();
    model.link_change(side, up);
  endfunction

  // RX side: a TLP whose eop beat was taken
  function void rx_accepted(int side, gva_tb_tlp tlp);
    foreach (probe_rx[i]) begin
      if (probe_rx[i] == tlp) begin
        probe_rx.delete(i);
        return;
      end
    end
    if (side == SIDE_E && fate != null && fate.enclave_tlp(tlp)) return;
    model.rx_tlp(side, tlp);
  endfunction

  // TX side: a TLP that was not nullified
  function void tx_observed(int side, gva_tb_tlp tlp);
    tlp_class_e kind = tlp.classify();
    if (probe_host && side == SIDE_H && kind == TLP_MWR) begin
      probe_tx.push_back(tlp);
      return;
    end
    case (kind)
      TLP_MWR: begin
        if (side == SIDE_H && fate != null && fate.host_write(tlp)) begin
          memory_write(side, tlp);
          return;
        end
        if ((side == SIDE_H && model.copy.claim_host_write(tlp)) ||
            (side == SIDE_E && model.copy.claim_enclave_write(tlp))) begin
          memory_write(side, tlp);
          return;
        end
        if (side == SIDE_H) model.seal.observe_host_write(tlp);
        scoreboard.observe_posted(side, tlp);
        if (side == SIDE_E) model.inbound.observe_enclave_write();
        memory_write(side, tlp);
      end
      TLP_MRD: begin
        if (side == SIDE_H) model.copy.prepare_host_read(tlp);
        if (side == SIDE_H && model.sealed_read.observe_host_read(tlp)) return;
        if (side == SIDE_E && model.copy.claim_enclave_read(tlp)) begin
          memory_respond(side, tlp);
          return;
        end
        begin
          bit held = held_over_link_down(side, tlp);
          scoreboard.observe_read(side, tlp, held, held && !cfg[side].port_link_up);
        end
        if (side == SIDE_E && scoreboard.subs[side].size() > 0 &&
            scoreboard.subs[side][$].address == tlp.address && scoreboard.subs[side][$].read != null)
          model.copy.check_stamp(scoreboard.subs[side][$].read.request.eop_cycle, $sformatf(
                                 "host read %s", tlp.describe()));
        if (side == SIDE_H && scoreboard.subs[side].size() > 0 &&
            scoreboard.subs[side][$].address == tlp.address && scoreboard.subs[side][$].read != null)
          model.sealed_read.check_queue_order(scoreboard.subs[side][$].read.request, tlp);
        memory_respond(side, tlp);
      end
      TLP_CPL: begin
        if (side == SIDE_E) model.copy.observe_completion(tlp);
        scoreboard.observe_completion(side, tlp);
      end
      default:
      scoreboard.check(
          0, $sformatf(
          "side %0d TX sent a TLP of a type it never forwards: %s", side, tlp.describe()));
    endcase
  endfunction

  // Was a TLP offered by 1 cycle after the latest fall of the link and taken at or after it
  function bit held_over_link_down(int side, gva_tb_tlp tlp);
    return tlp.offer_cycle <= cfg[side].port_fall_cycle + 1 && tlp.eop_cycle >= cfg[side].port_fall_cycle;
  endfunction

  function void irq_observed(int side, int vector);
    if (side == SIDE_E && model.copy.owns_vector(vector)) begin
      model.copy.irq(vector);
      return;
    end
    scoreboard.observe_irq(side, vector);
  endfunction

  function void memory_write(int side, gva_tb_tlp tlp);
    if (tlp.ep) return;
    for (int i = 0; i < tlp.length_dw() && i < tlp.payload.size(); i++)
    for (int b = 0; b < 4; b++)
    if (tlp.byte_enabled(i, b))
      memory[side].write_byte(tlp.address + 64'(i * 4 + b), tlp.payload[i][8*b+:8]);
  endfunction

  // Answer a read with completions split at the read completion boundary
  function void memory_respond(int side, gva_tb_tlp request);
    gva_tb_side_cfg side_cfg = cfg[side];
    int remaining = request.request_bytes();
    bit [63:0] current = request.address + 64'(request.first_byte_offset());
    bit [63:0] finish = current + 64'(remaining);
    longint due = cycle + longint'($urandom_range(
        side_cfg.completion_delay_max, side_cfg.completion_delay_min
    ));
    bit in_error = request.address >= side_cfg.error_base && request.address < side_cfg.error_limit;

    // A controller whose link is down never sees the request
    if (!side_cfg.link_up) return;
    if (in_error && side_cfg.error_silent) return;
    if (in_error && side_cfg.error_status != 3'(CPL_SC)) begin
      gva_tb_tlp cpl = new_completion(side, request, 8'h0A);
      cpl.status = side_cfg.error_status;
      cpl.byte_count = 12'(remaining);
      cpl.lower_addr = current[6:0];
      cpl.length = 0;
      cpl.pack();
      queue_completion(side, cpl, due);
      return;
    end
    while (remaining > 0) begin
      gva_tb_tlp cpl = new_completion(side, request, 8'h4A);
      bit [63:0] chunk_end = (current / 64'(side_cfg.rcb) + 1) * 64'(side_cfg.rcb);
      bit [63:0] first_dw = {current[63:2], 2'b00};
      int dwords;
      if (chunk_end > finish) chunk_end = finish;
      dwords = int'((chunk_end - first_dw + 3) / 4);
      cpl.byte_count = 12'(remaining);
      cpl.lower_addr = current[6:0];
      cpl.length = 10'(dwords);
      cpl.ep = in_error && side_cfg.error_poison;
      for (int i = 0; i < dwords; i++) begin
        bit [31:0] word;
        for (int b = 0; b < 4; b++)
        word[8*b+:8] = memory[side].read_byte(first_dw + 64'(4 * i + b));
        cpl.payload.push_back(word);
      end
      cpl.pack();
      queue_completion(side, cpl, due);
      remaining -= int'(chunk_end - current);
      current = chunk_end;
      due += 2;
    end
  endfunction

  function void queue_completion(int side, gva_tb_tlp cpl, longint due);
    if (cfg[side].hold_completions) begin
      cfg[side].held.push_back(cpl);
    end else if (side == SIDE_H && model.sealed_read.shaping()) begin
      model.sealed_read.pool_add(cpl, 0);
    end else begin
      cfg[side].completions.push_back(cpl);
      cfg[side].completion_due.push_back(due);
    end
  endfunction

  // Send held completions of one bridge tag ahead of all others, up to a byte count
  function int release_held(int side, bit [7:0] tag, int max_bytes);
    int released = 0;
    gva_tb_tlp chosen[$];
    for (int i = 0; i < cfg[side].held.size(); i++) begin
      gva_tb_tlp cpl = cfg[side].held[i];
      int bytes = cpl.length_dw() * 4 - int'(cpl.lower_addr[1:0]);
      if (cpl.tag == tag && released < max_bytes) begin
        chosen.push_back(cpl);
        released += bytes;
        cfg[side].held.delete(i);
        i--;
      end
    end
    for (int i = chosen.size() - 1; i >= 0; i--) begin
      cfg[side].completions.push_front(chosen[i]);
      cfg[side].completion_due.push_front(cycle);
    end
    return released;
  endfunction

  function gva_tb_tlp new_completion(int side, gva_tb_tlp request, bit [7:0] fmt_type);
    gva_tb_tlp cpl = new();
    cpl.fmt_type = fmt_type;
    cpl.tc = request.tc;
    cpl.attr = request.attr;
    cpl.requester_id = request.requester_id;
    cpl.tag = request.tag;
    cpl.completer_id = (side == 0) ? 16'h0100 : 16'h0200;
    cpl.status = 3'(CPL_SC);
    cpl.bar = 0;
    return cpl;
  endfunction

  // Every TLP queued for RX was sent, and every credit the link partner used came back. A TLP
  // left in a queue is not yet an expectation, so only this check reports it.
  function void check_credits();
    for (int s = 0; s < 2; s++)
    scoreboard.check(cfg[s].requests.size() == 0 && cfg[s].completions.size() == 0, $sformatf(
                     "side %0d controller still holds %0d requests and %0d completions to send",
                     s,
                     cfg[s].requests.size(),
                     cfg[s].completions.size()
                     ));
    for (int s = 0; s < 2; s++) begin
      scoreboard.check(
          ph_available[s] == cfg[s].ph_advertised && pd_available[s] == cfg[s].pd_advertised,
          $sformatf(
          "side %0d posted credits %0d/%0d of %0d/%0d returned",
          s,
          ph_available[s],
          pd_available[s],
          cfg[s].ph_advertised,
          cfg[s].pd_advertised
          ));
      scoreboard.check(
          nph_available[s] == cfg[s].nph_advertised, $sformatf(
          "side %0d NPH credits %0d of %0d returned", s, nph_available[s], cfg[s].nph_advertised));
    end
  endfunction

  // Host memory holds the ciphertext and metadata of every sealed record
  function void check_sealed_memory();
    int bytes = 0;
    int wrong = 0;
    foreach (model.seal.sealed_byte[address]) begin
      bytes++;
      if (memory[SIDE_H].read_byte(address) != model.shadow[SIDE_H].read_byte(address)) begin
        if (wrong == 0)
          scoreboard.check(0, $sformatf(
                           "host memory at %h holds %02h, sealed record expects %02h",
                           address,
                           memory[SIDE_H].read_byte(address),
                           model.shadow[SIDE_H].read_byte(address)
                           ));
        wrong++;
      end
    end
    scoreboard.check(wrong == 0, $sformatf(
                     "%0d of %0d sealed bytes in host memory differ from the model", wrong, bytes));
  endfunction

  function bit idle();
    for (int s = 0; s < 2; s++) begin
      if (cfg[s].requests.size() > 0 || cfg[s].completions.size() > 0) return 0;
      if (rx_busy[s] != 0 || tx_busy[s] != 0) return 0;
    end
    return scoreboard.pending_count() == 0;
  endfunction
endclass

gva_tb_env env;
