// Directed cases of heads near their head-of-queue lifetime, included in tb_top

  localparam int unsigned STARVE_HOQ_LIMIT = 4;
  localparam int unsigned HOQ_TICK = 256;

  // Flag and mark windows of a head that waits from its arrival, in cycles: flagged after 513 to
  // 768 cycles at HOQ_LIMIT 4, and marked no earlier than 1025
  localparam int unsigned FLAG_LATEST = (STARVE_HOQ_LIMIT - STARVE_HOQ_LIMIT / 4) * HOQ_TICK;
  localparam int unsigned MARK_EARLIEST = STARVE_HOQ_LIMIT * HOQ_TICK + 1;
  localparam int unsigned FLAG_EARLIEST = MARK_EARLIEST - 2 * HOQ_TICK;

  // Cycles of one one-flit packet on an output at the 200 Gb/s link rate
  localparam real CELL_CYCLES = 1152.0 / 625.0;

  // Header-in to header-out latency on an idle switch
  localparam int unsigned IDLE_LATENCY = 20;

  // Helpers

  // Output 5, the waiting input 7 and the streaming inputs 0 to 2 at full size, folded into the
  // ports of smaller builds
  function automatic void starve_ports(output int unsigned o, output int unsigned h,
                                       ref int unsigned streams[$]);
    o = (NUM_PORTS > 5) ? 5 : NUM_PORTS - 1;
    h = (NUM_PORTS > 7) ? 7 : NUM_PORTS - 2;
    streams.delete();
    for (int p = 0; p < NUM_PORTS && streams.size() < 3; p++)
      if (p != o && p != h) streams.push_back(p);
  endfunction

  // Start with output o's receiver advertising its own reserve and pool. Destination 0 leaves on
  // o. SL s goes out on VL s there, the VL it arrives on, or with shared set on VL s / NUM_VLS,
  // so that SLs 0 and NUM_VLS arrive on VL 0 and leave on VLs 0 and 1.
  // A group mask other than zero replaces multicast group 0.
  task automatic start_advertised(int unsigned o, int unsigned reserve, int unsigned pool,
                                  bit shared = 0, pmask_t group0 = '0);
    gd_route_fn f;
    env.model.active_vls = NUM_VLS;
    env.make_functions(1, 4 * NUM_PORTS, (MC_GROUPS < 8) ? MC_GROUPS : 8);
    f = env.model.fns[0];
    f.uc_valid[0] = 1'b1;
    f.uc_port[0] = o;
    if (group0 != '0) f.mc_mask[0] = group0;
    for (int s = 0; s < NUM_SLS; s++) f.sl2vl[o][s] = (shared ? s / NUM_VLS : s) % NUM_VLS;
    reset_dut();
    env.fw.wait_init();
    configure(1024, NUM_VLS);
    env.links[o].adv_reserve = reserve;
    env.links[o].adv_pool = pool;
    env.fw.bring_up(ALL_PORTS);
    for (int p = 0; p < NUM_PORTS; p++) env.links[p].enable = 1;
    wait_links(ALL_PORTS, 2000);
    env.fw.write(REG_HOQ_LIMIT, STARVE_HOQ_LIMIT);
  endtask

  function automatic void feed_streams(int unsigned streams[$], int unsigned dst, int unsigned sl);
    foreach (streams[i]) keep_fed(streams[i], 4, FLIT_BYTES, dst, sl);
  endfunction

  function automatic longint shown_at(int unsigned o, gd_packet k);
    longint key;
    key = gd_scoreboard::key(k.port, k.seq);
    return env.links[o].t_shown.exists(key) ? env.links[o].t_shown[key] : -1;
  endfunction

  // Credit hold

  // Output o's receiver frees one unit every 2 cycles, and inputs stream one-cell packets to o,
  // which take each unit as it comes back. Head H of input h needs 10 units (600 bytes) on VL 0,
  // the streams' VL or another one, and its own reserve at o is one cell. With only the
  // pool to fit in, H fits only while output o holds its returning credit for it, and it must
  // leave before its lifetime.
  task automatic test_credit_hold(bit other_vl);
    int unsigned o;
    int unsigned h;
    int unsigned streams[$];
    int unsigned v;
    int unsigned u;
    int dst;
    int sl_h;
    int sl_s;
    int unsigned least_out;
    longint t_out;
    gd_packet k;
    logic [31:0] count;
    starve_ports(o, h, streams);
    start_advertised(o, CELL_UNITS, 32 * CELL_UNITS);
    v = 0;
    u = other_vl ? 1 : 0;
    dst = dst_to(0, o);
    sl_h = sl_to(0, o, v);
    sl_s = sl_to(0, o, u);
    gd_log::check(dst >= 0 && sl_h >= 0 && sl_s >= 0, $sformatf(
                  "function 0 has no destination or SL to port %0d vl%0d and vl%0d", o, v, u));
    if (dst < 0 || sl_h < 0 || sl_s < 0) return;
    env.links[o].recv_rate = link_rate_fixed(100);
    env.links[o].return_every = 2;

    // Streams until output o is short of credit
    for (int n = 0; n < 400; n++) begin
      feed_streams(streams, dst, sl_s);
      step(1);
    end

    // H among the streams
    k = directed(h, 600, dst, sl_h);
    env.links[h].push(k);
    least_out = 1 << 30;
    for (int n = 0; n < MARK_EARLIEST + HOQ_TICK + 500 && !got_ports(k)[o]; n++) begin
      int unsigned held;
      feed_streams(streams, dst, sl_s);
      step(1);
      if (k.t_in < 0) continue;
      held = 0;
      foreach (env.links[o].mirror_out[w]) held += env.links[o].mirror_out[w];
      if (held < least_out) least_out = held;
    end
    t_out = shown_at(o, k);
    gd_log::check(t_out < 0 || t_out - k.t_in >= FLAG_EARLIEST, $sformatf(
                  "%s left %0d cycles after its arrival, before any flag, so the streams did not starve it",
                  k.describe(), t_out - k.t_in));
    $display("credit_hold: %s on vl%0d of port %0d, streams on vl%0d, at the pins %0d cycles after its arrival (flag from %0d, mark from %0d), least credit out at the pins %0d of %0d",
             k.describe(), v, o, u, (t_out >= 0) ? t_out - k.t_in : -1, FLAG_EARLIEST,
             MARK_EARLIEST, least_out, env.links[o].adv_pool);
    gd_log::check(got_ports(k)[o], $sformatf(
                  "%s not at port %0d %0d cycles after its arrival, past its lifetime", k.describe(),
                  o, env.now - k.t_in));
    env.fw.read_cause(h, CAUSE_HOQ, count);
    gd_log::check(count == 0, $sformatf("port %0d HOQ count %0d while the streams ran", h, count));

    env.links[o].return_every = 0;
    drain(8000);
    final_checks('0);
    check_no_drops();
  endtask

  // Flagged one-cell heads of one input

  // Output o's pool is taken and its receiver holds every return, so input x's one-cell heads
  // for o, one on each VL, wait for credit past their flag. With shared set there are two
  // heads, which arrive on VL 0 and leave on VLs 0 and 1. The streams of the other inputs
  // arrive later and stay unflagged. Then the credit comes back at once, and every head of x must
  // commit within the starvation bound of the allocator design, counted from the return at the
  // pins, with one holder (N = 1) and no multicast, discard or wait for another hold
  // (M = S = J = 0). The bound counts to the commit, so the departure at the pins gets the idle
  // header latency on top, for the way of the return into the allocator and of the grant out.
  task automatic test_starve_cells(bit shared);
    int unsigned o;
    int unsigned x;
    int unsigned h;
    int unsigned streams[$];
    int unsigned pool;
    int unsigned prior;
    int dst;
    int sl0;
    gd_packet heads[$];
    longint t_heads;
    longint t_release;
    longint t_last;
    longint stream_before;
    int waiting;
    int unsigned most_out;
    real bound;
    starve_ports(o, h, streams);
    x = (NUM_PORTS > 5) ? 3 : h;
    pool = 64 * CELL_UNITS;
    start_advertised(o, 0, pool, shared);
    dst = dst_to(0, o);
    sl0 = sl_to(0, o, 0);
    gd_log::check(dst >= 0 && sl0 >= 0, $sformatf("function 0 has no way to port %0d vl0", o));
    if (dst < 0 || sl0 < 0) return;
    env.links[o].recv_rate = link_rate_fixed(100);

    // Pool taken, returns held
    env.links[o].return_delay = 1 << 30;
    prior = env.links[o].recv_packets;
    for (int i = 0; i < pool / CELL_UNITS; i++)
      env.links[streams[0]].push(directed(streams[0], FLIT_BYTES, dst, sl0));
    for (int n = 0; n < 4000 && env.links[o].recv_packets - prior < pool / CELL_UNITS; n++)
      step(1);
    gd_log::check(env.links[o].recv_packets - prior == pool / CELL_UNITS, $sformatf(
                  "%0d of %0d packets that take the pool of port %0d arrived",
                  env.links[o].recv_packets - prior, pool / CELL_UNITS, o));
    step(20);

    // Heads of x, one per VL
    for (int v = 0; v < (shared ? 2 : NUM_VLS); v++) begin
      int sl;
      sl = shared ? v * NUM_VLS : sl_to(0, o, v);
      if (sl < 0) continue;
      heads.push_back(directed(x, FLIT_BYTES, dst, sl));
      env.links[x].push(heads[$]);
    end
    gd_log::check(heads.size() >= 2, $sformatf("%0d VLs reach port %0d, two needed",
                                               heads.size(), o));
    t_heads = -1;
    for (int n = 0; n < 1000 && t_heads < 0; n++) begin
      step(1);
      if (heads[$].t_in >= 0) t_heads = heads[$].t_in;
    end
    gd_log::check(t_heads >= 0, $sformatf("input %0d did not send its heads", x));
    if (t_heads < 0) return;

    // Streams after the heads, late enough to stay below the flag
    while (env.now < t_heads + FLAG_EARLIEST - IDLE_LATENCY - 80) step(1);
    stream_before = env.links[o].recv_packets;
    waiting = 0;
    foreach (streams[i]) waiting -= env.links[streams[i]].sent_packets;
    while (env.now < t_heads + FLAG_LATEST + IDLE_LATENCY + 60) begin
      feed_streams(streams, dst, sl0);
      step(1);
    end
    foreach (streams[i]) waiting += env.links[streams[i]].sent_packets;
    gd_log::check(waiting >= streams.size(), $sformatf(
                  "%0d stream packets in the switch at the release, %0d inputs stream", waiting,
                  streams.size()));
    foreach (heads[i])
      gd_log::check(!got_ports(heads[i])[o], $sformatf("%s left while port %0d had no credit",
                                                       heads[i].describe(), o));
    gd_log::check(env.links[o].recv_packets == stream_before, $sformatf(
                  "port %0d sent %0d packets while its credit was held",
                  o, env.links[o].recv_packets - stream_before));

    // Credit back
    env.links[o].arrival_log.delete();
    env.links[o].log_arrivals = 1;
    release_credit(o);
    t_release = -1;
    for (int n = 0; n < 200 && t_release < 0; n++) begin
      feed_streams(streams, dst, sl0);
      step(1);
      if (env.links[o].mirror_out[0] < pool) t_release = env.now;
    end
    gd_log::check(t_release >= 0, $sformatf("port %0d got no return after the release", o));
    most_out = 0;
    for (int n = 0; n < 2000; n++) begin
      bit all;
      int unsigned held;
      all = 1;
      foreach (heads[i]) all &= got_ports(heads[i])[o];
      if (all) break;
      feed_streams(streams, dst, sl0);
      step(1);
      held = 0;
      foreach (env.links[o].mirror_out[w]) held += env.links[o].mirror_out[w];
      if (held > most_out) most_out = held;
    end
    bound = real'(heads.size() + 2) * CELL_CYCLES + 4.0 + real'(IDLE_LATENCY);
    t_last = -1;
    foreach (heads[i]) begin
      longint t;
      t = shown_at(o, heads[i]);
      $display("starve_cells: %s waited %0d cycles for credit, at port %0d %0d cycles after the return",
               heads[i].describe(), t_release - heads[i].t_in, o, (t >= 0) ? t - t_release : -1);
      gd_log::check(t >= 0 && (shared || real'(t - t_release) <= bound), $sformatf(
                    "%s at port %0d %0d cycles after the return, bound %0.1f", heads[i].describe(),
                    o, (t >= 0) ? t - t_release : -1, bound));
      if (t > t_last) t_last = t;
    end
    begin
      string order;
      int unsigned before_last;
      int unsigned between;
      longint t_first;
      order = "";
      before_last = 0;
      between = 0;
      t_first = shown_at(o, heads[0]);
      foreach (env.links[o].arrival_log[i]) begin
        gd_rx_packet r;
        hdr_t header;
        r = env.links[o].arrival_log[i];
        header = r.header();
        if (r.t_sop > t_last) break;
        if (r.tag_port() != x) before_last++;
        if (r.tag_port() != x && r.t_sop > t_first) between++;
        order = {order, $sformatf(" %0d:p%0d/vl%0d", r.t_sop - t_release, r.tag_port(),
                                  header.vl)};
      end
      env.links[o].log_arrivals = 0;
      $display("starve_cells: %0d heads of input %0d, the last %0d cycles after the return (bound %0.1f), %0d stream packets before it, at most %0d of %0d units out at the pins",
               heads.size(), x, t_last - t_release, bound, before_last, most_out, pool);
      $display("starve_cells: departures at port %0d after the return (cycle:input/vl):%s", o,
               order);

      // The interface specification does not say whether two packets of one input channel for
      // two VLs of one output share a queue, so the starvation bound is not applied to them.
      // VL 1 takes the turn after every VL 0 packet, since each one-cell packet is the whole
      // weight of one unit, but the second head can ask only on a plain figure. With the first
      // head's commit in M1 at c, R ends the credit hold on VL 0 at c+2, so E bars the streams up
      // to c+2 and their first commit is at c+4. tx forms VL 1's figure plain at c+5, two cycles
      // after the claim it reads, C registers it at c+6 and E forms the VL 1 request at c+7. V
      // chooses VL 1 at c+8 for M1 at c+10, and until then the streams can commit in each of
      // c+4 to c+9, which allows six VL 0 packets between the heads.
      if (shared)
        gd_log::check(between <= 6, $sformatf(
                      "%0d packets of other inputs on vl0 left between the two heads of input %0d",
                      between, x));
    end

    drain(20000);
    final_checks('0);
    check_no_drops();
  endtask

  task automatic starve_cases(string name, output bit found);
    found = 1;
    case (name)
      "credit_hold": test_credit_hold(0);
      "credit_hold_vl": test_credit_hold(1);
      "starve_cells": test_starve_cells(0);
      "starve_cells_shared": test_starve_cells(1);
      default: found = 0;
    endcase
  endtask
