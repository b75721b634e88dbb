+incdir+rtl
rtl/gd_pkg.sv
rtl/gd_ram_sp.sv
rtl/gd_ram_1r1w.sv
rtl/gd_rst_sync.sv
rtl/gd_rx.sv
rtl/gd_route.sv
rtl/gd_drop.sv
rtl/gd_voq.sv
rtl/gd_ibuf.sv
rtl/gd_alloc.sv
rtl/gd_xbar.sv
rtl/gd_tx.sv
rtl/gd_reconf.sv
rtl/gd_csr.sv
rtl/gd_switch.sv
