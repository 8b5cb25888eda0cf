// Clock-gated register for equivalence proofs

// The RTL gates the clock with a latch that holds the enable while the clock is low, so the
// register takes d at a rising edge exactly when enable is set before it. This model gives the
// same register on the main clock with an enable, which the proof's single clock can express.
// Both sides of a proof read it.
module gva_svc_gated_reg #(
    parameter int unsigned WIDTH = 32,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q <= RESET_VALUE;
    end else if (enable) begin
      q <= d;
    end
  end

endmodule
