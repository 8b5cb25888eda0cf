// Two-port RAM for equivalence proofs

module gva_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    // Both sides read the same model, so the macro choice drops out
    /* verilator lint_off UNUSEDPARAM */
    parameter string MACRO = "flops",
    /* verilator lint_on UNUSEDPARAM */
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

endmodule
