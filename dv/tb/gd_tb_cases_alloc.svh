// Allocator cases on the whole switch: lone heads beside streams, a head at its reach and a
// multicast short of credit, included in tb_top after the credit hold cases

  localparam int unsigned LONE_PROBES = 12;
  localparam int unsigned SHALLOW_VL = (NUM_VLS > 3) ? 3 : NUM_VLS - 1;

  // Helpers

  task automatic set_vl_arbitration(logic [NUM_VLS-1:0] high, int unsigned limit);
    env.fw.write(REG_VL_HIGH, 32'(high));
    env.fw.write(REG_HIGH_LIMIT, limit);
    for (int v = 0; v < NUM_VLS; v++) env.fw.write(REG_VL_WEIGHT + 16'(4 * v), 1);
  endtask

  // Full flits that the reset BACKLOG caps let wait at an output in front of a full flit that
  // it takes from the read engine
  localparam int unsigned LONE_PLACES =
      (BACKLOG_FLITS_RESET < BACKLOG_BYTES_RESET / FLIT_BYTES) ?
      BACKLOG_FLITS_RESET - 1 : BACKLOG_BYTES_RESET / FLIT_BYTES - 1;

  // Bound on the header-in to header-out time of a lone head that the VL arbitration picks
  // next. When its request meets the output, the output may be sending one packet of the stream
  // and may have committed the next one. The arbitration then hands the output to the lone head's
  // VL, since a VL of weight 1 ends its turn with each packet of more than one unit and a high VL
  // goes first while the high limit is not reached. Every further packet that the arbitration
  // lets in first is counted in ahead. The idle latency covers the pipeline, and each packet
  // ahead holds the output for its flits at the 200 Gb/s link rate, rounded up to whole cycles
  // because the link takes a flit only in a cycle in which it has room for the whole flit.
  //
  // The read engine outruns the link, so a stream also keeps a backlog of issued flits in the
  // output. The output takes the lone head's flit only while the flits issued and not yet taken
  // by the link, plus that flit, are within both caps, so at most LONE_PLACES flits are in front
  // of it: 9 at reset in the small and network builds, 5 of 128 bytes at full size. The packets
  // ahead are issued just before it and are among them, so only the rest, flits of earlier
  // stream packets, add one flit time each at the link rate.
  function automatic int unsigned lone_backlog(int unsigned ahead, int unsigned cells);
    return (LONE_PLACES > ahead * cells) ? LONE_PLACES - ahead * cells : 0;
  endfunction

  function automatic real lone_bound(int unsigned ahead, int unsigned cells);
    return real'(IDLE_LATENCY) + real'(ahead) * $ceil(real'(cells) * CELL_CYCLES) +
        real'(lone_backlog(ahead, cells)) * CELL_CYCLES;
  endfunction

  // Packets that started on output o after lone packet k arrived and before k started
  function automatic int unsigned started_between(int unsigned o, gd_packet k, longint t);
    int unsigned n;
    n = 0;
    foreach (env.links[o].arrival_log[i])
      if (env.links[o].arrival_log[i].t_sop > k.t_in && env.links[o].arrival_log[i].t_sop < t) n++;
    return n;
  endfunction

  // Keep input p's NIC at depth packets on each VL of vls, one cell each, all to destination dst
  function automatic void keep_fed_vls(int unsigned p, int unsigned depth, int unsigned dst,
                                       int unsigned sls[$]);
    foreach (sls[i]) begin
      int unsigned v;
      v = env.model.nic_vl(sls[i]);
      while (env.links[p].queue[v].size() < depth)
        env.links[p].push(directed(p, FLIT_BYTES, dst, sls[i]));
    end
  endfunction

  // Lone heads beside streams

  // Input a streams packets of stream_cells cells on VL stream_vl to output o, which sends at the
  // link rate. At a changing phase, one lone one-cell packet at a time arrives at a on VL 0 for
  // o and must be at the pins of o within the bound. With high set, VL 0 is the only high VL, so
  // the output prefers it whenever it is offered. With rival set, input b also streams 2-cell
  // packets on VL 0 to o. The lone packet may then lose one round to b and wait for one more
  // stream packet of a, and a must get at least half of o's packets less two, because the
  // turns alternate between VL 0 and stream_vl and only a sends on stream_vl.
  task automatic test_lone_head(string name, int unsigned stream_cells, int unsigned stream_vl,
                                bit high, bit rival);
    int unsigned o;
    int unsigned a;
    int unsigned b;
    int unsigned streams[$];
    int unsigned ahead;
    int dst;
    int sl_lone;
    int sl_stream;
    real bound;
    longint worst;
    int unsigned worst_between;
    longint t_from;
    longint start_count;
    longint carried;
    real capacity;
    int unsigned from_a;
    int unsigned from_b;
    gd_packet probes[$];
    starve_ports(o, a, streams);
    b = streams[0];
    start_advertised(o, reserve_for(1024), BUF_UNITS);
    set_vl_arbitration(high ? 1 : 0, 255);
    dst = dst_to(0, o);
    sl_lone = sl_to(0, o, 0);
    sl_stream = sl_to(0, o, stream_vl);
    gd_log::check(dst >= 0 && sl_lone >= 0 && sl_stream >= 0 && stream_vl > 0, $sformatf(
                  "%s: no destination or SL to port %0d vl0 and vl%0d", name, o, stream_vl));
    if (dst < 0 || sl_lone < 0 || sl_stream < 0 || stream_vl == 0) return;
    env.links[o].recv_rate = link_rate_fixed(100);
    ahead = rival ? 4 : 2;
    bound = lone_bound(ahead, rival ? 2 : stream_cells);
    $display("%s: bound %0.1f cycles, %0d idle, %0d packets ahead of %0.0f cycles and %0d backlog flits of %0.2f",
             name, bound, IDLE_LATENCY, ahead, $ceil(real'(rival ? 2 : stream_cells) * CELL_CYCLES),
             lone_backlog(ahead, rival ? 2 : stream_cells), CELL_CYCLES);

    // Streams until a's queue for o is backlogged
    for (int n = 0; n < 400; n++) begin
      keep_fed(a, 4, stream_cells * FLIT_BYTES, dst, sl_stream);
      if (rival) keep_fed(b, 4, 2 * FLIT_BYTES, dst, sl_lone);
      step(1);
    end

    // Lone packets, each after the one before has left
    env.links[o].arrival_log.delete();
    env.links[o].log_arrivals = 1;
    t_from = env.now;
    start_count = env.links[o].recv_packets;
    worst = -1;
    worst_between = 0;
    for (int i = 0; i < LONE_PROBES; i++) begin
      gd_packet k;
      longint t;
      k = directed(a, FLIT_BYTES, dst, sl_lone);
      env.links[a].push(k);
      probes.push_back(k);
      for (int n = 0; n < MARK_EARLIEST + HOQ_TICK && shown_at(o, k) < 0; n++) begin
        keep_fed(a, 4, stream_cells * FLIT_BYTES, dst, sl_stream);
        if (rival) keep_fed(b, 4, 2 * FLIT_BYTES, dst, sl_lone);
        step(1);
      end
      t = shown_at(o, k);
      gd_log::check(k.t_in >= 0 && t >= 0 && real'(t - k.t_in) <= bound, $sformatf(
                    "%s: %s at port %0d %0d cycles after its arrival, bound %0.1f, %0d packets started there in between",
                    name, k.describe(), o, (t >= 0 && k.t_in >= 0) ? t - k.t_in : -1, bound,
                    (t >= 0 && k.t_in >= 0) ? started_between(o, k, t) : -1));
      if (t >= 0 && k.t_in >= 0 && t - k.t_in > worst) begin
        worst = t - k.t_in;
        worst_between = started_between(o, k, t);
      end
      if (t < 0) break;
      for (int n = 0; n < 5 + 3 * i; n++) begin
        keep_fed(a, 4, stream_cells * FLIT_BYTES, dst, sl_stream);
        if (rival) keep_fed(b, 4, 2 * FLIT_BYTES, dst, sl_lone);
        step(1);
      end
    end

    // The stream was real: at least half of what o can carry at the link rate
    carried = env.links[o].recv_packets - start_count;
    capacity = real'(env.now - t_from) / (real'(rival ? 2 : stream_cells) * CELL_CYCLES);
    from_a = 0;
    from_b = 0;
    foreach (env.links[o].arrival_log[i]) begin
      if (env.links[o].arrival_log[i].tag_port() == a) from_a++;
      if (env.links[o].arrival_log[i].tag_port() == b) from_b++;
    end
    env.links[o].log_arrivals = 0;
    $display("%s: %0d lone packets from input %0d on port %0d, the longest %0d cycles from header in to header out with %0d packets started in between (bound %0.1f); port %0d carried %0d packets in %0d cycles (%0d from input %0d, %0d from input %0d), room for %0.1f",
             name, probes.size(), a, o, worst, worst_between, bound, o, carried, env.now - t_from, from_a, a,
             from_b, b, capacity);
    gd_log::check(real'(carried) >= 0.5 * capacity, $sformatf(
                  "%s: port %0d carried %0d packets in %0d cycles, at least %0.1f wanted", name, o,
                  carried, env.now - t_from, 0.5 * capacity));
    if (rival)
      gd_log::check(2 * from_a + 4 >= from_a + from_b, $sformatf(
                    "%s: input %0d got %0d of the %0d packets of inputs %0d and %0d on port %0d",
                    name, a, from_a, from_a + from_b, a, b, o));

    drain(20000);
    final_checks('0);
    check_no_drops();
  endtask

  // Lone head at weighted VL turns

  localparam int unsigned WAIT_PORT = 3;
  localparam int unsigned WAIT_LONE = 2;
  localparam int unsigned WAIT_RIVAL = 1;
  localparam int unsigned WAIT_PROBES = 16;
  localparam int unsigned WAIT_SETTLE = 40;

  // Packets that output o may start before a ready unicast head H on a free output, counted from
  // the cycle in which the request stage first sees H (allocator design, Wait on a free output):
  // B = 2 + K + (K + 1) A. One other input asks on H's VL (K = 1). VL 1 ends its turn with each
  // 2-cell packet, since its weight is one unit, so one packet of another VL runs between two
  // turns of VL 0 (A = 1).
  localparam int unsigned WAIT_BOUND = 5;

  // Packets on output o that started after k arrived but whose last flit the read engine issued
  // before the request stage first saw k. B leaves these out, because they were neither in
  // service nor committed behind it then. On an idle switch k is seen in cycle h, commits in h+1
  // and has its first flit issued in h+3, which shows at the pins idle cycles after arrival.
  // Input WAIT_LONE sends nothing else, so h is as far from the arrival under load as when idle.
  // The link takes a flit in every cycle, so each flit shows at the pins a fixed time after its
  // issue, and a last flit issued by h-1 shows by arrival + idle - 4.
  function automatic int unsigned ended_before_seen(int unsigned o, gd_packet k, longint t,
                                                    longint idle);
    int unsigned n;
    n = 0;
    foreach (env.links[o].arrival_log[i])
      if (env.links[o].arrival_log[i].t_sop > k.t_in && env.links[o].arrival_log[i].t_sop < t &&
          env.links[o].arrival_log[i].t_eop <= k.t_in + idle - 4)
        n++;
    return n;
  endfunction

  // Start of a VL 0 turn at output o: the sop of a VL 0 packet right after a VL 1 packet, among
  // the log entries from index from on, or -1
  function automatic longint turn_start(int unsigned o, ref int unsigned from);
    longint r;
    r = -1;
    for (; from < env.links[o].arrival_log.size(); from++)
      if (from > 0 && env.links[o].arrival_log[from].header().vl == 0 &&
          env.links[o].arrival_log[from - 1].header().vl == 1)
        r = env.links[o].arrival_log[from].t_sop;
    return r;
  endfunction

  function automatic void feed_weighted(int unsigned dst, int unsigned sl0, int unsigned sl1);
    keep_fed(WAIT_RIVAL, 4, 2 * FLIT_BYTES, dst, sl0);
    keep_fed(0, 4, 2 * FLIT_BYTES, dst, sl1);
    keep_fed(WAIT_PORT, 4, 2 * FLIT_BYTES, dst, sl1);
  endfunction

  // Output 3 sends at the flit rate with VL 0 weighted 4 units and VL 1 one unit, no high VL.
  // Input 1 streams 2-cell VL 0 packets to it, inputs 0 and 3 stream 2-cell VL 1 packets, and
  // input 2 sends one lone one-cell VL 0 packet at a time. Each probe arrives one cycle later
  // after the start of a VL 0 turn than the one before, so the probes sweep more than a whole
  // round of turns. Each must leave with at most B packets started on output 3 between its
  // arrival and its own start, beside those that had left the read engine before it was seen.
  task automatic test_wait_weighted();
    string name;
    int unsigned o;
    int dst;
    int sl0;
    int sl1;
    gd_packet k0;
    longint idle;
    longint t_from;
    int unsigned seen;
    int unsigned first_offset;
    int unsigned worst;
    int unsigned worst_probe;
    int unsigned places;
    int unsigned flits;
    int unsigned from_input[NUM_PORTS];
    real capacity;
    name = "wait_weighted";
    o = WAIT_PORT;
    start_advertised(o, reserve_for(1024), BUF_UNITS);
    env.fw.write(REG_VL_HIGH, 0);
    env.fw.write(REG_HIGH_LIMIT, 0);
    for (int v = 0; v < NUM_VLS; v++)
      env.fw.write(REG_VL_WEIGHT + 16'(4 * v), (v == 0) ? 4 : 1);
    dst = dst_to(0, o);
    sl0 = sl_to(0, o, 0);
    sl1 = sl_to(0, o, 1);
    gd_log::check(dst >= 0 && sl0 >= 0 && sl1 >= 0 && env.model.nic_vl(sl0) == 0 &&
                  env.model.nic_vl(sl1) == 1,
                  $sformatf("%s: no destination or SL to port %0d vl0 and vl1", name, o));
    if (dst < 0 || sl0 < 0 || sl1 < 0) return;

    // Idle latency of the lone packet
    k0 = directed(WAIT_LONE, FLIT_BYTES, dst, sl0);
    env.links[WAIT_LONE].push(k0);
    for (int n = 0; n < 200 && shown_at(o, k0) < 0; n++) step(1);
    idle = (shown_at(o, k0) >= 0 && k0.t_in >= 0) ? shown_at(o, k0) - k0.t_in : -1;
    gd_log::check(idle >= 0 && idle <= IDLE_LATENCY, $sformatf(
                  "%s: idle header-in to header-out %0d cycles, at most %0d", name, idle,
                  IDLE_LATENCY));
    if (idle < 0) return;

    // Streams until every queue for o is backlogged
    for (int n = 0; n < 400; n++) begin
      feed_weighted(dst, sl0, sl1);
      step(1);
    end

    // Probes
    env.links[o].arrival_log.delete();
    env.links[o].log_arrivals = 1;
    t_from = env.now;
    seen = 0;
    worst = 0;
    worst_probe = 0;
    first_offset = 0;
    for (int i = 0; i < WAIT_PROBES; i++) begin
      gd_packet k;
      longint r;
      longint t;
      int unsigned between;
      int unsigned early;
      for (int n = 0; n < WAIT_SETTLE; n++) begin
        feed_weighted(dst, sl0, sl1);
        step(1);
      end
      void'(turn_start(o, seen));
      r = -1;
      for (int n = 0; n < 200 && r < 0; n++) begin
        feed_weighted(dst, sl0, sl1);
        step(1);
        r = turn_start(o, seen);
      end
      gd_log::check(r >= 0, $sformatf("%s: no VL 0 turn started on port %0d", name, o));
      if (r < 0) break;
      for (int n = 0; n < i; n++) begin
        feed_weighted(dst, sl0, sl1);
        step(1);
      end
      k = directed(WAIT_LONE, FLIT_BYTES, dst, sl0);
      env.links[WAIT_LONE].push(k);
      for (int n = 0; n < MARK_EARLIEST + HOQ_TICK && shown_at(o, k) < 0; n++) begin
        feed_weighted(dst, sl0, sl1);
        step(1);
      end
      t = shown_at(o, k);
      gd_log::check(k.t_in >= 0 && t >= 0, $sformatf("%s: %s not at port %0d", name,
                                                     k.describe(), o));
      if (k.t_in < 0 || t < 0) break;

      // One cycle later in the phase than the probe before
      if (i == 0) first_offset = k.t_in - r;
      gd_log::check(k.t_in - r == first_offset + i, $sformatf(
                    "%s: probe %0d arrived %0d cycles after a VL 0 turn started, %0d planned", name,
                    i, k.t_in - r, first_offset + i));

      between = started_between(o, k, t);
      early = ended_before_seen(o, k, t, idle);
      $display("%s: probe %0d in at %0d, %0d after a VL 0 turn start, out after %0d cycles, %0d packets started in between, %0d of them read before it was seen",
               name, i, k.t_in, k.t_in - r, t - k.t_in, between, early);
      gd_log::check(between <= WAIT_BOUND + early, $sformatf(
                    "%s: %s arrived %0d cycles after a VL 0 turn start and left after %0d cycles with %0d packets started on port %0d in between, %0d of them read before it was seen, bound %0d more",
                    name, k.describe(), k.t_in - r, t - k.t_in, between, o, early, WAIT_BOUND));
      if (between - early > worst) begin
        worst = between - early;
        worst_probe = i;
      end
    end

    // The streams were real: o busy most of the window, with every stream input served
    places = (BACKLOG_FLITS_RESET < BACKLOG_BYTES_RESET / FLIT_BYTES) ? BACKLOG_FLITS_RESET :
        BACKLOG_BYTES_RESET / FLIT_BYTES;
    capacity = real'(env.now - t_from) * ((places < 7) ? real'(places) / 7.0 : 1.0);
    flits = 0;
    foreach (from_input[p]) from_input[p] = 0;
    foreach (env.links[o].arrival_log[i]) begin
      flits += env.links[o].arrival_log[i].flits.size();
      if (env.links[o].arrival_log[i].tag_port() < NUM_PORTS)
        from_input[env.links[o].arrival_log[i].tag_port()]++;
    end
    env.links[o].log_arrivals = 0;
    $display("%s: idle latency %0d, worst %0d packets counted against the bound %0d (probe %0d); port %0d carried %0d flits in %0d cycles, room for %0.1f (%0.3f); packets from inputs 0 to 3: %0d %0d %0d %0d",
             name, idle, worst, WAIT_BOUND, worst_probe, o, flits, env.now - t_from, capacity,
             real'(flits) / capacity, from_input[0], from_input[1], from_input[2], from_input[3]);
    gd_log::check(real'(flits) > 0.5 * capacity, $sformatf(
                  "%s: port %0d carried %0d flits in %0d cycles, more than %0.1f wanted", name, o,
                  flits, env.now - t_from, 0.5 * capacity));
    gd_log::check(from_input[0] > 0 && from_input[WAIT_RIVAL] > 0 && from_input[WAIT_PORT] > 0,
                  $sformatf("%s: a stream input sent nothing on port %0d", name, o));

    drain(20000);
    final_checks('0);
    check_no_drops();
  endtask

  // Head at its reach

  // Output o's receiver reserves one cell per VL and advertises a pool that leaves VL 0 a reach
  // of exactly the largest legal packet. Input h's head H of that size waits on VL 0 while the
  // stream inputs send one-cell packets on every other VL, which o sends at the flit rate and
  // which take every unit that comes back. H fits only once the others are at their reserves, so
  // it is starved until its flag, and the interface specification then gives it the credit that
  // comes back because its charge is within its reach. It must leave before its lifetime.
  task automatic test_reach_flagged();
    string name;
    int unsigned o;
    int unsigned h;
    int unsigned streams[$];
    int unsigned charge;
    int unsigned pool;
    int unsigned sls[$];
    int dst;
    int sl_head;
    gd_packet k;
    logic [31:0] count;
    name = "reach_flagged";
    starve_ports(o, h, streams);
    charge = units_of(1024 + MIN_PKT_BYTES);
    pool = charge + (NUM_VLS - 1) * CELL_UNITS;
    start_advertised(o, CELL_UNITS, pool);
    dst = dst_to(0, o);
    sl_head = sl_to(0, o, 0);
    for (int v = 1; v < NUM_VLS; v++) if (sl_to(0, o, v) >= 0) sls.push_back(sl_to(0, o, v));
    gd_log::check(dst >= 0 && sl_head >= 0 && sls.size() == NUM_VLS - 1, $sformatf(
                  "%s: no destination or SL to every VL of port %0d", name, o));
    if (dst < 0 || sl_head < 0 || sls.size() != NUM_VLS - 1) return;
    gd_log::check(VL_CAP_DEFAULT >= charge, $sformatf("%s: VL_CAP %0d below the charge %0d", name,
                                                      VL_CAP_DEFAULT, charge));
    $display("%s: port %0d reserves %0d units per VL in a pool of %0d, reach of vl0 %0d, head charge %0d",
             name, o, CELL_UNITS, pool, pool - (NUM_VLS - 1) * CELL_UNITS, charge);

    foreach (streams[i]) keep_fed_vls(streams[i], 2, dst, sls);
    for (int n = 0; n < 400; n++) begin
      foreach (streams[i]) keep_fed_vls(streams[i], 2, dst, sls);
      step(1);
    end

    k = directed(h, 1024 + MIN_PKT_BYTES, dst, sl_head);
    env.links[h].push(k);
    for (int n = 0; n < MARK_EARLIEST + HOQ_TICK + 500 && !got_ports(k)[o]; n++) begin
      foreach (streams[i]) keep_fed_vls(streams[i], 2, dst, sls);
      step(1);
    end
    left_in_time(name, o, k);
    env.fw.read_cause(h, CAUSE_HOQ, count);
    gd_log::check(count == 0, $sformatf("%s: port %0d HOQ count %0d", name, h, count));

    drain(20000);
    final_checks('0);
    check_no_drops();
  endtask

  // Head at its reach beside VLs that commit in every cycle

  // Cycles from a head's flag to its commit when its charge is its reach and every unit of its
  // channel is already back, after the allocator design's credit hold table. R reads the flag
  // two cycles after drop raises it (voq registers it first) and takes the claim, the credit
  // hold is in tx's figures at f+5 and E judges the other VLs on their room at f+7, and the
  // debits judged on plain figures up to f+6 leave C and E by f+9. H then fits in E, commits in
  // M1 once the output is offered, after the one-cell packet in service and one pending, and is
  // one cycle later on the grant port.
  localparam int unsigned HELD_FIT_CYCLES = 2 + 9 + 1 + 2 + 1;

  // Reserve in cells that the other VLs of the reach case share, enough for one-cell packets at
  // a flit per cycle around the credit loop of an idle switch, which is also the most cycles
  // that the VL 0 stream's units take to come back
  localparam int unsigned HELD_LOOP_CELLS = 64;

  // Keep input p's NIC at depth packets of length bytes on the VL of each SL of sls, all to
  // destination dst
  function automatic void keep_fed_sls(int unsigned p, int unsigned depth, int unsigned length,
                                       int unsigned dst, int unsigned sls[$]);
    foreach (sls[i]) begin
      int unsigned v;
      v = env.model.nic_vl(sls[i]);
      while (env.links[p].queue[v].size() < depth)
        env.links[p].push(directed(p, length, dst, sls[i]));
    end
  endfunction

  // Output o's receiver reserves nothing on VL 0 and a share of HELD_LOOP_CELLS on every other
  // VL, and advertises a pool that leaves VL 0 a reach of exactly the largest legal packet. One
  // stream input sends 58-byte one-cell packets on every VL but VL 0, which o takes within their
  // reserves, and a second one sends them on VL 0, which take the pool. Input h's head H of the
  // largest size waits on VL 0 and fits only once the VL 0 stream has nothing out, so it is
  // starved until its flag. Its credit hold then bars the VL 0 stream, whose units come back
  // while the other VLs commit in nearly every cycle on their room. Every debit of those is
  // taken off H's figure unless the hold leaves off the debits that the room covers (design
  // review, CR3). H must leave after its earliest flag and within one credit loop and
  // HELD_FIT_CYCLES of its latest one. The stimulus holds when the other VLs started at least
  // nine packets in the ten cycles before the one that H's close of the output leaves idle, and
  // the VL 0 stream's last packet started at least twelve cycles before H, so that its units came
  // back while the others committed.
  task automatic test_reach_held();
    string name;
    int unsigned o;
    int unsigned h;
    int unsigned streams[$];
    int unsigned charge;
    int unsigned reserve;
    int unsigned pool;
    int unsigned sls[$];
    int unsigned started;
    int unsigned stream0;
    int dst;
    int sl_head;
    gd_packet k;
    longint t;
    longint t_from;
    longint t_last0;
    longint waited;
    longint bound;
    logic [31:0] count;
    name = "reach_held";
    starve_ports(o, h, streams);
    charge = units_of(1024 + MIN_PKT_BYTES);
    reserve = ((HELD_LOOP_CELLS + NUM_VLS - 2) / (NUM_VLS - 1)) * CELL_UNITS;
    pool = charge + (NUM_VLS - 1) * reserve;
    env.links[o].adv_vl_reserve[0] = 0;
    start_advertised(o, reserve, pool);
    dst = dst_to(0, o);
    sl_head = sl_to(0, o, 0);
    for (int v = 1; v < NUM_VLS; v++) if (sl_to(0, o, v) >= 0) sls.push_back(sl_to(0, o, v));
    gd_log::check(dst >= 0 && sl_head >= 0 && sls.size() == NUM_VLS - 1, $sformatf(
                  "%s: no destination or SL to every VL of port %0d", name, o));
    if (dst < 0 || sl_head < 0 || sls.size() != NUM_VLS - 1) return;
    gd_log::check(VL_CAP_DEFAULT >= charge && VL_CAP_DEFAULT >= reserve, $sformatf(
                  "%s: VL_CAP %0d below the charge %0d or the reserve %0d", name, VL_CAP_DEFAULT,
                  charge, reserve));
    stream0 = streams[1];
    bound = FLAG_LATEST + HELD_LOOP_CELLS + HELD_FIT_CYCLES + IDLE_LATENCY;
    $display("%s: port %0d reserves nothing on vl0 and %0d units on every other VL in a pool of %0d, reach of vl0 %0d, head charge %0d",
             name, o, reserve, pool, pool - (NUM_VLS - 1) * reserve, charge);

    for (int n = 0; n < 400; n++) begin
      keep_fed_sls(streams[0], 2, 58, dst, sls);
      keep_fed(stream0, 4, 58, dst, sl_head);
      step(1);
    end

    env.links[o].arrival_log.delete();
    env.links[o].log_arrivals = 1;
    k = directed(h, 1024 + MIN_PKT_BYTES, dst, sl_head);
    env.links[h].push(k);
    t_from = -1;
    for (int n = 0; n < MARK_EARLIEST + HOQ_TICK + 500 && !got_ports(k)[o]; n++) begin
      keep_fed_sls(streams[0], 2, 58, dst, sls);
      keep_fed(stream0, 4, 58, dst, sl_head);
      step(1);
      if (t_from < 0 && k.t_in >= 0) t_from = env.now;
    end
    t = shown_at(o, k);
    t_last0 = t_from;
    foreach (env.links[o].arrival_log[i]) begin
      if (env.links[o].arrival_log[i].tag_port() == stream0 &&
          env.links[o].arrival_log[i].t_sop > t_last0 &&
          (t < 0 || env.links[o].arrival_log[i].t_sop < t))
        t_last0 = env.links[o].arrival_log[i].t_sop;
    end
    waited = ((t >= 0) ? t : env.now) - t_last0;
    started = 0;
    foreach (env.links[o].arrival_log[i]) begin
      if (env.links[o].arrival_log[i].tag_port() == streams[0] &&
          env.links[o].arrival_log[i].t_sop >= ((t >= 0) ? t : env.now) - 11 &&
          env.links[o].arrival_log[i].t_sop < ((t >= 0) ? t : env.now) - 1)
        started++;
    end
    env.links[o].log_arrivals = 0;
    $display("%s: %s %s port %0d %0d cycles after its arrival (flag from %0d to %0d, bound %0d, mark from %0d); the last VL 0 stream packet started there %0d cycles before it, and %0d packets of the other VLs in the ten cycles before the last",
             name, k.describe(), (t >= 0) ? "at" : "not at", o,
             (t >= 0 && k.t_in >= 0) ? t - k.t_in : env.now - k.t_in, FLAG_EARLIEST, FLAG_LATEST,
             bound, MARK_EARLIEST, waited, started);
    gd_log::check(t >= 0 && k.t_in >= 0 && t - k.t_in <= bound, $sformatf(
                  "%s: %s not at port %0d within %0d cycles of its arrival", name, k.describe(), o,
                  bound));
    if (t >= 0 && k.t_in >= 0) begin
      gd_log::check(t - k.t_in >= FLAG_EARLIEST, $sformatf(
                    "%s: %s left before any flag could have come, so it was not starved", name,
                    k.describe()));
      gd_log::check(t_last0 > t_from && waited >= 12 && started >= 9, $sformatf(
                    "%s: the VL 0 stream ended %0d cycles before the head and the other VLs started %0d packets at port %0d in the ten cycles before the last, not at least 12 and 9",
                    name, waited, started, o));
    end
    env.fw.read_cause(h, CAUSE_HOQ, count);
    gd_log::check(count == 0, $sformatf("%s: port %0d HOQ count %0d", name, h, count));

    drain(20000);
    final_checks('0);
    check_no_drops();
    env.links[o].adv_vl_reserve[0] = -1;
  endtask

  // Multicast short of credit

  // Multicast packet M of 33 cells for outputs o1 and o2, at the largest MTU that makes it 33
  // cells and the most active VLs that MTU allows. Output o2's receiver frees one unit every two
  // cycles, and input s streams one-cell packets on VL 0 to o2, which take each returned unit.
  // o2 reserves one cell per VL and leaves VL 0 a reach of M's charge and eight cells more, so M
  // fits only while o2 keeps its returning credit for it. M must leave on both outputs before
  // its lifetime, with nothing dropped.
  task automatic test_mc_short();
    string name;
    int unsigned o1;
    int unsigned o2;
    int unsigned m;
    int unsigned s;
    int unsigned streams[$];
    int unsigned mtu;
    int unsigned vls;
    int unsigned charge;
    pmask_t group;
    pmask_t copies;
    gd_route_fn f;
    gd_packet k;
    longint t1;
    longint t2;
    logic [31:0] count;
    name = "mc_short";
    starve_ports(o2, m, streams);
    s = streams[0];
    o1 = streams[1];
    mtu = 32 * FLIT_BYTES;
    vls = max_vls(mtu);
    charge = units_of(mtu + MIN_PKT_BYTES);
    gd_log::check(vls >= 1 && charge == 33 * CELL_UNITS, $sformatf(
                  "%s: MTU %0d gives %0d units on %0d VLs", name, mtu, charge, vls));
    if (vls < 1) return;
    group = '0;
    group[o1] = 1'b1;
    group[o2] = 1'b1;

    env.model.active_vls = vls;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];
    f.uc_valid[0] = 1'b1;
    f.uc_port[0] = o2;
    f.mc_mask[0] = group;
    foreach (f.sl2vl[p, sl]) f.sl2vl[p][sl] = sl % vls;
    reset_dut();
    env.fw.wait_init();
    configure(mtu, vls);
    env.links[o2].adv_reserve = CELL_UNITS;
    env.links[o2].adv_pool = charge + 8 * CELL_UNITS + (vls - 1) * CELL_UNITS;
    env.fw.bring_up(ALL_PORTS);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);
    env.fw.write(REG_HOQ_LIMIT, STARVE_HOQ_LIMIT);
    copies = env.model.fns[0].out_set(KIND_MC, 0, m);
    gd_log::check(copies == group, $sformatf("%s: copy set %b, expected %b", name, copies, group));
    $display("%s: MTU %0d on %0d VLs, multicast of %0d units from input %0d to %b, stream from input %0d, port %0d pool %0d",
             name, mtu, vls, charge, m, copies, s, o2, env.links[o2].adv_pool);

    env.links[o2].recv_rate = link_rate_fixed(100);
    env.links[o2].return_every = 2;
    for (int n = 0; n < 400; n++) begin
      keep_fed(s, 4, FLIT_BYTES, 0, 0);
      step(1);
    end

    k = directed(m, mtu + MIN_PKT_BYTES, 0, 0, KIND_MC);
    env.links[m].push(k);
    for (int n = 0; n < MARK_EARLIEST + HOQ_TICK + 500 && got_ports(k) != copies; n++) begin
      keep_fed(s, 4, FLIT_BYTES, 0, 0);
      step(1);
    end
    t1 = shown_at(o1, k);
    t2 = shown_at(o2, k);
    $display("%s: %s on %b, at port %0d %0d and at port %0d %0d cycles after its arrival (mark from %0d)",
             name, k.describe(), got_ports(k), o1, (t1 >= 0) ? t1 - k.t_in : -1, o2,
             (t2 >= 0) ? t2 - k.t_in : -1, MARK_EARLIEST);
    gd_log::check(got_ports(k) == copies, $sformatf("%s: %s left on %b, its copy set is %b", name,
                                                    k.describe(), got_ports(k), copies));
    gd_log::check(k.t_in >= 0 && t1 >= 0 && t2 >= 0 &&
                  t1 - k.t_in < MARK_EARLIEST + IDLE_LATENCY &&
                  t2 - k.t_in < MARK_EARLIEST + IDLE_LATENCY, $sformatf(
                  "%s: %s not out on both outputs before its lifetime", name, k.describe()));
    env.fw.read_cause(m, CAUSE_HOQ, count);
    gd_log::check(count == 0, $sformatf("%s: port %0d HOQ count %0d", name, m, count));

    env.links[o2].return_every = 0;
    drain(20000);
    final_checks('0);
    check_no_drops();
  endtask

  task automatic alloc_cases(string name, output bit found);
    found = 1;
    case (name)
      "lone_head": test_lone_head("lone_head", 5, 1, 1, 0);
      "shallow_same_input": test_lone_head("shallow_same_input", 2, SHALLOW_VL, 0, 0);
      "shallow_other_input": test_lone_head("shallow_other_input", 2, SHALLOW_VL, 0, 1);
      "reach_flagged": test_reach_flagged();
      "reach_held": test_reach_held();
      "mc_short": test_mc_short();
      "wait_weighted": test_wait_weighted();
      default: found = 0;
    endcase
  endtask
