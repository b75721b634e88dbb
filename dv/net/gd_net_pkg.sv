// Network of switches for the reconfiguration tests: routes, per-link monitors and packet paths

package gd_net_pkg;
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  import gd_pkg::*;
  import gd_tb_pkg::*;

  localparam int unsigned HOST = 4;
  localparam int unsigned NEIGHBOUR_PORTS = 4;

  // One injected packet: its function, its destination and how far it has come
  class gd_net_record;
    gd_packet    pkt;
    int unsigned src;
    int unsigned dst;
    int          fn;
    int unsigned at;
    int unsigned hops;
    longint      t_made;

    function new(gd_packet p, int unsigned src_i, int unsigned dst_i, longint t);
      pkt = p;
      src = src_i;
      dst = dst_i;
      fn = p.fn;
      at = src_i;
      hops = 0;
      t_made = t;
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
    int unsigned   up_count;
    timed_flit_t   flits[$];
    timed_credit_t credits[$];
    bit            ready_q;
    bit            in_packet;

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
      up_count = 0;
      start_epoch = 0;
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
    int           neighbour[][NEIGHBOUR_PORTS];
    int           far_port[][NEIGHBOUR_PORTS];
    int unsigned  route[2][];
    int unsigned  path_len[2][];
    chmask_t      masks[][NUM_CH];
    gd_net_wire   wires[];
    gd_net_record records[longint];
    longint       now;

    function new();
      now = 0;
    endfunction

    // Case file written by the route generator: hex words, comment lines start with //
    function void load(string path, int unsigned expect_switches);
      int fd;
      int code;
      string line;
      logic [31:0] words[$];
      int unsigned k;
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
      if (num_switches != expect_switches)
        $fatal(1, "%s holds %0d switches, this build has %0d", path, num_switches,
               expect_switches);
      if (words[2] != NUM_CH) $fatal(1, "%s has %0d channels a switch, the build %0d", path,
                                     words[2], NUM_CH);
      if (words.size() != 3 + num_switches * (NEIGHBOUR_PORTS + 2 * num_switches + NUM_CH))
        $fatal(1, "%s has %0d words", path, words.size());

      neighbour = new[num_switches];
      far_port = new[num_switches];
      masks = new[num_switches];
      for (int f = 0; f < 2; f++) begin
        route[f] = new[num_switches * num_switches];
        path_len[f] = new[num_switches * num_switches];
      end
      k = 3;
      for (int s = 0; s < num_switches; s++) begin
        for (int p = 0; p < NEIGHBOUR_PORTS; p++) begin
          neighbour[s][p] = (words[k] == 32'hffff_ffff) ? -1 : int'(words[k] >> 8);
          far_port[s][p] = (words[k] == 32'hffff_ffff) ? -1 : int'(words[k] & 8'hff);
          k++;
        end
        for (int f = 0; f < 2; f++)
          for (int d = 0; d < num_switches; d++) begin
            route[f][s*num_switches+d] = words[k];
            k++;
          end
        for (int c = 0; c < NUM_CH; c++) begin
          masks[s][c] = chmask_t'(words[k]);
          k++;
        end
      end

      // Path lengths, following the tables. A loop or a bad port means a broken case file.
      for (int f = 0; f < 2; f++)
        for (int src = 0; src < num_switches; src++)
          for (int dst = 0; dst < num_switches; dst++) begin
            int unsigned s;
            int unsigned n;
            s = src;
            n = 0;
            while (s != dst) begin
              int unsigned p;
              p = route[f][s*num_switches+dst];
              if (p >= NEIGHBOUR_PORTS || neighbour[s][p] < 0 || n > num_switches)
                $fatal(1, "%s: function %0d does not reach %0d from %0d", path, f, dst, src);
              s = neighbour[s][p];
              n++;
            end
            if (route[f][dst*num_switches+dst] != HOST)
              $fatal(1, "%s: switch %0d does not eject its own host", path, dst);
            path_len[f][src*num_switches+dst] = n;
          end

      wires = new[num_switches * NEIGHBOUR_PORTS];
      for (int s = 0; s < num_switches; s++)
        for (int p = 0; p < NEIGHBOUR_PORTS; p++)
          if (neighbour[s][p] >= 0) begin
            wires[s*NEIGHBOUR_PORTS+p] = new(s, p, neighbour[s][p], far_port[s][p]);
            wires[s*NEIGHBOUR_PORTS+p].active_vls = active_vls;
          end
    endfunction

    function pmask_t used_ports(int unsigned s);
      pmask_t m;
      m = '0;
      m[HOST] = 1'b1;
      for (int p = 0; p < NEIGHBOUR_PORTS; p++) if (neighbour[s][p] >= 0) m[p] = 1'b1;
      return m;
    endfunction

    // Unicast table of one switch for function f, as the firmware model loads it
    function gd_route_fn table_of(int unsigned s, int unsigned f);
      gd_route_fn t;
      t = new();
      t.num_dst = num_switches;
      t.num_groups = 0;
      t.uc_valid = new[num_switches];
      t.uc_port = new[num_switches];
      t.mc_mask = new[0];
      for (int d = 0; d < num_switches; d++) begin
        t.uc_valid[d] = 1'b1;
        t.uc_port[d] = route[f][s*num_switches+d];
      end
      for (int o = 0; o < NUM_PORTS; o++)
        for (int sl = 0; sl < NUM_SLS; sl++) t.sl2vl[o][sl] = sl % active_vls;
      return t;
    endfunction

    // A flit seen at the pins of an upstream switch, on its way into the cable
    function void observe(gd_net_wire w, flit_t f);
      hdr_t h;
      if (!f.sop) begin
        gd_log::check(w.in_packet, $sformatf("%s flit outside a packet", w.name()));
        if (f.eop) w.in_packet = 0;
        return;
      end
      gd_log::check(!w.in_packet, $sformatf("%s sop inside a packet", w.name()));
      w.in_packet = !f.eop;
      h = hdr_t'(f.data[HDR_W-1:0]);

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
      int unsigned want;

      c = units_of(h.length);
      gd_log::check(h.kind == KIND_UC && int'(h.vl) < NUM_VLS, $sformatf(
                    "%s packet of kind %0d on vl%0d", w.name(), h.kind, h.vl));
      if (int'(h.vl) >= NUM_VLS) return;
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
      want = route[r.fn][w.from_switch*num_switches+r.dst];
      gd_log::check(r.at == w.from_switch && want == w.from_port, $sformatf(
                    "%s carries %s of function %0d, expected at switch %0d port %0d", w.name(),
                    r.pkt.describe(), r.fn, r.at, route[r.fn][r.at*num_switches+r.dst]));
      gd_log::check(int'(h.vl) == r.pkt.sl % active_vls, $sformatf(
                    "%s carries %s on vl%0d", w.name(), r.pkt.describe(), h.vl));
      gd_log::check(w.chan_epoch[h.vl] == r.fn, $sformatf(
                    "%s vl%0d carries %s of function %0d after the token of epoch %0d", w.name(),
                    h.vl, r.pkt.describe(), r.fn, w.chan_epoch[h.vl]));
      r.at = w.to_switch;
      r.hops++;
    endfunction

    // One clock edge of a wire. Inputs are the switch outputs just before the edge.
    function void tick_wire(gd_net_wire w, bit ends_enabled, flit_t tx_flit, credit_t credit);
      if (!ends_enabled) begin
        if (w.up) w.clear();
        w.up = 0;
        w.up_count = 0;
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
        if (w.flits.size() > 0 && w.flits[0].t <= now) w.drive_flit = w.flits.pop_front().flit;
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
