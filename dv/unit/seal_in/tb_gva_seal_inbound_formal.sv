// Inbound record stage testbench at the formal sizes
module tb_gva_seal_inbound_formal;

  tb_gva_seal_inbound #(
      .NUM_CONTEXTS    (2),
      .NUM_HOLD_BUFFERS(2),
      .RECORD_BYTES    (64)
  ) u_tb ();

endmodule
