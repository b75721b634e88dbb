# Token gating, completion and epoch state of reconf at the small build (4 ports, 2 VLs)

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -D GD_NUM_PORTS=4 -D GD_FLIT_BYTES=64 -D GD_CELLS=64 -D GD_NUM_VLS=2 -D GD_UC_ENTRIES=64 -D GD_MC_GROUPS=16 -I . gd_pkg.sv gd_reconf_start.sv gd_reconf_mask.sv gd_reconf_token.sv gd_reconf_done.sv gd_reconf.sv gd_reconf_fv.sv --top gd_reconf_fv
prep -top gd_reconf_fv

[files]
../rtl/gd_pkg.sv
../rtl/gd_assert.svh
../rtl/gd_reconf_start.sv
../rtl/gd_reconf_mask.sv
../rtl/gd_reconf_token.sv
../rtl/gd_reconf_done.sv
../rtl/gd_reconf.sv
gd_fv.svh
gd_reconf_fv.sv
