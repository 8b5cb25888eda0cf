// Anti-replay windows
module gva_seal_replay
  import gva_pkg::*;
  import gva_seal_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS
    /* verilator lint_on VARHIDDEN */
) (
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
    output logic            read_fresh,
    output logic            read_seen
);

  localparam int unsigned WINDOW = 64;
  localparam int unsigned HALF_W = RECORD_COUNTER_W / 2;
  localparam int unsigned SHIFT_W = $clog2(WINDOW);
  localparam int unsigned INDEX_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1;
  localparam int unsigned ENTRY_W = RECORD_COUNTER_W + WINDOW;

  typedef logic [WINDOW-1:0] window_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Entry of one context, bit k of the window stands for mark - k
  typedef struct packed {
    record_counter_t mark;
    window_t         window;
  } entry_t;

  // Seen bits stay in flops, so that read-back and the first check after reset need no read
  logic            [NUM_CONTEXTS-1:0] seen_q;

  // Post-reset sweep
  logic                               sweep_active_q;
  index_t                             sweep_index_q;

  // Restore held while the pipeline is blocked
  logic                               restore_pending_q;
  index_t                             restore_index_q;
  record_counter_t                    restore_mark_q;

  // Operation fields, kept from issue through the write stage
  logic                               decide_valid_q;
  logic                               write_valid_q;
  logic                               op_restore_q;
  index_t                             op_index_q;
  record_counter_t                    op_value_q;
  logic                               op_seen_q;

  // Compare results for the write stage
  logic            [        HALF_W:0] low_difference_q;
  logic                               high_equal_q;
  logic                               high_one_below_q;
  logic                               high_one_above_q;
  logic                               high_greater_q;
  logic                               window_bit_q;

  // Register file ports
  logic                               entry_write;
  index_t                             entry_write_index;
  entry_t                             entry_write_data;
  logic                               entry_read;
  index_t                             entry_read_index;
  entry_t                             entry_read_data;

  index_t                             check_index;
  index_t                             restore_index;
  index_t                             read_index;

  assign check_index = index_t'(check_context);
  assign restore_index = index_t'(restore_context);
  assign read_index = index_t'(read_context);

  // Choose the operation that enters the read stage. Stage 3 works on the register file output
  // that stage 2 read, so nothing is read while stage 2 is busy, and an operation of the context
  // in stage 3 holds back the next one of the same context until its entry is written.
  logic   restore_request;
  index_t restore_request_index;
  logic   restore_blocked;
  logic   check_blocked;
  logic   start_restore;
  logic   start_check;
  logic   start;

  assign restore_request = restore_pending_q || restore_valid;
  assign restore_request_index = restore_pending_q ? restore_index_q : restore_index;
  assign restore_blocked = sweep_active_q || decide_valid_q ||
      (write_valid_q && (op_index_q == restore_request_index));
  assign check_blocked = sweep_active_q || decide_valid_q ||
      (write_valid_q && (op_index_q == check_index));

  assign start_restore = restore_request && !restore_blocked;
  assign check_ready = !restore_request && !check_blocked;
  assign start_check = check_valid && check_ready;
  assign start = start_restore || start_check;

  // Hold a restore that cannot start at once. A held restore goes first, so a new one that
  // arrives as it starts takes its place.
  logic restore_hold;

  assign restore_hold = restore_valid && !(start_restore && !restore_pending_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_pending_q <= 1'b0;
    end else if (restore_hold) begin
      restore_pending_q <= 1'b1;
    end else if (start_restore) begin
      restore_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (restore_hold) begin
      restore_index_q <= restore_index;
      restore_mark_q  <= restore_mark;
    end
  end

  // Sweep every entry after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == index_t'(NUM_CONTEXTS - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  // Stage 1: read the entry and take the operation
  assign entry_read = start;
  assign entry_read_index = start_restore ? restore_request_index : check_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid_q <= 1'b0;
      write_valid_q  <= 1'b0;
    end else begin
      decide_valid_q <= start;
      write_valid_q  <= decide_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      op_restore_q <= start_restore;
      op_index_q <= entry_read_index;
      op_value_q   <= start_restore ? (restore_pending_q ? restore_mark_q : restore_mark) :
          check_counter;
      op_seen_q <= seen_q[entry_read_index];
    end
  end

  // Stage 2: compare the low half, the high half three ways, and read the window bit
  logic [SHIFT_W-1:0] below_index;

  assign below_index = entry_read_data.mark[SHIFT_W-1:0] - op_value_q[SHIFT_W-1:0];

  always_ff @(posedge clk) begin
    if (decide_valid_q) begin
      window_bit_q <= entry_read_data.window[below_index];
      low_difference_q <= {1'b0, op_value_q[HALF_W-1:0]} - {1'b0, entry_read_data.mark[HALF_W-1:0]};
      high_equal_q     <= op_value_q[RECORD_COUNTER_W-1:HALF_W] ==
          entry_read_data.mark[RECORD_COUNTER_W-1:HALF_W];
      high_one_below_q <= op_value_q[RECORD_COUNTER_W-1:HALF_W] + 1'b1 ==
          entry_read_data.mark[RECORD_COUNTER_W-1:HALF_W];
      high_one_above_q <= op_value_q[RECORD_COUNTER_W-1:HALF_W] ==
          entry_read_data.mark[RECORD_COUNTER_W-1:HALF_W] + 1'b1;
      high_greater_q   <= op_value_q[RECORD_COUNTER_W-1:HALF_W] >
          entry_read_data.mark[RECORD_COUNTER_W-1:HALF_W];
    end
  end

  // Stage 3: classify, shift or merge, and write back. The register file still holds the entry
  // that stage 2 read, because no read was issued while stage 2 was busy.
  logic                 borrow;
  logic                 low_zero;
  logic                 above;
  logic                 above_near;
  logic                 below_near;
  logic   [SHIFT_W-1:0] distance;
  logic                 accept;
  logic                 write_state;
  entry_t               next_entry;

  assign borrow = low_difference_q[HALF_W];
  assign low_zero = (low_difference_q[HALF_W-1:0] == '0);
  assign above = high_greater_q || (high_equal_q && !borrow && !low_zero);
  // A value just above a mark can sit across a carry of the low half, so that its high half is
  // one above the mark's and the low half borrows.
  assign above_near = ((high_equal_q && !borrow && !low_zero) || (high_one_above_q && borrow)) &&
      (low_difference_q[HALF_W-1:SHIFT_W] == '0);
  assign below_near = (low_difference_q[HALF_W-1:SHIFT_W] == '1) &&
      (low_difference_q[SHIFT_W-1:0] != '0) &&
      ((high_equal_q && borrow) || (high_one_below_q && !borrow));

  // The low bits give the distance in both directions
  assign distance = below_near ? SHIFT_W'(-low_difference_q[SHIFT_W-1:0]) :
      low_difference_q[SHIFT_W-1:0];

  always_comb begin
    accept      = 1'b0;
    write_state = 1'b0;
    next_entry  = entry_read_data;
    if (op_restore_q) begin
      // Merge the restored window, in which every counter up to the restored mark is seen
      if (!op_seen_q || above) begin
        write_state       = 1'b1;
        next_entry.mark   = op_value_q;
        next_entry.window = '1;
      end else if (below_near) begin
        write_state       = 1'b1;
        next_entry.window = entry_read_data.window | (~window_t'(0) << distance);
      end else if (low_zero && high_equal_q) begin
        write_state       = 1'b1;
        next_entry.window = '1;
      end
    end else if (!op_seen_q) begin
      accept            = 1'b1;
      write_state       = 1'b1;
      next_entry.mark   = op_value_q;
      next_entry.window = window_t'(1);
    end else if (above) begin
      accept = 1'b1;
      write_state = 1'b1;
      next_entry.mark = op_value_q;
      next_entry.window = above_near ?
          ((entry_read_data.window << distance) | window_t'(1)) : window_t'(1);
    end else if (below_near && !window_bit_q) begin
      accept            = 1'b1;
      write_state       = 1'b1;
      next_entry.window = entry_read_data.window | (window_t'(1) << distance);
    end
  end

  // Write the entry, or zero during the sweep
  assign entry_write = sweep_active_q || (write_valid_q && write_state);
  assign entry_write_index = sweep_active_q ? sweep_index_q : op_index_q;
  assign entry_write_data = sweep_active_q ? '0 : next_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (write_valid_q && write_state) begin
      seen_q[op_index_q] <= 1'b1;
    end
  end

  gva_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_64x64")
  ) u_entries (
      .clk         (clk),
      .write_enable(entry_write),
      .write_addr  (entry_write_index),
      .write_data  (entry_write_data),
      .read_enable (entry_read),
      .read_addr   (entry_read_index),
      .read_data   (entry_read_data)
  );

  assign result_valid  = write_valid_q && !op_restore_q;
  assign result_accept = accept;

  // Read back the marks from a copy that the register block reads every cycle. A write to the
  // context being read lands at the same edge as the read, which then misses it, so the word is
  // marked stale for that cycle and the register block waits for the next read. Writes are at
  // least two cycles apart after the sweep, and the sweep writes each context once, so the next
  // read is fresh.
  logic   written_q;
  index_t written_index_q;
  index_t read_index_q;

  gva_ram_1r1w #(
      .WIDTH(RECORD_COUNTER_W),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_64x64")
  ) u_marks (
      .clk         (clk),
      .write_enable(entry_write),
      .write_addr  (entry_write_index),
      .write_data  (entry_write_data.mark),
      .read_enable (1'b1),
      .read_addr   (read_index),
      .read_data   (read_mark)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= 1'b0;
    end else begin
      written_q <= entry_write;
    end
  end

  always_ff @(posedge clk) begin
    read_index_q <= read_index;
    if (entry_write) begin
      written_index_q <= entry_write_index;
    end
  end

  assign read_fresh = !(written_q && (written_index_q == read_index_q));
  assign read_seen = seen_q[read_index];

  // Context fields above the index are zero at reduced sizes
  logic unused_context_bits;
  assign unused_context_bits = ^{check_context, restore_context, read_context};

endmodule
