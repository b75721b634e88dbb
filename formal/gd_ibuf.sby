# Cell accounting and overrun of ibuf with 16 cells (4 ports, 2 VLs, 64-byte flits), both
# bounded: cells 25 cycles from reset, overrun 33

[tasks]
cells
overrun

[options]
mode bmc
cells: depth 25
overrun: depth 33

[engines]
abc bmc3

[script]
cells: read_slang -D GD_FV_NO_OVERRUN -D GD_FV_NO_LIST -D SYNTHESIS -D FORMAL -D GD_NUM_PORTS=4 -D GD_FLIT_BYTES=64 -D GD_CELLS=16 -D GD_NUM_VLS=2 -D GD_UC_ENTRIES=64 -D GD_MC_GROUPS=16 -I . gd_pkg.sv gd_ram_sp.sv gd_ram_1r1w.sv gd_ibuf_freelist.sv gd_ibuf_store.sv gd_ibuf_read.sv gd_ibuf_credit.sv gd_ibuf.sv gd_ibuf_freelist_inv.sv gd_ibuf_fv.sv --top gd_ibuf_fv
overrun: read_slang -D GD_FV_NO_CELLS -D GD_FV_NO_LIST -D SYNTHESIS -D FORMAL -D GD_NUM_PORTS=4 -D GD_FLIT_BYTES=64 -D GD_CELLS=16 -D GD_NUM_VLS=2 -D GD_UC_ENTRIES=64 -D GD_MC_GROUPS=16 -I . gd_pkg.sv gd_ram_sp.sv gd_ram_1r1w.sv gd_ibuf_freelist.sv gd_ibuf_store.sv gd_ibuf_read.sv gd_ibuf_credit.sv gd_ibuf.sv gd_ibuf_freelist_inv.sv gd_ibuf_fv.sv --top gd_ibuf_fv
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
