// Random stimulus for the formal harnesses, so that their properties also run as concurrent SVA

module tb_fv;

  import gd_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_AT = 9000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Reconf harness inputs
  logic    [  VLCNT_W-1:0]   rc_vls;
  logic    [           31:0] rc_wdog;
  chmask_t [   NUM_CH-1:0]   rc_dep_mask;
  start_t  [NUM_PORTS-1:0]   rc_start;
  start_t                    rc_csr_start;
  logic                      rc_csr_swap;
  start_t                    rc_epoch_set;
  chmask_t                   rc_processed;
  pmask_t                    rc_link_up;
  chmask_t                   rc_tok_sent;
  pmask_t                    rc_start_sent;

  // Ibuf harness inputs
  logic                      ib_link_up;
  logic    [            3:0] ib_reserve;
  logic    [  VLCNT_W-1:0]   ib_vls;
  logic                      ib_send;
  logic    [            2:0] ib_send_flits;
  vl_t                       ib_send_vl;
  logic                      ib_grant;
  cell_t                     ib_grant_cell;
  logic                      ib_discard;
  logic                      ib_bank;
  pmask_t                    ib_mask;
  pmask_t                    ib_room;
  cell_t                     ib_fill_grant_cell;

  // Free-list harness inputs
  logic                      fl_pop;
  logic                      fl_push;
  logic    [            2:0] fl_push_addr;

  // Activity seen
  int unsigned               starts;
  int unsigned               completions;
  int unsigned               tokens;
  int unsigned               departures;
  int unsigned               discards;
  int unsigned               overruns;
  int unsigned               fills;
  int unsigned               fill_departures;
  int unsigned               list_pops;
  int unsigned               cycle;
  int unsigned               full_at;
  bit                        bank_run;

  gd_reconf_fv u_reconf (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .vls_i       (rc_vls),
      .wdog_limit_i(rc_wdog),
      .dep_mask_i  (rc_dep_mask),
      .start_i     (rc_start),
      .csr_start_i (rc_csr_start),
      .csr_swap_i  (rc_csr_swap),
      .epoch_set_i (rc_epoch_set),
      .processed_i (rc_processed),
      .link_up_i   (rc_link_up),
      .tok_sent_i  (rc_tok_sent),
      .start_sent_i(rc_start_sent)
  );

  gd_ibuf_fv u_ibuf (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .link_up_i   (ib_link_up),
      .reserve_i   (ib_reserve),
      .vls_i       (ib_vls),
      .send_i      (ib_send),
      .send_flits_i(ib_send_flits),
      .send_vl_i   (ib_send_vl),
      .grant_i     (ib_grant),
      .grant_cell_i(ib_grant_cell),
      .discard_i   (ib_discard),
      .bank_i      (ib_bank),
      .mask_i      (ib_mask),
      .room_i      (ib_room)
  );

  // The same stimulus again on a harness that fills the buffer first
  gd_ibuf_fv #(
      .FILL(1'b1)
  ) u_ibuf_fill (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .link_up_i   (ib_link_up),
      .reserve_i   (ib_reserve),
      .vls_i       (ib_vls),
      .send_i      (ib_send),
      .send_flits_i(ib_send_flits),
      .send_vl_i   (ib_send_vl),
      .grant_i     (ib_grant),
      .grant_cell_i(ib_fill_grant_cell),
      .discard_i   (ib_discard),
      .bank_i      (ib_bank),
      .mask_i      (ib_mask),
      .room_i      (ib_room)
  );

  gd_ibuf_freelist_fv #(
      .DEPTH(8)
  ) u_freelist (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .pop_i      (fl_pop),
      .push_i     (fl_push),
      .push_addr_i(fl_push_addr)
  );

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Epochs near the current one, so that starts are mostly legal
  function automatic epoch_t pick_epoch();
    epoch_t cur;
    cur = u_reconf.state.cur_epoch;
    case ($urandom % 4)
      0: return cur;
      1, 2: return cur + epoch_t'(1);
      default: return epoch_t'($urandom);
    endcase
  endfunction

  // Reconf stimulus
  always @(negedge clk) begin
    rc_vls        <= VLCNT_W'(1 + $urandom % NUM_VLS);
    rc_wdog       <= 32'($urandom % 64);
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      rc_dep_mask[c] <= chmask_t'($urandom) & chmask_t'($urandom);
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rc_start[p].valid <= chance(2);
      rc_start[p].epoch <= pick_epoch();
    end
    rc_csr_start.valid <= chance(2);
    rc_csr_start.epoch <= pick_epoch();
    rc_csr_swap        <= chance(1);
    rc_epoch_set.valid <= chance(1);
    rc_epoch_set.epoch <= epoch_t'($urandom);
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      rc_processed[c] <= chance(8);
      rc_tok_sent[c]  <= chance(40);
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rc_link_up[p]    <= !chance(1);
      rc_start_sent[p] <= chance(40);
    end
  end

  // Ibuf stimulus: one-flit packets are the most common, and grants pick a queued packet
  always @(negedge clk) begin
    logic [CELLS-1:0] queued;
    int unsigned      start;
    int unsigned      pick;
    logic             found;
    ib_link_up    <= chance(20);
    ib_reserve    <= 4'($urandom % 5);
    ib_vls        <= VLCNT_W'(1 + $urandom % NUM_VLS);
    ib_send       <= chance(bank_run ? 100 : 85);
    ib_send_flits <= chance(bank_run ? 90 : 50) ? 3'd1 : 3'(1 + $urandom % 5);
    ib_send_vl    <= vl_t'($urandom % NUM_VLS);
    queued = u_ibuf.queued_q;
    start  = $urandom % CELLS;
    pick   = start;
    found  = 1'b0;
    // with +bank_run, one-cell packets of bank 0 go first
    if (bank_run) begin
      for (int unsigned k = 0; k < CELLS / 2; k++) begin
        if (!found && queued[k] && u_ibuf.flits_of_q[k] == 3'd1) begin
          pick  = k;
          found = 1'b1;
        end
      end
    end
    for (int unsigned k = 0; k < CELLS; k++) begin
      if (!found && queued[(start+k)%CELLS]) begin
        pick  = (start + k) % CELLS;
        found = 1'b1;
      end
    end
    ib_grant      <= chance(bank_run ? 85 : 80);
    ib_grant_cell <= cell_t'(pick);
    queued = u_ibuf_fill.queued_q;
    start  = $urandom % CELLS;
    pick   = start;
    for (int unsigned k = 0; k < CELLS; k++) begin
      if (queued[(CELLS+start-k)%CELLS]) begin
        pick = (CELLS + start - k) % CELLS;
      end
    end
    ib_fill_grant_cell <= cell_t'(pick);
    ib_discard    <= chance(10);
    ib_bank       <= chance(50);
    ib_mask       <= pmask_t'($urandom);
    ib_room       <= chance(80) ? '1 : pmask_t'($urandom);
  end

  // Free-list stimulus: pops and pushes of any cell, which the harness limits to legal ones
  always @(negedge clk) begin
    fl_pop       <= chance(50);
    fl_push      <= chance(50);
    fl_push_addr <= 3'($urandom);
  end

  // Activity counts
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_reconf.state.active && !u_reconf.active_prev_q) starts++;
      if (u_reconf.evt.done) completions++;
      tokens += $countones(u_reconf.tok_sent);
      if (u_ibuf.done) begin
        if (u_ibuf.u_dut.u_read.discard_q) discards++;
        else departures++;
      end
      if (u_ibuf.cause[CAUSE_OVERRUN]) overruns++;
      cycle++;
      if (32'(u_ibuf_fill.held_q) == CELLS && !u_ibuf_fill.full_seen_q) begin
        if (fills == 0) full_at = cycle;
        fills++;
      end
      if (u_ibuf_fill.done && !u_ibuf_fill.u_dut.u_read.discard_q) fill_departures++;
      if (u_ibuf_fill.cause[CAUSE_OVERRUN]) overruns++;
      if (u_freelist.pop) list_pops++;
    end
  end

  initial begin
    bank_run = $test$plusargs("bank_run");
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (RESET_AT) @(negedge clk);
    rst_n <= 1'b0;
    repeat (2) @(negedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES - RESET_AT) @(negedge clk);
    $display("tb_fv: %0d starts, %0d completions, %0d tokens, %0d departures, %0d discards, %0d overruns",
             starts, completions, tokens, departures, discards, overruns);
    $display("tb_fv: %0d buffer fills (the first full at cycle %0d), %0d departures after a fill",
             fills, full_at, fill_departures);
    $display("tb_fv: %0d free-list pops", list_pops);
    if (starts == 0 || completions == 0 || tokens == 0 || departures == 0 || discards == 0 ||
        fills != 2 || fill_departures == 0 || list_pops == 0) begin
      $error("tb_fv: the stimulus did not reach every property");
    end else begin
      $display("tb_fv passed");
    end
    $finish;
  end

endmodule
