+incdir+rtl
rtl/gd_pkg.sv
rtl/gd_alloc_pkg.sv
rtl/gd_alloc_rr.sv
rtl/gd_alloc_elig.sv
rtl/gd_alloc_vlarb.sv
rtl/gd_alloc_req.sv
rtl/gd_alloc_round.sv
rtl/gd_alloc_match.sv
rtl/gd_alloc_hold.sv
rtl/gd_alloc_mcres.sv
rtl/gd_alloc_ucres.sv
rtl/gd_alloc.sv
rtl/gd_voq_req.sv
dv/unit/alloc/gd_alloc_harness.sv
dv/unit/alloc/tb_alloc_pkg.sv
dv/unit/alloc/tb_alloc.sv
