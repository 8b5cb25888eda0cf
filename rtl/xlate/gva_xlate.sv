// Address translation of one side

module gva_xlate
  import gva_pkg::*;
#(
    parameter bit SIDE_IS_HOST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Decoded stream from the parser
    input  logic      rxp_xlt_valid,
    input  gva_beat_t rxp_xlt_beat,
    // The parser sets only the header, BAR, window, verdict and posted number
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_desc_t rxp_xlt_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      xlt_rxp_ready,

    // Translated stream back to the parser
    output logic      xlt_rxp_valid,
    output gva_beat_t xlt_rxp_beat,
    output gva_desc_t xlt_rxp_desc,
    input  logic      rxp_xlt_ready,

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

  localparam int unsigned SEGMENT_SHIFT = 7;
  localparam int unsigned APERTURE_SHIFT = 10;
  localparam int unsigned OFFSET_W = APERTURE_SHIFT;

  // Tables
  logic                              table_ram_busy;
  gva_segment_base_t                 table_base;
  gva_segment_ctl_t                  table_control;
  gva_requester_t                    requester           [NUM_REQUESTERS];

  // Input stage
  logic              [   ADDR_W-1:0] in_address;
  logic                              in_lookup;
  logic              [ OFFSET_W-1:0] in_offset_field;
  logic              [SEGMENT_W-1:0] in_segment_field;
  logic              [SEGMENT_W-1:0] in_control_index;
  logic                              in_fire;

  // First stage
  logic                              x1_valid_q;
  gva_beat_t                         x1_beat_q;
  gva_req_hdr_t                      x1_header_q;
  logic              [    BAR_W-1:0] x1_bar_q;
  window_e                           x1_window_q;
  verdict_e                          x1_verdict_q;
  pnum_t                             x1_pnum_q;
  gva_desc_t                         x1_desc_q;
  logic              [ OFFSET_W-1:0] x1_offset_q;
  logic              [SEGMENT_W-1:0] x1_segment;
  logic              [SEGMENT_W-1:0] x1_aperture_segment;
  logic                              x1_upper;
  logic                              x1_lookup_q;
  logic                              x1_ram_valid_q;
  logic                              x1_reread;
  logic                              x1_ready;
  logic              [SEGMENT_W-1:0] x1_control_index;
  logic                              x1_beat_clk;
  logic                              x1_desc_clk;
  gva_segment_base_t                 x1_base;
  logic                              x1_load;

  // Window masks
  logic              [   ADDR_W-1:0] direct0_mask;
  logic              [   ADDR_W-1:0] direct1_mask;
  logic              [   ADDR_W-1:0] lower_half_mask;
  logic              [   ADDR_W-1:0] segment_mask;

  // Checks of the first stage
  logic              [   ADDR_W-1:0] x1_address;
  logic                              x1_write;
  logic                              x1_checked;
  logic                              x1_admitted;
  // Translation keeps bits 1:0 at zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [   ADDR_W-1:0] translated;
  /* verilator lint_on UNUSEDSIGNAL */
  gva_segment_ctl_t                  x1_control;
  gva_desc_t                         x1_desc_out;

  // Second stage
  logic                              x2_valid_q;
  logic                              x2_load;
  logic                              x2_beat_clk;
  logic                              x2_desc_clk;

  function automatic logic [ADDR_W-1:0] size_mask(logic [WINDOW_LOG2_W-1:0] size_log2);
    logic [ADDR_W-1:0] mask;
    for (int bit_index = 0; bit_index < ADDR_W; bit_index++) begin
      mask[bit_index] = (bit_index < int'(size_log2));
    end
    return mask;
  endfunction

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

  // Derive masks from the window sizes
  assign direct0_mask = size_mask(svc_xlt_cfg.direct0.size_log2);
  assign direct1_mask = size_mask(svc_xlt_cfg.direct1.size_log2);
  assign lower_half_mask = size_mask(svc_xlt_cfg.lut_size_log2 - WINDOW_LOG2_W'(1));
  assign segment_mask = size_mask(svc_xlt_cfg.lut_size_log2 - WINDOW_LOG2_W'(SEGMENT_SHIFT));

  // Find the segment of a LUT request
  assign in_address = {rxp_xlt_desc.hdr.address, 2'b00};
  assign in_lookup = rxp_xlt_beat.sop && (rxp_xlt_desc.window == WIN_LUT)
      && (rxp_xlt_desc.verdict == VERDICT_FORWARD);

  // One shifter serves both halves: bit 9 is the upper-half flag, bits 8:3 the segment and bits 5:0
  // the aperture segment.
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

  gva_clock_gate u_x1_desc_gate (
      .clk        (clk),
      .enable     (in_fire && rxp_xlt_beat.sop),
      .test_enable(1'b0),
      .clk_gated  (x1_desc_clk)
  );

  always_ff @(posedge x1_beat_clk) begin
    x1_beat_q <= rxp_xlt_beat;
  end

  // Register only the fields that the parser sets
  always_ff @(posedge x1_desc_clk) begin
    x1_header_q  <= rxp_xlt_desc.hdr;
    x1_bar_q     <= rxp_xlt_desc.bar;
    x1_window_q  <= rxp_xlt_desc.window;
    x1_verdict_q <= rxp_xlt_desc.verdict;
    x1_pnum_q    <= rxp_xlt_desc.pnum;
    x1_offset_q  <= in_offset_field;
  end

  always_comb begin
    x1_desc_q         = '0;
    x1_desc_q.hdr     = x1_header_q;
    x1_desc_q.bar     = x1_bar_q;
    x1_desc_q.window  = x1_window_q;
    x1_desc_q.verdict = x1_verdict_q;
    x1_desc_q.pnum    = x1_pnum_q;
    x1_desc_q.last    = 1'b1;
  end

  assign x1_upper = x1_offset_q[APERTURE_SHIFT-1];
  assign x1_segment = x1_offset_q[APERTURE_SHIFT-2-:SEGMENT_W];
  assign x1_aperture_segment = x1_offset_q[SEGMENT_W-1:0];

  assign x1_control_index = x1_upper ? x1_aperture_segment : x1_segment;
  assign x1_base = table_base;
  assign x1_control = table_control;

  // Check the requester and the segment
  assign x1_address = {x1_desc_q.hdr.address, 2'b00};
  assign x1_write = (x1_desc_q.hdr.kind == KIND_MWR);
  assign x1_checked = x1_beat_q.sop && (x1_desc_q.verdict == VERDICT_FORWARD)
      && ((x1_desc_q.window == WIN_DIRECT0) || (x1_desc_q.window == WIN_DIRECT1)
          || (x1_desc_q.window == WIN_LUT));

  always_comb begin
    x1_admitted = !svc_xlt_cfg.requester_check;
    for (int index = 0; index < NUM_REQUESTERS; index++) begin
      if (requester[index].valid && (requester[index].requester_id == x1_desc_q.hdr.requester_id)
          && (x1_write ? requester[index].write_enable : requester[index].read_enable)) begin
        x1_admitted = 1'b1;
      end
    end
  end

  // Apply the window checks in order of precedence
  always_comb begin
    x1_desc_out = x1_desc_q;
    translated  = x1_address;
    if (x1_checked) begin
      case (x1_desc_q.window)
        WIN_DIRECT0: begin
          translated = (svc_xlt_cfg.direct0.base & ~direct0_mask) | (x1_address & direct0_mask);
          if (!svc_xlt_cfg.direct0.enable) begin
            x1_desc_out.verdict = VERDICT_WINDOW_MISS;
          end else if (!x1_admitted) begin
            x1_desc_out.verdict = VERDICT_REQUESTER_DENIED;
          end
        end
        WIN_DIRECT1: begin
          translated = (svc_xlt_cfg.direct1.base & ~direct1_mask) | (x1_address & direct1_mask);
          if (!svc_xlt_cfg.direct1.enable) begin
            x1_desc_out.verdict = VERDICT_WINDOW_MISS;
          end else if (!x1_admitted) begin
            x1_desc_out.verdict = VERDICT_REQUESTER_DENIED;
          end
        end
        default: begin
          x1_desc_out.context_id = x1_control.context_id;
          x1_desc_out.sealed = x1_control.sealed;
          if (x1_upper) begin
            // Metadata counts as sealed only for a segment that may take a sealed write
            x1_desc_out.sealed = x1_control.valid && x1_control.sealed && x1_control.write_enable;
            x1_desc_out.window = WIN_META;
            x1_desc_out.segment = x1_aperture_segment;
            x1_desc_out.record_index = RECORD_INDEX_W'((x1_address & lower_half_mask) >> 5);
          end else begin
            translated = ({x1_base, 12'h000} & ~segment_mask) | (x1_address & segment_mask);
            x1_desc_out.segment = x1_segment;
            x1_desc_out.record_index = RECORD_INDEX_W'((x1_address & lower_half_mask) >> 8);
          end
          if (!svc_xlt_cfg.lut_enable) begin
            x1_desc_out.verdict = VERDICT_WINDOW_MISS;
          end else if (x1_upper && (!SIDE_IS_HOST || !x1_write)) begin
            x1_desc_out.verdict = VERDICT_WINDOW_MISS;
          end else if (!x1_admitted) begin
            x1_desc_out.verdict = VERDICT_REQUESTER_DENIED;
          end else if (x1_upper) begin
            x1_desc_out.verdict = VERDICT_METADATA;
          end else if (!x1_control.valid) begin
            x1_desc_out.verdict = VERDICT_SEGMENT_MISS;
          end else if (!(x1_write ? x1_control.write_enable : x1_control.read_enable)) begin
            x1_desc_out.verdict = VERDICT_ACCESS_DENIED;
          end else if (x1_control.sealed) begin
            x1_desc_out.verdict = VERDICT_SEALED;
          end
        end
      endcase
      x1_desc_out.hdr.address = translated[ADDR_W-1:2];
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

  // Load the descriptor with the sop beat only, so it holds for every beat of the TLP. The parser
  // reads it at eop and keeps no copy of its own.
  gva_clock_gate u_x2_beat_gate (
      .clk        (clk),
      .enable     (x2_load && x1_valid_q && x1_ready),
      .test_enable(1'b0),
      .clk_gated  (x2_beat_clk)
  );

  gva_clock_gate u_x2_desc_gate (
      .clk        (clk),
      .enable     (x2_load && x1_valid_q && x1_ready && x1_beat_q.sop),
      .test_enable(1'b0),
      .clk_gated  (x2_desc_clk)
  );

  always_ff @(posedge x2_beat_clk) begin
    xlt_rxp_beat <= x1_beat_q;
  end

  always_ff @(posedge x2_desc_clk) begin
    xlt_rxp_desc <= x1_desc_out;
  end

  assign xlt_rxp_valid = x2_valid_q;

endmodule
