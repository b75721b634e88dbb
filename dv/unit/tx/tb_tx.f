+incdir+rtl
rtl/gd_pkg.sv
rtl/gd_ram_1r1w.sv
rtl/gd_tx_fifo.sv
rtl/gd_tx_credit.sv
rtl/gd_tx.sv
dv/unit/tx/tb_tx.sv
