# Free cell list of one ibuf bank: a full proof by k-induction 4 cells deep, and a bounded one 8
# cells deep (the bank of a 16-cell buffer), 26 cycles from reset

[tasks]
depth4
depth8

[options]
depth4: mode prove
depth4: depth 2
depth8: mode bmc
depth8: depth 26

[engines]
depth4: smtbmc yices
depth8: abc bmc3

[script]
depth4: read_slang -D SYNTHESIS -D FORMAL -D GD_CELLS=16 -I . gd_pkg.sv gd_ram_1r1w.sv gd_ibuf_freelist.sv gd_ibuf_freelist_inv.sv gd_ibuf_freelist_fv.sv --top gd_ibuf_freelist_fv -G DEPTH=4
depth8: read_slang -D SYNTHESIS -D FORMAL -D GD_CELLS=16 -I . gd_pkg.sv gd_ram_1r1w.sv gd_ibuf_freelist.sv gd_ibuf_freelist_inv.sv gd_ibuf_freelist_fv.sv --top gd_ibuf_freelist_fv -G DEPTH=8
prep -top gd_ibuf_freelist_fv

[files]
../rtl/gd_pkg.sv
../rtl/gd_assert.svh
../rtl/gd_ram_1r1w.sv
../rtl/gd_ibuf_freelist.sv
gd_fv.svh
gd_ibuf_freelist_inv.sv
gd_ibuf_freelist_fv.sv
