// Interrupt requests
module gva_svc_irq
  import gva_pkg::*;
  import gva_svc_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = NUM_IRQ_SOURCES
) (
    input logic clk,
    input logic rst_n,

    input logic  [NUM_SOURCES-1:0]               regs_irq_raise,
    input logic  [NUM_SOURCES-1:0][VECTOR_W-1:0] regs_irq_vector,
    input pnum_t                                 peer_pnum_next,

    output logic     svc_txo_irq_valid,
    output gva_irq_t svc_txo_irq,
    input  logic     txo_svc_irq_ready
);

  localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES);

  logic     [NUM_SOURCES-1:0] pending_q;
  pnum_t    [NUM_SOURCES-1:0] stamp_q;
  logic     [NUM_SOURCES-1:0] grant;
  logic     [NUM_SOURCES-1:0] after_last;
  logic     [   SOURCE_W-1:0] grant_index;
  logic     [   VECTOR_W-1:0] grant_vector;
  pnum_t                      grant_stamp;
  logic     [   SOURCE_W-1:0] last_grant_q;
  logic                       output_load;
  logic                       output_valid_q;
  gva_irq_t                   output_q;

  // Pick the lowest pending source above the last one served, else the
  // lowest pending source; every index is a constant, because the number
  // of sources need not be a power of two
  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      after_last[source] = (SOURCE_W'(source) > last_grant_q);
    end
    grant = '0;
    for (int source = NUM_SOURCES - 1; source >= 0; source--) begin
      if (pending_q[source]) begin
        grant = '0;
        grant[source] = 1'b1;
      end
    end
    for (int source = NUM_SOURCES - 1; source >= 0; source--) begin
      if (pending_q[source] && after_last[source]) begin
        grant = '0;
        grant[source] = 1'b1;
      end
    end
  end

  // Select the granted source's vector and stamp
  always_comb begin
    grant_index  = '0;
    grant_vector = '0;
    grant_stamp  = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (grant[source]) begin
        grant_index  = SOURCE_W'(source);
        grant_vector = regs_irq_vector[source];
        grant_stamp  = stamp_q[source];
      end
    end
  end

  assign output_load = (pending_q != '0) && (!output_valid_q || txo_svc_irq_ready);

  // Merge raises into a waiting request, and stamp the latest one so that
  // the interrupt follows every posted write ahead of the newest event
  for (genvar source = 0; source < NUM_SOURCES; source++) begin : gen_source
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[source] <= 1'b0;
      end else if (regs_irq_raise[source] || (output_load && grant[source])) begin
        pending_q[source] <= regs_irq_raise[source];
      end
    end

    gva_svc_gated_reg #(
        .WIDTH($bits(pnum_t))
    ) u_stamp (
        .clk(clk),
        .rst_n(rst_n),
        .enable(regs_irq_raise[source]),
        .d(peer_pnum_next),
        .q(stamp_q[source])
    );
  end

  // Hold the offered request stable until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
    end else if (!output_valid_q || txo_svc_irq_ready) begin
      output_valid_q <= (pending_q != '0);
    end
  end

  gva_svc_gated_reg #(
      .WIDTH($bits(gva_irq_t) + SOURCE_W)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .enable(output_load),
      .d({grant_vector, grant_stamp, grant_index}),
      .q({output_q.vector, output_q.stamp, last_grant_q})
  );

  assign svc_txo_irq_valid = output_valid_q;
  assign svc_txo_irq = output_q;

endmodule
