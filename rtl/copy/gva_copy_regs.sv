// Copy engine registers
module gva_copy_regs
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_copy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic                svc_copy_valid,
    input  gva_sec_req_t        svc_copy_req,
    output logic                copy_svc_rsp_valid,
    output logic         [31:0] copy_svc_rdata,

    // Engine state shown in the registers
    input copy_state_e state,
    input copy_cause_e stop_cause,
    input copy_index_t stop_index,
    input copy_index_t consumer,

    // Settings toward the ring
    output logic        [  ADDR_W-1:2] ring_base,
    output logic        [         3:0] ring_log2,
    output copy_index_t                producer,
    output logic                       enable,
    output logic                       irq_enable,
    output logic        [VECTOR_W-1:0] vector,
    output logic                       consumer_write,
    output copy_index_t                consumer_value,
    output logic                       error_clear
);

  logic        [    ADDR_W-1:9] base_q;
  logic        [           3:0] log2_q;
  copy_index_t                  producer_q;
  logic                         enable_q;
  logic                         irq_enable_q;
  logic        [  VECTOR_W-1:0] vector_q;
  logic        [REG_ADDR_W-1:0] offset;
  logic        [          31:0] write_mask;
  logic        [          31:0] write_data;
  logic                         writing;
  logic                         in_range;
  logic                         configurable;
  logic        [          31:0] read_data;
  logic        [           3:0] size_written;

  // Decode the access
  assign offset = {svc_copy_req.dw_addr, 2'b00};
  assign in_range = (offset >= OFFSET_COPY) && (offset <= OFFSET_COPY_LAST);
  assign writing = svc_copy_valid && svc_copy_req.write && in_range;
  assign write_mask = {
    {8{svc_copy_req.byte_enable[3]}},
    {8{svc_copy_req.byte_enable[2]}},
    {8{svc_copy_req.byte_enable[1]}},
    {8{svc_copy_req.byte_enable[0]}}
  };
  assign configurable = (state == COPY_STATE_IDLE) && !enable_q;

  // Merge the written bytes into the current value
  always_comb begin
    case (offset)
      OFFSET_COPY_RING_BASE_LO: read_data = {base_q[31:9], 9'h000};
      OFFSET_COPY_RING_BASE_HI: read_data = base_q[63:32];
      OFFSET_COPY_RING_SIZE: read_data = {28'h0, log2_q};
      OFFSET_COPY_PRODUCER: read_data = {16'h0000, producer_q};
      OFFSET_COPY_CONSUMER: read_data = {16'h0000, consumer};
      OFFSET_COPY_CONTROL: read_data = {19'h0, vector_q, 6'h00, irq_enable_q, enable_q};
      OFFSET_COPY_STATUS: read_data = {stop_index, 8'h00, stop_cause, 2'b00, state};
      // The counters live in svc(E), which answers them itself
      OFFSET_COPY_RECORDS_SPILLED, OFFSET_COPY_RECORDS_FILLED, OFFSET_COPY_DESCRIPTORS_FAILED:
      read_data = '0;
      default: read_data = '0;
    endcase
  end
  assign write_data = (read_data & ~write_mask) | (svc_copy_req.data & write_mask);

  // Clamp the ring size into its range
  always_comb begin
    size_written = write_data[3:0];
    if (write_data[3:0] < 4'(COPY_RING_LOG2_MIN)) begin
      size_written = 4'(COPY_RING_LOG2_MIN);
    end else if (write_data[3:0] > 4'(COPY_RING_LOG2_MAX)) begin
      size_written = 4'(COPY_RING_LOG2_MAX);
    end
  end

  // Apply writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q       <= '0;
      log2_q       <= 4'(COPY_RING_LOG2_MIN);
      producer_q   <= '0;
      enable_q     <= 1'b0;
      irq_enable_q <= 1'b0;
      vector_q     <= '0;
    end else if (writing) begin
      case (offset)
        OFFSET_COPY_RING_BASE_LO: begin
          if (configurable) begin
            base_q[31:9] <= write_data[31:9];
          end
        end
        OFFSET_COPY_RING_BASE_HI: begin
          if (configurable) begin
            base_q[63:32] <= write_data;
          end
        end
        OFFSET_COPY_RING_SIZE: begin
          if (configurable && (svc_copy_req.byte_enable[0])) begin
            log2_q <= size_written;
          end
        end
        OFFSET_COPY_PRODUCER: producer_q <= write_data[15:0];
        OFFSET_COPY_CONTROL: begin
          enable_q     <= write_data[0];
          irq_enable_q <= write_data[1];
          vector_q     <= write_data[12:8];
        end
        default:              ;
      endcase
    end
  end

  // Consumer writes and error clear go to the ring
  assign consumer_write = writing && (offset == OFFSET_COPY_CONSUMER) && configurable &&
      (svc_copy_req.byte_enable[1:0] != '0);
  assign consumer_value = write_data[15:0];
  assign error_clear = writing && (offset == OFFSET_COPY_ERROR_CLEAR) &&
      svc_copy_req.byte_enable[0] && svc_copy_req.data[0] && (state == COPY_STATE_STOPPED);

  // Answer in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_svc_rsp_valid <= 1'b0;
      copy_svc_rdata     <= '0;
    end else begin
      copy_svc_rsp_valid <= svc_copy_valid;
      copy_svc_rdata     <= (svc_copy_valid && !svc_copy_req.write) ? read_data : '0;
    end
  end

  // Bits of the base below the ring size read as written but are taken as zero
  always_comb begin
    ring_base = {base_q, 7'h00};
    for (int bit_index = 9; bit_index < 17; bit_index++) begin
      if (bit_index < int'(log2_q) + 5) begin
        ring_base[bit_index] = 1'b0;
      end
    end
  end

  assign ring_log2 = log2_q;
  assign producer = producer_q;
  assign enable = enable_q;
  assign irq_enable = irq_enable_q;
  assign vector = vector_q;

endmodule
