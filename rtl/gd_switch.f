+incdir+rtl
rtl/gd_pkg.sv
rtl/gd_alloc_pkg.sv
rtl/gd_csr_pkg.sv
rtl/gd_ram_sp.sv
rtl/gd_ram_1r1w.sv
rtl/gd_rst_sync.sv
rtl/gd_rx.sv
rtl/gd_route.sv
rtl/gd_drop.sv
rtl/gd_voq.sv
rtl/gd_voq_req.sv
rtl/gd_ibuf_store.sv
rtl/gd_ibuf_freelist.sv
rtl/gd_ibuf_read.sv
rtl/gd_ibuf_credit.sv
rtl/gd_ibuf.sv
rtl/gd_alloc_rr.sv
rtl/gd_alloc_req.sv
rtl/gd_alloc_elig.sv
rtl/gd_alloc_vlarb.sv
rtl/gd_alloc_round.sv
rtl/gd_alloc_match.sv
rtl/gd_alloc_hold.sv
rtl/gd_alloc_mcres.sv
rtl/gd_alloc_ucres.sv
rtl/gd_alloc.sv
rtl/gd_xbar.sv
rtl/gd_tx_fifo.sv
rtl/gd_tx_credit.sv
rtl/gd_tx.sv
rtl/gd_reconf_start.sv
rtl/gd_reconf_mask.sv
rtl/gd_reconf_token.sv
rtl/gd_reconf_done.sv
rtl/gd_reconf.sv
rtl/gd_csr_axi.sv
rtl/gd_csr_regs.sv
rtl/gd_csr_tbl.sv
rtl/gd_csr_irq.sv
rtl/gd_csr_cnt.sv
rtl/gd_csr.sv
rtl/gd_switch.sv
