+incdir+rtl
rtl/gd_pkg.sv
rtl/gd_csr_pkg.sv
rtl/gd_csr_axi.sv
rtl/gd_csr_regs.sv
rtl/gd_csr_tbl.sv
rtl/gd_csr_irq.sv
rtl/gd_csr_cnt.sv
rtl/gd_csr.sv
dv/unit/csr/tb_csr.sv
