// Network of switches for the reconfiguration tests: routes, per-link monitors and packet paths

package gd_net_pkg;
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  import gd_pkg::*;
  import gd_tb_pkg::*;

  localparam int unsigned HOST = 4;
  localparam int unsigned NEIGHBOUR_PORTS = 4;

  // Data grants on the allocator's grant output of each switch, for the outputs in grant_watch
  typedef struct {
    realtime     t;
    int unsigned input_port;
    pmask_t      mask;
    int unsigned length;
  } net_grant_t;

  pmask_t     grant_watch[int];
  net_grant_t grants[int][$];

  // One injected packet: its function, where it has to go and how far it has come
  class gd_net_record;
    gd_packet    pkt;
    int unsigned src;
    int unsigned dst;
    int          fn;
    bit          multicast;
    int unsigned at;
    int unsigned in_port;
    int unsigned hops;
    longint      t_made;
    longint      t_at;
    longint      t_reach[int];

    // Multicast: links the copy set must cross (switch * 4 + port) and member hosts
    bit          want_wire[int];
    bit          seen_wire[int];
    bit          want_host[int];
    bit          got_host[int];

    // Cut by the failed link: hosts whose copy may be missing, or arrive with fewer flits
    bit          may_miss[int];
    int          cut_flits;
    int          cut_link;
    int unsigned cut_hops;

    function new(gd_packet p, int unsigned src_i, int unsigned dst_i, longint t);
      pkt = p;
      src = src_i;
      dst = dst_i;
      fn = p.fn;
      multicast = (p.kind == KIND_MC);
      at = src_i;
      in_port = HOST;
      hops = 0;
      t_made = t;
      t_at = t;
      cut_flits = -1;
    endfunction
  endclass

  // Tag of a packet as the NIC wrote it into the reserved header bytes
  function automatic longint tag_key(hdr_t h);
    return (longint'(h.rsvd3[23:16]) << 32) | longint'(h.rsvd3[55:24]);
  endfunction

  // One direction of a switch-to-switch link: cable, credit mirror and channel order
  class gd_net_wire;
    int unsigned   from_switch;
    int unsigned   from_port;
    int unsigned   to_switch;
    int unsigned   to_port;
    int unsigned   cable_cycles;
    int unsigned   up_delay;
    int unsigned   expect_reserve;
    int unsigned   active_vls;

    bit            up;
    bit            failed;
    int unsigned   up_count;
    timed_flit_t   flits[$];
    timed_credit_t credits[$];
    bit            ready_q;
    bit            in_packet;
    vl_t           in_vl;

    // Sender state of the upstream switch as seen at its pins
    int            out[NUM_VLS];
    int unsigned   res[NUM_VLS];
    int unsigned   pool;
    bit            have_pool;
    bit            token_credit[NUM_VLS];

    // Channel order: last token epoch per VL, last start token
    int            chan_epoch[NUM_VLS];
    int            start_epoch;
    int unsigned   token_count[NUM_VLS];
    longint        packets;

    // Packet whose flits are entering the downstream switch, and how many have
    longint        entering;
    int unsigned   entered_flits;

    flit_t         drive_flit;
    credit_t       drive_credit;
    bit            drive_ready;

    function new(int unsigned a, int unsigned pa, int unsigned b, int unsigned pb);
      from_switch = a;
      from_port = pa;
      to_switch = b;
      to_port = pb;
      cable_cycles = 0;
      up_delay = 4;
      expect_reserve = RESERVE_DEFAULT;
      active_vls = NUM_VLS;
      up = 0;
      failed = 0;
      up_count = 0;
      start_epoch = 0;
      entering = -1;
      entered_flits = 0;
      packets = 0;
      for (int v = 0; v < NUM_VLS; v++) begin
        chan_epoch[v] = 0;
        token_count[v] = 0;
      end
      clear();
      drive_flit = '0;
      drive_credit = '0;
      drive_ready = 0;
    endfunction

    function string name();
      return $sformatf("link %0d.%0d->%0d.%0d", from_switch, from_port, to_switch, to_port);
    endfunction

    function void clear();
      flits.delete();
      credits.delete();
      ready_q = 0;
      in_packet = 0;
      for (int v = 0; v < NUM_VLS; v++) begin
        out[v] = 0;
        res[v] = 0;
        token_credit[v] = 1;
      end
      pool = 0;
      have_pool = 0;
    endfunction

    function bit fits(int unsigned v, int unsigned c);
      int unsigned s;
      if (!have_pool) return 0;
      if (out[v] + c > VL_CAP_DEFAULT) return 0;
      s = 0;
      for (int u = 0; u < NUM_VLS; u++)
        if (u != v) s += (out[u] > int'(res[u])) ? out[u] : res[u];
      s += (out[v] + c > res[v]) ? out[v] + c : res[v];
      return s <= pool;
    endfunction

    function bit quiet();
      return flits.size() == 0 && credits.size() == 0 && !in_packet;
    endfunction

    function bit credits_home();
      for (int v = 0; v < NUM_VLS; v++) if (out[v] != 0 || !token_credit[v]) return 0;
      return 1;
    endfunction

    // Credit message reaching the upstream switch
    function void upstream_credit(credit_t c);
      case (c.op)
        CR_RESERVE: res[c.vl] = c.num_units;
        CR_POOL: begin
          pool = c.num_units;
          have_pool = 1;
          gd_log::check(pool == BUF_UNITS, $sformatf("%s pool of %0d units", name(), pool));
          for (int v = 0; v < NUM_VLS; v++)
            gd_log::check(res[v] == ((v < active_vls) ? expect_reserve : 0), $sformatf(
                          "%s vl%0d reserve of %0d units", name(), v, res[v]));
        end
        CR_RETURN: begin
          out[c.vl] -= int'(c.num_units);
          gd_log::check(out[c.vl] >= 0, $sformatf("%s vl%0d returned below zero (%0d)", name(),
                                                  c.vl, out[c.vl]));
          if (c.token) begin
            gd_log::check(!token_credit[c.vl], $sformatf("%s vl%0d token credit returned twice",
                                                         name(), c.vl));
            token_credit[c.vl] = 1;
          end
        end
        default: gd_log::check(0, $sformatf("%s reserved credit op", name()));
      endcase
    endfunction
  endclass


  class gd_net;
    int unsigned  num_switches;
    int unsigned  active_vls;
    vmask_t       adaptive_vls;
    int unsigned  num_groups;
    int           failed_switch;
    int           failed_port;
    int           neighbour[][NEIGHBOUR_PORTS];
    int           far_port[][NEIGHBOUR_PORTS];
    logic [31:0]  uc_image[2][];
    int unsigned  route[2][];
    pmask_t       group_ports[2][];
    pmask_t       mc_mask[2][];
    int unsigned  path_len[2][];
    chmask_t      masks[][NUM_CH];
    int unsigned  members[][$];
    int unsigned  groups_of[][$];
    gd_net_wire   wires[];
    gd_net_record records[longint];
    gd_scoreboard boards[];
    longint       last_seq[longint];
    longint       now;

    // Packets cut by the failed link: some flits entered the far switch, or none did
    int unsigned  cut_partial;
    int unsigned  cut_whole;

    // Hops on adaptive VLs that left by a group port other than the primary one
    int unsigned  detours;

    // Packets a switch put on its pins toward the failed link after it fell, by first cycle
    longint       offered_dead[longint];

    // The link stays up and both ends mark its ports faulty instead. faulty_write holds the
    // time of the AW and W handshake of each end's FAULTY write, and crossed the records of the
    // data packets that crossed each direction of the link, in their order on the wire.
    bit           faulty_mode;
    realtime      faulty_write[int];
    gd_net_record crossed[int][$];

    function new();
      now = 0;
      cut_partial = 0;
      cut_whole = 0;
      detours = 0;
      faulty_mode = 0;
    endfunction

    // Case file written by the route generator: hex words, comment lines start with //
    function void load(string path, int unsigned expect_switches);
      int fd;
      int code;
      string line;
      logic [31:0] words[$];
      int unsigned k;
      int unsigned n;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      while (!$feof(fd)) begin
        logic [31:0] w;
        line = "";
        code = $fgets(line, fd);
        if (code <= 0) break;
        if (line.len() < 2 || line.substr(0, 1) == "//") continue;
        if ($sscanf(line, "%h", w) != 1) $fatal(1, "%s: cannot read '%s'", path, line);
        words.push_back(w);
      end
      $fclose(fd);

      num_switches = words[0];
      active_vls = words[1];
      adaptive_vls = vmask_t'(words[3]);
      num_groups = words[4];
      failed_switch = (words[5] == 32'hffff_ffff) ? -1 : int'(words[5] >> 8);
      failed_port = (words[5] == 32'hffff_ffff) ? -1 : int'(words[5] & 8'hff);
      n = num_switches;
      if (n != expect_switches)
        $fatal(1, "%s holds %0d switches, this build has %0d", path, n, expect_switches);
      if (words[2] != NUM_CH) $fatal(1, "%s has %0d channels a switch, the build %0d", path,
                                     words[2], NUM_CH);
      if (active_vls > NUM_VLS || num_groups > MC_GROUPS)
        $fatal(1, "%s needs %0d VLs and %0d groups", path, active_vls, num_groups);
      if (words.size() != 6 + n * (NEIGHBOUR_PORTS + 2 * n + 2 * num_groups + NUM_CH))
        $fatal(1, "%s has %0d words", path, words.size());

      neighbour = new[n];
      far_port = new[n];
      masks = new[n];
      members = new[num_groups];
      groups_of = new[n];
      for (int f = 0; f < 2; f++) begin
        uc_image[f] = new[n * n];
        route[f] = new[n * n];
        group_ports[f] = new[n * n];
        path_len[f] = new[n * n];
        mc_mask[f] = new[n * num_groups];
      end
      k = 6;
      for (int s = 0; s < n; s++) begin
        for (int p = 0; p < NEIGHBOUR_PORTS; p++) begin
          neighbour[s][p] = (words[k] == 32'hffff_ffff) ? -1 : int'(words[k] >> 8);
          far_port[s][p] = (words[k] == 32'hffff_ffff) ? -1 : int'(words[k] & 8'hff);
          k++;
        end
        for (int f = 0; f < 2; f++)
          for (int d = 0; d < n; d++) begin
            logic [31:0] w;
            w = words[k];
            uc_image[f][s*n+d] = w;
            route[f][s*n+d] = w[7:4];
            group_ports[f][s*n+d] = '0;
            for (int i = 0; i <= int'(w[9:8]); i++) group_ports[f][s*n+d][w[12+4*i+:4]] = 1'b1;
            k++;
          end
        for (int f = 0; f < 2; f++)
          for (int g = 0; g < num_groups; g++) begin
            mc_mask[f][s*num_groups+g] = pmask_t'(words[k]);
            k++;
          end
        for (int c = 0; c < NUM_CH; c++) begin
          masks[s][c] = chmask_t'(words[k]);
          k++;
        end
      end

      // Members host a copy under both functions
      for (int g = 0; g < num_groups; g++)
        for (int s = 0; s < n; s++) begin
          if (mc_mask[0][s*num_groups+g][HOST] != mc_mask[1][s*num_groups+g][HOST])
            $fatal(1, "%s: group %0d changes members", path, g);
          if (mc_mask[0][s*num_groups+g][HOST]) begin
            members[g].push_back(s);
            groups_of[s].push_back(g);
          end
        end

      // Path lengths along the primary ports. A loop or a bad port means a broken case file.
      for (int f = 0; f < 2; f++)
        for (int src = 0; src < n; src++)
          for (int dst = 0; dst < n; dst++) begin
            int unsigned s;
            int unsigned hops;
            s = src;
            hops = 0;
            while (s != dst) begin
              int unsigned p;
              p = route[f][s*n+dst];
              if (p >= NEIGHBOUR_PORTS || neighbour[s][p] < 0 || hops > n)
                $fatal(1, "%s: function %0d does not reach %0d from %0d", path, f, dst, src);
              s = neighbour[s][p];
              hops++;
            end
            if (route[f][dst*n+dst] != HOST)
              $fatal(1, "%s: switch %0d does not eject its own host", path, dst);
            path_len[f][src*n+dst] = hops;
          end

      wires = new[n * NEIGHBOUR_PORTS];
      for (int s = 0; s < n; s++)
        for (int p = 0; p < NEIGHBOUR_PORTS; p++)
          if (neighbour[s][p] >= 0) begin
            wires[s*NEIGHBOUR_PORTS+p] = new(s, p, neighbour[s][p], far_port[s][p]);
            wires[s*NEIGHBOUR_PORTS+p].active_vls = active_vls;
          end
    endfunction

    function bit adaptive(int unsigned vl);
      return vl < NUM_VLS && adaptive_vls[vl];
    endfunction

    function pmask_t used_ports(int unsigned s);
      pmask_t m;
      m = '0;
      m[HOST] = 1'b1;
      for (int p = 0; p < NEIGHBOUR_PORTS; p++) if (neighbour[s][p] >= 0) m[p] = 1'b1;
      return m;
    endfunction

    // Tables of one switch for function f, as the scoreboard of its host port reads them
    function gd_route_fn table_of(int unsigned s, int unsigned f);
      gd_route_fn t;
      t = new();
      t.num_dst = num_switches;
      t.num_groups = num_groups;
      t.uc_valid = new[num_switches];
      t.uc_port = new[num_switches];
      t.mc_mask = new[num_groups];
      for (int d = 0; d < num_switches; d++) begin
        t.uc_valid[d] = 1'b1;
        t.uc_port[d] = route[f][s*num_switches+d];
      end
      for (int g = 0; g < num_groups; g++) t.mc_mask[g] = mc_mask[f][s*num_groups+g];
      for (int o = 0; o < NUM_PORTS; o++)
        for (int sl = 0; sl < NUM_SLS; sl++) t.sl2vl[o][sl] = sl % active_vls;
      return t;
    endfunction

    // Copy set of a multicast packet: every link and member host its function's tree reaches
    function void plan_copies(gd_net_record r);
      int unsigned at_q[$];
      int unsigned in_q[$];
      int unsigned g;
      g = r.pkt.dst_id;
      at_q.push_back(r.src);
      in_q.push_back(HOST);
      while (at_q.size() > 0) begin
        int unsigned s;
        int unsigned inport;
        pmask_t m;
        s = at_q.pop_back();
        inport = in_q.pop_back();
        m = mc_mask[r.fn][s*num_groups+g];
        for (int o = 0; o < NUM_PORTS; o++) begin
          if (o == inport || !m[o]) continue;
          if (o == HOST) begin
            r.want_host[s] = 1;
          end else begin
            r.want_wire[s*NEIGHBOUR_PORTS+o] = 1;
            at_q.push_back(neighbour[s][o]);
            in_q.push_back(far_port[s][o]);
          end
        end
      end
    endfunction

    // Hosts and links of a copy set past one link, or every host with no link given
    function void copies_past(gd_net_record r, int link, ref bit hosts[int], ref bit links[int]);
      int unsigned at_q[$];
      int unsigned in_q[$];
      bit past_q[$];
      at_q.push_back(r.src);
      in_q.push_back(HOST);
      past_q.push_back(link < 0);
      while (at_q.size() > 0) begin
        int unsigned s;
        int unsigned inport;
        bit past;
        pmask_t m;
        s = at_q.pop_back();
        inport = in_q.pop_back();
        past = past_q.pop_back();
        m = mc_mask[r.fn][s*num_groups+r.pkt.dst_id];
        for (int o = 0; o < NUM_PORTS; o++) begin
          if (o == inport || !m[o]) continue;
          if (o == HOST) begin
            if (past) hosts[s] = 1;
          end else begin
            bit beyond;
            beyond = past || int'(s * NEIGHBOUR_PORTS + o) == link;
            if (beyond) links[s*NEIGHBOUR_PORTS+o] = 1;
            at_q.push_back(neighbour[s][o]);
            in_q.push_back(far_port[s][o]);
            past_q.push_back(beyond);
          end
        end
      end
    endfunction

    // Wire index of each direction of the failed link
    function int failed_wire(int unsigned direction);
      if (failed_switch < 0) return -1;
      if (direction == 0) return failed_switch * NEIGHBOUR_PORTS + failed_port;
      return neighbour[failed_switch][failed_port] * NEIGHBOUR_PORTS +
          far_port[failed_switch][failed_port];
    endfunction

    function bit on_failed_link(int link);
      return failed_switch >= 0 && (link == failed_wire(0) || link == failed_wire(1));
    endfunction

    // A unicast packet at switch s can still take the failed link on its way
    function bit may_cross_failed(gd_net_record r, int unsigned s);
      bit seen[int];
      int unsigned q[$];
      if (failed_switch < 0) return 0;
      q.push_back(s);
      while (q.size() > 0) begin
        int unsigned at;
        pmask_t ports;
        at = q.pop_front();
        if (seen.exists(at) || at == r.dst) continue;
        seen[at] = 1;
        ports = adaptive(r.pkt.vl) ? group_ports[r.fn][at*num_switches+r.dst] :
            pmask_t'(1 << route[r.fn][at*num_switches+r.dst]);
        for (int p = 0; p < NEIGHBOUR_PORTS; p++) begin
          if (!ports[p]) continue;
          if (on_failed_link(at * NEIGHBOUR_PORTS + p)) return 1;
          q.push_back(neighbour[at][p]);
        end
      end
      return 0;
    endfunction

    // A copy for host h may be missing: the failed link cut it, or it never crossed the link
    // and its old route needed it
    function bit excused(gd_net_record r, int unsigned h);
      bit hosts[int];
      bit links[int];
      if (r.may_miss.exists(h)) return 1;
      if (failed_switch < 0 || r.fn != 0) return 0;
      if (!r.multicast) return r.at != r.dst && may_cross_failed(r, r.at);
      for (int d = 0; d < 2; d++) begin
        if (r.seen_wire.exists(failed_wire(d))) continue;
        hosts.delete();
        copies_past(r, failed_wire(d), hosts, links);
        if (hosts.exists(h)) return 1;
      end
      return 0;
    endfunction

    // Where the switches must count a drop of r, as switch * NUM_PORTS + arrival port, or -1: a
    // unicast packet that the failed link stopped, or a multicast packet whose only way on from
    // the near switch was that link
    function int dead_drop(gd_net_record r);
      if (failed_switch < 0 || r.fn != 0 || r.cut_flits >= 0) return -1;
      if (!r.multicast)
        return (r.got_host.size() == 0 && excused(r, r.dst)) ? r.at * NUM_PORTS + r.in_port : -1;
      for (int d = 0; d < 2; d++) begin
        int link;
        int unsigned s;
        int unsigned o;
        int unsigned inport;
        pmask_t m;
        link = failed_wire(d);
        if (!r.want_wire.exists(link) || r.seen_wire.exists(link)) continue;
        s = link / NEIGHBOUR_PORTS;
        o = link % NEIGHBOUR_PORTS;
        m = mc_mask[r.fn][s*num_groups+r.pkt.dst_id];
        inport = HOST;
        for (int i = 0; i < NEIGHBOUR_PORTS; i++)
          if (neighbour[s][i] >= 0 &&
              r.want_wire.exists(neighbour[s][i] * NEIGHBOUR_PORTS + far_port[s][i]))
            inport = i;
        m[inport] = 1'b0;
        if (m == pmask_t'(1 << o)) return s * NUM_PORTS + inport;
      end
      return -1;
    endfunction

    // Multicast copies of r that the failed link stopped at a near switch where the packet had
    // other outputs. Each is counted as DEAD_LINK if it was granted before the fall, and is
    // removed from the copy set uncounted if its grant came after.
    function int unsigned mc_link_copies(gd_net_record r);
      int unsigned n;
      n = 0;
      if (failed_switch < 0 || r.fn != 0 || r.cut_flits >= 0 || !r.multicast) return 0;
      for (int d = 0; d < 2; d++) begin
        int link;
        link = failed_wire(d);
        if (r.want_wire.exists(link) && !r.seen_wire.exists(link)) n++;
      end
      if (dead_drop(r) >= 0) n--;
      return n;
    endfunction

    // Switches that took in r truncated by the failed link, each of which counts EARLY_EOP
    function int unsigned truncated_hops(gd_net_record r);
      bit hosts[int];
      bit links[int];
      int unsigned n;
      if (r.cut_flits <= 0) return 0;
      if (!r.multicast) return r.hops - r.cut_hops;
      copies_past(r, r.cut_link, hosts, links);
      n = 0;
      foreach (links[i]) if (i != r.cut_link && r.seen_wire.exists(i)) n++;
      return n;
    endfunction

    // A flit seen at the pins of an upstream switch, on its way into the cable
    function void observe(gd_net_wire w, flit_t f);
      hdr_t h;
      if (!f.sop) begin
        gd_log::check(w.in_packet, $sformatf("%s flit outside a packet", w.name()));
        if (f.eop) w.in_packet = 0;
        return;
      end
      h = hdr_t'(f.data[HDR_W-1:0]);

      // A one-flit token may go between two flits of another VL's packet
      if (w.in_packet && f.eop && (h.kind == KIND_TOKEN || h.kind == KIND_START)) begin
        gd_log::check(h.kind == KIND_START || h.vl != w.in_vl, $sformatf(
                      "%s vl%0d token inside a packet of its own vl", w.name(), h.vl));
      end else begin
        gd_log::check(!w.in_packet, $sformatf("%s sop inside a packet", w.name()));
        w.in_packet = !f.eop;
        w.in_vl = h.vl;
      end

      case (h.kind)
        KIND_START: begin
          gd_log::check(int'(h.epoch) == w.start_epoch + 1, $sformatf(
                        "%s start token epoch %0d after %0d", w.name(), h.epoch, w.start_epoch));
          w.start_epoch = h.epoch;
        end
        KIND_TOKEN: begin
          gd_log::check(int'(h.vl) < int'(active_vls), $sformatf("%s token on inactive vl%0d",
                                                                 w.name(), h.vl));
          if (int'(h.vl) >= NUM_VLS) return;
          gd_log::check(w.start_epoch == int'(h.epoch), $sformatf(
                        "%s vl%0d token epoch %0d ahead of its start token", w.name(), h.vl,
                        h.epoch));
          gd_log::check(int'(h.epoch) == w.chan_epoch[h.vl] + 1, $sformatf(
                        "%s vl%0d token epoch %0d on a channel at %0d", w.name(), h.vl, h.epoch,
                        w.chan_epoch[h.vl]));
          gd_log::check(w.token_credit[h.vl], $sformatf("%s vl%0d token sent without its credit",
                                                        w.name(), h.vl));
          w.chan_epoch[h.vl] = h.epoch;
          w.token_credit[h.vl] = 0;
          w.token_count[h.vl]++;
        end
        default: data_hop(w, h);
      endcase
    endfunction

    // Single function per packet and the channel order, hop by hop
    function void data_hop(gd_net_wire w, hdr_t h);
      gd_net_record r;
      longint k;
      int unsigned c;
      int unsigned index;

      c = units_of(h.length);
      if (int'(h.vl) >= NUM_VLS) begin
        gd_log::check(0, $sformatf("%s packet on vl%0d", w.name(), h.vl));
        return;
      end
      gd_log::check(w.fits(h.vl, c), $sformatf("%s %0d units on vl%0d without credit (out %0d)",
                                               w.name(), c, h.vl, w.out[h.vl]));
      w.out[h.vl] += c;
      w.packets++;

      k = tag_key(h);
      if (!records.exists(k)) begin
        gd_log::check(0, $sformatf("%s unknown packet tag %0h", w.name(), k));
        return;
      end
      r = records[k];
      index = w.from_switch * num_switches + r.dst;
      if (faulty_mode && on_failed_link(w.from_switch * NEIGHBOUR_PORTS + w.from_port))
        crossed[w.from_switch*NEIGHBOUR_PORTS+w.from_port].push_back(r);
      if (r.multicast) begin
        int link;
        link = w.from_switch * NEIGHBOUR_PORTS + w.from_port;
        gd_log::check(h.kind == KIND_MC && r.want_wire.exists(link) && !r.seen_wire.exists(link),
                      $sformatf("%s carries %s of function %0d outside its copy set%s", w.name(),
                                r.pkt.describe(), r.fn,
                                r.seen_wire.exists(link) ? " a second time" : ""));
        r.seen_wire[link] = 1;
      end else begin
        gd_log::check(h.kind == KIND_UC && r.at == w.from_switch && (adaptive(h.vl) ?
                      group_ports[r.fn][index][w.from_port] :
                      route[r.fn][index] == w.from_port), $sformatf(
                      "%s carries %s of function %0d, expected at switch %0d port %0d%s",
                      w.name(), r.pkt.describe(), r.fn, r.at,
                      route[r.fn][r.at*num_switches+r.dst], adaptive(h.vl) ? " or its group" : ""));
        if (route[r.fn][index] != w.from_port) detours++;
        r.at = w.to_switch;
        r.in_port = w.to_port;
      end
      gd_log::check(int'(h.vl) == r.pkt.sl % active_vls, $sformatf(
                    "%s carries %s on vl%0d", w.name(), r.pkt.describe(), h.vl));
      gd_log::check(w.chan_epoch[h.vl] == r.fn, $sformatf(
                    "%s vl%0d carries %s of function %0d after the token of epoch %0d", w.name(),
                    h.vl, r.pkt.describe(), r.fn, w.chan_epoch[h.vl]));
      r.hops++;
      r.t_at = now + w.cable_cycles;
      r.t_reach[w.to_switch] = r.t_at;
    endfunction

    // Interface specification, Faulty outputs: after a FAULTY write with its AW and W handshake
    // in cycle t, an old packet leaves on the newly faulty output only if its grant commits by
    // t + 2 (unicast) or t + 3 (a multicast copy), and a grant is on the grant output one cycle
    // after it commits. Each output carries its packets in grant order, so the k-th data grant
    // for the faulty port is the k-th packet on its wire, and the lengths must agree.
    function void check_faulty_grants(realtime period);
      for (int d = 0; d < 2; d++) begin
        int link;
        int unsigned s;
        int unsigned o;
        net_grant_t mine[$];
        int unsigned old_after;
        int unsigned late;
        int latest;
        link = failed_wire(d);
        s = link / NEIGHBOUR_PORTS;
        o = link % NEIGHBOUR_PORTS;
        if (!faulty_write.exists(s)) begin
          gd_log::check(0, $sformatf("switch %0d: no FAULTY write was seen", s));
          continue;
        end
        if (grants.exists(s))
          for (int i = 0; i < grants[s].size(); i++)
            if (grants[s][i].mask[o]) mine.push_back(grants[s][i]);
        gd_log::check(mine.size() == crossed[link].size(), $sformatf(
                      "switch %0d port %0d: %0d data grants, %0d data packets on the wire", s, o,
                      mine.size(), crossed[link].size()));
        old_after = 0;
        late = 0;
        latest = -1000000;
        for (int k = 0; k < mine.size() && k < crossed[link].size(); k++) begin
          gd_net_record r;
          int c;
          int limit;
          r = crossed[link][k];
          if (mine[k].length != r.pkt.length) begin
            gd_log::check(0, $sformatf(
                          "switch %0d port %0d: grant %0d of input %0d has length %0d, the packet on the wire %s",
                          s, o, k, mine[k].input_port, mine[k].length, r.pkt.describe()));
            break;
          end
          if (r.fn != 0) continue;
          c = int'((mine[k].t - faulty_write[s]) / period);
          limit = r.multicast ? 4 : 3;
          if (c > 0) old_after++;
          if (c > latest) latest = c;
          if (c > limit) begin
            late++;
            gd_log::check(0, $sformatf(
                          "switch %0d port %0d: old %s, in at cycle %0d, crossed the faulty link on a grant of input %0d shown in cycle t + %0d, after t + %0d",
                          s, o, r.pkt.describe(), r.t_reach.exists(s) ? r.t_reach[s] : r.t_made,
                          mine[k].input_port, c, limit));
          end
        end
        $display("faulty: switch %0d port %0d, write in cycle t = %0d, %0d data packets crossed, %0d old ones on grants shown after t, the last in cycle t + %0d, %0d beyond the rule",
                 s, o, longint'(faulty_write[s] / period + 0.5), crossed[link].size(), old_after,
                 latest, late);
      end
    endfunction

    // A packet leaving switch s on its host port. Order holds per source, target, VL and
    // function on deterministic VLs.
    function void deliver(int unsigned s, flit_t f);
      hdr_t h;
      gd_net_record r;
      longint k;
      longint flow;
      h = hdr_t'(f.data[HDR_W-1:0]);
      if (!f.sop || !(h.kind == KIND_UC || h.kind == KIND_MC)) return;
      k = tag_key(h);
      if (!records.exists(k)) return;
      r = records[k];
      if (r.multicast)
        gd_log::check(r.want_host.exists(s) && !r.got_host.exists(s), $sformatf(
                      "host %0d gets %s of function %0d %s", s, r.pkt.describe(), r.fn,
                      r.got_host.exists(s) ? "twice" : "outside its copy set"));
      else
        gd_log::check(r.dst == s && r.at == s, $sformatf(
                      "host %0d gets %s from %0d to %0d, last seen at %0d", s, r.pkt.describe(),
                      r.src, r.dst, r.at));
      r.got_host[s] = 1;
      if (adaptive(h.vl)) return;
      flow = ((((longint'(r.src) * 4096 + r.pkt.dst_id) * 8 + h.vl) * 2 + r.multicast) * 2 +
              r.fn) * 4096 + s;
      if (last_seq.exists(flow))
        gd_log::check(longint'(r.pkt.seq) > last_seq[flow], $sformatf(
                      "host %0d gets %s after #%0d of its flow", s, r.pkt.describe(),
                      last_seq[flow]));
      last_seq[flow] = r.pkt.seq;
    endfunction

    // The failed link goes down: packets in its cable are cut, either with some flits in the
    // far switch (which forwards them truncated) or with none (lost past the link)
    function void fail_link();
      for (int d = 0; d < 2; d++) begin
        gd_net_wire w;
        w = wires[failed_wire(d)];
        if (w.entering >= 0) cut(w, w.entering, w.entered_flits);
        foreach (w.flits[i]) begin
          hdr_t h;
          h = hdr_t'(w.flits[i].flit.data[HDR_W-1:0]);
          if (w.flits[i].flit.sop && (h.kind == KIND_UC || h.kind == KIND_MC))
            cut(w, tag_key(h), 0);
        end
        w.failed = 1;
      end
    endfunction

    function void cut(gd_net_wire w, longint k, int unsigned flits);
      gd_net_record r;
      bit hosts[int];
      bit links[int];
      if (!records.exists(k)) return;
      r = records[k];
      r.cut_flits = flits;
      r.cut_link = w.from_switch * NEIGHBOUR_PORTS + w.from_port;
      r.cut_hops = r.hops;
      if (flits > 0) cut_partial++;
      else cut_whole++;
      if (r.multicast) copies_past(r, w.from_switch * NEIGHBOUR_PORTS + w.from_port, hosts, links);
      else hosts[r.dst] = 1;
      foreach (hosts[h]) begin
        if (flits == 0) begin
          r.may_miss[h] = 1;
        end else begin
          gd_packet clipped;
          clipped = new r.pkt;
          clipped.send_flits = flits;
          if (boards[h].expected.exists(k)) boards[h].expected[k].pkt = clipped;
        end
      end
      if (flits == 0) foreach (links[i]) r.seen_wire[i] = 1;
    endfunction

    // One clock edge of a link. Inputs are the switch outputs just before the edge.
    function void tick_wire(gd_net_wire w, bit ends_enabled, flit_t tx_flit, credit_t credit);
      if (w.failed && tx_flit.valid && tx_flit.sop) begin
        hdr_t h;
        h = hdr_t'(tx_flit.data[HDR_W-1:0]);
        if ((h.kind == KIND_UC || h.kind == KIND_MC) && !offered_dead.exists(tag_key(h)))
          offered_dead[tag_key(h)] = now;
      end
      if (!ends_enabled || w.failed) begin
        if (w.up) w.clear();
        w.up = 0;
        w.up_count = 0;
        w.entering = -1;
      end else if (!w.up) begin
        w.up_count++;
        if (w.up_count >= w.up_delay) w.up = 1;
      end

      w.drive_flit = '0;
      w.drive_credit = '0;
      if (w.up) begin
        if (tx_flit.valid && w.ready_q) begin
          timed_flit_t tf;
          observe(w, tx_flit);
          tf.t = now + w.cable_cycles;
          tf.flit = tx_flit;
          w.flits.push_back(tf);
        end
        if (credit.valid) begin
          timed_credit_t tc;
          tc.t = now + w.cable_cycles;
          tc.credit = credit;
          w.credits.push_back(tc);
        end
        if (w.flits.size() > 0 && w.flits[0].t <= now) begin
          hdr_t h;
          w.drive_flit = w.flits.pop_front().flit;
          h = hdr_t'(w.drive_flit.data[HDR_W-1:0]);

          // A one-flit token may sit between two flits of a packet, which stays open around it
          if (!(w.drive_flit.sop && w.drive_flit.eop &&
                (h.kind == KIND_TOKEN || h.kind == KIND_START))) begin
            if (w.drive_flit.sop) begin
              w.entering = (h.kind == KIND_UC || h.kind == KIND_MC) ? tag_key(h) : -1;
              w.entered_flits = 0;
            end
            w.entered_flits++;
            if (w.drive_flit.eop) w.entering = -1;
          end
        end
        if (w.credits.size() > 0 && w.credits[0].t <= now) begin
          w.drive_credit = w.credits.pop_front().credit;
          w.upstream_credit(w.drive_credit);
        end
      end
      w.drive_ready = w.up;
      w.ready_q = w.up;
    endfunction
  endclass
endpackage
