// Bridge top-level testbench

module tb_gva_bridge;
  import gva_pkg::*;
  import gva_tb_pkg::*;

  localparam longint DEFAULT_WATCHDOG = 400000;
  localparam int RESET_FILL_CYCLES = 4;
  localparam int RESET_LOW_CYCLES = 8;
  localparam int READ_BACK_LIMIT = 20000;
  localparam int KEY_PORT_LIMIT = 2000;
  localparam bit [63:0] BAR0_BASE[2] = '{64'h0000_0000_F000_0000, 64'h0000_0000_E000_0000};
  localparam bit [63:0] BAR_BASE[8] = '{
      64'h0000_0000_F000_0000,
      64'h0000_0000_9000_0000,
      64'h0000_0040_0000_0000,
      64'h0000_0000_A000_0000,
      64'h0000_0080_0000_0000,
      64'h0000_0000_B000_0000,
      64'h0000_0000_C000_0000,
      64'h0000_0000_D000_0000
  };
  localparam int DIRECT0_LOG2 = 20;
  localparam int DIRECT1_LOG2 = 24;
  localparam int LUT_LOG2 = 22;
  localparam int SEGMENT_LOG2 = LUT_LOG2 - 7;
  localparam bit [15:0] PARTNER_ID[2] = '{16'h0100, 16'h0200};

  // Segments with special settings in the standard setup
  localparam int SEGMENT_INVALID = 48;
  localparam int SEGMENT_WRITE_ONLY = 49;
  localparam int SEGMENT_READ_ONLY = 50;
  localparam int SEGMENT_SEALED = 51;

  logic clk;
  logic rst_n = 1'b1;
  longint cycle;
  longint watchdog_limit;
  string test_name;

  // Side E
  logic ectl_brg_rx_valid;
  gva_beat_t ectl_brg_rx_beat;
  logic [2:0] ectl_brg_rx_bar;
  logic brg_ectl_rx_ready;
  gva_rx_credit_t brg_ectl_rx_credit;
  logic brg_ectl_tx_valid;
  gva_beat_t brg_ectl_tx_beat;
  logic ectl_brg_tx_ready;
  gva_tx_credit_t ectl_brg_tx_credit;
  logic brg_ectl_irq_valid;
  logic [4:0] brg_ectl_irq_vector;
  logic ectl_brg_irq_ready;
  gva_link_status_t ectl_brg_status;

  // Side H
  logic hctl_brg_rx_valid;
  gva_beat_t hctl_brg_rx_beat;
  logic [2:0] hctl_brg_rx_bar;
  logic brg_hctl_rx_ready;
  gva_rx_credit_t brg_hctl_rx_credit;
  logic brg_hctl_tx_valid;
  gva_beat_t brg_hctl_tx_beat;
  logic hctl_brg_tx_ready;
  gva_tx_credit_t hctl_brg_tx_credit;
  logic brg_hctl_irq_valid;
  logic [4:0] brg_hctl_irq_vector;
  logic hctl_brg_irq_ready;
  gva_link_status_t hctl_brg_status;

  // Key port
  logic kmgr_brg_key_valid = 1'b0;
  logic brg_kmgr_key_ready;
  logic [3:0] kmgr_brg_key_context = '0;
  logic kmgr_brg_key_slot = 1'b0;
  logic kmgr_brg_key_zeroize = 1'b0;
  logic [255:0] kmgr_brg_key_data = '0;

  // Key port state seen by the monitor
  bit key_loading;
  bit key_loading_zeroize;
  int key_load_cycles;
  int key_load_worst;
  longint key_reset_end;
  longint key_ready_low_since;

  gva_bridge u_bridge (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ectl_brg_rx_valid   (ectl_brg_rx_valid),
      .ectl_brg_rx_beat    (ectl_brg_rx_beat),
      .ectl_brg_rx_bar     (ectl_brg_rx_bar),
      .brg_ectl_rx_ready   (brg_ectl_rx_ready),
      .brg_ectl_rx_credit  (brg_ectl_rx_credit),
      .brg_ectl_tx_valid   (brg_ectl_tx_valid),
      .brg_ectl_tx_beat    (brg_ectl_tx_beat),
      .ectl_brg_tx_ready   (ectl_brg_tx_ready),
      .ectl_brg_tx_credit  (ectl_brg_tx_credit),
      .brg_ectl_irq_valid  (brg_ectl_irq_valid),
      .brg_ectl_irq_vector (brg_ectl_irq_vector),
      .ectl_brg_irq_ready  (ectl_brg_irq_ready),
      .ectl_brg_status     (ectl_brg_status),
      .hctl_brg_rx_valid   (hctl_brg_rx_valid),
      .hctl_brg_rx_beat    (hctl_brg_rx_beat),
      .hctl_brg_rx_bar     (hctl_brg_rx_bar),
      .brg_hctl_rx_ready   (brg_hctl_rx_ready),
      .brg_hctl_rx_credit  (brg_hctl_rx_credit),
      .brg_hctl_tx_valid   (brg_hctl_tx_valid),
      .brg_hctl_tx_beat    (brg_hctl_tx_beat),
      .hctl_brg_tx_ready   (hctl_brg_tx_ready),
      .hctl_brg_tx_credit  (hctl_brg_tx_credit),
      .brg_hctl_irq_valid  (brg_hctl_irq_valid),
      .brg_hctl_irq_vector (brg_hctl_irq_vector),
      .hctl_brg_irq_ready  (hctl_brg_irq_ready),
      .hctl_brg_status     (hctl_brg_status),
      .kmgr_brg_key_valid  (kmgr_brg_key_valid),
      .brg_kmgr_key_ready  (brg_kmgr_key_ready),
      .kmgr_brg_key_context(kmgr_brg_key_context),
      .kmgr_brg_key_slot   (kmgr_brg_key_slot),
      .kmgr_brg_key_zeroize(kmgr_brg_key_zeroize),
      .kmgr_brg_key_data   (kmgr_brg_key_data)
  );

  gva_tb_ctl #(
      .SIDE(SIDE_E)
  ) u_ctl_e (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_valid  (ectl_brg_rx_valid),
      .rx_beat   (ectl_brg_rx_beat),
      .rx_bar    (ectl_brg_rx_bar),
      .rx_ready  (brg_ectl_rx_ready),
      .rx_credit (brg_ectl_rx_credit),
      .tx_valid  (brg_ectl_tx_valid),
      .tx_beat   (brg_ectl_tx_beat),
      .tx_ready  (ectl_brg_tx_ready),
      .tx_credit (ectl_brg_tx_credit),
      .irq_valid (brg_ectl_irq_valid),
      .irq_vector(brg_ectl_irq_vector),
      .irq_ready (ectl_brg_irq_ready),
      .status    (ectl_brg_status)
  );

  gva_tb_ctl #(
      .SIDE(SIDE_H)
  ) u_ctl_h (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_valid  (hctl_brg_rx_valid),
      .rx_beat   (hctl_brg_rx_beat),
      .rx_bar    (hctl_brg_rx_bar),
      .rx_ready  (brg_hctl_rx_ready),
      .rx_credit (brg_hctl_rx_credit),
      .tx_valid  (brg_hctl_tx_valid),
      .tx_beat   (brg_hctl_tx_beat),
      .tx_ready  (hctl_brg_tx_ready),
      .tx_credit (hctl_brg_tx_credit),
      .irq_valid (brg_hctl_irq_valid),
      .irq_vector(brg_hctl_irq_vector),
      .irq_ready (hctl_brg_irq_ready),
      .status    (hctl_brg_status)
  );

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  always @(negedge clk) begin
    if (env != null) begin
      cycle++;
      env.tick(cycle);
      if (cycle > watchdog_limit) begin
        $display("[%0t] watchdog: %s hung after %0d cycles, %0d expectations open", $time,
                 test_name, cycle, env.scoreboard.pending_count());
        env.scoreboard.report_pending();
        $display("%s: %0d passed, %0d failed", test_name, env.scoreboard.passed,
                 env.scoreboard.failed + 1);
        $fatal(1, "watchdog");
      end
    end
  end

  // Nothing leaves the bridge while it is in reset. An unknown output counts as a violation from
  // the second cycle of reset, which leaves one edge for flops with a synchronous reset. A test
  // may drive rst_n low at a rising edge, which still ends a cycle out of reset, so the count
  // starts at the first edge whose sampled rst_n is low.
  int reset_cycles;

  always @(posedge clk) begin
    if (rst_n || $sampled(rst_n)) reset_cycles = 0;
    else reset_cycles++;
    if (env != null && !rst_n && reset_cycles == 1) begin
      env.scoreboard.require(brg_ectl_rx_ready !== 1'b1 && brg_hctl_rx_ready !== 1'b1,
                             "RX ready during reset");
      env.scoreboard.require(brg_ectl_tx_valid !== 1'b1 && brg_hctl_tx_valid !== 1'b1,
                             "TX valid during reset");
      env.scoreboard.require(brg_ectl_irq_valid !== 1'b1 && brg_hctl_irq_valid !== 1'b1,
                             "interrupt valid during reset");
      env.scoreboard.require(brg_kmgr_key_ready !== 1'b1, "key port ready during reset");
      env.scoreboard.require(
          brg_ectl_rx_credit.ph_valid !== 1'b1 && brg_ectl_rx_credit.pd_valid !== 1'b1 &&
          brg_ectl_rx_credit.nph_valid !== 1'b1 && brg_ectl_rx_credit.npd_valid !== 1'b1 &&
          brg_hctl_rx_credit.ph_valid !== 1'b1 && brg_hctl_rx_credit.pd_valid !== 1'b1 &&
          brg_hctl_rx_credit.nph_valid !== 1'b1 && brg_hctl_rx_credit.npd_valid !== 1'b1,
          "credit release during reset");
    end
    if (env != null && !rst_n && reset_cycles > 1) begin
      env.scoreboard.require(brg_ectl_rx_ready === 1'b0 && brg_hctl_rx_ready === 1'b0,
                             "RX ready not low during reset");
      env.scoreboard.require(brg_ectl_tx_valid === 1'b0 && brg_hctl_tx_valid === 1'b0,
                             "TX valid not low during reset");
      env.scoreboard.require(brg_ectl_irq_valid === 1'b0 && brg_hctl_irq_valid === 1'b0,
                             "interrupt valid not low during reset");
      env.scoreboard.require(brg_kmgr_key_ready === 1'b0, "key port ready not low during reset");
      env.scoreboard.require(
          {brg_ectl_rx_credit.ph_valid, brg_ectl_rx_credit.pd_valid, brg_ectl_rx_credit.nph_valid,
           brg_ectl_rx_credit.npd_valid, brg_hctl_rx_credit.ph_valid, brg_hctl_rx_credit.pd_valid,
           brg_hctl_rx_credit.nph_valid, brg_hctl_rx_credit.npd_valid} === 8'h00,
          "credit release not low during reset");
    end
  end

  // Key port monitor: transfers go to the model, which takes a load or zeroize as finished at the
  // specification's bound, since ready is only raised while a transfer is offered
  always @(posedge clk) begin
    if (env != null && env.reset_seen) begin
      if (!rst_n) begin
        key_loading = 0;
        key_reset_end = cycle + 1;
      end else if (kmgr_brg_key_valid && brg_kmgr_key_ready === 1'b1) begin
        env.model.seal.key_taken(int'(kmgr_brg_key_context), int'(kmgr_brg_key_slot),
                                 kmgr_brg_key_zeroize, kmgr_brg_key_data);
        key_loading = 1;
        key_loading_zeroize = kmgr_brg_key_zeroize;
        key_load_cycles = 0;
      end else if (key_loading) begin
        key_load_cycles++;
        if (key_load_cycles == (key_loading_zeroize ? ZEROIZE_CYCLES : KEY_LOAD_CYCLES)) begin
          env.model.seal.key_ready();
          key_loading = 0;
        end
      end
      if (rst_n && !key_loading && env.model.seal.key_busy) env.model.seal.key_ready();
    end
  end

  // Tests and their helpers are methods of one class, so that the simulator keeps each of them a
  // function of its own instead of copying every task into the initial block that calls it
  class gva_tb_tests;
  // Key port driver
  task automatic key_transfer(bit zeroize, int context_id, int slot, logic [255:0] key);
    int waited = 0;
    int allowed;
    int since_last;
    @(negedge clk);
    kmgr_brg_key_valid = 1'b1;
    kmgr_brg_key_context = 4'(context_id);
    kmgr_brg_key_slot = 1'(slot);
    kmgr_brg_key_zeroize = zeroize;
    kmgr_brg_key_data = key;
    since_last = key_loading ? key_load_cycles : -1;
    @(posedge clk);
    while (!(rst_n && brg_kmgr_key_ready === 1'b1) && waited < KEY_PORT_LIMIT) begin
      @(posedge clk);
      if (rst_n) waited++;
    end

    // Ready follows valid within 8 cycles once the previous load or zeroize, or the scrub after
    // reset, has finished
    allowed = KEY_READY_CYCLES;
    if (key_reset_end + RESET_SCRUB_CYCLES > cycle - waited)
      allowed += int'(key_reset_end + RESET_SCRUB_CYCLES - (cycle - waited));
    if (since_last >= 0) begin
      allowed += (key_loading_zeroize ? ZEROIZE_CYCLES : KEY_LOAD_CYCLES) - since_last;
      if (!key_loading_zeroize && since_last + waited + 1 > key_load_worst)
        key_load_worst = since_last + waited + 1;
    end
    env.scoreboard.check(waited < KEY_PORT_LIMIT, $sformatf(
                         "key port took no %s of context %0d in %0d cycles",
                         zeroize ? "zeroize" : "key write",
                         context_id,
                         KEY_PORT_LIMIT
                         ));
    if (env.cfg[SIDE_E].link_up && waited < KEY_PORT_LIMIT)
      env.scoreboard.check(waited <= allowed, $sformatf(
                           "key port took a %s after %0d cycles, %0d allowed",
                           zeroize ? "zeroize" : "key write",
                           waited,
                           allowed
                           ));
    @(negedge clk);
    kmgr_brg_key_valid = 1'b0;
    kmgr_brg_key_data = '0;
  endtask

  task automatic key_write(int context_id, int slot, logic [255:0] key);
    key_transfer(0, context_id, slot, key);
  endtask

  task automatic key_zeroize(int context_id);
    key_transfer(1, context_id, 0, '0);
  endtask

  task automatic wait_key_ready();
    @(posedge clk);
    while (key_loading) @(posedge clk);
  endtask

  // Sealed LUT segment of side E: valid, sealed, read and write enables, context
  task automatic set_sealed_segment(int n, int context_id, bit [63:0] base, bit read_enable = 1,
                                    bit write_enable = 1, bit settle = 1);
    bit [11:0] control = {4'(context_id), 4'h0, write_enable, read_enable, 2'b11};
    set_segment(SIDE_E, n, control, base, settle);
  endtask

  // TLP builders
  int next_tag[2];

  function automatic gva_tb_tlp new_request(int side, bit [7:0] fmt_type, int bar,
                                            bit [63:0] address, int dwords, bit [3:0] first_be,
                                            bit [3:0] last_be);
    gva_tb_tlp tlp = new();
    tlp.fmt_type = fmt_type;
    if (address[63:32] != 0) tlp.fmt_type[5] = 1'b1;
    tlp.tc = 3'($urandom_range(7));
    tlp.attr = 3'($urandom_range(7));
    tlp.length = 10'(dwords);
    tlp.requester_id = PARTNER_ID[side];
    tlp.tag = 8'h00;
    if (!fmt_type[6]) begin
      tlp.tag = 8'(next_tag[side]);
      next_tag[side]++;
    end
    tlp.first_be = first_be;
    tlp.last_be = last_be;
    tlp.address = address;
    tlp.bar = 3'(bar);
    return tlp;
  endfunction

  function automatic void fill(gva_tb_tlp tlp, int dwords);
    for (int i = 0; i < dwords; i++) tlp.payload.push_back($urandom());
  endfunction

  task automatic send(int side, gva_tb_tlp tlp);
    tlp.pack();
    env.cfg[side].requests.push_back(tlp);
  endtask

  task automatic write_dw(int side, int bar, bit [63:0] address, int dwords, bit [3:0] first_be,
                          bit [3:0] last_be);
    gva_tb_tlp tlp = new_request(side, FMT_TYPE_MWR32, bar, address, dwords, first_be, last_be);
    fill(tlp, dwords);
    send(side, tlp);
  endtask

  task automatic read_dw(int side, int bar, bit [63:0] address, int dwords, bit [3:0] first_be,
                         bit [3:0] last_be);
    send(side, new_request(side, FMT_TYPE_MRD32, bar, address, dwords, first_be, last_be));
  endtask

  // Request of exactly the bytes from address up to address + bytes
  task automatic access_bytes(int side, bit write, int bar, bit [63:0] address, int bytes);
    bit [63:0] first_dw = {address[63:2], 2'b00};
    bit [63:0] last_byte = address + 64'(bytes - 1);
    int dwords = int'(({last_byte[63:2], 2'b00} - first_dw) / 4) + 1;
    bit [3:0] first_be = 4'hF << address[1:0];
    bit [3:0] last_be = 4'hF >> (2'd3 - last_byte[1:0]);
    if (dwords == 1) begin
      first_be = first_be & last_be;
      last_be  = 4'h0;
    end
    if (write) write_dw(side, bar, first_dw, dwords, first_be, last_be);
    else read_dw(side, bar, first_dw, dwords, first_be, last_be);
  endtask

  // Register access through BAR0
  task automatic reg_write(int side, bit [13:0] offset, bit [31:0] value, bit [3:0] enables = 4'hF);
    gva_tb_tlp tlp = new_request(
        side, FMT_TYPE_MWR32, 0, BAR0_BASE[side] | 64'(offset), 1, enables, 4'h0
    );
    tlp.payload.push_back(value);
    send(side, tlp);
  endtask

  task automatic reg_write2(int side, bit [13:0] offset, bit [31:0] low, bit [31:0] high);
    gva_tb_tlp tlp = new_request(
        side, FMT_TYPE_MWR32, 0, BAR0_BASE[side] | 64'(offset), 2, 4'hF, 4'hF
    );
    tlp.payload.push_back(low);
    tlp.payload.push_back(high);
    send(side, tlp);
  endtask

  task automatic reg_read(int side, bit [13:0] offset, int dwords = 1, bit [3:0] first_be = 4'hF);
    read_dw(side, 0, BAR0_BASE[side] | 64'(offset), dwords, first_be, (dwords > 1) ? 4'hF : 4'h0);
  endtask

  // Wait until both controllers and the scoreboard have nothing left
  task automatic wait_idle(int limit = 20000);
    int quiet = 0;
    int waited = 0;
    while (quiet < 40 && waited < limit) begin
      @(posedge clk);
      waited++;
      if (env.idle()) quiet++;
      else quiet = 0;
    end
    if (quiet < 40) begin
      $display("[%0t] %s: traffic still open after %0d cycles", $time, test_name, limit);
      env.scoreboard.report_pending();
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Read ID on side E and wait for the completion. A register write takes effect some cycles
  // after it is taken, and only a later read of the same side guarantees that it has.
  task automatic read_back();
    gva_tb_tlp tlp = new_request(
        SIDE_E, FMT_TYPE_MRD32, 0, BAR0_BASE[SIDE_E] | 64'(REG_ID), 1, 4'hF, 4'h0
    );
    int waited = 0;
    send(SIDE_E, tlp);
    while ((tlp.eop_cycle == 0 || env.scoreboard.completion_open(
        SIDE_E, tlp
    )) && waited < READ_BACK_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    env.scoreboard.check(waited < READ_BACK_LIMIT, $sformatf(
                         "read-back of side E not completed after %0d cycles", READ_BACK_LIMIT));
  endtask

  // Standard window setup, written by the enclave
  task automatic set_direct(int block, int window, int size_log2, bit [63:0] base, bit settle = 1);
    reg_write(SIDE_E, direct_base_lo_reg(block, window), base[31:0]);
    reg_write(SIDE_E, direct_base_hi_reg(block, window), base[63:32]);
    reg_write(SIDE_E, direct_ctrl_reg(block, window), 32'(size_log2) << 8 | 32'h1);
    if (settle) read_back();
  endtask

  task automatic set_lut(int block, int size_log2, bit settle = 1);
    reg_write(SIDE_E, xlate_reg(block, XLATE_LUT_CTRL), 32'(size_log2) << 8 | 32'h1);
    if (settle) read_back();
  endtask

  task automatic set_segment(int block, int n, bit [11:0] control, bit [63:0] base, bit settle = 1);
    reg_write(SIDE_E, segment_reg(block, n, SEGMENT_BASE_LO), base[31:0]);
    reg_write(SIDE_E, segment_reg(block, n, SEGMENT_BASE_HI), base[63:32]);
    reg_write(SIDE_E, segment_reg(block, n, SEGMENT_CTRL), 32'(control));
    if (settle) read_back();
  endtask

  task automatic set_requester(int block, int n, bit [15:0] id, bit valid, bit read_enable,
                               bit write_enable, bit settle = 1);
    reg_write(SIDE_E, requester_reg(block, n), {
              13'h0, write_enable, read_enable, valid, id});
    if (settle) read_back();
  endtask

  function automatic bit [63:0] segment_base(int block, int n);
    bit [63:0] base = (n % 2 == 0) ? 64'h0000_0000_6000_0000 : 64'h0000_0002_0000_0000;
    base += 64'(block) << 28;
    base += 64'(n) << SEGMENT_LOG2;
    // Low bits inside the segment must be ignored by the translation
    base[SEGMENT_LOG2-1:12] = 3'(n);
    return base;
  endfunction

  task automatic setup_windows(bit segments = 1);
    $display("[%0t] %s: programming windows", $time, test_name);
    set_direct(SIDE_E, 0, DIRECT0_LOG2, 64'h0000_0000_4000_0000 | 64'h0001_2345, 0);
    set_direct(SIDE_E, 1, DIRECT1_LOG2, 64'h0000_0123_0000_0000, 0);
    set_lut(SIDE_E, LUT_LOG2, 0);
    set_direct(SIDE_H, 0, DIRECT0_LOG2, 64'h0000_0000_2000_0000, 0);
    set_direct(SIDE_H, 1, DIRECT1_LOG2, 64'h0000_0456_0000_0000 | 64'h00AB_C000, 0);
    set_lut(SIDE_H, LUT_LOG2, 0);
    if (segments) begin
      for (int block = 0; block < 2; block++) begin
        for (int n = 0; n < 64; n++) begin
          bit [11:0] control = 12'h00D | 12'(n % 16) << 8;
          if (n == SEGMENT_INVALID) control = 12'h00C;
          if (n == SEGMENT_WRITE_ONLY) control = 12'h009;
          if (n == SEGMENT_READ_ONLY) control = 12'h005;
          if (n == SEGMENT_SEALED) control = 12'h00F;
          set_segment(block, n, control, segment_base(block, n), 0);
        end
      end
    end
    read_back();
    wait_idle();
  endtask

  // Address helpers
  function automatic bit [63:0] window_address(int bar, bit [63:0] offset);
    return BAR_BASE[bar] | offset;
  endfunction

  function automatic bit [63:0] segment_address(int n, bit [63:0] offset);
    return BAR_BASE[4] | (64'(n) << SEGMENT_LOG2) | offset;
  endfunction

  function automatic int window_log2(int bar);
    if (bar == 1) return DIRECT0_LOG2;
    if (bar == 2) return DIRECT1_LOG2;
    return LUT_LOG2 - 1;
  endfunction

  // Legal write or read of random size through a plain window
  task automatic random_access(int side, bit write, int bar, int max_bytes);
    int bytes = $urandom_range(max_bytes, 1);
    int in_page = $urandom_range(4096 - bytes, 0);
    bit [63:0] page = 64'($urandom_range((1 << (window_log2(bar) - 12)) - 1)) << 12;
    bit [63:0] offset;
    if (bar == 4) begin
      int n = $urandom_range(47);
      page = (64'(n) << SEGMENT_LOG2) | (64'($urandom_range(7)) << 12);
    end
    offset = page | 64'(in_page);
    access_bytes(side, write, bar, window_address(bar, offset), bytes);
  endtask

  function automatic int random_bar();
    int pick = $urandom_range(2);
    return (pick == 0) ? 1 : (pick == 1) ? 2 : 4;
  endfunction

  task automatic set_sizes(int side, size_code_e max_payload, size_code_e max_read_request);
    env.cfg[side].max_payload = max_payload;
    env.cfg[side].max_read_request = max_read_request;
    wait_cycles(4);
  endtask

  task automatic set_noise(int gap_pct, int ready_pct, int irq_ready_pct);
    for (int s = 0; s < 2; s++) begin
      env.cfg[s].rx_gap_pct = gap_pct;
      env.cfg[s].tx_ready_pct = ready_pct;
      env.cfg[s].irq_ready_pct = irq_ready_pct;
    end
  endtask

  // Reset sequence
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    env.reset();
    wait_cycles(cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  `include "gva_tb_sealed_tests.svh"
  `include "gva_tb_sealed_read_tests.svh"
  `include "gva_tb_tests.svh"

  `include "gva_tb_inbound_tests.svh"
  `include "gva_tb_sealed_read_tests2.svh"
  `include "gva_tb_sealed_read_tests3.svh"
  `include "gva_tb_register_file_tests.svh"
  `include "gva_tb_race_tests.svh"
  `include "gva_tb_copy_tests.svh"
  `include "gva_tb_fault_tests.svh"
  `include "gva_tb_fault_tests2.svh"
  `include "gva_tb_timeout_tests.svh"
  `include "gva_tb_credit_tests.svh"
  `include "gva_tb_link_flap_tests.svh"
  `include "gva_tb_probe_tests.svh"
  `include "gva_tb_read_pass_tests.svh"
  `include "gva_tb_tx_falls_tests.svh"
  endclass

  gva_tb_tests tests;

  // Sample the monitors of the sealed-read tests
  always @(posedge clk) begin
    if (tests != null) begin
      tests.fetch_sample();
      tests.flight_release_sample();
      tests.fault2_sample();
      tests.flap_sample();
      tests.pass_sample();
      tests.falls_sample();
    end
  end

  // Test selection
  initial begin
    env = new();
    tests = new();
    test_name = "smoke";
    void'($value$plusargs("test=%s", test_name));
    watchdog_limit = DEFAULT_WATCHDOG;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("fail_limit=%d", env.scoreboard.fail_limit));
    env.scoreboard.test_name = test_name;
    $display("[%0t] %s: starting", $time, test_name);

    // Hold reset released first so that the synchronizer fills with ones. A random start state
    // can leave its output low, and a reset that is low from time 0 then gives no falling edge.
    // The bound checkers see unknown state until then, so they start with reset.
    $assertoff(0, u_bridge);
    repeat (RESET_FILL_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    env.reset();
    env.reset_seen = 1;
    repeat (RESET_LOW_CYCLES) @(posedge clk);
    $asserton(0, u_bridge);
    @(negedge clk);
    rst_n = 1'b1;
    tests.wait_cycles(80);
    if (tests.is_inbound_test(test_name)) tests.run_inbound_test(test_name);
    else if (tests.is_sealed_read_test2(test_name)) tests.run_sealed_read_test2(test_name);
    else if (tests.is_sealed_read_test3(test_name)) tests.run_sealed_read_test3(test_name);
    else if (tests.is_register_file_test(test_name)) tests.run_register_file_test(test_name);
    else if (tests.is_race_test(test_name)) tests.run_race_test(test_name);
    else if (tests.is_copy_test(test_name)) tests.run_copy_test(test_name);
    else if (tests.is_fault_test(test_name)) tests.run_fault_test(test_name);
    else if (tests.is_fault_test2(test_name)) tests.run_fault_test2(test_name);
    else if (tests.is_timeout_test(test_name)) tests.run_timeout_test(test_name);
    else if (tests.is_credit_test(test_name)) tests.run_credit_test(test_name);
    else if (tests.is_link_flap_test(test_name)) tests.run_link_flap_test(test_name);
    else if (tests.is_probe_test(test_name)) tests.run_probe_test(test_name);
    else if (tests.is_read_pass_test(test_name)) tests.run_read_pass_test(test_name);
    else if (tests.is_tx_falls_test(test_name)) tests.run_tx_falls_test(test_name);
    else tests.run_test(test_name);
    finish_test();
  end

  task automatic finish_test();
    tests.wait_idle();
    for (int s = 0; s < 2; s++)
      env.scoreboard.check(env.tx_busy[s] == 0, $sformatf(
                           "side %0d TX took a sop beat and no eop beat after it", s));
    env.check_credits();
    env.check_sealed_memory();
    env.model.copy.final_check();
    env.scoreboard.report_pending();
    $display("%s: %0d passed, %0d failed", test_name, env.scoreboard.passed, env.scoreboard.failed);
    if (env.scoreboard.failed > 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

endmodule
