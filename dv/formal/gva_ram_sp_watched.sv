// Single-port RAM wrapper with one watched word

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
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // Keep one word exactly
  // The address is picked freely once, and every other address reads free
  // data, so a proof about the watched word covers every word of the store.
  // read_slang drops the anyconst attribute, so the address is a flop without
  // reset that holds its free initial value.
  logic [ADDR_W-1:0] watched_addr;
  (* anyseq *) logic [WIDTH-1:0] free_data;
  logic [WIDTH-1:0] watched_word;

  // Hold the watched address
  always_ff @(posedge clk) begin
    watched_addr <= watched_addr;
  end

  // Read or write one word
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        if (addr == watched_addr) begin
          watched_word <= write_data;
        end
      end else begin
        read_data <= (addr == watched_addr) ? watched_word : free_data;
      end
    end
  end

endmodule
