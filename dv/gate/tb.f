-f dv/gate/gate.f
rtl/common/gva_pkg.sv
+incdir+dv/tb
dv/tb/gva_tb_pkg.sv
dv/tb/gva_tb_ctl.sv
dv/tb/tb_gva_bridge.sv
