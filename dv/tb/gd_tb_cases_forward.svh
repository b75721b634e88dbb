// Directed cases of packets that leave their output without a gap of the switch's making, and of
// the pending multicast record, included in tb_top

  // Both BACKLOG caps at the top of their fields: 15 flits and 2047 bytes
  localparam logic [31:0] BACKLOG_WIDE = {5'd0, 11'd2047, 12'd0, 4'd15};

  // Cycles that a recorded copy stands short on its output's claim, from the first head's sop
  localparam int unsigned PENDING_PAUSE = 40;

  // Multicast wait threshold of the allocator, in cycles
  localparam int unsigned MC_WAIT = 16;

  // Helpers

  // Unicast entry d to port d mod NUM_PORTS, and SL s on VL s mod vls at every output, the VL
  // it arrives on
  function automatic void spread_function(gd_route_fn f, int unsigned vls);
    for (int d = 0; d < f.num_dst; d++) begin
      f.uc_valid[d] = 1'b1;
      f.uc_port[d] = d % NUM_PORTS;
      f.group_size[d] = 0;
    end
    foreach (f.sl2vl[o, s]) f.sl2vl[o][s] = s % vls;
  endfunction

  // Two active VLs at MTU 1024 on the spread function. A pool other than zero replaces output
  // o's advertisement with that many cells and no reserve, so that the output never holds more
  // than pool cells of flits in flight.
  task automatic gap_start(int unsigned o, int unsigned functions, int unsigned pool_cells);
    env.model.active_vls = 2;
    env.make_functions(functions, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    foreach (env.model.fns[i]) spread_function(env.model.fns[i], 2);
    reset_dut();
    env.fw.wait_init();
    configure(1024, 2);
    if (pool_cells != 0) begin
      env.links[o].adv_reserve = 0;
      env.links[o].adv_pool = pool_cells * CELL_UNITS;
    end
    env.fw.bring_up(ALL_PORTS);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);
    env.fw.write(REG_BACKLOG, BACKLOG_WIDE);
  endtask

  // Every packet handed to the switch, none left in its NIC, and none still arriving
  function automatic bit all_in(gd_packet sent[$], longint t_by);
    foreach (sent[i])
      if (sent[i].t_in < 0 || sent[i].t_in + longint'(sent[i].num_flits()) > t_by) return 0;
    for (int p = 0; p < NUM_PORTS; p++) if (env.links[p].queued() != 0) return 0;
    return 1;
  endfunction

  function automatic int unsigned waiting_for(int unsigned o, gd_packet sent[$]);
    int unsigned n;
    n = 0;
    foreach (sent[i]) if (!got_ports(sent[i])[o]) n++;
    return n;
  endfunction

  // Verdict of the gap check on output o: no gap, and at least want packets judged
  function automatic void gap_verdict(string name, int unsigned o, int unsigned want);
    foreach (env.links[o].gap_cases[i]) $display("%s: %s", name, env.links[o].gap_cases[i]);
    $display("%s: port %0d, %0d packets judged, %0d idle cycles with tx_ready high inside them",
             name, o, env.links[o].gap_packets, env.links[o].gap_count);
    gd_log::check(env.links[o].gap_count == 0, $sformatf(
                  "%s: port %0d showed no flit in %0d cycles with tx_ready high inside a packet",
                  name, o, env.links[o].gap_count));
    gd_log::check(env.links[o].gap_packets >= want, $sformatf(
                  "%s: only %0d packets judged on port %0d, %0d wanted", name,
                  env.links[o].gap_packets, o, want));
  endfunction

  // Gaps inside a packet

  // Output o's link takes a flit in about 0.54 of the cycles (200 Gb/s of full flits), at
  // random, and its receiver advertises 12 cells with no reserve, so no more than 12 flits are
  // ever in flight there, within both BACKLOG caps (written to 15 flits and 2047 bytes) with room
  // for the flit counted ahead. The receiver holds its returns while every other input sends
  // three unicast packets of 129 to 768 bytes to o, and the inputs then go quiet. From 600 cycles
  // on the returns come back one message at a time, 8 to 96 cycles apart, so each packet starts
  // long after it arrived, mostly on an idle output. No read can then wait for an arriving flit,
  // slip on a bank or meet a cap, so every cycle inside a packet with tx_ready high must carry a
  // flit. Smaller builds run the round again until about 45 packets have gone.
  task automatic test_tx_no_gap();
    int unsigned o;
    int unsigned rounds;
    int unsigned releases;
    int unsigned total;
    longint t_quiet;
    o = 0;
    gap_start(o, 1, 12);
    env.links[o].recv_rate = 0;
    env.links[o].ready_low_percent = 46;
    rounds = (45 + 3 * (NUM_PORTS - 1) - 1) / (3 * (NUM_PORTS - 1));
    releases = 0;
    total = 0;
    for (int r = 0; r < rounds; r++) begin
      gd_packet sent[$];
      env.links[o].return_delay = 1 << 30;
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (j == o) continue;
        for (int i = 0; i < 3; i++) begin
          gd_packet k;
          k = directed(j, $urandom_range(768, 129), o + NUM_PORTS * $urandom_range(3, 0),
                       $urandom_range(env.model.sls_used - 1, 0));
          env.links[j].push(k);
          sent.push_back(k);
        end
      end
      step(600);
      t_quiet = env.now;
      gd_log::check(all_in(sent, t_quiet - 400), $sformatf(
                    "tx_no_gap: packets still arriving at cycle %0d", t_quiet - 400));
      $display("tx_no_gap: round %0d, %0d packets sent to port %0d, %0d waiting for its credit at cycle %0d",
               r, sent.size(), o, waiting_for(o, sent), t_quiet);
      gd_log::check(waiting_for(o, sent) >= sent.size() / 2, "tx_no_gap: too few packets wait");
      total += waiting_for(o, sent);

      // Returns one message at a time
      env.links[o].check_gaps = 1;
      while (waiting_for(o, sent) > 0 && env.now - t_quiet < 40000) begin
        if (env.links[o].returns.size() > 0) begin
          env.links[o].returns[0].t = env.now;
          releases++;
        end
        step($urandom_range(96, 8));
      end
      env.links[o].check_gaps = 0;
      gd_log::check(waiting_for(o, sent) == 0, $sformatf("tx_no_gap: %0d packets never left",
                                                         waiting_for(o, sent)));
      release_credit(o);
      step(200);
    end
    $display("tx_no_gap: %0d rounds, %0d returns released one at a time", rounds, releases);
    gap_verdict("tx_no_gap", o, total);

    drain(20000);
    final_checks('0);
    check_no_drops();
  endtask

  // Output o's link takes a flit in every cycle. Its receiver holds the returns while every
  // other input sends three 1 KB packets to o, and then returns them at once, so o drains
  // packets that arrived long before. While o is inside a packet, RECONF_START is written with
  // every mask empty, so the start token and the token of the other VL go between two flits of
  // that packet, and the flit after a token must follow in the next cycle. The NICs answer the
  // start only once o has drained, so nothing arrives meanwhile. Old packets granted after
  // their channel's token are counted as LATE_OLD.
  task automatic test_tx_no_gap_token();
    int unsigned o;
    longint t_quiet;
    longint inside_before;
    gd_packet sent[$];
    bit done;
    o = 0;
    gap_start(o, 2, 0);
    env.fw.load_function(1);
    zero_masks();
    env.sb.late_old_allowed = 1;
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].answer_start = 0;
    env.links[o].recv_rate = 0;
    env.links[o].ready_low_percent = 0;
    env.links[o].return_delay = 1 << 30;
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (j == o) continue;
      for (int i = 0; i < 3; i++) begin
        gd_packet k;
        k = directed(j, 1024, o + NUM_PORTS * i, (j + i) % env.model.sls_used);
        env.links[j].push(k);
        sent.push_back(k);
      end
    end
    step(600);
    t_quiet = env.now;
    gd_log::check(all_in(sent, t_quiet - 400), $sformatf(
                  "tx_no_gap_token: packets still arriving at cycle %0d", t_quiet - 400));
    $display("tx_no_gap_token: %0d packets sent to port %0d, %0d waiting for its credit at cycle %0d",
             sent.size(), o, waiting_for(o, sent), t_quiet);
    gd_log::check(waiting_for(o, sent) >= 4, "tx_no_gap_token: too few packets wait");

    // Credit back at once, and the start inside the second packet of the drain
    env.links[o].check_gaps = 1;
    inside_before = env.links[o].tokens_inside;
    env.links[o].return_delay = 0;
    release_credit(o);
    for (int n = 0; n < 2000 && env.links[o].gap_packets < 2; n++) step(1);
    for (int n = 0; n < 100 && !(env.links[o].pin_in_packet && env.links[o].gap_flits >= 2); n++)
      step(1);
    gd_log::check(env.links[o].gap_packets >= 2 && env.links[o].pin_in_packet, $sformatf(
                  "tx_no_gap_token: port %0d is not inside a judged packet at the start", o));
    env.fw.start_reconf();
    for (int n = 0; n < 20000 && waiting_for(o, sent) > 0; n++) step(1);
    env.links[o].check_gaps = 0;
    gd_log::check(waiting_for(o, sent) == 0, $sformatf("tx_no_gap_token: %0d packets never left",
                                                       waiting_for(o, sent)));
    $display("tx_no_gap_token: %0d tokens between two flits of a packet on port %0d",
             env.links[o].tokens_inside - inside_before, o);
    gd_log::check(env.links[o].tokens_inside > inside_before, $sformatf(
                  "tx_no_gap_token: no token went between two flits of a packet on port %0d", o));
    gap_verdict("tx_no_gap_token", o, sent.size() - 4);

    // The NICs answer, and the reconfiguration ends
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.links[p].start_reconf(1);
      env.links[p].answer_start = 1;
    end
    env.fw.wait_done(20000, done);
    gd_log::check(done, "tx_no_gap_token: reconfiguration did not finish");
    drain(20000);
    final_checks('0);
    check_causes(CAUSE_LATE_OLD, env.sb.late_old_seen);
  endtask

  // Pending multicast record

  // Ports of the record cases, as in the multicast case between two holds: output o, flagged
  // heads heads[0] and heads[1], the streams, multicast sources first and second, and the
  // multicast's other output. A build without a second spare port sends heads[1] from o's own
  // input and takes its port as the second source.
  function automatic void pending_ports(output int unsigned o, ref int unsigned heads[$],
                                        ref int unsigned streams[$], output int unsigned first,
                                        output int unsigned second, output int unsigned other);
    int unsigned spares[$];
    hold_ports(o, heads, streams, first);
    for (int p = 0; p < NUM_PORTS; p++)
      if (p != o && !listed(p, heads) && !listed(p, streams) && p != first) spares.push_back(p);
    other = (spares.size() > 0) ? spares[0] : heads[0];
    if (spares.size() > 1) begin
      second = spares[1];
    end else begin
      second = heads[1];
      heads[1] = o;
    end
  endfunction

  // Two multicast heads recorded one after the other on one output channel. As in the multicast
  // case between two holds, flagged heads H0 and H1 of two inputs wait for credit on (o, VL 0),
  // and one of them holds it while o's receiver returns nothing. Then one-cell multicast
  // packets M1 and M2 of two other inputs come for o and one more output, both barred on
  // (o, VL 0), and the returns start again, but only until the holder fits. One multicast, A, is
  // recorded and its copy on the other output leaves at once. When the first head has left, A's
  // copy takes o's claim and is short, and it stands there for PENDING_PAUSE cycles with nothing
  // returned. No record is made on an output whose claim came from a record, so the other
  // multicast, B, must not leave anywhere in that pause. Once returns start again, B can be
  // recorded only after A's claim has ended, so B leaves the other output after A has left o,
  // and the second flagged head leaves o ahead of B. Each multicast leaves on both outputs
  // once, and both heads before their lifetime.
  task automatic test_pending_twice();
    string name;
    int unsigned o;
    int unsigned heads[$];
    int unsigned streams[$];
    int unsigned sources[2];
    int unsigned other;
    int unsigned between;
    int unsigned after;
    pmask_t group;
    int dst;
    int unsigned sl;
    int unsigned mc_sl;
    gd_packet k[2];
    gd_packet m[2];
    pmask_t copies[2];
    longint t_first;
    longint t_second;
    int recorded;
    name = "pending_twice";
    pending_ports(o, heads, streams, sources[0], sources[1], other);
    group = '0;
    group[o] = 1'b1;
    group[other] = 1'b1;
    start_advertised(o, CELL_UNITS, 32 * CELL_UNITS, 1, group);
    dst = dst_to(0, o);
    sl = 0;
    mc_sl = 1;
    $display("%s: output %0d, heads from %0d and %0d, streams %p, multicast from %0d and %0d to %0d and %0d",
             name, o, heads[0], heads[1], streams, sources[0], sources[1], o, other);
    gd_log::check(dst >= 0 && env.model.out_vl(0, o, mc_sl) == 0 && env.model.nic_vl(mc_sl) == 1,
                  $sformatf("%s: no destination to port %0d, or SL %0d not from vl1 to vl0", name,
                            o, mc_sl));
    if (dst < 0) return;
    env.links[o].recv_rate = link_rate_fixed(100);
    env.links[o].return_every = 4;
    stream_until(streams, dst, sl, -1, 400);

    for (int i = 0; i < 2; i++) begin
      k[i] = directed(heads[i], HOLD_HEAD_BYTES, dst, sl);
      env.links[heads[i]].push(k[i]);
    end
    while (k[0].t_in < 0 || k[1].t_in < 0) stream_until(streams, dst, sl, -1, 1);
    t_first = (k[0].t_in > k[1].t_in) ? k[0].t_in : k[1].t_in;

    stream_until(streams, dst, sl, t_first + FLAG_EARLIEST - 40);
    env.links[o].return_every = 1 << 30;
    stream_until(streams, dst, sl, t_first + FLAG_LATEST + 20);
    gd_log::check(got_ports(k[0]) == '0 && got_ports(k[1]) == '0, $sformatf(
                  "%s: a head left on port %0d while its receiver returned nothing", name, o));
    for (int i = 0; i < 2; i++) begin
      m[i] = directed(sources[i], FLIT_BYTES, 0, mc_sl, KIND_MC);
      copies[i] = env.model.fns[0].out_set(KIND_MC, 0, sources[i]);
      gd_log::check(copies[i] == group, $sformatf("%s: %s has the copy set %b, %b wanted", name,
                                                  m[i].describe(), copies[i], group));
      env.links[sources[i]].push(m[i]);
    end
    stream_until(streams, dst, sl, -1, 30);

    // Returns until the holder fits and no further, then the first head and the pause
    env.links[o].return_every = 4;
    for (int n = 0; n < 400 && !env.links[o].mirror_fits(0, k[0].charge()); n++)
      stream_until(streams, dst, sl, -1, 1);
    env.links[o].return_every = 1 << 30;
    gd_log::check(env.links[o].mirror_fits(0, k[0].charge()), $sformatf(
                  "%s: port %0d never got the credit of a flagged head", name, o));
    for (int n = 0; n < 400 && !got_ports(k[0])[o] && !got_ports(k[1])[o]; n++)
      stream_until(streams, dst, sl, -1, 1);
    stream_until(streams, dst, sl, -1, PENDING_PAUSE);
    recorded = -1;
    for (int i = 0; i < 2; i++) if (got_ports(m[i]) != '0) recorded = (recorded < 0) ? i : 2;
    $display("%s: pause to cycle %0d, heads on %b and %b, %s on %b and %s on %b", name, env.now,
             got_ports(k[0]), got_ports(k[1]), m[0].describe(), got_ports(m[0]),
             m[1].describe(), got_ports(m[1]));
    gd_log::check((got_ports(k[0])[o] ^ got_ports(k[1])[o]) == 1'b1, $sformatf(
                  "%s: not exactly one head left port %0d before the pause", name, o));
    gd_log::check(recorded == 0 || recorded == 1, $sformatf(
                  "%s: %0d, not exactly one, of the multicast packets left before cycle %0d", name,
                  (recorded == 2) ? 2 : 0, env.now));
    if (recorded == 0 || recorded == 1)
      gd_log::check(got_ports(m[recorded]) == (pmask_t'(1) << other), $sformatf(
                    "%s: the recorded %s left on %b before cycle %0d, only port %0d wanted", name,
                    m[recorded].describe(), got_ports(m[recorded]), env.now, other));
    env.links[o].return_every = 4;

    for (int n = 0; n < 2 * HOQ_TICK + 800; n++) begin
      if (got_ports(k[0])[o] && got_ports(k[1])[o] && got_ports(m[0]) == copies[0] &&
          got_ports(m[1]) == copies[1])
        break;
      stream_until(streams, dst, sl, -1, 1);
    end
    for (int i = 0; i < 2; i++) left_in_time(name, o, k[i]);
    t_first = shown_at(o, k[0]);
    t_second = shown_at(o, k[1]);
    if (t_first > t_second) begin
      longint t;
      t = t_first;
      t_first = t_second;
      t_second = t;
    end
    between = 0;
    after = 0;
    for (int i = 0; i < 2; i++) begin
      longint t_mc;
      t_mc = shown_at(o, m[i]);
      $display("%s: %s on %b, at port %0d in cycle %0d and at port %0d in %0d, the heads in %0d and %0d",
               name, m[i].describe(), got_ports(m[i]), o, t_mc, other, shown_at(other, m[i]),
               t_first, t_second);
      gd_log::check(got_ports(m[i]) == copies[i], $sformatf("%s: %s left on %b, its copy set is %b",
                                                            name, m[i].describe(),
                                                            got_ports(m[i]), copies[i]));
      if (t_mc > t_first && t_mc < t_second) between++;
      if (t_mc > t_second) after++;
    end
    gd_log::check(between == 1 && after == 1, $sformatf(
                  "%s: %0d of the two recorded multicast packets left port %0d between the heads and %0d after both, one each wanted",
                  name, between, o, after));
    if (recorded == 0 || recorded == 1) begin
      gd_packet first_mc;
      gd_packet second_mc;
      first_mc = m[recorded];
      second_mc = m[1-recorded];
      gd_log::check(shown_at(o, first_mc) > t_first && shown_at(o, first_mc) < t_second,
                    $sformatf("%s: the recorded %s left port %0d in cycle %0d, not between the heads",
                              name, first_mc.describe(), o, shown_at(o, first_mc)));
      gd_log::check(shown_at(other, second_mc) > shown_at(o, first_mc), $sformatf(
                    "%s: %s left port %0d in cycle %0d, before the recorded %s left port %0d in %0d",
                    name, second_mc.describe(), other, shown_at(other, second_mc),
                    first_mc.describe(), o, shown_at(o, first_mc)));
    end

    env.links[o].return_every = 0;
    drain(8000);
    final_checks('0);
    check_no_drops();
  endtask

  // A held head that commits within the multicast wait threshold of a pending multicast fitting.
  // As in the two-record case, flagged heads H0 and H1 wait for credit on (o, VL 0) and one of
  // them holds it while o's receiver returns nothing, and one-cell multicast M comes for o and
  // one more output, barred on (o, VL 0). o's receiver then frees one unit a cycle until the
  // holder fits and stops, so M fits a few cycles before the holder and well within MC_WAIT
  // cycles of the holder's commit. A pending candidate needs no wait threshold, so M is
  // recorded before the claim ends and takes o's next claim, where it is short. Returns start
  // again PENDING_PAUSE cycles after the first head, and M must leave o between the two heads,
  // and on both outputs once, with both heads before their lifetime.
  task automatic test_pending_prompt();
    string name;
    int unsigned o;
    int unsigned heads[$];
    int unsigned streams[$];
    int unsigned sources[2];
    int unsigned other;
    pmask_t group;
    pmask_t copies;
    int dst;
    int unsigned sl;
    int unsigned mc_sl;
    gd_packet k[2];
    gd_packet m;
    longint t_first;
    longint t_second;
    longint t_mc_fits;
    longint t_head_fits;
    name = "pending_prompt";
    pending_ports(o, heads, streams, sources[0], sources[1], other);
    group = '0;
    group[o] = 1'b1;
    group[other] = 1'b1;
    start_advertised(o, CELL_UNITS, 32 * CELL_UNITS, 1, group);
    dst = dst_to(0, o);
    sl = 0;
    mc_sl = 1;
    $display("%s: output %0d, heads from %0d and %0d, streams %p, multicast from %0d to %0d and %0d",
             name, o, heads[0], heads[1], streams, sources[0], o, other);
    gd_log::check(dst >= 0 && env.model.out_vl(0, o, mc_sl) == 0 && env.model.nic_vl(mc_sl) == 1,
                  $sformatf("%s: no destination to port %0d, or SL %0d not from vl1 to vl0", name,
                            o, mc_sl));
    if (dst < 0) return;
    env.links[o].recv_rate = link_rate_fixed(100);
    env.links[o].return_every = 4;
    stream_until(streams, dst, sl, -1, 400);

    // Heads flagged while o returns nothing
    for (int i = 0; i < 2; i++) begin
      k[i] = directed(heads[i], HOLD_HEAD_BYTES, dst, sl);
      env.links[heads[i]].push(k[i]);
    end
    while (k[0].t_in < 0 || k[1].t_in < 0) stream_until(streams, dst, sl, -1, 1);
    t_first = (k[0].t_in > k[1].t_in) ? k[0].t_in : k[1].t_in;
    stream_until(streams, dst, sl, t_first + FLAG_EARLIEST - 40);
    env.links[o].return_every = 1 << 30;
    stream_until(streams, dst, sl, t_first + FLAG_LATEST + 20);
    gd_log::check(got_ports(k[0]) == '0 && got_ports(k[1]) == '0, $sformatf(
                  "%s: a head left on port %0d while its receiver returned nothing", name, o));
    m = directed(sources[0], FLIT_BYTES, 0, mc_sl, KIND_MC);
    copies = env.model.fns[0].out_set(KIND_MC, 0, sources[0]);
    gd_log::check(copies == group, $sformatf("%s: %s has the copy set %b, %b wanted", name,
                                             m.describe(), copies, group));
    env.links[sources[0]].push(m);
    stream_until(streams, dst, sl, -1, 30);
    gd_log::check(m.t_in >= 0 && !env.links[o].mirror_fits(0, m.charge()), $sformatf(
                  "%s: %s not in the switch, or it fitted on port %0d before the returns", name,
                  m.describe(), o));

    // One unit a cycle until the holder fits, with the cycles in which M and then the holder fit
    // on the switch's credit as its pins show it
    t_mc_fits = -1;
    t_head_fits = -1;
    env.links[o].return_every = 1;
    for (int n = 0; n < 100 && t_head_fits < 0; n++) begin
      stream_until(streams, dst, sl, -1, 1);
      if (t_mc_fits < 0 && env.links[o].mirror_fits(0, m.charge())) t_mc_fits = env.now;
      if (env.links[o].mirror_fits(0, k[0].charge())) t_head_fits = env.now;
    end
    env.links[o].return_every = 1 << 30;
    $display("%s: %s fits on port %0d in cycle %0d and the held head in %0d", name, m.describe(),
             o, t_mc_fits, t_head_fits);
    gd_log::check(t_mc_fits >= 0 && t_head_fits >= 0 && t_head_fits - t_mc_fits + 2 <
                  MC_WAIT, $sformatf(
                  "%s: %s fitted in cycle %0d and the holder in %0d, not within %0d cycles", name,
                  m.describe(), t_mc_fits, t_head_fits, MC_WAIT));

    // The first head, the pause with M's copy short on o, then the returns again
    for (int n = 0; n < 400 && !got_ports(k[0])[o] && !got_ports(k[1])[o]; n++)
      stream_until(streams, dst, sl, -1, 1);
    stream_until(streams, dst, sl, -1, PENDING_PAUSE);
    gd_log::check((got_ports(k[0])[o] ^ got_ports(k[1])[o]) == 1'b1 && !got_ports(m)[o],
                  $sformatf("%s: not exactly one head, or %s, left port %0d before cycle %0d",
                            name, m.describe(), o, env.now));
    env.links[o].return_every = 4;
    for (int n = 0; n < 2 * HOQ_TICK + 500; n++) begin
      if (got_ports(k[0])[o] && got_ports(k[1])[o] && got_ports(m) == copies) break;
      stream_until(streams, dst, sl, -1, 1);
    end

    for (int i = 0; i < 2; i++) left_in_time(name, o, k[i]);
    t_first = shown_at(o, k[0]);
    t_second = shown_at(o, k[1]);
    if (t_first > t_second) begin
      longint t;
      t = t_first;
      t_first = t_second;
      t_second = t;
    end
    $display("%s: %s on %b, at port %0d in cycle %0d and at port %0d in %0d, the heads in %0d and %0d",
             name, m.describe(), got_ports(m), o, shown_at(o, m), other, shown_at(other, m),
             t_first, t_second);
    gd_log::check(got_ports(m) == copies, $sformatf("%s: %s left on %b, its copy set is %b", name,
                                                    m.describe(), got_ports(m), copies));
    gd_log::check(shown_at(o, m) > t_first && shown_at(o, m) < t_second, $sformatf(
                  "%s: %s at port %0d in cycle %0d, not between the heads in %0d and %0d", name,
                  m.describe(), o, shown_at(o, m), t_first, t_second));

    env.links[o].return_every = 0;
    drain(8000);
    final_checks('0);
    check_no_drops();
  endtask

  // A multicast head behind a split head of its input. Output o's receiver returns nothing, and
  // packets of input f that all leave take o's credit on VL 0 to below one cell. Flagged head H
  // of input h then holds (o, VL 0) as a credit hold. Input s sends one-cell multicast M to o and
  // other on VL 1, which leaves on VL 0 at o, and multicast N on VL 0 to z alone, whose receiver
  // advertises one cell, so that N never fits. o then returns until H fits, so M is recorded,
  // its copy on other leaves, and once H has left its copy on o stands short on o's claim, with M
  // split, until o returns again 850 cycles after M's arrival. N is not flagged when M is split,
  // so its timer runs until drop flags it, and from then on it stands still until M leaves. Its
  // timer then needs two more ticks, so N must be counted as HOQ on s more than 256 and at most
  // 512 cycles after M left, allowing the discard and the register read, and not before.
  task automatic test_pending_behind();
    string name;
    int unsigned o;
    int unsigned h;
    int unsigned f;
    int unsigned s;
    int unsigned other;
    int unsigned z;
    int unsigned want[NUM_PORTS];
    gd_route_fn fn;
    gd_packet k;
    gd_packet m;
    gd_packet n_pkt;
    longint t_release;
    longint t_left;
    longint t_count;
    logic [31:0] count;
    name = "pending_behind";
    if (NUM_PORTS >= 10) begin
      o = 5;
      h = 7;
      f = 0;
      s = 4;
      other = 6;
      z = 9;
    end else begin
      o = NUM_PORTS - 1;
      h = NUM_PORTS - 2;
      f = 1;
      s = 0;
      other = NUM_PORTS - 2;
      z = 1;
    end

    // Destination 0 to o, group 0 to {o, other} and group 1 to z, SLs 0 and 1 on VL 0 at o
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    fn = env.model.fns[0];
    fn.uc_valid[0] = 1'b1;
    fn.uc_port[0] = o;
    fn.group_size[0] = 0;
    fn.mc_mask[0] = (pmask_t'(1) << o) | (pmask_t'(1) << other);
    fn.mc_mask[1] = pmask_t'(1) << z;
    for (int sl = 0; sl < NUM_SLS; sl++) fn.sl2vl[o][sl] = (sl / NUM_VLS) % NUM_VLS;
    reset_dut();
    env.fw.wait_init();
    configure(1024, NUM_VLS);
    env.links[o].adv_reserve = CELL_UNITS;
    env.links[o].adv_pool = 32 * CELL_UNITS;
    env.links[z].adv_reserve = 0;
    env.links[z].adv_pool = CELL_UNITS;
    env.fw.bring_up(ALL_PORTS);
    for (int q = 0; q < NUM_PORTS; q++) env.links[q].enable = 1;
    wait_links(ALL_PORTS, 2000);
    env.fw.write(REG_HOQ_LIMIT, STARVE_HOQ_LIMIT);
    env.links[o].return_every = 1 << 30;
    $display("%s: output %0d, holder %0d, filler %0d, M and N from %0d, other %0d, N to %0d", name,
             o, h, f, s, other, z);

    // o's credit on VL 0 taken by packets that leave
    for (int n = 0; n < 100; n++) begin
      gd_packet p;
      int unsigned cells;
      cells = 0;
      for (int c = 1024 / FLIT_BYTES; c >= 1 && cells == 0; c--)
        if (env.links[o].mirror_fits(0, c * CELL_UNITS)) cells = c;
      if (cells == 0) break;
      p = directed(f, cells * FLIT_BYTES, 0, 0);
      env.links[f].push(p);
      for (int t = 0; t < 400 && !got_ports(p)[o]; t++) step(1);
      gd_log::check(got_ports(p)[o], $sformatf("%s: %s never left port %0d", name, p.describe(),
                                               o));
    end
    gd_log::check(!env.links[o].mirror_fits(0, CELL_UNITS), $sformatf(
                  "%s: port %0d still has a cell of credit on vl0", name, o));

    // H flagged and holding (o, VL 0), then M and N
    k = directed(h, HOLD_HEAD_BYTES, 0, 0);
    env.links[h].push(k);
    for (int t = 0; t < 200 && k.t_in < 0; t++) step(1);
    step(k.t_in + FLAG_LATEST + 20 - env.now);
    gd_log::check(got_ports(k) == '0, $sformatf("%s: %s left while port %0d returned nothing",
                                                name, k.describe(), o));
    m = directed(s, FLIT_BYTES, 0, 1, KIND_MC);
    n_pkt = directed(s, 2 * FLIT_BYTES, 1, 0, KIND_MC);
    n_pkt.expect_drop = 1;
    gd_log::check(env.model.nic_vl(1) != env.model.nic_vl(0), $sformatf(
                  "%s: SLs 0 and 1 arrive on one VL", name));
    env.links[s].push(m);
    env.links[s].push(n_pkt);
    for (int t = 0; t < 200 && (m.t_in < 0 || n_pkt.t_in < 0); t++) step(1);
    step(30);

    // Returns until H fits, then H leaves and M's copy stands short on o
    env.links[o].return_every = 4;
    for (int t = 0; t < 400 && !env.links[o].mirror_fits(0, k.charge()); t++) step(1);
    env.links[o].return_every = 1 << 30;
    for (int t = 0; t < 400 && !got_ports(k)[o]; t++) step(1);
    left_in_time(name, o, k);
    t_release = m.t_in + 850;
    gd_log::check(env.now < t_release, $sformatf("%s: H left port %0d in cycle %0d, past %0d",
                                                 name, o, env.now, t_release));
    step(t_release - env.now);
    env.fw.read_cause(s, CAUSE_HOQ, count);
    $display("%s: %s arrived at %0d and %s at %0d, M on %b and N on %b by cycle %0d, HOQ count of port %0d %0d",
             name, m.describe(), m.t_in, n_pkt.describe(), n_pkt.t_in, got_ports(m),
             got_ports(n_pkt), env.now, s, count);
    gd_log::check(got_ports(m) == (pmask_t'(1) << other) && got_ports(n_pkt) == '0 && count == 0,
                  $sformatf("%s: by cycle %0d M left on %b, only port %0d wanted, N on %b, HOQ count %0d",
                            name, env.now, got_ports(m), other, got_ports(n_pkt), count));

    // M leaves, and N is counted
    env.links[o].return_every = 0;
    for (int t = 0; t < 400 && !got_ports(m)[o]; t++) step(1);
    t_left = shown_at(o, m);
    gd_log::check(t_left >= 0, $sformatf("%s: %s never left port %0d", name, m.describe(), o));
    t_count = -1;
    for (int t = 0; t < 2000 && t_count < 0; t += 16) begin
      step(16);
      env.fw.read_cause(s, CAUSE_HOQ, count);
      if (count != 0) t_count = env.now;
    end
    $display("%s: M left port %0d in cycle %0d, %0d cycles after its arrival; N counted as HOQ by cycle %0d, %0d cycles after M and %0d after its arrival",
             name, o, t_left, t_left - m.t_in, t_count, t_count - t_left, t_count - n_pkt.t_in);
    gd_log::check(t_count > t_left - IDLE_LATENCY + HOQ_TICK &&
                  t_count <= t_left + 2 * HOQ_TICK + DISCARD_SLACK + 32, $sformatf(
                  "%s: N counted as HOQ by cycle %0d, %0d cycles after M left port %0d, from %0d to %0d wanted",
                  name, t_count, t_count - t_left, o, HOQ_TICK - IDLE_LATENCY,
                  2 * HOQ_TICK + DISCARD_SLACK + 32));
    gd_log::check(got_ports(n_pkt) == '0, $sformatf("%s: %s left on %b", name, n_pkt.describe(),
                                                   got_ports(n_pkt)));

    drain(20000);
    final_checks('0);
    foreach (want[q]) want[q] = (q == s);
    check_causes(CAUSE_HOQ, want);
  endtask

  // Streams of both outputs for n cycles, those of the first only while with_first is set
  task automatic pending_feed(int unsigned streams[$], int unsigned streams2[$], bit with_first,
                              int unsigned n);
    repeat (n) begin
      if (with_first) feed_streams(streams, 0, 0);
      feed_streams(streams2, 1, 0);
      step(1);
    end
  endtask

  // A recorded copy trimmed by FAULTY. Output o holds the case between two holds, with flagged
  // heads from two inputs on (o, VL 0), and output o2 holds the same with heads C0 and C1. Both
  // receivers return nothing. Multicast packet M (one cell, to o and x) comes while a long packet
  // blocks x, whose link is never ready, and M3 (one cell, to o2 and y) a little later. o returns
  // for 16 cycles, so M fits, meets the credit hold on o and is recorded there, while o's holder
  // stays short and M3 stays short on o2. With trim set, FAULTY is then written for o, which
  // trims M's recorded copy (M is old) while its copy on x still waits, and the record must end
  // with it. Once o2 returns again, M3 is pending and must be recorded, so it leaves o2 between
  // C0 and C1, and on y. M leaves on x alone once x is ready again, and the old unicast packets
  // for o that had not left are counted once each as FAULTY on their inputs. Without trim the
  // record stands while M waits for o, so M3 must leave o2 after both heads, and once x and then
  // o are released, M leaves on both outputs between the heads of o. With by_fall, o's link
  // falls in place of the FAULTY write and comes back once o2 is done, the packets for o are
  // counted as DEAD_OUT on their inputs and M's lost copy once as DEAD_LINK on o. Nothing else
  // is dropped.
  task automatic test_pending_trim(bit trim, bit by_fall = 0);
    string name;
    int unsigned o;
    int unsigned o2;
    int unsigned x;
    int unsigned y;
    int unsigned blocker;
    int unsigned m_source;
    int unsigned m3_source;
    int unsigned heads[$];
    int unsigned streams[$];
    int unsigned heads2[$];
    int unsigned streams2[$];
    int unsigned want[NUM_PORTS];
    int unsigned used[$];
    int unsigned sl;
    int unsigned mc_sl;
    gd_route_fn f;
    gd_packet k[2];
    gd_packet c[2];
    gd_packet m;
    gd_packet m3;
    gd_packet p;
    longint t_first;
    longint t_trim;
    longint t_c[2];
    longint t_m3;
    name = !trim ? "pending_kept" : by_fall ? "pending_trim_fall" : "pending_trim";
    if (NUM_PORTS < 16) begin
      gd_log::check(0, $sformatf("%s needs 16 ports, the build has %0d", name, NUM_PORTS));
      return;
    end
    o = 5;
    heads = '{7, 3};
    streams = '{0, 1, 2};
    m_source = 4;
    x = 6;
    m3_source = 8;
    o2 = 9;
    heads2 = '{10, 11};
    streams2 = '{12, 15};
    y = 13;
    blocker = 14;
    sl = 0;
    mc_sl = 1;

    // Destinations 0, 1 and 2 to o, o2 and x, groups 0 and 1 to {o, x} and {o2, y}
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];
    f.uc_port[0] = o;
    f.uc_port[1] = o2;
    f.uc_port[2] = x;
    for (int d = 0; d < 3; d++) begin
      f.uc_valid[d] = 1'b1;
      f.group_size[d] = 0;
    end
    f.mc_mask[0] = (pmask_t'(1) << o) | (pmask_t'(1) << x);
    f.mc_mask[1] = (pmask_t'(1) << o2) | (pmask_t'(1) << y);
    for (int s = 0; s < NUM_SLS; s++) begin
      f.sl2vl[o][s] = (s / NUM_VLS) % NUM_VLS;
      f.sl2vl[o2][s] = (s / NUM_VLS) % NUM_VLS;
    end
    reset_dut();
    env.fw.wait_init();
    configure(1024, NUM_VLS);
    env.links[o].adv_reserve = CELL_UNITS;
    env.links[o].adv_pool = 32 * CELL_UNITS;
    env.links[o2].adv_reserve = CELL_UNITS;
    env.links[o2].adv_pool = 32 * CELL_UNITS;
    env.fw.bring_up(ALL_PORTS);
    for (int q = 0; q < NUM_PORTS; q++) env.links[q].enable = 1;
    wait_links(ALL_PORTS, 2000);
    env.fw.write(REG_HOQ_LIMIT, STARVE_HOQ_LIMIT);
    env.links[o].recv_rate = link_rate_fixed(100);
    env.links[o2].recv_rate = link_rate_fixed(100);
    env.links[o].return_every = 4;
    env.links[o2].return_every = 4;

    // x blocked by a long packet from the start, then the streams and the heads of both outputs,
    // flagged while their receivers return nothing
    env.links[x].ready_low_percent = 100;
    p = directed(blocker, 1024 + MIN_PKT_BYTES, 2, sl);
    env.links[blocker].push(p);
    pending_feed(streams, streams2, 1, 400);
    gd_log::check(env.links[x].pin_waiting, $sformatf(
                  "%s: the long packet is not waiting on port %0d", name, x));
    for (int i = 0; i < 2; i++) begin
      k[i] = directed(heads[i], HOLD_HEAD_BYTES, 0, sl);
      env.links[heads[i]].push(k[i]);
      c[i] = directed(heads2[i], HOLD_HEAD_BYTES, 1, sl);
      env.links[heads2[i]].push(c[i]);
    end
    while (k[0].t_in < 0 || k[1].t_in < 0 || c[0].t_in < 0 || c[1].t_in < 0)
      pending_feed(streams, streams2, 1, 1);
    t_first = k[0].t_in;
    foreach (k[i]) if (k[i].t_in > t_first) t_first = k[i].t_in;
    foreach (c[i]) if (c[i].t_in > t_first) t_first = c[i].t_in;
    pending_feed(streams, streams2, 1, t_first + FLAG_EARLIEST - 40 - env.now);
    env.links[o].return_every = 1 << 30;
    env.links[o2].return_every = 1 << 30;
    pending_feed(streams, streams2, 1, t_first + FLAG_LATEST + 20 - env.now);
    gd_log::check(got_ports(k[0]) == '0 && got_ports(k[1]) == '0 && got_ports(c[0]) == '0 &&
                  got_ports(c[1]) == '0, $sformatf(
                  "%s: a head left while its receiver returned nothing", name));

    // M and M3, then 16 cycles of o's returns, so that M fits and is recorded on o while the
    // holder of o stays short
    m = directed(m_source, FLIT_BYTES, 0, mc_sl, KIND_MC);
    env.links[m_source].push(m);
    pending_feed(streams, streams2, 1, 5);
    m3 = directed(m3_source, FLIT_BYTES, 1, mc_sl, KIND_MC);
    env.links[m3_source].push(m3);
    pending_feed(streams, streams2, 1, 5);
    env.links[o].return_every = 4;
    pending_feed(streams, streams2, 1, 16);
    env.links[o].return_every = 1 << 30;
    pending_feed(streams, streams2, 1, 10);

    // FAULTY on o trims M's recorded copy, which has not left
    t_trim = env.now;
    gd_log::check(got_ports(k[0]) == '0 && got_ports(k[1]) == '0 && got_ports(m) == '0,
                  $sformatf("%s: a head of port %0d or %s left before cycle %0d", name, o,
                            m.describe(), t_trim));
    gd_log::check(got_ports(m3) == '0, $sformatf("%s: %s left before cycle %0d", name,
                                                 m3.describe(), t_trim));
    if (trim && by_fall) begin
      env.links[o].enable = 0;
      env.sb.output_down(o);
    end else if (trim) begin
      set_faulty(pmask_t'(1) << o);
      env.sb.output_down(o);
    end
    pending_feed(streams, streams2, !trim, 10);
    gd_log::check(!(trim && by_fall && env.links[o].link_up), $sformatf(
                  "%s: port %0d link did not fall", name, o));

    // o2's returns again, with x still blocked
    env.links[o2].return_every = 4;
    for (int n = 0; n < 2 * HOQ_TICK && !(got_ports(c[0])[o2] && got_ports(c[1])[o2] &&
                                        got_ports(m3)[o2]); n++)
      pending_feed(streams, streams2, !trim, 1);
    gd_log::check(got_ports(m)[x] == 1'b0, $sformatf("%s: %s left on port %0d while it was blocked",
                                                    name, m.describe(), x));
    env.links[x].ready_low_percent = 0;
    for (int n = 0; n < 400 && !got_ports(m)[x]; n++) pending_feed(streams, streams2, !trim, 1);

    // A fallen link comes back
    if (trim && by_fall) begin
      env.links[o].enable = 1;
      for (int n = 0; n < 2000 && !(env.links[o].link_up && env.links[o].mirror_have_pool); n++)
        pending_feed(streams, streams2, 0, 1);
      gd_log::check(env.links[o].mirror_have_pool, $sformatf(
                    "%s: port %0d got no advertisement after its link came back", name, o));
      env.sb.output_up(o);
    end

    // Without the trim, o returns only once x has let M's input go, because an output whose
    // pick holds another output waits for it, and o's second head would then age out
    if (!trim) begin
      $display("%s: port %0d's receiver returns again at %0d", name, o, env.now);
      env.links[o].return_every = 0;
      for (int n = 0; n < HOQ_TICK && !(got_ports(m) == f.mc_mask[0] && got_ports(k[0])[o] &&
                                        got_ports(k[1])[o]); n++)
        pending_feed(streams, streams2, 1, 1);
      for (int i = 0; i < 2; i++) left_in_time(name, o, k[i]);
    end

    for (int i = 0; i < 2; i++) left_in_time(name, o2, c[i]);
    t_c[0] = shown_at(o2, c[0]);
    t_c[1] = shown_at(o2, c[1]);
    if (t_c[0] > t_c[1]) begin
      longint t;
      t = t_c[0];
      t_c[0] = t_c[1];
      t_c[1] = t;
    end
    t_m3 = shown_at(o2, m3);
    $display("%s: %s port %0d at %0d, %s at port %0d in %0d and port %0d in %0d, the heads of port %0d in %0d and %0d",
             name, !trim ? "no trim of" : by_fall ? "link fell on" : "FAULTY written for", o,
             t_trim, m3.describe(), o2, t_m3,
             y, shown_at(y, m3), o2, t_c[0], t_c[1]);
    $display("%s: %s on %b, at port %0d in %0d and port %0d in %0d, the heads of port %0d in %0d and %0d",
             name, m.describe(), got_ports(m), o, shown_at(o, m), x, shown_at(x, m), o,
             shown_at(o, k[0]), shown_at(o, k[1]));
    gd_log::check(got_ports(m3) == f.mc_mask[1], $sformatf("%s: %s left on %b, its copy set is %b",
                                                        name, m3.describe(), got_ports(m3),
                                                        f.mc_mask[1]));
    if (trim)
      gd_log::check(t_m3 > t_c[0] && t_m3 < t_c[1], $sformatf(
                    "%s: %s at port %0d in cycle %0d, not between the heads in %0d and %0d", name,
                    m3.describe(), o2, t_m3, t_c[0], t_c[1]));
    else
      gd_log::check(t_m3 > t_c[1], $sformatf(
                    "%s: %s at port %0d in cycle %0d, ahead of the second head in %0d while the record stood on port %0d",
                    name, m3.describe(), o2, t_m3, t_c[1], o));
    gd_log::check(got_ports(m) == (trim ? pmask_t'(1) << x : f.mc_mask[0]), $sformatf(
                  "%s: %s left on %b, %b wanted", name, m.describe(), got_ports(m),
                  trim ? pmask_t'(1) << x : f.mc_mask[0]));
    if (!trim) begin
      longint t_k[2];
      t_k[0] = shown_at(o, k[0]);
      t_k[1] = shown_at(o, k[1]);
      if (t_k[0] > t_k[1]) begin
        longint t;
        t = t_k[0];
        t_k[0] = t_k[1];
        t_k[1] = t;
      end
      gd_log::check(shown_at(o, m) > t_k[0] && shown_at(o, m) < t_k[1], $sformatf(
                    "%s: %s at port %0d in cycle %0d, not between its heads in %0d and %0d", name,
                    m.describe(), o, shown_at(o, m), t_k[0], t_k[1]));
    end

    // Drain, with every old unicast packet for o that did not leave counted as FAULTY, or after
    // the fall as DEAD_OUT
    env.links[o].return_every = 0;
    env.links[o2].return_every = 0;
    drain(20000);
    foreach (want[q]) want[q] = 0;
    foreach (env.sb.expected[key]) begin
      gd_packet q;
      q = env.sb.expected[key].pkt;
      if (q.kind == KIND_UC && q.dst_id == 0 && !env.sb.expected[key].got_ports[o]) want[q.port]++;
    end
    final_checks('0);
    check_causes(by_fall ? CAUSE_DEAD_OUT : CAUSE_FAULTY, want);
    for (int q = 0; q < NUM_PORTS; q++) begin
      logic [31:0] count;
      env.fw.read_cause(q, CAUSE_DEAD_LINK, count);
      gd_log::check(count == ((by_fall && q == int'(o)) ? 1 : 0), $sformatf(
                    "%s: port %0d DEAD_LINK count %0d, %0d wanted for the trimmed copy", name, q,
                    count, (by_fall && q == int'(o)) ? 1 : 0));
    end
    if (trim && !by_fall) begin
      set_faulty('0);
      env.sb.output_up(o);
    end
  endtask

  task automatic forward_cases(string name, output bit found);
    found = 1;
    case (name)
      "tx_no_gap": test_tx_no_gap();
      "tx_no_gap_token": test_tx_no_gap_token();
      "pending_twice": test_pending_twice();
      "pending_prompt": test_pending_prompt();
      "pending_behind": test_pending_behind();
      "pending_trim": test_pending_trim(1);
      "pending_kept": test_pending_trim(0);
      "pending_trim_fall": test_pending_trim(1, 1);
      default: found = 0;
    endcase
  endtask
