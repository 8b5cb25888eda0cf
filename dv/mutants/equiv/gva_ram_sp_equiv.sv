// Single-port RAM for equivalence proofs

module gva_ram_sp #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 64,
    // Both sides read the same model, so the macro choice drops out
    /* verilator lint_off UNUSEDPARAM */
    parameter string MACRO = "flops",
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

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

endmodule
