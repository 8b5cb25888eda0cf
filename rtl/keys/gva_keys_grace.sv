// Grace sweep
module gva_keys_grace
  import gva_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned GRACE_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Microsecond tick and SEAL_GRACE
    input logic               tick_us,
    input logic [GRACE_W-1:0] grace_us,

    // Rollover in stage 2, and contexts zeroized in this cycle
    input logic                    rollover_valid,
    input logic [   CONTEXT_W-1:0] rollover_context,
    input logic [NUM_CONTEXTS-1:0] context_zeroize,

    output logic [NUM_CONTEXTS-1:0] grace_running
);

  // One bit above SEAL_GRACE, so that the sign of now less a deadline tells which came first
  localparam int unsigned TIME_W = GRACE_W + 1;

  logic [      TIME_W-1:0] microseconds_q;
  logic [      TIME_W-1:0] deadline_write;
  logic [      TIME_W-1:0] deadline_read;
  logic [      TIME_W-1:0] deadline_age;
  logic [NUM_CONTEXTS-1:0] grace_running_q;

  // Sweep, which reads in one cycle and checks in the next
  logic [   CONTEXT_W-1:0] sweep_context_q;
  logic [   CONTEXT_W-1:0] check_context_q;
  logic                    check_stale_q;
  logic                    read_touched;
  logic                    check_expired;
  logic                    grace_end;

  // Count microseconds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      microseconds_q <= '0;
    end else if (tick_us) begin
      microseconds_q <= microseconds_q + 1'b1;
    end
  end

  // Store the deadline of a rollover, G + 1 ticks on, so that at least G whole microseconds pass
  assign deadline_write = microseconds_q + TIME_W'(grace_us) + 1'b1;

  gva_ram_1r1w #(
      .WIDTH(TIME_W),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_32x46")
  ) u_deadline_table (
      .clk         (clk),
      .write_enable(rollover_valid),
      .write_addr  (rollover_context),
      .write_data  (deadline_write),
      .read_enable (1'b1),
      .read_addr   (sweep_context_q),
      .read_data   (deadline_read)
  );

  // A rollover or zeroize of the swept context in the read cycle makes the read stale, so the
  // step is skipped until the next pass. One in the check cycle wins over the check in the
  // flag update below.
  assign read_touched = (rollover_valid && (rollover_context == sweep_context_q)) ||
      context_zeroize[sweep_context_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_context_q <= '0;
      check_context_q <= '0;
      check_stale_q   <= 1'b1;
    end else begin
      sweep_context_q <= (sweep_context_q == CONTEXT_W'(NUM_CONTEXTS - 1)) ? '0 :
          sweep_context_q + 1'b1;
      check_context_q <= sweep_context_q;
      check_stale_q <= read_touched;
    end
  end

  // End grace once the deadline has passed
  assign deadline_age = microseconds_q - deadline_read;
  assign check_expired = !deadline_age[TIME_W-1];
  assign grace_end = grace_running_q[check_context_q] && check_expired && !check_stale_q;

  // Grace-running flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grace_running_q <= '0;
    end else begin
      for (int unsigned context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        if (context_zeroize[context_id]) begin
          grace_running_q[context_id] <= 1'b0;
        end else if (rollover_valid && (rollover_context == context_id[CONTEXT_W-1:0])) begin
          grace_running_q[context_id] <= 1'b1;
        end else if (grace_end && (check_context_q == context_id[CONTEXT_W-1:0])) begin
          grace_running_q[context_id] <= 1'b0;
        end
      end
    end
  end

  assign grace_running = grace_running_q;

endmodule
