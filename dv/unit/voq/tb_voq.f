+incdir+rtl
rtl/gd_pkg.sv
rtl/gd_ram_1r1w.sv
rtl/gd_voq.sv
dv/unit/voq/tb_voq.sv
