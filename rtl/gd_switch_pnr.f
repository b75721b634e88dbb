+define+GD_NUM_PORTS=4
+define+GD_FLIT_BYTES=64
+define+GD_CELLS=128
+define+GD_MACROS
rtl/gd_ram_pkg.sv
rtl/gd_ram_sp_tiles.sv
rtl/gd_ram_1r1w_tiles.sv
-f rtl/gd_switch.f
