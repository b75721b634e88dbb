// Scoreboard: expected copies per packet, payload, loss, duplication, order and token invariants

class gd_expect;
  gd_packet    pkt;
  int          got_fn;
  pmask_t      got_ports;
  pmask_t      excused;
  bit          may_lose;
  bit          head_drop;
  bit          truncated;
  bit          adaptive;
  bit          figures_set;
  int unsigned figure[NUM_PORTS];
  longint      t_tail_out;
  pmask_t      down_at_send;
  longint      t_granted;
  pmask_t      left_ports;
  longint      t_sent;

  function new(gd_packet p);
    pkt = p;
    adaptive = 0;
    figures_set = 0;
    down_at_send = '0;
    t_granted = -1;
    left_ports = '0;
    t_sent = gd_log::cycle;
    got_fn = -1;
    got_ports = '0;
    excused = '0;
    may_lose = 0;
    head_drop = 0;
    truncated = 0;
    t_tail_out = -1;
  endfunction
endclass

class gd_scoreboard;
  gd_model     model;
  gd_expect    expected[longint];

  // Accept either function for every packet when the boundary is not known
  bit          loose_function;

  // Packets without a route under their function, per input port
  int unsigned no_route[NUM_PORTS];

  // Cause counters the model predicts, per port. Drops other than NO_ROUTE are predicted only
  // when a test sets predict_drops; starved outputs never get credit while HOQ_LIMIT is set.
  bit          predict_drops;
  pmask_t      starved;
  int unsigned want_cause[NUM_PORTS][NUM_CAUSES];

  // Outputs whose link is down: copies to them may be missing
  pmask_t      dead_now;

  // Link state as the link models see it, and the first cycle of every fall per port
  pmask_t      link_down;
  longint      t_falls[NUM_PORTS][$];

  // Order per flow: input port, input VL, output port, multicast
  longint      last_seq[int];

  // Occupancy for the adaptive choice. live holds the packets handed to the switch that have not
  // yet left on every port they need, and last_out the latest tail of one that has. A directed
  // test may state the figures itself, and every packet handed over while figures_given is set
  // takes them along.
  gd_expect    live[longint];
  longint      last_out;
  bit          link_up_now[NUM_PORTS];
  longint      t_link_change[NUM_PORTS];
  bit          figures_given;
  int unsigned given_figure[NUM_PORTS];
  int unsigned adaptive_fixed;
  int unsigned adaptive_open;

  // An old packet may leave after its output channel's token where a test allows it, and each
  // one must then be counted as LATE_OLD on that output
  bit          late_old_allowed;
  int unsigned late_old_seen[NUM_PORTS];

  // Output channel state: epoch of the last token seen, start tokens per port
  int          chan_epoch[NUM_PORTS][NUM_VLS];
  int          start_epoch[NUM_PORTS];
  longint      t_token_out[int][NUM_CH];
  longint      t_token_in[int][NUM_CH];
  longint      t_old_tail[int][NUM_CH];

  // Figures
  longint      latency_sum;
  longint      latency_max;
  int unsigned latency_count;
  longint      delivered_bytes;
  longint      delivered_packets;
  longint      copies_seen;
  longint      window_start;
  longint      window_end;
  longint      window_bytes;
  longint      window_packets;
  longint      window_vl_packets[NUM_PORTS][NUM_VLS];
  longint      window_vl_units[NUM_PORTS][NUM_VLS];
  longint      window_adaptive[NUM_PORTS];

  function new(gd_model m);
    model = m;
    loose_function = 0;
    dead_now = '0;
    link_down = '1;
    foreach (no_route[p]) no_route[p] = 0;
    reset_channels(0);
    latency_sum = 0;
    latency_max = 0;
    latency_count = 0;
    delivered_bytes = 0;
    delivered_packets = 0;
    copies_seen = 0;
    window_start = -1;
    window_end = -1;
    window_bytes = 0;
    window_packets = 0;
    predict_drops = 0;
    starved = '0;
    foreach (want_cause[p, c]) want_cause[p][c] = 0;
    last_out = -1;
    foreach (link_up_now[p]) begin
      link_up_now[p] = 0;
      t_link_change[p] = 0;
      given_figure[p] = 0;
    end
    figures_given = 0;
    late_old_allowed = 0;
    foreach (late_old_seen[p]) late_old_seen[p] = 0;
    adaptive_fixed = 0;
    adaptive_open = 0;
    clear_figures();
  endfunction

  function void clear_figures();
    foreach (window_vl_packets[o, v]) begin
      window_vl_packets[o][v] = 0;
      window_vl_units[o][v] = 0;
    end
    foreach (window_adaptive[o]) window_adaptive[o] = 0;
  endfunction

  function void reset_channels(int epoch);
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VLS; v++) chan_epoch[o][v] = epoch;
      start_epoch[o] = epoch;
    end
  endfunction

  function void reset_port(int unsigned o, int epoch);
    for (int v = 0; v < NUM_VLS; v++) chan_epoch[o][v] = epoch;
    start_epoch[o] = epoch;
  endfunction

  static function longint key(int unsigned port, int unsigned seq);
    return (longint'(port) << 32) | longint'(seq);
  endfunction

  // Packet handed to the switch on an input port
  function void sent(gd_packet p);
    gd_expect e;
    e = new(p);
    e.excused = dead_now;
    e.down_at_send = link_down;
    e.adaptive = model.adaptive(p);
    if (figures_given) begin
      e.figures_set = 1;
      e.figure = given_figure;
    end
    expected[key(p.port, p.seq)] = e;
    live[key(p.port, p.seq)] = e;
    if (predict_drops) predict(e);
    if (!p.expect_drop && model.packet_set(p.fn, p) == '0)
      no_route[p.port]++;
  endfunction

  // Drop and error causes of a data packet as the model sees it at arrival
  function void predict(gd_expect e);
    gd_packet p;
    int cause;
    p = e.pkt;
    if (!p.is_data()) return;
    cause = model.drop_cause(p, dead_now, starved);
    if (cause == gd_model::CAUSE_UNKNOWN) begin
      gd_log::check(0, $sformatf("%s: the test leaves its drop cause open", p.describe()));
      return;
    end
    if (cause >= 0 && cause != int'(CAUSE_NO_ROUTE)) begin
      p.expect_drop = 1;
      want_cause[p.port][cause]++;
    end
    if (cause < 0) begin
      if (p.fn == model.current_fn) e.excused |= model.faulty;
      if (int'(p.epoch) != p.fn) want_cause[p.port][CAUSE_EPOCH_MISMATCH]++;
    end
  endfunction

  function void link_change(int unsigned port, bit up, longint t);
    link_up_now[port] = up;
    t_link_change[port] = t;
  endfunction

  // Occupancy figures at the adaptive choice of packet k, which left on its sop at t_sop, where the
  // specification fixes them. In a quiet switch no other unicast head is ready, so every output
  // scores 0, or 3 with its link down. The choice is made in the fourth cycle after the sop, so
  // we ask that no other data packet was inside from before the arrival until this one leaves,
  // and that no group link changed within 8 cycles of it.
  function bit figures_known(gd_expect e, longint k, int unsigned fn, longint t_sop,
                             output int unsigned figure[NUM_PORTS]);
    gd_route_fn f;
    int unsigned slots;
    if (e.figures_set) begin
      figure = e.figure;
      return 1;
    end
    foreach (figure[o]) figure[o] = 0;
    if (e.pkt.t_in < 0 || last_out >= e.pkt.t_in) return 0;
    foreach (live[q])
      if (q != k && live[q].pkt.t_in >= 0 && live[q].pkt.t_in <= t_sop) return 0;
    f = model.fns[fn];
    slots = (f.group_size[e.pkt.dst_id] == 0) ? 1 : f.group_size[e.pkt.dst_id];
    for (int g = 0; g < slots; g++) begin
      int unsigned m;
      m = f.group_member(e.pkt.dst_id, g);
      if (m >= NUM_PORTS) continue;
      if (t_link_change[m] + 8 > e.pkt.t_in) return 0;
      // A dead output comes behind every live one, so it stands here one above the top figure
      figure[m] = link_up_now[m] ? 0 : 4;
    end
    return 1;
  endfunction

  // Token seen entering the switch on an input channel
  function void token_in(int unsigned port, vl_t vl, int epoch, longint t);
    t_token_in[epoch][port*NUM_VLS+vl] = t;
  endfunction

  function void may_lose(gd_packet p);
    longint k;
    k = key(p.port, p.seq);
    if (expected.exists(k)) expected[k].may_lose = 1;
  endfunction

  // Every packet still expected from a port may be lost (link down, reset)
  function void allow_loss_from(int unsigned port);
    foreach (expected[k]) if (expected[k].pkt.port == port) expected[k].may_lose = 1;
  endfunction

  function void link_fell(int unsigned o, longint t);
    link_down[o] = 1'b1;
    t_falls[o].push_back(t);
  endfunction

  function void link_rose(int unsigned o);
    link_down[o] = 1'b0;
  endfunction

  // First flit of a copy valid at an output's pins, taken or not. The first copy of a packet is
  // past its grant from here on, and so is the packet's arrival check. A split multicast packet
  // grants its other copies later, and each of them that is still to go when its output falls
  // is taken off the packet at the head and counted there.
  function void copy_shown(int unsigned port, int unsigned seq, longint t);
    longint k;
    k = key(port, seq);
    if (!expected.exists(k)) return;
    if (expected[k].t_granted < 0 || t < expected[k].t_granted) expected[k].t_granted = t;
  endfunction

  // Last flit of a copy taken by the link at an output's pins. The copy has left, even when the
  // link layer loses it afterwards in a fall.
  function void copy_left(int unsigned port, int unsigned seq, int unsigned o);
    longint k;
    k = key(port, seq);
    if (expected.exists(k)) expected[k].left_ports[o] = 1'b1;
  endfunction

  // Other proof of a grant by cycle t, such as the return of a one-flit packet's charge, which
  // the switch sends when it reads the packet's tail
  function void granted_by(gd_packet p, longint t);
    copy_shown(p.port, p.seq, t);
  endfunction

  // Copies lost to link falls, per output. A copy counts once (sure) when its packet was past
  // its grant before the fall, and also when the fall came well after arrival, since the copy is
  // then left out of the grant and counted there. A fall within ARRIVAL_WINDOW cycles of arrival
  // may come before drop reads the link, which removes the copy uncounted, so such a copy is
  // open, like one of a packet with no seen grant. A copy whose last flit the link took is
  // neither. A copy still to go of a packet dropped at its head is open as well, since its fall
  // may have come before or after the drop. The counters must lie between sure and sure plus
  // open, and equal sure when open is zero.
  localparam longint ARRIVAL_WINDOW = 64;

  function void fall_losses(output int unsigned sure[NUM_PORTS], output int unsigned open[NUM_PORTS]);
    foreach (sure[o]) begin
      sure[o] = 0;
      open[o] = 0;
    end
    foreach (expected[k]) begin
      gd_expect e;
      pmask_t m;
      e = expected[k];
      if (e.pkt.expect_drop || !e.pkt.is_data()) continue;
      m = out_set_of(e) & ~e.down_at_send;
      if (e.adaptive && (e.got_ports | e.left_ports) != '0) continue;
      for (int o = 0; o < NUM_PORTS; o++) begin
        longint t_fall;
        bit fell;
        bit near;
        bit ambiguous;
        if (!m[o] || e.got_ports[o] || e.left_ports[o]) continue;
        t_fall = -1;
        fell = 0;
        near = 0;
        ambiguous = e.adaptive || e.may_lose || e.head_drop || e.pkt.t_in < 0 || e.t_granted < 0;
        foreach (t_falls[o][i]) begin
          if (t_falls[o][i] < e.t_sent) continue;
          fell = 1;
          if (t_falls[o][i] <= e.pkt.t_in) ambiguous = 1;
          else if (t_fall < 0) t_fall = t_falls[o][i];
          if (t_falls[o][i] > e.pkt.t_in && t_falls[o][i] <= e.pkt.t_in + ARRIVAL_WINDOW) near = 1;
        end
        if (!fell) continue;
        if (!ambiguous && (e.t_granted <= t_fall || !near)) sure[o]++;
        else open[o]++;
      end
    end
  endfunction

  function void output_down(int unsigned o);
    dead_now[o] = 1'b1;
    foreach (expected[k]) expected[k].excused[o] = 1'b1;
  endfunction

  function void output_up(int unsigned o);
    dead_now[o] = 1'b0;
  endfunction

  function void allow_loss_all();
    foreach (expected[k]) expected[k].may_lose = 1;
  endfunction

  function void token_out(int unsigned o, hdr_t h, longint t);
    hdr_t clean;
    clean = '0;
    clean.kind = h.kind;
    clean.vl = (h.kind == KIND_TOKEN) ? h.vl : '0;
    clean.epoch = h.epoch;
    clean.length = len_t'(MIN_PKT_BYTES);
    gd_log::check(h == clean, $sformatf("port %0d token header %h, expected %h", o, h, clean));
    if (h.kind == KIND_START) begin
      gd_log::check(int'(h.epoch) == start_epoch[o] + 1,
                    $sformatf("port %0d start token epoch %0d after %0d", o, h.epoch,
                              start_epoch[o]));
      start_epoch[o] = h.epoch;
      return;
    end
    gd_log::check(int'(h.vl) < NUM_VLS && int'(h.vl) < int'(model.active_vls),
                  $sformatf("port %0d token on inactive vl %0d", o, h.vl));
    if (int'(h.vl) >= NUM_VLS) return;
    gd_log::check(start_epoch[o] == int'(h.epoch),
                  $sformatf("port %0d token vl%0d epoch %0d before its start token", o, h.vl,
                            h.epoch));
    gd_log::check(int'(h.epoch) == chan_epoch[o][h.vl] + 1,
                  $sformatf("port %0d vl%0d token epoch %0d, channel at %0d", o, h.vl, h.epoch,
                            chan_epoch[o][h.vl]));
    chan_epoch[o][h.vl] = h.epoch;
    t_token_out[h.epoch][o*NUM_VLS+h.vl] = t;
  endfunction

  // Packet that left the switch on output o
  function void received(gd_rx_packet r);
    hdr_t h;
    gd_expect e;
    gd_packet p;
    longint k;
    int fn;
    int unsigned o;
    int unsigned nflits;
    bit matched;
    string who;

    o = r.port;
    h = r.header();
    if (h.kind == KIND_START || h.kind == KIND_TOKEN) begin
      gd_log::check(r.flits.size() == 1, $sformatf("port %0d token of %0d flits", o,
                                                     r.flits.size()));
      token_out(o, h, r.t_sop);
      return;
    end

    k = key(r.tag_port(), r.tag_seq());
    if (!expected.exists(k)) begin
      gd_log::check(0, $sformatf("port %0d unexpected packet tag p%0d#%0d kind %0d dst %0d", o,
                                 r.tag_port(), r.tag_seq(), h.kind, h.dst_id));
      return;
    end
    e = expected[k];
    p = e.pkt;
    who = p.describe();
    copies_seen++;

    // Routing function: the sender's own, or with a loose boundary either neighbour
    matched = 0;
    fn = p.fn;
    for (int i = 0; i < 3 && !matched; i++) begin
      int cand;
      pmask_t m;
      cand = (i == 0) ? p.fn : (i == 1) ? p.fn - 1 : p.fn + 1;
      if (i > 0 && !loose_function) break;
      if (cand < 0 || cand >= model.fns.size()) continue;
      if (e.got_fn >= 0 && cand != e.got_fn) continue;
      m = model.fns[cand].out_set(p.kind, p.dst_id, p.port, e.adaptive);
      if (m[o] && int'(h.vl) == model.out_vl(cand, o, p.sl)) begin
        matched = 1;
        fn = cand;
      end
    end
    // Every copy of a packet comes from the one function its first copy took
    if (!matched && e.got_fn >= 0 && loose_function) begin
      for (int cand = p.fn - 1; cand <= p.fn + 1; cand++) begin
        pmask_t m;
        if (cand < 0 || cand >= model.fns.size() || cand == e.got_fn) continue;
        m = model.fns[cand].out_set(p.kind, p.dst_id, p.port, e.adaptive);
        if (m[o] && int'(h.vl) == model.out_vl(cand, o, p.sl)) begin
          gd_log::checks++;
          gd_log::fail($sformatf(
                       "%s left on port %0d vl%0d of function %0d's set, after a first copy of function %0d",
                       who, o, h.vl, cand, e.got_fn));
          return;
        end
      end
    end
    gd_log::check(matched, $sformatf(
                  "%s left on port %0d vl%0d, not in its output set (fn %0d, first copy fn %0d)",
                  who, o, h.vl, p.fn, e.got_fn));
    if (!matched) return;
    e.got_fn = fn;

    // Duplicates, and a unicast packet on a second port of its group
    if (e.got_ports[o]) begin
      gd_log::checks++;
      gd_log::fail($sformatf("%s duplicated on port %0d", who, o));
      return;
    end
    gd_log::checks++;
    if (p.kind == KIND_UC)
      gd_log::check(e.got_ports == '0, $sformatf("%s left on port %0d after port mask %b", who, o,
                                                 e.got_ports));
    e.got_ports[o] = 1'b1;

    // Adaptive member where the occupancy is known
    if (p.kind == KIND_UC && e.adaptive) begin
      int unsigned figure[NUM_PORTS];
      if (figures_known(e, k, fn, r.t_sop, figure)) begin
        int unsigned want;
        pmask_t avoid;
        avoid = e.down_at_send;
        if (fn == model.current_fn) avoid |= model.faulty;
        want = model.adaptive_port(fn, p.dst_id, figure, avoid);
        adaptive_fixed++;
        gd_log::check(o == want, $sformatf(
                      "%s took port %0d of its group, where the occupancy figures %p give port %0d",
                      who, o, figure, want));
      end else begin
        adaptive_open++;
      end
    end

    // Header and payload, with only the VL rewritten
    begin
      hdr_t want;
      want = p.header();
      want.vl = h.vl;
      gd_log::check(h == want, $sformatf("%s header %h, expected %h", who, h, want));
    end
    gd_log::check(!p.expect_drop, $sformatf("%s should have been dropped", who));
    nflits = p.send_flits;
    if (p.send_flits < p.num_flits()) begin
      // Truncated: the flits that arrived, perhaps closed by one zero flit
      e.truncated = 1;
      gd_log::check(r.flits.size() == nflits || r.flits.size() == nflits + 1,
                    $sformatf("%s truncated to %0d flits, %0d expected", who, r.flits.size(),
                              nflits));
      if (r.flits.size() == nflits + 1)
        gd_log::check(r.flits[nflits] == '0, $sformatf("%s closing flit not zero", who));
    end else begin
      gd_log::check(r.flits.size() == nflits, $sformatf("%s arrived with %0d flits, %0d expected",
                                                          who, r.flits.size(), nflits));
    end
    begin
      int unsigned bad;
      int unsigned limit;
      bad = 0;
      limit = p.length;
      if (limit > nflits * FLIT_BYTES) limit = nflits * FLIT_BYTES;
      for (int b = HDR_BYTES; b < limit; b++) begin
        int unsigned fi;
        fi = b / FLIT_BYTES;
        if (fi >= r.flits.size()) break;
        if (r.flits[fi][8*(b%FLIT_BYTES)+:8] != p.bytes[b]) bad++;
      end
      gd_log::check(bad == 0, $sformatf("%s has %0d wrong payload bytes", who, bad));
    end

    // Order per flow on deterministic VLs
    begin
      int flow;
      flow = ((p.port * NUM_VLS + p.vl) * NUM_PORTS + o) * 2 + (p.kind == KIND_MC);
      if (last_seq.exists(flow))
        gd_log::check(longint'(p.seq) > last_seq[flow], $sformatf(
                      "%s overtook #%0d on its flow to port %0d", who, last_seq[flow], o));
      last_seq[flow] = p.seq;
    end

    // Old packets, then the token, then new packets on every output channel
    if (late_old_allowed && chan_epoch[o][h.vl] == fn + 1) late_old_seen[o]++;
    else gd_log::check(chan_epoch[o][h.vl] == fn, $sformatf(
                  "%s of function %0d on port %0d vl%0d whose last token was epoch %0d", who, fn,
                  o, h.vl, chan_epoch[o][h.vl]));

    // Figures
    if (p.t_in >= 0) begin
      longint lat;
      lat = r.t_sop - p.t_in;
      latency_sum += lat;
      latency_count++;
      if (lat > latency_max) latency_max = lat;
    end
    delivered_bytes += p.length;
    delivered_packets++;
    if (window_start >= 0 && r.t_eop >= window_start && (window_end < 0 || r.t_eop < window_end)) begin
      window_bytes += p.length;
      window_packets++;
      window_vl_packets[o][h.vl]++;
      window_vl_units[o][h.vl] += units_of(p.length);
      if (e.adaptive) window_adaptive[o]++;
    end
    if (r.t_eop > e.t_tail_out) e.t_tail_out = r.t_eop;
    if (delivered_ok(e, e.excused)) begin
      live.delete(k);
      if (r.t_eop > last_out) last_out = r.t_eop;
    end
    begin
      int ch;
      ch = p.port * NUM_VLS + p.vl;
      if (!t_old_tail.exists(fn + 1)) t_old_tail[fn+1][ch] = -1;
      if (r.t_eop > t_old_tail[fn+1][ch]) t_old_tail[fn+1][ch] = r.t_eop;
    end
  endfunction

  // Output set under the function the packet took, or its sender's while none is seen yet
  function pmask_t out_set_of(gd_expect e);
    return model.fns[(e.got_fn < 0) ? e.pkt.fn : e.got_fn].out_set(e.pkt.kind, e.pkt.dst_id,
                                                                    e.pkt.port, e.adaptive);
  endfunction

  // Delivered on exactly its output set, ignoring some outputs; an adaptive unicast packet on
  // one port of its group; a multicast packet dropped at its head on any part of its set
  function bit delivered_ok(gd_expect e, pmask_t ignore);
    pmask_t m;
    m = out_set_of(e) & ~ignore;
    if (e.pkt.expect_drop) m = '0;
    if (e.head_drop) return (e.got_ports & ~out_set_of(e)) == '0;
    if (e.adaptive && m != '0) return $countones(e.got_ports) == 1 && (e.got_ports & ~out_set_of(e)) == '0;
    return (e.got_ports & ~ignore) == m;
  endfunction

  // Multicast packet that left on part of its output set. Its copies leave one by one once it
  // is split, and a lifetime that ends while some remain drops the packet as HOQ on its input
  // with the copies sent standing. Whether it was counted is known only from the counters, so
  // final_check decides it once the switch is drained.
  function bit partial(gd_expect e, pmask_t ignore);
    if (e.pkt.kind != KIND_MC || e.pkt.expect_drop || e.may_lose || e.head_drop) return 0;
    return e.got_ports != '0 && !delivered_ok(e, ignore);
  endfunction

  function bit any_partial(pmask_t dead_outputs);
    foreach (expected[k]) if (partial(expected[k], dead_outputs | expected[k].excused)) return 1;
    return 0;
  endfunction

  // Partial packets taken as head drops where their input's HOQ count covers them, together
  // with the packets of that input that left on no output at all. The counts cover a whole
  // port, so either all partial packets of a port are taken or none.
  function void accept_head_drops(int unsigned hoq[NUM_PORTS], pmask_t dead_outputs);
    int unsigned partials[NUM_PORTS];
    int unsigned others[NUM_PORTS];
    foreach (partials[p]) begin
      partials[p] = 0;
      others[p] = 0;
    end
    foreach (expected[k]) begin
      gd_expect e;
      pmask_t ignore;
      e = expected[k];
      ignore = dead_outputs | e.excused;
      if (partial(e, ignore)) partials[e.pkt.port]++;
      else if (e.head_drop) others[e.pkt.port]++;
      else if (!e.pkt.expect_drop && !e.may_lose && e.got_ports == '0 && !delivered_ok(e, ignore))
        others[e.pkt.port]++;
    end
    foreach (partials[p]) begin
      if (partials[p] == 0) continue;
      if (partials[p] + others[p] > hoq[p]) begin
        $display("scoreboard: %0d multicast packets of port %0d left on part of their set and %0d more on none, against an HOQ count of %0d",
                 partials[p], p, others[p], hoq[p]);
        continue;
      end
      foreach (expected[k])
        if (expected[k].pkt.port == p && partial(expected[k], dead_outputs | expected[k].excused))
          expected[k].head_drop = 1;
      $display("scoreboard: %0d multicast packets of port %0d left on part of their set, taken as head drops of its HOQ count %0d",
               partials[p], p, hoq[p]);
    end
  endfunction

  // Every packet that should have left did, on exactly its output set. A partial multicast
  // packet holds upstream credit while any copy of it can still leave, so a drain that waits
  // for the credit does not count it here.
  function int unsigned pending();
    int unsigned n;
    n = 0;
    foreach (expected[k]) begin
      gd_expect e;
      e = expected[k];
      if (e.pkt.expect_drop || e.may_lose || partial(e, e.excused)) continue;
      if (!delivered_ok(e, e.excused)) n++;
    end
    return n;
  endfunction

  function void show_pending(int unsigned limit);
    int unsigned n;
    n = 0;
    foreach (expected[k]) begin
      gd_expect e;
      pmask_t m;
      e = expected[k];
      m = out_set_of(e);
      if (e.pkt.expect_drop || e.may_lose || partial(e, e.excused)) continue;
      if (delivered_ok(e, e.excused)) continue;
      if (n < limit)
        $display("  pending %s: out %b, seen %b, excused %b", e.pkt.describe(), m, e.got_ports,
                 e.excused);
      n++;
    end
  endfunction

  function void final_check(pmask_t dead_outputs);
    int unsigned lost;
    lost = 0;
    foreach (expected[k]) begin
      gd_expect e;
      pmask_t m;
      e = expected[k];
      m = out_set_of(e) & ~(dead_outputs | e.excused);
      if (e.pkt.expect_drop) m = '0;
      if (e.may_lose) continue;
      gd_log::checks++;
      if (!delivered_ok(e, dead_outputs | e.excused)) begin
        lost++;
        if (lost <= 10)
          gd_log::fail($sformatf("%s delivered to %b, expected %b%s", e.pkt.describe(),
                                 e.got_ports, m, e.adaptive ? " (one port of it)" : ""));
      end
    end
    if (lost > 10) gd_log::fail($sformatf("%0d packets lost or misdelivered", lost));
  endfunction

  function void forget_delivered();
    longint gone[$];
    foreach (expected[k]) begin
      pmask_t m;
      gd_expect e;
      e = expected[k];
      if (e.got_fn < 0) continue;
      m = out_set_of(e);
      if (delivered_ok(e, '0)) gone.push_back(k);
    end
    foreach (gone[i]) expected.delete(gone[i]);
  endfunction
endclass
