// Address translation of one side

module gva_xlate
  import gva_pkg::*;
#(
    parameter bit SIDE_IS_HOST = 1'b0,
    // Same name as the package size, so that the formal builds can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Decoded stream from the parser, with its fields valid with sop
    input  logic                  rxp_xlt_valid,
    input  gva_beat_t             rxp_xlt_beat,
    input  kind_e                 rxp_xlt_kind,
    input  logic      [BAR_W-1:0] rxp_xlt_bar,
    input  window_e               rxp_xlt_window,
    input  verdict_e              rxp_xlt_verdict,
    input  pnum_t                 rxp_xlt_pnum,
    input  logic                  rxp_xlt_internal,
    output logic                  xlt_rxp_ready,

    // Translated stream back to the parser, with its fields held for every beat of a TLP
    output logic                           xlt_rxp_valid,
    output gva_beat_t                      xlt_rxp_beat,
    output kind_e                          xlt_rxp_kind,
    output logic      [         BAR_W-1:0] xlt_rxp_bar,
    output window_e                        xlt_rxp_window,
    output verdict_e                       xlt_rxp_verdict,
    output pnum_t                          xlt_rxp_pnum,
    output logic      [        ADDR_W-1:2] xlt_rxp_address,
    output logic                           xlt_rxp_sealed,
    output logic      [     SEGMENT_W-1:0] xlt_rxp_segment,
    output context_t                       xlt_rxp_context,
    output logic      [RECORD_INDEX_W-1:0] xlt_rxp_record_index,
    output logic                           xlt_rxp_internal,
    input  logic                           rxp_xlt_ready,

    // The metadata region is used by the sealed path only
    /* verilator lint_off UNUSEDSIGNAL */
    input gva_xlate_cfg_t svc_xlt_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Table port
    input  logic                  svc_xlt_table_valid,
    input  gva_table_req_t        svc_xlt_table_req,
    output logic                  xlt_svc_table_ready,
    output logic                  xlt_svc_table_rsp_valid,
    output logic           [31:0] xlt_svc_table_rdata,

    // View port
    input  logic                  svc_xlt_view_valid,
    input  gva_table_req_t        svc_xlt_view_req,
    output logic                  xlt_svc_view_ready,
    output logic                  xlt_svc_view_rsp_valid,
    output logic           [31:0] xlt_svc_view_rdata
);

  // A segment's metadata takes 32 bytes per record, so the aperture segment lies
  // log2(RECORD_BYTES / 32) bits below the segment index (three bits at 256-byte records).
  localparam int unsigned SEGMENT_SHIFT = 7;
  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam int unsigned METADATA_SHIFT = 5;
  localparam int unsigned APERTURE_SHIFT = SEGMENT_SHIFT + RECORD_SHIFT - METADATA_SHIFT;
  localparam int unsigned OFFSET_W = APERTURE_SHIFT;

  // Refuse record sizes whose aperture segment would not lie below the segment index
  if ((RECORD_BYTES < 64) || (RECORD_BYTES > 256) ||
      (RECORD_BYTES & (RECORD_BYTES - 1)) != 0) begin : gen_size_check
    $error("gva_xlate: records of %0d bytes are not built", RECORD_BYTES);
  end

  // Tables
  logic                                   table_ram_busy;
  gva_segment_base_t                      table_base;
  gva_segment_ctl_t                       table_control;
  gva_requester_t                         requester           [NUM_REQUESTERS];

  // Input stage
  logic              [        ADDR_W-1:0] in_address;
  logic                                   in_lookup;
  logic              [      OFFSET_W-1:0] in_offset_field;
  logic              [     SEGMENT_W-1:0] in_segment_field;
  logic              [     SEGMENT_W-1:0] in_control_index;
  logic                                   in_fire;

  // First stage
  logic                                   x1_valid_q;
  gva_beat_t                              x1_beat_q;
  kind_e                                  x1_kind_q;
  logic              [         BAR_W-1:0] x1_bar_q;
  window_e                                x1_window_q;
  verdict_e                               x1_verdict_q;
  pnum_t                                  x1_pnum_q;
  logic                                   x1_internal_q;
  logic              [      OFFSET_W-1:0] x1_offset_q;
  logic              [     SEGMENT_W-1:0] x1_segment;
  logic              [     SEGMENT_W-1:0] x1_aperture_segment;
  logic                                   x1_upper;
  logic                                   x1_lookup_q;
  logic                                   x1_ram_valid_q;
  logic                                   x1_reread;
  logic                                   x1_ready;
  logic              [     SEGMENT_W-1:0] x1_control_index;
  logic                                   x1_beat_clk;
  logic                                   x1_sop_clk;
  logic                                   x1_load;

  // Header fields of the first stage, valid with sop
  logic              [        ADDR_W-1:0] x1_address;
  bdf_t                                   x1_requester_id;

  // Checks of the first stage
  logic                                   x1_write;
  logic                                   x1_checked;
  logic                                   x1_admitted;
  logic                                   x1_translate;
  logic              [        ADDR_W-1:0] x1_base;
  logic              [ WINDOW_LOG2_W-1:0] x1_size_log2;
  logic              [        ADDR_W-1:0] x1_mask;
  logic              [        ADDR_W-1:0] lower_half_mask;
  // Translation keeps bits 1:0 at zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [        ADDR_W-1:0] translated;
  /* verilator lint_on UNUSEDSIGNAL */
  window_e                                x1_window;
  verdict_e                               x1_verdict;
  logic              [     SEGMENT_W-1:0] x1_segment_out;
  logic                                   x1_sealed;
  context_t                               x1_context;
  logic              [RECORD_INDEX_W-1:0] x1_record_index;

  // Second stage
  logic                                   x2_valid_q;
  logic                                   x2_load;
  logic                                   x2_beat_clk;
  logic                                   x2_sop_clk;

  function automatic logic [ADDR_W-1:0] size_mask(logic [WINDOW_LOG2_W-1:0] size_log2);
    logic [ADDR_W-1:0] mask;
    for (int bit_index = 0; bit_index < ADDR_W; bit_index++) begin
      mask[bit_index] = (bit_index < int'(size_log2));
    end
    return mask;
  endfunction

  // Address of a 3DW or 4DW header
  // Only Fmt bit 29 and the address DWs are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ADDR_W-1:0] header_address(logic [DATA_W-1:0] header);
    if (header[29]) begin
      return {header[95:64], header[127:98], 2'b00};
    end
    return {32'h0, header[95:66], 2'b00};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Table storage
  gva_xlate_tables u_tables (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .svc_xlt_table_valid    (svc_xlt_table_valid),
      .svc_xlt_table_req      (svc_xlt_table_req),
      .xlt_svc_table_ready    (xlt_svc_table_ready),
      .xlt_svc_table_rsp_valid(xlt_svc_table_rsp_valid),
      .xlt_svc_table_rdata    (xlt_svc_table_rdata),
      .svc_xlt_view_valid     (svc_xlt_view_valid),
      .svc_xlt_view_req       (svc_xlt_view_req),
      .xlt_svc_view_ready     (xlt_svc_view_ready),
      .xlt_svc_view_rsp_valid (xlt_svc_view_rsp_valid),
      .xlt_svc_view_rdata     (xlt_svc_view_rdata),
      .tbl_pipe_ram_busy      (table_ram_busy),
      .pipe_tbl_lookup        ((in_fire && in_lookup) || x1_reread),
      .pipe_tbl_base_index    (x1_reread ? x1_segment : in_segment_field),
      .pipe_tbl_control_index (x1_reread ? x1_control_index : in_control_index),
      .tbl_pipe_base          (table_base),
      .tbl_pipe_control       (table_control),
      .tbl_pipe_requester     (requester)
  );

  // Find the segment of a LUT request
  assign in_address = header_address(rxp_xlt_beat.data);
  assign in_lookup = rxp_xlt_beat.sop && (rxp_xlt_window == WIN_LUT)
      && (rxp_xlt_verdict == VERDICT_FORWARD);

  // One shifter serves both halves. The top bit is the upper-half flag, the next six bits are the
  // segment and the low six bits the aperture segment.
  assign in_offset_field =
      OFFSET_W'(in_address >> (svc_xlt_cfg.lut_size_log2 - WINDOW_LOG2_W'(APERTURE_SHIFT)));
  assign in_segment_field = in_offset_field[APERTURE_SHIFT-2-:SEGMENT_W];
  assign in_control_index =
      in_offset_field[APERTURE_SHIFT-1] ? in_offset_field[SEGMENT_W-1:0] : in_segment_field;

  // Hold a LUT header for one cycle while a table read owns the RAMs
  assign x2_load = !x2_valid_q || rxp_xlt_ready;
  assign x1_load = !x1_valid_q || (x2_load && x1_ready);
  assign xlt_rxp_ready = x1_load && !(in_lookup && table_ram_busy);
  assign in_fire = rxp_xlt_valid && xlt_rxp_ready;

  // A table read while the first stage stalls replaces the RAM outputs, so the lookup is read
  // again in the next free cycle rather than held in a copy
  assign x1_ready = !x1_lookup_q || x1_ram_valid_q;
  assign x1_reread = x1_valid_q && !x1_ready && !table_ram_busy;

  // First stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x1_valid_q     <= 1'b0;
      x1_lookup_q    <= 1'b0;
      x1_ram_valid_q <= 1'b0;
    end else if (x1_load) begin
      x1_valid_q     <= in_fire;
      x1_lookup_q    <= in_fire && in_lookup;
      x1_ram_valid_q <= in_fire && in_lookup;
    end else if (table_ram_busy) begin
      x1_ram_valid_q <= 1'b0;
    end else if (x1_reread) begin
      x1_ram_valid_q <= 1'b1;
    end
  end

  // Gate the wide banks, since ASAP7 flops have no enable
  gva_clock_gate u_x1_beat_gate (
      .clk        (clk),
      .enable     (in_fire),
      .test_enable(1'b0),
      .clk_gated  (x1_beat_clk)
  );

  gva_clock_gate u_x1_sop_gate (
      .clk        (clk),
      .enable     (in_fire && rxp_xlt_beat.sop),
      .test_enable(1'b0),
      .clk_gated  (x1_sop_clk)
  );

  always_ff @(posedge x1_beat_clk) begin
    x1_beat_q <= rxp_xlt_beat;
  end

  // Register the parser fields with sop, and read the header from the beat itself
  always_ff @(posedge x1_sop_clk) begin
    x1_kind_q     <= rxp_xlt_kind;
    x1_bar_q      <= rxp_xlt_bar;
    x1_window_q   <= rxp_xlt_window;
    x1_verdict_q  <= rxp_xlt_verdict;
    x1_pnum_q     <= rxp_xlt_pnum;
    x1_internal_q <= rxp_xlt_internal;
    x1_offset_q   <= in_offset_field;
  end

  assign x1_address = header_address(x1_beat_q.data);
  assign x1_requester_id = x1_beat_q.data[63:48];

  assign x1_upper = x1_offset_q[APERTURE_SHIFT-1];
  assign x1_segment = x1_offset_q[APERTURE_SHIFT-2-:SEGMENT_W];
  assign x1_aperture_segment = x1_offset_q[SEGMENT_W-1:0];
  assign x1_control_index = x1_upper ? x1_aperture_segment : x1_segment;

  // Check the requester against every entry, whose enables are only set while it is valid. An
  // engine request carries no requester of its own and skips the check.
  assign x1_write = (x1_kind_q == KIND_MWR);
  assign x1_checked = x1_beat_q.sop && (x1_verdict_q == VERDICT_FORWARD)
      && ((x1_window_q == WIN_DIRECT0) || (x1_window_q == WIN_DIRECT1) || (x1_window_q == WIN_LUT));

  always_comb begin
    x1_admitted = !svc_xlt_cfg.requester_check || x1_internal_q;
    for (int index = 0; index < NUM_REQUESTERS; index++) begin
      if ((requester[index].requester_id == x1_requester_id)
          && (x1_write ? requester[index].write_enable : requester[index].read_enable)) begin
        x1_admitted = 1'b1;
      end
    end
  end

  // Pick the base and size of the window, so that one mask serves every window
  always_comb begin
    case (x1_window_q)
      WIN_DIRECT0: begin
        x1_base      = svc_xlt_cfg.direct0.base;
        x1_size_log2 = svc_xlt_cfg.direct0.size_log2;
      end
      WIN_DIRECT1: begin
        x1_base      = svc_xlt_cfg.direct1.base;
        x1_size_log2 = svc_xlt_cfg.direct1.size_log2;
      end
      default: begin
        x1_base      = {table_base, 12'h000};
        x1_size_log2 = svc_xlt_cfg.lut_size_log2 - WINDOW_LOG2_W'(SEGMENT_SHIFT);
      end
    endcase
  end

  assign x1_mask = size_mask(x1_size_log2);
  assign lower_half_mask = size_mask(svc_xlt_cfg.lut_size_log2 - WINDOW_LOG2_W'(1));
  assign x1_translate = x1_checked && !((x1_window_q == WIN_LUT) && x1_upper);
  assign translated = x1_translate ? ((x1_base & ~x1_mask) | (x1_address & x1_mask)) : x1_address;

  // Apply the window checks in order of precedence
  always_comb begin
    x1_window       = x1_window_q;
    x1_verdict      = x1_verdict_q;
    x1_segment_out  = '0;
    x1_sealed       = 1'b0;
    x1_context      = '0;
    x1_record_index = '0;
    if (x1_checked) begin
      case (x1_window_q)
        WIN_DIRECT0: begin
          if (!svc_xlt_cfg.direct0.enable) begin
            x1_verdict = VERDICT_WINDOW_MISS;
          end else if (!x1_admitted) begin
            x1_verdict = VERDICT_REQUESTER_DENIED;
          end
        end
        WIN_DIRECT1: begin
          if (!svc_xlt_cfg.direct1.enable) begin
            x1_verdict = VERDICT_WINDOW_MISS;
          end else if (!x1_admitted) begin
            x1_verdict = VERDICT_REQUESTER_DENIED;
          end
        end
        default: begin
          x1_context = table_control.context_id;
          x1_sealed  = table_control.sealed;
          if (x1_upper) begin
            // Metadata counts as sealed only for a segment that may take a sealed write
            x1_sealed = table_control.valid && table_control.sealed && table_control.write_enable;
            x1_window = WIN_META;
            x1_segment_out = x1_aperture_segment;
            x1_record_index = RECORD_INDEX_W'((x1_address & lower_half_mask) >> 5);
          end else begin
            x1_segment_out  = x1_segment;
            x1_record_index = RECORD_INDEX_W'((x1_address & lower_half_mask) >> RECORD_SHIFT);
          end
          if (!svc_xlt_cfg.lut_enable) begin
            x1_verdict = VERDICT_WINDOW_MISS;
          end else if (x1_upper && (!SIDE_IS_HOST || !x1_write || x1_internal_q)) begin
            x1_verdict = VERDICT_WINDOW_MISS;
          end else if (!x1_admitted) begin
            x1_verdict = VERDICT_REQUESTER_DENIED;
          end else if (x1_upper) begin
            x1_verdict = VERDICT_METADATA;
          end else if (!table_control.valid) begin
            x1_verdict = VERDICT_SEGMENT_MISS;
          end else if (!(x1_write ? table_control.write_enable : table_control.read_enable)) begin
            x1_verdict = VERDICT_ACCESS_DENIED;
          end else if (table_control.sealed) begin
            x1_verdict = VERDICT_SEALED;
          end else if (x1_internal_q) begin
            x1_verdict = VERDICT_NOT_SEALED;
          end
        end
      endcase
    end
  end

  // Second stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x2_valid_q <= 1'b0;
    end else if (x2_load) begin
      x2_valid_q <= x1_valid_q && x1_ready;
    end
  end

  // Load the fields with the sop beat only, so they hold for every beat of the TLP. The parser
  // reads them at eop and keeps no copy of its own.
  gva_clock_gate u_x2_beat_gate (
      .clk        (clk),
      .enable     (x2_load && x1_valid_q && x1_ready),
      .test_enable(1'b0),
      .clk_gated  (x2_beat_clk)
  );

  gva_clock_gate u_x2_sop_gate (
      .clk        (clk),
      .enable     (x2_load && x1_valid_q && x1_ready && x1_beat_q.sop),
      .test_enable(1'b0),
      .clk_gated  (x2_sop_clk)
  );

  always_ff @(posedge x2_beat_clk) begin
    xlt_rxp_beat <= x1_beat_q;
  end

  always_ff @(posedge x2_sop_clk) begin
    xlt_rxp_kind         <= x1_kind_q;
    xlt_rxp_bar          <= x1_bar_q;
    xlt_rxp_window       <= x1_window;
    xlt_rxp_verdict      <= x1_verdict;
    xlt_rxp_pnum         <= x1_pnum_q;
    xlt_rxp_address      <= translated[ADDR_W-1:2];
    xlt_rxp_segment      <= x1_segment_out;
    xlt_rxp_sealed       <= x1_sealed;
    xlt_rxp_context      <= x1_context;
    xlt_rxp_record_index <= x1_record_index;
    xlt_rxp_internal     <= x1_internal_q;
  end

  assign xlt_rxp_valid = x2_valid_q;

endmodule
