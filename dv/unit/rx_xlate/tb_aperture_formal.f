-f dv/unit/rx_xlate/tb_aperture.f
dv/unit/rx_xlate/tb_gva_xlate_aperture_formal.sv
