+incdir+rtl
rtl/gd_pkg.sv
rtl/gd_tx_credit.sv
dv/unit/tx/tb_tx_credit.sv
