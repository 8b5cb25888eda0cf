// Single-port RAM wrapper that keeps nothing

module gva_ram_sp #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 64,
    // The macro choice does not change behaviour, so the proofs ignore it
    /* verilator lint_off UNUSEDPARAM */
    parameter string MACRO = "flops",
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ WIDTH-1:0] read_data
);

  // Return free data on every read
  // A proof that uses this model holds whatever the store contains, so it
  // must not depend on the stored words.
  (* anyseq *) logic [WIDTH-1:0] free_data;

  always_ff @(posedge clk) begin
    if (enable && !write) begin
      read_data <= free_data;
    end
  end

endmodule
