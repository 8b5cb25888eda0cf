// Event counters
module gva_svc_counters
  import gva_pkg::*;
  import gva_svc_pkg::*;
#(
    parameter bit SIDE_IS_HOST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Event pulses of every unit that counts on this side
    input gva_events_t [NUM_EVENT_SOURCES-1:0] svc_events,

    // Register access
    input  logic               access_write_valid,
    input  svc_access_t        access,
    output logic        [31:0] counters_read_data,

    // Side H's counters, read by side E
    output svc_counters_t svc_peer_counters,
    input  svc_counters_t peer_svc_counters
);

  localparam int unsigned INCREMENT_W = $clog2(NUM_EVENT_SOURCES + 1);

  svc_counters_t counter_q;
  logic          write_counter;

  assign write_counter = access_write_valid && (access.byte_enable != '0) &&
      (access.offset[13:6] == OFFSET_COUNTER[13:6]);

  for (genvar event_index = 0; event_index < NUM_EVENTS; event_index++) begin : gen_counter
    logic [INCREMENT_W-1:0] increment;
    logic [    COUNTER_W:0] sum;
    logic                   clear;

    // Count the sources that pulse this event
    always_comb begin
      increment = '0;
      for (int source = 0; source < NUM_EVENT_SOURCES; source++) begin
        increment = increment + INCREMENT_W'(svc_events[source][event_index]);
      end
    end

    // Saturate, and let a same-cycle event survive a clear
    assign clear = write_counter && (access.offset[5:2] == 4'(event_index));
    assign sum   = (clear ? '0 : {1'b0, counter_q[event_index]}) + (COUNTER_W + 1)'(increment);

    gva_svc_gated_reg #(
        .WIDTH(COUNTER_W)
    ) u_counter (
        .clk(clk),
        .rst_n(rst_n),
        .enable(clear || (increment != '0)),
        .d(sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0]),
        .q(counter_q[event_index])
    );
  end

  assign svc_peer_counters = counter_q;

  // Fields that the counters do not need
  logic unused_fields;

  assign unused_fields = ^{access.write, access.data};

  // Read data
  always_comb begin
    counters_read_data = '0;
    if (access.offset[13:6] == OFFSET_COUNTER[13:6]) begin
      counters_read_data = counter_q[access.offset[5:2]];
    end else if (!SIDE_IS_HOST && (access.offset[13:6] == OFFSET_PEER_COUNTER[13:6])) begin
      counters_read_data = peer_svc_counters[access.offset[5:2]];
    end
  end

endmodule
