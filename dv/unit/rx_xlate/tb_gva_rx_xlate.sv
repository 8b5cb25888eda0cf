// Parser and translation smoke test

module tb_gva_rx_xlate;
  import gva_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic clk;
  logic rst_n;

  // Controller RX
  logic ctl_rxp_valid;
  gva_beat_t ctl_rxp_beat;
  logic [BAR_W-1:0] ctl_rxp_bar;
  logic rxp_ctl_ready;
  gva_rx_credit_t rxp_ctl_credit;
  gva_link_status_t ctl_status;
  gva_link_status_t peer_status;

  // Engine requests
  logic copy_rxp_valid;
  gva_beat_t copy_rxp_beat;
  logic rxp_copy_ready;
  logic rxp_copy_refuse_valid;
  logic [7:0] rxp_copy_refuse_tag;
  verdict_e rxp_copy_refuse_verdict;
  logic rxp_copy_refuse_write;

  // Parser and translation link
  logic rxp_xlt_valid;
  gva_beat_t rxp_xlt_beat;
  kind_e rxp_xlt_kind;
  logic [BAR_W-1:0] rxp_xlt_bar;
  window_e rxp_xlt_window;
  verdict_e rxp_xlt_verdict;
  pnum_t rxp_xlt_pnum;
  logic rxp_xlt_internal;
  logic xlt_rxp_ready;
  logic xlt_rxp_valid;
  gva_beat_t xlt_rxp_beat;
  kind_e xlt_rxp_kind;
  logic [BAR_W-1:0] xlt_rxp_bar;
  window_e xlt_rxp_window;
  verdict_e xlt_rxp_verdict;
  pnum_t xlt_rxp_pnum;
  logic [ADDR_W-1:2] xlt_rxp_address;
  logic xlt_rxp_sealed;
  logic [SEGMENT_W-1:0] xlt_rxp_segment;
  context_t xlt_rxp_context;
  logic [RECORD_INDEX_W-1:0] xlt_rxp_record_index;
  logic xlt_rxp_internal;
  logic rxp_xlt_ready;

  // Sinks
  logic rxp_seal_valid;
  gva_beat_t rxp_seal_beat;
  gva_desc_t rxp_seal_desc;
  logic seal_rxp_ready;
  logic rxp_npt_valid;
  gva_desc_t rxp_npt_desc;
  logic npt_rxp_ready;
  logic rxp_cpl_valid;
  gva_beat_t rxp_cpl_beat;
  gva_cpl_desc_t rxp_cpl_desc;
  logic cpl_rxp_ready;
  logic rxp_svc_valid;
  gva_reg_req_t rxp_svc_req;
  logic svc_rxp_ready;
  logic rxp_txo_cpl_valid;
  gva_local_cpl_t rxp_txo_cpl;
  logic txo_rxp_cpl_ready;
  pnum_t rxp_pnum_next;
  pnum_t peer_pnum_next;
  gva_events_t rxp_svc_events;
  gva_error_log_t rxp_svc_error;

  // Translation setting and tables
  gva_xlate_cfg_t cfg;
  logic table_valid;
  gva_table_req_t table_req;
  logic table_ready;
  logic table_rsp_valid;
  logic [31:0] table_rdata;
  logic view_valid;
  gva_table_req_t view_req;
  logic view_ready;
  logic view_rsp_valid;
  logic [31:0] view_rdata;

  // Results
  int passed;
  int failed;
  int cycle;
  gva_beat_t seal_beats[$];
  gva_desc_t seal_descs[$];
  int seal_cycles[$];
  gva_desc_t npt_descs[$];
  gva_cpl_desc_t cpl_descs[$];
  gva_beat_t cpl_beats[$];
  gva_reg_req_t svc_reqs[$];
  gva_local_cpl_t ur_cpls[$];
  int ur_cycles[$];
  int event_counts[NUM_EVENTS];
  gva_error_log_t last_error;
  int ph_released;
  int pd_released;
  int nph_released;
  int npd_released;
  int sop_in_cycles[$];
  bit random_stall;

  // Engine refusal reports
  typedef struct packed {
    logic [7:0] tag;
    verdict_e   verdict;
    logic       write;
  } refusal_t;

  refusal_t refusals[$];
  int copy_sops_taken;

  gva_rx_parse u_rx_parse (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_rxp_valid          (ctl_rxp_valid),
      .ctl_rxp_beat           (ctl_rxp_beat),
      .ctl_rxp_bar            (ctl_rxp_bar),
      .rxp_ctl_ready          (rxp_ctl_ready),
      .rxp_ctl_credit         (rxp_ctl_credit),
      .copy_rxp_valid         (copy_rxp_valid),
      .copy_rxp_beat          (copy_rxp_beat),
      .rxp_copy_ready         (rxp_copy_ready),
      .ctl_rxp_status         (ctl_status),
      .peer_status            (peer_status),
      .rxp_xlt_valid          (rxp_xlt_valid),
      .rxp_xlt_beat           (rxp_xlt_beat),
      .rxp_xlt_kind           (rxp_xlt_kind),
      .rxp_xlt_bar            (rxp_xlt_bar),
      .rxp_xlt_window         (rxp_xlt_window),
      .rxp_xlt_verdict        (rxp_xlt_verdict),
      .rxp_xlt_pnum           (rxp_xlt_pnum),
      .rxp_xlt_internal       (rxp_xlt_internal),
      .xlt_rxp_ready          (xlt_rxp_ready),
      .xlt_rxp_valid          (xlt_rxp_valid),
      .xlt_rxp_beat           (xlt_rxp_beat),
      .xlt_rxp_kind           (xlt_rxp_kind),
      .xlt_rxp_bar            (xlt_rxp_bar),
      .xlt_rxp_window         (xlt_rxp_window),
      .xlt_rxp_verdict        (xlt_rxp_verdict),
      .xlt_rxp_pnum           (xlt_rxp_pnum),
      .xlt_rxp_address        (xlt_rxp_address),
      .xlt_rxp_sealed         (xlt_rxp_sealed),
      .xlt_rxp_segment        (xlt_rxp_segment),
      .xlt_rxp_context        (xlt_rxp_context),
      .xlt_rxp_record_index   (xlt_rxp_record_index),
      .xlt_rxp_internal       (xlt_rxp_internal),
      .rxp_xlt_ready          (rxp_xlt_ready),
      .rxp_seal_valid         (rxp_seal_valid),
      .rxp_seal_beat          (rxp_seal_beat),
      .rxp_seal_desc          (rxp_seal_desc),
      .seal_rxp_ready         (seal_rxp_ready),
      .rxp_npt_valid          (rxp_npt_valid),
      .rxp_npt_desc           (rxp_npt_desc),
      .npt_rxp_ready          (npt_rxp_ready),
      .rxp_cpl_valid          (rxp_cpl_valid),
      .rxp_cpl_beat           (rxp_cpl_beat),
      .rxp_cpl_desc           (rxp_cpl_desc),
      .cpl_rxp_ready          (cpl_rxp_ready),
      .rxp_svc_valid          (rxp_svc_valid),
      .rxp_svc_req            (rxp_svc_req),
      .svc_rxp_ready          (svc_rxp_ready),
      .rxp_txo_cpl_valid      (rxp_txo_cpl_valid),
      .rxp_txo_cpl            (rxp_txo_cpl),
      .txo_rxp_cpl_ready      (txo_rxp_cpl_ready),
      .rxp_pnum_next          (rxp_pnum_next),
      .peer_pnum_next         (peer_pnum_next),
      .rxp_svc_events         (rxp_svc_events),
      .rxp_svc_error          (rxp_svc_error),
      .rxp_copy_refuse_valid  (rxp_copy_refuse_valid),
      .rxp_copy_refuse_tag    (rxp_copy_refuse_tag),
      .rxp_copy_refuse_verdict(rxp_copy_refuse_verdict),
      .rxp_copy_refuse_write  (rxp_copy_refuse_write)
  );

  gva_xlate #(
      .SIDE_IS_HOST(1'b0)
  ) u_xlate (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rxp_xlt_valid          (rxp_xlt_valid),
      .rxp_xlt_beat           (rxp_xlt_beat),
      .rxp_xlt_kind           (rxp_xlt_kind),
      .rxp_xlt_bar            (rxp_xlt_bar),
      .rxp_xlt_window         (rxp_xlt_window),
      .rxp_xlt_verdict        (rxp_xlt_verdict),
      .rxp_xlt_pnum           (rxp_xlt_pnum),
      .rxp_xlt_internal       (rxp_xlt_internal),
      .xlt_rxp_ready          (xlt_rxp_ready),
      .xlt_rxp_valid          (xlt_rxp_valid),
      .xlt_rxp_beat           (xlt_rxp_beat),
      .xlt_rxp_kind           (xlt_rxp_kind),
      .xlt_rxp_bar            (xlt_rxp_bar),
      .xlt_rxp_window         (xlt_rxp_window),
      .xlt_rxp_verdict        (xlt_rxp_verdict),
      .xlt_rxp_pnum           (xlt_rxp_pnum),
      .xlt_rxp_address        (xlt_rxp_address),
      .xlt_rxp_sealed         (xlt_rxp_sealed),
      .xlt_rxp_segment        (xlt_rxp_segment),
      .xlt_rxp_context        (xlt_rxp_context),
      .xlt_rxp_record_index   (xlt_rxp_record_index),
      .xlt_rxp_internal       (xlt_rxp_internal),
      .rxp_xlt_ready          (rxp_xlt_ready),
      .svc_xlt_cfg            (cfg),
      .svc_xlt_table_valid    (table_valid),
      .svc_xlt_table_req      (table_req),
      .xlt_svc_table_ready    (table_ready),
      .xlt_svc_table_rsp_valid(table_rsp_valid),
      .xlt_svc_table_rdata    (table_rdata),
      .svc_xlt_view_valid     (view_valid),
      .svc_xlt_view_req       (view_req),
      .xlt_svc_view_ready     (view_ready),
      .xlt_svc_view_rsp_valid (view_rsp_valid),
      .xlt_svc_view_rdata     (view_rdata)
  );

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_gva_rx_xlate: watchdog expired after %0d cycles", cycle);
    end
  end

  // Record handshakes at the edge; stimulus changes on the falling edge
  logic rx_taken_q;
  logic copy_taken_q;
  logic table_taken_q;
  logic table_rsp_q;
  logic [31:0] table_rdata_q;

  always @(posedge clk) begin
    rx_taken_q <= ctl_rxp_valid && rxp_ctl_ready;
    copy_taken_q <= copy_rxp_valid && rxp_copy_ready;
    table_taken_q <= table_valid && table_ready;
    table_rsp_q <= table_rsp_valid;
    table_rdata_q <= table_rdata;
  end

  // Stall the posted sink in the random phase
  always @(posedge clk) begin
    seal_rxp_ready <= !random_stall || ($urandom_range(3) != 0);
  end

  // Collect every output transfer
  always @(posedge clk) begin
    if (rst_n) begin
      if (rxp_seal_valid && seal_rxp_ready) begin
        seal_beats.push_back(rxp_seal_beat);
        seal_descs.push_back(rxp_seal_desc);
        seal_cycles.push_back(cycle);
      end
      if (rxp_npt_valid && npt_rxp_ready) npt_descs.push_back(rxp_npt_desc);
      if (rxp_cpl_valid && cpl_rxp_ready) begin
        cpl_beats.push_back(rxp_cpl_beat);
        if (rxp_cpl_beat.sop) cpl_descs.push_back(rxp_cpl_desc);
      end
      if (rxp_svc_valid && svc_rxp_ready) svc_reqs.push_back(rxp_svc_req);
      if (rxp_txo_cpl_valid && txo_rxp_cpl_ready) begin
        ur_cpls.push_back(rxp_txo_cpl);
        ur_cycles.push_back(cycle);
      end
      for (int index = 0; index < NUM_EVENTS; index++) begin
        if (rxp_svc_events[index]) event_counts[index]++;
      end
      if (rxp_svc_error.valid) last_error = rxp_svc_error;
      if (rxp_copy_refuse_valid) begin
        refusals.push_back('{tag: rxp_copy_refuse_tag, verdict: rxp_copy_refuse_verdict,
                           write: rxp_copy_refuse_write});
      end
      if (rxp_ctl_credit.ph_valid) ph_released += int'(rxp_ctl_credit.ph_count);
      if (rxp_ctl_credit.pd_valid) pd_released += int'(rxp_ctl_credit.pd_count);
      if (rxp_ctl_credit.nph_valid) nph_released += int'(rxp_ctl_credit.nph_count);
      if (rxp_ctl_credit.npd_valid) npd_released += int'(rxp_ctl_credit.npd_count);
      if (ctl_rxp_valid && rxp_ctl_ready && ctl_rxp_beat.sop) sop_in_cycles.push_back(cycle);
      if (copy_rxp_valid && rxp_copy_ready && copy_rxp_beat.sop) copy_sops_taken++;
    end
  end

  // Read the tables in every cycle while reader_on is set, and check every answer
  bit reader_on = 1'b0;
  int reader_answers = 0;
  logic [31:0] reader_expect[$];

  always @(negedge clk) begin
    if (rst_n && table_rsp_q && reader_expect.size() > 0) begin
      check(table_rdata_q == reader_expect.pop_front(), "table read beside LUT traffic");
      reader_answers++;
    end
    if (reader_on) begin
      case ($urandom_range(
          3
      ))
        0: begin
          table_req = '{write: 1'b0, table_id: TABLE_SEGMENT_BASE_HI, index: 6'd5, data: 32'd0};
          reader_expect.push_back(32'h0000_0099);
        end
        1: begin
          table_req = '{write: 1'b0, table_id: TABLE_SEGMENT_BASE_LO, index: 6'd5, data: 32'd0};
          reader_expect.push_back(32'h7654_4000);
        end
        2: begin
          table_req = '{write: 1'b0, table_id: TABLE_SEGMENT_CTL, index: 6'd5, data: 32'd0};
          reader_expect.push_back(32'h0000_030D);
        end
        default: begin
          table_req = '{write: 1'b0, table_id: TABLE_REQUESTER, index: 6'd2, data: 32'd0};
          reader_expect.push_back(32'h0005_BEEF);
        end
      endcase
      table_valid = ($urandom_range(1) == 0);
      if (!table_valid) void'(reader_expect.pop_back());
    end
  end

  // Record one check
  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_gva_rx_xlate: FAIL %s (cycle %0d)", what, cycle);
    end
  endtask

  // Send one beat on RX
  task automatic send_beat(input logic [127:0] data, input bit sop, input bit eop,
                           input logic [2:0] bar);
    ctl_rxp_valid = 1'b1;
    ctl_rxp_beat.data = data;
    ctl_rxp_beat.sop = sop;
    ctl_rxp_beat.eop = eop;
    ctl_rxp_beat.nullify = 1'b0;
    ctl_rxp_bar = bar;
    do @(negedge clk); while (!rx_taken_q);
    ctl_rxp_valid = 1'b0;
  endtask

  // Send a TLP whose payload DWs start at a lane, with a chosen DW count
  task automatic send_tlp(input logic [127:0] header, input logic [2:0] bar, input int first_lane,
                          input int payload_dw);
    int lane;
    int beats;
    logic [127:0] data;
    beats = (payload_dw == 0) ? 0 : (first_lane + payload_dw + 3) / 4;
    send_beat(header, 1'b1, beats == 0, bar);
    lane = first_lane;
    for (int beat = 0; beat < beats; beat++) begin
      data = '0;
      for (int dw = 0; dw < 4; dw++) begin
        if ((beat * 4 + dw >= first_lane) && (beat * 4 + dw < first_lane + payload_dw)) begin
          data[32*dw+:32] = 32'hD000_0000 + 32'(beat * 4 + dw - first_lane);
        end
      end
      send_beat(data, 1'b0, beat == beats - 1, bar);
    end
  endtask

  // Send one engine beat, kept valid from the first beat to the last
  task automatic send_copy_beat(input logic [127:0] data, input bit sop, input bit eop);
    copy_rxp_valid = 1'b1;
    copy_rxp_beat.data = data;
    copy_rxp_beat.sop = sop;
    copy_rxp_beat.eop = eop;
    copy_rxp_beat.nullify = 1'b0;
    do @(negedge clk); while (!copy_taken_q);
    if (eop) copy_rxp_valid = 1'b0;
  endtask

  // Send an engine TLP with its payload from lane 0
  task automatic send_copy_tlp(input logic [127:0] header, input int payload_dw);
    int beats;
    logic [127:0] data;
    beats = (payload_dw + 3) / 4;
    send_copy_beat(header, 1'b1, beats == 0);
    for (int beat = 0; beat < beats; beat++) begin
      data = '0;
      for (int dw = 0; dw < 4; dw++) begin
        if (beat * 4 + dw < payload_dw) data[32*dw+:32] = 32'hC000_0000 + 32'(beat * 4 + dw);
      end
      send_copy_beat(data, 1'b0, beat == beats - 1);
    end
  endtask

  // Engine headers carry the window offset as address and requester 0
  function automatic logic [127:0] copy_mwr(input logic [63:0] offset, input int length_dw,
                                            input logic [7:0] tag, input logic [3:0] first_be,
                                            input logic [3:0] last_be);
    logic [31:0] dw0;
    dw0 = {8'h60, 14'd0, 10'(length_dw)};
    return {offset[31:2], 2'b00, offset[63:32], 16'h0000, tag, last_be, first_be, dw0};
  endfunction

  function automatic logic [127:0] copy_mrd(input logic [63:0] offset, input int length_dw,
                                            input logic [7:0] tag);
    logic [31:0] dw0;
    dw0 = {8'h20, 14'd0, 10'(length_dw)};
    return {offset[31:2], 2'b00, offset[63:32], 16'h0000, tag, 4'hF, 4'hF, dw0};
  endfunction

  function automatic int events_total();
    int total;
    total = 0;
    for (int index = 0; index < NUM_EVENTS; index++) total += event_counts[index];
    return total;
  endfunction

  // Build request headers
  function automatic logic [127:0] mwr32(input logic [31:0] address, input int length_dw,
                                         input logic [3:0] first_be, input logic [3:0] last_be);
    logic [31:0] dw0;
    dw0 = {8'h40, 14'd0, 10'(length_dw)};
    return {32'd0, address[31:2], 2'b00, 16'hBEEF, 8'h00, last_be, first_be, dw0};
  endfunction

  function automatic logic [127:0] mrd64(input logic [63:0] address, input int length_dw,
                                         input logic [7:0] tag, input logic [3:0] first_be,
                                         input logic [3:0] last_be);
    logic [31:0] dw0;
    dw0 = {8'h20, 14'd0, 10'(length_dw)};
    return {address[31:2], 2'b00, address[63:32], 16'h0100, tag, last_be, first_be, dw0};
  endfunction

  function automatic logic [127:0] mrd32(input logic [31:0] address, input int length_dw,
                                         input logic [7:0] tag, input logic [3:0] first_be,
                                         input logic [3:0] last_be);
    logic [31:0] dw0;
    dw0 = {8'h00, 14'd0, 10'(length_dw)};
    return {32'd0, address[31:2], 2'b00, 16'h0100, tag, last_be, first_be, dw0};
  endfunction

  function automatic logic [127:0] iowr(input logic [31:0] address, input logic [7:0] tag);
    logic [31:0] dw0;
    dw0 = {8'h42, 14'd0, 10'd1};
    return {32'd0, address[31:2], 2'b00, 16'h0100, tag, 4'h0, 4'hF, dw0};
  endfunction

  // Table access through the enclave port
  task automatic table_write(input table_e table_id, input int index, input logic [31:0] data);
    table_valid = 1'b1;
    table_req   = '{write: 1'b1, table_id: table_id, index: 6'(index), data: data};
    do @(negedge clk); while (!table_taken_q);
    table_valid = 1'b0;
  endtask

  task automatic table_read(input table_e table_id, input int index, output logic [31:0] data);
    table_valid = 1'b1;
    table_req   = '{write: 1'b0, table_id: table_id, index: 6'(index), data: 32'd0};
    do @(negedge clk); while (!table_taken_q);
    table_valid = 1'b0;
    do @(negedge clk); while (!table_rsp_q);
    data = table_rdata_q;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    logic [31:0] readback;
    int first_seal;
    int pnum_expected;
    int ur_count;
    int malformed_count;
    int unsupported_count;
    int ph_count;
    int nph_count;
    int npd_count;
    gva_desc_t desc;
    passed = 0;
    failed = 0;
    cycle = 0;
    random_stall = 1'b0;
    rst_n = 1'b0;
    ctl_rxp_valid = 1'b0;
    copy_rxp_valid = 1'b0;
    copy_rxp_beat = '0;
    copy_sops_taken = 0;
    ctl_rxp_beat = '0;
    ctl_rxp_bar = '0;
    npt_rxp_ready = 1'b1;
    cpl_rxp_ready = 1'b1;
    svc_rxp_ready = 1'b1;
    txo_rxp_cpl_ready = 1'b1;
    peer_pnum_next = 12'h123;
    table_valid = 1'b0;
    table_req = '0;
    view_valid = 1'b0;
    view_req = '0;
    ctl_status = '{
        link_up: 1'b1,
        bus_master_enable: 1'b1,
        bdf: 16'h0100,
        max_payload: SIZE_512,
        max_read_request: SIZE_512
    };
    peer_status = '{
        link_up: 1'b1,
        bus_master_enable: 1'b1,
        bdf: 16'h0200,
        max_payload: SIZE_256,
        max_read_request: SIZE_512
    };
    cfg = '0;
    cfg.direct0 = '{enable: 1'b1, size_log2: 6'd20, base: 64'h0000_00AB_CDE0_0000};
    cfg.direct1 = '{enable: 1'b1, size_log2: 6'd24, base: 64'h0000_1234_5600_0000};
    cfg.lut_enable = 1'b1;
    cfg.lut_size_log2 = 6'd20;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Forward back-to-back 256-byte writes through direct window 0
    $display("tb_gva_rx_xlate: back-to-back writes through direct window 0");
    send_tlp(mwr32(32'hF001_2300, 64, 4'hF, 4'hF), 3'd1, 0, 64);
    send_tlp(mwr32(32'hF001_2400, 64, 4'hF, 4'hF), 3'd1, 0, 64);
    idle(10);
    check(seal_beats.size() == 34, "two writes give 34 posted beats");
    if (seal_beats.size() == 34) begin
      check(seal_descs[0].hdr.address == 62'(64'h0000_00AB_CDE1_2300 >> 2), "write 0 translated");
      check(seal_descs[0].pnum == 0 && seal_descs[0].last && !seal_descs[0].marker,
            "write 0 numbered 0");
      check(seal_descs[17].pnum == 1, "write 1 numbered 1");
      check(seal_cycles[33] - seal_cycles[0] == 33, "no bubble between the writes");
      check(seal_cycles[0] - sop_in_cycles[0] == 3, "first beat leaves 3 cycles after entry");
      check(seal_beats[16].eop && !seal_beats[16].nullify, "write 0 ends cleanly");
      check(seal_beats[1].data[31:0] == 32'hD000_0000, "payload lane 0 kept");
    end
    check(ph_released == 2 && pd_released == 32, "posted credits released");
    seal_beats.delete();
    seal_descs.delete();
    seal_cycles.delete();

    // Forward a 64-bit read through direct window 1
    $display("tb_gva_rx_xlate: read through direct window 1");
    send_tlp(mrd64(64'h0000_0040_0012_3450, 16, 8'h21, 4'hF, 4'hF), 3'd2, 0, 0);
    idle(10);
    check(npt_descs.size() == 1, "read reaches the read path");
    if (npt_descs.size() == 1) begin
      check(npt_descs[0].hdr.address == 62'(64'h0000_1234_5612_3450 >> 2), "read translated");
      check(npt_descs[0].pnum == 2 && npt_descs[0].hdr.tag == 8'h21, "read stamped 2");
    end
    check(nph_released == 1, "NPH released as the read leaves the queue");

    // Refuse a read on an unsupported BAR with UR
    $display("tb_gva_rx_xlate: read on BAR 3 gets UR");
    send_tlp(mrd32(32'h0000_1234, 3, 8'h33, 4'hE, 4'h3), 3'd3, 0, 0);
    idle(10);
    check(ur_cpls.size() == 1, "one UR completion");
    if (ur_cpls.size() == 1) begin
      check(ur_cpls[0].hdr.status == CPL_UR && ur_cpls[0].hdr.tag == 8'h33, "UR status and tag");
      check(ur_cpls[0].hdr.byte_count == 12'd9, "UR byte count 12 - 1 - 2");
      check(ur_cpls[0].hdr.lower_addr == 7'h35, "UR lower address");
      check(ur_cpls[0].stamp == 12'h123, "UR stamped with the peer number");
    end
    check(event_counts[EVENT_UR_SENT] == 1, "UR_SENT counted");
    check(last_error.cause == 4'(EVENT_UR_SENT) && last_error.header[31:24] == 8'h00,
          "UR logged with its header");
    check(nph_released == 2, "NPH released for the UR");

    // Drop a write to an unsupported BAR as a marker
    $display("tb_gva_rx_xlate: write on BAR 6 becomes a marker");
    send_tlp(mwr32(32'h0000_2000, 2, 4'hF, 4'hF), 3'd6, 0, 2);
    idle(10);
    check(seal_beats.size() == 1, "one marker");
    if (seal_beats.size() == 1) begin
      check(seal_descs[0].marker && seal_descs[0].last && seal_descs[0].pnum == 2,
            "marker carries number 2");
      check(seal_beats[0].sop && seal_beats[0].eop, "marker is one transfer");
    end
    check(event_counts[EVENT_UNSUPPORTED_POSTED] == 1, "UNSUPPORTED_POSTED counted");
    seal_beats.delete();
    seal_descs.delete();

    // Register write of 2 DW crossing a beat
    $display("tb_gva_rx_xlate: register write");
    send_tlp(mwr32(32'h0000_010C, 2, 4'hF, 4'hF), 3'd0, 3, 2);
    idle(10);
    check(svc_reqs.size() == 1, "register write reaches the register block");
    if (svc_reqs.size() == 1) begin
      check(svc_reqs[0].write && svc_reqs[0].dw_addr == 12'h043, "register address");
      check(svc_reqs[0].data == 64'hD000_0001_D000_0000, "register data from two beats");
      check(svc_reqs[0].length_dw == 2'd2, "register length");
    end
    check(seal_descs.size() == 1 && seal_descs[0].marker && seal_descs[0].pnum == 3,
          "register write retires number 3");
    seal_beats.delete();
    seal_descs.delete();

    // Program LUT segment 5 and check the LO then HI staging
    $display("tb_gva_rx_xlate: LUT segment");
    table_write(TABLE_SEGMENT_CTL, 5, 32'h0000_030D);
    table_write(TABLE_SEGMENT_BASE_LO, 5, 32'h7654_4000);
    table_write(TABLE_SEGMENT_BASE_HI, 5, 32'h0000_0099);
    table_write(TABLE_REQUESTER, 2, 32'h0005_BEEF);
    table_read(TABLE_SEGMENT_BASE_HI, 5, readback);
    check(readback == 32'h0000_0099, "base high reads back");
    table_read(TABLE_SEGMENT_BASE_LO, 5, readback);
    check(readback == 32'h7654_4000, "base low reads back");
    table_read(TABLE_SEGMENT_CTL, 5, readback);
    check(readback == 32'h0000_030D, "segment control reads back");
    table_read(TABLE_REQUESTER, 2, readback);
    check(readback == 32'h0005_BEEF, "requester entry reads back");

    // Segment size is 2^13 with a 1 MiB window, so segment 5 starts at 0xA000
    send_tlp(mwr32(32'h8000_B010, 1, 4'hF, 4'h0), 3'd4, 0, 1);
    send_tlp(mwr32(32'h8000_C010, 1, 4'hF, 4'h0), 3'd4, 0, 1);
    idle(10);
    check(seal_descs.size() == 3, "LUT write and a marker");
    if (seal_descs.size() == 3) begin
      check(seal_descs[0].hdr.address == 62'(64'h0000_0099_7654_4000 >> 2) + 62'h404,
            "LUT write translated");
      check(seal_descs[0].segment == 6'd5 && seal_descs[0].context_id == 4'd3,
            "segment and context");
      check(seal_descs[0].record_index == 32'h0000_00B0, "record index is the offset over 256");
      check(seal_descs[2].marker && seal_descs[2].pnum == 5, "invalid segment retires number 5");
    end
    check(event_counts[EVENT_UNSUPPORTED_POSTED] == 2, "segment miss counted");
    seal_beats.delete();
    seal_descs.delete();

    // Requester check refuses an unlisted requester
    $display("tb_gva_rx_xlate: requester check");
    @(negedge clk);
    cfg.requester_check = 1'b1;
    send_tlp(mwr32(32'h8000_B020, 1, 4'hF, 4'h0), 3'd4, 0, 1);
    send_tlp(mrd32(32'h8000_B020, 1, 8'h44, 4'hF, 4'h0), 3'd4, 0, 0);
    idle(10);
    check(seal_descs.size() == 2 && !seal_descs[0].marker, "listed writer admitted");
    check(ur_cpls.size() == 2 && ur_cpls[1].hdr.tag == 8'h44, "unlisted reader gets UR");
    check(event_counts[EVENT_REQUESTER_DENIED] == 1, "REQUESTER_DENIED counted");
    cfg.requester_check = 1'b0;
    seal_beats.delete();
    seal_descs.delete();

    // Short and long payloads end with nullify
    $display("tb_gva_rx_xlate: payload length mismatch");
    send_tlp(mwr32(32'hF000_0000, 8, 4'hF, 4'hF), 3'd1, 0, 4);
    send_tlp(mwr32(32'hF000_0000, 4, 4'hF, 4'hF), 3'd1, 0, 12);
    idle(10);
    check(seal_beats.size() == 4, "short and truncated writes give 4 beats");
    if (seal_beats.size() == 4) begin
      check(seal_beats[1].eop && seal_beats[1].nullify, "short write nullified");
      check(seal_beats[3].eop && seal_beats[3].nullify, "long write truncated and nullified");
    end
    check(event_counts[EVENT_MALFORMED] == 2, "length errors counted as MALFORMED");
    seal_beats.delete();
    seal_descs.delete();

    // A completion goes to the read path with its stamp
    $display("tb_gva_rx_xlate: completion");
    send_tlp({
             32'd0, 16'h0200, 8'h05, 1'b0, 7'h08, 16'h0300, 3'b000, 1'b0, 12'd8, 8'h4A, 14'd0, 10'd2
             }, 3'd0, 2, 2);
    idle(10);
    check(cpl_descs.size() == 1, "completion forwarded");
    if (cpl_descs.size() == 1) begin
      check(cpl_descs[0].hdr.tag == 8'h05 && cpl_descs[0].hdr.byte_count == 12'd8,
            "completion fields");
      check(cpl_descs[0].stamp == rxp_pnum_next, "completion stamped with the own number");
    end
    check(cpl_beats.size() == 2, "completion has two beats");

    // Refused posted TLPs retire their numbers as markers, a refused read gets UR
    $display("tb_gva_rx_xlate: reserved type, malformed read and message");
    pnum_expected = int'(rxp_pnum_next);
    ur_count = ur_cpls.size();
    malformed_count = event_counts[EVENT_MALFORMED];
    unsupported_count = event_counts[EVENT_UNSUPPORTED_POSTED];
    ph_count = ph_released;
    send_tlp({96'd0, 8'h80, 14'd0, 10'd1}, 3'd1, 0, 0);
    send_tlp(mrd32(32'hF000_0040, 1, 8'h55, 4'hF, 4'hF), 3'd1, 0, 0);
    send_tlp({96'd0, 8'h30, 14'd0, 10'd0}, 3'd1, 0, 0);
    idle(10);
    check(seal_descs.size() == 2, "two markers for the posted TLPs");
    if (seal_descs.size() == 2) begin
      check(seal_descs[0].marker && seal_descs[0].last && seal_descs[0].pnum == 12'(pnum_expected),
            "reserved type retires its number");
      check(
          seal_descs[1].marker && seal_descs[1].last
            && seal_descs[1].pnum == 12'(pnum_expected + 1),
          "message retires the next number");
    end
    check(int'(rxp_pnum_next) == pnum_expected + 2, "only the posted TLPs are numbered");
    check(ur_cpls.size() == ur_count + 1, "one UR completion");
    if (ur_cpls.size() == ur_count + 1) begin
      check(ur_cpls[ur_count].hdr.status == CPL_UR && ur_cpls[ur_count].hdr.tag == 8'h55,
            "malformed read gets UR");
    end
    check(event_counts[EVENT_MALFORMED] == malformed_count + 2, "both malformed TLPs counted");
    check(event_counts[EVENT_UNSUPPORTED_POSTED] == unsupported_count + 1, "message counted");
    check(ph_released == ph_count + 2, "PH released for both posted TLPs");
    seal_beats.delete();
    seal_descs.delete();
    seal_cycles.delete();

    // Random posted backpressure keeps every number once and in order
    $display("tb_gva_rx_xlate: writes under backpressure");
    random_stall  = 1'b1;
    pnum_expected = int'(rxp_pnum_next);
    for (int index = 0; index < 12; index++) begin
      send_tlp(mwr32(32'hF000_0000 + 32'(index * 64), 16, 4'hF, 4'hF),
               (index % 3 == 2) ? 3'd6 : 3'd1, 0, 16);
    end
    idle(80);
    first_seal = 0;
    for (int index = 0; index < seal_descs.size(); index++) begin
      if (seal_beats[index].sop) begin
        check(seal_descs[index].pnum == 12'(pnum_expected + first_seal), "number in order");
        first_seal++;
      end
    end
    check(first_seal == 12, "twelve numbers reach the posted stream");
    random_stall = 1'b0;
    idle(10);

    // A table read that takes the RAMs under a stalled LUT request makes it read them again
    $display("tb_gva_rx_xlate: LUT writes beside table reads");
    seal_beats.delete();
    seal_descs.delete();
    seal_cycles.delete();
    random_stall = 1'b1;
    reader_on = 1'b1;
    for (int index = 0; index < 16; index++) begin
      send_tlp(mwr32(32'h8000_A000 + 32'(index * 64), 16, 4'hF, 4'hF), 3'd4, 0, 16);
    end
    idle(100);
    reader_on = 1'b0;
    @(negedge clk);
    table_valid  = 1'b0;
    random_stall = 1'b0;
    idle(10);
    first_seal = 0;
    for (int index = 0; index < seal_descs.size(); index++) begin
      if (seal_beats[index].sop) begin
        check(
            !seal_descs[index].marker && seal_descs[index].segment == 6'd5 &&
                seal_descs[index].hdr.address ==
                62'(64'h0000_0099_7654_4000 >> 2) + 62'(first_seal * 16),
            $sformatf("LUT write %0d translated beside table reads", first_seal));
        first_seal++;
      end
    end
    check(first_seal == 16, "sixteen LUT writes forwarded beside table reads");
    check(reader_expect.size() == 0 && reader_answers > 50, $sformatf(
          "%0d table reads answered beside LUT traffic", reader_answers));

    // A register request that waits keeps its data while a forwarded write passes behind it
    $display("tb_gva_rx_xlate: forwarded write beside a waiting register write");
    svc_reqs.delete();
    seal_beats.delete();
    seal_descs.delete();
    seal_cycles.delete();
    svc_rxp_ready = 1'b0;
    send_tlp(mwr32(32'h0000_0010, 2, 4'hF, 4'hF), 3'd0, 0, 2);
    send_tlp(mwr32(32'hF001_2500, 16, 4'hF, 4'hF), 3'd1, 0, 16);
    idle(10);
    check(seal_beats.size() == 6, "marker and forwarded write pass the waiting request");
    svc_rxp_ready = 1'b1;
    idle(4);
    check(svc_reqs.size() == 1, "one register request");
    if (svc_reqs.size() == 1) begin
      check(svc_reqs[0].write && svc_reqs[0].data == 64'hD000_0001_D000_0000,
            "waiting register write keeps its data");
    end

    // Fill the UR queue while TX holds it, as it does while the posted writes of the other side
    // wait, and check that a posted write still passes
    $display("tb_gva_rx_xlate: posted write passes a full UR queue");
    seal_beats.delete();
    seal_descs.delete();
    ur_cpls.delete();
    ur_cycles.delete();
    nph_count = nph_released;
    npd_count = npd_released;
    txo_rxp_cpl_ready = 1'b0;
    for (int index = 0; index < 15; index++) begin
      send_tlp(mrd32(32'h0000_1000 + 32'(4 * index), 1, 8'(8'h60 + index), 4'hF, 4'h0), 3'd3, 0, 0);
    end
    send_tlp(iowr(32'h0000_2000, 8'h6F), 3'd3, 0, 1);
    send_tlp(mwr32(32'hF001_2600, 16, 4'hF, 4'hF), 3'd1, 0, 16);
    idle(10);
    check(u_rx_parse.u_route.u_ur_queue.count == 5'd16, "UR queue full");
    check(seal_beats.size() == 5 && !seal_descs[0].marker, "posted write passes the full UR queue");
    check(ur_cpls.size() == 0, "no UR completion leaves while TX holds them");
    check(nph_released == nph_count, "held UR completions keep their NPH");
    check(npd_released == npd_count + 1, "NPD of the refused write released at once");
    txo_rxp_cpl_ready = 1'b1;
    idle(40);
    check(ur_cpls.size() == 16, $sformatf("%0d of 16 UR completions leave", ur_cpls.size()));
    for (int index = 0; index < ur_cpls.size(); index++) begin
      check(
          ur_cpls[index].hdr.status == CPL_UR && ur_cpls[index].hdr.tag == 8'(8'h60 + index)
                && ur_cpls[index].hdr.byte_count == 12'd4 && ur_cpls[index].stamp == 12'h123
                && ur_cpls[index].hdr.lower_addr == ((index < 15) ? 7'(4 * index) : 7'd0),
          $sformatf("UR completion %0d in order with its fields", index));
    end
    check(ur_cycles.size() == 16 && ur_cycles[15] - ur_cycles[0] == 15,
          "UR completions leave back to back");
    check(nph_released == nph_count + 16, "NPH released as each UR completion leaves");

    // Engine requests
    begin : engine_requests
      refusal_t expected_refusals[$];
      logic [7:0] expected_tags[$];
      int events_before;
      int pd_count;
      int sop_index;
      int copy_count;
      int ctl_count;
      gva_error_log_t error_before;
      gva_desc_t sops[$];
      localparam logic [63:0] SEALED_BASE = 64'h0000_0042_1111_0000;

      // Program sealed segments, with the requester check on, since engine requests skip it
      $display("tb_gva_rx_xlate: engine spill writes to a sealed segment");
      table_write(TABLE_SEGMENT_CTL, 6, 32'h0000_020F);
      table_write(TABLE_SEGMENT_BASE_LO, 6, SEALED_BASE[31:0]);
      table_write(TABLE_SEGMENT_BASE_HI, 6, SEALED_BASE[63:32]);
      table_write(TABLE_SEGMENT_CTL, 7, 32'h0000_0107);
      table_write(TABLE_SEGMENT_CTL, 10, 32'h0000_010B);
      table_write(TABLE_REQUESTER, 3, 32'h0003_0100);
      @(negedge clk);
      cfg.requester_check = 1'b1;
      seal_beats.delete();
      seal_descs.delete();
      seal_cycles.delete();
      ph_count = ph_released;
      pd_count = pd_released;
      events_before = events_total();
      pnum_expected = int'(rxp_pnum_next);
      send_copy_tlp(copy_mwr(64'h0000_C000, 64, 8'h81, 4'hF, 4'hF), 64);
      send_copy_tlp(copy_mwr(64'h0000_C100, 64, 8'h82, 4'hF, 4'hF), 64);
      idle(10);
      check(seal_beats.size() == 34, $sformatf(
            "two spill writes give %0d of 34 posted beats", seal_beats.size()));
      if (seal_beats.size() == 34) begin
        desc = seal_descs[0];
        check(desc.internal && !desc.marker && desc.sealed && desc.verdict == VERDICT_SEALED,
              "spill write passes as a sealed engine write");
        check(desc.segment == 6'd6 && desc.context_id == 4'd2 && desc.window == WIN_LUT,
              "spill write segment, context and window");
        check(desc.hdr.address == 62'(SEALED_BASE >> 2) && desc.record_index == 32'h0000_00C0,
              "spill write address and record index");
        check(desc.hdr.tag == 8'h81 && desc.pnum == 12'(pnum_expected) && desc.last,
              "spill write keeps its tag and takes the next number");
        check(
            seal_descs[17].internal && seal_descs[17].hdr.tag == 8'h82
              && seal_descs[17].pnum == 12'(pnum_expected + 1)
              && seal_descs[17].record_index == 32'h0000_00C1,
            "second spill write numbered next");
        check(
            seal_beats[1].data[31:0] == 32'hC000_0000 && seal_beats[16].eop
              && !seal_beats[16].nullify,
            "spill payload passes whole");
      end
      check(int'(rxp_pnum_next) == pnum_expected + 2, "spill writes are numbered");
      check(ph_released == ph_count && pd_released == pd_count, "no credit returned for spills");
      check(events_total() == events_before && refusals.size() == 0, "spill writes not counted");

      // Controller and engine writes offered together take turns at TLP boundaries
      $display("tb_gva_rx_xlate: engine and controller writes merged in turn");
      seal_beats.delete();
      seal_descs.delete();
      random_stall  = 1'b1;
      pnum_expected = int'(rxp_pnum_next);
      ph_count      = ph_released;
      pd_count      = pd_released;
      fork
        for (int index = 0; index < 3; index++) begin
          send_tlp(mwr32(32'hF001_3000 + 32'(index * 64), 16, 4'hF, 4'hF), 3'd1, 0, 16);
        end
        for (int index = 0; index < 3; index++) begin
          send_copy_tlp(copy_mwr(64'h0000_C200 + 64'(index * 256), 64, 8'(8'h83 + index), 4'hF, 4'hF
                        ), 64);
        end
      join
      idle(60);
      random_stall = 1'b0;
      idle(4);
      sops.delete();
      for (int index = 0; index < seal_descs.size(); index++) begin
        if (seal_beats[index].sop) sops.push_back(seal_descs[index]);
      end
      check(sops.size() == 6, $sformatf("%0d of 6 merged writes leave", sops.size()));
      copy_count = 0;
      ctl_count  = 0;
      for (int index = 0; index < sops.size(); index++) begin
        check(sops[index].pnum == 12'(pnum_expected + index), $sformatf(
              "merged write %0d numbered in order", index));
        if (index > 0) begin
          check(sops[index].internal != sops[index-1].internal, $sformatf(
                "merged write %0d from the other source", index));
        end
        if (sops[index].internal) begin
          check(sops[index].hdr.tag == 8'(8'h83 + copy_count), "engine writes keep their order");
          copy_count++;
        end else begin
          check(sops[index].hdr.address == 62'(64'h0000_00AB_CDE1_3000 >> 2) + 62'(ctl_count * 16),
                "controller writes keep their order");
          ctl_count++;
        end
      end
      check(ph_released == ph_count + 3 && pd_released == pd_count + 12,
            "credits returned for the controller writes only");

      // Every refusal is reported with its tag, and a refused write retires its number
      $display("tb_gva_rx_xlate: engine refusals");
      seal_beats.delete();
      seal_descs.delete();
      refusals.delete();
      npt_descs.delete();
      ur_count = ur_cpls.size();
      events_before = events_total();
      error_before = last_error;
      ph_count = ph_released;
      pd_count = pd_released;
      nph_count = nph_released;
      npd_count = npd_released;
      pnum_expected = int'(rxp_pnum_next);
      send_copy_tlp(copy_mwr(64'h0000_A000, 64, 8'h90, 4'hF, 4'hF), 64);
      expected_refusals.push_back('{tag: 8'h90, verdict: VERDICT_NOT_SEALED, write: 1'b1});
      send_copy_tlp(copy_mwr(64'h0001_2000, 64, 8'h91, 4'hF, 4'hF), 64);
      expected_refusals.push_back('{tag: 8'h91, verdict: VERDICT_SEGMENT_MISS, write: 1'b1});
      send_copy_tlp(copy_mwr(64'h0000_E000, 64, 8'h92, 4'hF, 4'hF), 64);
      expected_refusals.push_back('{tag: 8'h92, verdict: VERDICT_ACCESS_DENIED, write: 1'b1});
      send_copy_tlp(copy_mwr(64'h0008_0000, 64, 8'h93, 4'hF, 4'hF), 64);
      expected_refusals.push_back('{tag: 8'h93, verdict: VERDICT_WINDOW_MISS, write: 1'b1});
      send_copy_tlp(copy_mwr(64'h0000_C080, 64, 8'h94, 4'hF, 4'hF), 64);
      expected_refusals.push_back('{tag: 8'h94, verdict: VERDICT_MALFORMED, write: 1'b1});
      send_copy_tlp(copy_mwr(64'h0000_C000, 4, 8'h95, 4'h7, 4'hF), 4);
      expected_refusals.push_back('{tag: 8'h95, verdict: VERDICT_MALFORMED, write: 1'b1});
      send_copy_tlp(copy_mwr(64'h0000_C000, 128, 8'h96, 4'hF, 4'hF), 128);
      expected_refusals.push_back('{tag: 8'h96, verdict: VERDICT_MALFORMED, write: 1'b1});
      send_copy_tlp({96'd0, 8'h30, 14'd0, 10'd0} | (128'h99 << 40), 0);
      expected_refusals.push_back('{tag: 8'h99, verdict: VERDICT_UNSUPPORTED, write: 1'b0});
      send_copy_tlp(copy_mrd(64'h0001_4000, 16, 8'h9A), 0);
      expected_refusals.push_back('{tag: 8'h9A, verdict: VERDICT_ACCESS_DENIED, write: 1'b0});
      send_copy_tlp(copy_mrd(64'h0000_A000, 16, 8'h9B), 0);
      expected_refusals.push_back('{tag: 8'h9B, verdict: VERDICT_NOT_SEALED, write: 1'b0});
      send_copy_tlp(copy_mrd(64'h0008_0040, 16, 8'h9C), 0);
      expected_refusals.push_back('{tag: 8'h9C, verdict: VERDICT_WINDOW_MISS, write: 1'b0});
      send_copy_tlp(copy_mrd(64'h0001_2000, 16, 8'h9D), 0);
      expected_refusals.push_back('{tag: 8'h9D, verdict: VERDICT_SEGMENT_MISS, write: 1'b0});
      idle(6);
      cfg.lut_enable = 1'b0;
      send_copy_tlp(copy_mwr(64'h0000_C000, 64, 8'h9E, 4'hF, 4'hF), 64);
      expected_refusals.push_back('{tag: 8'h9E, verdict: VERDICT_WINDOW_MISS, write: 1'b1});
      idle(6);
      cfg.lut_enable = 1'b1;
      peer_status.bus_master_enable = 1'b0;
      idle(2);
      send_copy_tlp(copy_mwr(64'h0000_C000, 64, 8'h9F, 4'hF, 4'hF), 64);
      expected_refusals.push_back('{tag: 8'h9F, verdict: VERDICT_UNSUPPORTED, write: 1'b1});
      send_copy_tlp(copy_mrd(64'h0000_C000, 16, 8'hA0), 0);
      expected_refusals.push_back('{tag: 8'hA0, verdict: VERDICT_UNSUPPORTED, write: 1'b0});
      idle(6);
      peer_status.bus_master_enable = 1'b1;
      idle(10);
      check(refusals.size() == expected_refusals.size(), $sformatf(
            "%0d of %0d refusals reported", refusals.size(), expected_refusals.size()));
      for (int index = 0; index < expected_refusals.size(); index++) begin
        if (index < refusals.size()) begin
          check(refusals[index] == expected_refusals[index], $sformatf(
                "refusal of tag %h: got tag %h verdict %0d write %0b",
                expected_refusals[index].tag,
                refusals[index].tag,
                refusals[index].verdict,
                refusals[index].write
                ));
        end
      end
      check(seal_descs.size() == 10, $sformatf(
            "%0d of 10 refused posted TLPs leave markers", seal_descs.size()));
      for (int index = 0; index < seal_descs.size(); index++) begin
        check(
            seal_beats[index].sop && seal_beats[index].eop && seal_descs[index].marker
              && !seal_descs[index].internal && seal_descs[index].pnum == 12'(pnum_expected + index),
            $sformatf("refused posted TLP %0d retires its number with a marker", index));
      end
      check(npt_descs.size() == 0 && ur_cpls.size() == ur_count, "no read and no UR for refusals");
      check(events_total() == events_before && last_error == error_before,
            "refusals neither counted nor logged");
      check(
          ph_released == ph_count && pd_released == pd_count && nph_released == nph_count
            && npd_released == npd_count,
          "no credit returned for refusals");

      // At max payload 128 the record size still bounds engine writes
      $display("tb_gva_rx_xlate: record size check at max payload 128");
      seal_beats.delete();
      seal_descs.delete();
      refusals.delete();
      malformed_count = event_counts[EVENT_MALFORMED];
      ctl_status.max_payload = SIZE_128;
      idle(2);
      send_copy_tlp(copy_mwr(64'h0000_C300, 64, 8'hA1, 4'hF, 4'hF), 64);
      send_tlp(mwr32(32'hF001_4000, 64, 4'hF, 4'hF), 3'd1, 0, 64);
      send_copy_tlp(copy_mwr(64'h0000_C480, 32, 8'hA2, 4'hF, 4'hF), 32);
      idle(10);
      check(seal_descs.size() == 17 + 1 + 9, $sformatf(
            "%0d of 27 posted transfers", seal_descs.size()));
      if (seal_descs.size() == 27) begin
        check(seal_descs[0].internal && !seal_descs[0].marker && seal_descs[0].hdr.tag == 8'hA1,
              "256-byte spill write passes at max payload 128");
        check(seal_descs[17].marker && !seal_descs[17].internal,
              "256-byte controller write refused at max payload 128");
        check(
            seal_descs[18].internal && !seal_descs[18].marker && seal_descs[18].hdr.tag == 8'hA2
              && seal_descs[18].record_index == 32'h0000_00C4,
            "half-record spill write passes");
      end
      check(event_counts[EVENT_MALFORMED] == malformed_count + 1 && refusals.size() == 0,
            "only the controller write counted as malformed");
      ctl_status.max_payload = SIZE_512;

      // Engine reads hold two entries of their own and leave in turn with controller reads
      $display("tb_gva_rx_xlate: engine fill reads beside controller reads");
      npt_descs.delete();
      nph_count = nph_released;
      copy_count = copy_sops_taken;
      npt_rxp_ready = 1'b0;
      fork
        for (int index = 0; index < 3; index++) begin
          send_copy_tlp(copy_mrd(64'h0000_C000 + 64'(index * 4096 % 8192), 0, 8'(8'hA8 + index)),
                        0);
        end
        begin
          idle(2);
          for (int index = 0; index < 4; index++) begin
            send_tlp(mrd32(32'hF000_0100 + 32'(index * 64), 16, 8'(8'h70 + index), 4'hF, 4'hF),
                     3'd1, 0, 0);
          end
        end
      join_none
      idle(40);
      check(copy_sops_taken == copy_count + 2 && copy_rxp_valid && !rxp_copy_ready,
            "third engine read waits for an engine entry");
      check(sop_in_cycles.size() > 0 && !ctl_rxp_valid, "controller reads pass the waiting one");
      npt_rxp_ready = 1'b1;
      wait fork;
      idle(20);
      check(npt_descs.size() == 7, $sformatf("%0d of 7 reads leave", npt_descs.size()));
      if (npt_descs.size() == 7) begin
        check(
            npt_descs[0].internal && !npt_descs[1].internal && npt_descs[2].internal
              && !npt_descs[3].internal,
            "the two queues leave in turn");
      end
      copy_count = 0;
      ctl_count  = 0;
      foreach (npt_descs[index]) begin
        if (npt_descs[index].internal) begin
          check(
              npt_descs[index].hdr.tag == 8'(8'hA8 + copy_count)
                && npt_descs[index].verdict == VERDICT_SEALED && npt_descs[index].sealed
                && npt_descs[index].segment == 6'd6 && npt_descs[index].hdr.length_dw == 10'd0
                && npt_descs[index].hdr.address == 62'(SEALED_BASE >> 2)
                    + 62'((copy_count * 4096 % 8192) / 4),
              $sformatf("engine read %0d in order with its fields", copy_count));
          copy_count++;
        end else begin
          check(npt_descs[index].hdr.tag == 8'(8'h70 + ctl_count), $sformatf(
                "controller read %0d in order", ctl_count));
          ctl_count++;
        end
      end
      check(copy_count == 3 && ctl_count == 4, "three engine and four controller reads");
      check(nph_released == nph_count + 4, "NPH returned for the controller reads only");
      cfg.requester_check = 1'b0;
    end

    $display("tb_gva_rx_xlate: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_gva_rx_xlate: failures");
    end
    $finish;
  end

endmodule
