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

  function automatic int sl_for_vl(int unsigned v);
    for (int s = 0; s < env.model.sls_used; s++) if (env.model.nic_vl(s) == v) return s;
    return -1;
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

  // Watchdog: NIC k holds its tokens, so its input channels and every output channel that
  // depends on them stay open. The watchdog reports them once, forces nothing, and the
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

  task automatic reconf_cases(string name, output bit found);
    found = 1;
    case (name)
      "watchdog": test_watchdog();
      "start_overlap": test_start_overlap();
      default: found = 0;
    endcase
  endtask
