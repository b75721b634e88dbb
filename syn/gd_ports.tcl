# Kind of every unit port, written by syn/gd_port_kinds.py from the RTL; do not edit
set port_kind {
  gd_rst_sync {
    rst_ni external
    rst_no register
  }
  gd_rx {
    cfg_i register
    flit_i external
    link_up_i external
    rc_i register
    room_i register
    rst_ni register
    spare_i register
    cause_o combinational
    cnt_o register
    empty_o register
    hp_o register
    ret_o register
    start_o register
    tok_ret_o combinational
    tok_take_o register
    wr_o register
  }
  gd_route {
    cfg_i register
    hp_i register
    occupancy_i register
    rc_i register
    rst_ni register
    sl2vl_i register
    swap_i combinational
    tbl_i combinational
    up_i register
    init_done_o combinational
    rt_o register
    tbl_o register
  }
  gd_drop {
    cfg_i register
    deq_i combinational
    head_i register
    hol_wait_i register
    next_i register
    out_up_i external
    rc_i register
    rst_ni register
    rt_i register
    sent_i register
    cause_o combinational
    hoq_discard_o register
    rt_o register
    starve_o register
    trim_o register
  }
  gd_voq {
    cfg_i register
    chosen_vl_i register
    credit_i register
    debit_free_i register
    debit_i register
    depart_i combinational
    deq_i register
    grant_mask_i register
    hcell_i register
    hold_i register
    hoq_discard_i register
    pend_i register
    rc_i register
    reach_i register
    res_i register
    res_ptr_i register
    rst_ni register
    rt_i register
    sl2vl_i register
    slot_busy_i register
    starve_i register
    swap_i combinational
    tok_gate_i register
    trim_i register
    up_i register
    dead_o register
    disc_req_o register
    empty_o register
    grant_desc_o combinational
    grant_keep_o combinational
    head_o register
    hol_wait_o register
    mc_cand_o combinational
    mc_mark_o combinational
    mc_old_mark_o combinational
    mc_req_o register
    next_o register
    pop_o combinational
    processed_o combinational
    sent_o register
    short_o register
    starve_o register
    tok_ret_o combinational
    uc_mark_o combinational
    uc_old_mark_o combinational
    uc_req_o register
    vl_req_o register
    wanted_o register
  }
  gd_ibuf {
    cfg_i register
    cnt_i register
    grant_i combinational
    link_up_i external
    peer_done_i combinational
    peer_serv_i register
    ret_i register
    room_i register
    rst_ni register
    tok_ret_i combinational
    tok_take_i register
    wr_i register
    cause_o combinational
    credit_o external
    depart_o combinational
    done_o combinational
    empty_o register
    hcell_o register
    init_done_o combinational
    issue_o combinational
    rd_o register
    room_o register
    serv_o register
    spare_o register
  }
  gd_alloc {
    avail_i combinational
    cur_bank_i register
    disc_req_i register
    done_i combinational
    high_limit_i register
    mc_cand_i combinational
    mc_mark_i combinational
    mc_old_mark_i combinational
    mc_req_i register
    out_up_i external
    rc_active_i register
    room_i register
    rst_ni register
    short_i register
    starve_i register
    tok_gate_i register
    uc_mark_i combinational
    uc_old_mark_i combinational
    uc_req_i register
    vl_high_i register
    vl_req_i register
    vl_weight_i register
    wanted_i register
    chosen_vl_o register
    credit_o register
    debit_free_o register
    debit_o register
    deq_o register
    grant_o register
    hold_o register
    late_old_o combinational
    occupancy_o register
    pend_o register
    res_o register
    res_ptr_o register
    slot_busy_o register
    up_o register
  }
  gd_xbar {
    issue_i combinational
    rd_i register
    rst_ni register
    empty_o register
    flit_o register
    issue_o register
  }
  gd_tx {
    cfg_i register
    debit_i register
    epoch_i register
    flit_i register
    held_i combinational
    held_vl_i register
    hold_i register
    issue_i register
    link_up_i external
    port_en_i combinational
    rst_ni register
    sl2vl_i register
    start_req_i register
    tok_req_i register
    tx_credit_i external
    tx_ready_i external
    avail_o combinational
    cnt_o register
    dead_link_o combinational
    empty_o register
    port_en_o external
    reach_o register
    room_o register
    start_sent_o register
    tok_sent_o register
    tx_flit_o external
  }
  gd_reconf {
    cfg_i register
    csr_start_i combinational
    csr_swap_i register
    dep_mask_i register
    epoch_set_i combinational
    link_up_i external
    processed_i combinational
    rst_ni register
    start_i register
    start_sent_i register
    tok_sent_i register
    bank_o register
    evt_o register
    gate_o register
    port_hold_o register
    start_req_o register
    state_o register
    stuck_in_o register
    stuck_out_o register
    swap_o combinational
    tok_req_o register
  }
  gd_csr {
    cause_i combinational
    cnt_in_i register
    cnt_out_i register
    dead_i register
    empty_i register
    init_done_i combinational
    link_up_i external
    rc_evt_i register
    rc_i register
    rst_ni register
    s_axi_araddr_i external
    s_axi_arprot_i external
    s_axi_arvalid_i external
    s_axi_awaddr_i external
    s_axi_awprot_i external
    s_axi_awvalid_i external
    s_axi_bready_i external
    s_axi_rready_i external
    s_axi_wdata_i external
    s_axi_wstrb_i external
    s_axi_wvalid_i external
    stuck_in_i register
    stuck_out_i register
    tbl_i register
    cfg_o register
    dep_mask_o register
    epoch_set_o combinational
    irq_o external
    s_axi_arready_o external
    s_axi_awready_o external
    s_axi_bresp_o external
    s_axi_bvalid_o external
    s_axi_rdata_o external
    s_axi_rresp_o external
    s_axi_rvalid_o external
    s_axi_wready_o external
    sl2vl_o register
    start_o combinational
    swap_o register
    tbl_o combinational
  }
}

