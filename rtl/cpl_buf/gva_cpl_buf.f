rtl/cpl_buf/gva_cpl_buf.sv
rtl/cpl_buf/gva_read_dir.sv
