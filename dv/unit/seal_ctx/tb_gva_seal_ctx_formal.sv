// Sealed-path context registers testbench at the formal sizes
module tb_gva_seal_ctx_formal;

  tb_gva_seal_ctx #(
      .NUM_CONTEXTS    (2),
      .NUM_HOLD_BUFFERS(2)
  ) u_tb ();

endmodule
