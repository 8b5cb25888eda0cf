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

  gva_xlate_cfg_t [NUM_BLOCKS-1:0] cfg;

  // Read one register of a translation block
  function automatic logic [31:0] block_read(gva_xlate_cfg_t block_cfg, logic [7:0] offset,
                                             logic with_metadata);
    case (offset)
      XLATE_DIRECT0_CTRL:
      return {18'd0, block_cfg.direct0.size_log2, 7'd0, block_cfg.direct0.enable};
      XLATE_DIRECT0_BASE_LO: return block_cfg.direct0.base[31:0];
      XLATE_DIRECT0_BASE_HI: return block_cfg.direct0.base[63:32];
      XLATE_DIRECT1_CTRL:
      return {18'd0, block_cfg.direct1.size_log2, 7'd0, block_cfg.direct1.enable};
      XLATE_DIRECT1_BASE_LO: return block_cfg.direct1.base[31:0];
      XLATE_DIRECT1_BASE_HI: return block_cfg.direct1.base[63:32];
      XLATE_LUT_CTRL: return {18'd0, block_cfg.lut_size_log2, 7'd0, block_cfg.lut_enable};
      XLATE_REQUESTER_CTRL: return 32'(block_cfg.requester_check);
      XLATE_METADATA_BASE_LO: return with_metadata ? block_cfg.metadata_base[31:0] : '0;
      XLATE_METADATA_BASE_HI: return with_metadata ? block_cfg.metadata_base[63:32] : '0;
      XLATE_METADATA_CTRL: return with_metadata ? {18'd0, block_cfg.metadata_size_log2, 8'd0} : '0;
      default: return '0;
    endcase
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
        ctrl_read_data = block_read(cfg[BLOCK_HOST], access.offset[7:0], 1'b0);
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
      logic                  write_block;
      logic           [31:0] merged;
      gva_xlate_cfg_t        cfg_next;

      assign write_block = access_write_valid &&
          (access.offset[13:8] == (block == BLOCK_HOST ? OFFSET_XLATE_HOST[13:8] : OFFSET_XLATE_ENCLAVE[13:8]));
      assign merged = merge_bytes(
          block_read(
              cfg_q[block], access.offset[7:0], block == BLOCK_ENCLAVE
          ),
          access.data,
          access.byte_enable
      );

      // Update the addressed field
      always_comb begin
        cfg_next = cfg_q[block];
        case (access.offset[7:0])
          XLATE_DIRECT0_CTRL: begin
            cfg_next.direct0.enable = merged[0];
            cfg_next.direct0.size_log2 = merged[13:8];
          end
          XLATE_DIRECT0_BASE_LO: cfg_next.direct0.base[31:0] = merged;
          XLATE_DIRECT0_BASE_HI: cfg_next.direct0.base[63:32] = merged;
          XLATE_DIRECT1_CTRL: begin
            cfg_next.direct1.enable = merged[0];
            cfg_next.direct1.size_log2 = merged[13:8];
          end
          XLATE_DIRECT1_BASE_LO: cfg_next.direct1.base[31:0] = merged;
          XLATE_DIRECT1_BASE_HI: cfg_next.direct1.base[63:32] = merged;
          XLATE_LUT_CTRL: begin
            cfg_next.lut_enable = merged[0];
            cfg_next.lut_size_log2 = merged[13:8];
          end
          XLATE_REQUESTER_CTRL: cfg_next.requester_check = merged[0];
          XLATE_METADATA_BASE_LO: begin
            if (block == BLOCK_ENCLAVE) cfg_next.metadata_base[31:0] = merged;
          end
          XLATE_METADATA_BASE_HI: begin
            if (block == BLOCK_ENCLAVE) cfg_next.metadata_base[63:32] = merged;
          end
          XLATE_METADATA_CTRL: begin
            if (block == BLOCK_ENCLAVE) cfg_next.metadata_size_log2 = merged[13:8];
          end
          default: ;
        endcase
      end

      gva_svc_gated_reg #(
          .WIDTH($bits(gva_xlate_cfg_t))
      ) u_cfg (
          .clk(clk),
          .rst_n(rst_n),
          .enable(write_block),
          .d(cfg_next),
          .q(cfg_q[block])
      );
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
        ctrl_read_data = block_read(cfg[BLOCK_ENCLAVE], access.offset[7:0], 1'b1);
      end else if (access.offset[13:8] == OFFSET_XLATE_HOST[13:8]) begin
        ctrl_read_data = block_read(cfg[BLOCK_HOST], access.offset[7:0], 1'b0);
      end else if (access.offset == OFFSET_TIME_BASE) begin
        ctrl_read_data = 32'(time_base_q);
      end else if (access.offset == OFFSET_CPL_TIMEOUT) begin
        ctrl_read_data = 32'(timeout_q);
      end
    end
  end

endmodule
