// Register service testbench
module tb_gva_svc;
  import gva_pkg::*;
  import gva_svc_pkg::*;
  import gva_seal_pkg::*;
  import gva_copy_pkg::*;

  localparam int unsigned ENCLAVE = 0;
  localparam int unsigned HOST = 1;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam pnum_t STAMP_SEEN_BY_ENCLAVE = 12'h123;
  localparam pnum_t STAMP_SEEN_BY_HOST = 12'h456;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Assert reset with an edge so that every flop sees it
  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  // Stimulus, driven on the falling edge
  logic             req_valid [2];
  gva_reg_req_t     req       [2];
  logic             req_ready [2];
  logic             cpl_valid [2];
  gva_local_cpl_t   cpl       [2];
  logic             cpl_ready [2];
  logic             cpl_credit[2];
  logic             irq_valid [2];
  gva_irq_t         irq       [2];
  logic             irq_ready [2];
  gva_link_status_t status    [2];
  gva_events_t      events    [2] [NUM_EVENT_SOURCES];
  gva_error_log_t   rxp_error [2];
  gva_error_log_t   npt_error [2];

  // Cross-side wires
  logic [NUM_DOORBELLS-1:0] ring_eh, ring_he;
  logic word_valid_eh, word_valid_he, word_ready_eh, word_ready_he;
  logic word_rsp_valid_eh, word_rsp_valid_he;
  svc_word_op_t word_eh, word_he;
  logic [31:0] word_rdata_eh, word_rdata_he;
  svc_counter_view_t view_eh, view_he;
  gva_xlate_cfg_t enclave_cfg, host_cfg, unused_cfg_enclave, unused_cfg_host;
  logic tick_us, unused_tick;
  logic [15:0] timeout_us, unused_timeout;

  // Table ports
  logic table_valid[3];
  gva_table_req_t table_req[3];
  logic table_ready[3];
  logic table_rsp_valid[3];
  logic [31:0] table_rdata[3];
  logic unused_valid[3];
  gva_table_req_t unused_req[3];

  localparam int unsigned PORT_ENCLAVE = 0;
  localparam int unsigned PORT_HOST = 1;
  localparam int unsigned PORT_VIEW = 2;

  // Sealed-path ports
  logic                   sec_valid      [2];
  gva_sec_req_t           sec_req        [2];
  logic                   keys_rsp_valid;
  logic            [31:0] keys_rdata;
  logic                   seal_rsp_valid;
  logic            [31:0] seal_rdata;
  gva_sec_events_t        sec_events     [2];

  // Copy engine ports
  logic                   copy_rsp_valid;
  logic            [31:0] copy_rdata;
  logic                   copy_irq       [2];
  logic            [ 4:0] copy_irq_vector[2];
  copy_events_t           copy_events    [2];

  gva_svc #(
      .SIDE_IS_HOST(1'b0)
  ) dut_enclave (
      .clk(clk),
      .rst_n(rst_n),
      .rxp_svc_valid(req_valid[ENCLAVE]),
      .rxp_svc_req(req[ENCLAVE]),
      .svc_rxp_ready(req_ready[ENCLAVE]),
      .svc_txo_cpl_valid(cpl_valid[ENCLAVE]),
      .svc_txo_cpl(cpl[ENCLAVE]),
      .txo_svc_cpl_ready(cpl_ready[ENCLAVE]),
      .svc_rxp_credit_nph_valid(cpl_credit[ENCLAVE]),
      .svc_txo_irq_valid(irq_valid[ENCLAVE]),
      .svc_txo_irq(irq[ENCLAVE]),
      .txo_svc_irq_ready(irq_ready[ENCLAVE]),
      .peer_pnum_next(STAMP_SEEN_BY_ENCLAVE),
      .ctl_svc_status(status[ENCLAVE]),
      .peer_svc_status(status[HOST]),
      .rxp_svc_events(events[ENCLAVE][0]),
      .seal_svc_events(events[ENCLAVE][1]),
      .txo_svc_events(events[ENCLAVE][2]),
      .npt_svc_requester_events(events[ENCLAVE][3]),
      .npt_svc_completer_events(events[ENCLAVE][4]),
      .rxp_svc_error(rxp_error[ENCLAVE]),
      .seal_svc_error('0),
      .npt_svc_error(npt_error[ENCLAVE]),
      .svc_peer_doorbell_ring(ring_eh),
      .peer_svc_doorbell_ring(ring_he),
      .svc_peer_word_valid(word_valid_eh),
      .svc_peer_word(word_eh),
      .peer_svc_word_ready(word_ready_he),
      .peer_svc_word_rsp_valid(word_rsp_valid_he),
      .peer_svc_word_rdata(word_rdata_he),
      .peer_svc_word_valid(word_valid_he),
      .peer_svc_word(word_he),
      .svc_peer_word_ready(word_ready_eh),
      .svc_peer_word_rsp_valid(word_rsp_valid_eh),
      .svc_peer_word_rdata(word_rdata_eh),
      .svc_peer_counter_view(view_eh),
      .peer_svc_counter_view(view_he),
      .peer_svc_host_cfg('0),
      .svc_xlt_enclave_cfg(enclave_cfg),
      .svc_xlt_host_cfg(host_cfg),
      .svc_xlt_enclave_table_valid(table_valid[PORT_ENCLAVE]),
      .svc_xlt_enclave_table_req(table_req[PORT_ENCLAVE]),
      .xlt_svc_enclave_table_ready(table_ready[PORT_ENCLAVE]),
      .xlt_svc_enclave_table_rsp_valid(table_rsp_valid[PORT_ENCLAVE]),
      .xlt_svc_enclave_table_rdata(table_rdata[PORT_ENCLAVE]),
      .svc_xlt_host_table_valid(table_valid[PORT_HOST]),
      .svc_xlt_host_table_req(table_req[PORT_HOST]),
      .xlt_svc_host_table_ready(table_ready[PORT_HOST]),
      .xlt_svc_host_table_rsp_valid(table_rsp_valid[PORT_HOST]),
      .xlt_svc_host_table_rdata(table_rdata[PORT_HOST]),
      .svc_xlt_view_valid(unused_valid[0]),
      .svc_xlt_view_req(unused_req[0]),
      .xlt_svc_view_ready(1'b0),
      .xlt_svc_view_rsp_valid(1'b0),
      .xlt_svc_view_rdata('0),
      .svc_npt_tick_us(tick_us),
      .svc_npt_timeout_us(timeout_us),
      .svc_sec_valid(sec_valid[ENCLAVE]),
      .svc_sec_req(sec_req[ENCLAVE]),
      .keys_svc_rsp_valid(keys_rsp_valid),
      .keys_svc_rdata(keys_rdata),
      .seal_svc_rsp_valid(seal_rsp_valid),
      .seal_svc_rdata(seal_rdata),
      .sec_svc_events(sec_events[ENCLAVE]),
      .copy_svc_rsp_valid(copy_rsp_valid),
      .copy_svc_rdata(copy_rdata),
      .copy_svc_irq(copy_irq[ENCLAVE]),
      .copy_svc_irq_vector(copy_irq_vector[ENCLAVE]),
      .copy_svc_events(copy_events[ENCLAVE])
  );

  gva_svc #(
      .SIDE_IS_HOST(1'b1)
  ) dut_host (
      .clk(clk),
      .rst_n(rst_n),
      .rxp_svc_valid(req_valid[HOST]),
      .rxp_svc_req(req[HOST]),
      .svc_rxp_ready(req_ready[HOST]),
      .svc_txo_cpl_valid(cpl_valid[HOST]),
      .svc_txo_cpl(cpl[HOST]),
      .txo_svc_cpl_ready(cpl_ready[HOST]),
      .svc_rxp_credit_nph_valid(cpl_credit[HOST]),
      .svc_txo_irq_valid(irq_valid[HOST]),
      .svc_txo_irq(irq[HOST]),
      .txo_svc_irq_ready(irq_ready[HOST]),
      .peer_pnum_next(STAMP_SEEN_BY_HOST),
      .ctl_svc_status(status[HOST]),
      .peer_svc_status(status[ENCLAVE]),
      .rxp_svc_events(events[HOST][0]),
      .seal_svc_events(events[HOST][1]),
      .txo_svc_events(events[HOST][2]),
      .npt_svc_requester_events(events[HOST][3]),
      .npt_svc_completer_events(events[HOST][4]),
      .rxp_svc_error(rxp_error[HOST]),
      .seal_svc_error('0),
      .npt_svc_error(npt_error[HOST]),
      .svc_peer_doorbell_ring(ring_he),
      .peer_svc_doorbell_ring(ring_eh),
      .svc_peer_word_valid(word_valid_he),
      .svc_peer_word(word_he),
      .peer_svc_word_ready(word_ready_eh),
      .peer_svc_word_rsp_valid(word_rsp_valid_eh),
      .peer_svc_word_rdata(word_rdata_eh),
      .peer_svc_word_valid(word_valid_eh),
      .peer_svc_word(word_eh),
      .svc_peer_word_ready(word_ready_he),
      .svc_peer_word_rsp_valid(word_rsp_valid_he),
      .svc_peer_word_rdata(word_rdata_he),
      .svc_peer_counter_view(view_he),
      .peer_svc_counter_view(view_eh),
      .peer_svc_host_cfg(host_cfg),
      .svc_xlt_enclave_cfg(unused_cfg_enclave),
      .svc_xlt_host_cfg(unused_cfg_host),
      .svc_xlt_enclave_table_valid(unused_valid[1]),
      .svc_xlt_enclave_table_req(unused_req[1]),
      .xlt_svc_enclave_table_ready(1'b0),
      .xlt_svc_enclave_table_rsp_valid(1'b0),
      .xlt_svc_enclave_table_rdata('0),
      .svc_xlt_host_table_valid(unused_valid[2]),
      .svc_xlt_host_table_req(unused_req[2]),
      .xlt_svc_host_table_ready(1'b0),
      .xlt_svc_host_table_rsp_valid(1'b0),
      .xlt_svc_host_table_rdata('0),
      .svc_xlt_view_valid(table_valid[PORT_VIEW]),
      .svc_xlt_view_req(table_req[PORT_VIEW]),
      .xlt_svc_view_ready(table_ready[PORT_VIEW]),
      .xlt_svc_view_rsp_valid(table_rsp_valid[PORT_VIEW]),
      .xlt_svc_view_rdata(table_rdata[PORT_VIEW]),
      .svc_npt_tick_us(unused_tick),
      .svc_npt_timeout_us(unused_timeout),
      .svc_sec_valid(sec_valid[HOST]),
      .svc_sec_req(sec_req[HOST]),
      .keys_svc_rsp_valid(1'b0),
      .keys_svc_rdata('0),
      .seal_svc_rsp_valid(1'b0),
      .seal_svc_rdata('0),
      .sec_svc_events(sec_events[HOST]),
      .copy_svc_rsp_valid(1'b0),
      .copy_svc_rdata('0),
      .copy_svc_irq(copy_irq[HOST]),
      .copy_svc_irq_vector(copy_irq_vector[HOST]),
      .copy_svc_events(copy_events[HOST])
  );

  // Table model of both xlates; the view port reads side H's tables
  logic [31:0] table_memory[2][4][64];
  int unsigned rsp_delay[3];
  logic [31:0] rsp_data[3];
  int unsigned cycle;

  function automatic int unsigned table_of(int unsigned port);
    return (port == PORT_VIEW) ? 1 : port;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int port = 0; port < 3; port++) begin
      table_rsp_valid[port] <= 1'b0;
      if (rsp_delay[port] == 1) begin
        table_rsp_valid[port] <= 1'b1;
        table_rdata[port] <= rsp_data[port];
      end
      if (rsp_delay[port] != 0) rsp_delay[port] <= rsp_delay[port] - 1;
      if (table_valid[port] && table_ready[port]) begin
        if (table_req[port].write) begin
          table_memory[table_of(port)][table_req[port].table_id][table_req[port].index] <=
              table_req[port].data;
        end else begin
          rsp_data[port] <= table_memory[table_of(
              port
          )][table_req[port].table_id][table_req[port].index];
          rsp_delay[port] <= 1 + (cycle % 3);
        end
      end
    end
  end

  // Table ready toggles to exercise waiting, away from both clock edges
  always @(posedge clk) begin
    #2;
    for (int port = 0; port < 3; port++) table_ready[port] = ($urandom_range(0, 3) != 0);
  end

  // Sealed-path responder of side E: one register file for both owners,
  // answering on the owner's port after 1 to 8 cycles, or in the request
  // cycle like an owner without a response register
  logic         [31:0] sec_memory                  [int unsigned];
  gva_sec_req_t        sec_log                     [$];
  bit                  sec_outstanding = 1'b0;
  int unsigned         sec_countdown = 0;
  gva_sec_req_t        sec_pending;
  int unsigned         sec_last_response_cycle = 0;
  int unsigned         sec_max_delay = 8;
  bit                  sec_immediate = 1'b0;
  logic                keys_rsp_valid_q;
  logic         [31:0] keys_rdata_q;
  logic                seal_rsp_valid_q;
  logic         [31:0] seal_rdata_q;
  logic                copy_rsp_valid_q;
  logic         [31:0] copy_rdata_q;
  logic                immediate_rsp;
  logic         [31:0] immediate_rdata;

  function automatic bit keys_owns(logic [13:0] offset);
    return (offset >= 14'h640 && offset < 14'h6A0) || (offset >= 14'h2000 && offset < 14'h2800);
  endfunction

  function automatic bit copy_owns(logic [13:0] offset);
    return (offset >= 14'h700 && offset < 14'h740);
  endfunction

  typedef enum int unsigned {
    OWNER_KEYS,
    OWNER_SEAL,
    OWNER_COPY
  } owner_e;

  function automatic owner_e owner_of(logic [REG_ADDR_W-1:2] dw_addr);
    if (keys_owns({dw_addr, 2'b00})) return OWNER_KEYS;
    if (copy_owns({dw_addr, 2'b00})) return OWNER_COPY;
    return OWNER_SEAL;
  endfunction

  function automatic logic [31:0] sec_read(logic [REG_ADDR_W-1:2] dw_addr);
    return sec_memory.exists(int'(dw_addr)) ? sec_memory[int'(dw_addr)] :
        32'hD000_0000 | 32'(dw_addr);
  endfunction

  always_comb begin
    immediate_rsp   = sec_immediate && sec_valid[ENCLAVE];
    immediate_rdata = sec_req[ENCLAVE].write ? 32'hBAD0_0000 : sec_read(sec_req[ENCLAVE].dw_addr);
  end

  assign keys_rsp_valid = keys_rsp_valid_q || (immediate_rsp && owner_of(
      sec_req[ENCLAVE].dw_addr
  ) == OWNER_KEYS);
  assign seal_rsp_valid = seal_rsp_valid_q || (immediate_rsp && owner_of(
      sec_req[ENCLAVE].dw_addr
  ) == OWNER_SEAL);
  assign copy_rsp_valid = copy_rsp_valid_q || (immediate_rsp && owner_of(
      sec_req[ENCLAVE].dw_addr
  ) == OWNER_COPY);
  assign keys_rdata = keys_rsp_valid_q ? keys_rdata_q : immediate_rdata;
  assign seal_rdata = seal_rsp_valid_q ? seal_rdata_q : immediate_rdata;
  assign copy_rdata = copy_rsp_valid_q ? copy_rdata_q : immediate_rdata;

  always @(posedge clk) begin
    keys_rsp_valid_q <= 1'b0;
    seal_rsp_valid_q <= 1'b0;
    copy_rsp_valid_q <= 1'b0;
    keys_rdata_q <= $urandom;
    seal_rdata_q <= $urandom;
    copy_rdata_q <= $urandom;
    if (rst_n) begin
      check(!sec_valid[HOST], "side H never forwards");
      if (sec_valid[ENCLAVE]) begin
        check(!sec_outstanding, "one sealed-path request at a time");
        sec_pending = sec_req[ENCLAVE];
        sec_log.push_back(sec_req[ENCLAVE]);
        if (sec_immediate) begin
          if (sec_pending.write) begin
            sec_memory[int'(sec_pending.dw_addr)] = merge_bytes(
                sec_read(sec_pending.dw_addr), sec_pending.data, sec_pending.byte_enable);
          end
          sec_last_response_cycle = cycle;
        end else begin
          sec_outstanding = 1'b1;
          sec_countdown   = $urandom_range(sec_max_delay, 1);
        end
      end
      if (sec_countdown == 1) begin
        logic [31:0] value;
        value = sec_pending.write ? $urandom : sec_read(sec_pending.dw_addr);
        if (sec_pending.write) begin
          sec_memory[int'(sec_pending.dw_addr)] =
              merge_bytes(sec_read(sec_pending.dw_addr), sec_pending.data, sec_pending.byte_enable);
        end
        case (owner_of(
            sec_pending.dw_addr
        ))
          OWNER_KEYS: begin
            keys_rsp_valid_q <= 1'b1;
            keys_rdata_q <= value;
          end
          OWNER_COPY: begin
            copy_rsp_valid_q <= 1'b1;
            copy_rdata_q <= value;
          end
          default: begin
            seal_rsp_valid_q <= 1'b1;
            seal_rdata_q <= value;
          end
        endcase
        sec_outstanding = 1'b0;
        sec_last_response_cycle = cycle + 1;
      end
      if (sec_countdown != 0) sec_countdown--;
    end
  end

  // Completion and interrupt monitors
  gva_local_cpl_t cpl_queue[2][$];
  int unsigned cpl_cycle[2][$];
  gva_irq_t irq_queue[2][$];
  bit backpressure = 1'b0;
  bit hold_irq = 1'b0;
  bit hold_cpl = 1'b0;
  int unsigned credits_returned[2] = '{0, 0};

  always @(posedge clk) begin
    #2;
    for (int side = 0; side < 2; side++) begin
      cpl_ready[side] = !hold_cpl && (!backpressure || ($urandom_range(0, 1) == 0));
      irq_ready[side] = !hold_irq && (!backpressure || ($urandom_range(0, 1) == 0));
    end
  end

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (!rst_n) begin
        cpl_queue[side].delete();
        cpl_cycle[side].delete();
        irq_queue[side].delete();
      end
      if (cpl_valid[side] && cpl_ready[side]) begin
        cpl_queue[side].push_back(cpl[side]);
        cpl_cycle[side].push_back(cycle);
      end
      if (irq_valid[side] && irq_ready[side]) irq_queue[side].push_back(irq[side]);
      if (rst_n && cpl_credit[side]) credits_returned[side]++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_gva_svc: watchdog expired at cycle %0d", cycle);
  end

  // Result bookkeeping
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_gva_svc: FAIL %s", what);
    end
  endfunction

  function automatic gva_reg_req_t make_req(bit write, logic [13:0] offset, logic [1:0] length,
                                            logic [3:0] first_be, logic [3:0] last_be,
                                            logic [63:0] data);
    gva_reg_req_t value;
    value = '0;
    value.write = write;
    value.dw_addr = offset[13:2];
    value.length_dw = length;
    value.first_be = first_be;
    value.last_be = last_be;
    value.data = data;
    value.requester_id = 16'hBEEF;
    value.tag = 8'h5A;
    value.tc = 3'd2;
    value.attr = 3'd1;
    value.lower_addr_dw = offset[3:2];
    return value;
  endfunction

  // Offer one request and wait until it is taken
  task automatic send(int unsigned side, gva_reg_req_t value);
    @(negedge clk);
    req_valid[side] = 1'b1;
    req[side] = value;
    while (!req_ready[side]) @(negedge clk);
    @(negedge clk);
    req_valid[side] = 1'b0;
  endtask

  task automatic write_reg(int unsigned side, logic [13:0] offset, logic [31:0] data,
                           logic [3:0] be = 4'hF);
    send(side, make_req(1'b1, offset, 2'd1, be, 4'h0, {32'd0, data}));
  endtask

  task automatic wait_cpl(int unsigned side, output gva_local_cpl_t value);
    int unsigned waited = 0;
    while (cpl_queue[side].size() == 0) begin
      @(negedge clk);
      waited++;
      if (waited > 1000) $fatal(1, "tb_gva_svc: no completion on side %0d", side);
    end
    value = cpl_queue[side].pop_front();
    void'(cpl_cycle[side].pop_front());
  endtask

  task automatic read_reg(int unsigned side, logic [13:0] offset, output logic [31:0] data);
    gva_local_cpl_t value;
    send(side, make_req(1'b0, offset, 2'd1, 4'hF, 4'h0, '0));
    wait_cpl(side, value);
    data = value.data[31:0];
  endtask

  task automatic expect_reg(int unsigned side, logic [13:0] offset, logic [31:0] expected,
                            string what);
    logic [31:0] data;
    read_reg(side, offset, data);
    check(data === expected, $sformatf(
          "%s: side %0d offset 0x%03h read 0x%08h, expected 0x%08h",
          what,
          side,
          offset,
          data,
          expected
          ));
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic expect_irq(int unsigned side, logic [4:0] vector, string what);
    idle(8);
    check(irq_queue[side].size() == 1, $sformatf(
          "%s: side %0d has %0d interrupts, expected 1", what, side, irq_queue[side].size()));
    if (irq_queue[side].size() != 0) begin
      gva_irq_t value;
      value = irq_queue[side].pop_front();
      check(value.vector == vector, $sformatf(
            "%s: vector %0d, expected %0d", what, value.vector, vector));
      check(value.stamp == ((side == ENCLAVE) ? STAMP_SEEN_BY_ENCLAVE : STAMP_SEEN_BY_HOST),
            $sformatf("%s: stamp 0x%03h", what, value.stamp));
    end
    irq_queue[side].delete();
  endtask

  task automatic expect_no_irq(int unsigned side, string what);
    idle(8);
    check(irq_queue[side].size() == 0, $sformatf(
          "%s: side %0d has %0d unexpected interrupts", what, side, irq_queue[side].size()));
    irq_queue[side].delete();
  endtask

  // Tests
  task automatic test_identity();
    $display("tb_gva_svc: identity and reset values");
    expect_reg(ENCLAVE, 14'h000, 32'h4756_4E42, "ID");
    expect_reg(HOST, 14'h000, 32'h4756_4E42, "ID");
    expect_reg(ENCLAVE, 14'h004, 32'h0010_2010, "CAPS");
    expect_reg(HOST, 14'h004, 32'h0110_2010, "CAPS");
    expect_reg(ENCLAVE, 14'h018, 32'hFFFF_FFFF, "DOORBELL_MASK reset");
    expect_reg(HOST, 14'h044, 32'h0000_000F, "MESSAGE_MASK reset");
    expect_reg(HOST, 14'h058, 32'h0000_0003, "LINK_EVENT_MASK reset");
    expect_reg(ENCLAVE, 14'h060, 32'd0, "VECTOR_DOORBELL reset");
    expect_reg(ENCLAVE, 14'h064, 32'd1, "VECTOR_MESSAGE reset");
    expect_reg(ENCLAVE, 14'h068, 32'd2, "VECTOR_LINK reset");
    expect_reg(HOST, 14'h06C, 32'd3, "VECTOR_ERROR reset");
    expect_reg(HOST, 14'h074, 32'd1, "ERROR_MASK reset");
    expect_reg(ENCLAVE, 14'h600, 32'd533, "TIME_BASE reset");
    expect_reg(ENCLAVE, 14'h604, 32'd50_000, "CPL_TIMEOUT reset");
    expect_reg(HOST, 14'h600, 32'd0, "TIME_BASE hidden from side H");
    expect_reg(ENCLAVE, 14'h0F0, 32'd0, "undefined offset");
    write_reg(ENCLAVE, 14'h0F0, 32'hFFFF_FFFF);
    expect_reg(ENCLAVE, 14'h0F0, 32'd0, "undefined offset after write");
  endtask

  task automatic test_completion_fields();
    gva_local_cpl_t value;
    $display("tb_gva_svc: completion fields");
    send(ENCLAVE, make_req(1'b0, 14'h000, 2'd2, 4'hF, 4'hF, '0));
    wait_cpl(ENCLAVE, value);
    check(value.data == {32'h0010_2010, 32'h4756_4E42}, "two-DW read data");
    check(value.hdr.byte_count == 12'd8, $sformatf("two-DW byte count %0d", value.hdr.byte_count));
    check(value.hdr.lower_addr == 7'h00, "two-DW lower address");
    check(value.hdr.length_dw == 10'd2, "two-DW length");
    check(value.hdr.status == CPL_SC, "status SC");
    check(value.hdr.requester_id == 16'hBEEF && value.hdr.tag == 8'h5A, "requester and tag");
    check(value.hdr.tc == 3'd2 && value.hdr.attr == 3'd1, "TC and attributes");
    check(value.hdr.completer_id == status[ENCLAVE].bdf, "completer ID");
    check(value.stamp == STAMP_SEEN_BY_ENCLAVE, "completion stamp");
    send(HOST, make_req(1'b0, 14'h044, 2'd1, 4'h6, 4'h0, '0));
    wait_cpl(HOST, value);
    check(value.hdr.byte_count == 12'd2, $sformatf("BE 0110 byte count %0d", value.hdr.byte_count));
    check(value.hdr.lower_addr == 7'h45, $sformatf(
          "BE 0110 lower address 0x%02h", value.hdr.lower_addr));
    send(HOST, make_req(1'b0, 14'h018, 2'd2, 4'hC, 4'h1, '0));
    wait_cpl(HOST, value);
    check(value.hdr.byte_count == 12'd3, $sformatf(
          "BE 1100/0001 byte count %0d", value.hdr.byte_count));
    check(value.hdr.lower_addr == 7'h1A, "BE 1100 lower address");
    check(value.stamp == STAMP_SEEN_BY_HOST, "host completion stamp");
  endtask

  task automatic test_doorbells();
    $display("tb_gva_svc: doorbells");
    write_reg(HOST, 14'h018, 32'hFFFF_FFFE);
    write_reg(ENCLAVE, 14'h010, 32'h0000_0003);
    expect_reg(HOST, 14'h014, 32'h0000_0003, "DOORBELL_STATUS after ring");
    expect_reg(ENCLAVE, 14'h014, 32'h0, "own DOORBELL_STATUS untouched");
    expect_irq(HOST, 5'd0, "doorbell interrupt");
    write_reg(HOST, 14'h014, 32'h0000_0001);
    expect_reg(HOST, 14'h014, 32'h0000_0002, "DOORBELL_STATUS after clear");
    write_reg(HOST, 14'h060, 32'd7);
    write_reg(HOST, 14'h018, 32'hFFFF_FFFC);
    expect_irq(HOST, 5'd7, "doorbell unmask while set");
    write_reg(HOST, 14'h014, 32'h0000_0002);
    // Ring and clear one bit in the same cycle
    fork
      write_reg(ENCLAVE, 14'h010, 32'h0000_0001);
      write_reg(HOST, 14'h014, 32'h0000_0001);
    join
    expect_reg(HOST, 14'h014, 32'h0000_0001, "ring wins over clear");
    expect_irq(HOST, 5'd7, "doorbell interrupt on collision");
    write_reg(HOST, 14'h014, 32'hFFFF_FFFF);
    // Rings while a request waits are merged into one more request
    hold_irq = 1'b1;
    repeat (3) write_reg(ENCLAVE, 14'h010, 32'h0000_0001);
    idle(8);
    hold_irq = 1'b0;
    idle(8);
    check(irq_queue[HOST].size() == 2, $sformatf(
          "merged doorbell interrupts: %0d, expected 2", irq_queue[HOST].size()));
    irq_queue[HOST].delete();
    write_reg(HOST, 14'h014, 32'hFFFF_FFFF);
    write_reg(ENCLAVE, 14'h010, 32'h8000_0000);
    expect_no_irq(HOST, "masked doorbell");
    expect_reg(HOST, 14'h014, 32'h8000_0000, "masked doorbell still sets status");
    write_reg(HOST, 14'h014, 32'hFFFF_FFFF);
  endtask

  task automatic test_messages();
    $display("tb_gva_svc: messages");
    write_reg(ENCLAVE, 14'h044, 32'h0000_000B);
    write_reg(HOST, 14'h028, 32'h1234_5678);
    expect_reg(ENCLAVE, 14'h038, 32'h1234_5678, "MESSAGE_IN[2]");
    expect_reg(ENCLAVE, 14'h040, 32'h0000_0004, "MESSAGE_STATUS");
    expect_irq(ENCLAVE, 5'd1, "message interrupt");
    write_reg(HOST, 14'h028, 32'hAB00_0000, 4'h8);
    expect_reg(ENCLAVE, 14'h038, 32'hAB34_5678, "MESSAGE_IN byte write");
    expect_irq(ENCLAVE, 5'd1, "second message interrupt");
    fork
      write_reg(HOST, 14'h028, 32'h0000_0001);
      write_reg(ENCLAVE, 14'h040, 32'h0000_0004);
    join
    expect_reg(ENCLAVE, 14'h040, 32'h0000_0004, "arrival wins over clear");
    write_reg(ENCLAVE, 14'h040, 32'h0000_000F);
    expect_reg(ENCLAVE, 14'h040, 32'h0000_0000, "MESSAGE_STATUS cleared");
    idle(8);
    irq_queue[ENCLAVE].delete();
  endtask

  task automatic test_scratchpads();
    $display("tb_gva_svc: scratchpads");
    write_reg(ENCLAVE, 14'h10C, 32'hCAFE_F00D);
    expect_reg(HOST, 14'h10C, 32'hCAFE_F00D, "scratchpad seen by side H");
    write_reg(HOST, 14'h13C, 32'h0BAD_BEEF);
    expect_reg(ENCLAVE, 14'h13C, 32'h0BAD_BEEF, "scratchpad seen by side E");
    fork
      write_reg(ENCLAVE, 14'h114, 32'h1111_1111);
      write_reg(HOST, 14'h114, 32'h2222_2222);
    join
    expect_reg(HOST, 14'h114, 32'h1111_1111, "side E wins a collision");
    fork
      write_reg(ENCLAVE, 14'h118, 32'h0000_00AA, 4'h1);
      write_reg(HOST, 14'h118, 32'hBBBB_BBBB);
    join
    expect_reg(ENCLAVE, 14'h118, 32'hBBBB_BBAA, "collision merges bytes");
  endtask

  task automatic pulse_event(int unsigned side, int unsigned source, int unsigned event_index,
                             int unsigned count);
    repeat (count) begin
      @(negedge clk);
      events[side][source][event_index] = 1'b1;
      @(negedge clk);
      events[side][source][event_index] = 1'b0;
    end
  endtask

  task automatic test_counters();
    $display("tb_gva_svc: counters");
    pulse_event(ENCLAVE, 0, 3, 5);
    expect_reg(ENCLAVE, 14'h20C, 32'd5, "counter 3 counts");
    @(negedge clk);
    for (int source = 0; source < NUM_EVENT_SOURCES; source++) events[HOST][source][6] = 1'b1;
    @(negedge clk);
    for (int source = 0; source < NUM_EVENT_SOURCES; source++) events[HOST][source][6] = 1'b0;
    expect_reg(HOST, 14'h218, 32'd5, "same-cycle events of five sources");
    expect_reg(ENCLAVE, 14'h318, 32'd5, "side E reads side H's counter");
    expect_reg(HOST, 14'h318, 32'd0, "side H has no peer counter view");
    write_reg(ENCLAVE, 14'h20C, 32'd0);
    expect_reg(ENCLAVE, 14'h20C, 32'd0, "counter cleared");
    // Clear and count in one cycle
    fork
      write_reg(ENCLAVE, 14'h20C, 32'd0);
      begin
        @(negedge clk);
        while (!(dut_enclave.access_write_valid && dut_enclave.access_s1.offset == 14'h20C)) begin
          events[ENCLAVE][2][3] = 1'b1;
          @(negedge clk);
        end
        events[ENCLAVE][2][3] = 1'b1;
        @(negedge clk);
        events[ENCLAVE][2][3] = 1'b0;
      end
    join
    expect_reg(ENCLAVE, 14'h20C, 32'd1, "clear with event reads 1");
  endtask

  task automatic test_counter_saturation();
    $display("tb_gva_svc: counter saturation");
    // Start one counter near its limit. Nothing writes a counter without
    // events, so the stored word can be set directly.
    @(negedge clk);
    dut_host.u_counters.u_store.gen_macro.gen_row[0].gen_column[0].gen_32x46.u_macro.memory[9] = 46'(32'hFFFF_FFFE);
    events[HOST][0][9] = 1'b1;
    events[HOST][3][9] = 1'b1;
    events[HOST][4][9] = 1'b1;
    @(negedge clk);
    events[HOST][0][9] = 1'b0;
    events[HOST][3][9] = 1'b0;
    events[HOST][4][9] = 1'b0;
    expect_reg(HOST, 14'h224, 32'hFFFF_FFFF, "counter saturates");
    pulse_event(HOST, 1, 9, 1);
    expect_reg(HOST, 14'h224, 32'hFFFF_FFFF, "counter stays saturated");
  endtask

  // Independent count of the events of each side, saturating like the counters
  localparam longint unsigned COUNT_LIMIT = 64'hFFFF_FFFF;

  longint unsigned model_count[2][NUM_ENCLAVE_COUNTERS];

  // The copy engine's counters follow the event counters, on side E only
  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      for (int index = 0; index < NUM_ENCLAVE_COUNTERS; index++) begin
        if (!rst_n) begin
          model_count[side][index] = 0;
        end else if (index < NUM_EVENTS) begin
          for (int source = 0; source < NUM_EVENT_SOURCES; source++) begin
            model_count[side][index] += 64'(events[side][source][index]);
          end
        end else if (side == ENCLAVE) begin
          model_count[side][index] += 64'(copy_events[side][index-NUM_EVENTS]);
        end
        if (model_count[side][index] > COUNT_LIMIT) model_count[side][index] = COUNT_LIMIT;
      end
    end
  end

  // Counter of a register offset: event counters, side H's view, copy engine counters
  function automatic int unsigned counter_slot(logic [13:0] offset);
    if (offset >= 14'h720 && offset <= 14'h728) return NUM_EVENTS + offset[3:2];
    return offset[5:2];
  endfunction

  // Clear every counter while no event arrives, then start the count from zero
  task automatic clear_counters();
    logic [31:0] data;
    for (int side = 0; side < 2; side++) begin
      for (int index = 0; index < NUM_EVENTS; index++)
      write_reg(side, 14'h200 + 14'(4 * index), '0);
      read_reg(side, 14'h000, data);
    end
    for (int index = 0; index < NUM_COPY_COUNTERS; index++)
      write_reg(ENCLAVE, 14'h720 + 14'(4 * index), '0);
    read_reg(ENCLAVE, 14'h000, data);
    for (int side = 0; side < 2; side++) begin
      for (int index = 0; index < NUM_ENCLAVE_COUNTERS; index++) model_count[side][index] = 0;
    end
  endtask

  // Compare every counter of both sides, and side E's view of side H, with the count
  task automatic expect_counts(string what);
    logic [31:0] data;
    for (int side = 0; side < 2; side++) begin
      for (int index = 0; index < NUM_EVENTS; index++) begin
        read_reg(side, 14'h200 + 14'(4 * index), data);
        check(data == 32'(model_count[side][index]), $sformatf(
              "%s: side %0d counter %0d read %0d, counted %0d",
              what,
              side,
              index,
              data,
              model_count[side][index]
              ));
      end
    end
    for (int index = 0; index < NUM_COPY_COUNTERS; index++) begin
      read_reg(ENCLAVE, 14'h720 + 14'(4 * index), data);
      check(data == 32'(model_count[ENCLAVE][NUM_EVENTS+index]), $sformatf(
            "%s: copy counter %0d read %0d, counted %0d",
            what,
            index,
            data,
            model_count[ENCLAVE][NUM_EVENTS+index]
            ));
      read_reg(HOST, 14'h720 + 14'(4 * index), data);
      check(data == 32'd0, $sformatf("%s: side H copy counter %0d read %0d", what, index, data));
    end
    for (int index = 0; index < NUM_EVENTS; index++) begin
      read_reg(ENCLAVE, 14'h300 + 14'(4 * index), data);
      check(data == 32'(model_count[HOST][index]), $sformatf(
            "%s: side E reads side H counter %0d as %0d, counted %0d",
            what,
            index,
            data,
            model_count[HOST][index]
            ));
    end
  endtask

  // Drive random events on every counter of both sides, percent of 100 per pulse
  bit events_running = 1'b0;

  task automatic drive_events(int unsigned cycles, int unsigned percent);
    events_running = 1'b1;
    repeat (cycles) begin
      @(negedge clk);
      for (int side = 0; side < 2; side++) begin
        for (int source = 0; source < NUM_EVENT_SOURCES; source++) begin
          for (int index = 0; index < NUM_EVENTS; index++) begin
            events[side][source][index] = ($urandom_range(99, 0) < percent);
          end
        end
        for (int index = 0; index < NUM_COPY_COUNTERS; index++) begin
          copy_events[side][index] = ($urandom_range(99, 0) < percent);
        end
      end
    end
    @(negedge clk);
    for (int side = 0; side < 2; side++) begin
      for (int source = 0; source < NUM_EVENT_SOURCES; source++) events[side][source] = '0;
      copy_events[side] = '0;
    end
    events_running = 1'b0;
  endtask

  // Read one counter while its events arrive. The gap before each read runs
  // from 0 to 17 cycles after the previous completion, so that the reads are
  // taken in every step of the update pipeline. Each value must lie between
  // the count before the read was taken and the count when it completed, and
  // must never be below an earlier read.
  task automatic stream_counter_reads(int unsigned side, logic [13:0] offset, int unsigned reads,
                                      string what);
    int unsigned     counted_side;
    int unsigned     index;
    longint unsigned low;
    longint unsigned high;
    longint unsigned previous;
    gva_local_cpl_t  value;
    counted_side = (offset[13:8] == 6'h03) ? HOST : side;
    index = counter_slot(offset);
    previous = 0;
    for (int number = 0; number < reads; number++) begin
      idle(number % 18);
      req_valid[side] = 1'b1;
      req[side] = make_req(1'b0, offset, 2'd1, 4'hF, 4'h0, '0);
      while (!req_ready[side]) @(negedge clk);
      low = model_count[counted_side][index];
      @(negedge clk);
      req_valid[side] = 1'b0;
      wait_cpl(side, value);
      high = model_count[counted_side][index];
      check(value.data[31:0] >= low && value.data[31:0] <= high, $sformatf(
            "%s: read %0d of offset 0x%03h is %0d, outside %0d to %0d",
            what,
            number,
            offset,
            value.data[31:0],
            low,
            high
            ));
      check(value.data[31:0] >= previous, $sformatf(
            "%s: read %0d of offset 0x%03h is %0d, below the earlier %0d",
            what,
            number,
            offset,
            value.data[31:0],
            previous
            ));
      previous = value.data[31:0];
    end
  endtask

  task automatic test_counter_consecutive();
    logic [31:0] data;
    $display("tb_gva_svc: one counter in consecutive cycles");
    clear_counters();
    // Every number of sources from 0 to 5, one cycle after the other
    for (int cycle_index = 0; cycle_index < 48; cycle_index++) begin
      @(negedge clk);
      for (int source = 0; source < NUM_EVENT_SOURCES; source++) begin
        events[ENCLAVE][source][5] = (source < cycle_index % 6);
        events[HOST][source][12]   = 1'b1;
      end
    end
    @(negedge clk);
    for (int source = 0; source < NUM_EVENT_SOURCES; source++) begin
      events[ENCLAVE][source] = '0;
      events[HOST][source] = '0;
    end
    check(model_count[ENCLAVE][5] == 120 && model_count[HOST][12] == 240, $sformatf(
          "consecutive events counted %0d and %0d, expected 120 and 240",
          model_count[ENCLAVE][5],
          model_count[HOST][12]
          ));
    expect_counts("consecutive events");
    // Single pulses in consecutive cycles from one source
    for (int cycle_index = 0; cycle_index < 37; cycle_index++) begin
      @(negedge clk);
      events[ENCLAVE][cycle_index%NUM_EVENT_SOURCES][5] = 1'b1;
      @(negedge clk);
      events[ENCLAVE][cycle_index%NUM_EVENT_SOURCES][5] = 1'b0;
    end
    read_reg(ENCLAVE, 14'h214, data);
    check(data == 32'(model_count[ENCLAVE][5]), $sformatf(
          "single pulses: counter 5 read %0d, counted %0d", data, model_count[ENCLAVE][5]));
  endtask

  task automatic test_counter_flood();
    $display("tb_gva_svc: events on every counter in every cycle");
    clear_counters();
    // Every source on every counter in every cycle, the most that pending counts hold
    fork
      drive_events(3000, 100);
      stream_counter_reads(ENCLAVE, 14'h20C, 120, "flood, own counter");
      stream_counter_reads(HOST, 14'h23C, 120, "flood, side H counter");
    join
    expect_counts("after the flood");
    $display("tb_gva_svc: copy engine events in every cycle with reads of its counters");
    fork
      drive_events(3000, 100);
      stream_counter_reads(ENCLAVE, 14'h720, 120, "flood, records spilled");
      stream_counter_reads(HOST, 14'h200, 120, "flood, side H counter beside copy events");
    join
    fork
      drive_events(2000, 100);
      stream_counter_reads(ENCLAVE, 14'h728, 100, "flood, descriptors failed");
    join
    expect_counts("after the copy engine flood");
    $display("tb_gva_svc: random events with reads of every kind of counter");
    fork
      drive_events(2000, 40);
      stream_counter_reads(ENCLAVE, 14'h31C, 80, "random, side E reads side H");
      stream_counter_reads(HOST, 14'h200, 80, "random, side H counter");
    join
    expect_counts("after random events");
    for (int index = 0; index < NUM_ENCLAVE_COUNTERS; index++) begin
      check(model_count[ENCLAVE][index] >= ((index < NUM_EVENTS) ? 15_000 : 7_000), $sformatf(
            "flood reached counter %0d only %0d times", index, model_count[ENCLAVE][index]));
    end
  endtask

  // Byte writes of both sides to one word, in the same or adjacent cycles, must
  // keep every written byte, whichever of them the store takes first
  task automatic test_scratchpad_races();
    logic [31:0] data;
    int unsigned same_cycle;
    $display("tb_gva_svc: scratchpad writes of both sides in one cycle and in adjacent cycles");
    same_cycle = 0;
    for (int skew = -3; skew <= 3; skew++) begin
      for (int lane = 0; lane < 4; lane++) begin
        logic [13:0] offset;
        logic [ 3:0] enclave_be;
        logic [ 3:0] host_be;
        offset = 14'h100 + 14'(4 * ((skew + 3 + lane) % NUM_SCRATCHPADS));
        enclave_be = 4'(1 << lane);
        host_be = 4'(1 << ((lane + 1) % 4));
        write_reg(ENCLAVE, offset, 32'h0);
        fork
          begin
            if (skew > 0) idle(skew);
            write_reg(ENCLAVE, offset, 32'hA5A5_A5A5, enclave_be);
          end
          begin
            if (skew < 0) idle(-skew);
            write_reg(HOST, offset, 32'h3C3C_3C3C, host_be);
          end
          begin
            repeat (8) begin
              @(posedge clk);
              if (dut_enclave.own_word_valid && dut_host.svc_peer_word_valid) same_cycle++;
            end
          end
        join
        read_reg(HOST, offset, data);
        check(data == ((32'hA5A5_A5A5 & byte_mask(enclave_be)) | (32'h3C3C_3C3C & byte_mask(host_be
              ))), $sformatf("skew %0d lane %0d: word 0x%08h lost a byte", skew, lane, data));
      end
    end
    check(same_cycle >= 4, $sformatf(
          "both sides offered a scratchpad write in one cycle only %0d times", same_cycle));
    // Same word and bytes in one cycle: side E wins
    fork
      write_reg(ENCLAVE, 14'h124, 32'h1234_5678, 4'h3);
      write_reg(HOST, 14'h124, 32'h9ABC_DEF0, 4'hE);
    join
    expect_reg(ENCLAVE, 14'h124, 32'h9ABC_5678, "side E wins shared bytes");
    // Different words in one cycle both land
    fork
      write_reg(ENCLAVE, 14'h128, 32'h1111_0000);
      write_reg(HOST, 14'h12C, 32'h2222_0000);
    join
    expect_reg(HOST, 14'h128, 32'h1111_0000, "side E word of a same-cycle pair");
    expect_reg(ENCLAVE, 14'h12C, 32'h2222_0000, "side H word of a same-cycle pair");
  endtask

  // Reset while every counter updates and reads are in flight, then check the
  // sweep and an access offered in the first cycle after reset
  task automatic test_reset_mid_update();
    int unsigned           waited;
    logic           [31:0] data;
    gva_local_cpl_t        value;
    $display("tb_gva_svc: reset in the middle of updates");
    write_reg(ENCLAVE, 14'h104, 32'hDEAD_BEEF);
    write_reg(HOST, 14'h13C, 32'hFEED_F00D);
    write_reg(ENCLAVE, 14'h02C, 32'h0BAD_CAFE);
    write_reg(HOST, 14'h024, 32'h7777_7777);
    fork
      drive_events(400, 100);
      begin
        idle(150);
        // Reads of counters in flight on both sides
        fork
          send(ENCLAVE, make_req(1'b0, 14'h218, 2'd2, 4'hF, 4'hF, '0));
          send(HOST, make_req(1'b0, 14'h200, 2'd1, 4'hF, 4'h0, '0));
        join
        @(posedge clk);
        #3;
        rst_n = 1'b0;
        repeat (3) begin
          @(posedge clk);
          check(!req_ready[ENCLAVE] && !req_ready[HOST] && !cpl_valid[ENCLAVE] && !cpl_valid[HOST],
                "no request taken and no completion in reset");
        end
        // Offer an access from the first cycle after reset on both sides
        @(negedge clk);
        rst_n = 1'b1;
        req_valid[ENCLAVE] = 1'b1;
        req[ENCLAVE] = make_req(1'b0, 14'h104, 2'd1, 4'hF, 4'h0, '0);
        req_valid[HOST] = 1'b1;
        req[HOST] = make_req(1'b1, 14'h108, 2'd1, 4'hF, 4'h0, 64'h5555_AAAA);
        waited = 0;
        while (!req_ready[ENCLAVE]) begin
          check(!req_ready[HOST], "side H takes no request during the sweep");
          @(negedge clk);
          waited++;
        end
        check(req_ready[HOST], "both sides ready when the sweep ends");
        check(waited == NUM_STORED_WORDS, $sformatf(
              "first access taken after %0d cycles, expected %0d", waited, NUM_STORED_WORDS));
        @(negedge clk);
        req_valid[ENCLAVE] = 1'b0;
        req_valid[HOST] = 1'b0;
        wait_cpl(ENCLAVE, value);
        check(value.data[31:0] == 32'h0, $sformatf(
              "scratchpad read in the first cycle after the sweep: 0x%08h", value.data[31:0]));
        check(cpl_queue[ENCLAVE].size() == 0 && cpl_queue[HOST].size() == 0,
              "no completion of a read taken before reset");
      end
    join
    expect_reg(ENCLAVE, 14'h108, 32'h5555_AAAA, "side H write in the first cycle after the sweep");
    expect_reg(HOST, 14'h13C, 32'h0, "scratchpad swept");
    expect_reg(ENCLAVE, 14'h13C, 32'h0, "scratchpad swept, side E");
    expect_reg(ENCLAVE, 14'h034, 32'h0, "MESSAGE_IN swept");
    expect_reg(HOST, 14'h03C, 32'h0, "MESSAGE_IN swept, side H");
    expect_reg(HOST, 14'h040, 32'h0, "MESSAGE_STATUS reset");
    expect_reg(ENCLAVE, 14'h070, 32'h0, "FIRST_ERROR reset");
    expect_reg(ENCLAVE, 14'h080, 32'h0, "FIRST_ERROR_HEADER after reset");
    expect_counts("after reset in the middle of updates");
    // Every stored word reads zero after the sweep
    for (int index = 0; index < NUM_SCRATCHPADS; index++) begin
      read_reg(index % 2, 14'h100 + 14'(4 * index), data);
      check(data == ((index == 2) ? 32'h5555_AAAA : 32'h0), $sformatf(
            "scratchpad %0d after the sweep: 0x%08h", index, data));
    end
  endtask

  function automatic gva_error_log_t make_error(logic [3:0] cause, logic [31:0] tag);
    gva_error_log_t value;
    value.valid  = 1'b1;
    value.cause  = cause;
    value.header = {tag, tag ^ 32'h1111_1111, tag ^ 32'h2222_2222, tag ^ 32'h3333_3333};
    return value;
  endfunction

  task automatic test_first_error();
    $display("tb_gva_svc: first-error log");
    write_reg(HOST, 14'h074, 32'd0);
    @(negedge clk);
    rxp_error[HOST] = make_error(4'd1, 32'hA000_0000);
    npt_error[HOST] = make_error(4'd7, 32'hB000_0000);
    @(negedge clk);
    rxp_error[HOST] = '0;
    npt_error[HOST] = make_error(4'd7, 32'hC000_0000);
    @(negedge clk);
    npt_error[HOST] = '0;
    expect_reg(HOST, 14'h070, 32'h8000_0001, "RX decode error wins");
    expect_reg(HOST, 14'h080, 32'hA000_0000 ^ 32'h3333_3333, "header DW0");
    expect_reg(HOST, 14'h08C, 32'hA000_0000, "header DW3");
    expect_irq(HOST, 5'd3, "error interrupt");
    // Clear and log in one cycle
    fork
      write_reg(HOST, 14'h070, 32'h8000_0000);
      begin
        @(negedge clk);
        while (!(dut_host.access_write_valid && dut_host.access_s1.offset == 14'h070)) begin
          @(negedge clk);
        end
        npt_error[HOST] = make_error(4'd7, 32'hD000_0000);
        @(negedge clk);
        npt_error[HOST] = '0;
      end
    join
    expect_reg(HOST, 14'h070, 32'h8000_0007, "new error logged at clear");
    expect_reg(HOST, 14'h08C, 32'hD000_0000, "new header logged at clear");
    expect_irq(HOST, 5'd3, "error interrupt after clear");
    write_reg(HOST, 14'h070, 32'h8000_0000);
    expect_reg(HOST, 14'h070, 32'h0000_0000, "log cleared");
  endtask

  task automatic test_link_events();
    $display("tb_gva_svc: link events");
    write_reg(ENCLAVE, 14'h054, 32'h3);
    write_reg(ENCLAVE, 14'h058, 32'h0);
    expect_reg(ENCLAVE, 14'h050, 32'h1, "LINK_STATUS up");
    @(negedge clk);
    status[HOST].link_up = 1'b0;
    expect_irq(ENCLAVE, 5'd2, "link down interrupt");
    expect_reg(ENCLAVE, 14'h050, 32'h0, "LINK_STATUS down");
    expect_reg(ENCLAVE, 14'h054, 32'h1, "LINK_EVENT went down");
    @(negedge clk);
    status[HOST].link_up = 1'b1;
    expect_irq(ENCLAVE, 5'd2, "link up interrupt");
    expect_reg(ENCLAVE, 14'h054, 32'h3, "LINK_EVENT came up");
    write_reg(ENCLAVE, 14'h054, 32'h3);
    expect_reg(ENCLAVE, 14'h054, 32'h0, "LINK_EVENT cleared");
  endtask

  task automatic test_controls();
    logic [31:0] data;
    $display("tb_gva_svc: enclave-only controls");
    write_reg(ENCLAVE, 14'h400, 32'h0000_1401);
    write_reg(ENCLAVE, 14'h408, 32'h8000_0000);
    write_reg(ENCLAVE, 14'h40C, 32'h0000_0012);
    @(negedge clk);
    check(
        enclave_cfg.direct0.enable && enclave_cfg.direct0.size_log2 == 6'd20 &&
              enclave_cfg.direct0.base == 64'h12_8000_0000,
        "direct window 0 of side E");
    write_reg(ENCLAVE, 14'h520, 32'h0000_1501);
    write_reg(ENCLAVE, 14'h524, 32'h1);
    write_reg(ENCLAVE, 14'h518, 32'h4000_0000);
    @(negedge clk);
    check(
        host_cfg.lut_enable && host_cfg.lut_size_log2 == 6'd21 && host_cfg.requester_check &&
              host_cfg.direct1.base == 64'h4000_0000,
        "side H settings");
    expect_reg(HOST, 14'h520, 32'h0000_1501, "side H sees its LUT_CTRL");
    expect_reg(HOST, 14'h518, 32'h4000_0000, "side H sees its DIRECT1_BASE_LO");
    expect_reg(HOST, 14'h400, 32'h0, "side H does not see side E's block");
    write_reg(HOST, 14'h520, 32'h0);
    expect_reg(HOST, 14'h520, 32'h0000_1501, "side H cannot write its block");
    write_reg(ENCLAVE, 14'h428, 32'hFFFF_F000);
    write_reg(ENCLAVE, 14'h430, 32'h0000_0C00);
    expect_reg(ENCLAVE, 14'h428, 32'hFFFF_F000, "METADATA_BASE_LO");
    expect_reg(ENCLAVE, 14'h430, 32'h0000_0C00, "METADATA_CTRL");
    write_reg(ENCLAVE, 14'h528, 32'hFFFF_F000);
    expect_reg(ENCLAVE, 14'h528, 32'h0, "no metadata base in side H's block");
    write_reg(ENCLAVE, 14'h604, 32'd10);
    expect_reg(ENCLAVE, 14'h604, 32'd50, "CPL_TIMEOUT clamps up");
    write_reg(ENCLAVE, 14'h604, 32'd60_000);
    expect_reg(ENCLAVE, 14'h604, 32'd50_000, "CPL_TIMEOUT clamps down");
    write_reg(ENCLAVE, 14'h604, 32'd1000);
    idle(4);
    check(timeout_us == 16'd1000, "timeout output");
    // Measure the tick period
    write_reg(ENCLAVE, 14'h600, 32'd10);
    begin
      int unsigned first_tick;
      int unsigned second_tick;
      @(posedge tick_us);
      first_tick = cycle;
      @(posedge tick_us);
      second_tick = cycle;
      check(second_tick - first_tick == 10, $sformatf("tick period %0d", second_tick - first_tick));
    end
    write_reg(ENCLAVE, 14'h600, 32'd533);
    read_reg(ENCLAVE, 14'h600, data);
    check(data == 32'd533, "TIME_BASE written back");
  endtask

  task automatic test_tables();
    gva_local_cpl_t value;
    $display("tb_gva_svc: table ports");
    write_reg(ENCLAVE, 14'h1050, 32'h0000_010D);
    idle(10);
    check(table_memory[0][TABLE_SEGMENT_CTL][5] == 32'h0000_010D, "segment control written");
    expect_reg(ENCLAVE, 14'h1050, 32'h0000_010D, "SEGMENT_CTRL[5] of side E");
    write_reg(ENCLAVE, 14'h1454, 32'hABCD_E000);
    write_reg(ENCLAVE, 14'h1458, 32'h0000_0042);
    idle(10);
    check(table_memory[1][TABLE_SEGMENT_BASE_LO][5] == 32'hABCD_E000, "side H base LO written");
    check(table_memory[1][TABLE_SEGMENT_BASE_HI][5] == 32'h0000_0042, "side H base HI written");
    send(ENCLAVE, make_req(1'b0, 14'h1454, 2'd2, 4'hF, 4'hF, '0));
    wait_cpl(ENCLAVE, value);
    check(value.data == {32'h0000_0042, 32'hABCD_E000}, "two-DW table read");
    send(HOST, make_req(1'b0, 14'h1454, 2'd2, 4'hF, 4'hF, '0));
    wait_cpl(HOST, value);
    check(value.data == {32'h0000_0042, 32'hABCD_E000}, "side H reads its table");
    expect_reg(HOST, 14'h1054, 32'h0, "side H does not see side E's table");
    write_reg(HOST, 14'h1454, 32'h0);
    idle(10);
    check(table_memory[1][TABLE_SEGMENT_BASE_LO][5] == 32'hABCD_E000, "side H write ignored");
    write_reg(ENCLAVE, 14'h1884, 32'h0007_1234);
    write_reg(ENCLAVE, 14'h1884, 32'h0000_5600, 4'h2);
    expect_reg(ENCLAVE, 14'h1884, 32'h0007_5634, "requester byte write");
    expect_reg(HOST, 14'h1884, 32'h0007_5634, "side H reads its requester table");
    expect_reg(ENCLAVE, 14'h105C, 32'h0, "unused word of a segment");
    write_reg(ENCLAVE, 14'h1800, 32'h0003_0001);
    idle(10);
    check(table_memory[0][TABLE_REQUESTER][0] == 32'h0003_0001, "side E requester written");
  endtask

  task automatic test_backpressure();
    logic [31:0] data;
    $display("tb_gva_svc: backpressure");
    backpressure = 1'b1;
    for (int index = 0; index < 16; index++) begin
      write_reg(index % 2, 14'h100 + 14'(4 * index), 32'h5000_0000 + index);
    end
    for (int index = 0; index < 16; index++) begin
      read_reg((index + 1) % 2, 14'h100 + 14'(4 * index), data);
      check(data == 32'h5000_0000 + index, $sformatf("scratchpad %0d under backpressure", index));
    end
    backpressure = 1'b0;
  endtask

  // Fill both completion queues while TX holds them, as it does while the posted writes of the
  // other side wait, and check that writes behind them still execute
  task automatic test_held_completions();
    gva_local_cpl_t value;
    int unsigned credits_before[2];
    int unsigned length;
    logic [31:0] data;
    $display("tb_gva_svc: both completion queues full while TX holds them");
    for (int index = 0; index < 16; index++) begin
      write_reg(ENCLAVE, 14'h100 + 14'(4 * index), 32'h6000_0000 + index);
    end
    credits_before = credits_returned;
    hold_cpl = 1'b1;
    fork
      for (int index = 0; index < 16; index++) begin
        length = ((index % 2) == 0) ? 2 : 1;
        send(ENCLAVE, make_req(
             1'b0, 14'h100 + 14'(4 * index), 2'(length), 4'hF, (length == 2) ? 4'hF : 4'h0, '0));
      end
      for (int index = 0; index < 16; index++) begin
        send(HOST, make_req(1'b0, 14'h13C - 14'(4 * index), 2'd1, 4'hF, 4'h0, '0));
      end
    join
    write_reg(ENCLAVE, 14'h13C, 32'h6000_00FF);
    write_reg(HOST, 14'h138, 32'h6000_00EE);
    idle(8);
    check(!dut_enclave.cpl_free && !dut_host.cpl_free, "both completion queues full");
    check(cpl_queue[ENCLAVE].size() == 0 && cpl_queue[HOST].size() == 0,
          "no completion leaves while TX holds them");
    check(credits_returned == credits_before, "held completions keep their NPH");
    hold_cpl = 1'b0;
    idle(20);
    check(
        cpl_cycle[ENCLAVE].size() == 16 && cpl_cycle[ENCLAVE][15] - cpl_cycle[ENCLAVE][0] == 15 &&
              cpl_cycle[HOST].size() == 16 && cpl_cycle[HOST][15] - cpl_cycle[HOST][0] == 15,
        "held completions leave back to back");
    for (int index = 0; index < 16; index++) begin
      length = ((index % 2) == 0) ? 2 : 1;
      wait_cpl(ENCLAVE, value);
      check(
          value.hdr.length_dw == 10'(length) && value.hdr.byte_count == 12'(4 * length) &&
                value.data[31:0] == 32'h6000_0000 + index &&
                value.data[63:32] == ((length == 2) ? 32'h6000_0001 + index : 32'd0),
          $sformatf("held side E completion %0d", index));
      check(value.stamp == STAMP_SEEN_BY_ENCLAVE && value.hdr.completer_id == status[ENCLAVE].bdf,
            $sformatf("held side E completion %0d stamp and completer", index));
      wait_cpl(HOST, value);
      check(value.hdr.length_dw == 10'd1 && value.data == {32'd0, 32'h6000_000F - index}, $sformatf(
            "held side H completion %0d", index));
      check(value.stamp == STAMP_SEEN_BY_HOST && value.hdr.completer_id == status[HOST].bdf,
            $sformatf("held side H completion %0d stamp and completer", index));
    end
    idle(4);
    check(
        credits_returned[ENCLAVE] == credits_before[ENCLAVE] + 16 &&
              credits_returned[HOST] == credits_before[HOST] + 16,
        "one NPH returned per completion as it leaves");
    read_reg(HOST, 14'h13C, data);
    check(data == 32'h6000_00FF, "side E write behind the held reads took effect");
    read_reg(ENCLAVE, 14'h138, data);
    check(data == 32'h6000_00EE, "side H write behind the held reads took effect");
  endtask

  function automatic gva_sec_req_t sec_expect(bit write, logic [13:0] offset, logic [3:0] be,
                                              logic [31:0] data);
    gva_sec_req_t value;
    value.write = write;
    value.dw_addr = offset[13:2];
    value.byte_enable = be;
    value.data = write ? data : 32'd0;
    return value;
  endfunction

  // Compare the forwarded requests with the expected list, data of reads ignored
  task automatic expect_forwarded(gva_sec_req_t expected[$], string what);
    check(sec_log.size() == expected.size(), $sformatf(
          "%s: %0d requests forwarded, expected %0d", what, sec_log.size(), expected.size()));
    for (int index = 0; index < expected.size() && index < sec_log.size(); index++) begin
      gva_sec_req_t seen;
      seen = sec_log[index];
      if (!seen.write) seen.data = '0;
      check(seen == expected[index], $sformatf(
            "%s: request %0d is %0d/0x%04h/%h/0x%08h, expected %0d/0x%04h/%h/0x%08h",
            what,
            index,
            seen.write,
            {
              seen.dw_addr, 2'b00
            },
            seen.byte_enable,
            seen.data,
            expected[index].write,
            {
              expected[index].dw_addr, 2'b00
            },
            expected[index].byte_enable,
            expected[index].data
            ));
    end
    sec_log.delete();
  endtask

  task automatic test_sec_forwarding();
    gva_local_cpl_t value;
    gva_sec_req_t   expected[$];
    $display("tb_gva_svc: sealed-path forwarding");
    sec_log.delete();
    // Both owners, single DW
    write_reg(ENCLAVE, 14'h644, 32'h1111_2222);
    write_reg(ENCLAVE, 14'h6A0, 32'h0000_03E8);
    write_reg(ENCLAVE, 14'h2004, 32'hA5A5_0001);
    write_reg(ENCLAVE, 14'h2FFC, 32'h5A5A_0002, 4'h3);
    expect_reg(ENCLAVE, 14'h644, 32'h1111_2222, "keys global register");
    expect_reg(ENCLAVE, 14'h6A0, 32'h0000_03E8, "seal global register");
    expect_reg(ENCLAVE, 14'h2004, 32'hA5A5_0001, "keys context register");
    expect_reg(ENCLAVE, 14'h2FFC, merge_bytes(32'hD000_0BFF, 32'h5A5A_0002, 4'h3),
               "seal context byte write");
    expected = '{
        sec_expect(1, 14'h644, 4'hF, 32'h1111_2222),
        sec_expect(1, 14'h6A0, 4'hF, 32'h0000_03E8),
        sec_expect(1, 14'h2004, 4'hF, 32'hA5A5_0001),
        sec_expect(1, 14'h2FFC, 4'h3, 32'h5A5A_0002),
        sec_expect(0, 14'h644, 4'hF, 0),
        sec_expect(0, 14'h6A0, 4'hF, 0),
        sec_expect(0, 14'h2004, 4'hF, 0),
        sec_expect(0, 14'h2FFC, 4'hF, 0)
    };
    expect_forwarded(expected, "single DW");
    // Edges of the ranges are not forwarded
    expect_reg(ENCLAVE, 14'h63C, 32'd0, "below the sealed controls");
    expect_reg(ENCLAVE, 14'h740, 32'd0, "above the copy engine range");
    expect_reg(ENCLAVE, 14'h1FFC, 32'd0, "below the context blocks");
    expect_reg(ENCLAVE, 14'h3000, 32'd0, "above the context blocks");
    write_reg(ENCLAVE, 14'h6A4, 32'hFFFF_FFFF, 4'h0);
    expected.delete();
    expect_forwarded(expected, "range edges and empty write");
    // Two DW accesses become two requests
    send(ENCLAVE, make_req(1'b1, 14'h2840, 2'd2, 4'hE, 4'h7, 64'h0102_0304_0506_0708));
    send(ENCLAVE, make_req(1'b0, 14'h2840, 2'd2, 4'hF, 4'hF, '0));
    wait_cpl(ENCLAVE, value);
    check(value.data == {32'hD002_0304, 32'h0506_0710}, $sformatf(
          "two-DW forwarded read 0x%016h", value.data));
    send(ENCLAVE, make_req(1'b0, 14'h73C, 2'd2, 4'hF, 4'hF, '0));
    wait_cpl(ENCLAVE, value);
    check(value.data == {32'd0, 32'hD000_01CF}, "two-DW read across the range end");
    expected = '{
        sec_expect(1, 14'h2840, 4'hE, 32'h0506_0708),
        sec_expect(1, 14'h2844, 4'h7, 32'h0102_0304),
        sec_expect(0, 14'h2840, 4'hF, 0),
        sec_expect(0, 14'h2844, 4'hF, 0),
        sec_expect(0, 14'h73C, 4'hF, 0)
    };
    expect_forwarded(expected, "two DW");
  endtask

  task automatic test_sec_ordering();
    logic [31:0] data;
    gva_local_cpl_t value;
    $display("tb_gva_svc: reads behind forwarded writes");
    sec_max_delay = 8;
    for (int round = 0; round < 20; round++) begin
      logic [13:0] offset;
      offset = (round % 2) ? 14'h2000 + 14'(64 * (round % 16)) : 14'h6C0 + 14'(4 * (round % 8));
      // Writes taken back to back, then a read of a plain register
      fork
        begin
          write_reg(ENCLAVE, offset, 32'hC000_0000 + round);
          write_reg(ENCLAVE, offset, 32'hE000_0000 + round);
          send(ENCLAVE, make_req(1'b0, 14'h000, 2'd1, 4'hF, 4'h0, '0));
        end
      join
      wait_cpl(ENCLAVE, value);
      check(value.data[31:0] == 32'h4756_4E42, "plain read behind forwarded writes");
      read_reg(ENCLAVE, offset, data);
      check(data == 32'hE000_0000 + round, $sformatf(
            "read behind forwarded writes 0x%08h, round %0d", data, round));
    end
    // The completion of a read leaves after the response to the write before it
    begin
      int unsigned seen_cycle;
      sec_max_delay = 8;
      fork
        write_reg(ENCLAVE, 14'h6B0, 32'h1234_5678);
        begin
          @(negedge clk);
          @(negedge clk);
          send(ENCLAVE, make_req(1'b0, 14'h100, 2'd1, 4'hF, 4'h0, '0));
        end
      join
      while (cpl_queue[ENCLAVE].size() == 0) @(negedge clk);
      seen_cycle = cpl_cycle[ENCLAVE][0];
      check(
          seen_cycle > sec_last_response_cycle, $sformatf(
          "read completed at cycle %0d, write answered at %0d", seen_cycle, sec_last_response_cycle
          ));
      wait_cpl(ENCLAVE, value);
    end
    sec_log.delete();
  endtask

  task automatic test_sec_host();
    $display("tb_gva_svc: side H ignores the sealed-path registers");
    sec_log.delete();
    write_reg(HOST, 14'h6A0, 32'hFFFF_FFFF);
    write_reg(HOST, 14'h2000, 32'hFFFF_FFFF);
    expect_reg(HOST, 14'h640, 32'd0, "side H keys global");
    expect_reg(HOST, 14'h6A0, 32'd0, "side H seal global");
    expect_reg(HOST, 14'h2800, 32'd0, "side H context block");
    expect_reg(HOST, 14'h05C, 32'd0, "side H VECTOR_SEAL");
    expect_reg(HOST, 14'h078, 32'd0, "side H SEAL_EVENT");
    expect_reg(HOST, 14'h07C, 32'd0, "side H SEAL_EVENT_MASK");
    write_reg(HOST, 14'h07C, 32'd0);
    @(negedge clk);
    sec_events[HOST] = '1;
    @(negedge clk);
    sec_events[HOST] = '0;
    expect_reg(HOST, 14'h078, 32'd0, "side H SEAL_EVENT after events");
    expect_no_irq(HOST, "side H sealed-path events");
    check(sec_log.size() == 0, "nothing forwarded for side H");
  endtask

  task automatic pulse_seal(logic [4:0] bits);
    @(negedge clk);
    sec_events[ENCLAVE] = bits;
    @(negedge clk);
    sec_events[ENCLAVE] = '0;
  endtask

  task automatic test_seal_interrupt();
    $display("tb_gva_svc: sealed-path interrupt");
    expect_reg(ENCLAVE, 14'h05C, 32'd4, "VECTOR_SEAL reset");
    expect_reg(ENCLAVE, 14'h078, 32'd0, "SEAL_EVENT reset");
    expect_reg(ENCLAVE, 14'h07C, 32'h1F, "SEAL_EVENT_MASK reset");
    pulse_seal(5'h01);
    expect_no_irq(ENCLAVE, "masked sealed-path event");
    expect_reg(ENCLAVE, 14'h078, 32'h01, "key refusal sets bit 0");
    write_reg(ENCLAVE, 14'h07C, 32'h1E);
    expect_irq(ENCLAVE, 5'd4, "unmask while set");
    pulse_seal(5'h10);
    expect_no_irq(ENCLAVE, "masked quarantine event");
    expect_reg(ENCLAVE, 14'h078, 32'h11, "quarantine sets bit 4");
    write_reg(ENCLAVE, 14'h07C, 32'h00);
    expect_irq(ENCLAVE, 5'd4, "unmask of bit 4");
    write_reg(ENCLAVE, 14'h078, 32'h11);
    expect_reg(ENCLAVE, 14'h078, 32'h00, "SEAL_EVENT cleared");
    for (int bit_index = 0; bit_index < 5; bit_index++) begin
      pulse_seal(5'(1 << bit_index));
      expect_irq(ENCLAVE, 5'd4, $sformatf("event bit %0d", bit_index));
    end
    expect_reg(ENCLAVE, 14'h078, 32'h1F, "every event bit");
    write_reg(ENCLAVE, 14'h078, 32'h1F);
    write_reg(ENCLAVE, 14'h05C, 32'hFFFF_FF09);
    expect_reg(ENCLAVE, 14'h05C, 32'd9, "VECTOR_SEAL width");
    pulse_seal(5'h04);
    expect_irq(ENCLAVE, 5'd9, "new vector");
    write_reg(ENCLAVE, 14'h078, 32'h1F);
    // Event and clear in one cycle
    fork
      write_reg(ENCLAVE, 14'h078, 32'h08);
      begin
        @(negedge clk);
        while (!(dut_enclave.access_write_valid && dut_enclave.access_s1.offset == 14'h078)) begin
          @(negedge clk);
        end
        sec_events[ENCLAVE] = 5'h08;
        @(negedge clk);
        sec_events[ENCLAVE] = '0;
      end
    join
    expect_reg(ENCLAVE, 14'h078, 32'h08, "event wins over clear");
    expect_irq(ENCLAVE, 5'd9, "interrupt on collision");
    write_reg(ENCLAVE, 14'h078, 32'h1F);
    // Events while a request waits are merged
    hold_irq = 1'b1;
    repeat (3) pulse_seal(5'h02);
    idle(8);
    hold_irq = 1'b0;
    idle(8);
    check(irq_queue[ENCLAVE].size() == 2, $sformatf(
          "merged sealed-path interrupts: %0d, expected 2", irq_queue[ENCLAVE].size()));
    irq_queue[ENCLAVE].delete();
    write_reg(ENCLAVE, 14'h078, 32'h1F);
  endtask

  task automatic test_six_sources();
    int unsigned seen[32];
    $display("tb_gva_svc: six interrupt sources at once");
    write_reg(ENCLAVE, 14'h060, 32'd10);
    write_reg(ENCLAVE, 14'h064, 32'd11);
    write_reg(ENCLAVE, 14'h068, 32'd12);
    write_reg(ENCLAVE, 14'h06C, 32'd13);
    write_reg(ENCLAVE, 14'h05C, 32'd14);
    write_reg(ENCLAVE, 14'h018, 32'h0);
    write_reg(ENCLAVE, 14'h044, 32'h0);
    write_reg(ENCLAVE, 14'h058, 32'h0);
    write_reg(ENCLAVE, 14'h074, 32'h0);
    write_reg(ENCLAVE, 14'h07C, 32'h0);
    idle(8);
    irq_queue[ENCLAVE].delete();
    for (int round = 0; round < 3; round++) begin
      hold_irq = 1'b1;
      write_reg(HOST, 14'h010, 32'h1);
      write_reg(HOST, 14'h020, 32'h5);
      @(negedge clk);
      status[HOST].link_up = 1'b0;
      rxp_error[ENCLAVE] = make_error(4'd2, 32'h7000_0000);
      sec_events[ENCLAVE] = 5'h01;
      copy_irq[ENCLAVE] = 1'b1;
      copy_irq_vector[ENCLAVE] = 5'd15;
      @(negedge clk);
      rxp_error[ENCLAVE] = '0;
      sec_events[ENCLAVE] = '0;
      copy_irq[ENCLAVE] = 1'b0;
      status[HOST].link_up = 1'b1;
      idle(4);
      hold_irq = 1'b0;
      idle(16);
      foreach (seen[index]) seen[index] = 0;
      for (int index = 0; index < irq_queue[ENCLAVE].size(); index++) begin
        seen[irq_queue[ENCLAVE][index].vector]++;
      end
      check(irq_queue[ENCLAVE].size() == 6, $sformatf(
            "six sources gave %0d interrupts", irq_queue[ENCLAVE].size()));
      for (int vector = 10; vector < 16; vector++) begin
        check(seen[vector] == 1, $sformatf("vector %0d requested %0d times", vector, seen[vector]));
      end
      irq_queue[ENCLAVE].delete();
      write_reg(ENCLAVE, 14'h014, 32'hFFFF_FFFF);
      write_reg(ENCLAVE, 14'h040, 32'hF);
      write_reg(ENCLAVE, 14'h054, 32'h3);
      write_reg(ENCLAVE, 14'h070, 32'h8000_0000);
      write_reg(ENCLAVE, 14'h078, 32'h1F);
    end
    write_reg(ENCLAVE, 14'h018, 32'hFFFF_FFFF);
    write_reg(ENCLAVE, 14'h044, 32'hF);
    write_reg(ENCLAVE, 14'h058, 32'h3);
    write_reg(ENCLAVE, 14'h074, 32'h1);
    write_reg(ENCLAVE, 14'h07C, 32'h1F);
    idle(8);
    irq_queue[ENCLAVE].delete();
  endtask

  task automatic test_copy_forwarding();
    gva_local_cpl_t value;
    gva_sec_req_t   expected[$];
    $display("tb_gva_svc: copy engine forwarding");
    sec_log.delete();
    // Every register of the engine goes to the copy responder, the counters stay here
    write_reg(ENCLAVE, 14'h700, 32'h1234_5600);
    write_reg(ENCLAVE, 14'h714, 32'h0000_0A03, 4'h3);
    write_reg(ENCLAVE, 14'h73C, 32'hFFFF_FFFF);
    write_reg(ENCLAVE, 14'h720, 32'hFFFF_FFFF);
    expect_reg(ENCLAVE, 14'h700, 32'h1234_5600, "COPY_RING_BASE_LO from the responder");
    expect_reg(ENCLAVE, 14'h714, merge_bytes(32'hD000_01C5, 32'h0000_0A03, 4'h3),
               "COPY_CONTROL byte write");
    expect_reg(ENCLAVE, 14'h718, 32'hD000_01C6, "COPY_STATUS from the responder");
    expect_reg(ENCLAVE, 14'h72C, 32'hD000_01CB, "reserved offset above the counters");
    expect_reg(ENCLAVE, 14'h6FC, sec_read(12'h1BF), "last sealed-path offset still forwarded");
    expected = '{
        sec_expect(1, 14'h700, 4'hF, 32'h1234_5600),
        sec_expect(1, 14'h714, 4'h3, 32'h0000_0A03),
        sec_expect(1, 14'h73C, 4'hF, 32'hFFFF_FFFF),
        sec_expect(0, 14'h700, 4'hF, 0),
        sec_expect(0, 14'h714, 4'hF, 0),
        sec_expect(0, 14'h718, 4'hF, 0),
        sec_expect(0, 14'h72C, 4'hF, 0),
        sec_expect(0, 14'h6FC, 4'hF, 0)
    };
    expect_forwarded(expected, "copy range");
    expect_reg(ENCLAVE, 14'h720, 32'd0, "COPY_RECORDS_SPILLED is kept by the register service");
    expect_reg(ENCLAVE, 14'h724, 32'd0, "COPY_RECORDS_FILLED is kept by the register service");
    expect_reg(ENCLAVE, 14'h728, 32'd0, "COPY_DESCRIPTORS_FAILED is kept by the register service");
    expected.delete();
    expect_forwarded(expected, "copy counters are not forwarded");
    // Two DW across the counters: one forwarded, one local
    send(ENCLAVE, make_req(1'b0, 14'h71C, 2'd2, 4'hF, 4'hF, '0));
    wait_cpl(ENCLAVE, value);
    check(value.data == {32'd0, 32'hD000_01C7}, $sformatf(
          "two-DW read of COPY_ERROR_CLEAR and a counter 0x%016h", value.data));
    expected = '{sec_expect(0, 14'h71C, 4'hF, 0)};
    expect_forwarded(expected, "two DW into the counters");
    // Responses in the request cycle and after 1 to 8 cycles, under backpressure
    backpressure = 1'b1;
    for (int index = 0; index < 60; index++) begin
      logic [13:0] offset;
      logic [31:0] data;
      logic [31:0] seen;
      sec_immediate = (index >= 30);
      offset = 14'h700 + 14'(4 * $urandom_range(7, 0));
      data = $urandom;
      write_reg(ENCLAVE, offset, data);
      read_reg(ENCLAVE, offset, seen);
      check(seen == data, $sformatf(
            "copy offset 0x%03h read 0x%08h, expected 0x%08h", offset, seen, data));
    end
    backpressure  = 1'b0;
    sec_immediate = 1'b0;
    sec_log.delete();
  endtask

  task automatic test_copy_host();
    $display("tb_gva_svc: side H reads zero in the copy engine range");
    sec_log.delete();
    for (int index = 0; index < 16; index++) begin
      write_reg(HOST, 14'h700 + 14'(4 * index), 32'hFFFF_FFFF);
    end
    for (int index = 0; index < 16; index++) begin
      expect_reg(HOST, 14'h700 + 14'(4 * index), 32'd0, "side H copy range");
    end
    check(sec_log.size() == 0, "nothing forwarded for side H's copy range");
    for (int index = 0; index < 4; index++) begin
      @(negedge clk);
      copy_irq[HOST] = 1'b1;
      copy_irq_vector[HOST] = 5'd20;
      copy_events[HOST] = '1;
      @(negedge clk);
      copy_irq[HOST] = 1'b0;
      copy_events[HOST] = '0;
    end
    expect_no_irq(HOST, "side H copy interrupt input");
    expect_reg(HOST, 14'h720, 32'd0, "side H counts no copy events");
    expect_reg(HOST, 14'h728, 32'd0, "side H counts no failed descriptors");
  endtask

  task automatic pulse_copy_irq(logic [4:0] vector);
    @(negedge clk);
    copy_irq[ENCLAVE] = 1'b1;
    copy_irq_vector[ENCLAVE] = vector;
    @(negedge clk);
    copy_irq[ENCLAVE] = 1'b0;
    copy_irq_vector[ENCLAVE] = 5'h1F - vector;
  endtask

  task automatic test_copy_interrupt();
    $display("tb_gva_svc: copy engine interrupt");
    pulse_copy_irq(5'd17);
    expect_irq(ENCLAVE, 5'd17, "copy interrupt");
    pulse_copy_irq(5'd0);
    expect_irq(ENCLAVE, 5'd0, "copy interrupt on vector 0");
    pulse_copy_irq(5'd31);
    expect_irq(ENCLAVE, 5'd31, "copy interrupt on vector 31");
    // Pulses in back-to-back cycles while TX holds the first request
    hold_irq = 1'b1;
    @(negedge clk);
    copy_irq[ENCLAVE] = 1'b1;
    copy_irq_vector[ENCLAVE] = 5'd5;
    @(negedge clk);
    copy_irq_vector[ENCLAVE] = 5'd6;
    @(negedge clk);
    copy_irq_vector[ENCLAVE] = 5'd7;
    @(negedge clk);
    copy_irq[ENCLAVE] = 1'b0;
    idle(8);
    hold_irq = 1'b0;
    idle(8);
    check(irq_queue[ENCLAVE].size() == 2, $sformatf(
          "merged copy interrupts: %0d, expected 2", irq_queue[ENCLAVE].size()));
    if (irq_queue[ENCLAVE].size() == 2) begin
      check(irq_queue[ENCLAVE][0].vector == 5'd5 && irq_queue[ENCLAVE][1].vector == 5'd7, $sformatf(
            "merged copy vectors %0d and %0d, expected 5 and 7",
            irq_queue[ENCLAVE][0].vector,
            irq_queue[ENCLAVE][1].vector
            ));
      check(irq_queue[ENCLAVE][1].stamp == STAMP_SEEN_BY_ENCLAVE, "merged copy stamp");
    end
    irq_queue[ENCLAVE].delete();
    // A pulse in every cycle for a while gives at least one request, never more than two
    hold_irq = 1'b1;
    @(negedge clk);
    copy_irq[ENCLAVE] = 1'b1;
    copy_irq_vector[ENCLAVE] = 5'd9;
    idle(40);
    copy_irq[ENCLAVE] = 1'b0;
    idle(4);
    hold_irq = 1'b0;
    idle(8);
    check(irq_queue[ENCLAVE].size() == 2, $sformatf(
          "copy pulses in every cycle gave %0d requests, expected 2", irq_queue[ENCLAVE].size()));
    irq_queue[ENCLAVE].delete();
  endtask

  task automatic test_copy_counter_edges();
    $display("tb_gva_svc: copy engine counters");
    clear_counters();
    for (int index = 0; index < NUM_COPY_COUNTERS; index++) begin
      repeat (3 + index) begin
        @(negedge clk);
        copy_events[ENCLAVE][index] = 1'b1;
        @(negedge clk);
        copy_events[ENCLAVE][index] = 1'b0;
      end
    end
    expect_reg(ENCLAVE, 14'h720, 32'd3, "records spilled");
    expect_reg(ENCLAVE, 14'h724, 32'd4, "records filled");
    expect_reg(ENCLAVE, 14'h728, 32'd5, "descriptors failed");
    expect_reg(ENCLAVE, 14'h324, 32'd0, "side H's counter 9 is apart from the copy counters");
    // A clear with a single byte enable, and a write without one
    write_reg(ENCLAVE, 14'h724, 32'h0, 4'h4);
    write_reg(ENCLAVE, 14'h728, 32'h0, 4'h0);
    expect_reg(ENCLAVE, 14'h724, 32'd0, "copy counter cleared by one byte enable");
    expect_reg(ENCLAVE, 14'h728, 32'd5, "write without byte enables keeps the count");
    expect_reg(ENCLAVE, 14'h720, 32'd3, "neighbour of the clear keeps its count");
    // Clear and count in one cycle
    fork
      write_reg(ENCLAVE, 14'h728, 32'd0);
      begin
        @(negedge clk);
        while (!(dut_enclave.access_write_valid && dut_enclave.access_s1.offset == 14'h728)) begin
          copy_events[ENCLAVE].descriptor_failed = 1'b1;
          @(negedge clk);
        end
        copy_events[ENCLAVE].descriptor_failed = 1'b1;
        @(negedge clk);
        copy_events[ENCLAVE].descriptor_failed = 1'b0;
      end
    join
    expect_reg(ENCLAVE, 14'h728, 32'd1, "copy clear with event reads 1");
    // Saturation, with the stored word set directly as for the event counters
    @(negedge clk);
    dut_enclave.u_counters.u_store.gen_macro.gen_row[0].gen_column[0].gen_32x46.u_macro.memory[NUM_EVENTS+1] = 46'(32'hFFFF_FFFE);
    copy_events[ENCLAVE].record_filled = 1'b1;
    @(negedge clk);
    @(negedge clk);
    @(negedge clk);
    copy_events[ENCLAVE].record_filled = 1'b0;
    expect_reg(ENCLAVE, 14'h724, 32'hFFFF_FFFF, "copy counter saturates");
    write_reg(ENCLAVE, 14'h724, 32'd0);
    expect_reg(ENCLAVE, 14'h724, 32'd0, "saturated copy counter cleared");
    clear_counters();
  endtask

  task automatic test_sec_random();
    gva_local_cpl_t value;
    $display("tb_gva_svc: random forwarded and plain accesses under backpressure");
    backpressure = 1'b1;
    for (int index = 0; index < 300; index++) begin
      logic [13:0] offset;
      logic [31:0] data;
      logic [31:0] expected;
      // Owners that answer in the request cycle in the last third
      sec_immediate = (index >= 200);
      case ($urandom_range(
          2, 0
      ))
        0: offset = 14'h640 + 14'(4 * $urandom_range(47, 0));
        1: offset = 14'h2000 + 14'(4 * $urandom_range(1023, 0));
        default: offset = 14'h100 + 14'(4 * $urandom_range(15, 0));
      endcase
      data = $urandom;
      write_reg(ENCLAVE, offset, data);
      read_reg(ENCLAVE, offset, expected);
      check(expected == data, $sformatf(
            "offset 0x%04h read 0x%08h, expected 0x%08h", offset, expected, data));
    end
    backpressure  = 1'b0;
    sec_immediate = 1'b0;
    sec_log.delete();
  endtask

  initial begin
    for (int side = 0; side < 2; side++) begin
      req_valid[side] = 1'b0;
      req[side] = '0;
      rxp_error[side] = '0;
      npt_error[side] = '0;
      sec_events[side] = '0;
      copy_irq[side] = 1'b0;
      copy_irq_vector[side] = '0;
      copy_events[side] = '0;
      for (int source = 0; source < NUM_EVENT_SOURCES; source++) events[side][source] = '0;
      status[side] = '0;
      status[side].link_up = 1'b1;
      status[side].bus_master_enable = 1'b1;
      status[side].bdf = (side == ENCLAVE) ? 16'h0100 : 16'h0200;
    end
    for (int port = 0; port < 3; port++) begin
      rsp_delay[port] = 0;
      table_rsp_valid[port] = 1'b0;
      table_rdata[port] = '0;
    end
    for (int table_index = 0; table_index < 2; table_index++)
    for (int kind = 0; kind < 4; kind++)
    for (int entry = 0; entry < 64; entry++) table_memory[table_index][kind][entry] = '0;
    cycle = 0;
    repeat (4) @(negedge clk);
    check(!req_ready[ENCLAVE] && !req_ready[HOST] && !cpl_valid[ENCLAVE] && !irq_valid[HOST],
          "ready and valid low in reset");
    rst_n = 1'b1;
    idle(4);
    irq_queue[ENCLAVE].delete();
    irq_queue[HOST].delete();

    test_identity();
    test_completion_fields();
    test_doorbells();
    test_messages();
    test_scratchpads();
    test_counters();
    test_counter_saturation();
    test_first_error();
    test_link_events();
    test_controls();
    test_tables();
    test_backpressure();
    test_held_completions();
    test_sec_forwarding();
    test_sec_ordering();
    test_sec_host();
    test_seal_interrupt();
    test_six_sources();
    test_sec_random();
    test_copy_forwarding();
    test_copy_host();
    test_copy_interrupt();
    test_copy_counter_edges();
    test_counter_consecutive();
    test_counter_flood();
    test_scratchpad_races();
    test_reset_mid_update();

    $display("tb_gva_svc: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_gva_svc: failures");
    $finish;
  end

endmodule
