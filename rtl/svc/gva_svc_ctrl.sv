// Enclave-only controls
module gva_svc_ctrl
  import gva_pkg::*;
  import gva_svc_pkg::*;
#(
    parameter bit SIDE_IS_HOST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic               access_write_valid,
    input  svc_access_t        access,
    output logic        [31:0] ctrl_read_data,

    // Translation settings of both sides, driven by side E
    output gva_xlate_cfg_t svc_xlt_enclave_cfg,
    output gva_xlate_cfg_t svc_xlt_host_cfg,

    // Side H's own settings, seen read-only on side H
    input gva_xlate_cfg_t peer_svc_host_cfg,

    // Completion timeout
    output logic        svc_npt_tick_us,
    output logic [15:0] svc_npt_timeout_us
);

  localparam int unsigned NUM_BLOCKS = 2;
  localparam int unsigned BLOCK_ENCLAVE = 0;
  localparam int unsigned BLOCK_HOST = 1;

  // Words of a translation block
  localparam int unsigned NUM_WORDS = 16;
  localparam int unsigned WORD_DIRECT0_CTRL = int'(XLATE_DIRECT0_CTRL[7:2]);
  localparam int unsigned WORD_DIRECT0_BASE_LO = int'(XLATE_DIRECT0_BASE_LO[7:2]);
  localparam int unsigned WORD_DIRECT0_BASE_HI = int'(XLATE_DIRECT0_BASE_HI[7:2]);
  localparam int unsigned WORD_DIRECT1_CTRL = int'(XLATE_DIRECT1_CTRL[7:2]);
  localparam int unsigned WORD_DIRECT1_BASE_LO = int'(XLATE_DIRECT1_BASE_LO[7:2]);
  localparam int unsigned WORD_DIRECT1_BASE_HI = int'(XLATE_DIRECT1_BASE_HI[7:2]);
  localparam int unsigned WORD_LUT_CTRL = int'(XLATE_LUT_CTRL[7:2]);
  localparam int unsigned WORD_REQUESTER_CTRL = int'(XLATE_REQUESTER_CTRL[7:2]);
  localparam int unsigned WORD_METADATA_BASE_LO = int'(XLATE_METADATA_BASE_LO[7:2]);
  localparam int unsigned WORD_METADATA_BASE_HI = int'(XLATE_METADATA_BASE_HI[7:2]);
  localparam int unsigned WORD_METADATA_CTRL = int'(XLATE_METADATA_CTRL[7:2]);

  gva_xlate_cfg_t [NUM_BLOCKS-1:0] cfg;

  // Read one register of a translation block
  function automatic logic [31:0] block_read(gva_xlate_cfg_t block_cfg, logic [7:2] word,
                                             logic with_metadata);
    logic [31:0] value;
    value = '0;
    case (word)
      6'(WORD_DIRECT0_CTRL):
      value = {18'd0, block_cfg.direct0.size_log2, 7'd0, block_cfg.direct0.enable};
      6'(WORD_DIRECT0_BASE_LO): value = block_cfg.direct0.base[31:0];
      6'(WORD_DIRECT0_BASE_HI): value = block_cfg.direct0.base[63:32];
      6'(WORD_DIRECT1_CTRL):
      value = {18'd0, block_cfg.direct1.size_log2, 7'd0, block_cfg.direct1.enable};
      6'(WORD_DIRECT1_BASE_LO): value = block_cfg.direct1.base[31:0];
      6'(WORD_DIRECT1_BASE_HI): value = block_cfg.direct1.base[63:32];
      6'(WORD_LUT_CTRL): value = {18'd0, block_cfg.lut_size_log2, 7'd0, block_cfg.lut_enable};
      6'(WORD_REQUESTER_CTRL): value = 32'(block_cfg.requester_check);
      6'(WORD_METADATA_BASE_LO): value = with_metadata ? block_cfg.metadata_base[31:0] : '0;
      6'(WORD_METADATA_BASE_HI): value = with_metadata ? block_cfg.metadata_base[63:32] : '0;
      6'(WORD_METADATA_CTRL):
      value = with_metadata ? {18'd0, block_cfg.metadata_size_log2, 8'd0} : '0;
      default: value = '0;
    endcase
    return value;
  endfunction

  // Fields that the controls do not need
  logic unused_fields;

  assign unused_fields = ^{clk, rst_n, access_write_valid, access, peer_svc_host_cfg};

  if (SIDE_IS_HOST) begin : gen_view
    assign cfg[BLOCK_ENCLAVE] = '0;
    assign cfg[BLOCK_HOST] = peer_svc_host_cfg;
    assign svc_xlt_enclave_cfg = '0;
    assign svc_xlt_host_cfg = '0;
    assign svc_npt_tick_us = 1'b0;
    assign svc_npt_timeout_us = '0;

    // Side H reads its own block only
    always_comb begin
      ctrl_read_data = '0;
      if (access.offset[13:8] == OFFSET_XLATE_HOST[13:8]) begin
        ctrl_read_data = block_read(cfg[BLOCK_HOST], access.offset[7:2], 1'b0);
      end
    end

  end else begin : gen_store
    gva_xlate_cfg_t [NUM_BLOCKS-1:0] cfg_q;
    logic           [           9:0] time_base_q;
    logic           [          15:0] timeout_q;
    logic           [          15:0] timeout_written;
    logic           [           9:0] tick_count_q;
    logic           [          10:0] tick_count_next;
    logic                            tick_q;

    for (genvar block = 0; block < NUM_BLOCKS; block++) begin : gen_block
      localparam logic [13:8] BLOCK_OFFSET = (block == BLOCK_HOST) ? OFFSET_XLATE_HOST[13:8] :
          OFFSET_XLATE_ENCLAVE[13:8];

      logic [NUM_WORDS-1:0] write_word;

      // Decode the written word of this block
      for (genvar word = 0; word < NUM_WORDS; word++) begin : gen_word
        assign write_word[word] = access_write_valid && (access.offset[13:8] == BLOCK_OFFSET) &&
            (access.offset[7:2] == 6'(word));
      end

      // Windows and LUT, each field held by bytes so that no merge is needed
      gva_svc_gated_reg #(
          .WIDTH(1)
      ) u_direct0_enable (
          .clk(clk),
          .rst_n(rst_n),
          .enable(write_word[WORD_DIRECT0_CTRL] && access.byte_enable[0]),
          .d(access.data[0]),
          .q(cfg_q[block].direct0.enable)
      );

      gva_svc_gated_reg #(
          .WIDTH(WINDOW_LOG2_W)
      ) u_direct0_size (
          .clk(clk),
          .rst_n(rst_n),
          .enable(write_word[WORD_DIRECT0_CTRL] && access.byte_enable[1]),
          .d(access.data[8+:WINDOW_LOG2_W]),
          .q(cfg_q[block].direct0.size_log2)
      );

      gva_svc_gated_reg #(
          .WIDTH(1)
      ) u_direct1_enable (
          .clk(clk),
          .rst_n(rst_n),
          .enable(write_word[WORD_DIRECT1_CTRL] && access.byte_enable[0]),
          .d(access.data[0]),
          .q(cfg_q[block].direct1.enable)
      );

      gva_svc_gated_reg #(
          .WIDTH(WINDOW_LOG2_W)
      ) u_direct1_size (
          .clk(clk),
          .rst_n(rst_n),
          .enable(write_word[WORD_DIRECT1_CTRL] && access.byte_enable[1]),
          .d(access.data[8+:WINDOW_LOG2_W]),
          .q(cfg_q[block].direct1.size_log2)
      );

      gva_svc_gated_reg #(
          .WIDTH(1)
      ) u_lut_enable (
          .clk(clk),
          .rst_n(rst_n),
          .enable(write_word[WORD_LUT_CTRL] && access.byte_enable[0]),
          .d(access.data[0]),
          .q(cfg_q[block].lut_enable)
      );

      gva_svc_gated_reg #(
          .WIDTH(WINDOW_LOG2_W)
      ) u_lut_size (
          .clk(clk),
          .rst_n(rst_n),
          .enable(write_word[WORD_LUT_CTRL] && access.byte_enable[1]),
          .d(access.data[8+:WINDOW_LOG2_W]),
          .q(cfg_q[block].lut_size_log2)
      );

      gva_svc_gated_reg #(
          .WIDTH(1)
      ) u_requester_check (
          .clk(clk),
          .rst_n(rst_n),
          .enable(write_word[WORD_REQUESTER_CTRL] && access.byte_enable[0]),
          .d(access.data[0]),
          .q(cfg_q[block].requester_check)
      );

      // Window bases, low word first
      for (genvar byte_index = 0; byte_index < ADDR_W / 8; byte_index++) begin : gen_base_byte
        gva_svc_gated_reg #(
            .WIDTH(8)
        ) u_direct0 (
            .clk(clk),
            .rst_n(rst_n),
            .enable(write_word[(byte_index < 4) ? WORD_DIRECT0_BASE_LO : WORD_DIRECT0_BASE_HI] && access.byte_enable[byte_index%4]),
            .d(access.data[8*(byte_index%4)+:8]),
            .q(cfg_q[block].direct0.base[8*byte_index+:8])
        );

        gva_svc_gated_reg #(
            .WIDTH(8)
        ) u_direct1 (
            .clk(clk),
            .rst_n(rst_n),
            .enable(write_word[(byte_index < 4) ? WORD_DIRECT1_BASE_LO : WORD_DIRECT1_BASE_HI] && access.byte_enable[byte_index%4]),
            .d(access.data[8*(byte_index%4)+:8]),
            .q(cfg_q[block].direct1.base[8*byte_index+:8])
        );
      end

      // Metadata, side E's block only
      if (block == BLOCK_ENCLAVE) begin : gen_metadata
        gva_svc_gated_reg #(
            .WIDTH(WINDOW_LOG2_W)
        ) u_metadata_size (
            .clk(clk),
            .rst_n(rst_n),
            .enable(write_word[WORD_METADATA_CTRL] && access.byte_enable[1]),
            .d(access.data[8+:WINDOW_LOG2_W]),
            .q(cfg_q[block].metadata_size_log2)
        );

        for (genvar byte_index = 0; byte_index < ADDR_W / 8; byte_index++) begin : gen_byte
          gva_svc_gated_reg #(
              .WIDTH(8)
          ) u_base (
              .clk(clk),
              .rst_n(rst_n),
              .enable(write_word[(byte_index < 4) ? WORD_METADATA_BASE_LO : WORD_METADATA_BASE_HI] &&
                      access.byte_enable[byte_index%4]),
              .d(access.data[8*(byte_index%4)+:8]),
              .q(cfg_q[block].metadata_base[8*byte_index+:8])
          );
        end
      end else begin : gen_no_metadata
        assign cfg_q[block].metadata_size_log2 = '0;
        assign cfg_q[block].metadata_base = '0;
      end
    end

    assign cfg = cfg_q;
    assign svc_xlt_enclave_cfg = cfg_q[BLOCK_ENCLAVE];
    assign svc_xlt_host_cfg = cfg_q[BLOCK_HOST];

    // Time base
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        time_base_q <= TIME_BASE_RESET;
      end else if (access_write_valid && (access.offset == OFFSET_TIME_BASE)) begin
        time_base_q <= 10'(merge_bytes(32'(time_base_q), access.data, access.byte_enable));
      end
    end

    // Clamp the timeout to its limits as it is written
    always_comb begin
      timeout_written = 16'(merge_bytes(32'(timeout_q), access.data, access.byte_enable));
      if (timeout_written < CPL_TIMEOUT_MIN) begin
        timeout_written = CPL_TIMEOUT_MIN;
      end else if (timeout_written > CPL_TIMEOUT_MAX) begin
        timeout_written = CPL_TIMEOUT_MAX;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timeout_q <= CPL_TIMEOUT_RESET;
      end else if (access_write_valid && (access.offset == OFFSET_CPL_TIMEOUT)) begin
        timeout_q <= timeout_written;
      end
    end

    // Microsecond tick
    assign tick_count_next = {1'b0, tick_count_q} + 11'd1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tick_count_q <= '0;
        tick_q <= 1'b0;
      end else if (tick_count_next >= {1'b0, time_base_q}) begin
        tick_count_q <= '0;
        tick_q <= 1'b1;
      end else begin
        tick_count_q <= tick_count_next[9:0];
        tick_q <= 1'b0;
      end
    end

    assign svc_npt_tick_us = tick_q;
    assign svc_npt_timeout_us = timeout_q;

    // Read data
    always_comb begin
      ctrl_read_data = '0;
      if (access.offset[13:8] == OFFSET_XLATE_ENCLAVE[13:8]) begin
        ctrl_read_data = block_read(cfg[BLOCK_ENCLAVE], access.offset[7:2], 1'b1);
      end else if (access.offset[13:8] == OFFSET_XLATE_HOST[13:8]) begin
        ctrl_read_data = block_read(cfg[BLOCK_HOST], access.offset[7:2], 1'b0);
      end else if (access.offset == OFFSET_TIME_BASE) begin
        ctrl_read_data = 32'(time_base_q);
      end else if (access.offset == OFFSET_CPL_TIMEOUT) begin
        ctrl_read_data = 32'(timeout_q);
      end
    end
  end

endmodule
