rtl/copy/gva_copy_regs.sv
rtl/copy/gva_copy_slots.sv
rtl/copy/gva_copy_ring.sv
rtl/copy/gva_copy_issue.sv
rtl/copy/gva_copy_spill.sv
rtl/copy/gva_copy_fill.sv
rtl/copy/gva_copy.sv
