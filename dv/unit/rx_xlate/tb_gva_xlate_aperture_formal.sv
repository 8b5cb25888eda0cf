// Metadata aperture segment testbench at the formal record size
module tb_gva_xlate_aperture_formal;

  tb_gva_xlate_aperture #(.RECORD_BYTES(64)) u_tb ();

endmodule
