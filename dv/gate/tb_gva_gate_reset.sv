// Gate-level reset testbench

module tb_gva_gate_reset;
  import gva_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n;

  // Inputs of both controllers and the key port
  logic enclave_rx_valid;
  gva_beat_t enclave_rx_beat;
  logic [2:0] enclave_rx_bar;
  logic enclave_tx_ready;
  gva_tx_credit_t enclave_tx_credit;
  logic enclave_irq_ready;
  gva_link_status_t enclave_status;
  logic host_rx_valid;
  gva_beat_t host_rx_beat;
  logic [2:0] host_rx_bar;
  logic host_tx_ready;
  gva_tx_credit_t host_tx_credit;
  logic host_irq_ready;
  gva_link_status_t host_status;
  logic key_valid;
  logic [3:0] key_context;
  logic key_slot;
  logic key_zeroize;
  logic [255:0] key_data;

  // Outputs
  logic enclave_rx_ready;
  gva_rx_credit_t enclave_rx_credit;
  logic enclave_tx_valid;
  gva_beat_t enclave_tx_beat;
  logic enclave_irq_valid;
  logic [4:0] enclave_irq_vector;
  logic host_rx_ready;
  gva_rx_credit_t host_rx_credit;
  logic host_tx_valid;
  gva_beat_t host_tx_beat;
  logic host_irq_valid;
  logic [4:0] host_irq_vector;
  logic key_ready;

  gva_bridge u_bridge (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ectl_brg_rx_valid   (enclave_rx_valid),
      .ectl_brg_rx_beat    (enclave_rx_beat),
      .ectl_brg_rx_bar     (enclave_rx_bar),
      .brg_ectl_rx_ready   (enclave_rx_ready),
      .brg_ectl_rx_credit  (enclave_rx_credit),
      .brg_ectl_tx_valid   (enclave_tx_valid),
      .brg_ectl_tx_beat    (enclave_tx_beat),
      .ectl_brg_tx_ready   (enclave_tx_ready),
      .ectl_brg_tx_credit  (enclave_tx_credit),
      .brg_ectl_irq_valid  (enclave_irq_valid),
      .brg_ectl_irq_vector (enclave_irq_vector),
      .ectl_brg_irq_ready  (enclave_irq_ready),
      .ectl_brg_status     (enclave_status),
      .hctl_brg_rx_valid   (host_rx_valid),
      .hctl_brg_rx_beat    (host_rx_beat),
      .hctl_brg_rx_bar     (host_rx_bar),
      .brg_hctl_rx_ready   (host_rx_ready),
      .brg_hctl_rx_credit  (host_rx_credit),
      .brg_hctl_tx_valid   (host_tx_valid),
      .brg_hctl_tx_beat    (host_tx_beat),
      .hctl_brg_tx_ready   (host_tx_ready),
      .hctl_brg_tx_credit  (host_tx_credit),
      .brg_hctl_irq_valid  (host_irq_valid),
      .brg_hctl_irq_vector (host_irq_vector),
      .hctl_brg_irq_ready  (host_irq_ready),
      .hctl_brg_status     (host_status),
      .kmgr_brg_key_valid  (key_valid),
      .brg_kmgr_key_ready  (key_ready),
      .kmgr_brg_key_context(key_context),
      .kmgr_brg_key_slot   (key_slot),
      .kmgr_brg_key_zeroize(key_zeroize),
      .kmgr_brg_key_data   (key_data)
  );

  always #2 clk = ~clk;

  int passed;
  int failed;

  // Check one control output
  function automatic void check_known(string name, logic value, string phase);
    if ($isunknown(value)) begin
      failed++;
      if (failed <= 20) begin
        $display("[%0t] gate_reset: %s is unknown %s", $time, name, phase);
      end
    end else begin
      passed++;
    end
  endfunction

  // Check every control output of both sides and the key port
  function automatic void check_controls(string phase);
    check_known("enclave rx_ready", enclave_rx_ready, phase);
    check_known("enclave tx_valid", enclave_tx_valid, phase);
    check_known("enclave irq_valid", enclave_irq_valid, phase);
    check_known("enclave ph credit release", enclave_rx_credit.ph_valid, phase);
    check_known("enclave pd credit release", enclave_rx_credit.pd_valid, phase);
    check_known("enclave nph credit release", enclave_rx_credit.nph_valid, phase);
    check_known("enclave npd credit release", enclave_rx_credit.npd_valid, phase);
    check_known("host rx_ready", host_rx_ready, phase);
    check_known("host tx_valid", host_tx_valid, phase);
    check_known("host irq_valid", host_irq_valid, phase);
    check_known("host ph credit release", host_rx_credit.ph_valid, phase);
    check_known("host pd credit release", host_rx_credit.pd_valid, phase);
    check_known("host nph credit release", host_rx_credit.nph_valid, phase);
    check_known("host npd credit release", host_rx_credit.npd_valid, phase);
    check_known("key port ready", key_ready, phase);
  endfunction

  initial begin
    // Hold reset with idle controllers and unknown data
    rst_n = 1'b0;
    key_valid = 1'b0;
    key_context = 'x;
    key_slot = 1'bx;
    key_zeroize = 1'bx;
    key_data = 'x;
    enclave_rx_valid = 1'b0;
    enclave_rx_beat = 'x;
    enclave_rx_bar = 'x;
    enclave_tx_ready = 1'b1;
    enclave_tx_credit = '0;
    enclave_irq_ready = 1'b1;
    enclave_status = '0;
    enclave_status.link_up = 1'b1;
    enclave_status.bus_master_enable = 1'b1;
    host_rx_valid = 1'b0;
    host_rx_beat = 'x;
    host_rx_bar = 'x;
    host_tx_ready = 1'b1;
    host_tx_credit = '0;
    host_irq_ready = 1'b1;
    host_status = '0;
    host_status.link_up = 1'b1;
    host_status.bus_master_enable = 1'b1;
    $display("gate_reset: every register starts unknown, reset held for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);

    // Check the outputs in the last cycle of reset
    @(negedge clk);
    check_controls("in reset");
    rst_n = 1'b1;

    // Check them in every cycle after reset
    $display("gate_reset: reset released, checking %0d cycles", CHECK_CYCLES);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_controls("after reset");
    end
    $display("gate_reset: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "gate_reset: control outputs unknown");
    end
    $finish;
  end

endmodule
