// Event counters
module gva_svc_counters
  import gva_pkg::*;
  import gva_svc_pkg::*;
  import gva_copy_pkg::*;
#(
    parameter bit SIDE_IS_HOST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Event pulses of every unit that counts on this side
    input gva_events_t [NUM_EVENT_SOURCES-1:0] svc_events,

    // Copy engine events, side E only
    input copy_events_t copy_events,

    // Counter clear by a register write
    input logic                       clear_valid,
    input logic [COUNTER_INDEX_W-1:0] clear_index,

    // Current value of one counter per cycle
    output svc_counter_view_t counter_view
);

  localparam int unsigned NUM_COUNTERS = SIDE_IS_HOST ? NUM_EVENTS : NUM_ENCLAVE_COUNTERS;
  localparam int unsigned INCREMENT_W = $clog2(NUM_EVENT_SOURCES + 1);

  // Every counter is updated once per round of NUM_COUNTERS cycles, so the
  // pending count holds one round of events from every source
  localparam int unsigned PENDING_W = $clog2(NUM_COUNTERS * NUM_EVENT_SOURCES + 1);
  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;
  localparam int unsigned STORE_ADDR_W = $clog2(NUM_COUNTERS);
  localparam logic [COUNTER_INDEX_W-1:0] SLOT_LAST = COUNTER_INDEX_W'(NUM_COUNTERS - 1);

  typedef logic [PENDING_W-1:0] pending_t;

  // Update slot, one counter per cycle in turn
  logic [COUNTER_INDEX_W-1:0] slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= (slot_q == SLOT_LAST) ? '0 : slot_q + 1'b1;
    end
  end

  // Pending counts and clear flags. The flags reset to 1, so the first round
  // after reset writes every stored count from zero.
  pending_t [NUM_COUNTERS-1:0] pending_q;
  logic     [NUM_COUNTERS-1:0] cleared_q;

  for (genvar event_index = 0; event_index < NUM_COUNTERS; event_index++) begin : gen_pending
    logic [INCREMENT_W-1:0] increment;
    logic [    PENDING_W:0] sum;
    logic                   take;
    logic                   clear;

    // Count the sources that pulse this event
    if (event_index < NUM_EVENTS) begin : gen_event
      always_comb begin
        increment = '0;
        for (int source = 0; source < NUM_EVENT_SOURCES; source++) begin
          increment = increment + INCREMENT_W'(svc_events[source][event_index]);
        end
      end
    end else begin : gen_copy
      assign increment = INCREMENT_W'(copy_events[event_index-NUM_EVENTS]);
    end

    // Restart from this cycle's events when the pipeline takes the count or
    // the counter is cleared, so that an event with a clear is counted after it
    assign take  = (slot_q == COUNTER_INDEX_W'(event_index));
    assign clear = clear_valid && (clear_index == COUNTER_INDEX_W'(event_index));
    assign sum   = {1'b0, pending_q[event_index]} + (PENDING_W + 1)'(increment);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[event_index] <= '0;
        cleared_q[event_index] <= 1'b1;
      end else begin
        if (take || clear) begin
          pending_q[event_index] <= PENDING_W'(increment);
        end else begin
          pending_q[event_index] <= sum[PENDING_W] ? PENDING_MAX : sum[PENDING_W-1:0];
        end
        cleared_q[event_index] <= clear || (cleared_q[event_index] && !take);
      end
    end
  end

  // Take the pending count and flag of the slot
  logic                           update_valid_q;
  logic     [COUNTER_INDEX_W-1:0] update_index_q;
  pending_t                       update_pending_q;
  logic                           update_cleared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q   <= 1'b0;
      update_index_q   <= '0;
      update_pending_q <= '0;
      update_cleared_q <= 1'b0;
    end else begin
      update_valid_q   <= 1'b1;
      update_index_q   <= slot_q;
      update_pending_q <= pending_q[slot_q[STORE_ADDR_W-1:0]];
      update_cleared_q <= cleared_q[slot_q[STORE_ADDR_W-1:0]];
    end
  end

  // Add, saturate and write back
  logic [COUNTER_W-1:0] stored_count;
  logic [  COUNTER_W:0] update_sum;
  logic [COUNTER_W-1:0] update_count;
  logic                 update_write;

  assign update_sum = {1'b0, stored_count} + (COUNTER_W + 1)'(update_pending_q);
  assign update_count = update_cleared_q ? COUNTER_W'(update_pending_q) :
      update_sum[COUNTER_W] ? '1 : update_sum[COUNTER_W-1:0];
  assign update_write = update_valid_q && (update_cleared_q || (update_pending_q != '0));

  gva_ram_1r1w #(
      .WIDTH(COUNTER_W),
      .DEPTH(NUM_COUNTERS),
      .MACRO("fakeregfile_32x46")
  ) u_store (
      .clk         (clk),
      .write_enable(update_write),
      .write_addr  (update_index_q[STORE_ADDR_W-1:0]),
      .write_data  (update_count),
      .read_enable (1'b1),
      .read_addr   (slot_q[STORE_ADDR_W-1:0]),
      .read_data   (stored_count)
  );

  // Offer the written count plus the events that arrived since the pipeline
  // took them, which is the count that a read must return
  logic                           view_valid_q;
  logic     [COUNTER_INDEX_W-1:0] view_index_q;
  logic     [      COUNTER_W-1:0] view_count_q;
  logic     [        COUNTER_W:0] view_sum;
  pending_t                       view_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_valid_q <= 1'b0;
      view_index_q <= '0;
      view_count_q <= '0;
    end else begin
      view_valid_q <= update_valid_q;
      view_index_q <= update_index_q;
      view_count_q <= update_count;
    end
  end

  assign view_pending = pending_q[view_index_q[STORE_ADDR_W-1:0]];
  assign view_sum = {1'b0, view_count_q} + (COUNTER_W + 1)'(view_pending);

  always_comb begin
    counter_view = '0;
    counter_view.valid = view_valid_q;
    counter_view.index = view_index_q;
    if (cleared_q[view_index_q[STORE_ADDR_W-1:0]]) begin
      counter_view.value = COUNTER_W'(view_pending);
    end else begin
      counter_view.value = view_sum[COUNTER_W] ? '1 : view_sum[COUNTER_W-1:0];
    end
  end

  // Side H counts no copy engine events
  if (SIDE_IS_HOST) begin : gen_host_unused
    logic unused_copy_events;

    assign unused_copy_events = ^copy_events;
  end

endmodule
