// Sealed read testbench at the formal sizes
module tb_gva_read_dir_sealed_formal;

  tb_gva_read_dir_sealed #(
      .NUM_TAGS    (4),
      .RECORD_BYTES(64)
  ) u_tb ();

endmodule
