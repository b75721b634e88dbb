+incdir+rtl
rtl/gd_pkg.sv
rtl/gd_ram_1r1w.sv
rtl/gd_alloc_pkg.sv
rtl/gd_alloc_rr.sv
rtl/gd_alloc_elig.sv
rtl/gd_alloc_req.sv
rtl/gd_voq_req.sv
rtl/gd_voq.sv
dv/unit/voq/tb_voq_req.sv
