// Formal harness of ibuf: a sender that keeps the credit rule, a VOQ that grants any stored
// packet, and a shadow of every cell's owner to check the accounting of the cell store

`include "gd_fv.svh"

module gd_ibuf_fv
  import gd_pkg::*;
#(
    parameter bit FILL = 1'b0
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 link_up_i,
    input logic [          3:0] reserve_i,
    input logic [  VLCNT_W-1:0] vls_i,
    input logic                 send_i,
    input logic [          2:0] send_flits_i,
    input vl_t                  send_vl_i,
    input logic                 grant_i,
    input cell_t                grant_cell_i,
    input logic                 discard_i,
    input logic                 bank_i,
    input pmask_t               mask_i,
    input pmask_t               room_i
);

  // Packets of up to 276 bytes (MTU 256), one cell per flit
  localparam int unsigned PKT_MAX = 5;
  localparam int unsigned SEQ_W = 3;
  localparam int unsigned CNT_W = CELL_W + 1;
  localparam int unsigned SUM_W = 8;
  localparam int unsigned WAIT_W = 3;

  // A packet is named by its head cell and that cell's allocation parity, because the head is
  // freed first and can head a new packet while the rest of the old one is still being read
  typedef logic [CELL_W:0] tag_t;

  // Unit under test
  cfg_t                             cfg;
  wr_t                              wr;
  ret_t                             ret;
  hcell_t                           hcell;
  grant_t                           grant;
  rd_flit_t                         rd;
  rd_issue_t                        issue;
  logic                             done;
  depart_t                          depart;
  credit_t                          credit;
  cause_vec_t                       cause;
  logic                             init_done;

  // Sender
  logic                             link_q;
  logic       [              3:0]   reserve_q;
  logic       [      VLCNT_W-1:0]   vls_q;
  logic                             pool_seen_q;
  logic       [        SUM_W-1:0]   pool_q;
  logic       [        SUM_W-1:0]   res_q       [NUM_VLS];
  logic       [        SUM_W-1:0]   out_q       [NUM_VLS];
  logic                             open_q;
  vl_t                              open_vl_q;
  logic       [              2:0]   left_q;
  logic       [              2:0]   new_flits;
  vl_t                              new_vl;
  logic       [        SUM_W-1:0]   committed;
  logic                             may_start;
  logic                             send_sop;
  logic                             send_flit;

  // Fill phase
  logic                             full_seen_q;
  logic                             filling;
  logic       [              5:0]   cycle_q;
  logic                             link_up;
  logic       [              3:0]   reserve;
  logic       [      VLCNT_W-1:0]   vls;
  logic                             send;
  logic       [              2:0]   send_flits;
  vl_t                              send_vl;
  logic                             grant_req;

  // VOQ
  logic       [        CELLS-1:0]   queued_q;
  logic                             serving_q;
  logic                             grant_ok;

  // Shadow of the cells
  logic                             commit;
  cell_t                            commit_cell;
  logic                             commit_sop;
  len_t                             commit_length;
  vl_t                              commit_vl;
  logic                             free;
  cell_t                            free_cell;
  logic                             rd_req;
  cell_t                            rd_cell;
  logic       [        CELLS-1:0]   owned_q;
  logic       [        CELLS-1:0]   gen_q;
  tag_t       [        CELLS-1:0]   owner_q;
  logic       [        CELLS-1:0][SEQ_W-1:0] seq_q;
  logic       [        CELLS-1:0][SEQ_W-1:0] flits_of_q;
  vl_t        [        CELLS-1:0]   vl_of_q;
  tag_t                             commit_tag;
  tag_t                             write_tag_q;
  logic       [        SEQ_W-1:0]   write_seq_q;
  tag_t                             read_tag_q;
  logic       [        SEQ_W-1:0]   read_seq_q;
  logic       [        SEQ_W-1:0]   read_flits_q;
  vl_t                              read_vl_q;
  logic       [        CNT_W-1:0]   held_q;
  logic       [        CNT_W-1:0]   free_total;
  logic       [        SUM_W-1:0]   out_total;
  logic       [        SUM_W-1:0]   departed_q  [NUM_VLS];
  logic       [       WAIT_W-1:0]   ret_wait_q  [NUM_VLS];
  logic       [        CELLS-1:0]   left_behind;

  always_comb begin
    cfg            = '0;
    cfg.reserve    = units_t'(reserve_q);
    cfg.active_vls = vls_q;
    cfg.mtu        = len_t'(MTU_MIN);
  end

  assign ret = '0;

  // With FILL set, the sender fills the buffer with packets of 5, 5, 5 and 1 flits on VL 0 and
  // the VOQ grants nothing until every cell is held. The inputs are free from then on.
  assign filling = FILL && !full_seen_q;

  always_comb begin
    link_up    = link_up_i;
    reserve    = reserve_i;
    vls        = vls_i;
    send       = send_i;
    send_flits = send_flits_i;
    send_vl    = send_vl_i;
    grant_req  = grant_i;
    if (filling) begin
      link_up    = 1'b1;
      reserve    = '0;
      vls        = VLCNT_W'(NUM_VLS);
      send       = 1'b1;
      send_flits = (out_total + SUM_W'(PKT_MAX) <= SUM_W'(CELLS)) ? 3'(PKT_MAX) : 3'd1;
      send_vl    = '0;
      grant_req  = 1'b0;
    end
  end

  // Credit rule of the sender for the packet it may start now
  always_comb begin
    new_flits = send_flits;
    if (new_flits == '0) begin
      new_flits = 3'd1;
    end else if (32'(new_flits) > PKT_MAX) begin
      new_flits = 3'(PKT_MAX);
    end
    new_vl = (32'(send_vl) < 32'(vls_q)) ? send_vl : '0;
    committed = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      logic [SUM_W-1:0] amount;
      amount = out_q[v];
      if (v == 32'(new_vl)) begin
        amount = amount + SUM_W'(new_flits) * SUM_W'(CELL_UNITS);
      end
      committed = committed + ((amount > res_q[v]) ? amount : res_q[v]);
    end
    may_start = link_q && pool_seen_q && (committed <= pool_q);
  end

  assign send_sop  = send && !open_q && may_start;
  assign send_flit = send && (open_q || may_start);

  always_comb begin
    wr       = '0;
    wr.valid = send_flit;
    wr.sop   = send_sop;
    wr.eop   = open_q ? (left_q == 3'd1) : (new_flits == 3'd1);
    wr.vl    = open_q ? open_vl_q : new_vl;
    if (send_sop) begin
      wr.data[60:48] = len_t'(new_flits) * len_t'(FLIT_BYTES);
    end
  end

  // VOQ grants any packet reported and not yet granted, while the read engine is free. No other
  // input holds an output, so the engine takes each grant in the cycle it is shown.
  assign grant_ok = grant_req && queued_q[grant_cell_i] && (!serving_q || done);

  always_comb begin
    grant         = '0;
    grant.valid   = grant_ok;
    grant.discard = discard_i;
    grant.hcell   = grant_cell_i;
    grant.length  = len_t'(flits_of_q[grant_cell_i]) * len_t'(FLIT_BYTES);
    grant.vl      = vl_of_q[grant_cell_i];
    grant.bank    = bank_i;
    grant.mask    = (mask_i == '0) ? pmask_t'(1) : mask_i;
  end

  gd_ibuf u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg),
      .link_up_i  (link_q),
      .wr_i       (wr),
      .ret_i      (ret),
      .cnt_i      ('0),
      .tok_take_i ('0),
      .tok_ret_i  ('0),
      .hcell_o    (hcell),
      .grant_i    (grant),
      .peer_serv_i('0),
      .peer_done_i('0),
      .room_i     (room_i),
      .rd_o       (rd),
      .issue_o    (issue),
      .done_o     (done),
      .serv_o     (),
      .depart_o   (depart),
      .credit_o   (credit),
      .cause_o    (cause),
      .room_o     (),
      .init_done_o(init_done),
      .empty_o    ()
  );

  // Observation points in the cell store and the read engine
  assign commit        = u_dut.commit;
  assign commit_cell   = u_dut.u_store.commit_cell;
  assign commit_sop    = u_dut.u_store.cand.sop;
  assign commit_length = u_dut.u_store.cand.data[60:48];
  assign commit_vl     = u_dut.commit_vl;
  assign free          = u_dut.free;
  assign free_cell     = u_dut.free_cell;
  assign rd_req        = u_dut.rd_req;
  assign rd_cell       = u_dut.rd_cell;
  assign free_total    = CNT_W'(u_dut.u_store.fl_count[0]) + CNT_W'(u_dut.u_store.fl_count[1]);
  assign commit_tag    = commit_sop ? {!gen_q[commit_cell], commit_cell} : write_tag_q;

  always_comb begin
    out_total = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      out_total = out_total + out_q[v];
    end
    for (int unsigned c = 0; c < CELLS; c++) begin
      left_behind[c] = owned_q[c] && (owner_q[c] == read_tag_q) &&
          !(free && (32'(free_cell) == c));
    end
  end

  // Sender. The link comes up once and stays up; reserve and VL count are set before it does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q      <= 1'b0;
      reserve_q   <= '0;
      vls_q       <= VLCNT_W'(NUM_VLS);
      pool_seen_q <= 1'b0;
      pool_q      <= '0;
      open_q      <= 1'b0;
      open_vl_q   <= '0;
      left_q      <= '0;
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        res_q[v] <= '0;
        out_q[v] <= '0;
      end
    end else begin
      if (!link_q) begin
        link_q    <= link_up;
        reserve_q <= reserve;
        if ((vls != '0) && (32'(vls) <= NUM_VLS)) begin
          vls_q <= vls;
        end
      end

      if (credit.valid) begin
        case (credit.op)
          CR_RESERVE: res_q[credit.vl] <= SUM_W'(credit.num_units);
          CR_POOL: begin
            pool_q      <= SUM_W'(credit.num_units);
            pool_seen_q <= 1'b1;
          end
          default: ;
        endcase
      end
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        logic [SUM_W-1:0] amount;
        amount = out_q[v];
        if (credit.valid && credit.op == CR_RETURN && 32'(credit.vl) == v) begin
          amount = amount - SUM_W'(credit.num_units);
        end
        if (send_sop && 32'(new_vl) == v) begin
          amount = amount + SUM_W'(new_flits) * SUM_W'(CELL_UNITS);
        end
        out_q[v] <= amount;
      end

      if (send_flit) begin
        if (send_sop) begin
          open_q    <= new_flits != 3'd1;
          open_vl_q <= new_vl;
          left_q    <= new_flits - 3'd1;
        end else begin
          open_q <= left_q != 3'd1;
          left_q <= left_q - 3'd1;
        end
      end
    end
  end

  // VOQ and the shadow of every cell
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q     <= '0;
      serving_q    <= 1'b0;
      owned_q      <= '0;
      gen_q        <= '0;
      write_tag_q  <= '0;
      write_seq_q  <= '0;
      read_tag_q   <= '0;
      read_seq_q   <= '0;
      read_flits_q <= '0;
      read_vl_q    <= '0;
      held_q       <= '0;
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        departed_q[v] <= '0;
        ret_wait_q[v] <= '0;
      end
    end else begin
      if (hcell.valid) begin
        queued_q[hcell.idx] <= 1'b1;
      end
      if (grant_ok) begin
        queued_q[grant_cell_i] <= 1'b0;
        serving_q              <= 1'b1;
        read_tag_q             <= {gen_q[grant_cell_i], grant_cell_i};
        read_seq_q             <= '0;
        read_flits_q           <= flits_of_q[grant_cell_i];
        read_vl_q              <= vl_of_q[grant_cell_i];
      end else if (done) begin
        serving_q <= 1'b0;
      end
      if (free && !grant_ok) begin
        read_seq_q <= read_seq_q + SEQ_W'(1);
      end

      if (commit) begin
        owned_q[commit_cell] <= 1'b1;
        if (commit_sop) begin
          gen_q[commit_cell] <= !gen_q[commit_cell];
          write_tag_q        <= commit_tag;
          write_seq_q        <= SEQ_W'(1);
        end else begin
          write_seq_q <= write_seq_q + SEQ_W'(1);
        end
      end
      if (free) begin
        owned_q[free_cell] <= 1'b0;
      end
      held_q <= held_q + CNT_W'(commit) - CNT_W'(free);

      // departed charge not yet returned, and how long it has waited
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        logic [SUM_W-1:0] amount;
        amount = departed_q[v];
        if (credit.valid && credit.op == CR_RETURN && 32'(credit.vl) == v) begin
          amount = amount - SUM_W'(credit.num_units);
        end
        if (done && 32'(read_vl_q) == v) begin
          amount = amount + SUM_W'(read_flits_q) * SUM_W'(CELL_UNITS);
        end
        departed_q[v] <= amount;
        if (departed_q[v] == '0 || (done && 32'(read_vl_q) == v)) begin
          ret_wait_q[v] <= '0;
        end else if (ret_wait_q[v] != '1) begin
          ret_wait_q[v] <= ret_wait_q[v] + WAIT_W'(1);
        end
      end
    end
  end

  // Cell records take no reset, because only owned cells are looked at
  always_ff @(posedge clk_i) begin
    if (commit) begin
      owner_q[commit_cell] <= commit_tag;
      if (commit_sop) begin
        seq_q[commit_cell]      <= '0;
        flits_of_q[commit_cell] <= SEQ_W'(pkt_flits(commit_length));
        vl_of_q[commit_cell]    <= commit_vl;
      end else begin
        seq_q[commit_cell] <= write_seq_q;
      end
    end
  end

  // Fill phase: every cell is held by cycle FILL_BY
  localparam int unsigned FILL_BY = 36;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_seen_q <= 1'b0;
      cycle_q     <= '0;
    end else begin
      if (held_q == CNT_W'(CELLS)) begin
        full_seen_q <= 1'b1;
      end
      if (cycle_q != '1) begin
        cycle_q <= cycle_q + 1'b1;
      end
    end
  end

  `GD_FV_CHECK(a_fill_reached, FILL && 32'(cycle_q) == FILL_BY, full_seen_q)

  // Free lists: each bank's cells are in its list or held by a packet, each exactly once
  localparam int unsigned BANK_CELLS = CELLS / 2;

  for (genvar b = 0; b < 2; b++) begin : g_list
    logic distinct;
    logic unheld;
    logic shape;

    gd_ibuf_freelist_inv #(
        .DEPTH(BANK_CELLS)
    ) u_inv (
        .init_done_i(u_dut.u_store.g_bank[b].u_free.init_done_q),
        .init_addr_i(u_dut.u_store.g_bank[b].u_free.init_addr_q),
        .wr_ptr_i   (u_dut.u_store.g_bank[b].u_free.wr_ptr_q),
        .rd_ptr_i   (u_dut.u_store.g_bank[b].u_free.rd_ptr_q),
        .ram_count_i(u_dut.u_store.g_bank[b].u_free.ram_count_q),
        .count_i    (u_dut.u_store.g_bank[b].u_free.count_q),
        .inflight_i (u_dut.u_store.g_bank[b].u_free.inflight_q),
        .rdata_i    (u_dut.u_store.g_bank[b].u_free.ram_rdata),
        .out_i      (u_dut.u_store.g_bank[b].u_free.out_q),
        .out_count_i(u_dut.u_store.g_bank[b].u_free.out_count_q),
        .mem_i      (u_dut.u_store.g_bank[b].u_free.u_ram.g_flop.mem_q),
        .held_i     (owned_q[b*BANK_CELLS+:BANK_CELLS]),
        .distinct_o (distinct),
        .unheld_o   (unheld),
        .shape_o    (shape)
    );

