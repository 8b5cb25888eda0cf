// Anti-replay windows
module gva_seal_replay
  import gva_pkg::*;
  import gva_seal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record check
    input  logic            check_valid,
    output logic            check_ready,
    input  context_t        check_context,
    input  record_counter_t check_counter,
    output logic            result_valid,
    output logic            result_accept,

    // Mark restore and read-back
    input  logic            restore_valid,
    input  context_t        restore_context,
    input  record_counter_t restore_mark,
    input  context_t        read_context,
    output record_counter_t read_mark,
    output logic            read_seen
);

  localparam int unsigned WINDOW = 64;
  localparam int unsigned HALF_W = RECORD_COUNTER_W / 2;
  localparam int unsigned SHIFT_W = $clog2(WINDOW);

  typedef logic [WINDOW-1:0] window_t;

  // Window state, bit k stands for mark - k
  record_counter_t            mark_q            [NUM_CONTEXTS];
  window_t                    window_q          [NUM_CONTEXTS];
  context_mask_t              seen_q;

  // Pending restore
  logic                       restore_pending_q;
  context_t                   restore_context_q;
  record_counter_t            restore_mark_q;

  // Stage 1: state read
  logic                       read_valid_q;
  logic                       read_restore_q;
  context_t                   read_context_q;
  record_counter_t            read_value_q;
  record_counter_t            read_mark_q;
  logic                       read_seen_q;

  // Stage 2: compare halves
  logic                       compare_valid_q;
  logic            [HALF_W:0] low_difference_q;
  logic                       high_equal_q;
  logic                       high_one_below_q;
  logic                       high_greater_q;
  logic                       window_bit_q;

  logic                       start;
  logic                       start_restore;

  assign check_ready = !read_valid_q && !compare_valid_q && !restore_pending_q;
  assign start_restore = restore_pending_q && !read_valid_q && !compare_valid_q;
  assign start = start_restore || (check_valid && check_ready);

  // Hold a restore until the pipeline is empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_pending_q <= 1'b0;
      restore_context_q <= '0;
      restore_mark_q    <= '0;
    end else if (restore_valid) begin
      restore_pending_q <= 1'b1;
      restore_context_q <= restore_context;
      restore_mark_q    <= restore_mark;
    end else if (start_restore) begin
      restore_pending_q <= 1'b0;
    end
  end

  // Read the context's window, the fields behind a clock gate
  logic read_clk;

  gva_clock_gate u_read_gate (
      .clk        (clk),
      .enable     (start),
      .test_enable(1'b0),
      .clk_gated  (read_clk)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= start;
    end
  end

  always_ff @(posedge read_clk or negedge rst_n) begin
    if (!rst_n) begin
      read_restore_q <= 1'b0;
      read_context_q <= '0;
      read_value_q   <= '0;
      read_mark_q    <= '0;
      read_seen_q    <= 1'b0;
    end else begin
      read_restore_q <= start_restore;
      read_context_q <= start_restore ? restore_context_q : check_context;
      read_value_q   <= start_restore ? restore_mark_q : check_counter;
      read_mark_q    <= mark_q[start_restore ? restore_context_q : check_context];
      read_seen_q    <= seen_q[start_restore ? restore_context_q : check_context];
    end
  end

  // The window cannot change while an operation is in the pipeline, so the later stages read it
  // in place rather than from a copy taken at stage 1.
  window_t               current_window;
  logic    [SHIFT_W-1:0] below_index;

  assign current_window = window_q[read_context_q];
  assign below_index = read_mark_q[SHIFT_W-1:0] - read_value_q[SHIFT_W-1:0];

  // Compare the low half, and the high half three ways
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q  <= 1'b0;
      low_difference_q <= '0;
      high_equal_q     <= 1'b0;
      high_one_below_q <= 1'b0;
      high_greater_q   <= 1'b0;
      window_bit_q     <= 1'b0;
    end else begin
      compare_valid_q <= read_valid_q;
      if (read_valid_q) begin
        window_bit_q <= current_window[below_index];
        low_difference_q <= {1'b0, read_value_q[HALF_W-1:0]} - {1'b0, read_mark_q[HALF_W-1:0]};
        high_equal_q      <= read_value_q[RECORD_COUNTER_W-1:HALF_W] ==
            read_mark_q[RECORD_COUNTER_W-1:HALF_W];
        high_one_below_q  <= read_value_q[RECORD_COUNTER_W-1:HALF_W] + 1'b1 ==
            read_mark_q[RECORD_COUNTER_W-1:HALF_W];
        high_greater_q    <= read_value_q[RECORD_COUNTER_W-1:HALF_W] >
            read_mark_q[RECORD_COUNTER_W-1:HALF_W];
      end
    end
  end

  // Classify the value against the mark. Stage 1 keeps its fields until the next start, which
  // waits for an empty pipeline, so the write stage reads them from there.
  logic                          borrow;
  logic                          low_zero;
  logic                          above;
  logic                          above_near;
  logic                          below_near;
  logic                          equal;
  logic            [SHIFT_W-1:0] distance;
  logic                          accept;
  logic                          write_state;
  logic                          write_mark;
  record_counter_t               next_mark;
  window_t                       next_window;

  assign borrow = low_difference_q[HALF_W];
  assign low_zero = (low_difference_q[HALF_W-1:0] == '0);
  assign above = high_greater_q || (high_equal_q && !borrow && !low_zero);
  assign above_near = high_equal_q && !borrow && !low_zero &&
      (low_difference_q[HALF_W-1:SHIFT_W] == '0);
  assign below_near = (low_difference_q[HALF_W-1:SHIFT_W] == '1) &&
      (low_difference_q[SHIFT_W-1:0] != '0) &&
      ((high_equal_q && borrow) || (high_one_below_q && !borrow));
  assign equal = high_equal_q && low_zero;

  // The low bits give the distance in both directions
  assign distance = below_near ? SHIFT_W'(-low_difference_q[SHIFT_W-1:0]) :
      low_difference_q[SHIFT_W-1:0];

  always_comb begin
    accept      = 1'b0;
    write_state = 1'b0;
    write_mark  = 1'b0;
    next_mark   = read_value_q;
    next_window = current_window;
    if (read_restore_q) begin
      write_state = !read_seen_q || above || equal;
      write_mark  = write_state;
      next_window = '1;
    end else if (!read_seen_q) begin
      accept      = 1'b1;
      write_state = 1'b1;
      write_mark  = 1'b1;
      next_window = window_t'(1);
    end else if (above) begin
      accept      = 1'b1;
      write_state = 1'b1;
      write_mark  = 1'b1;
      next_window = above_near ? ((current_window << distance) | window_t'(1)) : window_t'(1);
    end else if (below_near && !window_bit_q) begin
      accept      = 1'b1;
      write_state = 1'b1;
      next_window = current_window | (window_t'(1) << distance);
    end
  end

  // Write the window back through one clock gate per context and field
  context_mask_t state_enable;
  context_mask_t mark_enable;
  logic          state_clk    [NUM_CONTEXTS];
  logic          mark_clk     [NUM_CONTEXTS];

  for (genvar index = 0; index < NUM_CONTEXTS; index++) begin : gen_context
    assign state_enable[index] = compare_valid_q && write_state &&
        (read_context_q == context_t'(index));
    assign mark_enable[index] = state_enable[index] && write_mark;

    gva_clock_gate u_state_gate (
        .clk        (clk),
        .enable     (state_enable[index]),
        .test_enable(1'b0),
        .clk_gated  (state_clk[index])
    );

    gva_clock_gate u_mark_gate (
        .clk        (clk),
        .enable     (mark_enable[index]),
        .test_enable(1'b0),
        .clk_gated  (mark_clk[index])
    );

    window_t         window_r;
    record_counter_t mark_r;
    logic            seen_r;

    always_ff @(posedge state_clk[index] or negedge rst_n) begin
      if (!rst_n) begin
        window_r <= '0;
        seen_r   <= 1'b0;
      end else begin
        window_r <= next_window;
        seen_r   <= 1'b1;
      end
    end

    always_ff @(posedge mark_clk[index] or negedge rst_n) begin
      if (!rst_n) begin
        mark_r <= '0;
      end else begin
        mark_r <= next_mark;
      end
    end

    assign window_q[index] = window_r;
    assign mark_q[index]   = mark_r;
    assign seen_q[index]   = seen_r;
  end

  assign result_valid = compare_valid_q && !read_restore_q;
  assign result_accept = accept;

  // Read-back is combinational
  assign read_mark = mark_q[read_context];
  assign read_seen = seen_q[read_context];

endmodule
