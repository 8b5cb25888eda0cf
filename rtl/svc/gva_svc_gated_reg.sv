// Clock-gated register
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

  logic clk_gated;

  // Gate the clock instead of a hold mux on every bit, because ASAP7 flops
  // have no enable. The wrapper latches the enable while clk is low, so the
  // enable only has to meet setup to the rising edge.
  gva_clock_gate u_clock_gate (
      .clk(clk),
      .enable(enable),
      .test_enable(1'b0),
      .clk_gated(clk_gated)
  );

  always_ff @(posedge clk_gated or negedge rst_n) begin
    if (!rst_n) begin
      q <= RESET_VALUE;
    end else begin
      q <= d;
    end
  end

endmodule
