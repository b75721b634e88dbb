+incdir+rtl
rtl/gd_pkg.sv
rtl/gd_alloc_pkg.sv
rtl/gd_alloc_mcres.sv
dv/unit/alloc/tb_alloc_mcres.sv
