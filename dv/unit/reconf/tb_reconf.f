+incdir+rtl
rtl/gd_pkg.sv
rtl/gd_reconf_start.sv
rtl/gd_reconf_mask.sv
rtl/gd_reconf_token.sv
rtl/gd_reconf_done.sv
rtl/gd_reconf.sv
dv/unit/reconf/tb_reconf_pkg.sv
dv/unit/reconf/tb_reconf.sv
