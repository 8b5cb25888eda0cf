rtl/svc/gva_svc_pkg.sv
rtl/svc/gva_svc_gated_reg.sv
rtl/svc/gva_svc_regs.sv
rtl/svc/gva_svc_words.sv
rtl/svc/gva_svc_counters.sv
rtl/svc/gva_svc_ctrl.sv
rtl/svc/gva_svc_irq.sv
rtl/svc/gva_svc_sec.sv
rtl/svc/gva_svc_cpl.sv
rtl/svc/gva_svc.sv
