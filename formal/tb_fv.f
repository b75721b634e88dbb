+define+GD_NUM_PORTS=4
+define+GD_FLIT_BYTES=64
+define+GD_CELLS=16
+define+GD_NUM_VLS=2
+define+GD_UC_ENTRIES=64
+define+GD_MC_GROUPS=16
+incdir+rtl
+incdir+formal
rtl/gd_pkg.sv
rtl/gd_reconf_start.sv
rtl/gd_reconf_mask.sv
rtl/gd_reconf_token.sv
rtl/gd_reconf_done.sv
rtl/gd_reconf.sv
rtl/gd_ram_sp.sv
rtl/gd_ram_1r1w.sv
rtl/gd_ibuf_freelist.sv
rtl/gd_ibuf_store.sv
rtl/gd_ibuf_read.sv
rtl/gd_ibuf_credit.sv
rtl/gd_ibuf.sv
formal/gd_reconf_fv.sv
formal/gd_ibuf_freelist_inv.sv
formal/gd_ibuf_freelist_fv.sv
formal/gd_ibuf_fv.sv
formal/tb_fv.sv
