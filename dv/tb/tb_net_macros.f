+define+GD_MACROS
rtl/gd_ram_pkg.sv
rtl/gd_ram_sp_tiles.sv
rtl/gd_ram_1r1w_tiles.sv
-f rtl/gd_switch_net.f
-f syn/models/models.f
-f dv/tb/tb.f
