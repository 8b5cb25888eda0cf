rtl/xlate/gva_xlate_tables.sv
rtl/xlate/gva_xlate.sv
