// Two-port RAM wrapper for proofs

module gva_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    // The macro choice does not change behaviour, so the proofs ignore it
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

  // Return free payload data
  // Payload stores (one bus beat wide) only feed data lanes, which no proof
  // reads, so their contents are cut to keep the state space small.
  if (WIDTH == gva_pkg::DATA_W) begin : gen_payload
    (* anyseq *) logic [WIDTH-1:0] free_data;
    assign read_data = free_data;
  end else begin : gen_exact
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
  end

endmodule
