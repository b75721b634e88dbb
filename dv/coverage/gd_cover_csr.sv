// Test plan cover points of the register errors, bound into gd_csr for coverage builds only

module gd_cover_csr
  import gd_pkg::*;
  import gd_csr_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input rc_state_t rc_i,
    input reg_wreq_t wreq,
    input logic      wreq_partial,
    input logic      regs_wr_hit,
    input logic      tbl_wr_hit,
    input logic      irq_wr_hit,
    input reg_wrsp_t tbl_done,
    input reg_rrsp_t rrsp
);

  logic write;
  logic unmapped_write;

  assign write = wreq.valid && !wreq_partial;
  assign unmapped_write = write && !(regs_wr_hit || tbl_wr_hit || irq_wr_hit);

  c_error_unmapped_write: cover property (@(posedge clk_i) disable iff (!rst_ni) unmapped_write);
  c_error_unmapped_read: cover property (@(posedge clk_i) disable iff (!rst_ni) rrsp.valid && rrsp.error);
  c_error_table_write_active: cover property (@(posedge clk_i) disable iff (!rst_ni)
      tbl_done.valid && tbl_done.error && rc_i.active);
  c_error_mask_write_active: cover property (@(posedge clk_i) disable iff (!rst_ni)
      write && rc_i.active && wreq.addr[15:12] == REG_DEP_MASK[15:12]);
  c_error_swap_active: cover property (@(posedge clk_i) disable iff (!rst_ni)
      write && rc_i.active && wreq.addr == REG_BANK_SWAP);
  c_start_write_active: cover property (@(posedge clk_i) disable iff (!rst_ni)
      write && rc_i.active && wreq.addr == REG_RECONF_START);

endmodule

bind gd_csr gd_cover_csr u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rc_i        (rc_i),
    .wreq        (wreq),
    .wreq_partial(wreq_partial),
    .regs_wr_hit (regs_wr_hit),
    .tbl_wr_hit  (tbl_wr_hit),
    .irq_wr_hit  (irq_wr_hit),
    .tbl_done    (tbl_done),
    .rrsp        (rrsp)
);
