// Directed cases of token credits for discarded tokens and of copies lost to link falls, included
// in tb_top

  // Helpers

  // One reconfiguration token from NIC p's own sender, which spends its token credit. Gives the
  // cycle in which the token is on rx_flit_i.
  task automatic send_token(int unsigned p, int unsigned vl, int unsigned epoch,
                            output longint t_in);
    longint sent;
    sent = env.links[p].tokens_sent;
    env.links[p].push(gd_packet::token(KIND_TOKEN, vl_t'(vl), epoch_t'(epoch)));
    t_in = -1;
    for (int n = 0; n < 5000 && env.links[p].tokens_sent == sent; n++) step(1);
    if (env.links[p].tokens_sent != sent) t_in = env.now + env.links[p].cable_cycles;
    gd_log::check(t_in >= 0, $sformatf("NIC %0d did not send its vl%0d token", p, vl));
  endtask

  task automatic wait_token_return(int unsigned p, int unsigned vl, int unsigned count,
                                   int unsigned limit);
    for (int n = 0; n < limit && env.links[p].token_returns[vl] < count; n++) step(1);
  endtask

  // A token on a link that stays up that no channel takes: one of a wrong epoch, discarded and
  // counted as TOKEN_EPOCH, or one of the expected epoch on an inactive VL. Its token slot comes
  // back once.
  task automatic discard_round(int unsigned p, int unsigned vl, int unsigned epoch, string what,
                               bit counted = 1);
    int unsigned prior;
    longint t_in;
    prior = env.links[p].token_returns[vl];
    send_token(p, vl, epoch, t_in);
    if (t_in < 0) return;
    if (counted) env.sb.want_cause[p][CAUSE_TOKEN_EPOCH]++;
    wait_token_return(p, vl, prior + 1, 500);
    gd_log::check(env.links[p].token_returns[vl] == prior + 1, $sformatf(
                  "%s: port %0d vl%0d token of epoch %0d got %0d token returns, expected 1", what,
                  p, vl, epoch, env.links[p].token_returns[vl] - prior));
    if (env.links[p].token_returns[vl] > prior)
      $display("token credit: %s, port %0d vl%0d epoch %0d returned %0d cycles after arrival",
               what, p, vl, epoch, env.links[p].t_token_return[vl] - t_in);
    step(300);
    gd_log::check(env.links[p].token_returns[vl] <= prior + 1, $sformatf(
                  "%s: port %0d vl%0d token of epoch %0d returned %0d times", what, p, vl, epoch,
                  env.links[p].token_returns[vl] - prior));
    gd_log::check(env.links[p].token_credit[vl], $sformatf(
                  "%s: NIC %0d does not hold its vl%0d token credit again", what, p, vl));
  endtask

  function automatic int unsigned all_token_returns(int unsigned p);
    int unsigned n;
    n = 0;
    foreach (env.links[p].token_returns[v]) n += env.links[p].token_returns[v];
    return n;
  endfunction

  // Token credits of discarded tokens

  // NIC k sends tokens of wrong epochs on the top active VL v while IDLE, and NIC j one while
  // ACTIVE before its real token on the same VL, and one of the target epoch on the inactive VL u.
  // Every one of them comes back without a link bounce, so the reconfiguration that follows runs
  // on the same token credits and completes under load.
  task automatic test_token_discard_reconf();
    int unsigned k;
    int unsigned j;
    int unsigned v;
    int unsigned u;
    int unsigned c;
    bit done;
    k = 1;
    j = 2 % NUM_PORTS;
    u = NUM_VLS - 1;
    v = u - 1;
    start_switch(1024, NUM_VLS - 1, 2);
    traffic(30, MIN_PKT_BYTES, 600, 10);
    step(1000);
    c = env.fw.cur_epoch;

    // IDLE
    discard_round(k, v, c + 2, "two epochs ahead while IDLE");
    discard_round(k, v, c, "the current epoch while IDLE");
    discard_round(k, 0, c + 200, "an old epoch while IDLE");
    check_active(0, "after the discarded tokens");

    // A VL field past the build's VLs takes no token slot, so nothing comes back
    if (vl_field_spare()) begin
      int unsigned prior;
      prior = all_token_returns(k);
      raw_token(k, KIND_TOKEN, NUM_VLS, c + 1);
      env.sb.want_cause[k][CAUSE_TOKEN_EPOCH]++;
      wait_raw(k);
      step(300);
      gd_log::check(all_token_returns(k) == prior, $sformatf(
                    "port %0d: a token on vl%0d got %0d token returns, expected none", k, NUM_VLS,
                    all_token_returns(k) - prior));
      check_active(0, "after a token past the build's VLs");
    end

    // ACTIVE, with NIC j's real tokens held back behind a discarded one
    env.fw.prepare_reconf();
    env.links[j].answer_start = 0;
    env.fw.start_reconf();
    wait_epoch(c + 1, j, 2000);
    discard_round(j, v, c + 3, "a wrong epoch while ACTIVE");
    discard_round(j, u, c + 1, "the target epoch on an inactive VL", 0);
    check_active(1, "after the tokens that no channel took while ACTIVE");
    env.links[j].start_reconf(c + 1);
    env.links[j].answer_start = 1;
    env.fw.wait_done(50000, done);
    gd_log::check(done, "reconfiguration after the discarded tokens did not finish");
    if (!done) return;
    step(300);
    expect_tokens(c + 1, "after the discarded tokens");
    for (int p = 0; p < NUM_PORTS; p++)
      gd_log::check(env.links[p].falls == 0, $sformatf("port %0d link fell %0d times", p,
                                                       env.links[p].falls));

    drain(100000);
    final_checks('0);
    check_model_causes();
    check_counter(REG_CNT_RECONF_DONE, 1, "CNT_RECONF_DONE");
  endtask

  // NIC k's link falls d cycles after a discarded token arrived, for every d from the next cycle
  // to two past the cycle of its return, and is back after 2, 8 or 64 cycles. Data credit is
  // outstanding both ways at the fall: packets of k wait in the switch for output j, whose
  // receiver holds tx_ready low until k is back, and NIC k holds back the returns of the packets
  // it got from j. No return may follow the fall, and after link-up both ends start again from
  // one token credit per VL and no data credit. A reconfiguration and traffic then run over the
  // bounced link.
  task automatic test_token_discard_fall();
    int unsigned k;
    int unsigned j;
    int unsigned v;
    int unsigned c;
    int unsigned sl;
    int unsigned down[3];
    int unsigned prior;
    int latency;
    int to_j;
    int to_k;
    longint t_in;
    bit done;
    k = 1;
    j = 0;
    v = NUM_VLS - 1;
    sl = 0;
    down = '{2, 8, 64};
    start_switch(1024, NUM_VLS, 2);
    env.links[k].up_delay = 1;
    c = env.fw.cur_epoch;
    to_j = dst_to(c, j);
    to_k = dst_to(c, k);
    gd_log::check(to_j >= 0 && to_k >= 0 && env.model.nic_vl(sl) != v, $sformatf(
                  "function %0d reaches port %0d or %0d from no destination", c, j, k));
    if (to_j < 0 || to_k < 0) return;

    // Return latency on a quiet link
    prior = env.links[k].token_returns[v];
    send_token(k, v, c + 2, t_in);
    env.sb.want_cause[k][CAUSE_TOKEN_EPOCH]++;
    wait_token_return(k, v, prior + 1, 500);
    latency = (env.links[k].token_returns[v] > prior) ?
        int'(env.links[k].t_token_return[v] - t_in) : -1;
    $display("token_discard_fall: return %0d cycles after the discarded token arrived", latency);
    gd_log::check(latency > 0, "no token return for the discarded token");
    if (latency <= 0) return;
    step(100);

    env.links[k].return_delay = 400;
    for (int i = 0; i < 3; i++) begin
      for (int d = 1; d <= latency + 2; d++) begin
        int unsigned epoch;
        int unsigned got;
        epoch = (d % 2 == 1) ? c + 2 : c;

        // Data credit out both ways
        env.links[j].ready_low_percent = 100;
        for (int n = 0; n < 2; n++) env.links[k].push(directed(k, 3 * FLIT_BYTES, to_j, sl));
        for (int n = 0; n < 1000 && env.links[k].queued() != 0; n++) step(1);
        for (int n = 0; n < 2; n++) begin
          gd_packet to_nic;
          to_nic = directed(j, 3 * FLIT_BYTES, to_k, sl);
          env.links[j].push(to_nic);
          for (int w = 0; w < 1000 && !got_ports(to_nic)[k]; w++) step(1);
          gd_log::check(got_ports(to_nic)[k], $sformatf("%s did not reach port %0d",
                                                        to_nic.describe(), k));
        end

        prior = env.links[k].token_returns[v];
        send_token(k, v, epoch, t_in);
        if (t_in < 0) return;
        env.sb.want_cause[k][CAUSE_TOKEN_EPOCH]++;

        // link_up_i low from cycle t_in + d, for down[i] cycles
        step(d - 1);
        env.links[k].enable = 0;
        step(down[i]);
        env.links[k].enable = 1;
        env.links[j].ready_low_percent = 0;
        wait_up_with_pool(k, 2000);
        step(300);

        got = env.links[k].token_returns[v] - prior;
        if (d > latency)
          gd_log::check(got == 1, $sformatf(
                        "fall %0d cycles after the token, down %0d: %0d token returns before the fall, expected 1",
                        d, down[i], got));
        else
          gd_log::check(got == 0, $sformatf(
                        "fall %0d cycles after the token, at or before its return, down %0d: %0d token returns",
                        d, down[i], got));
        env.links[k].check_balance();
      end
    end
    env.links[k].return_delay = 2;

    // A token that arrives after link-up and before POOL keeps its return, which follows POOL.
    // It goes out two cycles after link-up, since the switch ignores flits in the first.
    env.links[k].enable = 0;
    step(8);
    env.links[k].enable = 1;
    for (int n = 0; n < 100 && !env.links[k].link_up; n++) step(1);
    step(1);
    prior = env.links[k].token_returns[v];
    send_token(k, v, c + 2, t_in);
    env.sb.want_cause[k][CAUSE_TOKEN_EPOCH]++;
    wait_up_with_pool(k, 2000);
    wait_token_return(k, v, prior + 1, 500);
    step(100);
    gd_log::check(env.links[k].token_returns[v] == prior + 1, $sformatf(
                  "token sent during the advertisement: %0d token returns, expected 1",
                  env.links[k].token_returns[v] - prior));
    if (t_in <= env.links[k].t_pool) begin
      gd_log::check(env.links[k].t_token_return[v] > env.links[k].t_pool, $sformatf(
                    "token sent during the advertisement returned at %0d, POOL at %0d",
                    env.links[k].t_token_return[v], env.links[k].t_pool));
      $display("token_discard_fall: token in at %0d before POOL at %0d, returned at %0d", t_in,
               env.links[k].t_pool, env.links[k].t_token_return[v]);
    end else begin
      $display("token_discard_fall: POOL at %0d came before the token at %0d", env.links[k].t_pool,
               t_in);
    end
    $display("token_discard_fall: %0d falls of port %0d", env.links[k].falls, k);

    // Tokens both ways over the bounced link, then traffic
    traffic(30, MIN_PKT_BYTES, 600, 10);
    step(1000);
    reconfigure(50000, done);
    step(500);
    drain(100000);
    final_checks('0);
    check_model_causes();
  endtask

  // Copies lost to link falls

  task automatic read_all_causes(output logic [31:0] count[NUM_PORTS][NUM_CAUSES]);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < NUM_CAUSES; c++) env.fw.read_cause(p, cause_e'(c), count[p][c]);
  endtask

  task automatic wait_up_with_pool(int unsigned p, int unsigned limit);
    for (int n = 0; n < limit && !(env.links[p].link_up && env.links[p].have_pool &&
                                   env.links[p].mirror_have_pool); n++)
      step(1);
    gd_log::check(env.links[p].have_pool && env.links[p].mirror_have_pool, $sformatf(
                  "port %0d: no advertisement after link-up", p));
  endtask

  // Two multicast packets of one flit, P1 from port s to a and x, P2 from x to b and s. P1's copy
  // to a waits in tx with its first flit valid, because a's receiver holds tx_ready low. Links a
  // and b then fall together d cycles after P2 arrived, for every d from the next cycle to one
  // past the cycle in which P2 reaches the pins, and come back after 8 or 64 cycles. The return
  // of P2's charge to x, or its copy at the pins of s, proves its grant, so where that comes
  // before the fall and P2 has not shown at b, P2's copy to b was on its way through the switch. Each round, every copy lost at a or b
  // must add one DEAD_LINK at that output, whatever the copies to x and s did, and no other
  // counter may move.
  task automatic test_mc_copy_fall();
    int unsigned s;
    int unsigned a;
    int unsigned b;
    int unsigned x;
    int unsigned g1;
    int unsigned g2;
    int unsigned sure[NUM_PORTS];
    int unsigned open[NUM_PORTS];
    int unsigned sure_prior[NUM_PORTS];
    int unsigned open_prior[NUM_PORTS];
    logic [31:0] count[NUM_PORTS][NUM_CAUSES];
    logic [31:0] count_prior[NUM_PORTS][NUM_CAUSES];
    int unsigned on_way;
    int unsigned queued;
    int unsigned exact;
    int latency;
    gd_route_fn f;
    gd_packet p1;
    gd_packet p2;
    s = 0;
    a = 1;
    b = 2;
    x = 3;
    g1 = 0;
    g2 = 1;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];
    f.mc_mask[g1] = (pmask_t'(1) << a) | (pmask_t'(1) << x);
    f.mc_mask[g2] = (pmask_t'(1) << b) | (pmask_t'(1) << s);
    start_prepared(1024, NUM_VLS);
    env.links[a].up_delay = 1;
    env.links[b].up_delay = 1;
    if (!HAS_DEAD_LINK) begin
      gd_log::check(0, "this build's cause list has no DEAD_LINK counter to check");
      return;
    end

    // P2 alone: cycles from its arrival to its first flit at the pins
    p2 = directed(x, 40, g2, 0, KIND_MC);
    env.links[x].push(p2);
    for (int n = 0; n < 1000 && got_ports(p2) != f.mc_mask[g2]; n++) step(1);
    gd_log::check(got_ports(p2) == f.mc_mask[g2], "P2 alone was not delivered to both outputs");
    latency = int'(env.links[b].t_shown[gd_scoreboard::key(p2.port, p2.seq)] - p2.t_in);
    $display("mc_copy_fall: P2 at the pins of port %0d %0d cycles after its arrival, charge returned after %0d",
             b, latency, env.links[x].t_data_return[p2.vl] - p2.t_in);
    step(50);

    on_way = 0;
    queued = 0;
    exact = 0;
    for (int round = 0; round < 2 * (latency + 1); round++) begin
      int unsigned d;
      int unsigned down;
      int unsigned returns_prior;
      longint t_fall;
      longint t_return;
      longint k2;
      bit p2_granted;
      bit p2_shown;
      d = round % (latency + 1) + 1;
      down = (round <= latency) ? 8 : 64;
      read_all_causes(count_prior);
      env.sb.fall_losses(sure_prior, open_prior);

      // P1 queued in tx at a
      env.links[a].ready_low_percent = 100;
      p1 = directed(s, 40, g1, 0, KIND_MC);
      env.links[s].push(p1);
      for (int n = 0; n < 1000 && !(got_ports(p1)[x] && env.links[a].pin_waiting); n++) step(1);
      gd_log::check(got_ports(p1)[x] && env.links[a].pin_waiting, $sformatf(
                    "round %0d: P1 did not leave on port %0d and wait at port %0d", round, x, a));

      // P2, then a and b fall
      returns_prior = env.links[x].data_returns[0];
      p2 = directed(x, 40, g2, 0, KIND_MC);
      env.links[x].push(p2);
      for (int n = 0; n < 1000 && p2.t_in < 0; n++) step(1);
      step(d - 1);
      env.links[a].enable = 0;
      env.links[b].enable = 0;
      env.sb.output_down(a);
      env.sb.output_down(b);
      t_fall = env.now + 1;
      step(1);
      env.links[a].ready_low_percent = 0;
      step(down - 1);
      env.links[a].enable = 1;
      env.links[b].enable = 1;
      wait_up_with_pool(a, 2000);
      wait_up_with_pool(b, 2000);
      env.sb.output_up(a);
      env.sb.output_up(b);
      step(200);

      t_return = (env.links[x].data_returns[0] > returns_prior) ? env.links[x].t_data_return[0] :
          -1;
      if (t_return >= 0) env.sb.granted_by(p2, t_return);
      k2 = gd_scoreboard::key(p2.port, p2.seq);
      p2_granted = env.sb.expected.exists(k2) && env.sb.expected[k2].t_granted >= 0 &&
          env.sb.expected[k2].t_granted < t_fall;
      p2_shown = env.links[b].t_shown.exists(k2) && env.links[b].t_shown[k2] < t_fall;
      gd_log::check(got_ports(p2)[s], $sformatf("round %0d: P2 did not leave on port %0d", round,
                                                s));

      // Counters against the scoreboard
      read_all_causes(count);
      env.sb.fall_losses(sure, open);
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CAUSES; c++) begin
          int unsigned moved;
          moved = count[p][c] - count_prior[p][c];
          if (c == DEAD_LINK_CAUSE) begin
            int unsigned want_least;
            int unsigned want_most;
            want_least = sure[p] - sure_prior[p];
            want_most = want_least + open[p] - open_prior[p];
            gd_log::check(moved >= want_least && moved <= want_most, $sformatf(
                          "round %0d, fall %0d cycles after P2, down %0d: port %0d DEAD_LINK counted %0d, scoreboard %0d to %0d",
                          round, d, down, p, moved, want_least, want_most));
          end else begin
            cause_e which;
            which = cause_e'(c);
            gd_log::check(moved == 0, $sformatf(
                          "round %0d, fall %0d cycles after P2: port %0d %s counted %0d", round,
                          d, p, which.name(), moved));
          end
        end
      end
      if (open[a] == open_prior[a] && open[b] == open_prior[b]) exact++;
      if (!got_ports(p1)[a] && sure[a] > sure_prior[a]) queued++;
      if (p2_granted && !p2_shown && open[b] == open_prior[b]) on_way++;
      $display("mc_copy_fall: fall %0d cycles after P2, down %0d: P2 %s, DEAD_LINK %0d at port %0d and %0d at port %0d",
               d, down, p2_shown ? "at the pins of b" : p2_granted ? "granted, on its way to b" :
               "not known granted", count[a][DEAD_LINK_CAUSE] - count_prior[a][DEAD_LINK_CAUSE],
               a, count[b][DEAD_LINK_CAUSE] - count_prior[b][DEAD_LINK_CAUSE], b);
    end
    $display("mc_copy_fall: %0d rounds counted exactly, %0d with P1 lost from tx at port %0d, %0d with P2 on its way to port %0d",
             exact, queued, a, on_way, b);
    gd_log::check(queued > 0, "no round lost P1's copy queued in tx");
    gd_log::check(on_way > 0, "no round caught P2's copy on its way through the switch");

    traffic(30, MIN_PKT_BYTES, 600, 10);
    step(1500);
    drain(100000);
    final_checks('0);
    check_model_causes();
  endtask

  task automatic credit_cases(string name, output bit found);
    found = 1;
    case (name)
      "token_discard_reconf": test_token_discard_reconf();
      "token_discard_fall": test_token_discard_fall();
      "mc_copy_fall": test_mc_copy_fall();
      default: found = 0;
    endcase
  endtask
