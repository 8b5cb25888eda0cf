// Single-port RAM wrapper
module gva_ram_sp #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 64,
    parameter string MACRO = "flops",
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // Pick the macro shape
  localparam int unsigned MACRO_WIDTH =
      (MACRO == "fakeram7_64x256") ? 256 : (MACRO == "fakeram_256x128") ? 128 : 64;
  localparam int unsigned MACRO_DEPTH = (MACRO == "fakeram7_64x256") ? 64 : 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (MACRO == "flops") begin : gen_flops
    logic [WIDTH-1:0] memory[DEPTH];

    // Read or write one word
    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          memory[addr] <= write_data;
        end else begin
          read_data <= memory[addr];
        end
      end
    end

    initial begin
      assert (WIDTH * DEPTH <= 4096)
      else $error("gva_ram_sp: %0d bits need a macro", WIDTH * DEPTH);
    end
  end else begin : gen_macro
    logic [PADDED_WIDTH-1:0] write_data_padded;
    logic [PADDED_WIDTH-1:0] read_data_padded;
    logic [MACRO_ADDR_W-1:0] addr_macro;

    // Pad data and address
    assign write_data_padded = PADDED_WIDTH'(write_data);
    assign addr_macro = MACRO_ADDR_W'(addr);
    assign read_data = read_data_padded[WIDTH-1:0];

    initial begin
      assert (DEPTH <= MACRO_DEPTH)
      else $error("gva_ram_sp: depth %0d exceeds %s", DEPTH, MACRO);
    end

    for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
      if (MACRO == "fakeram7_64x256") begin : gen_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write),
            .addr_in(addr_macro),
            .wd_in  (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (read_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == "fakeram_256x128") begin : gen_256x128
        fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write),
            .addr_in(addr_macro),
            .wd_in  (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (read_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : gen_256x64
        fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (enable),
            .we_in  (write),
            .addr_in(addr_macro),
            .wd_in  (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (read_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

endmodule