`ifndef GD_FV_NO_LIST
    `GD_FV_CHECK(a_list_shape, 1'b1, shape)
    `GD_FV_CHECK(a_list_distinct, 1'b1, distinct)
    `GD_FV_CHECK(a_list_unheld, 1'b1, unheld)
`endif
  end

`ifdef FORMAL
  // Reset in the first cycle only
  logic reset_done_q = 1'b0;
  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end
  m_reset: assume property (@(posedge clk_i) rst_ni == reset_done_q);
`endif

`ifndef GD_FV_NO_CELLS
  // Cells: none lost or duplicated
  `GD_FV_CHECK(a_cells_conserved, init_done, free_total + held_q == CNT_W'(CELLS))
  `GD_FV_CHECK(a_held_counted, 1'b1, 32'(held_q) == $countones(owned_q))
  `GD_FV_CHECK(a_alloc_free_cell, commit, !owned_q[commit_cell])
  `GD_FV_CHECK(a_free_held_cell, free, owned_q[free_cell])

  // Reads and frees follow the chain of the packet in service
  `GD_FV_CHECK(a_free_in_order, free,
               serving_q && owner_q[free_cell] == read_tag_q && seq_q[free_cell] == read_seq_q)
  `GD_FV_CHECK(a_read_written, rd_req,
               owned_q[rd_cell] && owner_q[rd_cell] == read_tag_q && seq_q[rd_cell] == read_seq_q)
  `GD_FV_CHECK(a_read_frees, rd_req, free && free_cell == rd_cell)
  `GD_FV_CHECK(a_depart_all_freed, done, serving_q && left_behind == '0)

  // Credit: returned only after departure, and soon after the last one
  `GD_FV_CHECK(a_credit_covers_cells, 1'b1, SUM_W'(held_q) * SUM_W'(CELL_UNITS) <= out_total)
  for (genvar v = 0; v < NUM_VLS; v++) begin : g_vl
    `GD_FV_CHECK(a_return_departed, credit.valid && credit.op == CR_RETURN && 32'(credit.vl) == v,
                 SUM_W'(credit.num_units) <= departed_q[v] && departed_q[v] <= out_q[v])
    `GD_FV_CHECK(a_return_in_time, 1'b1, ret_wait_q[v] <= WAIT_W'(3))
  end
`endif

`ifndef GD_FV_NO_OVERRUN
  // A sender that keeps the credit rule never overruns the buffer
  `GD_FV_CHECK(a_no_overrun, 1'b1, !cause[CAUSE_OVERRUN])
`endif

endmodule
