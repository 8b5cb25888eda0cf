// Clock and reset of the proof harnesses

module gva_formal_clock (
    output reg clk,
    output wire rst_n
);

  reg [1:0] reset_steps;

  initial begin
    clk = 1'b0;
    reset_steps = 2'd0;
  end

  // Toggle the clock on every solver step
  // The Verilog frontend turns $global_clock into unclocked flops, so the
  // clock cannot stall for a step, which read_slang would allow.
  always @($global_clock) begin
    clk <= !clk;
    if (reset_steps != 2'd3) begin
      reset_steps <= reset_steps + 1'b1;
    end
  end

  assign rst_n = (reset_steps == 2'd3);

endmodule
