// Indirect table port and the SL-to-VL maps. A TBL_CTRL write with go set becomes one table
// operation: it waits until the initialization sweep is done and is then issued, to every route
// replica for the unicast and multicast tables or locally for the SL-to-VL maps. The write
// response of TBL_CTRL is held until that issue cycle, so that the refusal of a table write
// while ACTIVE is decided in the same cycle in which route would take the write.

`include "gd_assert.svh"

module gd_csr_tbl
  import gd_pkg::*;
  import gd_csr_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  reg_wreq_t        wreq_i,
    output logic             wr_hit_o,
    output logic             wr_error_o,
    output logic             wr_defer_o,
    output reg_wrsp_t        done_o,
    input  reg_rreq_t        rreq_i,
    output logic             rd_hit_o,
    output logic      [31:0] rd_data_o,
    input  logic             init_done_i,
    // The epochs are read through the register file
    /* verilator lint_off UNUSEDSIGNAL */
    input  rc_state_t        rc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             busy_o,
    output sl2vl_t           sl2vl_o,
    output tbl_req_t         tbl_o,
    input  tbl_rsp_t         tbl_i
);

  localparam int unsigned SL2VL_ENTRIES = NUM_PORTS * NUM_SLS;

  typedef struct packed {
    tbl_e        table_sel;
    logic        shadow;
    logic        write;
    logic [11:0] index;
  } ctrl_t;

  ctrl_t ctrl_q;
  logic [31:0] data_q;
  logic pending_q;
  logic reading_q;
  sl2vl_t sl2vl_q;

  logic is_ctrl;
  logic is_data;
  logic go;
  ctrl_t ctrl_new;
  logic ctrl_error;
  logic issue;
  logic refuse;
  logic sl2vl_write;
  logic sl2vl_read;
  logic route_read;
  logic [PORT_W-1:0] sl2vl_port;
  sl_t sl2vl_sl;
  logic sl2vl_bank;
  vl_t sl2vl_read_vl;

  logic read_hit_q;
  logic [31:0] read_data_q;

  // The end of the sweep is taken into a register before a table access may issue, so that no
  // path runs from the units' sweep flags through csr into route within one cycle. The flags
  // never fall again after reset.
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
    end
  end

  function automatic logic index_in_range(tbl_e table_sel, logic [11:0] index);
    logic result;
    case (table_sel)
      TBL_UC: result = 32'(index) < UC_ENTRIES;
      TBL_MC: result = 32'(index) < MC_GROUPS;
      TBL_SL2VL: result = 32'(index) < SL2VL_ENTRIES;
      TBL_RSVD: result = 1'b0;
      default: result = 1'b0;
    endcase
    return result;
  endfunction

  // Write decode
  assign is_ctrl = (wreq_i.addr == REG_TBL_CTRL);
  assign is_data = (wreq_i.addr == REG_TBL_DATA);
  assign go = wreq_i.data[TBL_CTRL_GO_LSB+:TBL_CTRL_GO_WIDTH];

  always_comb begin
    ctrl_new.table_sel = tbl_e'(wreq_i.data[TBL_CTRL_TABLE_LSB+:TBL_CTRL_TABLE_WIDTH]);
    ctrl_new.shadow = wreq_i.data[TBL_CTRL_SHADOW_LSB+:TBL_CTRL_SHADOW_WIDTH];
    ctrl_new.write = wreq_i.data[TBL_CTRL_WRITE_LSB+:TBL_CTRL_WRITE_WIDTH];
    ctrl_new.index = wreq_i.data[TBL_CTRL_INDEX_LSB+:TBL_CTRL_INDEX_WIDTH];
  end

  // Index range, and an SL-to-VL entry must name a VL that exists
  always_comb begin
    ctrl_error = 1'b0;
    if (go) begin
      ctrl_error = !index_in_range(ctrl_new.table_sel, ctrl_new.index) ||
          (ctrl_new.write && ctrl_new.table_sel == TBL_SL2VL &&
           32'(data_q[SL2VL_DATA_VL_LSB+:SL2VL_DATA_VL_WIDTH]) >= NUM_VLS);
    end
  end

  assign wr_hit_o = is_ctrl || is_data;
  assign wr_error_o = (is_ctrl || is_data) && (busy_o || (is_ctrl && ctrl_error));
  assign wr_defer_o = wreq_i.valid && is_ctrl && go && !busy_o && !ctrl_error;

  // Issue, once the sweep is done; a write found ACTIVE is refused and changes nothing
  assign issue = pending_q && init_done_q && !(ctrl_q.write && rc_i.active);
  assign refuse = pending_q && init_done_q && ctrl_q.write && rc_i.active;
  assign done_o.valid = issue || refuse;
  assign done_o.error = refuse;

  assign sl2vl_port = PORT_W'(ctrl_q.index[SL2VL_INDEX_PORT_LSB+:SL2VL_INDEX_PORT_WIDTH]);
  assign sl2vl_sl = ctrl_q.index[SL2VL_INDEX_SL_LSB+:SL2VL_INDEX_SL_WIDTH];
  assign sl2vl_bank = ctrl_q.write ? !rc_i.cur_bank : (rc_i.cur_bank ^ ctrl_q.shadow);
  assign sl2vl_write = issue && ctrl_q.write && (ctrl_q.table_sel == TBL_SL2VL);
  assign sl2vl_read = issue && !ctrl_q.write && (ctrl_q.table_sel == TBL_SL2VL);
  assign route_read = issue && !ctrl_q.write && (ctrl_q.table_sel != TBL_SL2VL);

  always_comb begin
    tbl_o.valid = issue && (ctrl_q.table_sel != TBL_SL2VL);
    tbl_o.write = ctrl_q.write;
    tbl_o.table_sel = ctrl_q.table_sel;
    tbl_o.shadow = ctrl_q.write ? 1'b1 : ctrl_q.shadow;
    tbl_o.index = ctrl_q.index;
    tbl_o.data = data_q;
  end

  always_comb begin
    sl2vl_read_vl = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (32'(sl2vl_port) == port) begin
        sl2vl_read_vl = sl2vl_q[sl2vl_bank][port][sl2vl_sl];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      data_q <= '0;
      pending_q <= 1'b0;
      reading_q <= 1'b0;
      sl2vl_q <= '0;
    end else begin
      if (wreq_i.valid && is_ctrl && !busy_o && !ctrl_error) begin
        ctrl_q <= ctrl_new;
        pending_q <= go;
      end
      if (wreq_i.valid && is_data && !busy_o) begin
        data_q <= wreq_i.data;
      end

      if (done_o.valid) begin
        pending_q <= 1'b0;
      end
      if (route_read) begin
        reading_q <= 1'b1;
      end
      if (reading_q && tbl_i.valid) begin
        reading_q <= 1'b0;
        data_q <= tbl_i.data;
      end

      if (sl2vl_read) begin
        data_q <= 32'(sl2vl_read_vl);
      end
      if (sl2vl_write) begin
        sl2vl_q[sl2vl_bank][sl2vl_port][sl2vl_sl] <= data_q[SL2VL_DATA_VL_LSB+:SL2VL_DATA_VL_WIDTH];
      end
    end
  end

  assign busy_o  = pending_q || reading_q;
  assign sl2vl_o = sl2vl_q;

  // Read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hit_q  <= 1'b0;
      read_data_q <= '0;
    end else begin
      read_hit_q  <= rreq_i.valid && (rreq_i.addr == REG_TBL_CTRL || rreq_i.addr == REG_TBL_DATA);
      read_data_q <= '0;
      if (rreq_i.valid && rreq_i.addr == REG_TBL_CTRL) begin
        read_data_q[TBL_CTRL_INDEX_LSB+:TBL_CTRL_INDEX_WIDTH] <= ctrl_q.index;
        read_data_q[TBL_CTRL_TABLE_LSB+:TBL_CTRL_TABLE_WIDTH] <= ctrl_q.table_sel;
        read_data_q[TBL_CTRL_SHADOW_LSB+:TBL_CTRL_SHADOW_WIDTH] <= ctrl_q.shadow;
        read_data_q[TBL_CTRL_WRITE_LSB+:TBL_CTRL_WRITE_WIDTH] <= ctrl_q.write;
        read_data_q[TBL_CTRL_GO_LSB+:TBL_CTRL_GO_WIDTH] <= busy_o;
      end
      if (rreq_i.valid && rreq_i.addr == REG_TBL_DATA) begin
        read_data_q <= data_q;
      end
    end
  end

  assign rd_hit_o  = read_hit_q;
  assign rd_data_o = read_data_q;

  `GD_ASSERT(a_one_operation, route_read |-> !reading_q)
  `GD_ASSERT(a_no_stray_response, tbl_i.valid |-> reading_q)
  `GD_ASSERT(a_no_write_active, tbl_o.valid && tbl_o.write |-> !rc_i.active)
  `GD_ASSERT(a_no_issue_in_sweep, tbl_o.valid |-> init_done_i)
  `GD_ASSERT(a_sl2vl_frozen_active, rc_i.active |=> $stable(sl2vl_q))
  `GD_ASSERT_KNOWN(a_tbl_valid_known, tbl_o.valid)

endmodule
