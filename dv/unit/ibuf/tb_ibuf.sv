// Input buffer unit testbench


module tb_ibuf;
  import gd_pkg::*;
  import gd_ibuf_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = !clk;

  gd_ibuf_if bus (.clk(clk));

  gd_ibuf dut (
      .clk_i      (clk),
      .rst_ni     (bus.rst_n),
      .cfg_i      (bus.cfg),
      .link_up_i  (bus.link_up),
      .wr_i       (bus.wr),
      .ret_i      (bus.ret),
      .cnt_i      ('0),
      .tok_take_i (bus.tok_take),
      .tok_ret_i  (bus.tok_ret),
      .hcell_o    (bus.hcell),
      .grant_i    (bus.grant),
      .peer_serv_i({bus.peer_serv[NUM_PORTS-1:1], bus.serv}),
      .peer_done_i({bus.peer_done[NUM_PORTS-1:1], bus.done}),
      .room_i     (bus.room),
      .rd_o       (bus.rd),
      .issue_o    (bus.issue),
      .done_o     (bus.done),
      .serv_o     (bus.serv),
      .depart_o   (bus.depart),
      .credit_o   (bus.credit),
      .cause_o    (bus.cause),
      .room_o     (),
      .init_done_o(bus.init_done),
      .empty_o    ()
  );

  assign bus.read_take = dut.u_read.take;
  assign bus.skid_busy = dut.u_store.skid_count_q != '0;
  assign bus.read_blocked =
      dut.u_read.rd_intent_o && dut.u_store.rd_block_o[dut.u_read.rd_intent_bank_o];

  ibuf_env env;
  int unsigned max_length;

  task automatic goal(int unsigned count, int unsigned least, string what);
    env.check(count >= least, $sformatf("%s: %0d seen, at least %0d wanted", what, count, least));
  endtask

  initial begin
    env = new(bus);
    max_length = env.max_length;
    void'($value$plusargs("credit_delay=%d", env.credit_delay));
    bus.rst_n          <= 1'b0;
    bus.link_up        <= 1'b0;
    bus.wr             <= '0;
    bus.ret            <= '0;
    bus.tok_take       <= '0;
    bus.tok_ret        <= '0;
    bus.grant          <= '0;
    bus.peer_serv      <= '0;
    bus.peer_done      <= '0;
    bus.room           <= '1;
    bus.cfg            <= '0;
    bus.cfg.mtu        <= len_t'(MTU_MAX);
    bus.cfg.active_vls <= 4'(NUM_VLS);
    bus.cfg.reserve    <= units_t'(env.reserve);
    bus.cfg.vl_cap     <= units_t'(env.vl_cap);
    repeat (4) @(negedge clk);
    bus.rst_n <= 1'b1;
    while (!bus.init_done) begin
      env.step();
    end
    env.run(20);

    // random traffic
    env.bring_up();
    env.run(20000);

    // little room: bank conflicts and the skid
    env.room_low_percent = 50;
    env.run(5000);

    // back-to-back one-cell packets
    env.room_low_percent = 20;
    env.one_cell_percent = 100;
    env.grant_percent = 100;
    env.newest_percent = 0;
    env.run(3000);

    // full buffer, then back-to-back one-cell reads while flits keep arriving
    env.granting = 0;
    env.fill_one_cell = 1;
    env.run(3000);
    env.fill_one_cell = 0;
    env.granting = 1;
    env.run(1000);

    // from a full buffer, runs of one-cell reads from bank 0 with a flit arriving in each, so the
    // reads must give bank 0 to the writes and some closes find their packet in the skid
    env.granting = 0;
    env.fill_one_cell = 1;
    env.run(2000);
    env.fill_one_cell = 0;
    env.granting = 1;
    env.discard_percent = 0;
    env.bank_zero_only = 1;
    env.one_cell_percent = 70;
    env.max_length = 2 * FLIT_BYTES;
    env.close_percent = 100;
    env.close_wait_max = 0;
    env.run_length = 8;
    env.gap_length = 4;
    void'($value$plusargs("bank_run=%d", env.run_length));
    env.run(2000);
    env.bank_zero_only = 0;
    env.discard_percent = 10;
    env.close_percent = 5;
    env.close_wait_max = 3;
    env.max_length = max_length;

    // every credit back before the random traffic resumes
    env.quiesce();
    env.side_returns = 1;
    env.sending = 1;
    env.one_cell_percent = 40;
    env.grant_percent = 50;
    env.newest_percent = 50;
    env.send_percent = 60;
    env.run(3000);

    // many packets cut short
    env.early_eop_percent = 20;
    env.close_percent = 30;
    env.run(4000);

    // reads right behind the writes when the close comes
    env.room_low_percent = 0;
    env.grant_percent = 100;
    env.newest_percent = 100;
    env.close_percent = 50;
    env.run(4000);
    env.room_low_percent = 20;
    env.grant_percent = 50;
    env.newest_percent = 50;
    env.early_eop_percent = 5;
    env.close_percent = 5;

    // link down in mid-traffic and up again
    env.run(1000);
    env.granting = 0;
    env.run(200);
    env.link_down();
    env.run(20);
    env.granting = 1;
    env.bring_up();
    env.run(5000);
    env.quiesce();

    // reset in mid-traffic, link up in the first cycle after it
    env.run(2000);
    env.reset_in_traffic();
    env.run(3000);
    env.quiesce();

    // sender breaking the credit rule, then a clean link-up
    env.overrun_test();
    env.early_eop_percent = 5;
    env.close_percent = 5;
    env.send_percent = 60;
    env.grant_percent = 50;
    env.side_returns = 1;
    env.bring_up();
    env.run(3000);
    env.quiesce();

    // Token credit across link falls. Every VL has a token owed at the fall, and every other fall
    // comes with a full buffer, so the drain after it is long and tokens arrive in it.
    env.side_returns = 1;
    env.sending = 1;
    for (int i = 0; i < 16; i++) begin
      env.run(400);
      env.granting = (i % 2 == 0);
      env.run(150);
      env.tok_hold = 1;
      env.run(10);
      env.link_down();
      env.tok_hold = 0;
      env.run(1 + 3 * i);
      env.granting = 1;
      env.bring_up();
    end
    env.run(2000);
    env.quiesce();

    env.report();
    goal(env.cov_cut_through, 100, "cut-through reads");
    goal(env.cov_one_cell_b2b, 100, "back-to-back one-cell grants");
    goal(env.cov_grant_wait, 100, "grants waiting for the read engine");
    goal(env.cov_out_held, 100, "grants waiting for a held output");
    goal(env.cov_one_cell_slip, 10, "one-cell reads that slipped");
    goal(env.cov_term_flit, 3, "closing flits");
    goal(env.cov_tok_now, 20, "token returns at once");
    goal(env.cov_tok_late, 20, "token returns after the token");
    goal(env.cov_tok_stale, 5, "token returns after a fall");
    goal(env.cov_tok_drain, 5, "tokens taken in the drain");
    goal(env.cov_close_eop, 3, "eop on the last flit after a close");
    goal(env.cov_early_eop, 10, "early eop packets");
    goal(env.cov_discard_open, 3, "discards of packets still arriving");
    goal(env.cov_skid, 10, "cycles with the skid in use");
    goal(env.cov_close_skid, 3, "closes meeting a flit in the skid");
    goal(env.cov_block, 10, "reads that gave their bank to a write");
    goal(env.cov_max_cells, CELLS - 2, "cells held at once");
    goal(env.cov_adv, 3, "advertisements");
    if (env.failures != 0) begin
      $fatal(1, "ibuf: %0d of %0d checks failed", env.failures, env.checks);
    end
    $display("ibuf: %0d checks passed", env.checks);
    $finish;
  end

endmodule
