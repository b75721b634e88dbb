// Directed cases of token credits for discarded tokens and of losses at link falls, included in
// tb_top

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

  // A token of a wrong epoch on a link that stays up: discarded and counted as TOKEN_EPOCH, and
  // its token slot comes back once
  task automatic discard_round(int unsigned p, int unsigned vl, int unsigned epoch, string what);
    int unsigned prior;
    longint t_in;
    prior = env.links[p].token_returns[vl];
    send_token(p, vl, epoch, t_in);
    if (t_in < 0) return;
    env.sb.want_cause[p][CAUSE_TOKEN_EPOCH]++;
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

  // NIC k sends tokens of wrong epochs on VL v while IDLE, and NIC j one while ACTIVE before its
  // real token on the same VL. Every discarded token comes back without a link bounce, so the
  // reconfiguration that follows runs on the same token credits and completes under load.
  task automatic test_token_discard_reconf();
    int unsigned k;
    int unsigned j;
    int unsigned v;
    int unsigned c;
    bit done;
    k = 1;
    j = 2 % NUM_PORTS;
    v = NUM_VLS - 1;
    start_switch(1024, NUM_VLS, 2);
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
    check_active(1, "after the discarded token while ACTIVE");
    env.links[j].start_reconf(c + 1);
    env.links[j].answer_start = 1;
    env.fw.wait_done(50000, done);
    gd_log::check(done, "reconfiguration after the discarded tokens did not finish");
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
  // to two past the cycle of its return, and is back after 2, 8 or 64 cycles. No return may
  // follow the fall, and after link-up both ends start again from one token credit per VL and no
  // data credit. A reconfiguration and traffic then run over the bounced link.
  task automatic test_token_discard_fall();
    int unsigned k;
    int unsigned v;
    int unsigned c;
    int unsigned down[3];
    int unsigned prior;
    int latency;
    longint t_in;
    bit done;
    k = 1;
    v = NUM_VLS - 1;
    down = '{2, 8, 64};
    start_switch(1024, NUM_VLS, 2);
    env.links[k].up_delay = 1;
    c = env.fw.cur_epoch;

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

    for (int i = 0; i < 3; i++) begin
      for (int d = 1; d <= latency + 2; d++) begin
        int unsigned epoch;
        int unsigned got;
        epoch = (d % 2 == 1) ? c + 2 : c;
        prior = env.links[k].token_returns[v];
        send_token(k, v, epoch, t_in);
        if (t_in < 0) return;
        env.sb.want_cause[k][CAUSE_TOKEN_EPOCH]++;

        // link_up_i low from cycle t_in + d, for down[i] cycles
        step(d - 1);
        env.links[k].enable = 0;
        step(down[i]);
        env.links[k].enable = 1;
        for (int n = 0; n < 2000 && !(env.links[k].link_up && env.links[k].have_pool &&
                                      env.links[k].mirror_have_pool); n++)
          step(1);
        gd_log::check(env.links[k].have_pool && env.links[k].mirror_have_pool, $sformatf(
                      "fall %0d cycles after the token, down %0d: no advertisement after link-up",
                      d, down[i]));
        step(100);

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

  task automatic credit_cases(string name, output bit found);
    found = 1;
    case (name)
      "token_discard_reconf": test_token_discard_reconf();
      "token_discard_fall": test_token_discard_fall();
      default: found = 0;
    endcase
  endtask
