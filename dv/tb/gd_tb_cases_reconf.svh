// Directed reconfiguration cases of the top-level testbench, included in tb_top

  localparam logic [15:0] REG_CNT_WATCHDOG = 16'h0404;
  localparam int unsigned CH_WORDS = (NUM_CH + 31) / 32;

  // Helpers

  task automatic read_stuck(bit outputs, output chmask_t m);
    m = '0;
    for (int w = 0; w < CH_WORDS; w++) begin
      logic [31:0] value;
      env.fw.read(16'(outputs ? 'h0880 : 'h0800) + 16'(4 * w), value);
      m |= chmask_t'(value) << (32 * w);
    end
  endtask

  task automatic expect_count(logic [15:0] addr, int unsigned want, string what);
    logic [31:0] value;
    env.fw.read(addr, value);
    gd_log::check(value == want, $sformatf("%s %0d, expected %0d", what, value, want));
  endtask

  task automatic expect_irq(logic [31:0] want, string what);
    logic [31:0] value;
    env.fw.read(REG_IRQ_STATUS, value);
    gd_log::check(value == want, $sformatf("%s: IRQ_STATUS %h, expected %h", what, value, want));
    if (value != 0) env.fw.write(REG_IRQ_STATUS, value);
  endtask

  task automatic expect_target(int unsigned cur, int unsigned target, string what);
    logic [31:0] value;
    env.fw.read(REG_EPOCH, value);
    gd_log::check(value[7:0] == cur[7:0] && value[15:8] == target[7:0], $sformatf(
                  "%s: EPOCH %h, expected current %0d and target %0d", what, value, cur, target));
  endtask

  // Every active output channel whose link is up carries the token of epoch e
  function automatic void expect_tokens(int unsigned e, string what);
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (!env.links[o].link_up) continue;
      gd_log::check(env.sb.start_epoch[o] == int'(e), $sformatf(
                    "%s: port %0d start token epoch %0d, expected %0d", what, o,
                    env.sb.start_epoch[o], e));
      for (int v = 0; v < env.model.active_vls; v++)
        gd_log::check(env.sb.chan_epoch[o][v] == int'(e), $sformatf(
                      "%s: port %0d vl%0d token epoch %0d, expected %0d", what, o, v,
                      env.sb.chan_epoch[o][v], e));
    end
  endfunction

  task automatic wait_epoch(int unsigned e, int unsigned held, int unsigned limit);
    for (int n = 0; n < limit; n++) begin
      bit all;
      all = 1;
      for (int p = 0; p < NUM_PORTS; p++) if (p != held && env.links[p].epoch != e) all = 0;
      if (all) break;
      step(1);
    end
  endtask

  // Cycles in which start tokens reached the switch, each cycle once
  function automatic int unsigned start_cycles();
    longint seen[longint];
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (env.links[p].start_arrivals[i]) seen[env.links[p].start_arrivals[i]] = 1;
    return seen.num();
  endfunction

  function automatic void forget_start_cycles();
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].start_arrivals.delete();
  endfunction

  function automatic longint token_at(int unsigned e, int unsigned o, int unsigned v);
    if (!env.sb.t_token_out.exists(e) || env.sb.t_token_out[e][o*NUM_VLS+v] <= 0) return -1;
    return env.sb.t_token_out[e][o*NUM_VLS+v];
  endfunction

  // Token delay of one output channel against the later of the last old tail of its masked
  // inputs leaving and their last token arriving, both at the pins
  function automatic longint token_delay_of(int unsigned e, int unsigned c, chmask_t mask);
    longint ref_t;
    ref_t = 0;
    for (int i = 0; i < NUM_CH; i++) begin
      if (!mask[i]) continue;
      if (env.sb.t_old_tail.exists(e) && env.sb.t_old_tail[e][i] > ref_t)
        ref_t = env.sb.t_old_tail[e][i];
      if (env.sb.t_token_in.exists(e) && env.sb.t_token_in[e][i] > ref_t)
        ref_t = env.sb.t_token_in[e][i];
    end
    if (!env.sb.t_token_out.exists(e) || env.sb.t_token_out[e][c] <= 0) return -1;
    return env.sb.t_token_out[e][c] - ref_t;
  endfunction

  // Multicast packets delivered whole to two or more outputs, per routing function
  function automatic void multicast_summary(string name);
    int unsigned count[int];
    string line;
    foreach (env.sb.expected[k]) begin
      gd_expect e;
      e = env.sb.expected[k];
      if (e.pkt.kind != KIND_MC || e.got_fn < 0 || $countones(e.got_ports) < 2) continue;
      if (!count.exists(e.got_fn)) count[e.got_fn] = 0;
      count[e.got_fn]++;
    end
    line = "";
    foreach (count[f]) begin
      if (line != "") line = {line, ", "};
      line = {line, $sformatf("%0d of function %0d", count[f], f)};
    end
    $display("%s: multicast packets on two or more outputs: %s", name, line);
  endfunction

  // Position of a packet or token in a port's arrival log, or -1
  function automatic int logged_packet(int unsigned o, gd_packet k);
    foreach (env.links[o].arrival_log[i]) begin
      gd_rx_packet r;
      hdr_t h;
      r = env.links[o].arrival_log[i];
      h = r.header();
      if ((h.kind == KIND_UC || h.kind == KIND_MC) && r.tag_port() == k.port &&
          r.tag_seq() == k.seq)
        return i;
    end
    return -1;
  endfunction

  function automatic int logged_token(int unsigned o, int unsigned v, int unsigned e);
    foreach (env.links[o].arrival_log[i]) begin
      hdr_t h;
      h = env.links[o].arrival_log[i].header();
      if (h.kind == KIND_TOKEN && h.vl == v && h.epoch == e) return i;
    end
    return -1;
  endfunction

  // NIC k holds its tokens, so its input channels and every output channel that depends on
  // them stay open. The watchdog reports them once, forces nothing, and the
  // reconfiguration ends without loss when the tokens come.
  task automatic test_watchdog();
    int unsigned k;
    int unsigned limit;
    chmask_t masks[NUM_CH];
    chmask_t want_in;
    chmask_t want_out;
    chmask_t got;
    longint t_start;
    longint t_irq;
    bit done;
    logic [31:0] value;
    k = 1;
    limit = 3000;
    start_switch(1024, NUM_VLS, 2);
    traffic(40, MIN_PKT_BYTES, 600, 10);
    step(1000);
    env.fw.write(REG_WDOG_LIMIT, limit);
    env.fw.prepare_reconf();
    env.model.dep_masks(0, masks);
    want_in = '0;
    for (int v = 0; v < env.model.active_vls; v++) want_in[k*NUM_VLS+v] = 1'b1;
    want_out = '0;
    for (int c = 0; c < NUM_CH; c++)
      if (c % NUM_VLS < env.model.active_vls && (masks[c] & want_in) != '0) want_out[c] = 1'b1;
    gd_log::check(want_out != '0, "no output channel depends on the held port");

    env.links[k].answer_start = 0;
    env.fw.start_reconf();
    t_start = env.now;
    read_stuck(0, got);
    gd_log::check(got == '0, $sformatf("STUCK_IN %h before the watchdog expired", got));

    // Expiry
    t_irq = -1;
    for (int n = 0; n < 2 * limit && t_irq < 0; n++) begin
      step(1);
      if (irq) t_irq = env.now;
    end
    gd_log::check(t_irq >= 0, "watchdog interrupt never raised");
    $display("watchdog: limit %0d cycles, interrupt %0d cycles after the start write returned",
             limit, t_irq - t_start);
    gd_log::check(t_irq - t_start >= longint'(limit) - 4 && t_irq - t_start <= longint'(limit) + 4,
                  $sformatf("watchdog interrupt %0d cycles after the start, limit %0d",
                            t_irq - t_start, limit));
    expect_irq(32'(1) << IRQ_WATCHDOG, "watchdog expiry");
    expect_count(REG_CNT_WATCHDOG, 1, "CNT_WATCHDOG");
    read_stuck(0, got);
    gd_log::check(got == want_in, $sformatf("STUCK_IN %h, expected %h", got, want_in));
    read_stuck(1, got);
    gd_log::check(got == want_out, $sformatf("STUCK_OUT %h, expected %h", got, want_out));

    // Nothing forced: the held channels keep their tokens back, every other one has sent
    for (int c = 0; c < NUM_CH; c++) begin
      if (c % NUM_VLS >= env.model.active_vls) continue;
      gd_log::check(env.sb.chan_epoch[c/NUM_VLS][c%NUM_VLS] == (want_out[c] ? 0 : 1), $sformatf(
                    "port %0d vl%0d at token epoch %0d after the watchdog", c / NUM_VLS,
                    c % NUM_VLS, env.sb.chan_epoch[c/NUM_VLS][c%NUM_VLS]));
    end
    step(limit + 500);
    check_active(1, "after the watchdog");
    expect_irq(0, "a limit later");
    expect_count(REG_CNT_WATCHDOG, 1, "CNT_WATCHDOG a limit later");
    read_stuck(1, got);
    gd_log::check(got == want_out, $sformatf("STUCK_OUT %h a limit later, expected %h", got,
                                             want_out));

    // Release
    env.links[k].start_reconf(1);
    env.links[k].answer_start = 1;
    env.fw.wait_done(50000, done);
    gd_log::check(done, "reconfiguration did not finish once the held tokens came");
    step(200);
    expect_tokens(1, "after the release");
    read_stuck(0, got);
    gd_log::check(got == '0, $sformatf("STUCK_IN %h after completion", got));
    read_stuck(1, got);
    gd_log::check(got == '0, $sformatf("STUCK_OUT %h after completion", got));

    // A reconfiguration shorter than the limit raises nothing, once the backlog has cleared
    step(limit);
    reconfigure(limit, done);
    step(limit + 200);
    expect_irq(0, "short reconfiguration");
    expect_count(REG_CNT_WATCHDOG, 1, "CNT_WATCHDOG after a short reconfiguration");
    expect_count(REG_CNT_RECONF_DONE, done ? 2 : 1, "CNT_RECONF_DONE");
    drain(100000);
    final_checks('0);
    check_no_drops();
  endtask

  // Starts that meet a running reconfiguration: overlapping ones are rejected and counted,
  // duplicates ignored, and the running one ends unchanged. Every NIC sends the start back as a
  // neighbour switch would, so starts arrive on several ports in one cycle and later. Then stale
  // starts while IDLE, and a reconfiguration token of the next epoch that starts an IDLE switch.
  task automatic test_start_overlap();
    int unsigned k;
    int unsigned dup;
    int unsigned overlap;
    int unsigned stale;
    bit done;
    chmask_t masks[NUM_CH];
    logic [31:0] reject;
    reject = 32'(1) << IRQ_RECONF_REJECT;
    k = NUM_PORTS - 1;
    start_switch(1024, NUM_VLS, 3);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].echo_start = 1;
    traffic(30, MIN_PKT_BYTES, 600, 10);
    step(1000);

    // Epoch 1, held open by NIC k
    env.fw.prepare_reconf();
    env.links[k].answer_start = 0;
    forget_start_cycles();
    env.fw.start_reconf();
    wait_epoch(1, k, 2000);
    step(300);
    check_active(1, "held reconfiguration");
    expect_target(0, 1, "held reconfiguration");
    dup = start_cycles();
    $display("start_overlap: start tokens sent back by the NICs in %0d cycles", dup);
    gd_log::check(dup > 0, "no start token came back");
    expect_count(REG_CNT_START_DUP, dup, "CNT_START_DUP after the echoes");
    expect_irq(0, "echoes of the start");
    forget_start_cycles();

    // Register: another epoch overlaps, the target is a duplicate
    overlap = 0;
    env.fw.write(REG_RECONF_START, 3);
    overlap++;
    step(5);
    expect_irq(reject, "RECONF_START of epoch 3 while ACTIVE");
    expect_count(REG_CNT_START_OVERLAP, overlap, "CNT_START_OVERLAP");
    env.fw.write(REG_RECONF_START, 1);
    dup++;
    step(5);
    expect_irq(0, "RECONF_START of the target while ACTIVE");
    expect_count(REG_CNT_START_DUP, dup, "CNT_START_DUP");

    // Start token of another epoch from NIC 0
    env.links[0].start_queue.push_back(gd_packet::token(KIND_START, '0, epoch_t'(2)));
    for (int n = 0; n < 2000 && env.links[0].start_arrivals.size() == 0; n++) step(1);
    overlap++;
    step(10);
    expect_irq(reject, "start token of epoch 2 while ACTIVE");
    expect_count(REG_CNT_START_OVERLAP, overlap, "CNT_START_OVERLAP");
    expect_count(REG_CNT_START_STALE, 0, "CNT_START_STALE");
    check_active(1, "after the overlapping starts");
    expect_target(0, 1, "after the overlapping starts");
    for (int o = 0; o < NUM_PORTS; o++) begin
      gd_log::check(env.sb.start_epoch[o] == 1, $sformatf("port %0d sent a start token of epoch %0d",
                                                          o, env.sb.start_epoch[o]));
      gd_log::check(o == k || env.links[o].epoch == 1, $sformatf(
                    "NIC %0d moved to epoch %0d", o, env.links[o].epoch));
    end
    forget_start_cycles();

    // Release; the running reconfiguration ends as it began
    env.links[k].start_reconf(1);
    env.links[k].answer_start = 1;
    env.fw.wait_done(50000, done);
    gd_log::check(done, "held reconfiguration did not finish");
    step(300);
    expect_tokens(1, "epoch 1");
    expect_count(REG_CNT_RECONF_DONE, 1, "CNT_RECONF_DONE");
    dup += start_cycles();
    forget_start_cycles();

    // Stale starts while IDLE, from the register and from NIC 2
    stale = 0;
    env.fw.write(REG_RECONF_START, 5);
    stale++;
    step(5);
    expect_irq(reject, "RECONF_START of epoch 5 while IDLE");
    env.links[2 % NUM_PORTS].start_queue.push_back(gd_packet::token(KIND_START, '0, epoch_t'(7)));
    for (int n = 0; n < 2000 && env.links[2%NUM_PORTS].start_arrivals.size() == 0; n++) step(1);
    stale++;
    step(10);
    expect_irq(reject, "start token of epoch 7 while IDLE");
    expect_count(REG_CNT_START_STALE, stale, "CNT_START_STALE");
    expect_count(REG_CNT_START_OVERLAP, overlap, "CNT_START_OVERLAP");
    check_active(0, "after the stale starts");
    forget_start_cycles();

    // A reconfiguration token of epoch 2 from NIC 2 starts the IDLE switch under load
    env.fw.prepare_reconf();
    env.links[2 % NUM_PORTS].start_reconf(2);
    env.fw.wait_done(50000, done);
    gd_log::check(done, "a reconfiguration token of the next epoch did not start the switch");
    step(300);
    expect_tokens(2, "epoch 2");
    dup += start_cycles();
    $display("start_overlap: %0d duplicate, %0d overlapping and %0d stale starts", dup, overlap,
             stale);
    drain(100000);
    final_checks('0);
    check_no_drops();
    expect_count(REG_CNT_RECONF_DONE, 2, "CNT_RECONF_DONE");

    // NIC 2 sends its tokens in back-to-back cycles. Those behind the first may still reach
    // reconf as starts, which the specification does not settle, so each may add a duplicate.
    begin
      logic [31:0] value;
      env.fw.read(REG_CNT_START_DUP, value);
      gd_log::check(value >= dup && value < dup + env.model.active_vls, $sformatf(
                    "CNT_START_DUP %0d, expected %0d to %0d", value, dup,
                    dup + env.model.active_vls - 1));
      $display("start_overlap: CNT_START_DUP %0d, of which %0d from the starting NIC's later tokens",
               value, value - dup);
    end
    expect_count(REG_CNT_START_OVERLAP, overlap, "CNT_START_OVERLAP");
    expect_count(REG_CNT_START_STALE, stale, "CNT_START_STALE");
    for (int v = 0; v < env.model.active_vls; v++)
      gd_log::check(env.links[2%NUM_PORTS].token_credit[v], $sformatf(
                    "NIC %0d vl%0d token credit not returned", 2 % NUM_PORTS, v));
  endtask


  // A token reaches the input of a multicast cut-through packet while its copies still stream
  // to two slow outputs. Every copy must end ahead of its output channel's token, and a new
  // packet of the same group must follow the tokens.
  task automatic test_token_mc_stream();
    int unsigned j;
    int unsigned sl;
    int unsigned vin;
    int g;
    int a;
    int b;
    int unsigned va;
    int unsigned vb;
    chmask_t masks[NUM_CH];
    gd_packet old_pkt;
    gd_packet new_pkt;
    pmask_t old_set;
    pmask_t new_set;
    bit a_busy;
    bit b_busy;
    bit done;
    int unsigned mtu;
    mtu = long_mtu();
    start_switch(mtu, max_vls(mtu), 2);
    j = 0;
    sl = 0;
    vin = env.model.nic_vl(sl);
    g = -1;
    for (int c = 0; c < env.model.fns[0].num_groups && g < 0; c++) begin
      old_set = env.model.fns[0].out_set(KIND_MC, c, j);
      new_set = env.model.fns[1].out_set(KIND_MC, c, j);
      if ($countones(old_set) >= 2 && new_set != '0) g = c;
    end
    gd_log::check(g >= 0, "no multicast group with two outputs under function 0");
    if (g < 0) return;
    a = -1;
    b = -1;
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (!old_set[o]) continue;
      if (a < 0) a = o;
      else if (b < 0) b = o;
    end
    va = env.model.out_vl(0, a, sl);
    vb = env.model.out_vl(0, b, sl);

    // Slow outputs keep the copies on the wire long after the input has ended
    env.links[a].recv_rate = link_rate_fixed(25);
    env.links[b].recv_rate = link_rate_fixed(25);

    env.fw.load_function(1);
    foreach (masks[c]) masks[c] = '0;
    foreach (old_set[o]) begin
      if (!old_set[o]) continue;
      masks[o*NUM_VLS+env.model.out_vl(0, o, sl)][j*NUM_VLS+vin] = 1'b1;
      env.links[o].log_arrivals = 1;
    end
    write_masks(masks);
    env.links[j].answer_start = 0;
    env.fw.start_reconf();
    wait_epoch(1, j, 2000);
    step(50);
    gd_log::check(env.sb.chan_epoch[a][va] == 0 && env.sb.chan_epoch[b][vb] == 0,
                  "output tokens sent before the multicast input was processed");

    // Old copy set, the input token, then a new packet of the same group
    old_pkt = directed(j, mtu + MIN_PKT_BYTES, g, sl, KIND_MC);
    env.links[j].push(old_pkt);
    env.links[j].start_reconf(1);
    env.links[j].answer_start = 1;
    new_pkt = directed(j, 300, g, sl, KIND_MC);
    env.links[j].push(new_pkt);
    a_busy = 0;
    b_busy = 0;
    for (int n = 0; n < 5000; n++) begin
      step(1);
      if (env.sb.t_token_in.exists(1) && env.sb.t_token_in[1][j*NUM_VLS+vin] > 0) begin
        a_busy = env.links[a].pin_in_packet;
        b_busy = env.links[b].pin_in_packet;
        break;
      end
    end
    $display("token_mc_stream: group %0d from port %0d to ports %0d and %0d, copies on the wire when the token came: %0d %0d",
             g, j, a, b, a_busy, b_busy);
    gd_log::check(a_busy && b_busy, "the copies were not streaming when the token arrived");

    env.fw.wait_done(50000, done);
    gd_log::check(done, "reconfiguration did not finish");
    step(200);
    expect_tokens(1, "after the multicast");
    wait_delivered(env.sb.delivered_packets + 1, 20000);
    drain(50000);

    // Whole copy sets under one function each, and each copy on its side of the token
    gd_log::check(got_ports(old_pkt) == old_set, $sformatf("old copies on %b, expected %b",
                                                           got_ports(old_pkt), old_set));
    gd_log::check(got_ports(new_pkt) == env.model.fns[1].out_set(KIND_MC, g, j), $sformatf(
                  "new copies on %b, expected %b", got_ports(new_pkt),
                  env.model.fns[1].out_set(KIND_MC, g, j)));
    foreach (old_set[o]) begin
      int unsigned v;
      int at_old;
      int at_token;
      int at_new;
      if (!old_set[o]) continue;
      v = env.model.out_vl(0, o, sl);
      at_old = logged_packet(o, old_pkt);
      at_token = logged_token(o, v, 1);
      at_new = logged_packet(o, new_pkt);
      gd_log::check(at_old >= 0 && at_token > at_old, $sformatf(
                    "port %0d: old copy at %0d, token of vl%0d at %0d in arrival order", o,
                    at_old, v, at_token));
      if (at_new >= 0 && env.model.out_vl(1, o, sl) == v)
        gd_log::check(at_new > at_token, $sformatf("port %0d: new copy at %0d before the token at %0d",
                                                   o, at_new, at_token));
    end
    final_checks('0);
    check_no_drops();
  endtask

  // Token delay at 80% uniform load with the given packet lengths
  task automatic token_delay_run(int unsigned mtu, int unsigned vls, int unsigned min_length,
                                 int unsigned max_length);
    bit done;
    int unsigned e;
    chmask_t masks[NUM_CH];
    longint worst;
    real sum;
    int unsigned count;
    int unsigned empty;
    longint least;
    int unsigned early;
    links_at_line_rate(36);
    start_switch(mtu, vls, 1);
    traffic(80, min_length, max_length, 0);
    step(3000);
    e = env.fw.cur_epoch + 1;
    env.model.dep_masks(env.fw.cur_epoch, masks);
    reconfigure(100000, done);
    step(1000);
    drain(100000);
    final_checks('0);
    worst = 0;
    sum = 0;
    count = 0;
    empty = 0;
    least = 0;
    early = 0;
    if (done) begin
      for (int c = 0; c < NUM_CH; c++) begin
        longint delay;
        if (c % NUM_VLS >= env.model.active_vls) continue;
        if (masks[c] == '0) begin
          empty++;
          continue;
        end
        if (token_at(e, c / NUM_VLS, c % NUM_VLS) < 0) begin
          gd_log::check(0, $sformatf("output channel %0d sent no token", c));
          continue;
        end
        delay = token_delay_of(e, c, masks[c]);
        if (delay > worst) worst = delay;
        if (count == 0 || delay < least) least = delay;
        if (delay < 0) early++;
        sum += real'(delay);
        count++;

        // A token may lead an old tail that leaves on another port, never a token it waits for
        for (int i = 0; i < NUM_CH; i++)
          if (masks[c][i] && env.sb.t_token_out.exists(e) && env.sb.t_token_in.exists(e) &&
              env.sb.t_token_in[e][i] > 0)
            gd_log::check(env.sb.t_token_out[e][c] > env.sb.t_token_in[e][i], $sformatf(
                          "output channel %0d token at %0d, before the token of input channel %0d at %0d",
                          c, env.sb.t_token_out[e][c], i, env.sb.t_token_in[e][i]));
      end
    end
    $display("token delay at 80%% load, %0d to %0d bytes, MTU %0d, %0d VLs: %0d output channels, max %0d cycles, min %0d, mean %0.1f (target 16), %0d ahead of an old tail on another port, %0d with empty masks",
             min_length, max_length, mtu, vls, count, worst, least,
             (count > 0) ? sum / real'(count) : 0.0, early, empty);
    gd_log::check(count > 0, "no token delay measured");
    gd_log::check(worst <= 16, $sformatf("token delay %0d cycles over the target of 16", worst));
  endtask

  // Long packets at the longest MTU at which at least two VLs can each reserve one, on as many VLs
  // as can, so that old packets of one VL meet the new packets of others held at closed gates.
  task automatic test_token_delay_long();
    int unsigned mtu;
    mtu = long_mtu();
    if (max_vls(mtu) < 2) begin
      gd_log::check(0, "no MTU of this build reserves a whole packet on two VLs");
      return;
    end
    token_delay_run(mtu, max_vls(mtu), MTU_MIN + MIN_PKT_BYTES, mtu + MIN_PKT_BYTES);
  endtask

  // The last old one-cell packet of input channel (j, u) leaves on the token's own output
  // channel (o, v); its tail read makes the channel processed, so the token request follows it
  // by a cycle. The tail must still leave first. Three rounds, the last with other VLs busy.
  task automatic test_token_last_tail();
    bit done;
    start_switch(1024, NUM_VLS, 4);
    for (int r = 0; r < 3; r++) begin
      int unsigned e;
      int unsigned j;
      int o;
      int dst;
      int unsigned sl;
      int unsigned u;
      int unsigned v;
      chmask_t masks[NUM_CH];
      gd_packet last;
      longint t_tail;
      longint t_token;
      longint delay;
      e = env.fw.cur_epoch + 1;
      j = (r + 1) % NUM_PORTS;
      sl = r % env.model.sls_used;
      u = env.model.nic_vl(sl);
      o = -1;
      for (int c = 0; c < NUM_PORTS && o < 0; c++)
        if (c != j && dst_to(e - 1, (c + r) % NUM_PORTS) >= 0 && (c + r) % NUM_PORTS != j)
          o = (c + r) % NUM_PORTS;
      gd_log::check(o >= 0, "no output reached from the old function");
      if (o < 0) return;
      dst = dst_to(e - 1, o);
      v = env.model.out_vl(e - 1, o, sl);

      env.fw.load_function(e);
      foreach (masks[c]) masks[c] = '0;
      masks[o*NUM_VLS+v][j*NUM_VLS+u] = 1'b1;
      write_masks(masks);
      env.links[j].answer_start = 0;
      env.fw.start_reconf();
      wait_epoch(e, j, 2000);
      step(50);
      if (r == 2) begin
        traffic(40, MIN_PKT_BYTES, 600, 0);
        env.sources[j].rate = 0;
        step(500);
      end
      gd_log::check(token_at(e, o, v) < 0, $sformatf("round %0d: token on port %0d vl%0d before its input was processed",
                                                     r, o, v));

      last = directed(j, FLIT_BYTES - 8, dst, sl);
      env.links[j].push(last);
      env.links[j].start_reconf(e);
      env.links[j].answer_start = 1;
      env.fw.wait_done(50000, done);
      gd_log::check(done, $sformatf("round %0d: reconfiguration did not finish", r));
      if (!done) return;
      step(200);
      t_tail = tail_out(last);
      t_token = token_at(e, o, v);
      delay = token_delay_of(e, o * NUM_VLS + v, masks[o*NUM_VLS+v]);
      $display("token_last_tail: round %0d, port %0d vl%0d, last old tail at %0d, token at %0d, delay %0d cycles (target 16)",
               r, o, v, t_tail, t_token, delay);
      gd_log::check(t_tail >= 0 && t_token > t_tail, $sformatf(
                    "round %0d: the last old tail did not leave ahead of the token", r));
      gd_log::check(delay >= 0 && delay <= 16, $sformatf(
                    "round %0d: token delay %0d cycles over the target of 16", r, delay));
      env.traffic_off();
      drain(50000);
    end
    final_checks('0);
    check_no_drops();
  endtask

  // Output o carries long new packets of VL v1 to a slow receiver. Meanwhile the last old
  // packet of input channel (j, u), on which output channel (o, v0) depends, leaves on output
  // o2. The token of (o, v0) must not wait for the long packets: with two of them it
  // goes ahead of the second (overtake), with one it goes between two of its flits (mid packet).
  task automatic token_past_long(bit between);
    int unsigned j;
    int unsigned i;
    int o;
    int o2;
    int unsigned sl_old;
    int unsigned sl_long;
    int unsigned u;
    int unsigned v0;
    int unsigned v1;
    chmask_t masks[NUM_CH];
    gd_packet first;
    gd_packet second;
    gd_packet last;
    longint delay;
    longint t_input;
    int at_first;
    int at_second;
    int at_token;
    bit done;
    int unsigned mtu;
    mtu = long_mtu();
    start_switch(mtu, max_vls(mtu), 2);
    j = 0;
    i = 1;
    o = -1;
    o2 = -1;
    for (int c = 2; c < NUM_PORTS; c++) begin
      if (o < 0 && dst_to(1, c) >= 0) o = c;
      else if (o2 < 0 && dst_to(0, c) >= 0) o2 = c;
    end
    gd_log::check(o >= 0 && o2 >= 0, "no pair of outputs for the case");
    if (o < 0 || o2 < 0) return;
    sl_long = 0;
    v1 = env.model.out_vl(1, o, sl_long);
    v0 = (v1 + 1) % env.model.active_vls;
    sl_old = 1 % env.model.sls_used;
    u = env.model.nic_vl(sl_old);

    env.fw.load_function(1);
    foreach (masks[c]) masks[c] = '0;
    masks[o*NUM_VLS+v0][j*NUM_VLS+u] = 1'b1;
    masks[o2*NUM_VLS+env.model.out_vl(0, o2, sl_old)][j*NUM_VLS+u] = 1'b1;
    write_masks(masks);
    env.links[o].recv_rate = link_rate_fixed(100);
    env.links[o].log_arrivals = 1;
    env.links[j].answer_start = 0;
    env.fw.start_reconf();
    wait_epoch(1, j, 2000);
    step(50);

    // Long packets on the wire, then the last old packet and the token
    first = directed(i, mtu + MIN_PKT_BYTES, dst_to(1, o), sl_long);
    env.links[i].push(first);
    second = null;
    if (!between) begin
      second = directed(i, mtu + MIN_PKT_BYTES, dst_to(1, o), sl_long);
      env.links[i].push(second);
    end
    for (int n = 0; n < 2000 && !env.links[o].pin_in_packet; n++) step(1);
    gd_log::check(env.links[o].pin_in_packet, "the long packet did not start");
    last = directed(j, FLIT_BYTES - 8, dst_to(0, o2), sl_old);
    env.links[j].push(last);
    env.links[j].start_reconf(1);
    env.links[j].answer_start = 1;
    env.fw.wait_done(50000, done);
    gd_log::check(done, "reconfiguration did not finish");
    if (!done) return;
    drain(50000);

    delay = token_delay_of(1, o * NUM_VLS + v0, masks[o*NUM_VLS+v0]);
    t_input = last.t_in;
    if (env.sb.t_token_in.exists(1) && env.sb.t_token_in[1][j*NUM_VLS+u] > t_input)
      t_input = env.sb.t_token_in[1][j*NUM_VLS+u];
    at_first = logged_packet(o, first);
    at_second = between ? -1 : logged_packet(o, second);
    at_token = logged_token(o, v0, 1);
    $display("token_%s: port %0d vl%0d behind vl%0d, last old tail at %0d on port %0d, token at %0d, delay %0d cycles (target 16), input's tail and token in by %0d, arrival positions %0d %0d %0d, between flits %0d",
             between ? "mid_packet" : "overtake", o, v0, v1, tail_out(last), o2, token_at(1, o, v0),
             delay, t_input, at_first, at_second, at_token,
             (at_token >= 0) ? env.links[o].arrival_inside[at_token] : 0);
    gd_log::check(at_token > at_first, "the token left before the first long packet started");
    if (between)
      gd_log::check(at_token >= 0 && env.links[o].arrival_inside[at_token], $sformatf(
                    "port %0d: the token did not go between two flits of the long packet", o));
    else
      gd_log::check(at_token >= 0 && at_token < at_second, $sformatf(
                    "port %0d: the token did not overtake the second long packet", o));
    // The last old packet goes to o2, not to the token's channel, and stops holding the token once
    // its tail is read from the buffer. The token may therefore lead that tail at the pins, but it
    // must follow the arrival of the tail and of the input's own token.
    gd_log::check(token_at(1, o, v0) > t_input, $sformatf(
                  "port %0d vl%0d: token at %0d, before its input's tail and token arrived at %0d",
                  o, v0, token_at(1, o, v0), t_input));
    gd_log::check(delay <= 16, $sformatf("token delay %0d cycles over the target of 16", delay));
    final_checks('0);
    check_no_drops();
  endtask


  // NIC j puts its tokens of the other VLs between two flits of its own long old packet, which
  // the switch cuts through to output o. The packet must arrive whole and uncounted, and the
  // output channel that depends only on a token's VL may send its token before the packet ends.
  task automatic test_token_into_packet();
    int unsigned j;
    int o;
    int o2;
    int unsigned sl_long;
    int unsigned u1;
    int unsigned u0;
    int sl_short;
    int unsigned w;
    chmask_t masks[NUM_CH];
    gd_packet long_pkt;
    longint t_token;
    bit done;
    int unsigned mtu;
    mtu = long_mtu();
    start_switch(mtu, max_vls(mtu), 2);
    j = 0;
    o = -1;
    o2 = -1;
    for (int c = 1; c < NUM_PORTS; c++) begin
      if (o < 0 && dst_to(0, c) >= 0) o = c;
      else if (o2 < 0) o2 = c;
    end
    gd_log::check(o >= 0 && o2 >= 0, "no pair of outputs for the case");
    if (o < 0 || o2 < 0) return;
    sl_long = 0;
    u1 = env.model.nic_vl(sl_long);
    u0 = (u1 + 1) % env.model.active_vls;
    w = 0;

    env.fw.load_function(1);
    foreach (masks[c]) masks[c] = '0;
    masks[o*NUM_VLS+env.model.out_vl(0, o, sl_long)][j*NUM_VLS+u1] = 1'b1;
    masks[o2*NUM_VLS+w][j*NUM_VLS+u0] = 1'b1;
    write_masks(masks);
    env.links[j].answer_start = 0;
    env.links[j].insert_tokens = 1;
    env.links[o].log_arrivals = 1;
    env.fw.start_reconf();
    wait_epoch(1, j, 2000);
    step(50);

    long_pkt = directed(j, mtu + MIN_PKT_BYTES, dst_to(0, o), sl_long);
    env.links[j].push(long_pkt);
    for (int n = 0; n < 200 && env.links[j].current != long_pkt; n++) step(1);
    step(2);
    env.links[j].start_reconf(1);
    env.links[j].answer_start = 1;
    env.fw.wait_done(50000, done);
    gd_log::check(done, "reconfiguration did not finish");
    if (!done) return;
    drain(50000);

    t_token = token_at(1, o2, w);
    $display("token_into_packet: %0d tokens put inside the packet, token on port %0d vl%0d at %0d, packet tail on port %0d at %0d",
             env.links[j].tokens_inserted, o2, w, t_token, o, tail_out(long_pkt));
    gd_log::check(env.links[j].tokens_inserted == env.model.active_vls - 1, $sformatf(
                  "%0d tokens put inside the packet, expected %0d", env.links[j].tokens_inserted,
                  env.model.active_vls - 1));
    gd_log::check(t_token > 0 && t_token < tail_out(long_pkt), $sformatf(
                  "token on port %0d vl%0d did not leave before the packet around its input token ended",
                  o2, w));
    final_checks('0);
    check_no_drops();
    for (int v = 0; v < env.model.active_vls; v++)
      gd_log::check(env.links[j].token_credit[v], $sformatf("NIC %0d vl%0d token credit not returned",
                                                            j, v));
  endtask


  // NIC k ignores the credit rule and floods a stalled output, so its flits find no free cell.
  // Which packets survive is not specified, only that lost flits are counted as OVERRUN. The
  // port must come back to normal service after its link is cycled.
  task automatic test_credit_overrun();
    int unsigned k;
    int o;
    int dst;
    logic [31:0] count;
    longint prior;
    k = 1;
    start_switch(1024, NUM_VLS, 1);
    o = -1;
    for (int c = 0; c < NUM_PORTS && o < 0; c++) if (c != k && dst_to(0, c) >= 0) o = c;
    gd_log::check(o >= 0, "no output for the flood");
    if (o < 0) return;
    dst = dst_to(0, o);

    env.links[o].ready_low_percent = 100;
    env.links[k].ignore_credit = 1;
    for (int i = 0; i < 3 * BUF_UNITS / CELL_UNITS / 2; i++)
      env.links[k].push(directed(k, 2 * FLIT_BYTES - 8, dst, i % env.model.sls_used));
    for (int n = 0; n < 20000 && env.links[k].queued() != 0; n++) step(1);
    step(100);
    env.fw.read_cause(k, CAUSE_OVERRUN, count);
    $display("credit_overrun: port %0d OVERRUN count %0d", k, count);
    gd_log::check(count > 0, "no flit was counted as OVERRUN");

    // Release the output, then cycle the faulty sender's link to clear both ends' credit state
    env.sb.allow_loss_from(k);
    env.links[o].ready_low_percent = 0;
    step(3000);
    env.links[k].ignore_credit = 0;
    env.links[k].enable = 0;
    for (int n = 0; n < 200 && env.links[k].link_up; n++) step(1);
    step(200);
    env.links[k].enable = 1;
    wait_links(ALL_PORTS, 5000);

    prior = env.sb.delivered_packets;
    for (int i = 0; i < 8; i++) env.links[k].push(directed(k, 300, dst, i % env.model.sls_used));
    wait_delivered(prior + 8, 5000);
    gd_log::check(env.sb.delivered_packets >= prior + 8, $sformatf(
                  "port %0d delivered %0d of 8 packets after the overrun", k,
                  env.sb.delivered_packets - prior));
    traffic(30, MIN_PKT_BYTES, 600, 10);
    step(2000);
    drain(100000);
    final_checks('0);
  endtask

  // The last port's link falls 1, 2 or 3 cycles after the RECONF_START handshake. The switch
  // starts a cycle after the handshake, so at 2 the start token is requested and the link is
  // already down, and tx reports it sent one cycle after the request was withdrawn. The port must
  // stay out of service until IDLE, even with its link enabled again, and come back after
  // completion. NIC 0 answers the start late, to keep the switch ACTIVE.
  task automatic test_start_link_fall();
    chmask_t masks[NUM_CH];
    bit done;
    int unsigned k;
    int unsigned e;
    longint t_start;
    longint t_fall;
    k = NUM_PORTS - 1;
    env.links[k].cable_cycles = 0;
    start_switch(512, 1, 4);
    for (int unsigned after = 1; after <= 3; after++) begin
      e = env.fw.cur_epoch + 1;
      env.fw.load_function(e);
      foreach (masks[c]) masks[c] = '1;
      write_masks(masks);
      env.links[0].answer_start = 0;

      // Enable low in cycle c takes link_up_i low from c + 1
      t_start = -1;
      t_fall = -1;
      fork
        begin
          do @(negedge clk); while (!(u_harness.awvalid && u_harness.awready && u_harness.wvalid &&
                             u_harness.wready && u_harness.awaddr == REG_RECONF_START));
          t_start = cycle;
          repeat (after - 1) @(negedge clk);
          env.links[k].enable = 0;
          do @(negedge clk); while (u_harness.link_up[k]);
          t_fall = cycle;
        end
      join_none
      env.fw.start_reconf();
      step(20);
      gd_log::check(t_start >= 0 && t_fall == t_start + after, $sformatf(
                    "start handshake at %0d, link_up_i of port %0d low from %0d, expected %0d",
                    t_start, k, t_fall, t_start + after));
      env.links[k].discard_queues();
      env.sb.output_down(k);

      // Held out while ACTIVE
      step(40);
      env.links[k].enable = 1;
      step(200);
      check_active(1, "NIC 0 has not answered the start");
      gd_log::check(!port_en[k] && !u_harness.link_up[k], $sformatf(
                    "port %0d back in service while ACTIVE", k));

      env.links[0].start_reconf(e);
      env.links[0].answer_start = 1;
      env.fw.wait_done(50000, done);
      gd_log::check(done, $sformatf(
                    "reconfiguration with port %0d fallen %0d cycles after the start did not finish",
                    k, after));
      if (!done) return;
      for (int o = 0; o < NUM_PORTS - 1; o++)
        gd_log::check(env.sb.chan_epoch[o][0] == int'(e), $sformatf(
                      "port %0d vl0 got no token of epoch %0d", o, e));

      // Back in service after IDLE, at the new epoch
      env.links[k].epoch = env.fw.cur_epoch;
      env.sb.reset_port(k, env.fw.cur_epoch);
      wait_links(ALL_PORTS, 2000);
      env.sb.output_up(k);
      $display("start_link_fall: start at %0d, port %0d down from %0d, back after completion",
               t_start, k, t_fall);
      traffic(40, MIN_PKT_BYTES, 500, 10);
      step(1000);
      drain(100000);
    end
    final_checks('0);
    check_no_drops();
  endtask

  // One old packet from port 1 for port 0 (or a multicast for ports 0 and 2) arrives at a range of
  // offsets around the RECONF_START handshake, with every mask empty, so the token of (0, VL 0) is
  // asked for at once and the packet's grant can meet it. The neighbours answer the start token
  // 80 cycles late. A packet granted in or before the cycle of its channel's token request must
  // leave ahead of the token, and every old packet that leaves after its token must be counted as
  // LATE_OLD on its output.
  task automatic test_old_at_token();
    localparam int unsigned ROUNDS = 24;
    int unsigned mc_group;
    int unsigned late_rounds;
    int unsigned early_rounds;
    env.model.active_vls = 1;
    env.make_functions(2 * ROUNDS + 2, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    mc_group = 0;
    foreach (env.model.fns[i]) begin
      gd_route_fn f;
      f = env.model.fns[i];
      for (int d = 0; d < f.num_dst; d++) begin
        f.uc_valid[d] = 1'b1;
        f.uc_port[d] = d % NUM_PORTS;
        f.group_size[d] = 0;
      end
      f.mc_mask[mc_group] = pmask_t'(1) | (pmask_t'(1) << 2);
      foreach (f.sl2vl[p, sl]) f.sl2vl[p][sl] = 0;
    end
    env.links[1].cable_cycles = 0;
    start_prepared(1024, 1);
    env.sb.late_old_allowed = 1;
    late_rounds = 0;
    early_rounds = 0;

    for (int unsigned r = 0; r < 2 * ROUNDS; r++) begin
      bit mc;
      int unsigned e;
      int unsigned lead;
      int unsigned outs[$];
      logic [31:0] count_before[2];
      logic [31:0] count_after[2];
      int unsigned seen_before[2];
      longint t_hs;
      longint t_req[2];
      longint t_commit[2];
      gd_packet k;
      bit done;
      mc = r >= ROUNDS;
      lead = r % ROUNDS;
      outs = mc ? '{0, 2} : '{0};
      e = env.fw.cur_epoch + 1;
      env.fw.load_function(e);
      zero_masks();
      foreach (env.links[p]) env.links[p].answer_start = 0;
      foreach (outs[n]) begin
        env.fw.read_cause(outs[n], CAUSE_LATE_OLD, count_before[n]);
        seen_before[n] = env.sb.late_old_seen[outs[n]];
        t_req[n] = -1;
        t_commit[n] = -1;
      end

      // Handshake, token requests and commits as the RTL sees them
      t_hs = -1;
      fork
        begin
          do @(negedge clk); while (!(u_harness.awvalid && u_harness.awready && u_harness.wvalid &&
                             u_harness.wready && u_harness.awaddr == REG_RECONF_START));
          t_hs = cycle;
        end
        repeat (200) begin
          @(negedge clk);
          foreach (outs[n]) begin
            if (t_req[n] < 0 && u_harness.u_dut.u_reconf.u_token.tok_req_q[outs[n]*NUM_VLS])
              t_req[n] = cycle;
            if (t_commit[n] < 0 && u_harness.u_dut.u_alloc.debit_o[outs[n]].valid)
              t_commit[n] = cycle - 1;
          end
        end
        begin
          step(16);
          env.fw.start_reconf();
        end
      join_none
      step(lead);
      k = mc ? directed(1, 20 + 8 * lead, mc_group, 0, KIND_MC) : directed(1, 20 + 8 * lead, 0, 0);
      env.links[1].push(k);
      for (int n = 0; n < 400 && env.sb.start_epoch[1] != int'(e); n++) step(1);
      step(80);
      foreach (env.links[p]) env.links[p].start_reconf(e);
      env.fw.wait_done(20000, done);
      gd_log::check(done, $sformatf("round %0d: reconfiguration did not finish", r));
      if (!done) return;
      step(200);

      foreach (outs[n]) begin
        int unsigned o;
        int unsigned seen;
        bit ahead_needed;
        o = outs[n];
        env.fw.read_cause(o, CAUSE_LATE_OLD, count_after[n]);
        seen = env.sb.late_old_seen[o] - seen_before[n];
        ahead_needed = t_commit[n] >= 0 && t_req[n] >= 0 && t_commit[n] <= t_req[n];
        $display("old_at_token: round %0d %s, sop in at %0d (handshake %0d), port %0d: token asked at %0d, packet committed at %0d, %0s the token, LATE_OLD %0d",
                 r, mc ? "multicast" : "unicast", k.t_in, t_hs, o, t_req[n], t_commit[n],
                 (seen != 0) ? "after" : "ahead of", count_after[n] - count_before[n]);
        gd_log::check(t_commit[n] >= 0 && t_req[n] >= 0, $sformatf(
                      "round %0d port %0d: commit or token request not seen", r, o));
        gd_log::check(count_after[n] - count_before[n] == seen, $sformatf(
                      "round %0d port %0d: %0d old packets after the token, LATE_OLD rose by %0d",
                      r, o, seen, count_after[n] - count_before[n]));
        gd_log::check(!(ahead_needed && seen != 0), $sformatf(
                      "round %0d port %0d: packet committed at %0d, token asked at %0d, packet behind the token",
                      r, o, t_commit[n], t_req[n]));
        if (seen != 0) late_rounds++;
        else early_rounds++;
      end
    end
    $display("old_at_token: %0d copies ahead of their token, %0d after it", early_rounds,
             late_rounds);
    env.sb.late_old_allowed = 0;
    final_checks('0);
  endtask

  task automatic reconf_cases(string name, output bit found);
    found = 1;
    case (name)
      "watchdog": test_watchdog();
      "start_overlap": test_start_overlap();
      "token_mc_stream": test_token_mc_stream();
      "token_delay_long": test_token_delay_long();
      "token_last_tail": test_token_last_tail();
      "token_overtake": token_past_long(0);
      "token_mid_packet": token_past_long(1);
      "token_into_packet": test_token_into_packet();
      "credit_overrun": test_credit_overrun();
      "start_link_fall": test_start_link_fall();
      "old_at_token": test_old_at_token();
      default: found = 0;
    endcase
  endtask
