// Metadata aperture segment testbench

module tb_gva_xlate_aperture #(
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES
);
  import gva_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned METADATA_BYTES = 32;
  localparam int unsigned LUT_SIZES[3] = '{19, 22, 30};

  logic                                clk;
  logic                                rst_n;

  // Decoded stream into the unit
  logic                                rxp_xlt_valid;
  gva_beat_t                           rxp_xlt_beat;
  kind_e                               rxp_xlt_kind;
  logic           [         BAR_W-1:0] rxp_xlt_bar;
  window_e                             rxp_xlt_window;
  verdict_e                            rxp_xlt_verdict;
  pnum_t                               rxp_xlt_pnum;
  logic                                xlt_rxp_ready;

  // Translated stream
  logic                                xlt_rxp_valid;
  gva_beat_t                           xlt_rxp_beat;
  kind_e                               xlt_rxp_kind;
  logic           [         BAR_W-1:0] xlt_rxp_bar;
  window_e                             xlt_rxp_window;
  verdict_e                            xlt_rxp_verdict;
  pnum_t                               xlt_rxp_pnum;
  logic           [        ADDR_W-1:2] xlt_rxp_address;
  logic                                xlt_rxp_sealed;
  logic           [     SEGMENT_W-1:0] xlt_rxp_segment;
  context_t                            xlt_rxp_context;
  logic           [RECORD_INDEX_W-1:0] xlt_rxp_record_index;
  logic                                xlt_rxp_internal;

  // Setting and tables
  gva_xlate_cfg_t                      cfg;
  logic                                table_valid;
  gva_table_req_t                      table_req;
  logic                                table_ready;
  logic                                table_rsp_valid;
  logic           [              31:0] table_rdata;

  gva_xlate #(
      .SIDE_IS_HOST(1'b1),
      .RECORD_BYTES(RECORD_BYTES)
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
      .rxp_xlt_internal       (1'b0),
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
      .rxp_xlt_ready          (1'b1),
      .svc_xlt_cfg            (cfg),
      .svc_xlt_table_valid    (table_valid),
      .svc_xlt_table_req      (table_req),
      .xlt_svc_table_ready    (table_ready),
      .xlt_svc_table_rsp_valid(table_rsp_valid),
      .xlt_svc_table_rdata    (table_rdata),
      .svc_xlt_view_valid     (1'b0),
      .svc_xlt_view_req       ('0),
      .xlt_svc_view_ready     (),
      .xlt_svc_view_rsp_valid (),
      .xlt_svc_view_rdata     ()
  );

  // Expected fields of one TLP
  typedef struct {
    window_e         window;
    verdict_e        verdict;
    int unsigned     segment;
    int unsigned     context_id;
    bit              sealed;
    longint unsigned record_index;
    string           what;
  } expect_t;

  expect_t expected[$];

  // Result bookkeeping
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_gva_xlate_aperture: FAIL %s (cycle %0d)", what, cycle);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_gva_xlate_aperture: watchdog expired");
  end

  // Compare the fields of every translated header
  always @(posedge clk) begin
    if (rst_n && xlt_rxp_valid && xlt_rxp_beat.sop) begin
      if (expected.size() == 0) begin
        check(1'b0, "a header left that was not expected");
      end else begin
        expect_t want;
        want = expected.pop_front();
        check(
            xlt_rxp_window == want.window && xlt_rxp_verdict == want.verdict &&
              int'(xlt_rxp_segment) == want.segment &&
              int'(xlt_rxp_context) == want.context_id && xlt_rxp_sealed == want.sealed &&
              64'(xlt_rxp_record_index) == want.record_index,
            $sformatf(
            "%s: window %s verdict %s segment %0d context %0d sealed %0d record %0d, expected %s %s %0d %0d %0d %0d",
            want.what,
            xlt_rxp_window.name(),
            xlt_rxp_verdict.name(),
            xlt_rxp_segment,
            xlt_rxp_context,
            xlt_rxp_sealed,
            xlt_rxp_record_index,
            want.window.name(),
            want.verdict.name(),
            want.segment,
            want.context_id,
            want.sealed,
            want.record_index
            ));
      end
    end
  end

  // Segment controls, different in every segment so that a wrong segment shows
  function automatic int unsigned segment_context(int unsigned segment);
    return (segment * 7 + 3) % 16;
  endfunction

  function automatic bit segment_sealed(int unsigned segment);
    return (segment % 4) != 3;
  endfunction

  function automatic bit segment_writable(int unsigned segment);
    return (segment % 8) != 5;
  endfunction

  task automatic table_write(table_e table_id, int unsigned index, logic [31:0] data);
    @(negedge clk);
    table_valid = 1'b1;
    table_req   = '{write: 1'b1, table_id: table_id, index: 6'(index), data: data};
    @(posedge clk);
    while (!table_ready) @(posedge clk);
    @(negedge clk);
    table_valid = 1'b0;
  endtask

  task automatic program_segments();
    for (int unsigned segment = 0; segment < NUM_SEGMENTS; segment++) begin
      table_write(TABLE_SEGMENT_CTL, segment, {
                  20'd0,
                  4'(segment_context(segment)),
                  4'd0,
                  segment_writable(segment),
                  1'b1,
                  segment_sealed(segment),
                  1'b1
                  });
      table_write(TABLE_SEGMENT_BASE_LO, segment, 32'h0010_0000 * segment);
      table_write(TABLE_SEGMENT_BASE_HI, segment, 32'h0000_0040);
    end
  endtask

  // Send a 4DW write header and one payload beat
  task automatic send_write(longint unsigned address, int unsigned length_dw);
    logic [127:0] header;
    header = {
      address[31:2],
      2'b00,
      address[63:32],
      16'h0100,
      8'h00,
      4'hF,
      4'hF,
      8'h60,
      14'd0,
      10'(length_dw)
    };
    @(negedge clk);
    rxp_xlt_valid = 1'b1;
    rxp_xlt_beat = '0;
    rxp_xlt_beat.data = header;
    rxp_xlt_beat.sop = 1'b1;
    rxp_xlt_kind = KIND_MWR;
    rxp_xlt_bar = BAR_W'(4);
    rxp_xlt_window = WIN_LUT;
    rxp_xlt_verdict = VERDICT_FORWARD;
    rxp_xlt_pnum = rxp_xlt_pnum + 1'b1;
    @(posedge clk);
    while (!xlt_rxp_ready) @(posedge clk);
    @(negedge clk);
    rxp_xlt_beat = '0;
    rxp_xlt_beat.data = {4{32'hA5A5_0000 | 32'(length_dw)}};
    rxp_xlt_beat.eop = 1'b1;
    @(posedge clk);
    while (!xlt_rxp_ready) @(posedge clk);
    @(negedge clk);
    rxp_xlt_valid = 1'b0;
  endtask

  // Send a record's data and metadata. The record's offset in the lower half gives the segment
  // that holds it.
  task automatic check_record(int unsigned lut_log2, longint unsigned record);
    longint unsigned window_base;
    longint unsigned data_offset;
    longint unsigned meta_offset;
    int unsigned     segment;
    expect_t         want;
    window_base = 64'h0000_0200_0000_0000;
    data_offset = record * RECORD_BYTES;
    meta_offset = (64'd1 << (lut_log2 - 1)) + record * METADATA_BYTES;
    segment = int'(data_offset >> (lut_log2 - 7));

    want.window = WIN_LUT;
    want.verdict = !segment_writable(segment) ? VERDICT_ACCESS_DENIED :
        segment_sealed(segment) ? VERDICT_SEALED : VERDICT_FORWARD;
    want.segment = segment;
    want.context_id = segment_context(segment);
    want.sealed = segment_sealed(segment);
    want.record_index = record;
    want.what = $sformatf("data of record %0d in a 2^%0d window", record, lut_log2);
    expected.push_back(want);
    send_write(window_base + data_offset, RECORD_BYTES / 4);

    want.window = WIN_META;
    want.verdict = VERDICT_METADATA;
    want.sealed = segment_sealed(segment) && segment_writable(segment);
    want.what = $sformatf("metadata of record %0d in a 2^%0d window", record, lut_log2);
    expected.push_back(want);
    send_write(window_base + meta_offset, METADATA_BYTES / 4);
  endtask

  // Check the first, second and last record of every segment, and the records on each side of
  // the first 512-byte block boundaries of the aperture
  task automatic sweep(int unsigned lut_log2);
    longint unsigned per_segment;
    longint unsigned per_block;
    $display("tb_gva_xlate_aperture: records of every segment in a 2^%0d-byte LUT window",
             lut_log2);
    cfg.lut_size_log2 = WINDOW_LOG2_W'(lut_log2);
    per_segment = (64'd1 << (lut_log2 - 7)) / RECORD_BYTES;
    per_block = 512 / METADATA_BYTES;
    for (longint unsigned segment = 0; segment < NUM_SEGMENTS; segment++) begin
      check_record(lut_log2, segment * per_segment);
      check_record(lut_log2, segment * per_segment + 1);
      check_record(lut_log2, segment * per_segment + per_segment - 1);
    end
    for (longint unsigned block = 0; block < 24; block++) begin
      check_record(lut_log2, block * per_block + per_block - 1);
      check_record(lut_log2, (block + 1) * per_block);
    end
    repeat (8) @(negedge clk);
    check(expected.size() == 0, $sformatf("%0d headers missing", expected.size()));
  endtask

  initial begin
    rst_n = 1'b0;
    rxp_xlt_valid = 1'b0;
    rxp_xlt_beat = '0;
    rxp_xlt_kind = KIND_MWR;
    rxp_xlt_bar = '0;
    rxp_xlt_window = WIN_LUT;
    rxp_xlt_verdict = VERDICT_FORWARD;
    rxp_xlt_pnum = '0;
    table_valid = 1'b0;
    table_req = '0;
    cfg = '0;
    cfg.lut_enable = 1'b1;
    cfg.requester_check = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    $display("tb_gva_xlate_aperture: %0d-byte records, side H", RECORD_BYTES);
    program_segments();
    foreach (LUT_SIZES[size]) sweep(LUT_SIZES[size]);

    $display("tb_gva_xlate_aperture: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_gva_xlate_aperture: failures");
    $finish;
  end

endmodule
