// Network testbench: switches wired into a mesh or torus, reconfigured under traffic

`ifndef GD_NET_SWITCHES
`define GD_NET_SWITCHES 16
`endif

module tb_net;
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  import gd_pkg::*;
  import gd_tb_pkg::*;
  import gd_net_pkg::*;

  localparam int unsigned NUM_SW = `GD_NET_SWITCHES;
  localparam int unsigned AXI_ADDR_W = 16;
  localparam int unsigned MTU = 256;
  localparam logic [15:0] REG_STUCK_IN = 16'h0800;
  localparam logic [15:0] REG_STUCK_OUT = 16'h0880;
  localparam int unsigned TAG_BASE = 8;
  localparam realtime PERIOD = 2.778;

  logic clk;
  logic rst_n;

  flit_t   [NUM_PORTS-1:0] rx_flit  [NUM_SW];
  credit_t [NUM_PORTS-1:0] rx_credit[NUM_SW];
  flit_t   [NUM_PORTS-1:0] tx_flit  [NUM_SW];
  logic    [NUM_PORTS-1:0] tx_ready [NUM_SW];
  credit_t [NUM_PORTS-1:0] tx_credit[NUM_SW];
  logic    [NUM_PORTS-1:0] link_up  [NUM_SW];
  logic    [NUM_PORTS-1:0] port_en  [NUM_SW];
  logic                    irq      [NUM_SW];
  event                    ports_tick;
  realtime                 aw_at    [NUM_SW];
  realtime                 w_at     [NUM_SW];

  gd_net        net;
  gd_model      models[NUM_SW];
  gd_scoreboard boards[NUM_SW];
  gd_firmware   firmware[NUM_SW];
  gd_link       hosts[NUM_SW];
  gd_link       stubs[NUM_SW][NEIGHBOUR_PORTS];
  bit           stub_ports;
  bit           ready;

  longint       cycle;
  longint       max_cycles;
  string        scenario;
  string        cases;
  int unsigned  load_percent;
  int unsigned  cable;
  int unsigned  reconf_limit;
  int unsigned  mc_percent;

  // Traffic sources, one per host
  int           budget[NUM_SW];
  int unsigned  next_length[NUM_SW];
  int unsigned  next_seq[NUM_SW];
  bit           traffic_on;
  int unsigned  queue_cap;

  // Switches, each with its host and idle end nodes as link models
  for (genvar g = 0; g < NUM_SW; g++) begin : g_switch
    gd_tb_harness #(
        .AXI_ADDR_W(AXI_ADDR_W),
        .INDEX     (g)
    ) u_harness (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .rx_flit_i  (rx_flit[g]),
        .rx_credit_o(rx_credit[g]),
        .tx_flit_o  (tx_flit[g]),
        .tx_ready_i (tx_ready[g]),
        .tx_credit_i(tx_credit[g]),
        .link_up_i  (link_up[g]),
        .port_en_o  (port_en[g]),
        .irq_o      (irq[g])
    );

    initial begin
      wait (ready);
      u_harness.fw = firmware[g];
      u_harness.attach(HOST, hosts[g]);
      for (int p = 0; p < NEIGHBOUR_PORTS; p++)
        if (stubs[g][p] != null) u_harness.attach(p, stubs[g][p]);
    end

    always @(ports_tick) u_harness.tick(cycle);

    // AW and W handshakes, stamped like the grants with the edge that ends their cycle
    always @(posedge clk) begin
      if (u_harness.awvalid && u_harness.awready) aw_at[g] = $realtime;
      if (u_harness.wvalid && u_harness.wready) w_at[g] = $realtime;
    end
  end

  bind gd_switch gd_net_grant_tap #(
      .W($bits(grant)),
      .N($bits(read_take))
  ) u_grant_tap (
      .clk_i  (clk_i),
      .grant_i(grant),
      .take_i (read_take)
  );

  // Clock of 360 MHz
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    cycle = 0;
    ready = 0;
    traffic_on = 0;
    for (int s = 0; s < NUM_SW; s++) begin
      rx_flit[s] = '0;
      tx_credit[s] = '0;
      tx_ready[s] = '0;
      link_up[s] = '0;
    end
  end

  // Traffic and switch-to-switch links, then the link models of every switch, once per edge
  always @(posedge clk) begin
    cycle = cycle + 1;
    gd_log::cycle = cycle;
    if (ready) begin
      net.now = cycle;
      if (traffic_on) make_traffic();
      for (int s = 0; s < NUM_SW; s++) begin
        if (tx_flit[s][HOST].valid && hosts[s].ready_q) net.deliver(s, tx_flit[s][HOST]);
        free_flow(s);

        // A wire carries flits from s and credits back to s from its far end
        for (int p = 0; p < NEIGHBOUR_PORTS; p++) begin
          gd_net_wire w;
          w = net.wires[s*NEIGHBOUR_PORTS+p];
          if (w == null) continue;
          net.tick_wire(w, port_en[s][p] && port_en[w.to_switch][w.to_port], tx_flit[s][p],
                        rx_credit[w.to_switch][w.to_port]);
          tx_credit[s][p] <= w.drive_credit;
          tx_ready[s][p] <= w.drive_ready;
          link_up[s][p] <= w.up;
          rx_flit[w.to_switch][w.to_port] <= w.drive_flit;
        end
      end
      ->ports_tick;
    end
    if (cycle > max_cycles)
      $fatal(1, "TEST %s: cycle watchdog, no end after %0d cycles", scenario, cycle);
  end

  // The host scoreboard checks order on every flow of a source. Multicast and adaptive packets
  // may pass each other by right, so their flow entry is cleared just before each one reaches
  // it, and the network model checks their order where it holds.
  function automatic void free_flow(int unsigned s);
    flit_t f[$];
    if (hosts[s].flits_to_nic.size() > 0 && hosts[s].flits_to_nic[0].t <= cycle)
      f.push_back(hosts[s].flits_to_nic[0].flit);
    if (tx_flit[s][HOST].valid && hosts[s].ready_q) f.push_back(tx_flit[s][HOST]);
    foreach (f[i]) begin
      hdr_t h;
      h = hdr_t'(f[i].data[HDR_W-1:0]);
      if (!f[i].sop || !(h.kind == KIND_MC || h.kind == KIND_UC && net.adaptive(h.vl))) continue;
      boards[s].last_seq.delete(((int'(h.rsvd3[23:16]) * NUM_VLS + int'(h.vl)) * NUM_PORTS + HOST)
                                * 2 + (h.kind == KIND_MC));
    end
  endfunction

  // Uniform random traffic between hosts as a byte budget per cycle, with a share of multicast
  // to the groups the host belongs to
  function automatic void make_traffic();
    for (int s = 0; s < NUM_SW; s++) begin
      budget[s] += int'(link_rate_fixed(load_percent));
      if (budget[s] > int'(4 * MAX_PKT_BYTES * 1152)) budget[s] = 4 * MAX_PKT_BYTES * 1152;
      while (budget[s] >= int'(next_length[s] * 1152) && hosts[s].queued() < queue_cap &&
             hosts[s].link_up) begin
        if (net.groups_of[s].size() > 0 && $urandom_range(99, 0) < mc_percent)
          inject(s, KIND_MC, net.groups_of[s][$urandom_range(net.groups_of[s].size() - 1, 0)],
                 next_length[s]);
        else inject(s, KIND_UC, $urandom_range(NUM_SW - 2, 0), next_length[s]);
        budget[s] -= int'(next_length[s] * 1152);
        next_length[s] = $urandom_range(MTU + MIN_PKT_BYTES, MIN_PKT_BYTES);
      end
    end
  endfunction

  // The packet is tagged with its source and sequence, and takes the host's epoch as its
  // function. The scoreboard of every destination host expects it. The source's NIC also
  // registers it with its own scoreboard when sent, where nothing reads it back. The tag port
  // starts past the switch ports, because the scoreboard takes it as the arrival port and
  // would strike the host from a multicast mask.
  function automatic void inject(int unsigned s, kind_e kind, int unsigned pick,
                                 int unsigned length);
    gd_packet     p;
    gd_net_record r;
    int unsigned  dst;
    dst = (kind == KIND_UC && pick >= s) ? pick + 1 : pick;
    p = new();
    p.kind = kind;
    p.sl = sl_t'($urandom_range(NUM_SLS - 1, 0));
    p.vl = vl_t'(models[s].nic_vl(p.sl));
    p.flags = 7'($urandom);
    p.dst_id = node_t'(dst);
    p.src_id = node_t'(s);
    p.spare = 4'($urandom);
    p.length = length;
    p.epoch = epoch_t'(hosts[s].epoch);
    p.fn = hosts[s].epoch;
    p.port = s + TAG_BASE;
    p.seq = next_seq[s];
    next_seq[s]++;
    p.build();
    r = new(p, s, dst, cycle);
    net.records[gd_scoreboard::key(p.port, p.seq)] = r;
    if (kind == KIND_MC) begin
      net.plan_copies(r);
      foreach (r.want_host[h]) boards[h].sent(p);
    end else begin
      r.want_host[dst] = 1;
      boards[dst].sent(p);
    end
    hosts[s].push(p);
  endfunction

  task automatic step(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Unicast entries with their adaptive groups, multicast masks and SL-to-VL maps of one
  // function into the shadow bank
  task automatic load_tables(int unsigned s, int unsigned f);
    gd_firmware fw;
    fw = firmware[s];
    for (int d = 0; d < NUM_SW; d++) fw.table_write(TBL_UC, d, net.uc_image[f][s*NUM_SW+d]);
    for (int g = 0; g < net.num_groups; g++)
      fw.table_write(TBL_MC, g, 32'(net.mc_mask[f][s*net.num_groups+g]));
    for (int o = 0; o < NUM_PORTS; o++)
      for (int sl = 0; sl < NUM_SLS; sl++)
        fw.table_write(TBL_SL2VL, o * NUM_SLS + sl, sl % net.active_vls);
  endtask

  // Sweep, configuration, Rold swapped in, ports up
  task automatic bring_up(int unsigned s);
    gd_firmware fw;
    fw = firmware[s];
    fw.wait_init();
    fw.set_config(MTU, net.active_vls, RESERVE_DEFAULT, VL_CAP_DEFAULT);
    fw.write(REG_ADAPTIVE_VLS, 32'(net.adaptive_vls));
    fw.write(REG_WDOG_LIMIT, reconf_limit / 2);
    fw.write(REG_IRQ_ENABLE, IRQ_ALL);
    load_tables(s, 0);
    fw.write(REG_BANK_SWAP, 1);
    fw.cur_bank = ~fw.cur_bank;
    fw.check_state();
    fw.enable_ports((stub_ports || $test$plusargs("ALL_PORTS_EN")) ? pmask_t'('1) :
                                                                   net.used_ports(s));
  endtask

  // Rnew into the shadow bank, and the masks of Rold
  task automatic prepare(int unsigned s);
    load_tables(s, 1);
    for (int c = 0; c < NUM_CH; c++)
      for (int w = 0; w < (NUM_CH + 31) / 32; w++)
        firmware[s].write(dep_mask_addr(c, w), 32'(net.masks[s][c] >> (32 * w)));
  endtask

  function automatic bit all_links_up();
    for (int s = 0; s < NUM_SW; s++) begin
      if (!hosts[s].link_up || !hosts[s].have_pool) return 0;
      for (int p = 0; p < NEIGHBOUR_PORTS; p++)
        if (stubs[s][p] != null && !(stubs[s][p].link_up && stubs[s][p].have_pool)) return 0;
      for (int p = 0; p < NEIGHBOUR_PORTS; p++)
        if (net.wires[s*NEIGHBOUR_PORTS+p] != null)
          if (!net.wires[s*NEIGHBOUR_PORTS+p].have_pool) return 0;
    end
    return 1;
  endfunction

  function automatic bit host_got(longint k, int unsigned h);
    return boards[h].expected.exists(k) && boards[h].expected[k].got_ports == pmask_t'(1 << HOST);
  endfunction

  // Packets with a copy still due, leaving out those the failed link may have taken
  function automatic int unsigned undelivered();
    int unsigned n;
    n = 0;
    foreach (net.records[k]) begin
      gd_net_record r;
      r = net.records[k];
      foreach (r.want_host[h])
        if (!host_got(k, h) && !net.excused(r, h)) begin
          n++;
          break;
        end
    end
    return n;
  endfunction

  function automatic bit network_quiet();
    for (int s = 0; s < NUM_SW; s++) begin
      if (!hosts[s].quiet()) return 0;
      for (int p = 0; p < NEIGHBOUR_PORTS; p++)
        if (stubs[s][p] != null && !stubs[s][p].quiet()) return 0;
      for (int p = 0; p < NEIGHBOUR_PORTS; p++)
        if (net.wires[s*NEIGHBOUR_PORTS+p] != null)
          if (!net.wires[s*NEIGHBOUR_PORTS+p].quiet() ||
              !net.wires[s*NEIGHBOUR_PORTS+p].credits_home())
            return 0;
    end
    return 1;
  endfunction

  task automatic show_stuck();
    for (int s = 0; s < NUM_SW; s++) begin
      logic [31:0] status;
      logic [31:0] stuck_in;
      logic [31:0] stuck_out;
      firmware[s].read(REG_STATUS, status);
      if (!status[STATUS_ACTIVE]) continue;
      firmware[s].read(REG_STUCK_IN, stuck_in);
      firmware[s].read(REG_STUCK_OUT, stuck_out);
      $display("  switch %0d ACTIVE: STUCK_IN %h STUCK_OUT %h", s, stuck_in, stuck_out);
    end
  endtask

  // Delivery, paths, tokens, credits and counters once the network has drained
  task automatic final_checks(longint t_start);
    int unsigned old_count;
    int unsigned new_count;
    int unsigned old_late;
    int unsigned multicast;
    int unsigned lost;
    int unsigned excused;
    int unsigned dead_expected;
    int unsigned early_expected;
    int unsigned counted[NUM_SW][NUM_CAUSES];
    int unsigned dead_port[NUM_SW][NUM_PORTS];
    int unsigned link_port[NUM_SW][NUM_PORTS];
    int unsigned dead_at[int];
    int unsigned mc_copies;
    cause_e lost_cause;
    lost_cause = net.faulty_mode ? CAUSE_FAULTY : CAUSE_DEAD_OUT;
    old_count = 0;
    new_count = 0;
    old_late = 0;
    multicast = 0;
    lost = 0;
    excused = 0;
    dead_expected = 0;
    early_expected = 0;
    mc_copies = 0;

    foreach (net.records[k]) begin
      gd_net_record r;
      bit ok;
      bit late;
      bit links[int];
      r = net.records[k];
      ok = 1;
      late = 0;
      foreach (r.want_host[h]) begin
        if (!host_got(k, h)) begin
          if (net.excused(r, h)) begin
            excused++;
            $display("  %s from %0d, function %0d, copy for host %0d lost to the %s link (at switch %0d port %0d since %0d, %s, %0d flits across, %0d counted)",
                     r.pkt.describe(), r.src, r.fn, h, net.faulty_mode ? "faulty" : "failed",
                     r.at, r.in_port, r.t_at,
                     (r.cut_flits < 0) ? "stopped before it" : "cut on it",
                     (r.cut_flits < 0) ? 0 : r.cut_flits, net.dead_drop(r) >= 0);
            if (net.offered_dead.exists(k))
              $display("    put on the pins toward the failed link at %0d, after it fell",
                       net.offered_dead[k]);
          end else begin
            ok = 0;
          end
          continue;
        end
        if (boards[h].expected[k].t_tail_out > t_start) late = 1;
      end

      // Every link of the copy set crossed, but those past the failed link that it never crossed
      if (r.multicast) begin
        for (int d = 0; d < 2 && r.fn == 0 && net.failed_switch >= 0; d++) begin
          bit hosts[int];
          if (!r.seen_wire.exists(net.failed_wire(d)))
            net.copies_past(r, net.failed_wire(d), hosts, links);
        end
        foreach (r.want_wire[i]) if (!r.seen_wire.exists(i) && !links.exists(i)) ok = 0;
        if (r.seen_wire.size() != r.want_wire.size() && links.size() == 0) ok = 0;
      end else if (host_got(k, r.dst)) begin
        ok &= r.at == r.dst && r.hops == net.path_len[r.fn][r.src*NUM_SW+r.dst];
      end
      early_expected += net.truncated_hops(r);
      mc_copies += net.mc_link_copies(r);
      if (net.dead_drop(r) >= 0) begin
        dead_expected++;
        dead_at[net.dead_drop(r)]++;
      end

      gd_log::checks++;
      if (!ok) begin
        lost++;
        if (lost <= 10)
          $error("%s from %0d of function %0d: hosts %p of %p, links %0d of %0d, at switch %0d after %0d hops of %0d",
                 r.pkt.describe(), r.src, r.fn, r.got_host, r.want_host, r.seen_wire.size(),
                 r.want_wire.size(), r.at, r.hops, net.path_len[r.fn][r.src*NUM_SW+r.dst]);
        continue;
      end
      if (r.multicast) multicast++;
      if (r.fn == 0) begin
        old_count++;
        if (late) old_late++;
      end else begin
        new_count++;
      end
    end
    if (lost > 0) begin
      gd_log::failures++;
      $error("%0d packets lost, duplicated or off their path", lost);
    end
    $display("TEST %s: %0d old packets (%0d delivered after the start), %0d new packets, %0d of them multicast, %0d adaptive detours",
             scenario, old_count, old_late, new_count, multicast, net.detours);
    gd_log::check(old_late > 0 && new_count > 0 && multicast > 0,
                  "no old packet crossed the start, or no new or multicast packet was sent");

    // Exactly one start token and one token per active channel, credits home. The failed link
    // carried its start tokens, and it may have lost tokens in its cable.
    for (int s = 0; s < NUM_SW; s++) begin
      for (int p = 0; p < NEIGHBOUR_PORTS; p++) begin
        gd_net_wire w;
        w = net.wires[s*NEIGHBOUR_PORTS+p];
        if (w == null) continue;
        gd_log::check(w.start_epoch == 1, $sformatf("%s start epoch %0d", w.name(),
                                                    w.start_epoch));
        for (int v = 0; v < NUM_VLS; v++) begin
          int unsigned want;
          want = (v < net.active_vls) ? 1 : 0;
          if (!w.failed)
            gd_log::check(w.token_count[v] == want, $sformatf("%s vl%0d carried %0d tokens",
                                                              w.name(), v, w.token_count[v]));
          gd_log::check(w.out[v] == 0, $sformatf("%s vl%0d holds %0d units after drain",
                                                 w.name(), v, w.out[v]));
          gd_log::check(w.token_credit[v], $sformatf("%s vl%0d token credit not home", w.name(),
                                                     v));
        end
      end
      gd_log::check(boards[s].start_epoch[HOST] == 1, $sformatf(
                    "host %0d start epoch %0d", s, boards[s].start_epoch[HOST]));
      for (int v = 0; v < net.active_vls; v++)
        gd_log::check(boards[s].chan_epoch[HOST][v] == 1, $sformatf(
                      "host %0d vl%0d channel at epoch %0d", s, v,
                      boards[s].chan_epoch[HOST][v]));
      gd_log::check(hosts[s].epoch == 1, $sformatf("host %0d at epoch %0d", s, hosts[s].epoch));
      hosts[s].check_balance();
      for (int p = 0; p < NEIGHBOUR_PORTS; p++) begin
        if (stubs[s][p] == null) continue;
        gd_log::check(boards[s].start_epoch[p] == 1 && stubs[s][p].epoch == 1, $sformatf(
                      "stub %0d.%0d start epoch %0d", s, p, boards[s].start_epoch[p]));
        for (int v = 0; v < net.active_vls; v++)
          gd_log::check(boards[s].chan_epoch[p][v] == 1, $sformatf(
                        "stub %0d.%0d vl%0d channel at epoch %0d", s, p, v,
                        boards[s].chan_epoch[p][v]));
        stubs[s][p].check_balance();
      end
    end

    // One completion per switch, and the drop counters
    for (int s = 0; s < NUM_SW; s++) begin
      fork
        automatic int unsigned k = s;
        begin
          logic [31:0] count;
          firmware[k].read(REG_CNT_RECONF_DONE, count);
          gd_log::check(count == 1, $sformatf("switch %0d CNT_RECONF_DONE %0d", k, count));
          for (int c = 0; c < NUM_CAUSES; c++) begin
            counted[k][c] = 0;
            for (int p = 0; p < NUM_PORTS; p++) begin
              firmware[k].read_cause(p, cause_e'(c), count);
              counted[k][c] += count;
              if (c == int'(lost_cause)) dead_port[k][p] = count;
              if (c == int'(CAUSE_DEAD_LINK)) link_port[k][p] = count;
            end
          end
        end
      join_none
    end
    wait fork;

    // Only the failed link may cost packets: old ones that needed it, each counted where it
    // stopped, as DEAD_OUT on its input before its grant or as DEAD_LINK on the failed port after
    // it, and those it cut, counted as LINK_TRUNC if part of them got across and then as
    // EARLY_EOP by every later switch. A packet cut on the wire is counted as DEAD_LINK by the
    // near switch only if its last flit had not left, and a multicast copy that had other
    // outputs there only if it was granted before the fall. A link marked faulty cuts nothing,
    // so there the old packets that never crossed it are counted as FAULTY, exactly where they
    // stopped, and DEAD_LINK stays at zero.
    begin
      int unsigned dead;
      int unsigned trunc;
      int unsigned early;
      int unsigned dead_limit;
      dead = 0;
      trunc = 0;
      early = 0;
      for (int s = 0; s < NUM_SW; s++)
        for (int c = 0; c < NUM_CAUSES; c++) begin
          if (counted[s][c] != 0)
            $display("  switch %0d counted %0d of %s", s, counted[s][c], cause_e'(c).name());
          if (c == int'(lost_cause)) dead += counted[s][c];
          else if (c == int'(CAUSE_DEAD_LINK) && !net.faulty_mode) dead += counted[s][c];
          else if (c == int'(CAUSE_LINK_TRUNC)) trunc += counted[s][c];
          else if (c == int'(CAUSE_EARLY_EOP)) early += counted[s][c];
          else
            gd_log::check(counted[s][c] == 0, $sformatf("switch %0d cause %s counted %0d", s,
                                                         cause_e'(c).name(), counted[s][c]));
        end
      if (!net.faulty_mode) dead_limit = dead_expected + net.cut_partial + net.cut_whole + mc_copies;
      else dead_limit = dead_expected + net.cut_partial + net.cut_whole;
      $display("TEST %s: %0d copies excused by the %s link, %0d packets cut on it (%0d in part), %0d other multicast copies stopped by it, %s %0d (expected %0d to %0d), LINK_TRUNC %0d, EARLY_EOP %0d",
               scenario, excused, net.faulty_mode ? "faulty" : "failed",
               net.cut_partial + net.cut_whole, net.cut_partial, mc_copies,
               net.faulty_mode ? "FAULTY" : "DEAD_OUT and DEAD_LINK", dead, dead_expected,
               dead_limit, trunc, early);
      for (int s = 0; s < NUM_SW; s++)
        for (int p = 0; p < NUM_PORTS; p++)
          if (link_port[s][p] != 0) begin
            $display("  switch %0d port %0d counted %0d of DEAD_LINK", s, p, link_port[s][p]);
            gd_log::check(p < NEIGHBOUR_PORTS && net.on_failed_link(s * NEIGHBOUR_PORTS + p),
                          $sformatf("switch %0d port %0d counted DEAD_LINK off the failed link",
                                    s, p));
          end
      for (int s = 0; s < NUM_SW; s++)
        for (int p = 0; p < NUM_PORTS; p++)
          if (dead_port[s][p] != (dead_at.exists(s * NUM_PORTS + p) ? dead_at[s*NUM_PORTS+p] : 0)) begin
            $display("  switch %0d port %0d counted %0d of %s, %0d predicted", s, p,
                     dead_port[s][p], lost_cause.name(), dead_at.exists(s * NUM_PORTS + p) ?
                     dead_at[s*NUM_PORTS+p] : 0);
            if (net.faulty_mode) gd_log::check(0, "FAULTY counted on the wrong port");
          end
      if (net.faulty_mode) begin
        gd_log::check(dead_expected > 0, "no old packet reached the faulty link after its mark");
        net.check_faulty_grants(PERIOD);
      end
      gd_log::check(dead >= dead_expected && dead <= dead_limit, $sformatf(
                    "%s counted %0d, expected %0d to %0d",
                    net.faulty_mode ? "FAULTY" : "DEAD_OUT and DEAD_LINK", dead, dead_expected,
                    dead_limit));
      gd_log::check(trunc == net.cut_partial, $sformatf("LINK_TRUNC counted %0d, expected %0d",
                                                        trunc, net.cut_partial));
      gd_log::check(early == early_expected, $sformatf("EARLY_EOP counted %0d, expected %0d",
                                                       early, early_expected));
    end
  endtask

  // Wait until both ends of the failed link are ACTIVE (the start token has crossed it both
  // ways) and a few cycles more
  task automatic wait_link_active(int unsigned delay);
    gd_net_wire there;
    gd_net_wire back;
    there = net.wires[net.failed_wire(0)];
    back = net.wires[net.failed_wire(1)];
    while (!(there.start_epoch == 1 && back.start_epoch == 1)) step(1);
    step(delay);
  endtask

  // Take the failed link down there
  task automatic fail_link(int unsigned delay, output longint t_fail);
    wait_link_active(delay);
    t_fail = cycle;
    net.fail_link();
    $display("[%0d] link %0d.%0d fails, %0d packets in its cable, %0d of them in part across",
             cycle, net.failed_switch, net.failed_port, net.cut_partial + net.cut_whole,
             net.cut_partial);
  endtask

  // Mark the ports of the failed link faulty at both ends instead of taking it down. Old packets
  // that need it are then dropped.
  task automatic mark_faulty(int unsigned delay, output longint t_mark);
    gd_net_wire there;
    gd_net_wire back;
    there = net.wires[net.failed_wire(0)];
    back = net.wires[net.failed_wire(1)];
    wait_link_active(delay);
    t_mark = cycle;
    for (int d = 0; d < 2; d++)
      fork
        automatic gd_net_wire w = d ? back : there;
        begin
          firmware[w.from_switch].write(REG_FAULTY, 32'(1 << w.from_port));
          net.faulty_write[w.from_switch] = (aw_at[w.from_switch] > w_at[w.from_switch]) ?
              aw_at[w.from_switch] : w_at[w.from_switch];
        end
      join_none
    wait fork;
    $display("[%0d] ports %0d.%0d and %0d.%0d marked faulty", cycle, there.from_switch,
             there.from_port, back.from_switch, back.from_port);
  endtask

  initial begin
    longint t_start;
    longint t_done[NUM_SW];
    longint t_last;
    longint t_fail;
    int unsigned fail_delay;
    int unsigned start_switch;
    int unsigned warmup;
    int unsigned after;
    int unsigned n;

    if (!$value$plusargs("SCENARIO=%s", scenario)) $fatal(1, "no +SCENARIO given");
    if (!$value$plusargs("CASES=%s", cases)) cases = "dv/tests/cases";
    if (!$value$plusargs("LOAD=%d", load_percent)) load_percent = 30;
    if (!$value$plusargs("CABLE=%d", cable)) cable = 8;
    if (!$value$plusargs("WARMUP=%d", warmup)) warmup = 2000;
    if (!$value$plusargs("AFTER=%d", after)) after = 2000;
    if (!$value$plusargs("RECONF_LIMIT=%d", reconf_limit)) reconf_limit = 20000;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("MC=%d", mc_percent)) mc_percent = 10;
    if (!$value$plusargs("FAIL_DELAY=%d", fail_delay)) fail_delay = 20;
    queue_cap = 16;
    stub_ports = $test$plusargs("STUB_PORTS");

    net = new();
    net.load({cases, "/net_", scenario, ".hex"}, NUM_SW);
    net.faulty_mode = $test$plusargs("FAULTY");
    if (net.faulty_mode && net.failed_switch < 0) $fatal(1, "+FAULTY needs a scenario with a failed link");
    if (net.faulty_mode)
      for (int d = 0; d < 2; d++)
        grant_watch[net.failed_wire(d) / NEIGHBOUR_PORTS] = pmask_t'(1 << (net.failed_wire(d) % NEIGHBOUR_PORTS));
    if (!$value$plusargs("START=%d", start_switch)) start_switch = $urandom_range(NUM_SW - 1, 0);
    for (int s = 0; s < NUM_SW; s++) begin
      models[s] = new();
      models[s].active_vls = net.active_vls;
      models[s].mtu = MTU;
      models[s].fns.push_back(net.table_of(s, 0));
      models[s].fns.push_back(net.table_of(s, 1));
      boards[s] = new(models[s]);
      firmware[s] = new(models[s], boards[s]);
      hosts[s] = new(HOST, boards[s], models[s]);
      hosts[s].cable_cycles = cable;
      hosts[s].enable = 1;
      budget[s] = 0;
      next_seq[s] = 0;
      next_length[s] = $urandom_range(MTU + MIN_PKT_BYTES, MIN_PKT_BYTES);

      // Idle end nodes on the ports a mesh leaves open, so that every link of a switch is up
      for (int p = 0; p < NEIGHBOUR_PORTS; p++) begin
        stubs[s][p] = null;
        if (!stub_ports || net.neighbour[s][p] >= 0) continue;
        stubs[s][p] = new(p, boards[s], models[s]);
        stubs[s][p].cable_cycles = cable;
        stubs[s][p].enable = 1;
      end
    end
    net.boards = new[NUM_SW];
    foreach (boards[s]) net.boards[s] = boards[s];
    foreach (net.wires[i]) if (net.wires[i] != null) net.wires[i].cable_cycles = cable;
    $display("TEST %s: %0d switches, load %0d%%, %0d%% multicast, cable %0d cycles, start at switch %0d%s",
             scenario, NUM_SW, load_percent, mc_percent, cable, start_switch,
             stub_ports ? ", idle end nodes on open ports" : "");

    // Reset and bring-up of every switch at once
    rst_n = 1'b0;
    ready = 1;
    step(8);
    rst_n <= 1'b1;
    step(2);
    for (int s = 0; s < NUM_SW; s++)
      fork
        automatic int unsigned k = s;
        bring_up(k);
      join_none
    wait fork;
    n = 0;
    while (!all_links_up() && n < 5000) begin
      step(1);
      n++;
    end
    gd_log::check(all_links_up(), "links not all up after bring-up");
    $display("[%0d] links up", cycle);

    // Traffic under Rold, then Rnew and the masks loaded under traffic
    traffic_on = 1;
    step(warmup);
    for (int s = 0; s < NUM_SW; s++)
      fork
        automatic int unsigned k = s;
        prepare(k);
      join_none
    wait fork;
    step(warmup / 2);

    // Start at one switch, and the start tokens reach the rest
    t_start = cycle;
    $display("[%0d] RECONF_START at switch %0d", cycle, start_switch);
    firmware[start_switch].start_reconf();
    t_fail = -1;
    if (net.failed_switch >= 0)
      fork
        if (net.faulty_mode) mark_faulty(fail_delay, t_fail);
        else fail_link(fail_delay, t_fail);
      join_none
    for (int s = 0; s < NUM_SW; s++)
      fork
        automatic int unsigned k = s;
        begin
          bit done;
          firmware[k].wait_done(reconf_limit, done);
          gd_log::check(done, $sformatf("switch %0d no RECONF_DONE within %0d cycles", k,
                                        reconf_limit));
          t_done[k] = done ? cycle : -1;
        end
      join_none
    wait fork;
    t_last = t_start;
    n = 0;
    for (int s = 0; s < NUM_SW; s++) begin
      if (t_done[s] > t_last) t_last = t_done[s];
      if (t_done[s] < 0) n++;
    end
    if (n > 0) begin
      show_stuck();
      $fatal(1, "TEST %s: FAILED, %0d switches did not complete the reconfiguration (%0d of %0d checks failed)",
             scenario, n, gd_log::failures, gd_log::checks);
    end
    $display("[%0d] RECONF_DONE on every switch, %0d cycles after the start", cycle,
             t_last - t_start);
    if (net.failed_switch >= 0) begin
      int unsigned far;
      far = net.neighbour[net.failed_switch][net.failed_port];
      gd_log::check(t_fail >= 0 && t_done[net.failed_switch] > t_fail && t_done[far] > t_fail,
                    $sformatf("link %s at %0d, not while switches %0d and %0d were ACTIVE",
                              net.faulty_mode ? "marked faulty" : "fell", t_fail,
                              net.failed_switch, far));
    end

    // More traffic under Rnew, then drain
    step(after);
    traffic_on = 0;
    n = 0;
    while (n < 100000 && !(network_quiet() && undelivered() == 0)) begin
      step(64);
      n += 64;
    end
    gd_log::check(network_quiet() && undelivered() == 0, $sformatf(
                  "network did not drain, %0d packets undelivered", undelivered()));
    $display("[%0d] drained, %0d packets injected", cycle, net.records.num());
    final_checks(t_start);

    if (gd_log::failures > 0)
      $fatal(1, "TEST %s: FAILED (%0d of %0d checks)", scenario, gd_log::failures,
             gd_log::checks);
    $display("TEST %s: PASSED (%0d checks)", scenario, gd_log::checks);
    $finish;
  end
endmodule
