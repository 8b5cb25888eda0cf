-f dv/gate/gate.f
rtl/common/gva_pkg.sv
dv/gate/tb_gva_gate_reset.sv
