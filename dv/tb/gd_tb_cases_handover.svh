// Directed cases of outputs handed between inputs, queue joins beside a dequeue, and discards
// beside a slipping read, included in tb_top

  // Full flits of the longest packet at MTU 1024
  localparam int unsigned LONG_FLITS = 1024 / FLIT_BYTES;

  // Helpers

  // Rate of a slow sender, one of six in turn, in percent of the 200 Gb/s line rate (184 is one
  // flit a cycle)
  function automatic int unsigned slow_rate(int unsigned i);
    case (i % 6)
      0: return link_rate_fixed(30);
      1: return link_rate_fixed(55);
      2: return link_rate_fixed(80);
      3: return link_rate_fixed(110);
      4: return link_rate_fixed(150);
      default: return link_rate_fixed(175);
    endcase
  endfunction

  // Function 0 sends destination d to port d mod NUM_PORTS and SL s on VL s mod NUM_VLS at every
  // output, and multicast group 0 to the ports in group
  function automatic void handover_function(pmask_t group);
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    spread_function(env.model.fns[0], NUM_VLS);
    if (group != '0) env.model.fns[0].mc_mask[0] = group;
  endfunction

  // Every VL active at MTU 1024, both BACKLOG caps at the top of their fields, and no credit at
  // all from the receivers of the starved ports
  task automatic handover_bring_up(pmask_t starved);
    reset_dut();
    env.fw.wait_init();
    configure(1024, NUM_VLS);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!starved[p]) continue;
      env.links[p].adv_reserve = 0;
      env.links[p].adv_pool = 0;
    end
    env.fw.bring_up(ALL_PORTS);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);
    env.fw.write(REG_BACKLOG, BACKLOG_WIDE);
  endtask

  task automatic handover_start(pmask_t group, pmask_t starved);
    handover_function(group);
    handover_bring_up(starved);
  endtask

  // Packet of the given number of flits, a few bytes short of the last flit's end
  function automatic int unsigned flits_bytes(int unsigned flits, int unsigned short_by);
    return flits * FLIT_BYTES - short_by % (FLIT_BYTES - MIN_PKT_BYTES);
  endfunction

  // Every packet that should leave has left and nothing is in flight on any link
  task automatic settle(int unsigned limit, string what);
    int unsigned n;
    n = 0;
    while (n < limit && !(env.sb.pending() == 0 && env.quiet())) begin
      step(4);
      n += 4;
    end
    gd_log::check(env.sb.pending() == 0, $sformatf("%s: %0d packets still expected after %0d cycles",
                                                   what, env.sb.pending(), limit));
    if (env.sb.pending() != 0) env.sb.show_pending(8);
    step(4);
  endtask

  task automatic wait_shown(int unsigned o, gd_packet k, int unsigned limit);
    for (int n = 0; n < limit && shown_at(o, k) < 0; n++) step(1);
  endtask

  // Packet k started on output o only after the tail of packet first had left there
  function automatic void follows(int unsigned o, gd_packet first, gd_packet k, string what);
    longint t_tail;
    longint t_sop;
    t_tail = tail_out(first);
    t_sop = shown_at(o, k);
    gd_log::check(t_tail >= 0 && t_sop > t_tail, $sformatf(
                  "%s: %s shown on port %0d at %0d, the tail of %s left at %0d", what,
                  k.describe(), o, t_sop, first.describe(), t_tail));
  endfunction

  // Gap check of output o: no idle ready cycle inside a packet that had wholly arrived before
  // it started, and at least want packets judged
  function automatic void no_gaps(string name, int unsigned o, int unsigned want);
    foreach (env.links[o].gap_cases[i]) $display("%s: %s", name, env.links[o].gap_cases[i]);
    $display("%s: port %0d, %0d packets judged, %0d idle ready cycles inside them", name, o,
             env.links[o].gap_packets, env.links[o].gap_count);
    gd_log::check(env.links[o].gap_count == 0, $sformatf(
                  "%s: port %0d showed no flit in %0d ready cycles inside wholly arrived packets",
                  name, o, env.links[o].gap_count));
    gd_log::check(env.links[o].gap_packets >= want, $sformatf(
                  "%s: only %0d packets judged on port %0d, %0d wanted", name,
                  env.links[o].gap_packets, o, want));
  endfunction

  // Handover behind a slipping read

  // Input a sends a long packet to output o at a slow rate, so that it is cut through and its
  // read stalls for flits still arriving. Once its sop shows on o, input b queues a long packet
  // for o and input c one to four one-flit packets, on a's VL or the next. Each of them may start
  // on o only after a's tail has left, and the packets of b and c, which have wholly arrived by
  // then, must leave without an idle ready cycle. Rate, lengths, VLs and the offset of b and c
  // change from round to round, so that the tail of a reaches the buffer at many distances from
  // the requests behind it. The link model's gap check takes a packet as wholly arrived from its
  // length at full rate, so it is off while a's packet starts and judges only the others. In the
  // last rounds o's link refuses a third of the cycles at random, so that reads also wait on the
  // backlog, and the gap check is off.
  task automatic test_handover_slip();
    int unsigned o;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned rounds;
    int unsigned steady;
    o = 0;
    a = 1;
    b = 2;
    c = 3;
    rounds = 64;
    steady = 48;
    handover_start('0, '0);
    for (int r = 0; r < rounds; r++) begin
      gd_packet slow;
      gd_packet others[$];
      int unsigned v;
      int unsigned v_single;
      v = r % NUM_VLS;
      v_single = ((r / 2) % 2 == 0) ? v : (v + 1) % NUM_VLS;
      env.links[a].send_rate = slow_rate(r);
      slow = directed(a, flits_bytes(LONG_FLITS - r % 4, r), o, v);
      env.links[o].check_gaps = 0;
      env.links[o].ready_low_percent = (r >= steady) ? 35 : 0;
      env.links[a].push(slow);
      wait_shown(o, slow, 400);
      env.links[o].check_gaps = r < steady;
      gd_log::check(shown_at(o, slow) >= 0, $sformatf("handover_slip: %s never started on port %0d",
                                                      slow.describe(), o));
      step((r / 6) % 4);
      if (r % 3 != 2) begin
        others.push_back(directed(b, flits_bytes(LONG_FLITS / 2 + r % 3, r + 1), o, v));
        env.links[b].push(others[$]);
      end
      for (int i = 0; i <= r % 4; i++) begin
        others.push_back(directed(c, MIN_PKT_BYTES + 4 * i + r % 8, o, v_single));
        env.links[c].push(others[$]);
      end
      settle(5000, $sformatf("handover_slip round %0d", r));
      foreach (others[i]) follows(o, slow, others[i], "handover_slip");
    end
    env.links[a].send_rate = 0;
    env.links[o].ready_low_percent = 0;
    env.links[o].check_gaps = 0;
    drain(20000);
    final_checks('0);
    check_no_drops();
    no_gaps("handover_slip", o, steady);
  endtask

  // One-flit packets to alternating outputs

  // Input j sends one-flit packets back to back, alternating between outputs o1 and o2, while
  // input s streams long packets to o1, in every third round at a slow rate so that its reads
  // slip. The VLs of the two inputs match in some rounds and differ in others, and the stream's
  // packet length and j's offset into it change from round to round.
  task automatic test_alternate_singles();
    int unsigned j;
    int unsigned s;
    int unsigned o1;
    int unsigned o2;
    int unsigned rounds;
    j = 1;
    s = 2;
    o1 = 0;
    o2 = 3;
    rounds = 24;
    handover_start('0, '0);
    for (int r = 0; r < rounds; r++) begin
      gd_packet singles[$];
      int unsigned v_s;
      int unsigned v_j;
      int unsigned stream_bytes;
      int unsigned count;
      v_s = r % NUM_VLS;
      v_j = (r % 2 == 0) ? v_s : (v_s + 1) % NUM_VLS;
      stream_bytes = flits_bytes(LONG_FLITS - r % 3, r);
      count = 8 + 2 * (r % 5);
      env.links[s].send_rate = (r % 3 == 1) ? slow_rate(r) : 0;
      for (int n = 0; n < 20 + 3 * (r % 7); n++) begin
        keep_fed(s, 2, stream_bytes, o1, v_s);
        step(1);
      end
      for (int i = 0; i < count; i++) begin
        singles.push_back(directed(j, MIN_PKT_BYTES + (7 * i + r) % (FLIT_BYTES - MIN_PKT_BYTES),
                                   (i % 2 == 0) ? o1 : o2, v_j));
        env.links[j].push(singles[$]);
      end
      for (int n = 0; n < 400 && env.links[j].queued() != 0; n++) begin
        keep_fed(s, 2, stream_bytes, o1, v_s);
        step(1);
      end
      for (int n = 0; n < 60; n++) begin
        keep_fed(s, 2, stream_bytes, o1, v_s);
        step(1);
      end
      settle(5000, $sformatf("alternate_singles round %0d", r));
      foreach (singles[i])
        gd_log::check(got_ports(singles[i]) == pmask_t'(1) << ((i % 2 == 0) ? o1 : o2),
                      $sformatf("alternate_singles: %s left on %b", singles[i].describe(),
                                got_ports(singles[i])));
    end
    env.links[s].send_rate = 0;
    drain(20000);
    final_checks('0);
    check_no_drops();
  endtask

  // Multicast behind packets that end apart

  // Outputs 1 to W each carry a long packet of another input (output i is fed by input i + 1,
  // the last by input 1), of lengths and rates that make them end in different cycles, some of
  // them slipping. Input 0 then sends a multicast packet to all of them, at times followed by a
  // one-flit unicast packet to output 1. Every copy may start only after the packet on its own
  // output has ended. In every fourth round output 1's link refuses 30% of the cycles at random,
  // so that the copies also pause for room.
  task automatic test_mc_staggered();
    int unsigned m;
    int unsigned width;
    int unsigned rounds;
    pmask_t group;
    m = 0;
    width = (NUM_PORTS > 4) ? 4 : NUM_PORTS - 1;
    group = '0;
    for (int i = 1; i <= width; i++) group[i] = 1'b1;
    rounds = 32;
    handover_start(group, '0);
    for (int r = 0; r < rounds; r++) begin
      gd_packet feeds[$];
      gd_packet mc;
      gd_packet after;
      int unsigned v;
      v = r % NUM_VLS;
      env.links[1].ready_low_percent = (r % 4 == 1) ? 30 : 0;
      for (int i = 1; i <= width; i++) begin
        int unsigned f;
        f = (i == width) ? 1 : i + 1;
        env.links[f].send_rate = ((r + i) % 3 == 0) ? 0 : slow_rate(r + 2 * i);
        feeds.push_back(directed(f, flits_bytes(LONG_FLITS / 2 + (r + i) % 4, r + i), i,
                                 (v + i) % NUM_VLS));
        env.links[f].push(feeds[$]);
      end
      for (int i = 1; i <= width; i++) wait_shown(i, feeds[i-1], 400);
      step(r % 3);
      mc = directed(m, (r % 2 == 0) ? flits_bytes(1, r) : flits_bytes(3, r), 0, v, KIND_MC);
      env.links[m].push(mc);
      after = null;
      if (r % 4 == 3) begin
        after = directed(m, flits_bytes(1, r + 5), 1, v);
        env.links[m].push(after);
      end
      settle(5000, $sformatf("mc_staggered round %0d", r));
      gd_log::check(got_ports(mc) == group, $sformatf("mc_staggered: %s left on %b, expected %b",
                                                      mc.describe(), got_ports(mc), group));
      for (int i = 1; i <= width; i++) follows(i, feeds[i-1], mc, "mc_staggered");
      if (after != null) follows(1, feeds[0], after, "mc_staggered");
    end
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].send_rate = 0;
    env.links[1].ready_low_percent = 0;
    drain(20000);
    final_checks('0);
    check_no_drops();
  endtask

  // Queue joins beside a dequeue

  // Idle header latency of the interface specification (Forwarding), in cycles
  localparam int unsigned IDLE_LATENCY_MAX = 20;

  // One trial of test_queue_join: depth packets of input j queue for output o (or multicast group
  // 0) on VL v, and after offset idle cycles one more joins them. The first packet must show
  // within the idle latency, and each packet must start on every output after the one before.
  task automatic join_trial(int unsigned j, int unsigned o, int unsigned v, kind_e kind,
                            int unsigned depth, int unsigned offset, int unsigned head_flits,
                            ref longint worst);
    gd_packet queued[$];
    pmask_t outs;
    int unsigned dst;
    longint latency;
    string what;
    dst = (kind == KIND_MC) ? 0 : o;
    outs = (kind == KIND_MC) ? env.model.fns[0].out_set(KIND_MC, 0, j) : pmask_t'(1) << o;
    what = $sformatf("queue_join %s vl%0d depth %0d offset %0d head %0d flits", kind.name(), v,
                     depth, offset, head_flits);

    // SL v + NUM_VLS takes the next VL out, so neighbours in a multicast queue differ in copy VL
    for (int i = 0; i <= depth; i++) begin
      int unsigned sl;
      sl = v + NUM_VLS * ((kind == KIND_MC) ? (i + offset) % 2 : 0);
      if (i == depth) begin
        for (int n = 0; n < 100 && env.links[j].queued() != 0; n++) step(1);
        step(offset);
      end
      queued.push_back(directed(j, flits_bytes((i == 0) ? head_flits : 1 + (i == depth) *
                                               (offset % 2), offset + i), dst, sl, kind));
      env.links[j].push(queued[$]);
    end
    settle(2000, what);

    latency = -1;
    for (int x = 0; x < NUM_PORTS; x++) begin
      longint t;
      if (!outs[x]) continue;
      t = shown_at(x, queued[0]);
      if (t < 0 || t - queued[0].t_in > latency) latency = (t < 0) ? 1000 : t - queued[0].t_in;
      for (int i = 1; i < queued.size(); i++) follows(x, queued[i-1], queued[i], what);
    end
    if (latency > worst) worst = latency;
    gd_log::check(latency >= 0 && latency <= IDLE_LATENCY_MAX, $sformatf(
                  "%s: %s shown %0d cycles after its arrival on an idle switch", what,
                  queued[0].describe(), latency));
    foreach (queued[i])
      gd_log::check(got_ports(queued[i]) == outs, $sformatf("%s: %s left on %b, expected %b",
                                                            what, queued[i].describe(),
                                                            got_ports(queued[i]), outs));
  endtask

  // On every VL, a unicast queue (input 0, output o) and the multicast queue of input 0 hold one
  // or two packets whose head is dequeued while one more packet joins. The joiner arrives 0 to 7
  // idle cycles after the queue's last packet, behind a head of one flit or three, so that some
  // offset meets the dequeue. Each trial starts on an idle switch with credit, so its first
  // packet must show within the idle latency. A last part stalls o until ten unicast packets are
  // queued, and a new one then joins in every cycle while the queue drains, beside a second
  // input's packets for the same output and VL.
  task automatic test_queue_join();
    int unsigned j;
    int unsigned k;
    longint worst;
    int unsigned trials;
    pmask_t group;
    j = 0;
    k = 1;
    worst = 0;
    trials = 0;
    group = '0;
    group[2] = 1'b1;
    group[3] = 1'b1;
    handover_function(group);
    foreach (env.model.fns[0].sl2vl[o, sl])
      env.model.fns[0].sl2vl[o][sl] = (sl + sl / NUM_VLS) % NUM_VLS;
    handover_bring_up('0);
    for (int v = 0; v < NUM_VLS; v++) begin
      int unsigned o;
      gd_packet stalled[$];
      o = 2 + v % (NUM_PORTS - 2);
      for (int depth = 1; depth <= 2; depth++) begin
        for (int offset = 0; offset < 8; offset++) begin
          join_trial(j, o, v, KIND_UC, depth, offset, 1, worst);
          join_trial(j, o, v, KIND_UC, depth, offset, 3, worst);
          join_trial(j, o, v, KIND_MC, depth, offset, 1 + 2 * (offset % 2), worst);
          trials += 3;
        end
      end

      // Many entries: o stalls while they queue, then joins come in every cycle of the drain
      env.links[o].ready_low_percent = 100;
      for (int i = 0; i < 10; i++) begin
        stalled.push_back(directed(j, flits_bytes(1 + i % 2, i), o, v));
        env.links[j].push(stalled[$]);
      end
      for (int i = 0; i < 4; i++) env.links[k].push(directed(k, flits_bytes(1 + i % 3, i), o, v));
      step(80);
      env.links[o].ready_low_percent = 0;
      for (int n = 0; n < 40; n++) begin
        if (env.links[j].queued() == 0) begin
          stalled.push_back(directed(j, flits_bytes(1, n), o, v));
          env.links[j].push(stalled[$]);
        end
        step(1);
      end
      settle(4000, $sformatf("queue_join vl%0d many entries", v));
      for (int i = 1; i < stalled.size(); i++) follows(o, stalled[i-1], stalled[i], "queue_join");
    end
    $display("queue_join: %0d trials on %0d VLs, first packet shown at most %0d cycles after its arrival on an idle switch (figure 20)",
             trials, NUM_VLS, worst);
    drain(20000);
    final_checks('0);
    check_no_drops();
  endtask

  // Slipping read beside discards, and a reset in mid-traffic

  // Wait until port p has counted want drops of a cause
  task automatic wait_cause(int unsigned p, cause_e cause, int unsigned want, int unsigned limit);
    logic [31:0] count;
    int unsigned n;
    n = 0;
    do begin
      env.fw.read_cause(p, cause, count);
      if (count < want) step(64);
      n += 64;
    end while (count < want && n < limit);
  endtask

  // Input a streams long packets to output o at changing slow rates, so that most of its reads
  // slip. Input d sends packets to o2 and to output h, whose receiver gives no credit. First the
  // packets for h are discarded at the head by a lifetime of one unit (HOQ), then, with no
  // lifetime, by a FAULTY write after they have queued, and later ones at arrival. Every drop
  // is counted once on d under its cause, and every other packet leaves whole. The third phase
  // resets the switch while a's read slips and d's discards walk. While reset is asserted no AXI
  // ready, port enable, flit or credit message may show, every counter reads zero after it, and
  // traffic runs as before once the switch is brought up again.
  task automatic slip_feed(int unsigned a, int unsigned o, int unsigned cycles, int unsigned r);
    for (int n = 0; n < cycles; n++) begin
      if (n % 97 == 0)
        env.links[a].send_rate = slow_rate(r + n / 97);
      keep_fed(a, 2, flits_bytes(LONG_FLITS - (n / 97) % 3, n), o, (r + n / 97) % NUM_VLS);
      step(1);
    end
  endtask

  task automatic discard_batch(int unsigned d, int unsigned h, int unsigned o2, int unsigned r);
    for (int i = 0; i < 4; i++) begin
      env.links[d].push(directed(d, flits_bytes(1 + (3 * i + r) % LONG_FLITS, i), h, i % NUM_VLS));
      env.links[d].push(directed(d, flits_bytes(1 + (5 * i + r) % 4, i + 1), o2,
                                 (i + 1) % NUM_VLS));
    end
  endtask

  task automatic test_slip_discard_reset();
    int unsigned h;
    int unsigned a;
    int unsigned o;
    int unsigned d;
    int unsigned o2;
    h = 0;
    a = 1;
    o = 2;
    d = 3;
    o2 = 1;
    handover_start('0, pmask_t'(1) << h);
    env.sb.predict_drops = 1;
    env.sb.starved = pmask_t'(1) << h;

    // Lifetime discards
    env.fw.write(REG_HOQ_LIMIT, 1);
    discard_batch(d, h, o2, 0);
    slip_feed(a, o, 400, 0);
    discard_batch(d, h, o2, 1);
    for (int n = 0; n < 12 && env.sb.want_cause[d][CAUSE_HOQ] < 8; n++) slip_feed(a, o, 200, n);
    gd_log::check(env.sb.want_cause[d][CAUSE_HOQ] == 8, $sformatf(
                  "slip_discard_reset: the model predicts %0d HOQ drops on port %0d, 8 wanted",
                  env.sb.want_cause[d][CAUSE_HOQ], d));
    wait_cause(d, CAUSE_HOQ, env.sb.want_cause[d][CAUSE_HOQ], 3000);
    slip_feed(a, o, 200, 3);

    // FAULTY discards at the head, then at arrival
    env.fw.write(REG_HOQ_LIMIT, 0);
    env.model.faulty = pmask_t'(1) << h;
    env.model.current_fn = env.fw.cur_epoch;
    discard_batch(d, h, o2, 2);
    slip_feed(a, o, 150, 4);
    env.fw.write(REG_FAULTY, 32'(env.model.faulty));
    slip_feed(a, o, 100, 5);
    discard_batch(d, h, o2, 3);
    slip_feed(a, o, 300, 0);
    env.links[a].send_rate = 0;
    wait_cause(d, CAUSE_FAULTY, env.sb.want_cause[d][CAUSE_FAULTY], 3000);
    settle(10000, "slip_discard_reset before the reset");
    check_model_causes();
    set_faulty('0);

    // Reset while a's read slips and d's discards walk
    env.fw.write(REG_HOQ_LIMIT, 1);
    discard_batch(d, h, o2, 4);
    slip_feed(a, o, 330, 1);
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    in_reset = 1'b1;
    env.traffic_off();
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].discard_queues();
    env.links[a].send_rate = 0;
    step(6);
    env.sb.expected.delete();
    env.sb.live.delete();
    env.sb.last_seq.delete();
    foreach (env.sb.no_route[p]) env.sb.no_route[p] = 0;
    foreach (env.sb.want_cause[p, c]) env.sb.want_cause[p][c] = 0;
    step(6);
    @(posedge clk);
    rst_n <= 1'b1;
    in_reset = 1'b0;

    // Counters zero, ports disabled until firmware enables them
    env.fw.cur_epoch = 0;
    env.fw.cur_bank = 0;
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].epoch = 0;
    env.sb.reset_channels(0);
    wait_links('0, 100);
    env.fw.wait_init();
    gd_log::check(port_en == '0, $sformatf("port enable %b after reset, before firmware", port_en));
    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < NUM_CAUSES; c++) begin
        logic [31:0] count;
        cause_e which;
        which = cause_e'(c);
        env.fw.read_cause(p, which, count);
        gd_log::check(count == 0, $sformatf("port %0d %s count %0d after reset", p, which.name(),
                                            count));
      end
    configure(1024, NUM_VLS);
    env.links[h].adv_reserve = 0;
    env.links[h].adv_pool = 0;
    env.fw.bring_up(ALL_PORTS);
    wait_links(ALL_PORTS, 2000);
    env.fw.write(REG_BACKLOG, BACKLOG_WIDE);

    // The same mix again from a clean switch
    env.fw.write(REG_HOQ_LIMIT, 1);
    discard_batch(d, h, o2, 5);
    slip_feed(a, o, 400, 2);
    for (int n = 0; n < 12 && env.sb.want_cause[d][CAUSE_HOQ] < 4; n++) slip_feed(a, o, 200, n);
    env.links[a].send_rate = 0;
    wait_cause(d, CAUSE_HOQ, env.sb.want_cause[d][CAUSE_HOQ], 3000);
    settle(10000, "slip_discard_reset after the reset");
    env.fw.write(REG_HOQ_LIMIT, 0);
    env.sb.starved = '0;
    drain(50000);
    final_checks('0);
    check_model_causes();
  endtask

  task automatic handover_cases(string name, output bit found);
    found = 1;
    case (name)
      "handover_slip": test_handover_slip();
      "alternate_singles": test_alternate_singles();
      "mc_staggered": test_mc_staggered();
      "queue_join": test_queue_join();
      "slip_discard_reset": test_slip_discard_reset();
      default: found = 0;
    endcase
  endtask
