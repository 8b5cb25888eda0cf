// Sealed-path context registers testbench
module tb_gva_seal_ctx #(
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS
);
  import gva_pkg::*;
  import gva_seal_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RESPONSE_CYCLES = 8;
  localparam int unsigned COUNT_MAX = 16'hFFFF;
  localparam int unsigned FAILS_MAX = 8'hFF;
  localparam int unsigned FREE_COUNT_W = $clog2(NUM_HOLD_BUFFERS) + 1;
  localparam int unsigned CONTEXT_BLOCKS = 32;

  // Per-context offsets inside one block
  localparam logic [13:0] CONTEXT_BLOCK = 14'h2800;
  localparam logic [13:0] MARK_LO = 14'h00;
  localparam logic [13:0] MARK_HI = 14'h04;
  localparam logic [13:0] REPLAY_STATUS = 14'h08;
  localparam logic [13:0] DROP_COUNT = 14'h10;
  localparam logic [13:0] TAG_FAIL_COUNT = 14'h14;
  localparam logic [13:0] REPLAY_COUNT = 14'h18;
  localparam logic [13:0] QUARANTINE_FAILS = 14'h1C;
  localparam logic [13:0] HOLD_TIMEOUT = 14'h6A0;
  localparam logic [13:0] QUARANTINE_THRESHOLD = 14'h6A4;
  localparam logic [13:0] QUARANTINE_STATUS = 14'h6A8;
  localparam logic [13:0] HOLD_STATUS = 14'h6AC;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  // Design ports
  logic                               sec_valid;
  gva_sec_req_t                       sec_req;
  logic                               rsp_valid;
  logic            [            31:0] rsp_data;
  gva_sec_events_t                    sec_events;
  gva_ctx_event_t                     out_event;
  gva_ctx_event_t                     inb_event;
  logic            [NUM_CONTEXTS-1:0] quarantined;
  logic            [            15:0] hold_timeout_us;
  logic            [FREE_COUNT_W-1:0] free_buffers;
  logic                               mark_valid;
  context_t                           mark_context;
  record_counter_t                    mark_value;
  context_t                           read_context;
  record_counter_t                    read_mark;
  logic                               read_fresh;
  logic                               read_seen;

  gva_seal_ctx #(
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .svc_sec_valid(sec_valid),
      .svc_sec_req(sec_req),
      .seal_svc_rsp_valid(rsp_valid),
      .seal_svc_rdata(rsp_data),
      .ctx_svc_sec_events(sec_events),
      .out_ctx_event(out_event),
      .inb_ctx_event(inb_event),
      .rd_ctx_event('0),
      .ctx_rd_event_ready(),
      .ctx_quarantined(quarantined),
      .ctx_hold_timeout_us(hold_timeout_us),
      .inb_ctx_free_buffers(free_buffers),
      .ctx_inb_mark_valid(mark_valid),
      .ctx_inb_mark_context(mark_context),
      .ctx_inb_mark(mark_value),
      .ctx_inb_read_context(read_context),
      .inb_ctx_read_mark(read_mark),
      .inb_ctx_read_fresh(read_fresh),
      .inb_ctx_read_seen(read_seen)
  );

  // Result bookkeeping
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_gva_seal_ctx: FAIL %s (cycle %0d)", what, cycle);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_gva_seal_ctx: watchdog expired");
  end

  // Inbound stage model: raise-only mark restore, read one cycle later. The mark read is stale,
  // with a wrong word, for one cycle at a time, at random.
  record_counter_t inbound_mark          [NUM_CONTEXTS];
  bit              inbound_seen          [NUM_CONTEXTS];
  record_counter_t expected_mark;
  context_t        expected_mark_context;
  int unsigned     mark_pulses = 0;
  int unsigned     stale_reads = 0;

  always @(posedge clk) begin
    if (stale_reads < 1 && $urandom_range(3) == 0) begin
      read_fresh <= 1'b0;
      read_mark  <= ~inbound_mark[read_context];
      stale_reads <= stale_reads + 1;
    end else begin
      read_fresh <= 1'b1;
      read_mark  <= inbound_mark[read_context];
      stale_reads <= 0;
    end
    read_seen <= inbound_seen[read_context];
    if (rst_n && mark_valid) begin
      mark_pulses++;
      check(mark_context == expected_mark_context && mark_value == expected_mark, $sformatf(
            "mark restore context %0d value 0x%016h, expected %0d 0x%016h",
            mark_context,
            mark_value,
            expected_mark_context,
            expected_mark
            ));
      if (!inbound_seen[mark_context] || mark_value > inbound_mark[mark_context]) begin
        inbound_mark[mark_context] = mark_value;
      end
      inbound_seen[mark_context] = 1'b1;
    end
  end

  // Reference model of the counts and the quarantine
  int unsigned        model_drop           [NUM_CONTEXTS];
  int unsigned        model_tag_fail       [NUM_CONTEXTS];
  int unsigned        model_replay         [NUM_CONTEXTS];
  int unsigned        model_fails          [NUM_CONTEXTS];
  bit                 model_quarantined    [NUM_CONTEXTS];
  int unsigned        model_threshold = 16;
  int unsigned        model_entries = 0;
  int unsigned        seen_entries = 0;

  // Register writes take effect in the cycle after the request
  int unsigned        apply_cycle = 0;
  bit                 apply_pending = 1'b0;
  logic        [13:0] apply_offset;
  logic        [31:0] apply_data;
  logic        [ 3:0] apply_enable;

  function automatic int unsigned saturate(int unsigned value, int unsigned limit);
    return (value > limit) ? limit : value;
  endfunction

  function automatic void model_write(logic [13:0] offset, logic [31:0] data, logic [3:0] enable);
    int unsigned context_index;
    if (enable == '0) return;
    if (offset == QUARANTINE_THRESHOLD && enable[0]) model_threshold = data[7:0];
    if (offset == QUARANTINE_STATUS) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (data[c] && enable[c/8]) begin
          model_quarantined[c] = 1'b0;
          model_fails[c] = 0;
        end
      end
    end
    if (offset >= CONTEXT_BLOCK && offset < CONTEXT_BLOCK + 14'(64 * NUM_CONTEXTS)) begin
      context_index = int'(offset[10:6]);
      case (offset[5:0])
        DROP_COUNT[5:0]: model_drop[context_index] = 0;
        TAG_FAIL_COUNT[5:0]: model_tag_fail[context_index] = 0;
        REPLAY_COUNT[5:0]: model_replay[context_index] = 0;
        default: ;
      endcase
    end
  endfunction

  function automatic void model_event(gva_ctx_event_t value);
    int unsigned c;
    if (!value.valid) return;
    c = int'(value.context_id);
    case (value.kind)
      CTX_EVENT_DROP: model_drop[c] = saturate(model_drop[c] + 1, COUNT_MAX);
      CTX_EVENT_REPLAY: model_replay[c] = saturate(model_replay[c] + 1, COUNT_MAX);
      CTX_EVENT_TAG_FAIL: begin
        model_tag_fail[c] = saturate(model_tag_fail[c] + 1, COUNT_MAX);
        model_fails[c] = saturate(model_fails[c] + 1, FAILS_MAX);
        if (model_threshold != 0 && model_fails[c] >= model_threshold && !model_quarantined[c]) begin
          model_quarantined[c] = 1'b1;
          model_entries++;
        end
      end
      default: ;
    endcase
  endfunction

  // Apply a write, then the events of the same cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (apply_pending && apply_cycle == cycle) begin
        model_write(apply_offset, apply_data, apply_enable);
        apply_pending = 1'b0;
      end
      model_event(out_event);
      model_event(inb_event);
      if (sec_events.quarantine_entered) seen_entries++;
    end
  end

  // Register access with response timing checks
  int unsigned responses = 0;

  logic [31:0] rsp_taken;

  // Take the read data with the response, as the service block does
  always @(posedge clk) begin
    if (rst_n && rsp_valid) begin
      responses++;
      rsp_taken = rsp_data;
    end
  end

  task automatic access (bit write, logic [13:0] offset, logic [31:0] data, logic [3:0] enable,
                         output logic [31:0] read_data, input bit owned = 1'b1);
    int unsigned start;
    int unsigned waited;
    @(negedge clk);
    sec_valid = 1'b1;
    sec_req.write = write;
    sec_req.dw_addr = offset[13:2];
    sec_req.byte_enable = enable;
    sec_req.data = data;
    if (write) begin
      apply_pending = 1'b1;
      apply_cycle = cycle + 1;
      apply_offset = offset;
      apply_data = data;
      apply_enable = enable;
    end
    start = responses;
    @(negedge clk);
    sec_valid = 1'b0;
    sec_req = '0;
    waited = 1;
    while (responses == start && waited < RESPONSE_CYCLES + 4) begin
      @(negedge clk);
      waited++;
    end
    read_data = rsp_taken;
    if (owned) begin
      check(responses == start + 1 && waited <= RESPONSE_CYCLES, $sformatf(
            "offset 0x%04h: %0d responses after %0d cycles", offset, responses - start, waited));
    end else begin
      apply_pending = 1'b0;
      check(responses == start, $sformatf("offset 0x%04h answered though not owned", offset));
    end
    repeat (2) @(negedge clk);
    check(responses == start + int'(owned), $sformatf("offset 0x%04h answered twice", offset));
  endtask

  task automatic write_reg(logic [13:0] offset, logic [31:0] data, logic [3:0] enable = 4'hF);
    logic [31:0] unused;
    access (1'b1, offset, data, enable, unused);
  endtask

  task automatic expect_reg(logic [13:0] offset, logic [31:0] expected, string what);
    logic [31:0] data;
    access (1'b0, offset, '0, 4'hF, data);
    check(data === expected, $sformatf(
          "%s: offset 0x%04h read 0x%08h, expected 0x%08h", what, offset, data, expected));
  endtask

  function automatic logic [13:0] context_offset(int unsigned c, logic [13:0] word);
    return CONTEXT_BLOCK + 14'(64 * c) + word;
  endfunction

  // Fold the fixed contexts of the directed tests into the contexts that exist
  function automatic int unsigned ctx(int unsigned c);
    return c % NUM_CONTEXTS;
  endfunction

  // Compare every count of every context while no event is in flight
  task automatic expect_counts(string what);
    repeat (4) @(negedge clk);
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      expect_reg(context_offset(c, DROP_COUNT), model_drop[c], $sformatf("%s drop %0d", what, c));
      expect_reg(context_offset(c, TAG_FAIL_COUNT), model_tag_fail[c], $sformatf(
                 "%s tag fail %0d", what, c));
      expect_reg(context_offset(c, REPLAY_COUNT), model_replay[c], $sformatf(
                 "%s replay %0d", what, c));
      expect_reg(context_offset(c, QUARANTINE_FAILS), model_fails[c], $sformatf(
                 "%s quarantine fails %0d", what, c));
    end
    begin
      logic [NUM_CONTEXTS-1:0] expected;
      for (int c = 0; c < NUM_CONTEXTS; c++) expected[c] = model_quarantined[c];
      check(quarantined == expected, $sformatf(
            "%s quarantined 0x%04h, expected 0x%04h", what, quarantined, expected));
      expect_reg(QUARANTINE_STATUS, 32'(expected), {what, " QUARANTINE_STATUS"});
      check(seen_entries == model_entries, $sformatf(
            "%s quarantine events %0d, expected %0d", what, seen_entries, model_entries));
    end
  endtask

  // Event traffic
  bit          traffic_on = 1'b0;
  int unsigned traffic_percent = 80;
  int unsigned traffic_contexts = (NUM_CONTEXTS < 4) ? NUM_CONTEXTS : 4;
  bit          traffic_tag_fails = 1'b1;

  function automatic gva_ctx_event_t random_event(bit inbound);
    gva_ctx_event_t value;
    value = '0;
    if ($urandom_range(99, 0) < traffic_percent) begin
      value.valid = 1'b1;
      value.context_id = context_t'($urandom_range(traffic_contexts - 1, 0));
      if (inbound) begin
        case ($urandom_range(
            2, 0
        ))
          0: value.kind = CTX_EVENT_DROP;
          1: value.kind = traffic_tag_fails ? CTX_EVENT_TAG_FAIL : CTX_EVENT_REPLAY;
          default: value.kind = CTX_EVENT_REPLAY;
        endcase
      end else begin
        value.kind = CTX_EVENT_DROP;
      end
    end
    return value;
  endfunction

  always @(negedge clk) begin
    if (traffic_on) begin
      out_event <= random_event(1'b0);
      inb_event <= random_event(1'b1);
    end
  end

  task automatic quiet();
    traffic_on = 1'b0;
    @(negedge clk);
    out_event = '0;
    inb_event = '0;
    repeat (4) @(negedge clk);
  endtask

  task automatic pulse(bit inbound, int unsigned context_index, ctx_event_e kind);
    gva_ctx_event_t value;
    value = '0;
    value.valid = 1'b1;
    value.context_id = context_t'(context_index);
    value.kind = kind;
    if (inbound) inb_event = value;
    else out_event = value;
  endtask

  // Tests
  task automatic test_reset_values();
    $display("tb_gva_seal_ctx: reset values");
    expect_reg(HOLD_TIMEOUT, 32'd1000, "HOLD_TIMEOUT reset");
    expect_reg(QUARANTINE_THRESHOLD, 32'd16, "QUARANTINE_THRESHOLD reset");
    expect_reg(QUARANTINE_STATUS, 32'd0, "QUARANTINE_STATUS reset");
    expect_reg(HOLD_STATUS, 32'(NUM_HOLD_BUFFERS), "HOLD_STATUS");
    check(hold_timeout_us == 16'd1000, "hold timeout output at reset");
    expect_counts("after reset");
  endtask

  task automatic test_settings();
    $display("tb_gva_seal_ctx: settings");
    write_reg(HOLD_TIMEOUT, 32'hABCD_1234);
    expect_reg(HOLD_TIMEOUT, 32'h0000_1234, "HOLD_TIMEOUT width");
    check(hold_timeout_us == 16'h1234, "hold timeout output");
    write_reg(HOLD_TIMEOUT, 32'h0000_5600, 4'h2);
    expect_reg(HOLD_TIMEOUT, 32'h0000_5634, "HOLD_TIMEOUT byte write");
    write_reg(QUARANTINE_THRESHOLD, 32'h0000_0105);
    expect_reg(QUARANTINE_THRESHOLD, 32'h0000_0005, "QUARANTINE_THRESHOLD width");
    write_reg(QUARANTINE_THRESHOLD, 32'd16);
    free_buffers = FREE_COUNT_W'(NUM_HOLD_BUFFERS - 1);
    expect_reg(HOLD_STATUS, 32'(NUM_HOLD_BUFFERS - 1), "HOLD_STATUS follows the stage");
    free_buffers = FREE_COUNT_W'(NUM_HOLD_BUFFERS);
    write_reg(HOLD_STATUS, 32'hFFFF_FFFF);
    expect_reg(HOLD_STATUS, 32'(NUM_HOLD_BUFFERS), "HOLD_STATUS is read-only");
    expect_reg(14'h6B0, 32'd0, "undefined global offset");
    expect_reg(14'h2C10, 32'd0, "block past the last context");
    write_reg(14'h2C10, 32'hFFFF_FFFF);
  endtask

  task automatic test_ignored();
    logic [31:0] data;
    $display("tb_gva_seal_ctx: requests of other owners");
    access (1'b0, 14'h640, '0, 4'hF, data, 1'b0);
    access (1'b1, 14'h69C, 32'hFFFF_FFFF, 4'hF, data, 1'b0);
    access (1'b0, 14'h2000, '0, 4'hF, data, 1'b0);
    access (1'b1, 14'h27FC, 32'hFFFF_FFFF, 4'hF, data, 1'b0);
  endtask

  // Write and read every word of every block of a context that does not exist, and check that
  // each access is answered, reads zero and changes nothing
  task automatic test_absent_contexts();
    int unsigned restores;
    $display("tb_gva_seal_ctx: blocks of contexts %0d to %0d", NUM_CONTEXTS, CONTEXT_BLOCKS - 1);
    restores = mark_pulses;
    for (int unsigned c = NUM_CONTEXTS; c < CONTEXT_BLOCKS; c++) begin
      for (int unsigned word = 0; word < 64; word += 4) begin
        write_reg(context_offset(c, 14'(word)), 32'hFFFF_FFFF);
        expect_reg(context_offset(c, 14'(word)), 32'd0, $sformatf("absent context %0d", c));
      end
    end
    check(mark_pulses == restores, "no mark restore from an absent context");
    expect_reg(HOLD_TIMEOUT, 32'(hold_timeout_us), "global register after absent contexts");
    expect_counts("after absent contexts");
  endtask

  task automatic test_marks();
    $display("tb_gva_seal_ctx: anti-replay marks");
    expect_reg(context_offset(ctx(3), REPLAY_STATUS), 32'd0, "nothing seen after reset");
    write_reg(context_offset(ctx(3), MARK_LO), 32'h8765_4321);
    check(mark_pulses == 0, "a low write is held");
    expected_mark = 64'h0000_0012_8765_4321;
    expected_mark_context = context_t'(ctx(3));
    write_reg(context_offset(ctx(3), MARK_HI), 32'h0000_0012);
    check(mark_pulses == 1, "a high write restores the mark");
    expect_reg(context_offset(ctx(3), MARK_LO), 32'h8765_4321, "MARK_LO read back");
    expect_reg(context_offset(ctx(3), MARK_HI), 32'h0000_0012, "MARK_HI read back");
    expect_reg(context_offset(ctx(3), REPLAY_STATUS), 32'd1, "REPLAY_STATUS after restore");
    expect_reg(context_offset(ctx(4), REPLAY_STATUS), 32'd0, "other context untouched");
    write_reg(context_offset(ctx(9), MARK_LO), 32'h0000_00AA, 4'h1);
    expected_mark = 64'hCC00_0000_8765_43AA;
    expected_mark_context = context_t'(ctx(9));
    write_reg(context_offset(ctx(9), MARK_HI), 32'hCCDD_EEFF, 4'h8);
    check(mark_pulses == 2, "a byte write of the high half restores");
    expect_reg(context_offset(ctx(9), MARK_HI), 32'hCC00_0000, "byte write of MARK_HI");
    write_reg(context_offset(ctx(9), MARK_HI), 32'hFFFF_FFFF, 4'h0);
    check(mark_pulses == 2, "a write without byte enables does nothing");

    // Restore and read back random contexts while mark reads go stale
    for (int round = 0; round < 48; round++) begin
      int unsigned     c;
      int unsigned     restores;
      record_counter_t value;
      c = $urandom_range(NUM_CONTEXTS - 1);
      value = {$urandom(), $urandom()};
      restores = mark_pulses;
      write_reg(context_offset(c, MARK_LO), value[31:0]);
      expected_mark = value;
      expected_mark_context = context_t'(c);
      write_reg(context_offset(c, MARK_HI), value[63:32]);
      check(mark_pulses == restores + 1, "one restore per high write");
      expect_reg(context_offset(c, MARK_LO), inbound_mark[c][31:0], "MARK_LO read back");
      expect_reg(context_offset(c, MARK_HI), inbound_mark[c][63:32], "MARK_HI read back");
    end
  endtask

  task automatic test_back_to_back();
    $display("tb_gva_seal_ctx: back-to-back events of one context");
    for (int round = 0; round < 3; round++) begin
      @(negedge clk);
      pulse(1'b1, ctx(5), CTX_EVENT_DROP);
      pulse(1'b0, ctx(5), CTX_EVENT_DROP);
      @(negedge clk);
      pulse(1'b1, ctx(5), CTX_EVENT_REPLAY);
      pulse(1'b0, ctx(6), CTX_EVENT_DROP);
      @(negedge clk);
      pulse(1'b1, ctx(5), CTX_EVENT_DROP);
      pulse(1'b0, ctx(5), CTX_EVENT_DROP);
      @(negedge clk);
      pulse(1'b1, ctx(6), CTX_EVENT_REPLAY);
      out_event = '0;
      @(negedge clk);
      pulse(1'b1, ctx(5), CTX_EVENT_REPLAY);
      @(negedge clk);
      inb_event = '0;
    end
    expect_counts("back to back");
  endtask

  task automatic test_random_traffic(int unsigned rounds);
    logic [31:0] data;
    $display("tb_gva_seal_ctx: random traffic with reads and clears");
    write_reg(QUARANTINE_THRESHOLD, 32'd0);
    for (int round = 0; round < rounds; round++) begin
      traffic_contexts = (round % 2 == 0) ? ((NUM_CONTEXTS < 3) ? NUM_CONTEXTS : 3) : NUM_CONTEXTS;
      traffic_percent = 50 + 10 * (round % 6);
      traffic_on = 1'b1;
      for (int access_index = 0; access_index < 24; access_index++) begin
        int unsigned c;
        int unsigned low;
        int unsigned high;
        c = $urandom_range(traffic_contexts - 1, 0);
        case ($urandom_range(
            4, 0
        ))
          0: write_reg(context_offset(c, DROP_COUNT), 32'd0, 4'(1 << $urandom_range(3, 0)));
          1: write_reg(context_offset(c, TAG_FAIL_COUNT), 32'd0);
          2: write_reg(context_offset(c, REPLAY_COUNT), 32'd0);
          3: write_reg(QUARANTINE_STATUS, 32'(1 << c));
          default: begin
            // A read during traffic returns a value between the request and the response
            low = model_drop[c];
            access (1'b0, context_offset(c, DROP_COUNT), '0, 4'hF, data);
            high = model_drop[c];
            check(data >= low && data <= high, $sformatf(
                  "drop %0d read %0d during traffic, expected %0d to %0d", c, data, low, high));
          end
        endcase
      end
      quiet();
      expect_counts($sformatf("round %0d", round));
    end
    write_reg(QUARANTINE_THRESHOLD, 32'd16);
  endtask

  task automatic test_clear_collision();
    $display("tb_gva_seal_ctx: clear and event in one cycle");
    for (int variant = 0; variant < 4; variant++) begin
      @(negedge clk);
      pulse(1'b1, ctx(2), CTX_EVENT_REPLAY);
      @(negedge clk);
      inb_event = '0;
      fork
        write_reg(context_offset(ctx(2), REPLAY_COUNT), 32'd0);
        begin
          // The write takes effect in the cycle after the request; an event
          // in the request cycle is cleared, one in the next counts
          @(negedge clk);
          if (variant[0]) pulse(1'b1, ctx(2), CTX_EVENT_REPLAY);
          @(negedge clk);
          pulse(1'b1, ctx(2), CTX_EVENT_REPLAY);
          pulse(1'b0, ctx(2), CTX_EVENT_DROP);
          @(negedge clk);
          out_event = '0;
          inb_event = '0;
          if (variant[1]) pulse(1'b1, ctx(2), CTX_EVENT_REPLAY);
          @(negedge clk);
          inb_event = '0;
        end
      join
      expect_reg(context_offset(ctx(2), REPLAY_COUNT), variant[1] ? 32'd2 : 32'd1, $sformatf(
                 "replay count after a clear, variant %0d", variant));
      check(model_replay[ctx(2)] == (variant[1] ? 2 : 1), $sformatf(
            "model replay count after a clear, variant %0d", variant));
    end
    expect_counts("clear collisions");
  endtask

  task automatic fail_times(int unsigned context_index, int unsigned count);
    repeat (count) begin
      @(negedge clk);
      pulse(1'b1, context_index, CTX_EVENT_TAG_FAIL);
    end
    @(negedge clk);
    inb_event = '0;
    repeat (3) @(negedge clk);
  endtask

  task automatic test_quarantine();
    $display("tb_gva_seal_ctx: quarantine");
    write_reg(QUARANTINE_THRESHOLD, 32'd3);
    write_reg(QUARANTINE_STATUS, 32'hFFFF);
    expect_counts("before quarantine");
    fail_times(ctx(7), 2);
    check(!quarantined[ctx(7)], "two failures below the threshold");
    fail_times(ctx(7), 1);
    check(quarantined[ctx(7)], "third failure quarantines");
    check(seen_entries == model_entries && model_entries > 0, "quarantine event");
    expect_reg(context_offset(ctx(7), QUARANTINE_FAILS), 32'd3, "fails at the threshold");
    fail_times(ctx(7), 4);
    expect_reg(context_offset(ctx(7), QUARANTINE_FAILS), 32'd7, "fails keep counting");
    check(seen_entries == model_entries, "no second event while quarantined");
    write_reg(QUARANTINE_STATUS, 32'(1 << ctx(7)));
    check(!quarantined[ctx(7)], "release");
    expect_reg(context_offset(ctx(7), QUARANTINE_FAILS), 32'd0, "release clears the fails");
    expect_reg(context_offset(ctx(7), TAG_FAIL_COUNT), 32'(model_tag_fail[ctx(7)]),
               "release keeps the count");
    // Release and failure in one cycle
    fail_times(ctx(7), 3);
    check(quarantined[ctx(7)], "quarantined again");
    fork
      write_reg(QUARANTINE_STATUS, 32'(1 << ctx(7)));
      begin
        repeat (2) @(negedge clk);
        pulse(1'b1, ctx(7), CTX_EVENT_TAG_FAIL);
        @(negedge clk);
        inb_event = '0;
      end
    join
    check(!quarantined[ctx(7)], "release wins over a failure in the same cycle");
    expect_reg(context_offset(ctx(7), QUARANTINE_FAILS), 32'd1,
               "the failure counts toward the next");
    // Failures back to back and on two contexts
    fail_times(ctx(8), 1);
    @(negedge clk);
    pulse(1'b1, ctx(8), CTX_EVENT_TAG_FAIL);
    @(negedge clk);
    pulse(1'b1, ctx(8), CTX_EVENT_TAG_FAIL);
    @(negedge clk);
    pulse(1'b1, ctx(9), CTX_EVENT_TAG_FAIL);
    @(negedge clk);
    inb_event = '0;
    repeat (3) @(negedge clk);
    check(quarantined[ctx(8)] && !quarantined[ctx(9)], "back-to-back failures reach the threshold");
    // Threshold 0 never quarantines, and the fails saturate
    write_reg(QUARANTINE_THRESHOLD, 32'd0);
    write_reg(QUARANTINE_STATUS, 32'hFFFF);
    fail_times(ctx(10), 300);
    check(!quarantined[ctx(10)], "threshold 0 never quarantines");
    expect_reg(context_offset(ctx(10), QUARANTINE_FAILS), 32'd255, "fails saturate");
    expect_counts("quarantine");
    write_reg(QUARANTINE_THRESHOLD, 32'd16);
    write_reg(QUARANTINE_STATUS, 32'hFFFF);
  endtask

  task automatic test_saturation();
    $display("tb_gva_seal_ctx: saturation");
    write_reg(context_offset(ctx(11), DROP_COUNT), 32'd0);
    write_reg(context_offset(ctx(11), REPLAY_COUNT), 32'd0);
    // Drops of both stages add up to one saturating count
    for (int index = 0; index < 40_000; index++) begin
      @(negedge clk);
      pulse(1'b0, ctx(11), CTX_EVENT_DROP);
      if (index < 30_000) pulse(1'b1, ctx(11), CTX_EVENT_DROP);
      else pulse(1'b1, ctx(11), CTX_EVENT_REPLAY);
    end
    @(negedge clk);
    out_event = '0;
    inb_event = '0;
    expect_reg(context_offset(ctx(11), DROP_COUNT), 32'hFFFF, "drop count saturates");
    expect_reg(context_offset(ctx(11), REPLAY_COUNT), 32'd10_000, "replay count");
    write_reg(context_offset(ctx(11), DROP_COUNT), 32'd0);
    expect_reg(context_offset(ctx(11), DROP_COUNT), 32'd0, "saturated count cleared");
    expect_counts("saturation");
  endtask

  initial begin
    sec_valid = 1'b0;
    sec_req = '0;
    out_event = '0;
    inb_event = '0;
    free_buffers = FREE_COUNT_W'(NUM_HOLD_BUFFERS);
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      inbound_mark[c] = '0;
      inbound_seen[c] = 1'b0;
      model_drop[c] = 0;
      model_tag_fail[c] = 0;
      model_replay[c] = 0;
      model_fails[c] = 0;
      model_quarantined[c] = 1'b0;
    end
    repeat (4) @(negedge clk);
    check(!rsp_valid && !mark_valid && quarantined == '0, "outputs quiet in reset");
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_reset_values();
    test_settings();
    test_ignored();
    test_absent_contexts();
    test_marks();
    test_back_to_back();
    test_clear_collision();
    test_random_traffic(12);
    test_quarantine();
    test_saturation();

    $display("tb_gva_seal_ctx: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_gva_seal_ctx: failures");
    $finish;
  end

endmodule
