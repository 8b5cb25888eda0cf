// Interrupt requests
module gva_svc_irq
  import gva_pkg::*;
  import gva_svc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  [NUM_IRQ_SOURCES-1:0]               regs_irq_raise,
    input logic  [NUM_IRQ_SOURCES-1:0][VECTOR_W-1:0] regs_irq_vector,
    input pnum_t                                     peer_pnum_next,

    output logic     svc_txo_irq_valid,
    output gva_irq_t svc_txo_irq,
    input  logic     txo_svc_irq_ready
);

  localparam int unsigned SOURCE_W = $clog2(NUM_IRQ_SOURCES);

  logic     [NUM_IRQ_SOURCES-1:0] pending_q;
  pnum_t    [NUM_IRQ_SOURCES-1:0] stamp_q;
  logic     [NUM_IRQ_SOURCES-1:0] grant;
  logic     [       SOURCE_W-1:0] grant_index;
  logic     [       SOURCE_W-1:0] last_grant_q;
  logic                           output_load;
  logic                           output_valid_q;
  gva_irq_t                       output_q;

  // Pick the next pending source after the last one served, wrapping at
  // the number of sources, which need not be a power of two
  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int step = NUM_IRQ_SOURCES; step >= 1; step--) begin
      logic [SOURCE_W:0] candidate;
      candidate = {1'b0, last_grant_q} + (SOURCE_W + 1)'(step);
      if (candidate >= (SOURCE_W + 1)'(NUM_IRQ_SOURCES)) begin
        candidate = candidate - (SOURCE_W + 1)'(NUM_IRQ_SOURCES);
      end
      if (pending_q[candidate[SOURCE_W-1:0]]) begin
        grant = '0;
        grant[candidate[SOURCE_W-1:0]] = 1'b1;
        grant_index = candidate[SOURCE_W-1:0];
      end
    end
  end

  assign output_load = (pending_q != '0) && (!output_valid_q || txo_svc_irq_ready);

  // Merge raises into a waiting request, and stamp the latest one so that
  // the interrupt follows every posted write ahead of the newest event
  for (genvar source = 0; source < NUM_IRQ_SOURCES; source++) begin : gen_source
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[source] <= 1'b0;
      end else if (regs_irq_raise[source] || (output_load && grant[source])) begin
        pending_q[source] <= regs_irq_raise[source];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stamp_q[source] <= '0;
      end else if (regs_irq_raise[source]) begin
        stamp_q[source] <= peer_pnum_next;
      end
    end
  end

  // Hold the offered request stable until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
    end else if (!output_valid_q || txo_svc_irq_ready) begin
      output_valid_q <= (pending_q != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_q     <= '0;
      last_grant_q <= '0;
    end else if (output_load) begin
      output_q.vector <= regs_irq_vector[grant_index];
      output_q.stamp  <= stamp_q[grant_index];
      last_grant_q    <= grant_index;
    end
  end

  assign svc_txo_irq_valid = output_valid_q;
  assign svc_txo_irq = output_q;

endmodule
