// Two-port RAM wrapper
module gva_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    parameter string MACRO = "flops",
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  // Pick the macro shape
  // A request for fakeregfile_128x64 is built from two rows of fakeregfile_64x64. The M4 power
  // straps of the larger macro begin just past its pins, and the router left spacing faults and
  // shorts at every pin edge of it.
  localparam int unsigned MACRO_WIDTH = (MACRO == "fakeregfile_32x46") ? 46 : 64;
  localparam int unsigned MACRO_DEPTH = (MACRO == "fakeregfile_32x46") ? 32 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (MACRO == "flops") begin : gen_flops
    logic [WIDTH-1:0] memory[DEPTH];

    // Write port
    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_addr] <= write_data;
      end
    end

    // Read port
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_addr];
      end
    end

    initial begin
      assert (WIDTH * DEPTH <= 4096)
      else $error("gva_ram_1r1w: %0d bits need a macro", WIDTH * DEPTH);
    end
  end else begin : gen_macro
    logic [PADDED_WIDTH-1:0] write_data_padded;
    logic [MACRO_ADDR_W-1:0] write_addr_macro;
    logic [MACRO_ADDR_W-1:0] read_addr_macro;
    logic [    ROWS-1:0] write_row_enable;
    logic [    ROWS-1:0] read_row_enable;
    logic [PADDED_WIDTH-1:0] row_read_data[ROWS];

    // Pad data and address
    assign write_data_padded = PADDED_WIDTH'(write_data);
    assign write_addr_macro = MACRO_ADDR_W'(write_addr);
    assign read_addr_macro = MACRO_ADDR_W'(read_addr);

    initial begin
      assert (DEPTH <= ROWS * MACRO_DEPTH)
      else $error("gva_ram_1r1w: depth %0d exceeds %0d rows of %s", DEPTH, ROWS, MACRO);
    end

    // Decode the row of each port
    if (ROWS == 1) begin : gen_one_row
      assign write_row_enable = write_enable;
      assign read_row_enable = read_enable;
      assign read_data = row_read_data[0][WIDTH-1:0];
    end else begin : gen_row_select
      logic [ROW_W-1:0] read_row_q;

      for (genvar row = 0; row < ROWS; row++) begin : gen_decode
        assign write_row_enable[row] = write_enable &&
            (write_addr[ADDR_W-1:MACRO_ADDR_W] == ROW_W'(row));
        assign read_row_enable[row] = read_enable &&
            (read_addr[ADDR_W-1:MACRO_ADDR_W] == ROW_W'(row));
      end

      // Keep the row of the last read, since the macros hold their data between reads
      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_row_q <= read_addr[ADDR_W-1:MACRO_ADDR_W];
        end
      end

      assign read_data = row_read_data[read_row_q][WIDTH-1:0];
    end

    for (genvar row = 0; row < ROWS; row++) begin : gen_row
      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        if (MACRO == "fakeregfile_32x46") begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (write_row_enable[row]),
              .waddr_in (write_addr_macro),
              .wdata_in (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (read_row_enable[row]),
              .raddr_in (read_addr_macro),
              .rdata_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (write_row_enable[row]),
              .waddr_in (write_addr_macro),
              .wdata_in (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk),
              .ren_in   (read_row_enable[row]),
              .raddr_in (read_addr_macro),
              .rdata_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end

endmodule
