// Top-level testbench of the switch; the test is chosen with +TEST=<name>

module tb_top;
  // Header fields and counters widen into int all through the tests
  /* verilator lint_off WIDTHEXPAND */
  import gd_pkg::*;
  import gd_tb_pkg::*;

  localparam int unsigned AXI_ADDR_W = 16;
  localparam pmask_t ALL_PORTS = '1;

  // Drop cause of copies that a link fall cuts off, counted at the output, in builds that have it
  localparam int unsigned DEAD_LINK_CAUSE = 12;
  localparam bit HAS_DEAD_LINK = NUM_CAUSES > DEAD_LINK_CAUSE;

  logic clk;
  logic rst_n;

  flit_t   [NUM_PORTS-1:0] rx_flit;
  credit_t [NUM_PORTS-1:0] rx_credit;
  flit_t   [NUM_PORTS-1:0] tx_flit;
  logic    [NUM_PORTS-1:0] tx_ready;
  credit_t [NUM_PORTS-1:0] tx_credit;
  logic    [NUM_PORTS-1:0] link_up;
  logic    [NUM_PORTS-1:0] port_en;

  logic                  irq;

  gd_tb_harness #(
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rx_flit_i  (rx_flit),
      .rx_credit_o(rx_credit),
      .tx_flit_o  (tx_flit),
      .tx_ready_i (tx_ready),
      .tx_credit_i(tx_credit),
      .link_up_i  (link_up),
      .port_en_o  (port_en),
      .irq_o      (irq)
  );

  gd_env  env;
  longint cycle;
  longint max_cycles;
  string  test_name;
  bit     axi_direct;
  bit     in_reset;

  // Clock of 360 MHz
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  // Link models, traffic and the firmware's clock, once per edge
  initial begin
    cycle = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_flit[p] = '0;
      tx_credit[p] = '0;
    end
    tx_ready = '0;
    link_up = '0;
  end

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (env != null) begin
      env.now = cycle;
      gd_log::cycle = cycle;
      env.generate_traffic();
      u_harness.tick(cycle);
    end
    if (cycle > max_cycles) $fatal(1, "TEST %s: watchdog, no end after %0d cycles", test_name, cycle);
  end

  // Nothing may be accepted or sent while the block is in reset
  always @(posedge clk) begin
    if (in_reset) begin
      gd_log::check(!u_harness.awready && !u_harness.wready && !u_harness.arready,
                    "AXI ready high in reset");
      gd_log::check(port_en == '0, "port enable high in reset");
      for (int p = 0; p < NUM_PORTS; p++) begin
        gd_log::check(!tx_flit[p].valid, $sformatf("port %0d flit valid in reset", p));
        gd_log::check(!rx_credit[p].valid, $sformatf("port %0d credit valid in reset", p));
      end
    end
  end

  // Firmware and link models into the harness. Processes take their random seeds in the
  // order they appear, so moving this block changes what every seed of the test list runs.
  initial begin
    wait (env != null);
    u_harness.fw = env.fw;
    for (int p = 0; p < NUM_PORTS; p++) u_harness.attach(p, env.links[p]);
  end

  // Helpers of the tests

  task automatic step(int unsigned n);
    repeat (n) @(env.fw.tick);
  endtask

  // Reserve rule of the interface specification (Credits): every active VL reserves one packet
  // of the largest size, and the reserves fit the buffer
  function automatic int unsigned reserve_for(int unsigned mtu);
    return units_of(mtu + MIN_PKT_BYTES);
  endfunction

  function automatic bit config_fits(int unsigned mtu, int unsigned vls, int unsigned reserve,
                                     int unsigned vl_cap);
    int unsigned u;
    u = units_of(mtu + MIN_PKT_BYTES);
    return mtu >= MTU_MIN && mtu <= MTU_MAX && vls >= 1 && vls <= NUM_VLS && reserve >= u &&
        vl_cap >= u && vls * reserve <= BUF_UNITS;
  endfunction

  // Most active VLs the build holds at this MTU, 0 where it cannot hold one packet
  function automatic int unsigned max_vls(int unsigned mtu);
    int unsigned n;
    n = BUF_UNITS / units_of(mtu + MIN_PKT_BYTES);
    return (n < NUM_VLS) ? n : NUM_VLS;
  endfunction

  // Longest MTU, halving from MTU_MAX, at which at least two VLs each reserve a whole packet
  function automatic int unsigned long_mtu();
    int unsigned mtu;
    mtu = MTU_MAX;
    while (mtu > MTU_MIN && max_vls(mtu) < 2) mtu = mtu / 2;
    return mtu;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    step(1);
    in_reset = 1'b1;
    step(8);
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;
  endtask

  task automatic wait_links(pmask_t want, int unsigned limit);
    int unsigned n;
    n = 0;
    while (env.links_up() != want && n < limit) begin
      step(1);
      n++;
    end
    gd_log::check(env.links_up() == want, $sformatf("links up %b, expected %b", env.links_up(),
                                                     want));
    step(2 * NUM_VLS + 20);
  endtask

  // Configuration of switch and NICs, with ports down
  task automatic configure(int unsigned mtu, int unsigned vls);
    int unsigned reserve;
    reserve = reserve_for(mtu);
    if (!config_fits(mtu, vls, reserve, VL_CAP_DEFAULT))
      $fatal(1, "TEST %s: FAILED, MTU %0d on %0d active VLs (reserve %0d, VL_CAP %0d) is outside the reserve rule of this build (%0d VLs, %0d units)",
             test_name, mtu, vls, reserve, VL_CAP_DEFAULT, NUM_VLS, BUF_UNITS);
    env.fw.set_config(mtu, vls, reserve, VL_CAP_DEFAULT);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.links[p].adv_reserve = reserve;
      env.links[p].adv_pool = BUF_UNITS;
      env.links[p].expect_reserve = reserve;
      env.links[p].expect_pool = BUF_UNITS;
      env.links[p].switch_vl_cap = VL_CAP_DEFAULT;
      env.links[p].vl_cap = VL_CAP_DEFAULT;
      env.sources[p].max_length = mtu + MIN_PKT_BYTES;
    end
  endtask

  // Reset, sweep, configuration, function 0, ports up
  task automatic start_switch(int unsigned mtu, int unsigned vls, int unsigned num_functions);
    env.model.active_vls = vls;
    env.make_functions(num_functions, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    reset_dut();
    env.fw.wait_init();
    configure(mtu, vls);
    env.fw.bring_up(ALL_PORTS);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);
  endtask

  // Traffic off, then wait until every packet is out and every credit home
  task automatic drain(int unsigned limit);
    int unsigned n;
    int unsigned calm;
    env.traffic_off();
    n = 0;
    calm = 0;
    while (n < limit && calm < 4) begin
      step(64);
      n += 64;
      if (env.quiet() && env.sb.pending() == 0 && credits_home()) calm++;
      else calm = 0;
    end
    gd_log::check(calm >= 4, $sformatf("traffic did not drain in %0d cycles (%0d packets pending)",
                                       limit, env.sb.pending()));
    if (calm < 4) begin
      env.sb.show_pending(8);
      for (int p = 0; p < NUM_PORTS; p++)
        if (!env.links[p].quiet() || env.links[p].link_up && !credits_home())
          $display("  port %0d: link %0d, %0d queued, out %p, token credit %p", p,
                   env.links[p].link_up, env.links[p].queued(), env.links[p].out,
                   env.links[p].token_credit);
    end
  endtask

  function automatic bit credits_home();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!env.links[p].link_up) continue;
      for (int v = 0; v < NUM_VLS; v++)
        if (env.links[p].out[v] != 0 || !env.links[p].token_credit[v] ||
            env.links[p].mirror_out[v] != 0)
          return 0;
    end
    return 1;
  endfunction

  task automatic final_checks(pmask_t dead);
    accept_head_drops(dead);
    env.sb.final_check(dead);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].check_balance();
    check_fall_losses();
  endtask

  // Multicast packets that left on part of their set are head drops only as far as the HOQ
  // counts of their inputs cover them
  task automatic accept_head_drops(pmask_t dead);
    int unsigned hoq[NUM_PORTS];
    if (!env.sb.any_partial(dead)) return;
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [31:0] count;
      env.fw.read_cause(p, CAUSE_HOQ, count);
      hoq[p] = count;
    end
    env.sb.accept_head_drops(hoq, dead);
  endtask

  // Every copy past its grant when its output's link fell arrived whole or counts once as
  // DEAD_LINK there. Copies whose grant the pins cannot place before the fall widen the range.
  task automatic check_fall_losses();
    int unsigned sure[NUM_PORTS];
    int unsigned open[NUM_PORTS];
    int unsigned falls;
    falls = 0;
    foreach (env.links[p]) falls += env.links[p].falls;
    env.sb.fall_losses(sure, open);
    if (!HAS_DEAD_LINK) begin
      if (falls > 0)
        $display("fall losses: no DEAD_LINK cause in this build, %0d link falls left unchecked",
                 falls);
      return;
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      logic [31:0] count;
      env.fw.read_cause(o, cause_e'(DEAD_LINK_CAUSE), count);
      gd_log::check(count >= sure[o] && count <= sure[o] + open[o], $sformatf(
                    "port %0d DEAD_LINK count %0d, scoreboard %0d to %0d", o, count, sure[o],
                    sure[o] + open[o]));
      if (count != 0 || sure[o] != 0 || open[o] != 0)
        $display("fall losses: port %0d DEAD_LINK counted %0d, scoreboard %0d sure and %0d open",
                 o, count, sure[o], open[o]);
    end
  endtask

  // Drop and event counters: the named cause at the given counts, NO_ROUTE at the model's
  // count of packets without a route, every other one at zero but DEAD_LINK, which
  // final_checks accounts for
  task automatic check_causes(cause_e cause, int unsigned want[NUM_PORTS]);
    for (int c = 0; c < NUM_CAUSES; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [31:0] count;
        int unsigned expect_count;
        cause_e which;
        which = cause_e'(c);
        if (c == DEAD_LINK_CAUSE && c != int'(cause)) continue;
        expect_count = (c == int'(cause)) ? want[p] :
            (which == CAUSE_NO_ROUTE) ? env.sb.no_route[p] : 0;
        env.fw.read_cause(p, which, count);
        gd_log::check(count == expect_count, $sformatf("port %0d %s count %0d, expected %0d", p,
                                                       which.name(), count, expect_count));
      end
    end
  endtask

  task automatic check_no_drops();
    int unsigned zero[NUM_PORTS];
    foreach (zero[p]) zero[p] = 0;
    check_causes(CAUSE_MTU, zero);
  endtask

  function automatic void traffic(int unsigned percent, int unsigned min_length,
                                  int unsigned max_length, int unsigned mc_percent);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.sources[p].rate = link_rate_fixed(percent);
      env.sources[p].min_length = min_length;
      env.sources[p].max_length = max_length;
      env.sources[p].mc_percent = mc_percent;
      env.sources[p].pick_length();
    end
  endfunction

  function automatic void links_at_line_rate(int unsigned cable);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.links[p].send_rate = link_rate_fixed(100);
      env.links[p].recv_rate = link_rate_fixed(100);
      env.links[p].cable_cycles = cable;
    end
  endfunction

  // Reconfiguration to the next function while the traffic set up runs
  task automatic reconfigure(int unsigned limit, output bit done);
    int unsigned e;
    longint started;
    e = env.fw.cur_epoch + 1;
    while (env.model.fns.size() <= e) env.add_function(4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    env.fw.prepare_reconf();
    started = env.now;
    env.fw.start_reconf();
    env.fw.wait_done(limit, done);
    gd_log::check(done, $sformatf("reconfiguration to epoch %0d did not finish", e));
    if (!done) return;
    $display("reconfiguration to epoch %0d done in %0d cycles", e, env.now - started);

    // Termination: a token on every active output channel whose link is up
    step(50 + 2 * env.links[0].cable_cycles);
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (!env.links[o].link_up) continue;
      for (int v = 0; v < env.model.active_vls; v++)
        gd_log::check(env.sb.chan_epoch[o][v] == int'(e), $sformatf(
                      "port %0d vl%0d got no token of epoch %0d", o, v, e));
    end
  endtask

  // Tests

  task automatic test_smoke();
    logic [31:0] value;
    start_switch(1024, NUM_VLS, 1);
    env.fw.read(REG_ID, value);
    gd_log::check(value == ID_VALUE, $sformatf("ID reads %h", value));
    env.fw.read(REG_BUILD, value);
    gd_log::check(value == {8'(CELLS / 16), 8'(FLIT_BYTES), 8'(NUM_VLS), 8'(NUM_PORTS)},
                  $sformatf("BUILD reads %h", value));
    env.fw.read(REG_LINK_UP, value);
    gd_log::check(value == 32'(ALL_PORTS), $sformatf("LINK_UP reads %h", value));
    traffic(20, MIN_PKT_BYTES, 300, 0);
    for (int p = 0; p < NUM_PORTS; p++) env.sources[p].limit = 4;
    step(2000);
    drain(20000);
    final_checks('0);
    check_no_drops();
    gd_log::check(env.sb.delivered_packets == 4 * NUM_PORTS, $sformatf(
                  "%0d packets delivered, %0d sent", env.sb.delivered_packets, 4 * NUM_PORTS));
  endtask

  task automatic test_uc_random();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.links[p].cable_cycles = $urandom_range(54, 0);
      env.links[p].return_delay = $urandom_range(20, 0);
      env.links[p].ready_low_percent = 30;
      env.links[p].recv_rate = link_rate_fixed(100);
    end
    start_switch(1024, NUM_VLS, 1);
    traffic(60, MIN_PKT_BYTES, 1024 + MIN_PKT_BYTES, 0);
    for (int p = 0; p < NUM_PORTS; p++) env.sources[p].limit = 120;
    step(5000);
    drain(200000);
    final_checks('0);
    check_no_drops();
  endtask

  task automatic test_latency();
    int unsigned count;
    start_switch(1024, NUM_VLS, 1);
    count = 0;
    for (int i = 0; i < 4 * NUM_PORTS; i++) begin
      int unsigned p;
      longint prior;
      p = i % NUM_PORTS;
      prior = env.sb.delivered_packets;
      env.links[p].push(env.make_packet(p, 64 + 64 * (i % 3)));
      for (int n = 0; n < 500 && env.sb.delivered_packets == prior; n++) step(1);
      step(40);
    end
    drain(5000);
    final_checks('0);
    $display("latency: header in to header out, %0d packets, max %0d cycles, mean %0.1f (target 20)",
             env.sb.latency_count, env.sb.latency_max,
             real'(env.sb.latency_sum) / real'(env.sb.latency_count));
    gd_log::check(env.sb.latency_count == 4 * NUM_PORTS, "latency samples missing");
    gd_log::check(env.sb.latency_max <= 20, $sformatf("latency %0d cycles over the target of 20",
                                                      env.sb.latency_max));
  endtask

  task automatic test_perm58();
    int unsigned window;
    real figure;
    longint sent_before[NUM_PORTS];
    longint sent_in;
    start_switch(1024, NUM_VLS, 1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.sources[p].pattern = PATTERN_PERMUTATION;
      env.sources[p].target = (p + 1) % NUM_PORTS;
      env.sources[p].rate = 58 * 1152;
      env.sources[p].min_length = 58;
      env.sources[p].max_length = 58;
      env.sources[p].next_length = 58;
      env.sources[p].queue_cap = 32;
    end
    step(1000);
    window = 3000;
    env.sb.window_start = env.now;
    env.sb.window_end = env.now + longint'(window);
    foreach (sent_before[p]) sent_before[p] = env.links[p].sent_packets;
    step(window);
    sent_in = 0;
    foreach (sent_before[p]) sent_in += env.links[p].sent_packets - sent_before[p];
    $display("permutation: %0d packets entered in the window", sent_in);
    step(200);
    drain(20000);
    final_checks('0);
    // One-flit packets, one per port per cycle: only the packet at each edge of the window
    // may fall outside it
    figure = real'(env.sb.window_packets) / real'(NUM_PORTS * window);
    $display("permutation: 58-byte packets, %0d in %0d cycles on %0d ports, %0.4f packets per port per cycle (target 1, at least %0d packets)",
             env.sb.window_packets, window, NUM_PORTS, figure, NUM_PORTS * (window - 2));
    gd_log::check(env.sb.window_packets >= NUM_PORTS * (window - 2), $sformatf(
                  "permutation rate %0.4f below one per port per cycle", figure));
    for (int o = 0; o < NUM_PORTS; o++) begin
      longint count;
      count = 0;
      for (int v = 0; v < NUM_VLS; v++) count += env.sb.window_vl_packets[o][v];
      gd_log::check(count >= window - 2, $sformatf(
                    "permutation: port %0d carried %0d packets in the window, at least %0d wanted",
                    o, count, window - 2));
    end
    check_no_drops();
  endtask

  task automatic test_uniform90();
    int unsigned window;
    real offered;
    real figure;
    links_at_line_rate(36);
    start_switch(1024, NUM_VLS, 1);
    traffic(90, 276, 276, 0);
    step(1500);
    window = 6000;
    env.sb.window_start = env.now;
    env.sb.window_end = env.now + longint'(window);
    step(window);
    offered = real'(link_rate_fixed(90)) / 1152.0 * real'(window) * real'(NUM_PORTS);
    drain(50000);
    final_checks('0);
    figure = real'(env.sb.window_bytes) / offered;
    $display("uniform: 256-byte payloads at 90%% of 200 Gb/s, accepted %0.4f of offered (target 0.99)",
             figure);
    gd_log::check(figure >= 0.99, $sformatf("accepted %0.4f of offered", figure));
    check_no_drops();
  endtask

  // Fewer active VLs leave the current function's SL-to-VL map pointing at VLs that hold no
  // credit, and an old packet on such a VL never starts. With the ports down and the switch IDLE,
  // fold the map onto the active VLs and swap it in again.
  task automatic narrow_current(int unsigned vls);
    gd_route_fn f;
    f = env.model.fns[env.fw.cur_epoch];
    foreach (f.sl2vl[o, s]) f.sl2vl[o][s] = f.sl2vl[o][s] % vls;
    env.fw.load_function(env.fw.cur_epoch);
    env.fw.write(REG_BANK_SWAP, 1);
    env.fw.cur_bank = ~env.fw.cur_bank;
    env.fw.check_state();
  endtask

  // Reconfiguration under load across MTUs and active VL counts. Each step runs on the VLs it
  // names, or on as many as the reserve rule lets the build hold at its MTU. A step whose MTU
  // leaves no room for one reserve (MTU 4096 on the small build) cannot run at all and is left out.
  task automatic test_reconf();
    int unsigned wanted_mtus[$];
    int unsigned wanted_vls[$];
    int unsigned mtus[$];
    int unsigned vls[$];
    int unsigned points;
    bit done;
    wanted_mtus = '{4096, 256, 1024, 512, 2048, 4096, 1024, 256, 4096};
    wanted_vls = '{1, 2, 3, 4, 5, 6, 7, 8, 8};
    foreach (wanted_mtus[i]) begin
      int unsigned most;
      most = max_vls(wanted_mtus[i]);
      if (most == 0) begin
        $display("reconf: MTU %0d leaves no reserve of one packet in %0d units, step left out",
                 wanted_mtus[i], BUF_UNITS);
        continue;
      end
      mtus.push_back(wanted_mtus[i]);
      vls.push_back((wanted_vls[i] < most) ? wanted_vls[i] : most);
    end
    start_switch(mtus[0], vls[0], 1);
    points = 0;
    for (int i = 0; i < mtus.size(); i++) begin
      if (i > 0 && (mtus[i] != mtus[i-1] || vls[i] != vls[i-1])) begin
        drain(50000);
        env.fw.enable_ports('0);
        wait_links('0, 2000);
        env.model.active_vls = vls[i];
        configure(mtus[i], vls[i]);
        if (vls[i] < vls[i-1]) narrow_current(vls[i]);
        env.sb.reset_channels(env.fw.cur_epoch);
        env.fw.enable_ports(ALL_PORTS);
        wait_links(ALL_PORTS, 2000);
      end
      $display("reconf: epoch %0d, MTU %0d, %0d active VLs", env.fw.cur_epoch + 1, mtus[i],
               vls[i]);
      traffic(50, MIN_PKT_BYTES, mtus[i] + MIN_PKT_BYTES, 10);
      step(1500);
      reconfigure(50000, done);
      if (!done) break;
      step(1500);
      points++;
    end
    gd_log::check(points == mtus.size(), $sformatf("%0d of %0d steps ran", points, mtus.size()));
    drain(50000);
    final_checks('0);
    check_no_drops();
    begin
      logic [31:0] value;
      env.fw.read(REG_CNT_RECONF_DONE, value);
      gd_log::check(value == points, $sformatf("CNT_RECONF_DONE %0d, expected %0d", value, points));
    end
    $display("reconf: %0d reconfigurations under load", points);
    multicast_summary("reconf");
  endtask

  task automatic test_token_delay();
    bit done;
    int unsigned e;
    chmask_t masks[NUM_CH];
    longint worst;
    real sum;
    int unsigned count;
    int unsigned empty;
    int unsigned early;
    links_at_line_rate(36);
    start_switch(1024, NUM_VLS, 1);
    traffic(80, 276, 276, 0);
    step(3000);
    e = env.fw.cur_epoch + 1;
    env.model.dep_masks(env.fw.cur_epoch, masks);
    reconfigure(100000, done);
    step(1000);
    drain(50000);
    final_checks('0);
    worst = 0;
    sum = 0;
    count = 0;
    empty = 0;
    early = 0;
    if (done) begin
      for (int c = 0; c < NUM_CH; c++) begin
        longint ref_t;
        longint delay;
        if (c % NUM_VLS >= env.model.active_vls) continue;
        if (masks[c] == '0) begin
          empty++;
          continue;
        end
        ref_t = 0;
        for (int i = 0; i < NUM_CH; i++) begin
          if (!masks[c][i]) continue;
          if (env.sb.t_old_tail.exists(e) && env.sb.t_old_tail[e][i] > ref_t)
            ref_t = env.sb.t_old_tail[e][i];
          if (env.sb.t_token_in.exists(e) && env.sb.t_token_in[e][i] > ref_t)
            ref_t = env.sb.t_token_in[e][i];
        end
        delay = env.sb.t_token_out[e][c] - ref_t;
        if (delay < 0) early++;
        if (delay > worst) worst = delay;
        sum += real'(delay);
        count++;
      end
    end
    // The reference is the later of the last old tail of a dependent input leaving on any
    // output and the last token of a dependent input arriving, both at the pins. A tail that
    // leaves through a busy output can appear after the token, hence early ones.
    $display("token delay at 80%% load: %0d output channels, max %0d cycles, mean %0.1f (target 16); %0d sent before that reference, %0d with empty masks",
             count, worst, (count > 0) ? sum / real'(count) : 0.0, early, empty);
    gd_log::check(count > 0, "no token delay measured");
    gd_log::check(worst <= 16, $sformatf("token delay %0d cycles over the target of 16", worst));
  endtask

  task automatic test_reset_traffic();
    logic [31:0] value;
    int unsigned n;
    start_switch(1024, NUM_VLS, 1);
    traffic(50, MIN_PKT_BYTES, 600, 10);
    step(2000);

    // Reset in mid-traffic; every packet in the switch is lost
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    in_reset = 1'b1;
    env.traffic_off();
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].discard_queues();
    step(6);
    env.sb.expected.delete();
    env.sb.last_seq.delete();
    foreach (env.sb.no_route[p]) env.sb.no_route[p] = 0;
    step(6);

    // Access in the first cycle after reset: a write held until taken, then a read back
    @(posedge clk);
    rst_n <= 1'b1;
    u_harness.awvalid <= 1'b1;
    u_harness.awaddr <= REG_MTU;
    u_harness.wvalid <= 1'b1;
    u_harness.wdata <= 32'd512;
    u_harness.bready <= 1'b1;
    in_reset = 1'b0;
    n = 0;
    begin
      bit aw_done;
      bit w_done;
      aw_done = 0;
      w_done = 0;
      do begin
        @(posedge clk);
        if (!aw_done && u_harness.awready) begin
          aw_done = 1;
          u_harness.awvalid <= 1'b0;
        end
        if (!w_done && u_harness.wready) begin
          w_done = 1;
          u_harness.wvalid <= 1'b0;
        end
        n++;
      end while (!(aw_done && w_done) && n < 1000);
      gd_log::check(aw_done && w_done, "write after reset not accepted");
      do begin
        @(posedge clk);
        n++;
      end while (!u_harness.bvalid && n < 2000);
      gd_log::check(u_harness.bvalid && u_harness.bresp == 2'b00, "write after reset got no OKAY");
      u_harness.bready <= 1'b0;
    end
    $display("reset: first access after reset accepted after %0d cycles", n);
    env.fw.read(REG_MTU, value);
    gd_log::check(value == 512, $sformatf("MTU reads %0d after the write in the first cycle", value));

    // Bring-up again from epoch 0 and traffic
    env.fw.cur_epoch = 0;
    env.fw.cur_bank = 0;
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].epoch = 0;
    env.sb.reset_channels(0);
    wait_links('0, 100);
    env.fw.wait_init();
    configure(1024, NUM_VLS);
    env.fw.bring_up(ALL_PORTS);
    wait_links(ALL_PORTS, 2000);
    traffic(50, MIN_PKT_BYTES, 600, 10);
    step(3000);
    drain(100000);
    final_checks('0);
    check_no_drops();
  endtask

  task automatic test_mtu_violation();
    int unsigned want[NUM_PORTS];
    start_switch(256, NUM_VLS, 1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      want[p] = 0;
      for (int i = 0; i < 12; i++) begin
        gd_packet k;
        int unsigned length;
        case (i % 4)
          0: length = 277 + $urandom_range(400, 0);
          1: length = 16;
          default: length = $urandom_range(276, MIN_PKT_BYTES);
        endcase
        k = env.make_packet(p, length);
        if (length > 276 || length < MIN_PKT_BYTES) begin
          k.expect_drop = 1;
          want[p]++;
        end
        env.links[p].push(k);
      end
    end
    drain(50000);
    final_checks('0);
    check_causes(CAUSE_MTU, want);
  endtask

  task automatic test_eop(bit late);
    int unsigned want[NUM_PORTS];
    start_switch(1024, NUM_VLS, 1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      want[p] = 0;
      for (int i = 0; i < 12; i++) begin
        gd_packet k;
        k = env.make_packet(p, 3 * FLIT_BYTES + $urandom_range(400, 0));
        if (i % 3 == 0) begin
          if (late) k.extra_flits = $urandom_range(3, 1);
          else k.send_flits = $urandom_range(k.num_flits() - 1, 1);
          want[p]++;
        end
        env.links[p].push(k);
      end
    end
    drain(50000);
    final_checks('0);
    check_causes(late ? CAUSE_LATE_EOP : CAUSE_EARLY_EOP, want);
  endtask

  task automatic test_link_down();
    int unsigned k;
    pmask_t dead;
    k = 1;
    start_switch(1024, NUM_VLS, 1);
    traffic(40, MIN_PKT_BYTES, 600, 10);
    step(1500);
    env.links[k].drop_at_flit = 1;
    env.links[k].drop_at_flit_valid = 1;
    for (int n = 0; n < 5000 && env.links[k].enable; n++) step(1);
    gd_log::check(!env.links[k].enable, "link down was not injected");
    env.links[k].discard_queues();
    env.sb.output_down(k);
    dead = '0;
    dead[k] = 1'b1;
    step(2000);
    drain(100000);
    final_checks(dead);
    begin
      logic [31:0] count;
      env.fw.read_cause(k, CAUSE_LINK_TRUNC, count);
      gd_log::check(count == 1, $sformatf("port %0d LINK_TRUNC count %0d, expected 1", k, count));
    end

    // DEAD_LINK only where the link fell, and at most once for each copy to it that never arrived
    begin
      int unsigned missing;
      logic [31:0] count;
      missing = 0;
      foreach (env.sb.expected[key]) begin
        gd_expect e;
        pmask_t m;
        e = env.sb.expected[key];
        m = env.sb.out_set_of(e);
        if (e.pkt.expect_drop || (e.adaptive && e.got_ports != '0)) continue;
        if (m[k] && !e.got_ports[k]) missing++;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        env.fw.read_cause(p, CAUSE_DEAD_LINK, count);
        if (p == int'(k))
          gd_log::check(count <= missing, $sformatf(
                        "port %0d DEAD_LINK count %0d, more than its %0d copies that never arrived",
                        p, count, missing));
        else
          gd_log::check(count == 0, $sformatf("port %0d DEAD_LINK count %0d, its link stayed up",
                                              p, count));
        if (p == int'(k))
          $display("link_down: port %0d DEAD_LINK %0d, %0d copies to it never arrived", p, count,
                   missing);
      end
    end
  endtask

  // Start tokens from two NICs in one cycle, then a late duplicate from a third
  task automatic test_start_tokens();
    bit done;
    int unsigned e;
    start_switch(1024, NUM_VLS, 2);
    traffic(40, MIN_PKT_BYTES, 600, 10);
    step(1000);
    e = env.fw.cur_epoch + 1;
    env.fw.prepare_reconf();

    // Both senders idle, so the two start tokens reach the switch in one cycle
    for (int p = 0; p < 2; p++) env.sources[p].rate = 0;
    for (int n = 0; n < 20000 && (env.links[0].queued() != 0 || env.links[1].queued() != 0); n++)
      step(1);
    for (int p = 0; p < 2; p++) begin
      gd_log::check(env.links[p].cable_cycles == 0 && env.links[p].queued() == 0,
                    $sformatf("port %0d sender not idle for the start token", p));
      env.links[p].start_queue.push_back(gd_packet::token(KIND_START, '0, epoch_t'(e)));
    end
    env.fw.wait_done(200000, done);
    gd_log::check(done, "start tokens did not start a reconfiguration that finished");
    step(500);
    for (int o = 0; o < NUM_PORTS; o++) begin
      gd_log::check(env.sb.start_epoch[o] == int'(e), $sformatf(
                    "port %0d sent no start token of epoch %0d", o, e));
      for (int v = 0; v < env.model.active_vls; v++)
        gd_log::check(env.sb.chan_epoch[o][v] == int'(e), $sformatf(
                      "port %0d vl%0d got no token of epoch %0d", o, v, e));
    end

    // A neighbour repeats the start of the current epoch: a duplicate, so nothing is sent
    env.links[NUM_PORTS-1].start_queue.push_back(gd_packet::token(KIND_START, '0, epoch_t'(e)));
    step(2000);
    drain(100000);
    final_checks('0);
    check_no_drops();
    begin
      logic [31:0] value;
      env.fw.read(REG_CNT_RECONF_DONE, value);
      gd_log::check(value == 1, $sformatf("CNT_RECONF_DONE %0d, expected 1", value));
      env.fw.read(REG_CNT_START_DUP, value);
      gd_log::check(value == 1, $sformatf("CNT_START_DUP %0d, expected 1", value));
      env.fw.read(REG_CNT_START_STALE, value);
      gd_log::check(value == 0, $sformatf("CNT_START_STALE %0d, expected 0", value));
      env.fw.read(REG_CNT_START_OVERLAP, value);
      gd_log::check(value == 0, $sformatf("CNT_START_OVERLAP %0d, expected 0", value));
    end
  endtask

  // A dependent input goes down in the middle of a reconfiguration and comes back after it
  task automatic test_reconf_link_down();
    bit done;
    int unsigned k;
    int unsigned e;
    k = 2 % NUM_PORTS;
    env.links[k].cable_cycles = 0;
    start_switch(1024, NUM_VLS, 2);
    traffic(50, MIN_PKT_BYTES, 1044, 10);
    step(1500);
    e = env.fw.cur_epoch + 1;
    env.fw.prepare_reconf();
    env.fw.start_reconf();
    step(30);
    env.links[k].enable = 0;
    env.links[k].discard_queues();
    env.sb.output_down(k);
    env.fw.wait_done(200000, done);
    gd_log::check(done, "reconfiguration with an input gone down did not finish");
    step(200);
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (o == k) continue;
      for (int v = 0; v < env.model.active_vls; v++)
        gd_log::check(env.sb.chan_epoch[o][v] == int'(e), $sformatf(
                      "port %0d vl%0d got no token of epoch %0d", o, v, e));
    end

    // Back in service after IDLE, at the new epoch
    env.links[k].epoch = env.fw.cur_epoch;
    env.sb.reset_port(k, env.fw.cur_epoch);
    env.links[k].enable = 1;
    wait_links(ALL_PORTS, 2000);
    env.sb.output_up(k);
    step(2000);
    drain(200000);
    final_checks('0);
  endtask

  // Reroute around a faulty output: old packets for it are dropped or lose that copy, and
  // neither blocks the tokens
  task automatic test_faulty_reconf();
    bit done;
    int unsigned f;
    pmask_t avoid;
    f = 1;
    avoid = '0;
    avoid[f] = 1'b1;
    start_switch(1024, NUM_VLS, 1);
    env.add_function(4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8, avoid);
    traffic(60, MIN_PKT_BYTES, 1044, 10);
    step(1500);
    env.fw.write(REG_FAULTY, 32'(avoid));
    env.sb.output_down(f);
    reconfigure(50000, done);
    step(1500);
    drain(200000);
    env.fw.write(REG_FAULTY, 0);
    final_checks('0);
  endtask

  // Reconfigurations one after another under load, with packets queued across each completion
  task automatic test_reconf_back_to_back();
    bit done;
    logic [31:0] value;
    int unsigned count;
    start_switch(1024, NUM_VLS, 1);
    traffic(70, MIN_PKT_BYTES, 1044, 10);
    step(1500);
    count = 0;
    for (int i = 0; i < 4; i++) begin
      reconfigure(50000, done);
      if (!done) break;
      count++;
      step(100);
    end
    drain(200000);
    final_checks('0);
    check_no_drops();
    env.fw.read(REG_CNT_RECONF_DONE, value);
    gd_log::check(value == count, $sformatf("CNT_RECONF_DONE %0d, expected %0d", value, count));
    $display("reconf_back_to_back: %0d reconfigurations", count);
    multicast_summary("reconf_back_to_back");
  endtask

  `include "gd_tb_cases.svh"
  `include "gd_tb_cases_reconf.svh"
  `include "gd_tb_cases_features.svh"
  `include "gd_tb_cases_rx.svh"
  `include "gd_tb_cases_credit.svh"
  `include "gd_tb_cases_starve.svh"
  `include "gd_tb_cases_stress.svh"
  `include "gd_tb_cases_hold.svh"
  `include "gd_tb_cases_alloc.svh"
  `include "gd_tb_cases_split.svh"
  `include "gd_tb_cases_gaps.svh"
  `include "gd_tb_cases_defects.svh"
  `include "gd_tb_cases_forward.svh"
  `include "gd_tb_cases_handover.svh"

  // Test selection, watchdog and verdict
  initial begin
    int unsigned seed;
    rst_n = 1'b0;
    in_reset = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 1000000;
    gd_log::verbose = $test$plusargs("VERBOSE");
    if (!$value$plusargs("MAX_FAILURES=%d", gd_log::max_failures)) gd_log::max_failures = 50;
    env = new();
    env.sb.loose_function = $test$plusargs("LOOSE");
    $display("TEST %s: %0d ports, %0d-byte flits, %0d cells, %0d VLs", test_name, NUM_PORTS,
             FLIT_BYTES, CELLS, NUM_VLS);
    case (test_name)
      "smoke": test_smoke();
      "uc_random": test_uc_random();
      "latency": test_latency();
      "perm58": test_perm58();
      "uniform90": test_uniform90();
      "reconf": test_reconf();
      "token_delay": test_token_delay();
      "reset_traffic": test_reset_traffic();
      "mtu_violation": test_mtu_violation();
      "eop_early": test_eop(0);
      "eop_late": test_eop(1);
      "link_down": test_link_down();
      "start_tokens": test_start_tokens();
      "reconf_link_down": test_reconf_link_down();
      "faulty_reconf": test_faulty_reconf();
      "reconf_back_to_back": test_reconf_back_to_back();
      "voq_fill": test_voq_fill();
      "traffic_counters": test_traffic_counters();
      "table_unwritten": test_table_unwritten();
      "uc_upper_half": test_uc_upper_half();
      "gate_top_vl": test_gate_top_vl();
      "empty_mask_start": test_empty_mask_start();
      "link_repair": test_link_repair();
      "header_in_flight": test_header_in_flight();
      "vl_after_idle": test_vl_after_idle();
      "loop187": test_loop187();
      "reconf_hoq": test_reconf_hoq();
      "mc_gated": test_mc_gated();
      "late_old": test_late_old();
      "held_across_swap": test_held_across_swap();
      default: begin
        bit found;
        reconf_cases(test_name, found);
        if (!found) run_feature_case(test_name, found);
        if (!found) rx_cases(test_name, found);
        if (!found) credit_cases(test_name, found);
        if (!found) starve_cases(test_name, found);
        if (!found) stress_cases(test_name, found);
        if (!found) hold_cases(test_name, found);
        if (!found) alloc_cases(test_name, found);
        if (!found) split_cases(test_name, found);
        if (!found) gap_cases(test_name, found);
        if (!found) defect_cases(test_name, found);
        if (!found) forward_cases(test_name, found);
        if (!found) handover_cases(test_name, found);
        if (!found) $fatal(1, "TEST %s: unknown test", test_name);
      end
    endcase
    begin
      longint between;
      between = 0;
      foreach (env.links[i]) between += env.links[i].tokens_inside;
      $display("tokens sent between two flits of another packet: %0d", between);
      if (env.sb.adaptive_fixed + env.sb.adaptive_open > 0)
        $display("adaptive packets held to one member: %0d, free among the group: %0d",
                 env.sb.adaptive_fixed, env.sb.adaptive_open);
    end
    if (gd_log::failures == 0 && gd_log::checks > 0)
      $display("TEST %s: PASSED (%0d checks)", test_name, gd_log::checks);
    else
      $fatal(1, "TEST %s: FAILED (%0d of %0d checks)", test_name, gd_log::failures,
             gd_log::checks);
    $finish;
  end

endmodule
