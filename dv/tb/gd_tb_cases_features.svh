// Directed cases of adaptive groups, VL arbitration, drop causes and the reconfiguration matrix,
// included in tb_top

  localparam logic [15:0] REG_VL_HIGH = 16'h0128;
  localparam logic [15:0] REG_HIGH_LIMIT = 16'h012C;
  localparam logic [15:0] REG_VL_WEIGHT = 16'h0140;

  // Helpers

  // Reset, configuration and bring-up with the functions already in the model
  task automatic start_prepared(int unsigned mtu, int unsigned vls);
    reset_dut();
    env.fw.wait_init();
    configure(mtu, vls);
    env.fw.bring_up(ALL_PORTS);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);
  endtask

  task automatic set_adaptive(vmask_t vls);
    env.fw.write(REG_ADAPTIVE_VLS, 32'(vls));
    env.model.adaptive_vls = vls;
  endtask

  task automatic set_faulty(pmask_t ports);
    env.fw.write(REG_FAULTY, 32'(ports));
    env.model.faulty = ports;
    env.model.current_fn = env.fw.cur_epoch;
  endtask

  // Group of up to four ports for every destination, led by its primary port
  function automatic void random_groups(gd_route_fn f);
    for (int d = 0; d < f.num_dst; d++) begin
      int unsigned ports[$];
      int unsigned size;
      pmask_t used;
      size = $urandom_range((NUM_PORTS < 4) ? NUM_PORTS : 4, 1);
      ports.push_back(f.uc_port[d]);
      used = '0;
      used[f.uc_port[d]] = 1'b1;
      while (ports.size() < size) begin
        int unsigned q;
        q = $urandom_range(NUM_PORTS - 1, 0);
        if (used[q]) continue;
        used[q] = 1'b1;
        ports.push_back(q);
      end
      f.set_group(d, ports);
    end
  endfunction

  // Take a port's link down, or bring it back, and wait until the switch sees it
  task automatic bounce_wait(int unsigned k, bit up);
    logic [31:0] value;
    int unsigned n;
    env.links[k].enable = up;
    n = 0;
    do begin
      step(8);
      env.fw.read(REG_LINK_UP, value);
      n++;
    end while ((value[k] != up || env.links[k].link_up != up) && n < 500);
    gd_log::check(value[k] == up, $sformatf("port %0d link did not go %s", k, up ? "up" : "down"));
    if (up) step(2 * NUM_VLS + 20);
  endtask

  // Every cause counter of every port against the model's prediction. DEAD_LINK is left to the
  // fall accounting of final_checks.
  task automatic check_model_causes();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CAUSES; c++) begin
        logic [31:0] count;
        int unsigned want;
        cause_e which;
        which = cause_e'(c);
        if (c == DEAD_LINK_CAUSE) continue;
        want = (which == CAUSE_NO_ROUTE) ? env.sb.no_route[p] : env.sb.want_cause[p][c];
        env.fw.read_cause(p, which, count);
        gd_log::check(count == want, $sformatf("port %0d %s count %0d, model %0d", p, which.name(),
                                               count, want));
        if (want != 0 || count != 0)
          $display("causes: port %0d %s counted %0d, model %0d", p, which.name(), count, want);
      end
    end
  endtask

  // Destination of a unicast packet, or group of a multicast one, that function 0 has written
  function automatic int unsigned written_dst(kind_e kind, int unsigned x);
    return (kind == KIND_MC) ? x % env.model.fns[0].num_groups : x % env.model.fns[0].num_dst;
  endfunction

  // Adaptive groups

  // Destination 0 has the busy port as its primary and a group of up to four ports. Inputs 2 and
  // 3 load the busy port on a deterministic VL, so adaptive VL0 traffic from the source port must
  // leave by the other members. The same destination on deterministic VL1 keeps the primary.
  task automatic test_adaptive_spread();
    int unsigned src;
    int unsigned busy;
    int unsigned members[$];
    int unsigned warm;
    int unsigned window;
    longint total;
    longint busy_count;
    real line_packets;
    real rate;
    string spread;
    gd_route_fn f;
    src = 0;
    busy = 1;
    for (int p = 1; p < NUM_PORTS && members.size() < 4; p++) members.push_back(p);
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];
    f.uc_valid[0] = 1'b1;
    f.uc_port[0] = busy;
    f.set_group(0, members);
    f.uc_valid[1] = 1'b1;
    f.uc_port[1] = busy;
    links_at_line_rate(0);
    env.links[src].send_rate = link_rate_fixed(150);
    env.links[busy].ready_low_percent = 50;
    start_prepared(1024, NUM_VLS);
    set_adaptive(vmask_t'(1));

    warm = 1000;
    window = 4000;
    for (int n = 0; n < warm + window; n++) begin
      if (n == warm) begin
        env.sb.window_start = env.now;
        env.sb.window_end = env.now + longint'(window);
      end
      while (env.links[src].queue[0].size() < 8) env.links[src].push(directed(src, 256, 0, 0));
      if (n % 16 == 0 && env.links[src].queue[1].size() == 0)
        env.links[src].push(directed(src, 256, 0, 1));
      for (int j = 2; j < 4; j++)
        while (env.links[j].queue[1].size() < 4) env.links[j].push(directed(j, 256, 1, 1));
      step(1);
    end
    drain(100000);
    final_checks('0);
    check_no_drops();

    total = 0;
    foreach (members[i]) total += env.sb.window_adaptive[members[i]];
    busy_count = env.sb.window_adaptive[busy];
    line_packets = real'(link_rate_fixed(100)) / 1152.0 / 256.0 * real'(window);
    rate = real'(total) / line_packets;
    spread = "";
    foreach (members[i])
      spread = {spread, $sformatf(" port %0d %0.3f", members[i],
                                  (total > 0) ? real'(env.sb.window_adaptive[members[i]]) / real'(total) : 0.0)};
    $display("adaptive_spread: %0d packets in %0d cycles, %0.2f of one link's line rate; shares:%s",
             total, window, rate, spread);
    gd_log::check(total > 0, "no adaptive packet in the window");
    gd_log::check(real'(busy_count) <= 0.05 * real'(total), $sformatf(
                  "busy port %0d took %0d of %0d adaptive packets", busy, busy_count, total));

    // The source offers 1.5 times a link's rate, so the member in use always holds a ready packet
    // of the source and another member with no waiting input must be taken next
    gd_log::check(rate >= 1.05, $sformatf(
                  "adaptive load reached %0.2f of one link's rate, so it did not spread", rate));
    begin
      int unsigned carrying;
      carrying = 0;
      foreach (members[i])
        if (members[i] != busy && real'(env.sb.window_adaptive[members[i]]) >= 0.15 * real'(total))
          carrying++;
      gd_log::check(carrying >= 2, $sformatf("%0d group members carry 15%% or more of the load",
                                             carrying));
    end
  endtask

  // Adaptive packet from the source on VL0, checked against the port we expect. The scoreboard
  // checks the same member from the figures, so both must agree.
  task automatic adaptive_one(int unsigned src, int unsigned dst, int unsigned want, string what);
    gd_packet k;
    longint prior;
    k = directed(src, 200, dst, 0);
    prior = env.sb.adaptive_fixed;
    env.links[src].push(k);
    for (int n = 0; n < 2000 && got_ports(k) == '0; n++) step(1);
    gd_log::check(got_ports(k) == pmask_t'(1 << want), $sformatf(
                  "%s: adaptive packet to destination %0d left on %b, expected port %0d", what, dst,
                  got_ports(k), want));
    gd_log::check(env.sb.adaptive_fixed == prior + 1, $sformatf(
                  "%s: the scoreboard did not take the occupancy as known", what));
    $display("adaptive_tie: %s, destination %0d to port %0d", what, dst, want);
    step(100);
  endtask

  // Output o stops returning credit, and input j sends it more packets than its credit covers,
  // so that one head of j for o waits at the head of its queue (a ready head: credit is not
  // part of the figure)
  task automatic hold_head(int unsigned j, int unsigned o, int unsigned dst);
    int unsigned count;
    int unsigned out;
    longint prior;
    env.links[o].return_delay = 1 << 30;
    count = BUF_UNITS / units_of(256) + 4;
    prior = env.links[o].recv_packets;
    for (int i = 0; i < count; i++) env.links[j].push(directed(j, 256, dst, 1));
    step(4 * BUF_UNITS + 500);
    out = env.links[o].recv_packets - prior;
    gd_log::check(out < count && count - out > env.links[j].queued(), $sformatf(
                  "port %0d: no packet of input %0d waits in the switch (%0d of %0d out, %0d in the NIC)",
                  o, j, out, count, env.links[j].queued()));
  endtask

  task automatic release_credit(int unsigned o);
    env.links[o].return_delay = 0;
    foreach (env.links[o].returns[i]) env.links[o].returns[i].t = env.now;
  endtask

  // Ties among group members. Every group has its slot 0 away from both its primary port and
  // its lowest port, so a choice by either shows. First the switch is quiet and every member
  // scores 0. Then input 1 holds a ready head for member a, then input a one for member b too.
  task automatic test_adaptive_tie();
    int unsigned src;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned fill_a;
    int unsigned fill_b;
    gd_route_fn f;
    src = 0;
    a = NUM_PORTS - 1;
    b = NUM_PORTS - 2;
    c = 1;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];
    for (int d = 0; d < 6; d++) f.uc_valid[d] = 1'b1;
    f.uc_port[0] = c;
    f.set_group(0, '{a, b, c});
    f.uc_port[1] = a;
    f.set_group(1, '{b, c, a});
    f.uc_port[2] = c;
    f.set_group(2, '{a, b});
    f.uc_port[3] = a;
    f.set_group(3, '{b, a, c});
    fill_a = 4;
    fill_b = 5;
    f.uc_port[fill_a] = a;
    f.set_group(fill_a, '{a});
    f.uc_port[fill_b] = b;
    f.set_group(fill_b, '{b});
    start_prepared(1024, NUM_VLS);
    set_adaptive(vmask_t'(1));
    step(200);

    // Quiet switch
    adaptive_one(src, 0, a, "idle, slots a b c");
    adaptive_one(src, 1, b, "idle, slots b c a");
    adaptive_one(src, 2, a, "idle, slots a b");
    adaptive_one(c, 3, b, "idle, slots b a c, from input c");

    // One ready head for a
    hold_head(c, a, fill_a);
    env.sb.given_figure[a] = 1;
    env.sb.figures_given = 1;
    adaptive_one(src, 0, b, "a at 1, slots a b c");
    adaptive_one(src, 2, b, "a at 1, slots a b");
    adaptive_one(src, 3, b, "a at 1, slots b a c");

    // A ready head for a and one for b: a and b tie at 1
    env.sb.figures_given = 0;
    hold_head(a, b, fill_b);
    env.sb.given_figure[b] = 1;
    env.sb.figures_given = 1;
    adaptive_one(src, 0, c, "a and b at 1, slots a b c");
    adaptive_one(src, 1, c, "a and b at 1, slots b c a");

    // Tie at 1 between a and b: slot 0, which may have to wait for credit on a. Its choice is
    // made within 100 cycles, so the credit comes back only after that.
    begin
      gd_packet k;
      k = directed(src, 200, 2, 0);
      env.links[src].push(k);
      step(100);
      env.sb.figures_given = 0;
      release_credit(a);
      release_credit(b);
      for (int n = 0; n < 20000 && got_ports(k) == '0; n++) step(1);
      gd_log::check(got_ports(k) == pmask_t'(1 << a), $sformatf(
                    "a and b at 1, slots a b: adaptive packet left on %b, expected port %0d",
                    got_ports(k), a));
      $display("adaptive_tie: a and b at 1, slots a b, destination 2 to port %0d", a);
    end
    drain(50000);
    final_checks('0);
    check_no_drops();
    $display("adaptive_tie: %0d adaptive packets checked for their member, %0d left open",
             env.sb.adaptive_fixed, env.sb.adaptive_open);
    gd_log::check(env.sb.adaptive_open == 0, $sformatf("%0d adaptive packets left unchecked",
                                                       env.sb.adaptive_open));
  endtask

  // Adaptive VLs across two reconfigurations: every destination has a group under each function,
  // and each packet must leave on one port of its own function's group
  task automatic test_adaptive_reconf();
    bit done;
    vmask_t adaptive;
    int unsigned moved;
    int unsigned count;
    env.model.active_vls = NUM_VLS;
    env.make_functions(3, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    foreach (env.model.fns[i]) random_groups(env.model.fns[i]);
    start_prepared(1024, NUM_VLS);
    adaptive = '0;
    for (int v = 0; v < NUM_VLS; v += 2) adaptive[v] = 1'b1;
    set_adaptive(adaptive);
    traffic(40, MIN_PKT_BYTES, 600, 10);
    step(800);
    for (int i = 0; i < 2; i++) begin
      reconfigure(50000, done);
      if (!done) break;
      step(400);
    end
    drain(100000);
    final_checks('0);
    check_no_drops();

    moved = 0;
    count = 0;
    foreach (env.sb.expected[key]) begin
      gd_expect e;
      e = env.sb.expected[key];
      if (!e.adaptive || e.got_fn < 0) continue;
      count++;
      if (!e.got_ports[env.model.fns[e.got_fn].uc_port[e.pkt.dst_id]]) moved++;
    end
    $display("adaptive_reconf: %0d adaptive packets, %0d left by a port other than the primary",
             count, moved);
    gd_log::check(moved > 0, "no adaptive packet left by a group port other than the primary");
  endtask

  // VL arbitration

  // Share of each VL at one output when every VL always has a packet waiting, from the rule of
  // the specification: high VLs are served while the high units sent since the last low packet
  // are at most the limit, and within a class a VL keeps its turn until it has sent its weight
  function automatic void arb_shares(int unsigned vls, vmask_t high, int unsigned weight[NUM_VLS],
                                     int unsigned limit, int unsigned units,
                                     output real share[NUM_VLS]);
    int unsigned count[NUM_VLS];
    int unsigned turn[2];
    int unsigned sent[2];
    int unsigned high_units;
    bit have[2];
    int unsigned rounds;
    rounds = 60000;
    foreach (count[v]) count[v] = 0;
    have = '{0, 0};
    for (int v = 0; v < vls; v++) have[high[v]] = 1;
    turn = '{0, 0};
    sent = '{0, 0};
    high_units = 0;
    for (int n = 0; n < rounds; n++) begin
      int unsigned c;
      int unsigned v;
      c = (have[1] && (!have[0] || high_units <= limit)) ? 1 : 0;
      v = turn[c];
      while (high[v] != c[0] || v >= vls) v = (v + 1) % NUM_VLS;
      count[v]++;
      sent[c] += units;
      high_units = c ? high_units + units : 0;
      if (sent[c] >= weight[v]) begin
        sent[c] = 0;
        v = (v + 1) % NUM_VLS;
        while (high[v] != c[0] || v >= vls) v = (v + 1) % NUM_VLS;
      end
      turn[c] = v;
    end
    foreach (share[v]) share[v] = real'(count[v]) / real'(rounds);
  endfunction

  // Up to four inputs keep every VL of the last output saturated with 256-byte packets (4 units
  // at every flit size). The shares are measured over a window and compared with arb_shares.
  task automatic test_vl_arb();
    int unsigned o;
    int unsigned vls;
    int unsigned dst;
    int unsigned window;
    int unsigned feeders;
    real tolerance;
    vmask_t highs[3];
    int unsigned limits[3];
    int unsigned weights[3][NUM_VLS];
    gd_route_fn f;
    o = NUM_PORTS - 1;
    dst = 0;
    vls = NUM_VLS;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];
    f.uc_valid[dst] = 1'b1;
    f.uc_port[dst] = o;
    for (int s = 0; s < NUM_SLS; s++) f.sl2vl[o][s] = s % NUM_VLS;
    links_at_line_rate(0);
    start_prepared(1024, NUM_VLS);

    // Weights 4, 8, 12, 16 in one class; then two high VLs over two low ones with a limit of
    // two packets; then a limit of zero, which alternates high and low
    foreach (weights[i, v]) weights[i][v] = 4 * (v + 1);
    highs[0] = '0;
    limits[0] = 0;
    highs[1] = (vls >= 4) ? vmask_t'(3) : vmask_t'(1);
    limits[1] = 8;
    for (int v = 0; v < NUM_VLS; v++) weights[1][v] = (v % 2 == 0) ? 4 : 8;
    highs[2] = vmask_t'(1);
    limits[2] = 0;

    // Window edges cut at most one turn of each VL (eight packets here) out of 800 or more, and
    // the output's choice may pass over a VL whose queues are empty for a moment while its
    // inputs wait for credit, so each share must lie within 0.03 of the rule's
    tolerance = 0.03;
    window = 6000 * 64 / FLIT_BYTES;
    feeders = (NUM_PORTS - 1 < 4) ? NUM_PORTS - 1 : 4;
    for (int phase = 0; phase < 3; phase++) begin
      real want[NUM_VLS];
      longint count[NUM_VLS];
      longint total;
      string line;
      env.fw.write(REG_VL_HIGH, 32'(highs[phase]));
      env.fw.write(REG_HIGH_LIMIT, limits[phase]);
      for (int v = 0; v < NUM_VLS; v++)
        env.fw.write(REG_VL_WEIGHT + 16'(4 * v), weights[phase][v]);
      arb_shares(vls, highs[phase], weights[phase], limits[phase], 4, want);
      env.sb.clear_figures();
      for (int n = 0; n < 1000 + window; n++) begin
        if (n == 1000) begin
          env.sb.window_start = env.now;
          env.sb.window_end = env.now + longint'(window);
        end
        for (int j = 0; j < feeders; j++) begin
          for (int v = 0; v < vls; v++)
            while (env.links[j].queue[v].size() < 2) env.links[j].push(directed(j, 256, dst, v));
        end
        step(1);
      end
      drain(100000);
      total = 0;
      for (int v = 0; v < vls; v++) begin
        count[v] = env.sb.window_vl_packets[o][v];
        total += count[v];
      end
      line = "";
      for (int v = 0; v < vls; v++) begin
        real got;
        got = (total > 0) ? real'(count[v]) / real'(total) : 0.0;
        line = {line, $sformatf(" vl%0d%s w%0d %0.3f (rule %0.3f)", v, highs[phase][v] ? " high" : "",
                                weights[phase][v], got, want[v])};
        gd_log::check(got >= want[v] - tolerance && got <= want[v] + tolerance, $sformatf(
                      "phase %0d: vl%0d share %0.3f, rule gives %0.3f", phase, v, got, want[v]));
        gd_log::check(count[v] > 0, $sformatf("phase %0d: vl%0d starved", phase, v));
      end
      $display("vl_arb: phase %0d, limit %0d, %0d packets:%s", phase, limits[phase], total, line);
      gd_log::check(total > 500, $sformatf("phase %0d: only %0d packets in the window", phase, total));
    end
    final_checks('0);
    check_no_drops();
  endtask

  // Every input but 0 keeps two one-cell packets waiting on each VL for output 0, whose link takes
  // a flit in every cycle, so every VL asks for the output in every cycle and commits can follow
  // each other without a gap. With one-cell packets a turn is the weight rounded up to whole
  // cells, and each VL's share must lie within 0.03 of that over the sum.
  task automatic test_vl_arb_cells();
    int unsigned o;
    int unsigned dst;
    int unsigned window;
    int unsigned full_weights[8] = '{43, 32, 23, 22, 39, 15, 22, 45};
    int unsigned cells[NUM_VLS];
    int unsigned rule_total;
    longint count[NUM_VLS];
    longint total;
    string line;
    gd_route_fn f;
    o = 0;
    dst = 0;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];
    f.uc_valid[dst] = 1'b1;
    f.uc_port[dst] = o;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int s = 0; s < NUM_SLS; s++) f.sl2vl[p][s] = s % NUM_VLS;
    links_at_line_rate(0);
    env.links[o].return_delay = 4;
    start_prepared(256, NUM_VLS);
    env.fw.write(REG_VL_HIGH, 0);
    env.fw.write(REG_HIGH_LIMIT, 0);
    rule_total = 0;
    for (int v = 0; v < NUM_VLS; v++) begin
      int unsigned w;
      w = (NUM_VLS == 8) ? full_weights[v] : (v % 2 == 0) ? 31 : 12;
      env.fw.write(REG_VL_WEIGHT + 16'(4 * v), w);
      cells[v] = (w + CELL_UNITS - 1) / CELL_UNITS;
      rule_total += cells[v];
    end

    window = 2000;
    env.sb.clear_figures();
    for (int n = 0; n < 1000 + window; n++) begin
      if (n == 1000) begin
        env.sb.window_start = env.now;
        env.sb.window_end = env.now + longint'(window);
      end
      for (int j = 1; j < NUM_PORTS; j++) begin
        for (int v = 0; v < NUM_VLS; v++)
          while (env.links[j].queue[v].size() < 2)
            env.links[j].push(directed(j, $urandom_range(MIN_PKT_BYTES, FLIT_BYTES), dst, v));
      end
      step(1);
    end
    drain(100000);

    total = 0;
    for (int v = 0; v < NUM_VLS; v++) begin
      count[v] = env.sb.window_vl_packets[o][v];
      total += count[v];
    end
    line = "";
    for (int v = 0; v < NUM_VLS; v++) begin
      real got;
      real want;
      got = (total > 0) ? real'(count[v]) / real'(total) : 0.0;
      want = real'(cells[v]) / real'(rule_total);
      line = {line, $sformatf(" vl%0d %0.3f (rule %0.3f)", v, got, want)};
      gd_log::check(got >= want - 0.03 && got <= want + 0.03, $sformatf(
                    "vl%0d share %0.3f, rule gives %0.3f", v, got, want));
    end
    $display("vl_arb_cells: %0d packets in %0d cycles, output busy %0.3f:%s", total, window,
             real'(total) / real'(window), line);
    gd_log::check(total > window / 4, $sformatf("only %0d packets in the window", total));
    final_checks('0);
    check_no_drops();
  endtask

  // Drop causes

  // Packet errors, missing routes, a faulty output, a dead output, a wrong epoch field and a
  // reconfiguration token of a wrong epoch, each counted as the model predicts
  task automatic test_drop_causes();
    int unsigned faulty_port;
    int unsigned dead_port;
    int unsigned token_port;
    int unsigned groups;
    gd_route_fn f;
    faulty_port = 1;
    dead_port = 2 % NUM_PORTS;
    token_port = NUM_PORTS - 1;
    groups = (MC_GROUPS < 8) ? MC_GROUPS : 8;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, groups);
    f = env.model.fns[0];
    f.uc_valid[5] = 1'b0;
    f.mc_mask[1] = '0;
    start_prepared(256, NUM_VLS);
    env.sb.predict_drops = 1;

    // MTU, NO_ROUTE and EPOCH_MISMATCH
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 16; i++) begin
        gd_packet k;
        kind_e kind;
        int unsigned length;
        case (i % 4)
          0: length = 277 + $urandom_range(400, 0);
          1: length = (i % 8 == 1) ? 16 : 300;
          default: length = $urandom_range(276, MIN_PKT_BYTES);
        endcase
        kind = (i % 7 == 3) ? KIND_MC : KIND_UC;
        k = directed(p, length, (i % 5 == 2) ? 5 : written_dst(kind, $urandom), i % NUM_SLS, kind);
        if (i % 6 == 4) k.epoch = epoch_t'(k.fn + 3);
        k.build();
        env.links[p].push(k);
      end
    end
    drain(50000);

    // FAULTY: old packets whose outputs are all faulty are dropped, multicast loses that copy
    set_faulty(pmask_t'(1) << faulty_port);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < 10; i++) begin
        kind_e kind;
        kind = (i % 4 == 1) ? KIND_MC : KIND_UC;
        env.links[p].push(directed(p, 64 + 20 * i, written_dst(kind, p + 3 * i), i % NUM_SLS, kind));
      end
    drain(50000);
    set_faulty('0);

    // DEAD_OUT: an output whose link is down
    bounce_wait(dead_port, 0);
    env.sb.output_down(dead_port);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == dead_port) continue;
      for (int i = 0; i < 10; i++) begin
        kind_e kind;
        kind = (i % 4 == 2) ? KIND_MC : KIND_UC;
        env.links[p].push(directed(p, 64 + 20 * i, written_dst(kind, 2 * p + 5 * i), i % NUM_SLS,
                                   kind));
      end
    end
    drain(50000);
    bounce_wait(dead_port, 1);
    env.sb.output_up(dead_port);

    // TOKEN_EPOCH: a reconfiguration token two epochs ahead while IDLE
    env.links[token_port].push(gd_packet::token(KIND_TOKEN, '0, epoch_t'(env.fw.cur_epoch + 2)));
    env.sb.want_cause[token_port][CAUSE_TOKEN_EPOCH]++;
    step(200);
    check_active(0, "after a token of a wrong epoch");

    // The specification returns a token credit only for a processed token, and is silent on a
    // discarded one, so the link is bounced to give the sender its token credit back
    $display("drop_causes: token credit of port %0d vl0 after the discarded token: %0d", token_port,
             env.links[token_port].token_credit[0]);
    bounce_wait(token_port, 0);
    bounce_wait(token_port, 1);

    // Traffic after all of it, on every port
    traffic(30, MIN_PKT_BYTES, 276, 10);
    step(1500);
    drain(50000);
    final_checks('0);
    check_model_causes();
  endtask

  // Head-of-queue lifetime: one output never gets credit, so every packet for it is dropped at
  // the head after HOQ_LIMIT, while traffic to the other outputs flows
  task automatic test_drop_hoq();
    int unsigned h;
    int unsigned reserve;
    h = 1;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    reset_dut();
    env.fw.wait_init();
    configure(1024, NUM_VLS);
    reserve = env.links[0].adv_reserve;
    env.links[h].adv_reserve = 0;
    env.links[h].adv_pool = 0;
    env.fw.bring_up(ALL_PORTS);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);

    env.fw.write(REG_HOQ_LIMIT, 1);
    env.sb.predict_drops = 1;
    env.sb.starved = pmask_t'(1) << h;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < 12; i++)
        env.links[p].push(directed(p, 80 + 40 * i, (p + 5 * i) % (4 * NUM_PORTS), i % NUM_SLS));
    for (int n = 0; n < 4000 && env.sb.pending() > 0; n += 100) step(100);
    step(800);
    drain(50000);
    env.fw.write(REG_HOQ_LIMIT, 0);
    env.sb.starved = '0;

    // Credit for h again after a fresh link-up, and traffic to it
    bounce_wait(h, 0);
    env.links[h].adv_reserve = reserve;
    env.links[h].adv_pool = BUF_UNITS;
    bounce_wait(h, 1);
    traffic(30, MIN_PKT_BYTES, 600, 0);
    step(1500);
    drain(50000);
    final_checks('0);
    check_model_causes();
    begin
      int unsigned dropped;
      dropped = 0;
      for (int p = 0; p < NUM_PORTS; p++) dropped += env.sb.want_cause[p][CAUSE_HOQ];
      $display("drop_hoq: %0d packets for port %0d dropped at the head", dropped, h);
      gd_log::check(dropped > 0, "the model predicts no HOQ drop, so the test is void");
    end
  endtask

  // Head discards and arrival drops of the same cause on one port together: packets pile up for
  // an output without credit, the output is made faulty, and more keep arriving for it. Every
  // packet for it ends as FAULTY, whether dropped at arrival or at the head.
  task automatic test_drop_merge();
    int unsigned f;
    int unsigned reserve;
    int dst;
    f = 1;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    dst = dst_to(0, f);
    reset_dut();
    env.fw.wait_init();
    configure(1024, NUM_VLS);
    reserve = env.links[0].adv_reserve;
    env.links[f].adv_reserve = 0;
    env.links[f].adv_pool = 0;
    env.fw.bring_up(ALL_PORTS);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);
    gd_log::check(dst >= 0, "no destination on the starved output");
    if (dst < 0) return;

    // Old packets for f end as FAULTY, those queued before the write at the head and the later
    // ones at arrival, so the model takes f as faulty from the start
    env.sb.predict_drops = 1;
    env.model.faulty = pmask_t'(1) << f;
    env.model.current_fn = env.fw.cur_epoch;
    for (int p = 0; p < 4; p++) env.links[p].send_rate = 0;
    for (int n = 0; n < 1500; n++) begin
      for (int p = 0; p < 4; p++)
        while (env.links[p].queued() < 4)
          env.links[p].push(directed(p, MIN_PKT_BYTES + 8 * (n % 4), dst, n % env.model.sls_used));
      if (n == 600) env.fw.write(REG_FAULTY, 32'(env.model.faulty));
      step(1);
    end
    drain(50000);
    set_faulty('0);

    bounce_wait(f, 0);
    env.links[f].adv_reserve = reserve;
    env.links[f].adv_pool = BUF_UNITS;
    bounce_wait(f, 1);
    traffic(30, MIN_PKT_BYTES, 600, 10);
    step(1000);
    drain(50000);
    final_checks('0);
    check_model_causes();
  endtask

  // One input streams one-flit packets to output f, and f is made faulty in the middle of the
  // stream. In the first phase f takes the packets as they come. In the second f stalls until a
  // backlog has built up at the input, and the write comes two cycles after f is released, while
  // the backlog leaves one grant a cycle. Unicast grants onto f must stop by the cycle after the
  // write's response, and every packet for f that was not granted by then is counted as FAULTY
  // on its input. The third phase streams multicast packets to f and g, whose grants onto f must
  // stop one cycle later, and which keep g and are never counted.
  task automatic test_faulty_stream();
    int unsigned s;
    int unsigned f;
    int unsigned g;
    int unsigned group;
    int dst;
    int unsigned sent;
    int unsigned out_on_f;
    longint response;
    longint last_grant;
    int unsigned slack;
    bit watch;
    bit stop;
    int unsigned want[NUM_PORTS];
`ifdef GD_NETLIST
    // The netlist keeps no grant net to sample, so the case fails there instead of checking less
    gd_log::check(0, "faulty_stream samples the grant of the RTL, which the netlist lacks");
`else
    s = 0;
    f = 1;
    g = 2 % NUM_PORTS;
    group = 0;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    env.model.fns[0].mc_mask[group] = (pmask_t'(1) << f) | (pmask_t'(1) << g);
    start_prepared(1024, NUM_VLS);
    dst = dst_to(0, f);
    gd_log::check(dst >= 0, "no destination on output f");
    if (dst < 0) return;

    // Grants and sop flits on f, and the write response, sampled at the falling edge
    sent = 0;
    out_on_f = 0;
    response = -1;
    last_grant = -1;
    watch = 0;
    stop = 0;
    fork
      while (!stop) begin
        @(negedge clk);
        if (watch && response < 0 && u_harness.bvalid) response = cycle;
        for (int i = 0; i < NUM_PORTS; i++) begin
          grant_t grant;
          grant = u_harness.u_dut.grant[i];
          if (u_harness.u_dut.read_take[i] && !grant.discard && grant.mask[f]) begin
            last_grant = cycle;
            gd_log::check(response < 0 || cycle <= response + slack, $sformatf(
                          "input %0d granted onto faulty output %0d in cycle %0d, response in %0d",
                          i, f, cycle, response));
          end
        end
        if (u_harness.u_dut.tx_flit_o[f].valid && u_harness.u_dut.tx_flit_o[f].sop &&
            u_harness.tx_ready[f])
          out_on_f++;
      end
    join_none

    foreach (want[p]) want[p] = 0;
    for (int phase = 0; phase < 3; phase++) begin
      int unsigned phase_sent;
      int unsigned phase_out;
      int unsigned backlog;
      int unsigned release_at;
      int unsigned write_at;
      phase_sent = sent;
      phase_out = out_on_f;
      response = -1;
      slack = (phase == 2) ? 2 : 1;
      release_at = 400;
      write_at = (phase == 1) ? release_at + 2 : 400;
      if (phase == 1) env.links[f].ready_low_percent = 100;
      for (int n = 0; n < 1200; n++) begin
        while (env.links[s].queued() < 4) begin
          env.links[s].push((phase == 2) ? directed(s, MIN_PKT_BYTES, group, 0, KIND_MC) :
                                           directed(s, MIN_PKT_BYTES, dst, 0));
          sent++;
        end
        if (phase == 1 && n == release_at) begin
          backlog = (sent - phase_sent) - (out_on_f - phase_out);
          env.links[f].ready_low_percent = 0;
        end
        if (n == write_at) begin
          watch = 1;
          env.fw.write(REG_FAULTY, 32'(pmask_t'(1) << f));
          env.model.faulty = pmask_t'(1) << f;
          env.model.current_fn = env.fw.cur_epoch;
          env.sb.output_down(f);
        end
        step(1);
      end
      drain(50000);
      watch = 0;
      $display("faulty_stream: phase %0d, %0d packets sent to port %0d, %0d left on it",
               phase, sent - phase_sent, f, out_on_f - phase_out);
      $display("faulty_stream: last grant onto port %0d in cycle %0d, write response in %0d", f,
               last_grant, response);
      if (phase == 1)
        $display("faulty_stream: %0d packets for port %0d sent and not out at its release", backlog,
                 f);
      gd_log::check(response >= 0, "no write response seen");
      gd_log::check(out_on_f - phase_out < sent - phase_sent,
                    "every packet crossed, so the write came too late to test");
      if (phase < 2) want[s] += (sent - phase_sent) - (out_on_f - phase_out);
      set_faulty('0);
      env.sb.output_up(f);
    end
    stop = 1;
    step(2);
    check_causes(CAUSE_FAULTY, want);
    final_checks('0);
`endif
  endtask

  // A sender that breaks the credit rule on VL0 toward an output that never gets credit, so
  // nothing it sends is returned. The switch checks each packet's charge at its first flit
  // against the reserves and the pool it advertised, drops the ones that do not fit as OVERRUN
  // and returns their charge. VL_CAP is the sender's own limit and is not advertised, so the
  // model leaves it out and runs the pool rule over the packets in the order they leave the NIC's
  // VL0 queue.
  task automatic test_drop_overrun();
    int unsigned s;
    int unsigned o;
    int dst;
    int unsigned vl_cap;
    int unsigned pool;
    int unsigned reserve;
    int unsigned outstanding;
    int unsigned others;
    int unsigned dropped;
    gd_packet burst[$];
    s = 0;
    o = 1;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    dst = dst_to(0, o);
    reset_dut();
    env.fw.wait_init();
    configure(1024, NUM_VLS);
    reserve = env.links[0].adv_reserve;
    env.links[o].adv_reserve = 0;
    env.links[o].adv_pool = 0;
    env.fw.bring_up(ALL_PORTS);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);
    gd_log::check(dst >= 0, "no destination on the starved output");
    if (dst < 0) return;

    vl_cap = env.links[s].vl_cap;
    pool = env.links[s].pool;
    env.links[s].pool = 1 << 20;
    env.links[s].vl_cap = 1 << 20;
    env.links[s].send_rate = 0;
    others = 0;
    for (int v = 1; v < NUM_VLS; v++) others += env.links[s].res[v];
    outstanding = 0;
    dropped = 0;
    for (int i = 0; dropped < 24 && i < 1000; i++) begin
      gd_packet k;
      int unsigned c;
      int unsigned committed;
      k = directed(s, (i % 3 == 0) ? 1044 : 60 + 37 * (i % 7), dst, 0);
      c = k.charge();
      committed = (outstanding + c > env.links[s].res[0]) ? outstanding + c : env.links[s].res[0];
      if (others + committed <= pool) begin
        outstanding += c;
      end else begin
        k.expect_drop = 1;
        env.sb.want_cause[s][CAUSE_OVERRUN]++;
        dropped++;
      end
      burst.push_back(k);
      env.links[s].push(k);
    end
    for (int n = 0; n < 20000 && env.links[s].queued() > 0; n++) step(1);
    step(200);
    $display("drop_overrun: %0d packets past the credit on vl0, %0d units accepted, %0d dropped by the model",
             burst.size(), outstanding, dropped);
    gd_log::check(dropped > 0, "the model drops nothing, so the sender did not break the rule");
    gd_log::check(env.links[s].out[0] == int'(outstanding), $sformatf(
                  "the NIC holds %0d units on vl0 after the returns, the accepted packets %0d",
                  env.links[s].out[0], outstanding));

    // The accepted packets can never leave, so output o is made faulty and each of them is
    // dropped at the head as FAULTY. A link fall instead would drop only those that reach the
    // head while it is down. Then o gets credit from a fresh link-up.
    env.links[s].pool = pool;
    env.links[s].vl_cap = vl_cap;
    foreach (burst[i]) begin
      if (burst[i].expect_drop) continue;
      burst[i].expect_drop = 1;
      env.sb.want_cause[s][CAUSE_FAULTY]++;
    end
    set_faulty(pmask_t'(1) << o);
    drain(20000);
    set_faulty('0);
    bounce_wait(o, 0);
    env.links[o].adv_reserve = reserve;
    env.links[o].adv_pool = BUF_UNITS;
    bounce_wait(o, 1);
    traffic(30, MIN_PKT_BYTES, 600, 10);
    step(1500);
    drain(50000);
    final_checks('0);
    check_model_causes();
  endtask

  // Table reads while lookups use the same RAM: one during the initialization sweep, and many of
  // both banks while a held reconfiguration routes new packets with the shadow bank
  task automatic test_table_busy();
    logic [31:0] value;
    int unsigned k;
    int unsigned j;
    bit done;
    env.model.active_vls = NUM_VLS;
    env.make_functions(2, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    reset_dut();
    env.fw.table_read(TBL_UC, 1'b0, 3, value);
    gd_log::check(value == 0, $sformatf("unicast entry 3 read during the sweep gives %h", value));
    env.fw.wait_init();
    configure(1024, NUM_VLS);
    env.fw.bring_up(ALL_PORTS);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);

    k = NUM_PORTS - 1;
    j = 0;
    env.fw.prepare_reconf();
    env.links[k].answer_start = 0;
    traffic(40, MIN_PKT_BYTES, 300, 0);
    step(500);
    env.fw.start_reconf();
    for (int n = 0; n < 2000 && env.links[j].epoch != 1; n++) step(1);
    step(50);
    for (int i = 0; i < 120; i++) begin
      int unsigned d;
      bit shadow;
      logic [31:0] want;
      d = $urandom_range(4 * NUM_PORTS - 1, 0);
      shadow = i % 3 != 0;
      want = env.model.fns[shadow ? 1 : 0].uc_image(d);
      env.fw.table_read(TBL_UC, shadow, d, value);
      gd_log::check(value == want, $sformatf("unicast entry %0d of the %s bank reads %h, loaded %h",
                                             d, shadow ? "shadow" : "current", value, want));
    end
    check_active(1, "reconfiguration held by a silent port");
    env.links[k].start_reconf(1);
    env.fw.wait_done(50000, done);
    gd_log::check(done, "reconfiguration did not finish once the tokens came");
    env.links[k].answer_start = 1;
    step(500);
    drain(50000);
    final_checks('0);
    check_no_drops();
  endtask

  // Reconfiguration under load at one MTU and a range of active VL counts
  // (+MTU=n +VL_FIRST=a +VL_LAST=b); a point the build cannot hold fails the test
  task automatic test_reconf_matrix();
    int unsigned mtu;
    int unsigned first;
    int unsigned last;
    int unsigned points;
    logic [31:0] value;
    bit done;
    if (!$value$plusargs("MTU=%d", mtu)) mtu = 1024;
    if (!$value$plusargs("VL_FIRST=%d", first)) first = 1;
    if (!$value$plusargs("VL_LAST=%d", last)) last = first;
    points = 0;
    for (int vls = first; vls <= last; vls++) begin
      if (points == 0) begin
        start_switch(mtu, vls, 1);
      end else begin
        drain(50000);
        env.fw.enable_ports('0);
        wait_links('0, 2000);
        env.model.active_vls = vls;
        configure(mtu, vls);
        env.sb.reset_channels(env.fw.cur_epoch);
        env.fw.enable_ports(ALL_PORTS);
        wait_links(ALL_PORTS, 2000);
      end
      traffic(50, MIN_PKT_BYTES, mtu + MIN_PKT_BYTES, 10);
      step(400);
      reconfigure(50000, done);
      if (!done) break;
      step(200);
      $display("reconf_matrix: MTU %0d, %0d active VLs, epoch %0d done at cycle %0d", mtu, vls,
               env.fw.cur_epoch, env.now);
      points++;
    end
    drain(50000);
    final_checks('0);
    check_no_drops();
    env.fw.read(REG_CNT_RECONF_DONE, value);
    gd_log::check(value == points, $sformatf("CNT_RECONF_DONE %0d, expected %0d", value, points));
    gd_log::check(points == last - first + 1, $sformatf("%0d of %0d points ran", points,
                                                        last - first + 1));
  endtask

  task automatic run_feature_case(string name, output bit found);
    found = 1;
    case (name)
      "adaptive_spread": test_adaptive_spread();
      "adaptive_tie": test_adaptive_tie();
      "adaptive_reconf": test_adaptive_reconf();
      "vl_arb": test_vl_arb();
      "vl_arb_cells": test_vl_arb_cells();
      "drop_causes": test_drop_causes();
      "drop_hoq": test_drop_hoq();
      "drop_merge": test_drop_merge();
      "drop_overrun": test_drop_overrun();
      "faulty_stream": test_faulty_stream();
      "table_busy": test_table_busy();
      "reconf_matrix": test_reconf_matrix();
      default: found = 0;
    endcase
  endtask
