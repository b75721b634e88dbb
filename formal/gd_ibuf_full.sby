# Cell accounting and overrun of ibuf with 16 cells, bounded, from a full buffer: the harness
# fills every cell by cycle 36 and then lets the inputs go free until cycle 40 (cells) or 46
# (overrun)

[tasks]
cells
overrun

[options]
mode bmc
cells: depth 40
overrun: depth 46

[engines]
abc bmc3

[script]
cells: read_slang -D GD_FV_NO_OVERRUN -D SYNTHESIS -D FORMAL -D GD_NUM_PORTS=4 -D GD_FLIT_BYTES=64 -D GD_CELLS=16 -D GD_NUM_VLS=2 -D GD_UC_ENTRIES=64 -D GD_MC_GROUPS=16 -I . gd_pkg.sv gd_ram_sp.sv gd_ram_1r1w.sv gd_ibuf_freelist.sv gd_ibuf_store.sv gd_ibuf_read.sv gd_ibuf_credit.sv gd_ibuf.sv gd_ibuf_freelist_inv.sv gd_ibuf_fv.sv --top gd_ibuf_fv -G FILL=1
overrun: read_slang -D GD_FV_NO_CELLS -D GD_FV_NO_LIST -D SYNTHESIS -D FORMAL -D GD_NUM_PORTS=4 -D GD_FLIT_BYTES=64 -D GD_CELLS=16 -D GD_NUM_VLS=2 -D GD_UC_ENTRIES=64 -D GD_MC_GROUPS=16 -I . gd_pkg.sv gd_ram_sp.sv gd_ram_1r1w.sv gd_ibuf_freelist.sv gd_ibuf_store.sv gd_ibuf_read.sv gd_ibuf_credit.sv gd_ibuf.sv gd_ibuf_freelist_inv.sv gd_ibuf_fv.sv --top gd_ibuf_fv -G FILL=1
prep -top gd_ibuf_fv

[files]
../rtl/gd_pkg.sv
../rtl/gd_assert.svh
../rtl/gd_ram_sp.sv
../rtl/gd_ram_1r1w.sv
../rtl/gd_ibuf_freelist.sv
../rtl/gd_ibuf_store.sv
../rtl/gd_ibuf_read.sv
../rtl/gd_ibuf_credit.sv
../rtl/gd_ibuf.sv
gd_fv.svh
gd_ibuf_freelist_inv.sv
gd_ibuf_fv.sv
