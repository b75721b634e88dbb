+incdir+rtl
+incdir+dv/unit/ibuf
rtl/gd_pkg.sv
rtl/gd_ram_sp.sv
rtl/gd_ram_1r1w.sv
rtl/gd_ibuf_freelist.sv
rtl/gd_ibuf_store.sv
rtl/gd_ibuf_read.sv
rtl/gd_ibuf_credit.sv
rtl/gd_ibuf.sv
dv/unit/ibuf/gd_ibuf_if.sv
dv/unit/ibuf/gd_ibuf_tb_pkg.sv
dv/unit/ibuf/tb_ibuf.sv
