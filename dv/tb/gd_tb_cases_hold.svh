// Credit hold cases on the whole switch, included in tb_top after the starvation cases

  localparam int unsigned HOLD_MTU = 1024;
  localparam int unsigned HOLD_HEAD_BYTES = 600;

  // Allowance past the mark for the discard and the return message of the dropped head's charge
  localparam int unsigned DISCARD_SLACK = 64;

  // Helpers

  function automatic bit listed(int unsigned p, int unsigned ports[$]);
    foreach (ports[i]) if (ports[i] == p) return 1;
    return 0;
  endfunction

  // Output o, two inputs with flagged heads and up to three streaming inputs. The multicast
  // source is a spare port where the build has one, else the first stream input.
  function automatic void hold_ports(output int unsigned o, ref int unsigned heads[$],
                                     ref int unsigned streams[$], output int unsigned mc_source);
    o = (NUM_PORTS > 5) ? 5 : NUM_PORTS - 1;
    heads.delete();
    heads.push_back((NUM_PORTS > 7) ? 7 : NUM_PORTS - 2);
    heads.push_back((NUM_PORTS > 5) ? 3 : NUM_PORTS - 3);
    streams.delete();
    for (int p = 0; p < NUM_PORTS && streams.size() < 3; p++)
      if (p != o && !listed(p, heads)) streams.push_back(p);
    mc_source = streams[0];
    for (int p = NUM_PORTS - 1; p >= 0; p--)
      if (p != o && !listed(p, heads) && !listed(p, streams)) mc_source = p;
  endfunction

  // No sender's count of outstanding units below zero, and output o's outstanding units within
  // what its receiver advertised
  function automatic void credit_sane(string name, int unsigned o);
    string bad;
    int unsigned sum;
    bad = "";
    for (int p = 0; p < NUM_PORTS; p++)
      for (int v = 0; v < NUM_VLS; v++)
        if (env.links[p].out[v] < 0)
          bad = {bad, $sformatf(" nic %0d vl%0d out %0d", p, v, env.links[p].out[v])};
    sum = 0;
    for (int v = 0; v < NUM_VLS; v++) begin
      if (env.links[o].mirror_out[v] < 0)
        bad = {bad, $sformatf(" port %0d vl%0d switch out %0d", o, v, env.links[o].mirror_out[v])};
      sum += (env.links[o].mirror_out[v] > int'(env.links[o].mirror_res[v])) ?
          env.links[o].mirror_out[v] : env.links[o].mirror_res[v];
    end
    if (env.links[o].mirror_have_pool && sum > env.links[o].mirror_pool)
      bad = {bad, $sformatf(" port %0d holds %0d units of a pool of %0d", o, sum,
                            env.links[o].mirror_pool)};
    gd_log::check(bad == "", $sformatf("%s: credit counters out of range:%s", name, bad));
  endfunction

  // Feed the streams until cycle t, or n cycles when t is negative
  task automatic stream_until(int unsigned streams[$], int unsigned dst, int unsigned sl,
                              longint t, int unsigned n = 0);
    if (t < 0) t = env.now + n;
    while (env.now < t) begin
      feed_streams(streams, dst, sl);
      step(1);
    end
  endtask

  // A flagged head that left in time: not before any flag could have come, so the streams
  // starved it, and not after the earliest mark, counting the idle latency to the pins
  function automatic void left_in_time(string name, int unsigned o, gd_packet k);
    longint t;
    t = shown_at(o, k);
    $display("%s: %s at port %0d %0d cycles after its arrival (flag from %0d, mark from %0d)",
             name, k.describe(), o, (t >= 0) ? t - k.t_in : -1, FLAG_EARLIEST, MARK_EARLIEST);
    gd_log::check(t >= 0, $sformatf("%s: %s never left on port %0d", name, k.describe(), o));
    if (t < 0) return;
    gd_log::check(t - k.t_in >= FLAG_EARLIEST, $sformatf(
                  "%s: %s left %0d cycles after its arrival, before any flag, so it was not starved",
                  name, k.describe(), t - k.t_in));
    gd_log::check(t - k.t_in < MARK_EARLIEST + IDLE_LATENCY, $sformatf(
                  "%s: %s left %0d cycles after its arrival, past its lifetime", name,
                  k.describe(), t - k.t_in));
  endfunction

  // Reach

  // Output o's receiver reserves nothing and advertises a pool of one cell less than the largest
  // legal packet, or with by_cap it advertises a reserve of one cell and a pool of 32 cells and
  // VL_CAP is set one cell below that packet, so no channel of o can ever hold it. Input h's head
  // H of that size is flagged and never fits. The streams must go on at the receiver's return
  // rate while H waits, and H is dropped as HOQ at its lifetime, its charge coming back to h then.
  task automatic test_hold_reach(bit by_cap);
    string name;
    int unsigned o;
    int unsigned h;
    int unsigned heads[$];
    int unsigned streams[$];
    int unsigned mc_source;
    int unsigned largest;
    int unsigned want[NUM_PORTS];
    int dst;
    int sl;
    gd_packet k;
    longint t_from;
    longint t_back;
    longint start_count;
    longint carried;
    real least;
    name = by_cap ? "credit_hold_reach_cap" : "credit_hold_reach";
    hold_ports(o, heads, streams, mc_source);
    if (streams.size() < 3) streams.push_back(heads[1]);
    h = heads[0];
    largest = units_of(HOLD_MTU + MIN_PKT_BYTES);
    if (by_cap) begin
      start_advertised(o, CELL_UNITS, 32 * CELL_UNITS);
      env.fw.write(REG_VL_CAP, largest - CELL_UNITS);
      foreach (env.links[p]) env.links[p].switch_vl_cap = largest - CELL_UNITS;
    end else begin
      start_advertised(o, 0, largest - CELL_UNITS);
    end
    gd_log::check(env.model.mtu == HOLD_MTU, $sformatf("%s: MTU %0d, the case assumes %0d", name,
                                                       env.model.mtu, HOLD_MTU));
    dst = dst_to(0, o);
    sl = sl_to(0, o, 0);
    gd_log::check(dst >= 0 && sl >= 0, $sformatf("%s: no destination or SL to port %0d vl0",
                                                 name, o));
    if (dst < 0 || sl < 0) return;
    env.links[o].recv_rate = link_rate_fixed(100);
    env.links[o].return_every = 2;
    stream_until(streams, dst, sl, -1, 400);

    k = directed(h, HOLD_MTU + MIN_PKT_BYTES, dst, sl);
    k.expect_drop = 1;
    env.links[h].push(k);
    while (k.t_in < 0) stream_until(streams, dst, sl, -1, 1);

    // Streams from the latest flag to the earliest mark. The receiver frees one unit every
    // return_every cycles and the streams always wait, so o carries a one-cell packet every
    // CELL_UNITS * return_every cycles. A hold on the channel would stop them for the whole span,
    // and we ask for three quarters of that rate to leave room for the credit loop.
    stream_until(streams, dst, sl, k.t_in + FLAG_LATEST + 20);
    t_from = env.now;
    start_count = env.links[o].recv_packets;
    stream_until(streams, dst, sl, k.t_in + MARK_EARLIEST);
    carried = env.links[o].recv_packets - start_count;
    least = 0.75 * real'(env.now - t_from) / real'(CELL_UNITS * env.links[o].return_every);
    $display("%s: %0d stream packets on port %0d in the %0d cycles from the latest flag of %s to its earliest mark, at least %0.1f wanted",
             name, carried, o, env.now - t_from, k.describe(), least);
    gd_log::check(real'(carried) >= least, $sformatf(
                  "%s: port %0d carried %0d stream packets while %s waited, at least %0.1f wanted",
                  name, o, carried, k.describe(), least));

    // The drop gives H's charge back to h
    t_back = -1;
    while (env.now < k.t_in + MARK_EARLIEST + HOQ_TICK + 4 * DISCARD_SLACK) begin
      stream_until(streams, dst, sl, -1, 1);
      if (env.links[h].out[k.vl] == 0) begin
        t_back = env.now;
        break;
      end
    end
    $display("%s: charge of %s back at input %0d %0d cycles after its arrival (mark from %0d to %0d)",
             name, k.describe(), h, (t_back >= 0) ? t_back - k.t_in : -1, MARK_EARLIEST,
             MARK_EARLIEST + HOQ_TICK);
    gd_log::check(t_back >= k.t_in + MARK_EARLIEST &&
                  t_back <= k.t_in + MARK_EARLIEST + HOQ_TICK + DISCARD_SLACK, $sformatf(
                  "%s: charge of %s back %0d cycles after its arrival, outside its lifetime",
                  name, k.describe(), (t_back >= 0) ? t_back - k.t_in : -1));
    gd_log::check(got_ports(k) == '0, $sformatf("%s: %s left on %b", name, k.describe(),
                                                got_ports(k)));

    env.links[o].return_every = 0;
    drain(8000);
    final_checks('0);
    foreach (want[p]) want[p] = (p == h);
    check_causes(CAUSE_HOQ, want);
  endtask

  // The receiver of the reach case, with input h's flagged head of 10 units, which the pool of
  // one cell less than the largest packet can hold. The interface specification gives such a
  // head the credit that comes back, so it must leave before its lifetime among the streams.
  task automatic test_hold_reach_fit();
    string name;
    int unsigned o;
    int unsigned heads[$];
    int unsigned streams[$];
    int unsigned mc_source;
    int dst;
    int sl;
    gd_packet k;
    name = "credit_hold_reach_fit";
    hold_ports(o, heads, streams, mc_source);
    if (streams.size() < 3) streams.push_back(heads[1]);
    start_advertised(o, 0, units_of(HOLD_MTU + MIN_PKT_BYTES) - CELL_UNITS);
    dst = dst_to(0, o);
    sl = sl_to(0, o, 0);
    gd_log::check(dst >= 0 && sl >= 0, $sformatf("%s: no destination or SL to port %0d vl0",
                                                 name, o));
    if (dst < 0 || sl < 0) return;
    gd_log::check(units_of(HOLD_HEAD_BYTES) <= env.links[o].adv_pool, $sformatf(
                  "%s: a head of %0d units cannot fit the pool of %0d", name,
                  units_of(HOLD_HEAD_BYTES), env.links[o].adv_pool));
    env.links[o].recv_rate = link_rate_fixed(100);
    env.links[o].return_every = 2;
    stream_until(streams, dst, sl, -1, 400);

    k = directed(heads[0], HOLD_HEAD_BYTES, dst, sl);
    env.links[heads[0]].push(k);
    for (int n = 0; n < MARK_EARLIEST + HOQ_TICK + 500 && !got_ports(k)[o]; n++)
      stream_until(streams, dst, sl, -1, 1);
    left_in_time(name, o, k);

    env.links[o].return_every = 0;
    drain(8000);
    final_checks('0);
    check_no_drops();
  endtask

  // Two holders

  // Inputs a and b each hold a flagged 10-unit head for output o among streams that take every
  // returned unit, both on VL 0 or a's on VL 0 and b's on VL 1, with a one-cell packet behind each
  // on the same channel. Both heads must leave before their lifetime, each ahead of its follower.
  task automatic test_hold_pair(bit two_vls);
    string name;
    int unsigned o;
    int unsigned heads[$];
    int unsigned streams[$];
    int unsigned mc_source;
    int dst;
    int sl[2];
    gd_packet k[2];
    gd_packet behind[2];
    name = two_vls ? "credit_hold_pair_vl" : "credit_hold_pair";
    hold_ports(o, heads, streams, mc_source);
    start_advertised(o, CELL_UNITS, 32 * CELL_UNITS);
    dst = dst_to(0, o);
    sl[0] = sl_to(0, o, 0);
    sl[1] = sl_to(0, o, two_vls ? 1 : 0);
    gd_log::check(dst >= 0 && sl[0] >= 0 && sl[1] >= 0, $sformatf(
                  "%s: no destination or SL to port %0d", name, o));
    if (dst < 0 || sl[0] < 0 || sl[1] < 0) return;
    env.links[o].recv_rate = link_rate_fixed(100);
    env.links[o].return_every = 2;
    stream_until(streams, dst, sl[0], -1, 400);

    for (int i = 0; i < 2; i++) begin
      k[i] = directed(heads[i], HOLD_HEAD_BYTES, dst, sl[i]);
      behind[i] = directed(heads[i], FLIT_BYTES, dst, sl[i]);
      env.links[heads[i]].push(k[i]);
      env.links[heads[i]].push(behind[i]);
    end
    for (int n = 0; n < MARK_EARLIEST + HOQ_TICK + 500; n++) begin
      if (got_ports(behind[0])[o] && got_ports(behind[1])[o]) break;
      stream_until(streams, dst, sl[0], -1, 1);
    end

    for (int i = 0; i < 2; i++) begin
      longint t_head;
      longint t_behind;
      left_in_time(name, o, k[i]);
      t_head = shown_at(o, k[i]);
      t_behind = shown_at(o, behind[i]);
      gd_log::check(t_head >= 0 && t_behind > t_head, $sformatf(
                    "%s: %s at port %0d in cycle %0d, %s behind it in cycle %0d", name,
                    k[i].describe(), o, t_head, behind[i].describe(), t_behind));
    end

    env.links[o].return_every = 0;
    drain(8000);
    final_checks('0);
    check_no_drops();
  endtask

  // Multicast between two holds

  // As in the pair, with both heads on VL 0 and a receiver that frees one unit every 4 cycles.
  // M arrives on VL 1 and leaves on VL 0, so that it does not queue behind a stream in its NIC.
  // Returns stop before either head can be flagged and start again once both are, so one of them
  // holds (o, VL 0) with nothing back. Then multicast packet M of one cell comes from another
  // input to o on VL 0 and one more output, so its copy to o is barred. Once returns start again,
  // the first holder's charge takes 40 cycles to come back, and M, which fits from the first
  // returned cell, has passed its 16-cycle wait by then. M must leave on both outputs once each,
  // between the first and the second head on o, and both heads before their lifetime.
  task automatic test_hold_mc();
    string name;
    int unsigned o;
    int unsigned heads[$];
    int unsigned streams[$];
    int unsigned mc_source;
    int unsigned other;
    pmask_t group;
    pmask_t copies;
    int dst;
    int sl;
    int mc_sl;
    gd_packet k[2];
    gd_packet m;
    longint t_first;
    longint t_second;
    longint t_mc;
    name = "credit_hold_mc";
    hold_ports(o, heads, streams, mc_source);
    other = heads[0];
    for (int p = NUM_PORTS - 1; p >= 0; p--)
      if (p != o && p != mc_source && !listed(p, heads) && !listed(p, streams)) other = p;
    group = '0;
    group[o] = 1'b1;
    group[other] = 1'b1;
    start_advertised(o, CELL_UNITS, 32 * CELL_UNITS, 1, group);
    dst = dst_to(0, o);
    sl = 0;
    mc_sl = 1;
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
    m = directed(mc_source, FLIT_BYTES, 0, mc_sl, KIND_MC);
    copies = env.model.fns[0].out_set(KIND_MC, 0, mc_source);
    env.links[mc_source].push(m);
    stream_until(streams, dst, sl, -1, 30);
    env.links[o].return_every = 4;

    for (int n = 0; n < 2 * HOQ_TICK + 500; n++) begin
      if (got_ports(k[0])[o] && got_ports(k[1])[o] && got_ports(m) == copies) break;
      stream_until(streams, dst, sl, -1, 1);
    end
    for (int i = 0; i < 2; i++) left_in_time(name, o, k[i]);
    t_mc = shown_at(o, m);
    t_first = shown_at(o, k[0]);
    t_second = shown_at(o, k[1]);
    if (t_first > t_second) begin
      longint t;
      t = t_first;
      t_first = t_second;
      t_second = t;
    end
    $display("%s: %s on %b, at port %0d in cycle %0d, the heads in %0d and %0d", name,
             m.describe(), got_ports(m), o, t_mc, t_first, t_second);
    gd_log::check(got_ports(m) == copies, $sformatf("%s: %s left on %b, its copy set is %b", name,
                                                    m.describe(), got_ports(m), copies));
    gd_log::check(t_mc > t_first && t_mc < t_second, $sformatf(
                  "%s: %s at port %0d in cycle %0d, not between the heads in %0d and %0d", name,
                  m.describe(), o, t_mc, t_first, t_second));

    env.links[o].return_every = 0;
    drain(8000);
    final_checks('0);
    check_no_drops();
  endtask

  // Link fall under a hold

  // Input h's flagged 10-unit head H holds (o, VL 0) while o's receiver returns nothing. Then o's
  // link falls for 300 cycles with the streams still coming, and comes back.
  //
  // Without granted, the receiver frees units for 10 cycles before the fall, half of H's charge,
  // so H is never granted. It loses its only output and is counted once as DEAD_OUT on h.
  //
  // With granted, the receiver stops taking flits after one and then returns every unit it owes,
  // so H is granted and shows at the pins, and the fall cuts it off there. It is then counted as
  // DEAD_LINK on o and not on h, along with every stream packet granted after it.
  //
  // Either way, every packet of h and the streams either leaves whole or is counted once, as
  // DEAD_OUT on its input or DEAD_LINK on o, and no other counter moves. After the fall the
  // streams run at the receiver's return rate again, and every credit counter stays in range.
  task automatic test_hold_fall(bit granted);
    string name;
    int unsigned o;
    int unsigned h;
    int unsigned heads[$];
    int unsigned streams[$];
    int unsigned mc_source;
    int dst;
    int sl;
    gd_packet k;
    longint t_fall;
    longint t_from;
    longint start_count;
    longint carried;
    real least;
    logic [31:0] count[NUM_PORTS][NUM_CAUSES];
    name = granted ? "credit_hold_fall_granted" : "credit_hold_fall";
    hold_ports(o, heads, streams, mc_source);
    if (streams.size() < 3) streams.push_back(heads[1]);
    h = heads[0];
    start_advertised(o, CELL_UNITS, 32 * CELL_UNITS);
    dst = dst_to(0, o);
    sl = sl_to(0, o, 0);
    gd_log::check(dst >= 0 && sl >= 0, $sformatf("%s: no destination or SL to port %0d vl0",
                                                 name, o));
    if (dst < 0 || sl < 0) return;
    env.links[o].recv_rate = link_rate_fixed(100);
    env.links[o].return_every = 2;
    stream_until(streams, dst, sl, -1, 400);

    k = directed(h, HOLD_HEAD_BYTES, dst, sl);
    env.links[h].push(k);
    while (k.t_in < 0) stream_until(streams, dst, sl, -1, 1);
    stream_until(streams, dst, sl, k.t_in + FLAG_EARLIEST - 40);
    env.links[o].return_every = 1 << 30;
    while (env.now < k.t_in + FLAG_LATEST + 40) begin
      stream_until(streams, dst, sl, -1, 1);
      credit_sane(name, o);
    end
    gd_log::check(got_ports(k) == '0 && shown_at(o, k) < 0, $sformatf(
                  "%s: %s left while its receiver returned nothing", name, k.describe()));

    if (granted) begin
      // One flit a day from here on
      env.links[o].recv_rate = 1;
      env.links[o].return_every = 0;
      for (int n = 0; n < 200 && shown_at(o, k) < 0; n++) begin
        stream_until(streams, dst, sl, -1, 1);
        credit_sane(name, o);
      end
      gd_log::check(shown_at(o, k) >= 0, $sformatf(
                    "%s: %s not at the pins of port %0d 200 cycles after its charge came back",
                    name, k.describe(), o));
      stream_until(streams, dst, sl, -1, 20);
      $display("%s: %s at the pins of port %0d %0d cycles after its arrival, the link falls %0d cycles later",
               name, k.describe(), o, shown_at(o, k) - k.t_in, env.now - shown_at(o, k));
    end else begin
      env.links[o].return_every = 2;
      for (int n = 0; n < 10; n++) begin
        stream_until(streams, dst, sl, -1, 1);
        credit_sane(name, o);
      end
      gd_log::check(shown_at(o, k) < 0, $sformatf("%s: %s granted before the fall", name,
                                                  k.describe()));
    end

    // Fall and return
    env.links[o].enable = 0;
    env.sb.output_down(o);
    t_fall = env.now;
    while (env.now < t_fall + 300) begin
      stream_until(streams, dst, sl, -1, 1);
      credit_sane(name, o);
    end
    gd_log::check(!env.links[o].link_up, $sformatf("%s: port %0d link did not fall", name, o));
    env.links[o].recv_rate = link_rate_fixed(100);
    env.links[o].return_every = 2;
    env.links[o].enable = 1;
    for (int n = 0; n < 2000 && !(env.links[o].link_up && env.links[o].mirror_have_pool); n++) begin
      stream_until(streams, dst, sl, -1, 1);
      credit_sane(name, o);
    end
    gd_log::check(env.links[o].mirror_have_pool, $sformatf(
                  "%s: port %0d got no advertisement after the link came back", name, o));
    stream_until(streams, dst, sl, -1, 40);
    env.sb.output_up(o);

    // Streams again, at the return rate less a quarter as in the reach case, after the fresh
    // pool of 32 cells has been taken
    stream_until(streams, dst, sl, -1, 200);
    t_from = env.now;
    start_count = env.links[o].recv_packets;
    while (env.now < t_from + 1000) begin
      stream_until(streams, dst, sl, -1, 1);
      credit_sane(name, o);
    end
    carried = env.links[o].recv_packets - start_count;
    least = 0.75 * real'(env.now - t_from) / real'(CELL_UNITS * env.links[o].return_every);
    $display("%s: %0d stream packets on port %0d in %0d cycles after the link came back, at least %0.1f wanted",
             name, carried, o, env.now - t_from, least);
    gd_log::check(real'(carried) >= least, $sformatf(
                  "%s: port %0d carried %0d stream packets after the link came back, at least %0.1f wanted",
                  name, o, carried, least));

    env.links[o].return_every = 0;
    drain(20000);
    final_checks('0);
    gd_log::check(got_ports(k) == '0, $sformatf("%s: %s left on %b after its output fell", name,
                                                k.describe(), got_ports(k)));

    // Counters
    read_all_causes(count);
    begin
      int unsigned senders[$];
      longint lost;
      longint counted;
      senders = streams;
      senders.push_back(h);
      lost = 0;
      foreach (env.sb.expected[key]) begin
        gd_expect e;
        e = env.sb.expected[key];
        if (listed(e.pkt.port, senders) && e.pkt.is_data() && !e.got_ports[o] && !e.left_ports[o])
          lost++;
      end
      counted = count[o][CAUSE_DEAD_LINK];
      foreach (senders[i]) counted += count[senders[i]][CAUSE_DEAD_OUT];
      $display("%s: %s counted %0d DEAD_OUT on port %0d; %0d packets of port %0d and the streams lost, %0d DEAD_OUT on their inputs, %0d DEAD_LINK on port %0d",
               name, k.describe(), count[h][CAUSE_DEAD_OUT], h, lost, h,
               counted - count[o][CAUSE_DEAD_LINK], count[o][CAUSE_DEAD_LINK], o);
      gd_log::check(count[h][CAUSE_DEAD_OUT] == (granted ? 0 : 1), $sformatf(
                    "%s: port %0d DEAD_OUT count %0d for the held head, expected %0d", name, h,
                    count[h][CAUSE_DEAD_OUT], granted ? 0 : 1));
      gd_log::check(lost == counted, $sformatf(
                    "%s: %0d packets lost, %0d counted as DEAD_OUT or DEAD_LINK", name, lost,
                    counted));
      for (int p = 0; p < NUM_PORTS; p++)
        for (int c = 0; c < NUM_CAUSES; c++) begin
          bit free;
          free = (c == int'(CAUSE_DEAD_OUT) && listed(p, senders)) ||
              (c == int'(CAUSE_DEAD_LINK) && p == int'(o));
          if (!free) begin
            cause_e which;
            which = cause_e'(c);
            gd_log::check(count[p][c] == 0, $sformatf("%s: port %0d %s count %0d, expected 0",
                                                      name, p, which.name(), count[p][c]));
          end
        end
    end
  endtask

  task automatic hold_cases(string name, output bit found);
    found = 1;
    case (name)
      "credit_hold_reach": test_hold_reach(0);
      "credit_hold_reach_cap": test_hold_reach(1);
      "credit_hold_reach_fit": test_hold_reach_fit();
      "credit_hold_pair": test_hold_pair(0);
      "credit_hold_pair_vl": test_hold_pair(1);
      "credit_hold_mc": test_hold_mc();
      "credit_hold_fall": test_hold_fall(0);
      "credit_hold_fall_granted": test_hold_fall(1);
      default: found = 0;
    endcase
  endtask
