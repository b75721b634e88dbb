// Constrained-random mixed traffic at the top level, included in tb_top

  localparam int unsigned STRESS_TICK = 256;
  localparam int unsigned STRESS_POLL = 512;

  typedef enum int unsigned {
    STRESS_HOT,
    STRESS_FLAP,
    STRESS_RECONF
  } stress_e;

  // Settings and findings of one stress run
  int unsigned stress_mtu;
  int unsigned stress_vls;
  int unsigned stress_hoq_limit;
  pmask_t      stress_hot;
  pmask_t      stress_slow;
  int          stress_flap;
  longint      stress_poll_t[$];
  int unsigned stress_poll_hoq[$][NUM_PORTS];

  // Helpers

  function automatic pmask_t stress_random_ports(int unsigned count, pmask_t avoid);
    pmask_t m;
    m = '0;
    while ($countones(m) < count && $countones(m | avoid) < NUM_PORTS) begin
      int unsigned p;
      p = $urandom_range(NUM_PORTS - 1, 0);
      if (!avoid[p]) m[p] = 1'b1;
    end
    return m;
  endfunction

  // Half of the multicast groups reach every hot output
  function automatic void stress_groups_to(gd_route_fn f, pmask_t hot);
    for (int g = 0; g < f.num_groups; g += 2) f.mc_mask[g] |= hot;
  endfunction

  task automatic stress_poll();
    int unsigned row[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [31:0] count;
      env.fw.read_cause(p, CAUSE_HOQ, count);
      row[p] = count;
    end
    stress_poll_t.push_back(env.now);
    stress_poll_hoq.push_back(row);
  endtask

  // Traffic for n cycles, with the lifetime counters read every STRESS_POLL cycles
  task automatic stress_run(int unsigned n);
    longint stop;
    stop = env.now + longint'(n);
    while (env.now < stop) begin
      step(STRESS_POLL);
      stress_poll();
    end
  endtask

  // Traffic off, then wait until the NICs are quiet and every credit is home on both sides. A
  // packet dropped at its head never arrives, so the scoreboard's pending count cannot end this.
  task automatic stress_drain(int unsigned limit);
    int unsigned n;
    int unsigned calm;
    env.traffic_off();
    n = 0;
    calm = 0;
    while (n < limit && calm < 4) begin
      step(64);
      n += 64;
      if (env.quiet() && credits_home()) calm++;
      else calm = 0;
    end
    gd_log::check(calm >= 4, $sformatf("traffic did not drain in %0d cycles (%0d packets pending)",
                                       limit, env.sb.pending()));
    if (calm < 4) env.sb.show_pending(8);
  endtask

  // Link of port k down for a while and up again. Copies to it are excused from then on, and
  // the NIC loses what it still queues.
  task automatic stress_flap_link(int unsigned k, int unsigned down_cycles);
    env.links[k].enable = 0;
    env.links[k].discard_queues();
    env.sb.output_down(k);
    for (int n = 0; n < 500 && env.links[k].link_up; n++) step(1);
    gd_log::check(!env.links[k].link_up, $sformatf("port %0d link did not go down", k));
    stress_run(down_cycles);
    env.links[k].enable = 1;
    for (int n = 0; n < 2000 && !env.links[k].link_up; n++) step(1);
    gd_log::check(env.links[k].link_up, $sformatf("port %0d link did not come back", k));
    step(2 * NUM_VLS + 20);
    env.sb.output_up(k);
  endtask

  // Checks

  // Packets that reached the switch and left on none of their outputs. A packet with an output
  // that was never excused can only have been dropped at its head (sure). One whose outputs
  // were all excused may also have gone as DEAD_OUT, or as DEAD_LINK on the output (open). An
  // adaptive packet may have chosen any member of its group, so one excused member makes it open.
  // A multicast packet that left on part of its set was dropped as HOQ at its head after some
  // copies went out, surely when a copy to an output never excused is missing. When every
  // missing copy's output was excused, those copies may instead have been taken off at the head
  // and counted as DEAD_LINK, so the drop is open, though never a DEAD_OUT.
  function automatic void stress_missing(ref gd_expect sure[$], ref gd_expect open[$]);
    sure.delete();
    open.delete();
    foreach (env.sb.expected[k]) begin
      gd_expect e;
      pmask_t m;
      e = env.sb.expected[k];
      if (!e.pkt.is_data() || e.pkt.expect_drop || e.may_lose || e.pkt.t_in < 0) continue;
      m = env.sb.out_set_of(e);
      if (e.got_ports != '0) begin
        if (e.pkt.kind != KIND_MC || e.got_ports == m) continue;
        if ((m & ~e.got_ports & ~e.excused) != '0) sure.push_back(e);
        else open.push_back(e);
        continue;
      end
      if (m == '0) continue;
      if (e.adaptive ? (m & e.excused) == '0 : (m & ~e.excused) != '0) sure.push_back(e);
      else open.push_back(e);
    end
  endfunction

  // Drop accounting: every packet that left on no output is a head drop on its input, or where
  // its outputs fell a dead output or a dead link. Each poll of the lifetime counters must be
  // covered by missing packets that had arrived at least HOQ_LIMIT - 1 ticks before it, because
  // a head is dropped only after HOQ_LIMIT ticks at the head. A unicast packet for outputs that
  // return credit at once, are not hot and never fall was eligible for its whole wait on an
  // output offered less than it carries, and the interface specification (Drops) has it leave
  // before its lifetime.
  task automatic stress_account();
    gd_expect sure[$];
    gd_expect open[$];
    int unsigned sure_in[NUM_PORTS];
    int unsigned open_in[NUM_PORTS];
    int unsigned truncated[NUM_PORTS];
    int unsigned dead_out_in[NUM_PORTS];
    int unsigned protected_lost;
    logic [31:0] count[NUM_PORTS][NUM_CAUSES];
    stress_missing(sure, open);
    foreach (sure_in[p]) begin
      sure_in[p] = 0;
      open_in[p] = 0;
      truncated[p] = 0;
    end
    foreach (sure[i]) sure_in[sure[i].pkt.port]++;
    foreach (open[i]) open_in[open[i].pkt.port]++;
    foreach (dead_out_in[p]) dead_out_in[p] = 0;
    foreach (open[i]) if (open[i].got_ports == '0) dead_out_in[open[i].pkt.port]++;
    foreach (env.sb.expected[k]) begin
      gd_packet p;
      p = env.sb.expected[k].pkt;
      if (p.is_data() && p.t_in >= 0 && p.send_flits > 0 && p.send_flits < p.num_flits())
        truncated[p.port]++;
    end
    read_all_causes(count);

    for (int p = 0; p < NUM_PORTS; p++) begin
      int unsigned input_drops;
      input_drops = count[p][CAUSE_HOQ] + count[p][CAUSE_DEAD_OUT];
      $display("stress: port %0d HOQ %0d DEAD_OUT %0d DEAD_LINK %0d LINK_TRUNC %0d, scoreboard %0d dropped at the head and %0d open",
               p, count[p][CAUSE_HOQ], count[p][CAUSE_DEAD_OUT], count[p][DEAD_LINK_CAUSE],
               count[p][CAUSE_LINK_TRUNC], sure_in[p], open_in[p]);
      gd_log::check(input_drops >= sure_in[p] && input_drops <= sure_in[p] + open_in[p], $sformatf(
                    "port %0d HOQ %0d and DEAD_OUT %0d, while %0d of its packets left on no output and %0d more may have",
                    p, count[p][CAUSE_HOQ], count[p][CAUSE_DEAD_OUT], sure_in[p], open_in[p]));
      gd_log::check(count[p][CAUSE_DEAD_OUT] <= dead_out_in[p], $sformatf(
                    "port %0d DEAD_OUT %0d, only %0d of its packets had every output down", p,
                    count[p][CAUSE_DEAD_OUT], dead_out_in[p]));
      for (int c = 0; c < NUM_CAUSES; c++) begin
        int unsigned want;
        cause_e which;
        which = cause_e'(c);
        if (c == int'(CAUSE_HOQ) || c == int'(CAUSE_DEAD_OUT) || c == DEAD_LINK_CAUSE) continue;
        want = (which == CAUSE_NO_ROUTE) ? env.sb.no_route[p] :
            (which == CAUSE_LINK_TRUNC) ? truncated[p] : 0;
        gd_log::check(count[p][c] == want, $sformatf("port %0d %s count %0d, expected %0d", p,
                                                     which.name(), count[p][c], want));
      end
    end

    // Lifetime, from below
    foreach (stress_poll_t[i]) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int unsigned old_enough;
        old_enough = 0;
        foreach (sure[j])
          if (sure[j].pkt.port == p &&
              sure[j].pkt.t_in + longint'((stress_hoq_limit - 1) * STRESS_TICK) <= stress_poll_t[i])
            old_enough++;
        foreach (open[j])
          if (open[j].pkt.port == p &&
              open[j].pkt.t_in + longint'((stress_hoq_limit - 1) * STRESS_TICK) <= stress_poll_t[i])
            old_enough++;
        gd_log::check(stress_poll_hoq[i][p] <= old_enough, $sformatf(
                      "port %0d HOQ %0d at cycle %0d, but only %0d of its lost packets had arrived %0d cycles before",
                      p, stress_poll_hoq[i][p], stress_poll_t[i], old_enough,
                      (stress_hoq_limit - 1) * STRESS_TICK));
      end
    end

    // Lifetime, from above, for heads that never waited for credit
    protected_lost = 0;
    foreach (sure[i]) begin
      pmask_t m;
      m = env.sb.out_set_of(sure[i]);
      if (sure[i].pkt.kind != KIND_UC || (m & (stress_slow | stress_hot)) != '0) continue;
      if (stress_flap >= 0 && m[stress_flap]) continue;
      protected_lost++;
      if (protected_lost <= 8)
        $display("stress: %s to %b dropped at its head, its outputs never short of credit",
                 sure[i].pkt.describe(), m);
    end
    gd_log::check(protected_lost == 0, $sformatf(
                  "%0d unicast packets for outputs that returned credit at once were dropped at the head",
                  protected_lost));

    // Head drops by kind and output class, for the log
    begin
      int unsigned on_hot;
      int unsigned on_slow;
      int unsigned multicast;
      int unsigned multicast_prompt;
      int unsigned multicast_part;
      on_hot = 0;
      on_slow = 0;
      multicast = 0;
      multicast_prompt = 0;
      multicast_part = 0;
      foreach (sure[i]) begin
        pmask_t m;
        m = env.sb.out_set_of(sure[i]);
        if (sure[i].pkt.kind == KIND_MC) begin
          multicast++;
          if ((m & stress_slow) == '0) multicast_prompt++;
          if (sure[i].got_ports != '0) multicast_part++;
        end else if ((m & stress_slow) != '0) begin
          on_slow++;
        end else if ((m & stress_hot) != '0) begin
          on_hot++;
        end
      end
      $display("stress: head drops of unicast packets for slow outputs %0d, for hot outputs with prompt credit %0d, of multicast packets %0d (%0d with no slow output, %0d after some copies left)",
               on_slow, on_hot, multicast, multicast_prompt, multicast_part);
    end

    // The rest of the checks take these drops as given. The open ones stay in the fall
    // accounting of final_checks, which may count them as DEAD_LINK, and so does a multicast
    // drop with an output that fell, whose copy there may have been taken off and counted before
    // the drop.
    foreach (sure[i]) begin
      if (sure[i].pkt.kind == KIND_MC && (env.sb.out_set_of(sure[i]) & sure[i].excused) != '0)
        sure[i].may_lose = 1;
      else if (sure[i].got_ports != '0) sure[i].head_drop = 1;
      else sure[i].pkt.expect_drop = 1;
    end
    foreach (open[i]) open[i].may_lose = 1;
    $display("stress: %0d packets dropped at the head, %0d more left on no output after a fall",
             sure.size(), open.size());
  endtask

  // Longest wait, sop in to sop out, of the packets that left on each output
  function automatic void stress_waits();
    longint worst[NUM_PORTS];
    longint copies[NUM_PORTS];
    string line;
    foreach (worst[o]) begin
      worst[o] = 0;
      copies[o] = 0;
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      foreach (env.links[o].t_shown[k]) begin
        longint wait_cycles;
        if (!env.sb.expected.exists(k) || env.sb.expected[k].pkt.t_in < 0) continue;
        wait_cycles = env.links[o].t_shown[k] - env.sb.expected[k].pkt.t_in;
        copies[o]++;
        if (wait_cycles > worst[o]) worst[o] = wait_cycles;
      end
    end
    line = "";
    for (int o = 0; o < NUM_PORTS; o++)
      line = {line, $sformatf(" %0d:%0d/%0d%s%s", o, copies[o], worst[o], stress_hot[o] ? "h" : "",
                              stress_slow[o] ? "s" : "")};
    $display("stress: copies and longest wait per output (h hot, s slow credit):%s", line);
  endfunction

  // Cases

  // Hot outputs fed by several inputs with unicast and multicast on every active VL, the
  // head-of-queue lifetime on and some outputs' credit returned late. FLAP adds adaptive groups
  // on some VLs and one link that falls and comes back. RECONF adds adaptive groups and a
  // reconfiguration by tokens in the middle, at an MTU and VL count drawn from the reserve rule.
  task automatic test_stress(stress_e mode);
    int unsigned groups;
    int unsigned functions;
    int unsigned feeders;
    int unsigned hot_rate;
    int unsigned hot_count;
    int unsigned mc_percent;
    int unsigned max_length;
    vmask_t adaptive;
    bit done;
    string line;
    if (!$test$plusargs("MAX_CYCLES")) max_cycles = 200000;

    // Configuration
    if (mode == STRESS_RECONF) begin
      do stress_mtu = $urandom_range(MTU_MAX, MTU_MIN); while (max_vls(stress_mtu) == 0);
      stress_vls = $urandom_range(max_vls(stress_mtu), 1);
      max_length = stress_mtu + MIN_PKT_BYTES;
    end else begin
      stress_mtu = 1024;
      stress_vls = max_vls(stress_mtu);
      max_length = 600;
    end
    stress_hoq_limit = $urandom_range(8, 4);
    stress_flap = -1;
    hot_count = (NUM_PORTS > 8) ? $urandom_range(2, 1) : 1;
    stress_hot = stress_random_ports(hot_count, '0);
    stress_slow = stress_random_ports((NUM_PORTS > 8) ? 3 : 1, stress_hot);
    if ($urandom_range(1, 0)) stress_slow |= stress_hot & -stress_hot;
    mc_percent = $urandom_range(10, 5);
    if (mode == STRESS_FLAP) stress_flap = $urandom_range(NUM_PORTS - 1, 0);
    groups = (MC_GROUPS < 8) ? MC_GROUPS : 8;
    functions = (mode == STRESS_RECONF) ? 2 : 1;
    env.model.active_vls = stress_vls;
    env.make_functions(functions, 4 * NUM_PORTS, groups);
    foreach (env.model.fns[i]) begin
      stress_groups_to(env.model.fns[i], stress_hot);
      if (mode != STRESS_HOT) random_groups(env.model.fns[i]);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      // The link model truncates only the packet it is sending when its link falls, so the
      // falling port has no cable in which a finished packet's tail could be lost
      env.links[p].cable_cycles = (p == stress_flap) ? 0 : $urandom_range(20, 0);
      env.links[p].recv_rate = link_rate_fixed(100);
      env.links[p].return_delay = stress_slow[p] ? $urandom_range(600, 150) : $urandom_range(4, 0);
      env.links[p].return_every = stress_slow[p] ? $urandom_range(6, 2) : 0;
    end
    start_prepared(stress_mtu, stress_vls);
    env.fw.write(REG_HOQ_LIMIT, stress_hoq_limit);
    adaptive = '0;
    if (mode != STRESS_HOT) begin
      for (int v = 0; v < stress_vls; v++) adaptive[v] = $urandom_range(1, 0);
      if (adaptive == '0) adaptive[0] = 1'b1;
      set_adaptive(adaptive);
    end

    // Traffic: the feeders of each hot output offer it 1.3 times its line rate, the rest is
    // uniform
    traffic(30, MIN_PKT_BYTES, max_length, mc_percent);
    feeders = (NUM_PORTS > 4) ? 3 : 2;
    hot_rate = 130 / feeders;
    for (int h = 0; h < NUM_PORTS; h++) begin
      int unsigned fed;
      int unsigned first;
      if (!stress_hot[h]) continue;
      fed = 0;
      first = $urandom_range(NUM_PORTS - 1, 0);
      for (int i = 0; i < NUM_PORTS && fed < feeders; i++) begin
        int unsigned p;
        p = (first + i) % NUM_PORTS;
        if (p == h || env.sources[p].pattern == PATTERN_PERMUTATION) continue;
        env.sources[p].pattern = PATTERN_PERMUTATION;
        env.sources[p].target = h;
        env.sources[p].rate = link_rate_fixed(hot_rate);
        fed++;
      end
    end
    line = "";
    for (int p = 0; p < NUM_PORTS; p++)
      if (env.sources[p].pattern == PATTERN_PERMUTATION)
        line = {line, $sformatf(" %0d->%0d", p, env.sources[p].target)};
    $display("stress: mode %s, MTU %0d, %0d active VLs, adaptive %b, HOQ_LIMIT %0d, hot %b, slow credit %b, multicast %0d%%, feeders%s",
             mode.name(), stress_mtu, stress_vls, adaptive, stress_hoq_limit, stress_hot,
             stress_slow, mc_percent, line);
    stress_poll_t.delete();
    stress_poll_hoq.delete();

    // Load, and the event of the mode in its middle
    stress_run(5000);
    case (mode)
      STRESS_FLAP: begin
        int unsigned down_cycles;
        down_cycles = $urandom_range(3000, 300);
        $display("stress: port %0d link down at cycle %0d for %0d cycles", stress_flap, env.now,
                 down_cycles);
        stress_flap_link(stress_flap, down_cycles);
      end
      STRESS_RECONF: begin
        reconfigure(200000, done);
      end
      default: ;
    endcase
    stress_run(5000);
    stress_drain(100000);
    stress_waits();
    stress_account();
    final_checks('0);
    if (mode == STRESS_RECONF) begin
      logic [31:0] value;
      env.fw.read(REG_CNT_RECONF_DONE, value);
      gd_log::check(value == 1, $sformatf("CNT_RECONF_DONE %0d, expected 1", value));
      multicast_summary("stress");
    end
    $display("stress: %0d copies delivered, order checked on %0d flows, ended at cycle %0d",
             env.sb.copies_seen, env.sb.last_seq.num(), env.now);
  endtask

  task automatic stress_cases(string name, output bit found);
    found = 1;
    case (name)
      "stress_hot": test_stress(STRESS_HOT);
      "stress_flap": test_stress(STRESS_FLAP);
      "stress_reconf": test_stress(STRESS_RECONF);
      default: found = 0;
    endcase
  endtask
