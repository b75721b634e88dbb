// Two link models wired back to back, without the switch, to check the models themselves


module tb_loopback;
  import gd_pkg::*;
  import gd_tb_pkg::*;

  logic    clk;
  gd_env   env;
  longint  cycle;
  flit_t   flit_q   [2];
  credit_t credit_q [2];

  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  // Port 0 and port 1 face each other: each one's sender feeds the other's receiver
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (env != null) begin
      flit_t   flit_d   [2];
      credit_t credit_d [2];
      env.now = cycle;
      gd_log::cycle = cycle;
      env.generate_traffic();
      for (int p = 0; p < 2; p++) begin
        env.links[p].tick(cycle, flit_q[1-p], credit_q[1-p], 1'b1);
        flit_d[p] = env.links[p].drive_flit;
        credit_d[p] = env.links[p].drive_credit;
      end
      flit_q = flit_d;
      credit_q = credit_d;
      ->env.fw.tick;
    end
    if (cycle > 2000000) $fatal(1, "TEST loopback: watchdog");
  end

  task automatic step(int unsigned n);
    repeat (n) @(env.fw.tick);
  endtask

  initial begin
    int unsigned calm;
    cycle = 0;
    flit_q = '{default: '0};
    credit_q = '{default: '0};
    env = new();
    env.model.active_vls = 2;
    env.make_functions(2, 16, 0);
    for (int f = 0; f < 2; f++)
      for (int o = 0; o < NUM_PORTS; o++)
        for (int s = 0; s < NUM_SLS; s++) env.model.fns[f].sl2vl[o][s] = env.model.nic_vl(s);
    for (int p = 0; p < 2; p++) begin
      env.links[p].cable_cycles = 10 + 20 * p;
      env.links[p].return_delay = 7;
      env.links[p].send_rate = link_rate_fixed(100);
      env.links[p].adv_reserve = 8;
      env.links[p].adv_pool = 64;
      env.links[p].expect_reserve = 8;
      env.links[p].expect_pool = 64;
      env.links[p].switch_vl_cap = VL_CAP_DEFAULT;
      env.links[p].enable = 1;
      env.sources[p].pattern = PATTERN_PERMUTATION;
      env.sources[p].target = 1 - p;
      env.sources[p].rate = link_rate_fixed(120);
      env.sources[p].min_length = MIN_PKT_BYTES;
      env.sources[p].max_length = 700;
      env.sources[p].limit = 400;
    end
    env.links[0].answer_start = 0;
    env.links[1].insert_tokens = 1;
    step(500);

    // Port 0 starts a reconfiguration while port 1 still sends; port 1 answers with its tokens,
    // which may go between two flits of its packets
    env.links[0].push(gd_packet::token(KIND_START, '0, 8'd1));
    env.sb.start_epoch[0] = 1;
    step(20000);
    env.traffic_off();
    calm = 0;
    for (int n = 0; n < 2000 && calm < 4; n++) begin
      step(64);
      if (env.quiet() && env.sb.pending() == 0) calm++;
      else calm = 0;
    end
    gd_log::check(calm >= 4, "loopback did not drain");
    gd_log::check(env.links[1].epoch == 1, "port 1 did not take the start token");
    gd_log::check(env.sb.chan_epoch[0][0] == 1 && env.sb.chan_epoch[0][1] == 1,
                  "tokens of port 1 not seen at port 0");
    env.sb.final_check('0);
    for (int p = 0; p < 2; p++) env.links[p].check_balance();
    gd_log::check(env.links[1].tokens_inserted > 0, "no token went between two flits");
    gd_log::check(env.links[0].tokens_inside == env.links[1].tokens_inserted,
                  $sformatf("port 0 saw %0d tokens inside packets, port 1 put in %0d",
                            env.links[0].tokens_inside, env.links[1].tokens_inserted));
    $display("loopback: %0d and %0d packets, %0d tokens, %0d of them between two flits",
             env.links[0].sent_packets, env.links[1].sent_packets, env.links[1].tokens_sent,
             env.links[1].tokens_inserted);
    if (gd_log::failures == 0 && gd_log::checks > 0)
      $display("TEST loopback: PASSED (%0d checks)", gd_log::checks);
    else $fatal(1, "TEST loopback: FAILED (%0d of %0d checks)", gd_log::failures, gd_log::checks);
    $finish;
  end
endmodule
