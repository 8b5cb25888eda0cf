// Outbound sealing stage testbench at the formal sizes
module tb_gva_seal_outbound_formal;

  tb_gva_seal_outbound #(
      .NUM_CONTEXTS(2),
      .RECORD_BYTES(64)
  ) u_tb ();

endmodule
