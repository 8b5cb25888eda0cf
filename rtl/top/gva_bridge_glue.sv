// Logic of the bridge top between its ports and the units: the reset synchronizer, the RX ports
// that open one cycle after reset, the NPH credits of register reads added to the RX credits, and
// the sealed-path events of both sources
// The top itself only connects units and wires fields of its port structures, so that each unit
// and this one can be laid out alone.
module gva_bridge_glue
  import gva_pkg::*;
  import gva_seal_pkg::gva_sec_events_t;
(
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync,

    // RX valid and ready of both sides, between the ports and rx_parse
    input  logic ectl_rx_valid,
    input  logic hctl_rx_valid,
    output logic rxp_enclave_valid,
    output logic rxp_host_valid,
    input  logic rxp_enclave_ready,
    input  logic rxp_host_ready,
    output logic ectl_rx_ready,
    output logic hctl_rx_ready,

    // NPH credit releases of rx_parse and the NPH of register reads that svc returns
    input  logic                    rxp_enclave_nph_valid,
    input  logic [HDR_CREDIT_W-1:0] rxp_enclave_nph_count,
    input  logic                    rxp_host_nph_valid,
    input  logic [HDR_CREDIT_W-1:0] rxp_host_nph_count,
    input  logic                    svc_enclave_nph_valid,
    input  logic                    svc_host_nph_valid,
    output logic                    ectl_rx_nph_valid,
    output logic [HDR_CREDIT_W-1:0] ectl_rx_nph_count,
    output logic                    hctl_rx_nph_valid,
    output logic [HDR_CREDIT_W-1:0] hctl_rx_nph_count,

    // Sealed-path events of the key store and the sealing stages, for svc(E)
    input  gva_sec_events_t keys_sec_events,
    input  gva_sec_events_t seal_sec_events,
    output gva_sec_events_t sec_events
);

  // Reset
  gva_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n_async(rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // Open the RX ports one cycle after reset ends
  // Internal ready terms are high while their stages sit in reset, so the ports are gated here.
  logic ports_open_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      ports_open_q <= 1'b0;
    end else begin
      ports_open_q <= 1'b1;
    end
  end

  assign rxp_enclave_valid = ectl_rx_valid && ports_open_q;
  assign rxp_host_valid = hctl_rx_valid && ports_open_q;
  assign ectl_rx_ready = rxp_enclave_ready && ports_open_q;
  assign hctl_rx_ready = rxp_host_ready && ports_open_q;

  // Add the NPH of register reads, which svc returns as their completions leave
  assign ectl_rx_nph_valid = rxp_enclave_nph_valid || svc_enclave_nph_valid;
  assign ectl_rx_nph_count = rxp_enclave_nph_count + HDR_CREDIT_W'(svc_enclave_nph_valid);
  assign hctl_rx_nph_valid = rxp_host_nph_valid || svc_host_nph_valid;
  assign hctl_rx_nph_count = rxp_host_nph_count + HDR_CREDIT_W'(svc_host_nph_valid);

  // Sealed-path events
  assign sec_events = keys_sec_events | seal_sec_events;

endmodule