# Combinational crossings
#   gd_alloc.hold_o->gd_tx.held_i: the top takes the valid, credit and room bits of the hold together
#   gd_alloc.late_old_o->gd_csr.cause_i: the top merges the drop causes of every unit into one vector
#   gd_csr.cfg_o->gd_tx.port_en_i: the top gates each port enable with the end of initialization
#   gd_csr.epoch_set_o->gd_reconf.epoch_set_i: a register write is handed on in the cycle it is accepted
#   gd_csr.start_o->gd_reconf.csr_start_i: a register write is handed on in the cycle it is accepted
#   gd_csr.tbl_o->gd_route.tbl_i: a table access is handed on in the cycle it is accepted
#   gd_drop.cause_o->gd_csr.cause_i: the top merges the drop causes of every unit into one vector
#   gd_ibuf.cause_o->gd_csr.cause_i: the top merges the drop causes of every unit into one vector
#   gd_ibuf.depart_o->gd_voq.depart_i: a departure is reported in the cycle the read engine finishes the packet
#   gd_ibuf.done_o->gd_alloc.done_i: the end of a read is reported in the cycle the read engine finishes the packet
#   gd_ibuf.done_o->gd_ibuf.peer_done_i: the end of a read frees its outputs for another input's grant in the same cycle
#   gd_ibuf.init_done_o->gd_csr.init_done_i: the top joins the initialization flags of every input
#   gd_ibuf.init_done_o->gd_tx.port_en_i: the top gates each port enable with the end of initialization
#   gd_ibuf.issue_o->gd_xbar.issue_i: the issue of a read reaches the crossbar's issue register in its own cycle
#   gd_reconf.swap_o->gd_route.swap_i: the bank swap is decoded from the reconfiguration state in the same cycle
#   gd_reconf.swap_o->gd_voq.swap_i: the bank swap is decoded from the reconfiguration state in the same cycle
#   gd_route.init_done_o->gd_csr.init_done_i: the top joins the initialization flags of every input
#   gd_route.init_done_o->gd_tx.port_en_i: the top gates each port enable with the end of initialization
#   gd_rx.cause_o->gd_csr.cause_i: the top merges the drop causes of every unit into one vector
#   gd_rx.tok_ret_o->gd_ibuf.tok_ret_i: the top merges the token returns of rx and voq
#   gd_tx.avail_o->gd_alloc.avail_i: the top clamps each credit figure to the allocator's width
#   gd_tx.dead_link_o->gd_csr.cause_i: the top merges the drop causes of every unit into one vector
#   gd_voq.grant_desc_o->gd_ibuf.grant_i: the descriptor follows a dequeue of the same cycle
#   gd_voq.grant_keep_o->gd_ibuf.grant_i: the keep bit follows a dequeue of the same cycle
#   gd_voq.mc_cand_o->gd_alloc.mc_cand_i: a select of registers by registers, as the allocator's rounds need it in the cycle
#   gd_voq.mc_mark_o->gd_alloc.mc_mark_i: a select of registers by registers, as the allocator's rounds need it in the cycle
#   gd_voq.mc_old_mark_o->gd_alloc.mc_old_mark_i: a select of registers by registers, as the allocator's rounds need it in the cycle
#   gd_voq.pop_o->gd_drop.deq_i: a dequeue that keeps a split multicast head is taken out in its own cycle
#   gd_voq.processed_o->gd_reconf.processed_i: the per-VL flags are formed from the token and queue counts
#   gd_voq.tok_ret_o->gd_ibuf.tok_ret_i: the token return is formed from its arrival and return flags
#   gd_voq.uc_mark_o->gd_alloc.uc_mark_i: a select of registers by registers, as the allocator's rounds need it in the cycle
#   gd_voq.uc_old_mark_o->gd_alloc.uc_old_mark_i: a select of registers by registers, as the allocator's rounds need it in the cycle
