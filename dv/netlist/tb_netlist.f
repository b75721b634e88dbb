+incdir+rtl
rtl/gd_pkg.sv
-f syn/models/models.f
dv/netlist/gd_switch_gate.sv
dv/netlist/gd_known_check.sv
-f dv/tb/tb.f
