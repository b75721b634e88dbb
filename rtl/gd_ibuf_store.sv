// Input buffer cell store: two single-port data banks, a free list per bank, the next-cell links
// and the flit count of every stored packet. Every arriving flit takes a cell from the bank the
// read engine is not using. When only the read bank has a free cell, the flit waits one cycle in
// the skid and then wins the bank, and the read slips a cycle.

`include "gd_assert.svh"

module gd_ibuf_store
  import gd_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  wr_t              wr_i,
    // read engine
    input  logic             rd_intent_i,
    input  logic             rd_intent_bank_i,
    output logic       [1:0] rd_block_o,
    input  logic             rd_req_i,
    input  cell_t            rd_cell_i,
    output flit_data_t       rd_data_o,
    input  logic             link_re_i,
    input  cell_t            link_raddr_i,
    output cell_t            link_rdata_o,
    input  logic             count_re_i,
    input  cell_t            count_raddr_i,
    output flits_t           count_rdata_o,
    input  logic             free_i,
    input  cell_t            free_cell_i,
    // writer state, all from flops
    output logic             wr_open_o,
    output cell_t            wr_hcell_o,
    output flits_t           wr_count_o,
    output cell_t            wr_last_o,
    output logic             wr_open_next_o,
    output flits_t           wr_count_next_o,
    output hcell_t           hcell_o,
    output logic             commit_o,
    output vl_t              commit_vl_o,
    output logic             overrun_o,
    output logic             head_lost_o,
    output logic             idle_o,
    output logic             init_done_o
);

  localparam int unsigned BANK_CELLS = CELLS / 2;
  localparam int unsigned BANK_W = CELL_W - 1;
  localparam int unsigned COUNT_W = $clog2(BANK_CELLS + 1);

  typedef logic [BANK_W-1:0] bank_addr_t;

  typedef struct packed {
    logic       sop;
    logic       eop;
    vl_t        vl;
    flit_data_t data;
  } entry_t;

  // Free lists
  logic       [        1:0] fl_pop;
  logic       [        1:0] fl_avail;
  bank_addr_t               fl_head        [2];
  logic       [        1:0] fl_push;
  logic       [COUNT_W-1:0] fl_count       [2];
  logic       [        1:0] fl_init_done;

  // Skid
  entry_t                   skid_q         [2];
  logic                     skid_rd_ptr_q;
  logic                     skid_wr_ptr_q;
  logic       [        1:0] skid_count_q;
  logic                     skid_live_q;
  logic                     skid_live_d;
  logic                     skid_has;
  logic                     skid_pop;
  logic                     skid_push;
  logic                     skid_tail_end;
  logic                     tail_ptr;

  // Writer
  logic                     open_q;
  logic                     open_d;
  cell_t                    hcell_q;
  flits_t                   count_q;
  flits_t                   count_d;
  cell_t                    last_q;
  vl_t                      vl_q;
  hcell_t                   hcell_report_q;
  logic                     init_done_q;

  // Commit point
  logic                     in_flit;
  logic                     in_close;
  entry_t                   cand;
  logic                     cand_valid;
  logic                     cand_end;
  logic                     orphan;
  logic                     bank1_fuller_q;
  logic                     have_bank;
  logic                     bank;
  logic                     no_cell;
  logic                     commit;
  logic                     commit_drop;
  logic                     direct_wait;
  logic                     close_direct;
  logic                     input_drop;
  logic                     end_packet;
  cell_t                    commit_cell;
  flits_t                   commit_count;

  // Banks
  logic       [        1:0] bank_req;
  logic       [        1:0] bank_we;
  bank_addr_t               bank_addr      [2];
  flit_data_t               bank_rdata     [2];
  logic                     rd_bank_q;

  // Arrays
  logic                     link_we;
  logic                     count_we;
  cell_t                    count_waddr;

  assign in_flit  = wr_i.valid && init_done_q;
  assign in_close = wr_i.close && !wr_i.valid;
  assign skid_has = skid_count_q != '0;
  assign tail_ptr = skid_wr_ptr_q - 1'b1;

  // Commit candidate, oldest first
  always_comb begin
    if (skid_has) begin
      cand = skid_q[skid_rd_ptr_q];
    end else begin
      cand.sop  = wr_i.sop;
      cand.eop  = wr_i.eop;
      cand.vl   = wr_i.vl;
      cand.data = wr_i.data;
    end
  end

  assign cand_valid = skid_has || in_flit;

  // A flit of a packet that has already ended, after an overrun, is dropped here
  assign orphan = !cand.sop && !open_q;

  // Bank steering. The write takes the bank the read does not want. When that bank has no free
  // cell in its heads, the flit waits a cycle in the skid and then takes the read bank, and the
  // read slips. The block reaches the read engine's done, so the skid's part of it comes from
  // skid_live_q rather than from the candidate mux.
  //
  // No flit of a sender that keeps the credit rule is ever dropped. Credit comes back at the
  // packet's done, in the cycle its last cell is freed, and reaches the sender cycles later, so
  // in any cycle the cells of packets not yet done, the skid and the arriving flit together need
  // at most CELLS cells. Every other cell is on a free list, and a free list with a cell always
  // has one in its heads. While the skid holds a flit some bank therefore offers a cell, the skid
  // head commits, and the skid never holds more than one flit. A flit is dropped only when both
  // free lists are empty, which the rule excludes.
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      rd_block_o[b] = skid_live_q && fl_avail[b] && !fl_avail[1-b];
    end
  end

  always_comb begin
    have_bank = 1'b0;
    bank      = 1'b0;
    no_cell   = !fl_avail[0] && !fl_avail[1];
    if (!rd_intent_i) begin
      have_bank = !no_cell;
      if (fl_avail[0] && fl_avail[1]) begin
        bank = bank1_fuller_q;
      end else begin
        bank = fl_avail[1];
      end
    end else if (rd_block_o[rd_intent_bank_i]) begin
      have_bank = 1'b1;
      bank      = rd_intent_bank_i;
    end else if (fl_avail[!rd_intent_bank_i]) begin
      have_bank = 1'b1;
      bank      = !rd_intent_bank_i;
    end
  end

  // Commit decision
  assign commit_drop = cand_valid && (orphan || (!have_bank && no_cell));
  assign commit = cand_valid && !orphan && have_bank;
  assign direct_wait = !skid_has && in_flit && !orphan && !have_bank && !no_cell;
  assign skid_pop = skid_has && (commit || commit_drop);

  // Skid input; a full skid drops the flit and ends its packet at the skid tail, which the steering
  // above never lets happen
  always_comb begin
    skid_push  = 1'b0;
    input_drop = 1'b0;
    if (in_flit && (skid_has || direct_wait)) begin
      if (skid_count_q == 2'd2 && !skid_pop) begin
        input_drop = 1'b1;
      end else begin
        skid_push = 1'b1;
      end
    end
  end

  // A close, or a dropped flit, ends the packet at the newest flit still in the skid
  assign skid_tail_end = skid_has && ((in_close) || (input_drop && !wr_i.sop));
  assign close_direct = in_close && !skid_has;
  assign cand_end = cand.eop || (skid_tail_end && skid_count_q == 2'd1);
  assign end_packet = (commit && cand_end) ||
      (open_q && (close_direct || (commit_drop && !orphan && !cand.sop)));

  assign commit_cell = {bank, fl_head[bank]};
  assign commit_count = (commit && cand.sop) ? flits_t'(1) : count_q + flits_t'(commit);

  // Writer state of the next cycle, for the read engine's look-ahead
  always_comb begin
    open_d = open_q;
    if (end_packet) begin
      open_d = 1'b0;
    end else if (commit && cand.sop) begin
      open_d = 1'b1;
    end
    count_d = commit ? commit_count : count_q;
  end

  // Skid head of the next cycle that must wait for a bank
  always_comb begin
    logic [1:0] remain;
    logic       head_ptr;
    logic       head_sop;
    remain = skid_count_q - 2'(skid_pop);
    head_ptr = skid_rd_ptr_q ^ skid_pop;
    head_sop = (remain == '0) ? wr_i.sop : skid_q[head_ptr].sop;
    skid_live_d = (remain != '0 || skid_push) && (head_sop || open_d);
  end

  // Free lists
  always_comb begin
    fl_pop[0]  = commit && !bank;
    fl_pop[1]  = commit && bank;
    fl_push[0] = free_i && !free_cell_i[CELL_W-1];
    fl_push[1] = free_i && free_cell_i[CELL_W-1];
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    gd_ibuf_freelist #(
        .DEPTH(BANK_CELLS)
    ) u_free (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .pop_i      (fl_pop[b]),
        .avail_o    (fl_avail[b]),
        .head_o     (fl_head[b]),
        .push_i     (fl_push[b]),
        .push_addr_i(free_cell_i[BANK_W-1:0]),
        .count_o    (fl_count[b]),
        .init_done_o(fl_init_done[b])
    );

    assign bank_we[b]   = fl_pop[b];
    assign bank_req[b]  = bank_we[b] || (rd_req_i && (rd_cell_i[CELL_W-1] == (b != 0)));
    assign bank_addr[b] = bank_we[b] ? fl_head[b] : rd_cell_i[BANK_W-1:0];

    gd_ram_sp #(
        .DEPTH(BANK_CELLS),
        .WIDTH(FLIT_W)
    ) u_data (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(cand.data),
        .rdata_o(bank_rdata[b])
    );
  end

  assign rd_data_o = bank_rdata[rd_bank_q];

  // Next-cell links and packet flit counts
  assign link_we = commit && !cand.sop;
  assign count_we = end_packet;
  assign count_waddr = (commit && cand.sop) ? commit_cell : hcell_q;

  gd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CELL_W)
  ) u_link (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (link_re_i),
      .raddr_i(link_raddr_i),
      .rdata_o(link_rdata_o),
      .we_i   (link_we),
      .waddr_i(last_q),
      .wdata_i(commit_cell)
  );

  gd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(FLITS_W)
  ) u_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (count_re_i),
      .raddr_i(count_raddr_i),
      .rdata_o(count_rdata_o),
      .we_i   (count_we),
      .waddr_i(count_waddr),
      .wdata_i(commit_count)
  );

  // Skid and writer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_rd_ptr_q  <= 1'b0;
      skid_wr_ptr_q  <= 1'b0;
      skid_count_q   <= '0;
      skid_live_q    <= 1'b0;
      open_q         <= 1'b0;
      hcell_q        <= '0;
      count_q        <= '0;
      last_q         <= '0;
      vl_q           <= '0;
      hcell_report_q <= '0;
      rd_bank_q      <= 1'b0;
      init_done_q    <= 1'b0;
      bank1_fuller_q <= 1'b0;
    end else begin
      init_done_q <= &fl_init_done;
      // bank with more free cells, for a write the read leaves free to choose
      bank1_fuller_q <= fl_count[1] > fl_count[0];
      if (skid_pop) begin
        skid_rd_ptr_q <= !skid_rd_ptr_q;
      end
      if (skid_push) begin
        skid_wr_ptr_q <= !skid_wr_ptr_q;
      end
      skid_count_q <= skid_count_q + 2'(skid_push) - 2'(skid_pop);
      skid_live_q <= skid_live_d;

      open_q <= open_d;
      count_q <= count_d;
      if (commit) begin
        last_q <= commit_cell;
        if (cand.sop) begin
          hcell_q <= commit_cell;
          vl_q    <= cand.vl;
        end
      end
      hcell_report_q.valid <= commit && cand.sop;
      hcell_report_q.idx   <= commit_cell;
      if (rd_req_i) begin
        rd_bank_q <= rd_cell_i[CELL_W-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_push) begin
      skid_q[skid_wr_ptr_q].sop  <= wr_i.sop;
      skid_q[skid_wr_ptr_q].eop  <= wr_i.eop;
      skid_q[skid_wr_ptr_q].vl   <= wr_i.vl;
      skid_q[skid_wr_ptr_q].data <= wr_i.data;
    end
    if (skid_tail_end && !(skid_pop && skid_count_q == 2'd1)) begin
      skid_q[tail_ptr].eop <= 1'b1;
    end
  end

  assign wr_open_o       = open_q;
  assign wr_hcell_o      = hcell_q;
  assign wr_count_o      = count_q;
  assign wr_last_o       = last_q;
  assign wr_open_next_o  = open_d;
  assign wr_count_next_o = count_d;
  assign hcell_o         = hcell_report_q;
  assign commit_o        = commit;
  assign commit_vl_o     = cand.sop ? cand.vl : vl_q;
  assign overrun_o       = commit_drop || input_drop;
  assign head_lost_o     = (commit_drop && cand.sop) || (input_drop && wr_i.sop);
  assign init_done_o     = init_done_q;

  always_comb begin
    idle_o = !open_q && !skid_has;
    idle_o = idle_o && (32'(fl_count[0]) == BANK_CELLS) && (32'(fl_count[1]) == BANK_CELLS);
  end

  `GD_ASSERT(a_cells_even, (CELLS % 2) == 0)
  `GD_ASSERT(a_no_write_in_init, !init_done_q |-> !wr_i.valid)
  `GD_ASSERT(a_flit_or_close, !(wr_i.valid && wr_i.close))
  `GD_ASSERT(a_sop_while_closed, commit && cand.sop |-> !open_q)
  `GD_ASSERT(a_bank_port_shared, !(rd_req_i && commit && (bank == rd_cell_i[CELL_W-1])))
  `GD_ASSERT(a_skid_bound, skid_count_q <= 2'd1)
  `GD_ASSERT(a_skid_live, skid_live_q == (skid_has && !orphan))
  `GD_ASSERT(a_skid_push_space, skid_push |-> (skid_count_q < 2'd2) || skid_pop)
  `GD_ASSERT(a_skid_drains, skid_has |-> skid_pop)
  `GD_ASSERT(a_no_input_drop, !input_drop)
  `GD_ASSERT(a_drop_when_empty, commit_drop |-> orphan || (fl_count[0] == '0 && fl_count[1] == '0))
  `GD_ASSERT(a_block_reason,
             rd_intent_i && rd_block_o[rd_intent_bank_i] |-> commit && (bank == rd_intent_bank_i))
  `GD_ASSERT(a_count_in_range, 32'(commit_count) <= MAX_PKT_FLITS)
  `GD_ASSERT_KNOWN(a_wr_valid_known, wr_i.valid)

endmodule
