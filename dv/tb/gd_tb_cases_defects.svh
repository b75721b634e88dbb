// Directed cases of the VL weight share, old packets against their token, table entries that name
// absent ports, a link that falls just after a start and mixed-VL permutation traffic, included
// in tb_top

  // Writes with a handshake in a chosen cycle

  // The test drives the AXI write channels itself while the firmware model is idle, so that a
  // RECONF_START lands in a known cycle. The monitor runs on the falling edge, where cycle
  // already names the current cycle and every input of the cycle is settled.
  bit          raw_aw_seen;
  bit          raw_w_seen;
  bit          raw_b_seen;
  longint      t_raw_handshake;
  int unsigned raw_lead;

  always @(negedge clk) begin
    if (u_harness.awvalid && u_harness.awready) raw_aw_seen <= 1'b1;
    if (u_harness.wvalid && u_harness.wready) raw_w_seen <= 1'b1;
    if (u_harness.awvalid && u_harness.awready && u_harness.wvalid && u_harness.wready)
      t_raw_handshake <= cycle;
    if (u_harness.bvalid && u_harness.bready) raw_b_seen <= 1'b1;
  end

  // Valid from the current cycle on
  task automatic raw_write_begin(logic [15:0] addr, logic [31:0] data);
    raw_aw_seen = 0;
    raw_w_seen = 0;
    raw_b_seen = 0;
    t_raw_handshake = -1;
    u_harness.awvalid <= 1'b1;
    u_harness.awaddr <= addr;
    u_harness.wvalid <= 1'b1;
    u_harness.wdata <= data;
    u_harness.bready <= 1'b1;
  endtask

  // One cycle on, with each channel let go in the cycle after its handshake
  task automatic raw_step();
    step(1);
    if (raw_aw_seen) u_harness.awvalid <= 1'b0;
    if (raw_w_seen) u_harness.wvalid <= 1'b0;
    if (raw_b_seen) u_harness.bready <= 1'b0;
  endtask

  task automatic raw_write_end(string what);
    int unsigned n;
    n = 0;
    while (!(raw_aw_seen && raw_w_seen && raw_b_seen) && n < 200) begin
      raw_step();
      n++;
    end
    raw_step();
    gd_log::check(raw_b_seen && u_harness.bresp == 2'b00, $sformatf(
                  "%s: write not answered OKAY", what));
    gd_log::check(t_raw_handshake >= 0, $sformatf(
                  "%s: address and data were not taken in one cycle", what));
  endtask

  // Cycles from the first cycle of valid to the handshake, from a write to a register that the
  // cases leave at its reset value
  task automatic raw_calibrate();
    longint t_drive;
    step(1);
    raw_write_begin(REG_WDOG_LIMIT, 0);
    t_drive = cycle;
    raw_write_end("calibration");
    raw_lead = (t_raw_handshake >= t_drive) ? int'(t_raw_handshake - t_drive) : 0;
    $display("raw writes: handshake %0d cycles after valid rises", raw_lead);
  endtask

  // Identity function over 4 * NUM_PORTS destinations: entry d to port d mod NUM_PORTS, every SL
  // to VL 0, and multicast group 0 to ports 0 and 2
  function automatic void identity_function(gd_route_fn f);
    for (int d = 0; d < f.num_dst; d++) begin
      f.uc_valid[d] = 1'b1;
      f.uc_port[d] = d % NUM_PORTS;
      f.group_size[d] = 0;
    end
    foreach (f.mc_mask[g]) f.mc_mask[g] = pmask_t'(1) << (g % NUM_PORTS);
    f.mc_mask[0] = '0;
    f.mc_mask[0][0] = 1'b1;
    f.mc_mask[0][2] = 1'b1;
    foreach (f.sl2vl[o, s]) f.sl2vl[o][s] = 0;
  endfunction

  // VL weight share

  // Inputs 1 and up keep one-cell packets waiting for output 0, either two on every active VL
  // or on one VL each. Output 0 never runs short of credit and its BACKLOG caps are set for its
  // link, so each VL must get its weight in whole cells over the sum, and the output must carry
  // a packet in every cycle.
  task automatic test_vl_share(bit one_vl);
    int unsigned o;
    int unsigned vls;
    int unsigned warmup;
    int unsigned window;
    int unsigned weight[NUM_VLS];
    int unsigned full_weights[8];
    real want[NUM_VLS];
    real tolerance;
    longint units[NUM_VLS];
    longint total_units;
    longint packets;
    string line;
    gd_route_fn f;
    o = 0;
    full_weights = '{43, 32, 23, 22, 39, 15, 22, 45};
    if (NUM_VLS >= 8) begin
      vls = 8;
      foreach (weight[v]) weight[v] = full_weights[v];
    end else begin
      vls = 2;
      foreach (weight[v]) weight[v] = 1;
      weight[0] = 31;
      weight[1] = 12;
    end
    env.model.active_vls = vls;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];
    f.uc_valid[0] = 1'b1;
    f.uc_port[0] = o;
    foreach (f.sl2vl[p, s]) f.sl2vl[p][s] = s % vls;

    // The receiver on output 0 takes a flit every cycle and returns 4 cycles after each tail
    env.links[o].return_delay = 4;
    env.links[o].recv_rate = 0;
    env.links[o].ready_low_percent = 0;
    start_prepared(256, vls);
    env.fw.write(REG_VL_HIGH, 0);
    env.fw.write(REG_HIGH_LIMIT, 0);
    for (int v = 0; v < NUM_VLS; v++) env.fw.write(REG_VL_WEIGHT + 16'(4 * v), weight[v]);

    // Backlog caps for a link that takes a flit in every cycle. There a flit holds its place for
    // seven cycles from its issue, so the output holds at most six flits when it takes the next,
    // and caps of 7 flits and 7 x FLIT_BYTES bytes (896 at full size) never stop it. The reset
    // cap of 768 bytes holds six full flits, which limits the full-size switch to six in seven
    // cycles whenever six flits in a row carry more than 640 bytes.
    env.fw.write(REG_BACKLOG, backlog_caps(7, 7 * FLIT_BYTES));

    // The rule's shares, from the arbitration reference of the VL cases, at one cell a packet
    arb_shares(vls, '0, weight, 0, CELL_UNITS, want);

    // Each edge of the window can cut one VL's turn, at most 31 packets of the 2,000
    tolerance = 0.03;
    warmup = 200;
    window = 2000;
    env.sb.clear_figures();
    for (int n = 0; n < warmup + window; n++) begin
      if (n == warmup) begin
        env.sb.window_start = env.now;
        env.sb.window_end = env.now + longint'(window);
      end
      for (int j = 1; j < NUM_PORTS; j++) begin
        for (int v = 0; v < vls; v++) begin
          if (one_vl && v != (j - 1) % vls) continue;
          while (env.links[j].queue[v].size() < 2)
            env.links[j].push(directed(j, $urandom_range(FLIT_BYTES, MIN_PKT_BYTES), 0, v));
        end
      end
      step(1);
    end
    step(20);
    total_units = 0;
    packets = 0;
    for (int v = 0; v < vls; v++) begin
      units[v] = env.sb.window_vl_units[o][v];
      total_units += units[v];
      packets += env.sb.window_vl_packets[o][v];
    end
    line = "";
    for (int v = 0; v < vls; v++) begin
      real got;
      got = (total_units > 0) ? real'(units[v]) / real'(total_units) : 0.0;
      line = {line, $sformatf(" vl%0d w%0d %0.3f (rule %0.3f)", v, weight[v], got, want[v])};
      gd_log::check(got >= want[v] - tolerance && got <= want[v] + tolerance, $sformatf(
                    "vl_share: vl%0d took %0.3f of the units, the rule gives %0.3f", v, got,
                    want[v]));
    end
    $display("vl_share: %0d inputs on %s, %0d units in %0d packets:%s", NUM_PORTS - 1,
             one_vl ? "one VL each" : "every VL", total_units, packets, line);

    // Every packet is one flit, so the packets are the busy cycles. As in the permutation
    // tests, only the packet at each edge of the window may fall outside it.
    $display("vl_share: output %0d carried %0d packets in %0d cycles (at least %0d wanted)", o,
             packets, window, window - 2);
    gd_log::check(packets >= window - 2, $sformatf(
                  "vl_share: output %0d carried %0d packets in %0d cycles with requests waiting",
                  o, packets, window));
    drain(50000);
    final_checks('0);
    check_no_drops();
  endtask

  // VL weight share with 2-cell packets

  localparam int unsigned SHARE_WINDOW = 2000;

  typedef struct {
    int unsigned vl;
    int unsigned packets;
  } vl_run_t;

  // One share case at output 0: input j keeps 2-cell packets waiting on each VL that feeds[j]
  // marks, and the units each VL takes over the window and the length of each of its turns are
  // compared with the rule. With check_busy set, every fed VL must have credit and a whole packet
  // waiting throughout the window, and the output must carry a flit in every cycle of it.
  task automatic vl_share_long_case(string name, int unsigned vls, int unsigned weight[NUM_VLS],
                                    vmask_t feeds[NUM_PORTS], bit check_busy);
    int unsigned o;
    int unsigned warmup;
    int unsigned cells;
    real want[NUM_VLS];
    real tolerance;
    vmask_t fed;
    longint units[NUM_VLS];
    longint total_units;
    longint packets;
    longint short_cycles;
    longint unready;
    longint gaps_in_packets;
    longint gaps_between;
    longint prev_eop;
    int unsigned waiting[NUM_VLS][SHARE_WINDOW];
    gd_packet pushed[$];
    vl_run_t runs[$];
    int unsigned turn_count[string];
    int unsigned wrong_turns;
    string turns;
    string line;
    o = 0;
    cells = 2;
    fed = '0;
    foreach (feeds[j]) fed |= feeds[j];
    for (int v = 0; v < NUM_VLS; v++) env.fw.write(REG_VL_WEIGHT + 16'(4 * v), weight[v]);

    // A packet of L bytes is charged pkt_units(L) = ceil(L / FLIT_BYTES) * CELL_UNITS units, so
    // every packet here is P = 2 * CELL_UNITS units (4 at full size, 2 at the small build). A VL
    // keeps its turn until it has sent its weight W, and a packet that has started is never cut,
    // so a turn is ceil(W / P) packets and the excess over W is not carried to the next turn.
    // With every VL waiting, VL v then gets ceil(W_v / P) / sum of ceil(W_u / P) of the packets
    // and, the packets being of one size, of the units. arb_shares plays this rule at P units a
    // packet over the VLs below vls.
    arb_shares(vls, '0, weight, 0, cells * CELL_UNITS, want);

    // Each edge of the window can cut one VL's turn, at most 8 packets of the 1,000
    tolerance = 0.03;
    warmup = 200;
    short_cycles = 0;
    env.links[o].log_arrivals = 1;
    env.links[o].arrival_log.delete();
    env.sb.clear_figures();
    for (int n = 0; n < warmup + SHARE_WINDOW; n++) begin
      if (n == warmup) begin
        env.sb.window_start = env.now;
        env.sb.window_end = env.now + longint'(SHARE_WINDOW);
      end
      for (int j = 1; j < NUM_PORTS; j++) begin
        for (int v = 0; v < vls; v++) begin
          gd_packet k;
          if (!feeds[j][v]) continue;
          while (env.links[j].queue[v].size() < 2) begin
            k = directed(j, $urandom_range(cells * FLIT_BYTES, FLIT_BYTES + 1), 0, v);
            env.links[j].push(k);
            pushed.push_back(k);
          end
        end
      end
      if (n >= warmup) begin
        bit short;
        short = 0;
        for (int v = 0; v < vls; v++)
          if (fed[v] && !env.links[o].mirror_fits(v, cells * CELL_UNITS)) short = 1;
        if (short) short_cycles++;
      end
      step(1);
    end
    step(20);
    total_units = 0;
    packets = 0;
    for (int v = 0; v < vls; v++) begin
      units[v] = env.sb.window_vl_units[o][v];
      total_units += units[v];
      packets += env.sb.window_vl_packets[o][v];
    end
    line = "";
    for (int v = 0; v < vls; v++) begin
      real got;
      got = (total_units > 0) ? real'(units[v]) / real'(total_units) : 0.0;
      line = {line, $sformatf(" vl%0d w%0d %0.3f (rule %0.3f)", v, weight[v], got, want[v])};
      gd_log::check(got >= want[v] - tolerance && got <= want[v] + tolerance, $sformatf(
                    "%s: vl%0d took %0.3f of the units, the rule gives %0.3f", name, v, got,
                    want[v]));
    end
    $display("%s: %0d units in %0d packets of %0d cells:%s", name, total_units, packets, cells,
             line);
    drain(50000);

    // Cycles in which a fed VL had no whole packet in the switch, from the first cycle after
    // its last flit came in to the cycle before its first flit showed at output 0
    foreach (waiting[v, c]) waiting[v][c] = 0;
    foreach (pushed[i]) begin
      longint till;
      if (pushed[i].t_in < 0) continue;
      till = shown_at(o, pushed[i]);
      if (till < 0) till = env.sb.window_end;
      for (longint c = pushed[i].t_in + longint'(pushed[i].num_flits()); c < till; c++)
        if (c >= env.sb.window_start && c < env.sb.window_end)
          waiting[pushed[i].vl][c - env.sb.window_start]++;
    end
    unready = 0;
    for (int c = 0; c < SHARE_WINDOW; c++) begin
      bit empty;
      empty = 0;
      for (int v = 0; v < vls; v++) if (fed[v] && waiting[v][c] == 0) empty = 1;
      if (empty) unready++;
    end

    // Idle cycles at output 0 within and between packets of the window
    gaps_in_packets = 0;
    gaps_between = 0;
    prev_eop = -1;
    foreach (env.links[o].arrival_log[i]) begin
      gd_rx_packet r;
      r = env.links[o].arrival_log[i];
      if (r.t_sop >= env.sb.window_start && r.t_eop < env.sb.window_end) begin
        gaps_in_packets += r.t_eop - r.t_sop + 1 - longint'(r.flits.size());
        if (prev_eop >= 0) gaps_between += r.t_sop - prev_eop - 1;
      end
      prev_eop = r.t_eop;
    end
    env.links[o].log_arrivals = 0;

    // Turns at output 0, as runs of packets of one VL. The first and last run of the window may
    // be cut, and the rest must each be ceil(W / P) packets.
    runs.delete();
    foreach (env.links[o].arrival_log[i]) begin
      gd_rx_packet r;
      r = env.links[o].arrival_log[i];
      if (r.t_sop < env.sb.window_start || r.t_eop >= env.sb.window_end) continue;
      if (runs.size() > 0 && runs[$].vl == r.header().vl) runs[$].packets++;
      else runs.push_back('{vl: r.header().vl, packets: 1});
    end
    wrong_turns = 0;
    turns = "";
    for (int i = 1; i + 1 < runs.size(); i++) begin
      int unsigned v;
      int unsigned rule;
      string key;
      v = runs[i].vl;
      rule = (weight[v] + cells * CELL_UNITS - 1) / (cells * CELL_UNITS);
      key = $sformatf("vl%0d:%0d", v, runs[i].packets);
      if (!turn_count.exists(key)) turn_count[key] = 0;
      turn_count[key]++;
      if (runs[i].packets != rule) begin
        if (wrong_turns < 4)
          $display("%s: a turn of vl%0d ran %0d packets, the rule gives %0d", name, v,
                   runs[i].packets, rule);
        wrong_turns++;
      end
    end
    foreach (turn_count[key]) turns = {turns, $sformatf(" %s x%0d", key, turn_count[key])};
    $display("%s: turns (vl:packets x count)%s", name, turns);
    gd_log::check(wrong_turns == 0, $sformatf("%s: %0d of %0d turns differ from the rule", name,
                                              wrong_turns, runs.size() - 2));
    $display("%s: %0d of %0d cycles with a fed VL short of credit, %0d with one holding no packet",
             name, short_cycles, SHARE_WINDOW, unready);
    $display("%s: output %0d idle for %0d cycles within packets and %0d between", name, o,
             gaps_in_packets, gaps_between);
    if (!check_busy) return;
    gd_log::check(short_cycles == 0 && unready == 0, $sformatf(
                  "%s: a fed VL lacked credit in %0d cycles or a whole packet in %0d", name,
                  short_cycles, unready));
    gd_log::check(gaps_in_packets == 0 && gaps_between == 0, $sformatf(
                  "%s: output %0d idle for %0d cycles within packets and %0d between", name, o,
                  gaps_in_packets, gaps_between));
  endtask

  // Output 0 takes a flit in every cycle, as in test_vl_share. First one input streams VL 0 and
  // two stream VL 1 with weights of 4 and 1 units. Then inputs stream one VL each, and then every
  // VL each, with weights that give turns of one to four packets. Last, the first case runs at
  // the reset BACKLOG caps.
  task automatic test_vl_share_long();
    int unsigned vls;
    int unsigned weight[NUM_VLS];
    int unsigned full_weights[8];
    vmask_t feeds[NUM_PORTS];
    gd_route_fn f;
    vls = (NUM_VLS >= 8) ? 8 : 2;
    env.model.active_vls = vls;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];
    f.uc_valid[0] = 1'b1;
    f.uc_port[0] = 0;
    foreach (f.sl2vl[p, s]) f.sl2vl[p][s] = s % vls;
    env.links[0].return_delay = 4;
    env.links[0].recv_rate = 0;
    env.links[0].ready_low_percent = 0;
    start_prepared(256, vls);
    env.fw.write(REG_VL_HIGH, 0);
    env.fw.write(REG_HIGH_LIMIT, 0);
    env.fw.write(REG_BACKLOG, backlog_caps(7, 7 * FLIT_BYTES));

    // Weights 4 and 1, input 1 on VL 0, inputs 2 and 3 on VL 1
    foreach (weight[v]) weight[v] = 1;
    weight[0] = 4;
    foreach (feeds[j]) feeds[j] = '0;
    feeds[1][0] = 1'b1;
    feeds[2][1] = 1'b1;
    feeds[3][1] = 1'b1;
    vl_share_long_case("vl_share_long 4:1", 2, weight, feeds, 1);

    // Mixed weights on every active VL. With 2-cell packets these are turns of 1, 1, 1, 2, 4, 2,
    // 3 and 3 packets at full size, and 2 and 4 at the small build, where an excess carried to
    // the next turn would give VL 0 0.273 in place of 0.333.
    full_weights = '{1, 2, 4, 8, 16, 5, 12, 9};
    foreach (weight[v]) weight[v] = 1;
    if (vls == 8) begin
      foreach (full_weights[v]) weight[v] = full_weights[v];
    end else begin
      weight[0] = 3;
      weight[1] = 8;
    end
    foreach (feeds[j]) feeds[j] = '0;
    for (int j = 1; j < NUM_PORTS; j++) feeds[j][(j - 1) % vls] = 1'b1;
    vl_share_long_case("vl_share_long mixed, one VL an input", vls, weight, feeds, 1);

    // With every input on every VL the input buffers fill, and the specification lets the read
    // engine slip a cycle when an arriving flit finds free cells only in the bank being read.
    // The ports cannot tell such a slip from a gap of arbitration, so here the idle cycles are
    // only reported.
    foreach (feeds[j]) feeds[j] = '1;
    vl_share_long_case("vl_share_long mixed, every VL an input", vls, weight, feeds, 0);

    // The 4:1 case again at the reset BACKLOG caps, which hold the full-size output to six flits
    // in seven cycles. The rule's turns do not depend on that pace, and the caps' gaps are
    // allowed, so only the shares and turns are checked.
    env.fw.write(REG_BACKLOG, backlog_caps(BACKLOG_FLITS_RESET, BACKLOG_BYTES_RESET));
    foreach (weight[v]) weight[v] = 1;
    weight[0] = 4;
    foreach (feeds[j]) feeds[j] = '0;
    feeds[1][0] = 1'b1;
    feeds[2][1] = 1'b1;
    feeds[3][1] = 1'b1;
    vl_share_long_case("vl_share_long 4:1, reset BACKLOG", 2, weight, feeds, 0);
    final_checks('0);
    check_no_drops();
  endtask

  // Old packet against its token

  // Firmware leaves every mask empty, so the token of output channel (0, VL 0) leaves right
  // after the start token while an old packet for it is still on its way. The packet arrives
  // on port 1 a few cycles before the RECONF_START handshake, and the neighbours hold their
  // tokens for 80 cycles. The packet must leave ahead of the token, or after it and counted
  // once as LATE_OLD on its output. The multicast case sends a copy to ports 0 and 2.
  task automatic test_old_vs_token(bit multicast);
    pmask_t outs;
    int unsigned late_total;
    int unsigned ahead_total;
    env.model.active_vls = 1;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    identity_function(env.model.fns[0]);
    start_prepared(1024, 1);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].log_arrivals = 1;
    env.sb.late_old_allowed = 1;
    outs = '0;
    outs[0] = 1'b1;
    if (multicast) outs[2] = 1'b1;
    raw_calibrate();
    late_total = 0;
    ahead_total = 0;
    for (int lead = 1; lead <= 8; lead++) begin
      int unsigned e;
      logic [31:0] late_prior[NUM_PORTS];
      int unsigned seen_prior[NUM_PORTS];
      gd_packet k;
      longint t_sop;
      longint t_start;
      bit done;
      string line;
      e = env.fw.cur_epoch + 1;
      while (env.model.fns.size() <= e)
        env.add_function(4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
      identity_function(env.model.fns[e]);
      env.fw.load_function(e);
      zero_masks();
      seen_prior = env.sb.late_old_seen;
      for (int o = 0; o < NUM_PORTS; o++) begin
        env.fw.read_cause(o, CAUSE_LATE_OLD, late_prior[o]);
        env.links[o].answer_start = 0;
        env.links[o].arrival_log.delete();
        env.links[o].arrival_inside.delete();
      end

      // sop on rx_flit_i in the cycle after the push, the handshake lead cycles later
      k = directed(1, $urandom_range(200, MIN_PKT_BYTES), 0, 0, multicast ? KIND_MC : KIND_UC);
      env.links[1].push(k);
      step(1);
      if (lead > raw_lead) step(lead - raw_lead);
      raw_write_begin(REG_RECONF_START, e);
      raw_write_end($sformatf("RECONF_START %0d", e));
      t_start = t_raw_handshake;
      t_sop = k.t_in;
      gd_log::check(t_raw_handshake - t_sop == lead, $sformatf(
                    "sop in cycle %0d, start handshake in %0d, %0d cycles wanted", t_sop,
                    t_raw_handshake, lead));

      // Neighbours answer 80 cycles after our start token
      for (int n = 0; n < 200 && env.sb.start_epoch[NUM_PORTS-1] != int'(e); n++) step(1);
      for (int o = 0; o < NUM_PORTS; o++)
        gd_log::check(env.sb.start_epoch[o] == int'(e), $sformatf(
                      "port %0d sent no start token of epoch %0d", o, e));
      step(80);
      for (int p = 0; p < NUM_PORTS; p++) env.links[p].start_reconf(e);
      env.fw.wait_done(20000, done);
      gd_log::check(done, $sformatf("reconfiguration to epoch %0d did not finish", e));
      step(100);

      line = "";
      for (int o = 0; o < NUM_PORTS; o++) begin
        logic [31:0] late_now;
        int at_packet;
        int at_token;
        int unsigned late;
        env.fw.read_cause(o, CAUSE_LATE_OLD, late_now);
        late = 0;
        if (outs[o]) begin
          at_packet = logged_packet(o, k);
          at_token = logged_token(o, 0, e);
          gd_log::check(at_packet >= 0 && at_token >= 0, $sformatf(
                        "lead %0d: port %0d logged packet at %0d, token at %0d", lead, o,
                        at_packet, at_token));
          if (at_packet > at_token) late = 1;
          line = {line, $sformatf(" port %0d %s (packet sop at the pins %0d, token %0d)", o,
                                  late ? "after the token" : "ahead of the token",
                                  shown_at(o, k), token_at(e, o, 0))};
        end
        gd_log::check(env.sb.late_old_seen[o] - seen_prior[o] == late, $sformatf(
                      "lead %0d: port %0d scoreboard saw %0d old packets behind the token, the log %0d",
                      lead, o, env.sb.late_old_seen[o] - seen_prior[o], late));
        late_total += late;
        ahead_total += outs[o] && !late;
        gd_log::check(late_now - late_prior[o] == late, $sformatf(
                      "lead %0d: port %0d LATE_OLD rose by %0d, the old packet left %s its token",
                      lead, o, late_now - late_prior[o], late ? "after" : "ahead of"));
      end
      $display("old_vs_token: sop %0d cycles before the start handshake (cycle %0d):%s", lead,
               t_start, line);
      for (int p = 0; p < NUM_PORTS; p++) env.links[p].answer_start = 1;
    end
    $display("old_vs_token: %0d copies ahead of their token, %0d after it", ahead_total,
             late_total);
    drain(20000);
    final_checks('0);
    check_causes(CAUSE_LATE_OLD, env.sb.late_old_seen);
  endtask

  // Table entries that name absent ports

  // Unicast entries of the current bank whose slots or primary port lie past NUM_PORTS. Such a
  // slot is taken only when every slot names one, and a primary port past NUM_PORTS on a
  // deterministic VL has no route. Every entry must read back as written.
  task automatic test_absent_ports();
    int unsigned src;
    int unsigned images[int];
    gd_route_fn f;
    src = 2;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 64, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];

    // 50: primary 0, slots 5 and 1. 52: primary 1, slot 7. 54: primary 6, slot 0. 56: slots 5
    // and 6 only. Unused slots hold 0.
    for (int d = 50; d <= 56; d += 2) begin
      f.uc_valid[d] = 1'b1;
      for (int g = 0; g < 4; g++) f.group_port[d][g] = 0;
    end
    f.uc_port[50] = 0;
    f.group_size[50] = 2;
    f.group_port[50][0] = 5;
    f.group_port[50][1] = 1;
    f.uc_port[52] = 1;
    f.group_size[52] = 1;
    f.group_port[52][0] = 7;
    f.uc_port[54] = 6;
    f.group_size[54] = 1;
    f.uc_port[56] = 0;
    f.group_size[56] = 2;
    f.group_port[56][0] = 5;
    f.group_port[56][1] = 6;
    images[50] = 32'h0001_5101;
    images[52] = 32'h0000_7011;
    images[54] = 32'h0000_0061;
    images[56] = 32'h0006_5101;
    start_prepared(1024, NUM_VLS);

    foreach (images[d]) begin
      logic [31:0] value;
      gd_log::check(f.uc_image(d) == images[d], $sformatf(
                    "model image of entry %0d is %h, %h written", d, f.uc_image(d), images[d]));
      env.fw.table_read(TBL_UC, 1'b0, d, value);
      $display("absent_ports: entry %0d written %h, reads %h", d, images[d], value);
      gd_log::check(value == images[d], $sformatf("entry %0d reads %h, written %h", d, value,
                                                  images[d]));
    end

    // Adaptive VL 0: the real slot of 50 is taken, and 56 has none
    set_adaptive(vmask_t'(1));
    route_one(src, 50, 0, 1, "entry 50 on adaptive vl0");
    absent_drop(src, 56, "entry 56 on adaptive vl0");

    // Deterministic VL 0: the primary port of 52 is taken, and that of 54 is absent
    set_adaptive('0);
    route_one(src, 52, 0, 1, "entry 52 on deterministic vl0");
    absent_drop(src, 54, "entry 54 on deterministic vl0");
    drain(20000);
    final_checks('0);
    check_no_drops();
    $display("absent_ports: NO_ROUTE expected on port %0d: %0d", src, env.sb.no_route[src]);
  endtask

  // One packet on VL 0 that the model finds no output for, counted as NO_ROUTE on its input
  task automatic absent_drop(int unsigned p, int unsigned d, string what);
    gd_packet k;
    logic [31:0] prior;
    logic [31:0] count;
    env.fw.read_cause(p, CAUSE_NO_ROUTE, prior);
    k = directed(p, 128, d, 0);
    gd_log::check(env.model.packet_set(env.fw.cur_epoch, k) == '0, $sformatf(
                  "%s: the model routes the packet", what));
    env.links[p].push(k);
    step(300);
    env.fw.read_cause(p, CAUSE_NO_ROUTE, count);
    gd_log::check(count - prior == 1 && got_ports(k) == '0, $sformatf(
                  "%s: NO_ROUTE rose by %0d, packet left on %b", what, count - prior,
                  got_ports(k)));
    $display("absent_ports: %s, NO_ROUTE rose by %0d, left on %b", what, count - prior,
             got_ports(k));
  endtask

  // A link that falls just after a start

  // link_up_i of the last port falls 0 to 4 cycles after the RECONF_START handshake. The switch
  // must hold the port out of service until it is IDLE, with port_en_o low, so the link cannot
  // come back while ACTIVE, and take it back afterwards. Port 0 answers the start token late,
  // which keeps the reconfiguration ACTIVE long after the fall.
  bit     fall_watch;
  int     fall_port;
  longint t_fall_low;
  longint t_hold_from;
  longint t_done_irq;
  longint t_port_en_high;
  bit     link_up_active;
  bit     fall_link_q;
  longint t_shown_down;

  // A flit may show on tx_flit_o only in the first cycle of a fall
  always @(negedge clk) begin
    if (fall_watch) begin
      if (!u_harness.link_up[fall_port] && !fall_link_q && tx_flit[fall_port].valid &&
          t_shown_down < 0)
        t_shown_down <= cycle;
      fall_link_q <= u_harness.link_up[fall_port];
      if (!u_harness.link_up[fall_port] && t_fall_low < 0) t_fall_low <= cycle;
      if (irq && t_done_irq < 0) t_done_irq <= cycle;
      if (t_hold_from >= 0 && cycle >= t_hold_from && t_done_irq < 0 && port_en[fall_port] &&
          t_port_en_high < 0)
        t_port_en_high <= cycle;
      if (t_done_irq < 0 && env.links[fall_port].link_up && t_fall_low >= 0)
        link_up_active <= 1'b1;
    end
  end

  task automatic test_fall_after_start();
    int unsigned k;
    chmask_t masks[NUM_CH];
    k = NUM_PORTS - 1;
    fall_port = k;
    start_switch(512, 1, 1);
    raw_calibrate();
    foreach (masks[c]) masks[c] = '1;
    for (int delay = 0; delay <= 4; delay++) begin
      int unsigned e;
      int unsigned d;
      bit done;
      longint t_drive;
      longint t_start;
      longint sent_before;
      longint recv_before;
      e = env.fw.cur_epoch + 1;
      while (env.model.fns.size() <= e)
        env.add_function(4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
      env.fw.load_function(e);
      write_masks(masks);
      env.links[0].answer_start = 0;
      t_fall_low = -1;
      t_hold_from = -1;
      t_done_irq = -1;
      t_port_en_high = -1;
      t_shown_down = -1;
      fall_link_q = 1;
      link_up_active = 0;
      fall_watch = 1;

      // The link model takes the link down at the tick after the enable is cleared, and the
      // switch sees it from that cycle on
      d = raw_lead + delay;
      if (d == 0) env.links[k].enable = 0;
      step(1);
      raw_write_begin(REG_RECONF_START, e);
      t_drive = cycle;
      for (int n = 1; n < int'(d); n++) raw_step();
      if (d > 0) begin
        env.links[k].enable = 0;
        raw_step();
      end
      raw_write_end($sformatf("RECONF_START %0d", e));
      t_start = t_raw_handshake;
      gd_log::check(t_fall_low - t_start == delay, $sformatf(
                    "link_up_i of port %0d low from cycle %0d, start handshake in %0d, %0d cycles wanted",
                    k, t_fall_low, t_start, delay));
      env.links[k].discard_queues();

      // The link layer would bring the link back as soon as port_en_o rises. The RECONF_DONE
      // event passes a register in csr before irq_o, so port_en_o may rise in the last 4 cycles
      // before the interrupt.
      step(40);
      t_hold_from = cycle;
      env.links[k].enable = 1;
      step(300);
      check_active(1, $sformatf("fall %0d cycles after the start", delay));
      env.links[0].start_reconf(e);
      env.fw.wait_done(20000, done);
      env.links[0].answer_start = 1;
      gd_log::check(done, $sformatf("fall %0d cycles after the start: reconfiguration to epoch %0d did not finish",
                                    delay, e));
      gd_log::check(t_port_en_high < 0 || t_port_en_high > t_done_irq - 4, $sformatf(
                    "fall %0d cycles after the start: port_en_o of port %0d high in cycle %0d, before RECONF_DONE in %0d",
                    delay, k, t_port_en_high, t_done_irq));
      gd_log::check(t_shown_down < 0, $sformatf(
                    "fall %0d cycles after the start: port %0d showed a flit in cycle %0d with its link down since the cycle before",
                    delay, k, t_shown_down));
      gd_log::check(!link_up_active, $sformatf(
                    "fall %0d cycles after the start: port %0d link up again before RECONF_DONE",
                    delay, k));
      fall_watch = 0;
      $display("fall_after_start: link_up_i low from cycle %0d, start handshake in %0d, RECONF_DONE seen in %0d, port_en_o first high in the hold %0d",
               t_fall_low, t_start, t_done_irq, t_port_en_high);

      // Back in service at the new epoch, with traffic both ways
      env.links[k].epoch = env.fw.cur_epoch;
      env.sb.reset_port(k, env.fw.cur_epoch);
      wait_links(ALL_PORTS, 2000);
      sent_before = env.links[k].sent_packets;
      recv_before = env.links[k].recv_packets;
      for (int i = 0; i < 8; i++) begin
        env.links[k].push(directed(k, 200, dst_to(env.fw.cur_epoch, i % k), 0));
        env.links[0].push(directed(0, 200, dst_to(env.fw.cur_epoch, k), 0));
      end
      step(500);
      gd_log::check(env.links[k].sent_packets - sent_before == 8 &&
                    env.links[k].recv_packets - recv_before == 8, $sformatf(
                    "port %0d back in service sent %0d and received %0d of 8 packets", k,
                    env.links[k].sent_packets - sent_before,
                    env.links[k].recv_packets - recv_before));
    end
    drain(20000);
    final_checks('0);
    check_no_drops();
  endtask

  // Mixed-VL permutation

  // A random permutation without fixed points, every input keeping up to eight 58-byte packets
  // queued. Each packet takes a random SL, which gives its VL in, and a random map from SL to VL
  // at every output gives its VL out. One packet per port per cycle is the target whatever the
  // VLs.
  task automatic test_perm_mixed();
    int unsigned window;
    int unsigned target[$];
    real figure;
    longint worst;
    gd_route_fn f;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];
    foreach (f.sl2vl[o, s]) f.sl2vl[o][s] = $urandom_range(NUM_VLS - 1, 0);
    start_prepared(1024, NUM_VLS);
    for (int p = 0; p < NUM_PORTS; p++) target.push_back(p);
    while (1) begin
      bit fixed;
      target.shuffle();
      fixed = 0;
      foreach (target[p]) if (target[p] == p) fixed = 1;
      if (!fixed) break;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.links[p].return_delay = 2;
      env.sources[p].pattern = PATTERN_PERMUTATION;
      env.sources[p].target = target[p];
      env.sources[p].rate = 58 * 1152;
      env.sources[p].min_length = 58;
      env.sources[p].max_length = 58;
      env.sources[p].next_length = 58;
      env.sources[p].queue_cap = 8;
    end
    $display("perm_mixed: targets %p, %0d active VLs", target, NUM_VLS);
    step(1000);
    window = (NUM_PORTS <= 4) ? 20000 : 3000;
    env.sb.window_start = env.now;
    env.sb.window_end = env.now + longint'(window);
    step(window + 200);
    drain(50000);
    final_checks('0);
    check_no_drops();

    // One-flit packets: only the packet at each edge of the window may fall outside it
    worst = window;
    for (int o = 0; o < NUM_PORTS; o++) begin
      longint count;
      string line;
      count = 0;
      line = "";
      for (int v = 0; v < NUM_VLS; v++) begin
        count += env.sb.window_vl_packets[o][v];
        line = {line, $sformatf(" %0d", env.sb.window_vl_packets[o][v])};
      end
      if (count < worst) worst = count;
      $display("perm_mixed: port %0d carried %0d packets, by VL%s", o, count, line);
      gd_log::check(count >= window - 2, $sformatf(
                    "perm_mixed: port %0d carried %0d packets in the window, at least %0d wanted",
                    o, count, window - 2));
    end
    figure = real'(env.sb.window_packets) / real'(NUM_PORTS * window);
    $display("perm_mixed: 58-byte packets on %0d VLs, %0d in %0d cycles on %0d ports, %0.4f packets per port per cycle, worst port %0d (target 1, at least %0d a port)",
             NUM_VLS, env.sb.window_packets, window, NUM_PORTS, figure, worst, window - 2);
  endtask

  task automatic defect_cases(string name, output bit found);
    found = 1;
    case (name)
      "vl_share": test_vl_share(0);
      "vl_share_one_vl": test_vl_share(1);
      "vl_share_long": test_vl_share_long();
      "old_vs_token_uc": test_old_vs_token(0);
      "old_vs_token_mc": test_old_vs_token(1);
      "absent_ports": test_absent_ports();
      "fall_after_start": test_fall_after_start();
      "perm_mixed": test_perm_mixed();
      default: found = 0;
    endcase
  endtask
