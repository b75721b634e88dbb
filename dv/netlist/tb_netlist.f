+incdir+rtl
rtl/gd_pkg.sv
-f syn/models/models.f
+define+GD_NETLIST
dv/netlist/gd_switch_gate.sv
dv/netlist/gd_known_check.sv
-f dv/tb/tb.f
