// Directed cases of BANK_SWAP on an empty switch, adaptive members that cannot carry a packet,
// multicast copies lost at the grant, bank selects across a bank change and token returns across
// link sessions, included in tb_top

  localparam int unsigned STATUS_EMPTY_BIT = 5;

  // Helpers

  task automatic swap_refused(string what);
    logic [31:0] status;
    env.fw.write(REG_BANK_SWAP, 1, 2'b10);
    env.fw.read(REG_STATUS, status);
    gd_log::check(status[STATUS_CUR_BANK] == env.fw.cur_bank, $sformatf(
                  "%s: BANK_SWAP refused but STATUS %h shows bank %0d, expected %0d", what, status,
                  status[STATUS_CUR_BANK], env.fw.cur_bank));
    $display("bank_swap: %s, refused with STATUS %h", what, status);
  endtask

  // First destination whose unicast port differs between functions a and b, from index from on
  function automatic int moved_dst(int unsigned a, int unsigned b, int unsigned from);
    gd_route_fn fa;
    gd_route_fn fb;
    fa = env.model.fns[a];
    fb = env.model.fns[b];
    for (int d = from; d < fa.num_dst && d < fb.num_dst; d++)
      if (fa.uc_valid[d] && fb.uc_valid[d] && fa.uc_port[d] != fb.uc_port[d]) return d;
    return -1;
  endfunction

  // One packet from p to d on VL v, which must leave on port want alone
  task automatic route_one(int unsigned p, int unsigned d, int unsigned v, int unsigned want,
                           string what);
    gd_packet k;
    k = directed(p, 128, d, v);
    env.links[p].push(k);
    for (int n = 0; n < 3000 && got_ports(k) == '0; n++) step(1);
    step(20);
    gd_log::check(got_ports(k) == pmask_t'(1) << want, $sformatf(
                  "%s: packet from port %0d vl%0d to destination %0d left on %b, expected port %0d",
                  what, p, v, d, got_ports(k), want));
  endtask

  // The NIC has handed the packet to the switch
  function automatic bit entered(gd_packet k);
    return env.sb.expected.exists(gd_scoreboard::key(k.port, k.seq));
  endfunction

  // Adaptive packet on VL0 whose member waits for credit: it is chosen while the figures hold,
  // then the member's credit comes back and the packet must leave there
  task automatic adaptive_held(int unsigned src, int unsigned dst, int unsigned want,
                               int unsigned held, string what);
    gd_packet k;
    longint prior;
    k = directed(src, 200, dst, 0);
    prior = env.sb.adaptive_fixed;
    env.links[src].push(k);
    step(200);
    env.sb.figures_given = 0;
    release_credit(held);
    for (int n = 0; n < 20000 && got_ports(k) == '0; n++) step(1);
    gd_log::check(got_ports(k) == pmask_t'(1) << want, $sformatf(
                  "%s: adaptive packet to destination %0d left on %b, expected port %0d", what, dst,
                  got_ports(k), want));
    gd_log::check(env.sb.adaptive_fixed == prior + 1, $sformatf(
                  "%s: the scoreboard did not take the occupancy as known", what));
    $display("adaptive_member: %s, destination %0d left on %b, expected port %0d", what, dst,
             got_ports(k), want);
    step(200);
  endtask

  // BANK_SWAP

  // A swap with every port enabled, and with one, is refused and leaves the banks alone. Traffic
  // afterwards still routes by function 0 while function 1 waits in the shadow bank.
  task automatic test_bank_swap_ports();
    int unsigned last;
    last = NUM_PORTS - 1;
    start_switch(1024, NUM_VLS, 2);
    env.fw.load_function(1);
    swap_refused("every port enabled");

    env.fw.enable_ports(pmask_t'(1) << last);
    wait_links(pmask_t'(1) << last, 2000);
    swap_refused($sformatf("port %0d enabled alone", last));
    env.fw.enable_ports(ALL_PORTS);
    wait_links(ALL_PORTS, 2000);

    traffic(40, MIN_PKT_BYTES, 1044, 10);
    step(3000);
    drain(50000);
    final_checks('0);
    check_no_drops();
  endtask

  // Packets of input j wait for output o, whose receiver returns no credit. PORT_EN is cleared
  // while the link layer keeps every link up for a while, so the swap meets a switch that still
  // holds packets and must be refused. Once the links are down, the packets for o are dropped at
  // the head and STATUS.EMPTY sets, and then the swap is taken. Traffic then routes by function 1.
  task automatic test_bank_swap_empty();
    int unsigned j;
    int unsigned o;
    int unsigned count;
    int unsigned stuck;
    int unsigned keep_delay;
    int unsigned polls;
    int unsigned want[NUM_PORTS];
    int dst;
    int moved;
    logic [31:0] status;
    gd_packet held[$];
    j = 0;
    o = 1;
    start_switch(1024, NUM_VLS, 2);
    dst = dst_to(0, o);
    gd_log::check(dst >= 0, $sformatf("function 0 reaches port %0d from no destination", o));
    if (dst < 0) return;
    env.fw.load_function(1);

    // Packets of j held for o
    keep_delay = env.links[o].return_delay;
    env.links[o].return_delay = 1 << 30;
    count = BUF_UNITS / units_of(256) + 8;
    for (int i = 0; i < count; i++) begin
      held.push_back(directed(j, 256, dst, 1));
      env.links[j].push(held[$]);
    end
    step(4 * BUF_UNITS + 500);
    env.links[j].discard_queues();
    step(100);
    stuck = 0;
    foreach (held[i]) if (entered(held[i]) && got_ports(held[i]) == '0) stuck++;
    gd_log::check(stuck > 0 && env.links[j].queued() == 0, $sformatf(
                  "%0d packets of input %0d wait in the switch, %0d in the NIC", stuck, j,
                  env.links[j].queued()));

    // Ports off with the links still up
    foreach (env.links[p]) env.links[p].fall_delay = 2000;
    for (int p = 0; p < NUM_PORTS; p++) env.sb.output_down(p);
    env.fw.enable_ports('0);
    for (int i = 0; i < 3; i++) begin
      step(100);
      gd_log::check(env.links[o].link_up, "the link of the held output fell before the swap");
      swap_refused($sformatf("PORT_EN clear, links up, %0d packets held", stuck));
      env.fw.read(REG_STATUS, status);
      gd_log::check(!status[STATUS_EMPTY_BIT], $sformatf(
                    "STATUS %h shows the switch empty with %0d packets held", status, stuck));
    end

    // Links down, the held packets are dropped, and the switch empties
    wait_links('0, 4000);
    polls = 0;
    do begin
      env.fw.read(REG_STATUS, status);
      polls++;
      if (!status[STATUS_EMPTY_BIT]) step(16);
    end while (!status[STATUS_EMPTY_BIT] && polls < 1000);
    gd_log::check(status[STATUS_EMPTY_BIT], $sformatf(
                  "STATUS %h: the switch did not show empty after its links fell", status));
    env.fw.write(REG_BANK_SWAP, 1);
    env.fw.cur_bank = ~env.fw.cur_bank;
    env.fw.write(REG_EPOCH, 1);
    env.fw.cur_epoch = 1;
    env.fw.check_state();

    // Back up under function 1
    env.model.current_fn = 1;
    env.sb.reset_channels(1);
    foreach (env.links[p]) begin
      env.links[p].fall_delay = 0;
      env.links[p].epoch = 1;
    end
    env.links[o].return_delay = keep_delay;
    for (int p = 0; p < NUM_PORTS; p++) env.sb.output_up(p);
    env.fw.enable_ports(ALL_PORTS);
    wait_links(ALL_PORTS, 2000);
    moved = moved_dst(0, 1, 0);
    gd_log::check(moved >= 0, "functions 0 and 1 route every destination alike");
    if (moved >= 0)
      for (int p = 0; p < NUM_PORTS; p++)
        route_one(p, moved, p % env.model.active_vls, env.model.fns[1].uc_port[moved],
                  "after the swap");
    traffic(40, MIN_PKT_BYTES, 1044, 10);
    step(3000);
    drain(50000);
    final_checks('0);
    foreach (want[p]) want[p] = (p == j) ? stuck : 0;
    check_causes(CAUSE_DEAD_OUT, want);
    $display("bank_swap_empty: %0d packets of port %0d dropped at the head, swap taken after %0d polls",
             stuck, j, polls);
  endtask

  // Adaptive members

  // Destination 0 has an idle faulty member f in slot 0 beside a healthy member h, and
  // destination 2 the same two the other way round. Old packets must take h, first in a quiet
  // switch, then while input 2 holds a ready head for h, which puts h at figure 1 against f's 0.
  task automatic test_adaptive_faulty_member();
    int unsigned src;
    int unsigned f;
    int unsigned h;
    int unsigned holder;
    int unsigned fill;
    gd_route_fn fn;
    src = 0;
    h = 1;
    holder = 2;
    f = NUM_PORTS - 1;
    fill = 1;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    fn = env.model.fns[0];
    fn.uc_port[0] = h;
    fn.set_group(0, '{f, h});
    fn.uc_port[2] = f;
    fn.set_group(2, '{h, f});
    fn.uc_port[fill] = h;
    fn.set_group(fill, '{h});
    start_prepared(1024, NUM_VLS);
    set_adaptive(vmask_t'(1));
    set_faulty(pmask_t'(1) << f);
    step(200);

    adaptive_one(src, 0, h, "quiet, faulty f in slot 0");
    adaptive_one(src, 2, h, "quiet, faulty f in slot 1");

    hold_head(holder, h, fill);
    env.sb.given_figure[h] = 1;
    env.sb.figures_given = 1;
    adaptive_held(src, 0, h, h, "idle faulty f in slot 0, h at 1");
    hold_head(holder, h, fill);
    env.sb.given_figure[h] = 1;
    env.sb.figures_given = 1;
    adaptive_held(src, 2, h, h, "idle faulty f in slot 1, h at 1");

    set_faulty('0);
    drain(100000);
    final_checks('0);
    check_no_drops();
  endtask

  // Destination 0 has a dead member d in slot 0 and a busy member b, for which four inputs hold
  // ready heads, so both stand at figure 3. The packet must take b.
  task automatic test_adaptive_dead_member();
    int unsigned src;
    int unsigned d;
    int unsigned b;
    int unsigned fill;
    int unsigned holders[4];
    gd_route_fn fn;
    if (NUM_PORTS < 7) $fatal(1, "TEST %s: FAILED, the case needs 7 ports, the build has %0d",
                              test_name, NUM_PORTS);
    src = 0;
    d = 1;
    b = 2;
    holders = '{3, 4, 5, 6};
    fill = 1;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    fn = env.model.fns[0];
    fn.uc_port[0] = b;
    fn.set_group(0, '{d, b});
    fn.uc_port[fill] = b;
    fn.set_group(fill, '{b});
    start_prepared(1024, NUM_VLS);
    set_adaptive(vmask_t'(1));
    bounce_wait(d, 0);
    env.sb.output_down(d);
    step(200);

    adaptive_one(src, 0, b, "quiet, dead d in slot 0");

    hold_head(holders[0], b, fill);
    for (int i = 1; i < 4; i++) begin
      gd_packet k[2];
      foreach (k[n]) begin
        k[n] = directed(holders[i], 256, fill, 1);
        env.links[holders[i]].push(k[n]);
      end
      step(300);
      gd_log::check(got_ports(k[1]) == '0, $sformatf(
                    "input %0d holds no head for port %0d", holders[i], b));
    end
    env.sb.given_figure[b] = 3;
    env.sb.given_figure[d] = 3;
    env.sb.figures_given = 1;
    adaptive_held(src, 0, b, b, "dead d in slot 0 at 3, b at 3");

    bounce_wait(d, 1);
    env.sb.output_up(d);
    drain(100000);
    final_checks('0);
    check_no_drops();
  endtask

  // Multicast copies

  // Input s sends multicast packets to groups {a, b} and {a, b, c} while a's receiver returns no
  // credit, so the later ones wait at the head. b's link falls and stays down until a's credit is
  // back and the waiting packets are granted. Every copy is accounted for: it arrived, or it is
  // one of the copies for b that were in the set at arrival and found b down at the grant, each
  // counted once as DEAD_LINK at b. Every other cause stays at zero.
  task automatic test_mc_trim_dead();
    int unsigned s;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned count;
    int unsigned waiting;
    int unsigned keep_delay;
    int unsigned lost[NUM_PORTS];
    gd_route_fn fn;
    gd_packet sent[$];
    s = 0;
    a = 1;
    b = 2;
    c = 3;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    fn = env.model.fns[0];
    fn.mc_mask[0] = (pmask_t'(1) << a) | (pmask_t'(1) << b);
    fn.mc_mask[1] = fn.mc_mask[0] | (pmask_t'(1) << c);
    start_prepared(1024, NUM_VLS);

    keep_delay = env.links[a].return_delay;
    env.links[a].return_delay = 1 << 30;
    count = BUF_UNITS / units_of(256) + 8;
    for (int i = 0; i < count; i++) begin
      sent.push_back(directed(s, 256, i % 2, 0, KIND_MC));
      env.links[s].push(sent[$]);
    end
    step(4 * BUF_UNITS + 500);

    // Packets still in the NIC are withdrawn, so that every packet of the case arrives before b
    // falls and b is in the set of each at arrival
    env.links[s].discard_queues();
    step(100);
    waiting = 0;
    foreach (sent[i]) begin
      pmask_t m;
      if (!entered(sent[i])) continue;
      m = fn.out_set(KIND_MC, sent[i].dst_id, s);
      if (got_ports(sent[i]) == '0) waiting++;
      else
        gd_log::check(got_ports(sent[i]) == m, $sformatf("%s left on %b of %b before the fall",
                                                         sent[i].describe(), got_ports(sent[i]),
                                                         m));
    end
    gd_log::check(waiting > 0 && env.links[s].queued() == 0, $sformatf(
                  "%0d multicast packets wait in the switch, %0d in the NIC", waiting,
                  env.links[s].queued()));

    // b down through the grants
    bounce_wait(b, 0);
    env.sb.output_down(b);
    step(200);
    env.links[a].return_delay = keep_delay;
    release_credit(a);
    for (int n = 0; n < 50000; n += 16) begin
      bit all;
      all = 1;
      foreach (sent[i]) if (entered(sent[i]) && !got_ports(sent[i])[a]) all = 0;
      if (all) break;
      step(16);
    end
    step(200);
    bounce_wait(b, 1);
    env.sb.output_up(b);
    drain(50000);
    final_checks('0);

    // Every copy of every packet
    foreach (lost[o]) lost[o] = 0;
    foreach (sent[i]) begin
      pmask_t m;
      if (!entered(sent[i])) continue;
      m = fn.out_set(KIND_MC, sent[i].dst_id, s);
      for (int o = 0; o < NUM_PORTS; o++) if (m[o] && !got_ports(sent[i])[o]) lost[o]++;
    end
    gd_log::check(lost[b] == waiting && lost[a] == 0 && lost[c] == 0, $sformatf(
                  "copies lost: %0d at a, %0d at b, %0d at c; expected only the %0d waiting at b",
                  lost[a], lost[b], lost[c], waiting));
    check_causes(cause_e'(DEAD_LINK_CAUSE), lost);
    $display("mc_trim_dead: %0d packets, %0d waited through the fall of port %0d, copies lost %p",
             count, waiting, b, lost);
  endtask

  // Bank selects across a bank change

  // After the bring-up swap, one packet on every input channel to a destination of function 0.
  // Then input k is down through a whole reconfiguration and comes back afterwards, and its
  // packets on every active VL must route by function 1.
  task automatic test_bank_select_swap();
    int unsigned k;
    int unsigned checked;
    bit done;
    gd_route_fn f0;
    k = 1;
    start_switch(1024, NUM_VLS, 2);
    f0 = env.model.fns[0];
    for (int p = 0; p < NUM_PORTS; p++)
      for (int v = 0; v < env.model.active_vls; v++) begin
        int unsigned d;
        d = (p * 7 + v) % f0.num_dst;
        route_one(p, d, v, f0.uc_port[d], "after the bring-up swap");
      end

    // k down through the reconfiguration
    bounce_wait(k, 0);
    env.links[k].discard_queues();
    env.sb.output_down(k);
    reconfigure(50000, done);
    if (!done) return;
    step(500);
    env.links[k].epoch = env.fw.cur_epoch;
    env.sb.reset_port(k, env.fw.cur_epoch);
    env.links[k].enable = 1;
    wait_links(ALL_PORTS, 2000);
    env.sb.output_up(k);

    checked = 0;
    for (int v = 0; v < env.model.active_vls; v++) begin
      int d;
      d = moved_dst(0, 1, v);
      if (d < 0) d = moved_dst(0, 1, 0);
      if (d < 0) break;
      route_one(k, d, v, env.model.fns[1].uc_port[d], $sformatf(
                "input %0d down through the reconfiguration", k));
      checked++;
    end
    gd_log::check(checked == env.model.active_vls, $sformatf(
                  "%0d of %0d VLs of input %0d checked on a destination that moved", checked,
                  env.model.active_vls, k));
    traffic(40, MIN_PKT_BYTES, 1044, 10);
    step(3000);
    drain(50000);
    final_checks('0);
    check_no_drops();
  endtask

  // Token returns across link sessions

  // On an empty switch, NIC k sends a token that is discarded as TOKEN_EPOCH, and its link falls
  // d cycles later, for every d up to two past the return, and is down for 1 to 3 cycles. With
  // nothing buffered the switch leaves its down state at once, so the return of a token that
  // arrived before the fall is asked for in the new session and must not be sent. A return made
  // before the fall is the only one. A reconfiguration and traffic then run over the link.
  task automatic test_token_owed_fall();
    int unsigned k;
    int unsigned v;
    int unsigned c;
    int unsigned prior;
    int latency;
    longint t_in;
    bit done;
    k = 1;
    v = NUM_VLS - 1;
    start_switch(1024, NUM_VLS, 2);
    env.links[k].up_delay = 1;
    c = env.fw.cur_epoch;

    prior = env.links[k].token_returns[v];
    send_token(k, v, c + 2, t_in);
    env.sb.want_cause[k][CAUSE_TOKEN_EPOCH]++;
    wait_token_return(k, v, prior + 1, 500);
    latency = (env.links[k].token_returns[v] > prior) ?
        int'(env.links[k].t_token_return[v] - t_in) : -1;
    gd_log::check(latency > 0, "no token return for the discarded token");
    if (latency <= 0) return;
    $display("token_owed_fall: return %0d cycles after the discarded token arrived", latency);
    step(100);

    for (int down = 1; down <= 3; down++) begin
      for (int d = 1; d <= latency + 2; d++) begin
        int unsigned got;
        prior = env.links[k].token_returns[v];
        send_token(k, v, (d % 2 == 1) ? c + 2 : c, t_in);
        if (t_in < 0) return;
        env.sb.want_cause[k][CAUSE_TOKEN_EPOCH]++;

        // link_up_i low from cycle t_in + d
        step(d - 1);
        env.links[k].enable = 0;
        step(down);
        env.links[k].enable = 1;
        wait_up_with_pool(k, 2000);
        step(200);
        got = env.links[k].token_returns[v] - prior;
        gd_log::check(got == ((d > latency) ? 1 : 0), $sformatf(
                      "fall %0d cycles after the token, down %0d: %0d token returns, expected %0d",
                      d, down, got, (d > latency) ? 1 : 0));
        gd_log::check(env.links[k].token_credit[v], $sformatf(
                      "fall %0d cycles after the token, down %0d: NIC %0d lacks its vl%0d token credit",
                      d, down, k, v));
        env.links[k].check_balance();
      end
    end
    $display("token_owed_fall: %0d falls of port %0d", env.links[k].falls, k);

    traffic(30, MIN_PKT_BYTES, 600, 10);
    step(1000);
    reconfigure(50000, done);
    step(500);
    drain(50000);
    final_checks('0);
    check_model_causes();
  endtask

  // Table ports past NUM_PORTS

  // At a reduced build, unicast entries whose 4-bit port fields name ports the build lacks. Each
  // reads back as written. Entry 50 has slots {5, 1}, so on the adaptive VL 0 it takes port 1,
  // the only real slot, and on VL 1 its primary port 0. Entry 52 names port 1 with a GROUP0 of 7
  // and carries VL 1 packets to port 1. Entry 54 has primary port 6 and entry 56 only slots past
  // NUM_PORTS, so their packets are dropped as NO_ROUTE on port 2.
  task automatic test_uc_port_past();
    int unsigned src;
    int unsigned want[NUM_PORTS];
    int unsigned entries[4];
    logic [31:0] images[4];
    logic [31:0] image;
    gd_route_fn fn;
    gd_packet lost[2];
    if (NUM_PORTS > 6) $fatal(1, "TEST %s: FAILED, the case needs a build of 6 ports or fewer",
                              test_name);
    src = 2;
    entries = '{50, 52, 54, 56};
    images = '{32'h0001_5101, 32'h0000_7011, 32'h0000_0061, 32'h0007_6101};
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 64, (MC_GROUPS < 8) ? MC_GROUPS : 8);

    // What the model can say of these entries
    fn = env.model.fns[0];
    fn.uc_port[50] = 0;
    fn.set_group(50, '{1});
    fn.uc_port[52] = 1;
    fn.group_size[52] = 0;
    fn.uc_valid[54] = 0;
    fn.uc_valid[56] = 0;

    // Bring-up with the raw images in the bank
    reset_dut();
    env.fw.wait_init();
    configure(1024, NUM_VLS);
    env.fw.write(REG_IRQ_ENABLE, IRQ_ALL);
    env.fw.load_function(0);
    foreach (entries[i]) env.fw.table_write(TBL_UC, entries[i], images[i]);
    env.fw.write(REG_BANK_SWAP, 1);
    env.fw.cur_bank = ~env.fw.cur_bank;
    env.fw.check_state();
    env.fw.write(REG_PORT_EN, 32'(ALL_PORTS));
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);
    set_adaptive(vmask_t'(1));

    foreach (entries[i]) begin
      env.fw.table_read(TBL_UC, 1'b0, entries[i], image);
      gd_log::check(image == images[i], $sformatf("unicast entry %0d reads %h, written %h",
                                                  entries[i], image, images[i]));
    end

    route_one(src, 50, 0, 1, "entry 50 on the adaptive VL");
    route_one(src, 50, 1, 0, "entry 50 on VL 1");
    route_one(src, 52, 1, 1, "entry 52 on VL 1");

    lost[0] = directed(src, 128, 54, 1);
    lost[1] = directed(src, 128, 56, 0);
    foreach (lost[i]) env.links[src].push(lost[i]);
    step(500);
    foreach (lost[i])
      gd_log::check(entered(lost[i]) && got_ports(lost[i]) == '0, $sformatf(
                    "%s left on %b, expected a NO_ROUTE drop", lost[i].describe(),
                    got_ports(lost[i])));

    set_adaptive('0);
    drain(50000);
    final_checks('0);
    foreach (want[p]) want[p] = (p == src) ? 2 : 0;
    check_causes(CAUSE_NO_ROUTE, want);
  endtask

  task automatic gap_cases(string name, output bit found);
    found = 1;
    case (name)
      "bank_swap_ports": test_bank_swap_ports();
      "bank_swap_empty": test_bank_swap_empty();
      "adaptive_faulty_member": test_adaptive_faulty_member();
      "adaptive_dead_member": test_adaptive_dead_member();
      "mc_trim_dead": test_mc_trim_dead();
      "bank_select_swap": test_bank_select_swap();
      "token_owed_fall": test_token_owed_fall();
      "uc_port_past": test_uc_port_past();
      default: found = 0;
    endcase
  endtask
