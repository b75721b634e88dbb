// Directed cases of the top-level testbench, included in tb_top

  // Helpers of the directed cases

  function automatic gd_packet directed(int unsigned p, int unsigned length, int unsigned dst,
                                        int unsigned sl, kind_e kind = KIND_UC);
    gd_packet k;
    k = env.make_packet(p, length);
    k.kind = kind;
    k.sl = sl_t'(sl);
    k.vl = vl_t'(env.model.nic_vl(sl));
    k.dst_id = node_t'(dst);
    k.build();
    return k;
  endfunction

  // First destination of function fn that leaves on output o, or -1
  function automatic int dst_to(int unsigned fn, int unsigned o);
    gd_route_fn f;
    f = env.model.fns[fn];
    for (int d = 0; d < f.num_dst; d++) if (f.uc_valid[d] && f.uc_port[d] == o) return d;
    return -1;
  endfunction

  // First SL that function fn maps to VL v on output o, or -1
  function automatic int sl_to(int unsigned fn, int unsigned o, int unsigned v);
    for (int s = 0; s < env.model.sls_used; s++) if (env.model.out_vl(fn, o, s) == v) return s;
    return -1;
  endfunction

  task automatic write_masks(chmask_t masks[NUM_CH]);
    for (int c = 0; c < NUM_CH; c++)
      for (int w = 0; w < (NUM_CH + 31) / 32; w++)
        env.fw.write(dep_mask_addr(c, w), 32'(masks[c] >> (32 * w)));
  endtask

  task automatic zero_masks();
    chmask_t masks[NUM_CH];
    foreach (masks[c]) masks[c] = '0;
    write_masks(masks);
  endtask

  // Outputs a packet has reached so far; none while its NIC still holds it
  function automatic pmask_t got_ports(gd_packet k);
    longint key;
    key = gd_scoreboard::key(k.port, k.seq);
    return env.sb.expected.exists(key) ? env.sb.expected[key].got_ports : '0;
  endfunction

  function automatic longint tail_out(gd_packet k);
    longint key;
    key = gd_scoreboard::key(k.port, k.seq);
    return env.sb.expected.exists(key) ? env.sb.expected[key].t_tail_out : -1;
  endfunction

  task automatic wait_delivered(longint count, int unsigned limit);
    for (int n = 0; n < limit && env.sb.delivered_packets < count; n++) step(1);
  endtask

  task automatic check_active(bit want, string what);
    logic [31:0] s;
    env.fw.read(REG_STATUS, s);
    gd_log::check(s[STATUS_ACTIVE] == want, $sformatf("%s: STATUS %h, ACTIVE expected %0d", what,
                                                      s, want));
  endtask

  // Keep a NIC's queue at depth packets of one destination and SL
  function automatic void keep_fed(int unsigned p, int unsigned depth, int unsigned length,
                                   int unsigned dst, int unsigned sl);
    while (env.links[p].queued() < depth) env.links[p].push(directed(p, length, dst, sl));
  endfunction

  // A port's route results and head cells pile up in voq: back-to-back one-cell packets on one
  // input while its output is stalled, then read out while more keep arriving
  task automatic test_voq_fill();
    int unsigned src;
    int unsigned o;
    int dst;
    int unsigned pushed;
    start_switch(1024, NUM_VLS, 1);
    src = 0;
    o = 1;
    dst = dst_to(0, o);
    gd_log::check(dst >= 0, "no destination on the stalled output");
    if (dst < 0) return;
    pushed = 0;
    for (int r = 0; r < 6; r++) begin
      env.links[o].ready_low_percent = 100;
      for (int i = 0; i < 48; i++) begin
        env.links[src].push(directed(src, 40 + (i % 3) * 8, dst, (i % 4 == 3) ? 1 : 0));
        pushed++;
      end
      for (int j = 2; j < NUM_PORTS; j++)
        for (int i = 0; i < 6; i++) env.links[j].push(directed(j, 58, dst, 0));
      step(200 + 150 * r);
      env.links[o].ready_low_percent = 0;
      for (int i = 0; i < 64; i++) begin
        env.links[src].push(directed(src, MIN_PKT_BYTES + i % 40, dst, 0));
        pushed++;
      end
      step(40 * r);
    end
    drain(50000);

    // Long packets read out of the same buffer while one-cell packets keep arriving
    for (int r = 0; r < 4; r++) begin
      int other;
      other = dst_to(0, (o + 1 + r % 2) % NUM_PORTS);
      env.links[o].ready_low_percent = 100;
      for (int i = 0; i < 4; i++) begin
        env.links[src].push(directed(src, 8 * FLIT_BYTES - r, dst, 1));
        pushed++;
      end
      step(300);
      env.links[o].ready_low_percent = 0;
      for (int i = 0; i < 96; i++) begin
        env.links[src].push(directed(src, MIN_PKT_BYTES + i % 30, (i % 2) ? dst : other, 0));
        pushed++;
      end
      step(400);
    end
    drain(50000);
    final_checks('0);
    check_no_drops();
    gd_log::check(env.sb.delivered_packets == pushed + 6 * 6 * (NUM_PORTS - 2), $sformatf(
                  "%0d packets delivered, %0d sent", env.sb.delivered_packets,
                  pushed + 6 * 6 * (NUM_PORTS - 2)));
  endtask

  // Traffic counters per port and VL against the packets the scoreboard saw
  task automatic read_traffic(output logic [31:0] count[NUM_PORTS][NUM_VLS][4]);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int v = 0; v < NUM_VLS; v++)
        for (int w = 0; w < 4; w++) env.fw.read(traffic_addr(p, v, w), count[p][v][w]);
  endtask

  task automatic test_traffic_counters();
    longint want[NUM_PORTS][NUM_VLS][4];
    logic [31:0] seen[NUM_PORTS][NUM_VLS][4];
    logic [31:0] after[NUM_PORTS][NUM_VLS][4];
    string names[4];
    longint copies;
    bit done;
    names = '{"CNT_PKTS_IN", "CNT_UNITS_IN", "CNT_PKTS_OUT", "CNT_UNITS_OUT"};
    start_switch(1024, NUM_VLS, 2);
    traffic(40, MIN_PKT_BYTES, 600, 10);
    step(3000);
    drain(100000);
    final_checks('0);
    check_no_drops();

    // Model figures
    foreach (want[p, v, w]) want[p][v][w] = 0;
    copies = 0;
    foreach (env.sb.expected[key]) begin
      gd_expect e;
      gd_packet q;
      e = env.sb.expected[key];
      q = e.pkt;
      want[q.port][q.vl][0]++;
      want[q.port][q.vl][1] += units_of(q.length);
      for (int o = 0; o < NUM_PORTS; o++) begin
        int unsigned v;
        if (!e.got_ports[o]) continue;
        v = env.model.out_vl(e.got_fn, o, q.sl);
        want[o][v][2]++;
        want[o][v][3] += units_of(q.length);
        copies++;
      end
    end
    gd_log::check(copies > 100, $sformatf("only %0d copies to count", copies));

    read_traffic(seen);
    foreach (seen[p, v, w])
      gd_log::check(seen[p][v][w] == 32'(want[p][v][w]), $sformatf(
                    "port %0d vl%0d %s %0d, expected %0d", p, v, names[w], seen[p][v][w],
                    want[p][v][w]));

    // Start and reconfiguration tokens leave every port but are not packets sent
    reconfigure(50000, done);
    step(200);
    read_traffic(after);
    foreach (after[p, v, w])
      if (w >= 2)
        gd_log::check(after[p][v][w] == seen[p][v][w], $sformatf(
                      "port %0d vl%0d %s moved from %0d to %0d over a reconfiguration without data",
                      p, v, names[w], seen[p][v][w], after[p][v][w]));
    final_checks('0);
  endtask

  // Entries never written since reset read as zero in both banks, and route nothing
  task automatic read_unwritten(string when);
    logic [31:0] value;
    int unsigned uc_index[2];
    int unsigned mc_index[2];
    uc_index = '{4 * NUM_PORTS, UC_ENTRIES - 1};
    mc_index = '{(MC_GROUPS < 8) ? MC_GROUPS - 1 : 8, MC_GROUPS - 1};
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 2; i++) begin
        env.fw.table_read(TBL_UC, b[0], uc_index[i], value);
        gd_log::check(value == 0, $sformatf("%s: unicast entry %0d of the %s bank reads %h", when,
                                            uc_index[i], b ? "shadow" : "current", value));
        env.fw.table_read(TBL_MC, b[0], mc_index[i], value);
        gd_log::check(value == 0, $sformatf("%s: multicast group %0d of the %s bank reads %h",
                                            when, mc_index[i], b ? "shadow" : "current", value));
      end
    end
  endtask

  task automatic test_table_unwritten();
    int unsigned groups;
    int unsigned want[NUM_PORTS];
    groups = (MC_GROUPS < 8) ? MC_GROUPS - 1 : 8;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, groups);
    reset_dut();
    env.fw.wait_init();
    read_unwritten("after the sweep");
    configure(1024, NUM_VLS);
    env.fw.bring_up(ALL_PORTS);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);
    read_unwritten("after bring-up");

    // Two unicast and two multicast packets per port into unwritten entries, between routed ones
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.links[p].push(directed(p, 100, 4 * NUM_PORTS, 0));
      env.links[p].push(directed(p, 300, (p + 1) % (4 * NUM_PORTS), 1 % NUM_SLS));
      env.links[p].push(directed(p, 64, UC_ENTRIES - 1, 2 % NUM_SLS));
      env.links[p].push(directed(p, 200, groups, 0, KIND_MC));
      env.links[p].push(directed(p, 120, 0, 0, KIND_MC));
      env.links[p].push(directed(p, 80, MC_GROUPS - 1, 3 % NUM_SLS, KIND_MC));
      env.links[p].push(directed(p, 90, p, 0));
    end
    drain(20000);
    final_checks('0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int unsigned unrouted;
      unrouted = 4 + (env.model.fns[0].out_set(KIND_MC, 0, p) == '0);
      gd_log::check(env.sb.no_route[p] == unrouted, $sformatf(
                    "port %0d: model counts %0d packets without route, %0d sent", p,
                    env.sb.no_route[p], unrouted));
    end
    check_no_drops();
  endtask

  // Unicast entries in the upper half of the table, each unlike its lower-half twin
  task automatic test_uc_upper_half();
    gd_route_fn f;
    int unsigned half;
    int unsigned probe[$];
    half = UC_ENTRIES / 2;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, UC_ENTRIES, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];
    for (int d = half; d < UC_ENTRIES; d++) f.uc_port[d] = (f.uc_port[d-half] + 1) % NUM_PORTS;
    f.uc_valid[half + 3] = 1'b0;
    reset_dut();
    env.fw.wait_init();
    configure(1024, NUM_VLS);
    env.fw.bring_up(ALL_PORTS);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);

    probe = '{0, 3, 5, half - 1, half, half + 3, half + 5, UC_ENTRIES - 1};
    foreach (probe[i]) begin
      logic [31:0] value;
      env.fw.table_read(TBL_UC, 1'b0, probe[i], value);
      gd_log::check(value == f.uc_image(probe[i]), $sformatf(
                    "unicast entry %0d reads %h, written %h", probe[i], value,
                    f.uc_image(probe[i])));
    end

    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < 8; i++) begin
        int unsigned d;
        d = (p * 8 + i * 5) % half;
        env.links[p].push(directed(p, 64 + 16 * i, d, i % NUM_SLS));
        env.links[p].push(directed(p, 64 + 16 * i, d + half, i % NUM_SLS));
      end
    foreach (probe[i])
      env.links[i % NUM_PORTS].push(directed(i % NUM_PORTS, 100, probe[i], 0));
    drain(20000);
    final_checks('0);
    gd_log::check(env.sb.no_route.sum() >= 1, "no packet sent to the invalid upper entry");
    check_no_drops();
  endtask

  // A new packet on the top VL of an output channel whose token has gone, while the
  // reconfiguration is held ACTIVE by a port that never sends its tokens
  task automatic test_gate_top_vl();
    int unsigned k;
    int unsigned j;
    int o;
    int dst;
    int sl;
    longint prior;
    bit done;
    start_switch(1024, NUM_VLS, 2);
    k = NUM_PORTS - 1;
    j = 1;
    o = -1;
    for (int c = 0; c < NUM_PORTS && o < 0; c++) begin
      if (c == k || c == j) continue;
      if (dst_to(1, c) >= 0 && sl_to(1, c, NUM_VLS - 1) >= 0) o = c;
    end
    gd_log::check(o >= 0, "function 1 has no route onto the top VL");
    if (o < 0) return;
    dst = dst_to(1, o);
    sl = sl_to(1, o, NUM_VLS - 1);

    env.fw.load_function(1);
    zero_masks();
    env.links[k].answer_start = 0;
    env.fw.start_reconf();
    for (int n = 0; n < 2000 && env.links[j].epoch != 1; n++) step(1);
    step(50);
    gd_log::check(env.sb.chan_epoch[o][NUM_VLS-1] == 1, $sformatf(
                  "port %0d vl%0d sent no token though its mask is empty", o, NUM_VLS - 1));

    prior = env.sb.delivered_packets;
    env.links[j].push(directed(j, 200, dst, sl));
    wait_delivered(prior + 1, 400);
    gd_log::check(env.sb.delivered_packets == prior + 1, $sformatf(
                  "new packet to port %0d vl%0d not delivered after its token", o, NUM_VLS - 1));
    check_active(1, "reconfiguration held by a silent port");

    env.links[k].start_reconf(1);
    env.fw.wait_done(20000, done);
    gd_log::check(done, "reconfiguration did not finish once the tokens came");
    env.links[k].answer_start = 1;
    traffic(30, MIN_PKT_BYTES, 300, 10);
    step(1000);
    drain(50000);
    final_checks('0);
    check_no_drops();
  endtask

  // Every output channel has an empty mask, so each asks for its token in the start cycle; the
  // start token must still lead on every port. Then a NIC starts the next one by a token alone.
  task automatic test_empty_mask_start();
    bit done;
    logic [31:0] value;
    start_switch(1024, NUM_VLS, 3);
    env.fw.load_function(1);
    zero_masks();
    env.fw.start_reconf();
    env.fw.wait_done(20000, done);
    gd_log::check(done, "reconfiguration with empty masks did not finish");
    step(100);
    for (int o = 0; o < NUM_PORTS; o++) begin
      gd_log::check(env.sb.start_epoch[o] == 1, $sformatf("port %0d sent no start token", o));
      for (int v = 0; v < env.model.active_vls; v++)
        gd_log::check(env.sb.chan_epoch[o][v] == 1, $sformatf(
                      "port %0d vl%0d got no token of epoch 1", o, v));
    end

    // A reconfiguration token of epoch 2 from NIC 1, with no start token ahead of it
    env.fw.load_function(2);
    zero_masks();
    env.links[1].start_reconf(2);
    env.fw.wait_done(20000, done);
    gd_log::check(done, "a token of the next epoch while IDLE did not start a reconfiguration");
    step(200);
    for (int o = 0; o < NUM_PORTS; o++) begin
      gd_log::check(env.sb.start_epoch[o] == 2, $sformatf("port %0d sent no start token of epoch 2",
                                                          o));
      for (int v = 0; v < env.model.active_vls; v++)
        gd_log::check(env.sb.chan_epoch[o][v] == 2, $sformatf(
                      "port %0d vl%0d got no token of epoch 2", o, v));
    end
    for (int v = 0; v < env.model.active_vls; v++)
      gd_log::check(env.links[1].token_credit[v], $sformatf(
                    "NIC 1 vl%0d token credit not returned", v));
    env.fw.read(REG_CNT_RECONF_DONE, value);
    gd_log::check(value == 2, $sformatf("CNT_RECONF_DONE %0d, expected 2", value));

    traffic(30, MIN_PKT_BYTES, 300, 10);
    step(1500);
    drain(50000);
    final_checks('0);
    check_no_drops();
  endtask

  // A port is down across a whole reconfiguration, then repaired: its packets must route with
  // the new current bank and leave at once, and count as old in the next reconfiguration
  task automatic test_link_repair();
    int unsigned k;
    int unsigned want[NUM_PORTS];
    int unsigned moved;
    longint prior;
    bit done;
    k = 2 % NUM_PORTS;
    start_switch(1024, NUM_VLS, 3);
    foreach (want[p]) want[p] = 0;

    env.links[k].enable = 0;
    env.links[k].discard_queues();
    env.sb.output_down(k);
    for (int n = 0; n < 200 && env.links[k].link_up; n++) step(1);
    step(50);

    // Packets for the dead port are dropped where they arrived
    for (int p = 0; p < NUM_PORTS; p++) begin
      int d;
      if (p == k) continue;
      d = dst_to(0, k);
      if (d < 0) continue;
      env.links[p].push(directed(p, 150, d, 0));
      want[p]++;
    end
    step(300);

    reconfigure(50000, done);
    if (!done) return;
    check_active(0, "after the reconfiguration");

    env.links[k].epoch = env.fw.cur_epoch;
    env.sb.reset_port(k, env.fw.cur_epoch);
    env.links[k].enable = 1;
    wait_links(ALL_PORTS, 2000);
    env.sb.output_up(k);

    // Every destination once from the repaired port, on an idle switch
    moved = 0;
    prior = env.sb.delivered_packets;
    for (int d = 0; d < env.model.fns[1].num_dst; d++) begin
      if (env.model.fns[0].uc_port[d] != env.model.fns[1].uc_port[d]) moved++;
      if (env.model.fns[1].uc_port[d] == k) continue;
      env.links[k].push(directed(k, 64 + 8 * d, d, d % env.model.sls_used));
      prior++;
    end
    gd_log::check(moved > 0, "functions 0 and 1 route every destination alike");
    wait_delivered(prior, 2000);
    gd_log::check(env.sb.delivered_packets == prior, $sformatf(
                  "%0d packets of the repaired port still in the switch while IDLE",
                  prior - env.sb.delivered_packets));

    // Next reconfiguration with the repaired port in the traffic
    traffic(40, MIN_PKT_BYTES, 600, 10);
    step(1000);
    reconfigure(50000, done);
    step(1000);
    drain(100000);
    final_checks('0);
    check_causes(CAUSE_DEAD_OUT, want);
  endtask

  // An old header enters on port k and k's link falls in the next cycle. Output channel (o, v)
  // depends on k alone, so its token must follow that packet, and a new packet the token.
  task automatic test_header_in_flight();
    int unsigned k;
    int unsigned j;
    int o;
    int unsigned v;
    int old_dst;
    int old_sl;
    int new_dst;
    int new_sl;
    chmask_t masks[NUM_CH];
    gd_packet old_pkt;
    gd_packet new_pkt;
    longint sent_before;
    longint t_old;
    longint t_new;
    longint t_token;
    bit done;
    start_switch(1024, NUM_VLS, 2);
    k = 1;
    j = 3 % NUM_PORTS;
    o = -1;
    for (int c = 0; c < NUM_PORTS && o < 0; c++) begin
      if (c == k || c == j) continue;
      for (int u = 0; u < NUM_VLS && o < 0; u++)
        if (dst_to(0, c) >= 0 && dst_to(1, c) >= 0 && sl_to(0, c, u) >= 0 && sl_to(1, c, u) >= 0)
        begin
          o = c;
          v = u;
        end
    end
    gd_log::check(o >= 0, "no output channel reached under both functions");
    if (o < 0) return;
    old_dst = dst_to(0, o);
    old_sl = sl_to(0, o, v);
    new_dst = dst_to(1, o);
    new_sl = sl_to(1, o, v);

    env.fw.load_function(1);
    foreach (masks[c]) masks[c] = '0;
    for (int u = 0; u < env.model.active_vls; u++) masks[o*NUM_VLS+v][k*NUM_VLS+u] = 1'b1;
    write_masks(masks);
    env.links[k].answer_start = 0;
    env.fw.start_reconf();
    for (int n = 0; n < 2000 && env.links[j].epoch != 1; n++) step(1);
    step(50);

    // The new packet waits for the token
    new_pkt = directed(j, 100, new_dst, new_sl);
    env.links[j].push(new_pkt);
    step(200);
    gd_log::check(env.sb.chan_epoch[o][v] == 0, $sformatf(
                  "port %0d vl%0d token sent before its input was processed", o, v));

    // The old one-flit packet, then the link falls
    old_pkt = directed(k, FLIT_BYTES - 8, old_dst, old_sl);
    sent_before = env.links[k].sent_packets;
    env.links[k].push(old_pkt);
    for (int n = 0; n < 100 && env.links[k].sent_packets == sent_before; n++) step(1);
    env.links[k].enable = 0;
    env.links[k].discard_queues();
    env.sb.output_down(k);

    env.fw.wait_done(20000, done);
    gd_log::check(done, "reconfiguration did not finish after the link fell");
    step(300);
    t_old = tail_out(old_pkt);
    t_new = tail_out(new_pkt);
    t_token = env.sb.t_token_out.exists(1) ? env.sb.t_token_out[1][o*NUM_VLS+v] : -1;
    $display("header_in_flight: port %0d vl%0d, old tail at %0d, token at %0d, new tail at %0d",
             o, v, t_old, t_token, t_new);
    gd_log::check(t_old >= 0 && t_new >= 0, "old or new packet not delivered");
    gd_log::check(t_old < t_token && t_token < t_new, "order on the channel is not old, token, new");

    env.links[k].epoch = env.fw.cur_epoch;
    env.sb.reset_port(k, env.fw.cur_epoch);
    env.links[k].answer_start = 1;
    env.links[k].enable = 1;
    wait_links(ALL_PORTS, 2000);
    env.sb.output_up(k);
    traffic(30, MIN_PKT_BYTES, 300, 10);
    step(1000);
    drain(50000);
    final_checks('0);
    check_no_drops();
  endtask

  // VL0 and then VL1 fill one output from two inputs and go idle; VL2 alone must then reach
  // line rate out of the shared pool
  task automatic test_vl_after_idle();
    int unsigned o;
    int unsigned feeders[2];
    int dst;
    int sls[3];
    int unsigned window;
    real offered;
    real figure;
    links_at_line_rate(36);
    start_switch(MTU_MAX, NUM_VLS, 1);
    feeders = '{1, 2};
    for (int c = NUM_PORTS - 1; c > 2; c--) begin
      o = c;
      dst = dst_to(0, o);
      for (int v = 0; v < 3; v++) sls[v] = sl_to(0, o, v);
      if (dst >= 0 && sls[0] >= 0 && sls[1] >= 0 && sls[2] >= 0) break;
    end
    gd_log::check(dst >= 0 && sls[0] >= 0 && sls[1] >= 0 && sls[2] >= 0,
                  $sformatf("function 0 cannot reach VLs 0 to 2 of port %0d", o));
    if (dst < 0 || sls[0] < 0 || sls[1] < 0 || sls[2] < 0) return;

    for (int v = 0; v < 2; v++) begin
      for (int n = 0; n < 3000; n++) begin
        foreach (feeders[i]) keep_fed(feeders[i], 4, MAX_PKT_BYTES, dst, sls[v]);
        step(1);
      end
      drain(50000);
    end

    window = 12000;
    for (int n = 0; n < 1500; n++) begin
      keep_fed(feeders[0], 4, MAX_PKT_BYTES, dst, sls[2]);
      step(1);
    end
    env.sb.window_start = env.now;
    env.sb.window_end = env.now + longint'(window);
    for (int n = 0; n < window; n++) begin
      keep_fed(feeders[0], 4, MAX_PKT_BYTES, dst, sls[2]);
      step(1);
    end
    offered = real'(link_rate_fixed(100)) / 1152.0 * real'(window);
    drain(50000);
    final_checks('0);
    check_no_drops();
    figure = real'(env.sb.window_bytes) / offered;
    $display("vl_after_idle: port %0d vl2 alone after vl0 and vl1, %0.4f of line rate (target 0.99)",
             o, figure);
    gd_log::check(figure >= 0.99, $sformatf("one VL reached %0.4f of line rate", figure));
  endtask

  // One VL of one-cell packets at one per cycle over a 187-cycle credit loop: cables of 90
  // cycles each way and 5 cycles in the NIC before the return
  task automatic test_loop187();
    int unsigned window;
    real figure;
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.links[p].cable_cycles = 90;
      env.links[p].return_delay = 5;
    end
    env.model.sls_used = 1;
    start_switch(MTU_MAX, NUM_VLS, 1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.sources[p].pattern = PATTERN_PERMUTATION;
      env.sources[p].target = (p + 1) % NUM_PORTS;
      env.sources[p].rate = 58 * 1152;
      env.sources[p].min_length = 58;
      env.sources[p].max_length = 58;
      env.sources[p].next_length = 58;
      env.sources[p].queue_cap = 64;
    end
    step(2000);
    window = 3000;
    env.sb.window_start = env.now;
    env.sb.window_end = env.now + longint'(window);
    step(window + 400);
    drain(50000);
    final_checks('0);
    check_no_drops();
    // One-flit packets, one per port per cycle: only the packet at each edge of the window may
    // fall outside it
    figure = real'(env.sb.window_packets) / real'(NUM_PORTS * window);
    $display("loop187: one VL of 58-byte packets over a 187-cycle credit loop, %0d in %0d cycles on %0d ports, %0.4f packets per port per cycle (target 1, at least %0d packets)",
             env.sb.window_packets, window, NUM_PORTS, figure, NUM_PORTS * (window - 2));
    gd_log::check(env.sb.window_packets >= NUM_PORTS * (window - 2), $sformatf(
                  "loop187: rate %0.4f below one per port per cycle", figure));
    for (int o = 0; o < NUM_PORTS; o++) begin
      longint count;
      count = 0;
      for (int v = 0; v < NUM_VLS; v++) count += env.sb.window_vl_packets[o][v];
      gd_log::check(count >= window - 2, $sformatf(
                    "loop187: port %0d carried %0d packets in the window, at least %0d wanted", o,
                    count, window - 2));
    end
  endtask

  // Reconfiguration near saturation with a head-of-queue lifetime: new packets wait on closed
  // token gates far longer than the lifetime, and none of them may be dropped
  task automatic test_reconf_hoq();
    int unsigned k;
    int unsigned e;
    logic [31:0] s;
    bit done;
    start_switch(1024, NUM_VLS, 2);
    env.fw.write(REG_HOQ_LIMIT, 4);

    // Unicast only, because multicast copies would load the outputs of the full build past
    // line rate, and then credit waits alone outlast the lifetime
    traffic(80, MIN_PKT_BYTES, 600, 0);
    step(2000);
    k = NUM_PORTS - 1;
    e = env.fw.cur_epoch + 1;
    env.fw.prepare_reconf();
    env.links[k].answer_start = 0;
    env.fw.start_reconf();
    step(6000);
    check_active(1, "gates held by a silent port");
    env.links[k].start_reconf(e);
    env.fw.wait_done(100000, done);
    gd_log::check(done, "reconfiguration did not finish once the tokens came");
    env.links[k].answer_start = 1;
    step(1000);
    drain(200000);
    final_checks('0);
    check_no_drops();
  endtask

  // A new multicast head gated on output a waits past its reservation threshold while an old
  // packet for a is held there. It must reserve nothing, so traffic to its other output b
  // flows, and it leaves on both once a has sent its token.
  task automatic test_mc_gated();
    int unsigned k;
    int unsigned j;
    int unsigned a;
    int unsigned b;
    int v;
    int old_dst;
    int old_sl;
    int mc_sl;
    int b_dst;
    chmask_t masks[NUM_CH];
    gd_packet mc;
    longint prior;
    logic [31:0] status;
    bit done;
    k = 0;
    j = 1;
    a = 2;
    b = 3;
    start_switch(1024, NUM_VLS, 2);
    env.model.fns[1].mc_mask[0] = '0;
    env.model.fns[1].mc_mask[0][a] = 1'b1;
    env.model.fns[1].mc_mask[0][b] = 1'b1;
    v = -1;
    for (int u = 0; u < env.model.active_vls && v < 0; u++)
      if (dst_to(0, a) >= 0 && sl_to(0, a, u) >= 0 && sl_to(1, a, u) >= 0) v = u;
    gd_log::check(v >= 0, $sformatf("no VL of port %0d reached under both functions", a));
    if (v < 0) return;
    old_dst = dst_to(0, a);
    old_sl = sl_to(0, a, v);
    mc_sl = sl_to(1, a, v);
    b_dst = dst_to(1, b);

    env.fw.write(REG_WDOG_LIMIT, 20000);
    env.fw.load_function(1);
    foreach (masks[c]) masks[c] = '0;
    for (int u = 0; u < env.model.active_vls; u++) masks[a*NUM_VLS+v][k*NUM_VLS+u] = 1'b1;
    write_masks(masks);

    // The old packet from k is held at output a
    env.links[a].ready_low_percent = 100;
    env.links[k].answer_start = 0;
    env.links[k].push(directed(k, 300, old_dst, old_sl));
    step(100);
    env.fw.start_reconf();
    for (int n = 0; n < 2000 && env.links[j].epoch != 1; n++) step(1);
    step(50);

    // The multicast head waits on a; unicast traffic to b must not be blocked by it
    mc = directed(j, 200, 0, mc_sl, KIND_MC);
    env.links[j].push(mc);
    step(100);
    prior = env.sb.delivered_packets;
    for (int i = 0; i < 12; i++) env.links[j].push(directed(j, 64 + 32 * i, b_dst, i % NUM_SLS));
    wait_delivered(prior + 12, 1000);
    gd_log::check(env.sb.delivered_packets == prior + 12, $sformatf(
                  "%0d of 12 packets to port %0d delivered while the multicast head was gated",
                  env.sb.delivered_packets - prior, b));
    gd_log::check(got_ports(mc) == '0,
                  "multicast packet left before its gate opened");

    // Release a: the old packet, the token of (a, v), then the multicast copies
    env.links[a].ready_low_percent = 0;
    env.links[k].start_reconf(1);
    env.fw.wait_done(20000, done);
    gd_log::check(done, "reconfiguration did not finish");
    env.links[k].answer_start = 1;
    step(300);
    gd_log::check(got_ports(mc)[a] && got_ports(mc)[b], $sformatf(
                  "multicast packet reached %b, expected ports %0d and %0d", got_ports(mc), a, b));
    env.fw.read(REG_IRQ_STATUS, status);
    gd_log::check(!status[IRQ_WATCHDOG], "watchdog expired");
    drain(50000);
    final_checks('0);
    check_no_drops();
  endtask

  // Firmware leaves an input out of a dependency mask: an old packet from that input reaches
  // its output channel after the token, is forwarded and counted as LATE_OLD on the output
  task automatic test_late_old();
    int unsigned k;
    int unsigned j;
    int o;
    int unsigned v;
    int dst;
    int sl;
    int unsigned want[NUM_PORTS];
    gd_packet late;
    bit done;
    k = 1;
    j = 2;
    start_switch(1024, NUM_VLS, 2);
    o = -1;
    for (int c = 0; c < NUM_PORTS && o < 0; c++)
      if (c != k && dst_to(0, c) >= 0) o = c;
    gd_log::check(o >= 0, "function 0 routes nothing away from the silent port");
    if (o < 0) return;
    dst = dst_to(0, o);
    sl = 0;
    v = env.model.out_vl(0, o, sl);

    env.fw.load_function(1);
    zero_masks();
    env.links[k].answer_start = 0;
    env.fw.start_reconf();
    for (int n = 0; n < 2000 && env.sb.chan_epoch[o][v] != 1; n++) step(1);
    gd_log::check(env.sb.chan_epoch[o][v] == 1, $sformatf("port %0d vl%0d sent no token", o, v));

    // The scoreboard holds the channel on its old side for this one packet, because the
    // outcome of the firmware error is to forward it after the token
    env.sb.chan_epoch[o][v] = 0;
    late = directed(k, 120, dst, sl);
    env.links[k].push(late);
    for (int n = 0; n < 500 && got_ports(late) == '0; n++) step(1);
    env.sb.chan_epoch[o][v] = 1;
    gd_log::check(got_ports(late)[o],
                  "late old packet not forwarded");

    env.links[k].start_reconf(1);
    env.fw.wait_done(20000, done);
    gd_log::check(done, "reconfiguration did not finish");
    env.links[k].answer_start = 1;
    drain(20000);
    final_checks('0);
    foreach (want[p]) want[p] = (p == o);
    check_causes(CAUSE_LATE_OLD, want);
  endtask

  // New packets held for credit across the completion of one reconfiguration are old in the
  // next one: the next token on their output channel must follow them
  task automatic test_held_across_swap();
    int unsigned k;
    int unsigned j;
    int o;
    int dst;
    int sl;
    gd_packet burst[$];
    int unsigned held;
    bit done;
    k = 0;
    j = 1;
    start_switch(1024, NUM_VLS, 3);
    o = -1;
    for (int c = 0; c < NUM_PORTS && o < 0; c++)
      if (c != k && c != j && dst_to(1, c) >= 0) o = c;
    dst = dst_to(1, o);
    sl = 1 % NUM_SLS;

    // First reconfiguration held ACTIVE by a silent port, with credit returns from o slowed
    env.fw.load_function(1);
    zero_masks();
    env.links[o].return_delay = 4000;
    env.links[k].answer_start = 0;
    env.fw.start_reconf();
    for (int n = 0; n < 2000 && env.links[j].epoch != 1; n++) step(1);
    step(100);
    for (int i = 0; i < 40; i++) begin
      burst.push_back(directed(j, 200, dst, sl));
      env.links[j].push(burst[$]);
    end
    step(600);
    env.links[k].start_reconf(1);
    env.fw.wait_done(20000, done);
    gd_log::check(done, "first reconfiguration did not finish");
    env.links[k].answer_start = 1;
    env.links[o].return_delay = 2;
    held = 0;
    foreach (burst[i]) if (got_ports(burst[i]) == '0) held++;
    $display("held_across_swap: %0d of %0d new packets to port %0d still held at the swap", held,
             burst.size(), o);
    gd_log::check(held > 0 && held < burst.size(), "the burst was not held across the swap");

    // Second reconfiguration at once
    env.fw.prepare_reconf();
    env.fw.start_reconf();
    env.fw.wait_done(50000, done);
    gd_log::check(done, "second reconfiguration did not finish");
    drain(50000);
    final_checks('0);
    check_no_drops();
  endtask
