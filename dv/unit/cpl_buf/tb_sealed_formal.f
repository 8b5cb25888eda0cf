-f dv/unit/cpl_buf/tb_sealed.f
dv/unit/cpl_buf/tb_gva_read_dir_sealed_formal.sv
