// Logic of the bridge top between its ports and the units: the reset synchronizer, the RX ports
// that open one cycle after reset, the NPH credits of register reads added to the RX credits,
// the nullify flag put into the TX beats, and the sealed-path events of both sources
// The top itself only connects units, so that each unit and this one can be laid out alone.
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

    // RX credits of rx_parse and the NPH of register reads that svc returns
    input  gva_rx_credit_t rxp_enclave_credit,
    input  gva_rx_credit_t rxp_host_credit,
    input  logic           svc_enclave_nph_valid,
    input  logic           svc_host_nph_valid,
    output gva_rx_credit_t ectl_rx_credit,
    output gva_rx_credit_t hctl_rx_credit,

    // TX beats of tx_order with their nullify flags
    input  gva_beat_t txo_enclave_beat,
    input  logic      txo_enclave_nullify,
    input  gva_beat_t txo_host_beat,
    input  logic      txo_host_nullify,
    output gva_beat_t ectl_tx_beat,
    output gva_beat_t hctl_tx_beat,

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

  // TX streams, nullify valid with eop
  always_comb begin
    ectl_tx_beat = txo_enclave_beat;
    ectl_tx_beat.nullify = txo_enclave_nullify;
    hctl_tx_beat = txo_host_beat;
    hctl_tx_beat.nullify = txo_host_nullify;
  end

  // Add the NPH of register reads, which svc returns as their completions leave
  always_comb begin
    ectl_rx_credit = rxp_enclave_credit;
    ectl_rx_credit.nph_valid = rxp_enclave_credit.nph_valid || svc_enclave_nph_valid;
    ectl_rx_credit.nph_count = rxp_enclave_credit.nph_count + HDR_CREDIT_W'(svc_enclave_nph_valid);
    hctl_rx_credit = rxp_host_credit;
    hctl_rx_credit.nph_valid = rxp_host_credit.nph_valid || svc_host_nph_valid;
    hctl_rx_credit.nph_count = rxp_host_credit.nph_count + HDR_CREDIT_W'(svc_host_nph_valid);
  end

  // Sealed-path events
  assign sec_events = keys_sec_events | seal_sec_events;

endmodule
