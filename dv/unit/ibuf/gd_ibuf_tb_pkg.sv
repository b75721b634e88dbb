// Input buffer testbench: upstream sender, allocator and output stand-ins, and the reference
// model of the buffer contents and the credit state

package gd_ibuf_tb_pkg;
  import gd_pkg::*;

  // One packet as the upstream sender sent it
  class ibuf_packet;
    int unsigned id;
    int unsigned session;
    int unsigned vl;
    int unsigned length;
    int unsigned flits;
    int unsigned send_flits;
    bit          close_end;
    flit_data_t  data        [$];
    longint      flit_cycle  [$];
    bit          ended;
    longint      end_cycle;
    longint      sop_cycle;
    int unsigned hcell;
    bit          granted;
    bit          discard;
    bit          done;
    bit          dropped;
    int unsigned issued;
    longint      grant_cycle;
    pmask_t      mask;
    bit          bank;

    function int unsigned charge();
      return ((length + FLIT_BYTES - 1) / FLIT_BYTES) * CELL_UNITS;
    endfunction

    function int unsigned flit_bytes(int unsigned k);
      if (k == flits - 1) begin
        return length - (flits - 1) * FLIT_BYTES;
      end
      return FLIT_BYTES;
    endfunction
  endclass

  // A read issue waiting for its flit on rd_o two cycles later
  typedef struct {
    longint      cycle;
    ibuf_packet  pkt;
    int unsigned index;
    bit          term;
    bit          eop;
  } rd_expect_t;

  class ibuf_env;
    virtual gd_ibuf_if vif;

    // Settings
    int unsigned       max_length;
    int unsigned       reserve;
    int unsigned       vl_cap;
    int unsigned       active_vls;
    int unsigned       send_percent;
    int unsigned       grant_percent;
    int unsigned       held_percent;
    int unsigned       room_low_percent;
    int unsigned       discard_percent;
    int unsigned       early_eop_percent;
    int unsigned       close_percent;
    int unsigned       one_cell_percent;
    int unsigned       newest_percent;
    bit                sending;
    bit                granting;
    bit                fill_one_cell;
    bit                overrun_phase;
    bit                bank_zero_only;
    bit                side_returns;
    int unsigned       close_wait_max;
    int unsigned       credit_delay;
    longint            loop_cycle        [      $];
    int unsigned       loop_vl           [      $];
    int unsigned       loop_amount       [      $];
    int unsigned       run_length;
    int unsigned       gap_length;
    int unsigned       run_count;
    int unsigned       overrun_left;

    // Progress
    longint            cycle;
    longint            last_progress;
    int unsigned       checks;
    int unsigned       failures;
    int unsigned       next_id;

    // Sender: credit state of the current link session
    bit                link_up;
    int unsigned       session;
    bit                got_pool;
    int unsigned       adv_next;
    int unsigned       res               [NUM_VLS];
    int unsigned       pool;
    int                outstanding       [NUM_VLS];
    ibuf_packet        tx_pkt;
    bit                close_pending;
    int unsigned       close_wait;

    // Model of the buffer: packets by state
    ibuf_packet        all_pkts          [      $];
    ibuf_packet        await_hcell       [      $];
    ibuf_packet        stored            [      $];
    ibuf_packet        active;
    ibuf_packet        pending;
    grant_t            pending_grant;
    ibuf_packet        granted_now;
    bit                engine_busy;
    bit                take_now;
    rd_expect_t        rd_expect         [      $];

    // Credits due and returned in the current session
    longint            due               [NUM_VLS];
    longint            returned          [NUM_VLS];
    int unsigned       tok_due           [NUM_VLS];
    int unsigned       tok_returned      [NUM_VLS];
    bit                tok_owed          [NUM_VLS];
    bit                tok_stale         [NUM_VLS];
    bit                tok_hold;
    int unsigned       up_cycles;
    longint            session_up_cycle;

    // Coverage
    int unsigned       cov_cut_through;
    int unsigned       cov_one_cell_b2b;
    int unsigned       cov_grant_wait;
    int unsigned       cov_out_held;
    int unsigned       cov_one_cell_slip;
    int unsigned       cov_term_flit;
    int unsigned       cov_close_eop;
    int unsigned       cov_early_eop;
    int unsigned       cov_discard;
    int unsigned       cov_discard_open;
    int unsigned       cov_close_skid;
    int unsigned       cov_skid;
    int unsigned       cov_block;
    int unsigned       cov_max_cells;
    int unsigned       cov_adv;
    int unsigned       overruns;
    int unsigned       cov_tok_now;
    int unsigned       cov_tok_late;
    int unsigned       cov_tok_stale;
    int unsigned       cov_tok_drain;

    function new(virtual gd_ibuf_if vif);
      this.vif   = vif;
      max_length = (MAX_PKT_BYTES < 64 * FLIT_BYTES) ? MAX_PKT_BYTES : 17 * FLIT_BYTES - 20;
      if (CELLS < 128) begin
        max_length = 16 * FLIT_BYTES;
        reserve = 4 * CELL_UNITS;
        vl_cap = BUF_UNITS;
      end else begin
        reserve = RESERVE_DEFAULT;
        vl_cap  = VL_CAP_DEFAULT;
      end
      active_vls = NUM_VLS;
      send_percent = 60;
      grant_percent = 50;
      held_percent = 20;
      room_low_percent = 20;
      discard_percent = 10;
      early_eop_percent = 5;
      close_percent = 5;
      one_cell_percent = 40;
      newest_percent = 50;
      credit_delay = 30;
      close_wait_max = 3;
      sending = 1;
      granting = 1;
      side_returns = 1;
    endfunction

    // Checks
    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        failures++;
        $error("ibuf tb: cycle %0d: %s", cycle, what);
      end
    endfunction

    function flit_data_t random_flit();
      flit_data_t d;
      for (int i = 0; i < FLIT_W / 32; i++) begin
        d[i*32+:32] = $urandom();
      end
      return d;
    endfunction

    function int unsigned model_cells();
      int unsigned n = 0;
      foreach (all_pkts[i]) begin
        if (!all_pkts[i].done && !all_pkts[i].dropped) begin
          n += all_pkts[i].data.size() - all_pkts[i].issued;
        end
      end
      return n;
    endfunction

    // Sender rule of the credit scheme
    function bit fits(int unsigned vl, int unsigned amount);
      longint sum = 0;
      if (outstanding[vl] + amount > vl_cap) begin
        return 0;
      end
      for (int u = 0; u < NUM_VLS; u++) begin
        longint o = longint'(outstanding[u]) + ((u == vl) ? longint'(amount) : 0);
        sum += (o > longint'(res[u])) ? o : longint'(res[u]);
      end
      return sum <= longint'(pool);
    endfunction

    function ibuf_packet new_packet(int unsigned vl, int unsigned length);
      ibuf_packet p = new();
      p.id = next_id++;
      p.session = session;
      p.vl = vl;
      p.length = length;
      p.flits = (length + FLIT_BYTES - 1) / FLIT_BYTES;
      p.send_flits = p.flits;
      if (p.flits > 1 && $urandom_range(99) < early_eop_percent) begin
        p.send_flits = $urandom_range(p.flits - 1, 1);
        cov_early_eop++;
      end else if (p.flits > 1 && $urandom_range(99) < close_percent) begin
        // the flit that reaches the length always carries eop, so a close comes earlier
        p.close_end  = 1;
        p.send_flits = $urandom_range(p.flits - 1, 1);
      end
      return p;
    endfunction

    function int unsigned random_length();
      if ($urandom_range(99) < one_cell_percent) begin
        return $urandom_range(FLIT_BYTES, MIN_PKT_BYTES);
      end
      return $urandom_range(max_length, FLIT_BYTES + 1);
    endfunction

    // A finished packet of one cell waits in bank 0
    function bit bank_zero_ready();
      foreach (stored[i]) begin
        if (stored[i].ended && stored[i].data.size() == 1 && (stored[i].hcell >> (CELL_W - 1)) == 0)
        begin
          return 1;
        end
      end
      return 0;
    endfunction

    // The engine holds a one-cell data packet this cycle
    function bit one_cell_reading();
      return active != null && !active.discard && active.flits == 1 && active.issued == 0;
    endfunction

    // Picks the next packet that the credit rule lets start, if any
    function ibuf_packet pick_packet();
      int unsigned vl = $urandom_range(active_vls - 1);
      int unsigned length = random_length();
      if (fill_one_cell && !fits(vl, ((length + FLIT_BYTES - 1) / FLIT_BYTES) * CELL_UNITS)) begin
        length = MIN_PKT_BYTES;
        for (int u = 0; u < active_vls; u++) begin
          if (fits(u, CELL_UNITS)) begin
            vl = u;
          end
        end
      end
      if (!fits(vl, ((length + FLIT_BYTES - 1) / FLIT_BYTES) * CELL_UNITS)) begin
        return null;
      end
      return new_packet(vl, length);
    endfunction

    // Inputs of one cycle
    task automatic drive();
      wr_t    wr = '0;
      ret_t   ret = '0;
      vmask_t tok = '0;
      vmask_t take = '0;
      pmask_t room = '0;

      // flits; a link going down closes the open packet at once
      if (!link_up && tx_pkt != null && !overrun_phase) begin
        wr.close = 1'b1;
        tx_pkt.close_end = 1;
        tx_pkt.ended = 1;
        tx_pkt.end_cycle = cycle;
        tx_pkt = null;
        close_pending = 0;
      end else if (close_pending) begin
        if (close_wait == 0) begin
          wr.close = 1'b1;
          tx_pkt.ended = 1;
          tx_pkt.end_cycle = cycle;
          close_pending = 0;
          tx_pkt = null;
        end else begin
          close_wait--;
        end
      end else if (sending && (link_up && got_pool || overrun_phase) &&
                   (!bank_zero_only || one_cell_reading() || !bank_zero_ready())) begin
        if (tx_pkt == null && $urandom_range(99) < send_percent) begin
          if (overrun_phase) begin
            tx_pkt = (overrun_left != 0) ? new_packet(0, MIN_PKT_BYTES) : null;
            if (tx_pkt != null) begin
              overrun_left--;
            end
          end else begin
            tx_pkt = pick_packet();
          end
          if (tx_pkt != null) begin
            outstanding[tx_pkt.vl] += tx_pkt.charge();
            all_pkts.push_back(tx_pkt);
            await_hcell.push_back(tx_pkt);
            tx_pkt.sop_cycle = cycle;
          end
        end
        if (tx_pkt != null && (tx_pkt.data.size() == 0 || $urandom_range(99) < send_percent)) begin
          int unsigned k = tx_pkt.data.size();
          flit_data_t  d = random_flit();
          if (k == 0) begin
            d[1:0]   = KIND_UC;
            d[4:2]   = vl_t'(tx_pkt.vl);
            d[60:48] = len_t'(tx_pkt.length);
          end
          wr.valid = 1'b1;
          wr.sop = k == 0;
          wr.eop = (k == tx_pkt.send_flits - 1) && !tx_pkt.close_end;
          wr.vl = vl_t'(tx_pkt.vl);
          wr.data = d;
          tx_pkt.data.push_back(d);
          tx_pkt.flit_cycle.push_back(cycle);
          if (k == tx_pkt.send_flits - 1) begin
            if (tx_pkt.close_end) begin
              close_pending = 1;
              close_wait = $urandom_range(close_wait_max);
            end else begin
              tx_pkt.ended = 1;
              tx_pkt.end_cycle = cycle;
              tx_pkt = null;
            end
          end
        end
      end

      // immediate returns of refused packets and token returns
      if (link_up && got_pool && !overrun_phase && side_returns) begin
        if ($urandom_range(199) == 0) begin
          int unsigned rv = $urandom_range(active_vls - 1);
          int unsigned amount = $urandom_range(40, 1);
          ret.valid = 1'b1;
          ret.vl = vl_t'(rv);
          ret.num_units = units_t'(amount);
          due[rv] += longint'(amount);
          outstanding[rv] += int'(amount);
        end
      end

      // tokens, one per VL at a time, from the third cycle of the link on as in rx
      up_cycles = link_up ? up_cycles + 1 : 0;
      if (link_up && up_cycles > 3 && !overrun_phase && side_returns) begin
        for (int v = 0; v < active_vls; v++) begin
          if (tok_owed[v]) begin
            if (!tok_hold && $urandom_range(49) == 0) begin
              tok[v] = 1'b1;
              tok_owed[v] = 0;
              tok_due[v]++;
              cov_tok_late++;
            end
          end else if (tok_due[v] == tok_returned[v] && (tok_hold || $urandom_range(99) == 0)) begin
            take[v] = 1'b1;
            if (!got_pool) begin
              cov_tok_drain++;
            end
            if (!tok_hold && $urandom_range(2) == 0) begin
              tok[v] = 1'b1;
              tok_due[v]++;
              cov_tok_now++;
            end else begin
              tok_owed[v] = 1;
            end
          end
        end
      end else if (!link_up) begin
        // Returns of tokens taken before the fall, as voq makes them once their channel drains.
        // None of them may come out in the next session.
        for (int v = 0; v < NUM_VLS; v++) begin
          if (tok_stale[v] && $urandom_range(1) == 0) begin
            tok[v] = 1'b1;
            tok_stale[v] = 0;
            cov_tok_stale++;
          end
        end
      end

      // room at the outputs
      for (int o = 0; o < NUM_PORTS; o++) begin
        room[o] = $urandom_range(99) >= room_low_percent;
      end

      vif.wr <= wr;
      vif.ret <= ret;
      vif.tok_ret <= tok;
      vif.tok_take <= take;
      vif.room <= room;
    endtask

    // Allocator stand-in, once the other inputs have settled. A grant stays on grant_i, unchanged,
    // until the read engine takes it. The engine takes it when it is free or ends its packet in
    // this cycle, and no output of the grant is held past this cycle by another input's packet.
    // The buffer under test is input 0, and the other inputs hold random outputs and end at
    // random. As in the allocator, a new grant can follow in the cycle after a take.
    task automatic grant_phase();
      bit     free_now = !engine_busy || vif.done;
      pmask_t peer_serv[NUM_PORTS];
      logic   [NUM_PORTS-1:0] peer_done = '0;
      pmask_t held = '0;

      for (int k = 1; k < NUM_PORTS; k++) begin
        peer_serv[k] = ($urandom_range(99) < held_percent) ? pmask_t'($urandom()) : '0;
        peer_done[k] = $urandom_range(3) == 0;
        if (!peer_done[k]) begin
          held |= peer_serv[k];
        end
      end

      // grants; runs of one-cell packets from one bank steer the writes into the skid
      if (pending == null && granting && stored.size() != 0 && $urandom_range(99) < grant_percent)
      begin
        int unsigned pick = 0;
        bit found = !bank_zero_only;
        ibuf_packet p;
        if (bank_zero_only) begin
          run_count = (run_count + 1) % (run_length + gap_length);
          // one-cell packets first, then packets cut short to one cell
          foreach (stored[i]) begin
            if (!found && run_count < run_length && stored[i].flits == 1 &&
                (stored[i].hcell >> (CELL_W - 1)) == 0) begin
              pick  = i;
              found = 1;
            end
          end
          foreach (stored[i]) begin
            if (!found && run_count < run_length && stored[i].ended &&
                stored[i].data.size() == 1 && (stored[i].hcell >> (CELL_W - 1)) == 0) begin
              pick  = i;
              found = 1;
            end
          end
        end else if ($urandom_range(99) < newest_percent) begin
          pick = stored.size() - 1;
        end else begin
          pick = $urandom_range(stored.size() - 1);
        end
        if (found) begin
          p = stored[pick];
          stored.delete(pick);
          p.granted = 1;
          p.discard = $urandom_range(99) < discard_percent;
          p.bank = 1'($urandom_range(1));
          p.mask = '0;
          if ($urandom_range(3) == 0) begin
            p.mask = pmask_t'($urandom());
          end
          if (p.mask == '0) begin
            p.mask = pmask_t'(1) << $urandom_range(NUM_PORTS - 1);
          end
          if (p.discard) begin
            cov_discard++;
            if (!p.ended) begin
              cov_discard_open++;
            end
          end
          pending_grant = '0;
          pending_grant.valid = 1'b1;
          pending_grant.discard = p.discard;
          pending_grant.hcell = cell_t'(p.hcell);
          pending_grant.length = len_t'(p.length);
          pending_grant.vl = vl_t'(p.vl);
          pending_grant.bank = p.bank;
          pending_grant.mask = p.discard ? '0 : p.mask;
          pending = p;
        end
      end
      vif.grant <= (pending != null) ? pending_grant : grant_t'('0);
      for (int k = 1; k < NUM_PORTS; k++) begin
        vif.peer_serv[k] <= peer_serv[k];
      end
      vif.peer_done <= peer_done;

      // the take of this cycle
      take_now = pending != null && free_now && (pending_grant.mask & held) == '0;
      if (pending != null && !take_now) begin
        if (free_now) begin
          cov_out_held++;
        end else begin
          cov_grant_wait++;
        end
      end
      if (take_now) begin
        if (engine_busy && active != null && active.flits == 1) begin
          cov_one_cell_b2b++;
        end
        pending.grant_cycle = cycle;
        granted_now = pending;
        pending = null;
      end
    endtask

    // Outputs of one cycle, after the inputs have settled
    task automatic sample ();
      // The engine takes the grant in the same cycle as the stand-in, and shows the outputs of its
      // data packet in service up to the packet's done.
      check(vif.read_take == take_now, $sformatf("read engine take %0b, expected %0b",
                                                 vif.read_take, take_now));
      check(vif.serv == ((engine_busy && active != null && !active.discard) ?
                         active.mask : pmask_t'('0)), $sformatf(
            "serv_o %b while the packet in service holds %b", vif.serv,
            (active != null && !active.discard) ? active.mask : pmask_t'('0)));

      // returns reach the sender after the credit loop
      while (loop_cycle.size() != 0 && loop_cycle[0] <= cycle) begin
        int unsigned v = loop_vl.pop_front();
        void'(loop_cycle.pop_front());
        outstanding[v] -= int'(loop_amount.pop_front());
        check(outstanding[v] >= 0, "outstanding below zero");
      end

      // head cells, in write order
      if (vif.hcell.valid) begin
        ibuf_packet p;
        check(await_hcell.size() != 0, "head cell reported with no packet started");
        if (await_hcell.size() != 0) begin
          p = await_hcell.pop_front();
          check(p.sop_cycle < cycle, "head cell reported before its flit was written");
          foreach (stored[i]) begin
            check(stored[i].hcell != int'(vif.hcell.idx), $sformatf(
                  "head cell %0d reported for two stored packets", vif.hcell.idx));
          end
          p.hcell = int'(vif.hcell.idx);
          stored.push_back(p);
        end
      end

      // read issue
      if (vif.issue.valid) begin
        check(active != null && engine_busy && !active.discard, "issue without a read grant");
        if (active != null && !active.discard) begin
          rd_expect_t e;
          int unsigned k = active.issued;
          bit tail;
          e.cycle = cycle + 2;
          e.pkt   = active;
          e.index = k;
          check(vif.issue.mask == active.mask, $sformatf(
                "issue mask %b differs from the grant %b (packet %0d, flit %0d, grant %0d)",
                vif.issue.mask,
                active.mask,
                active.id,
                k,
                active.grant_cycle
                ));
          check(k < active.flits, "more flits issued than the length allows");
          check(
              32'(vif.issue.bytes) == active.flit_bytes(k), $sformatf(
              "issue bytes %0d, expected %0d at flit %0d", vif.issue.bytes, active.flit_bytes(k), k
              ));
          check((vif.room & active.mask) == active.mask, "flit issued without room");
          check(cycle > active.grant_cycle, "flit issued in its grant cycle");
          if (active.flits == 1 && cycle > active.grant_cycle + 1) begin
            cov_one_cell_slip++;
          end
          if (k < active.data.size()) begin
            check(active.flit_cycle[k] < cycle, "read overtook the write");
            if (!active.ended) begin
              cov_cut_through++;
            end
            if (active.close_end) begin
              e.eop = active.ended && (k == active.data.size() - 1) && (cycle > active.end_cycle);
              if (e.eop) begin
                cov_close_eop++;
              end
            end else begin
              e.eop = k == active.send_flits - 1;
            end
          end else begin
            e.term = 1;
            e.eop  = 1;
            cov_term_flit++;
            check(
                active.close_end && active.ended && (cycle > active.end_cycle) &&
                  (k == active.data.size()),
                "closing flit without a close after the read");
          end
          tail = e.eop;
          check(vif.done == tail, $sformatf("done %0d at flit %0d, tail %0d", vif.done, k, tail));
          rd_expect.push_back(e);
          active.issued++;
        end
      end

      // read data, two cycles after the issue
      if (rd_expect.size() != 0 && rd_expect[0].cycle == cycle) begin
        rd_expect_t e = rd_expect.pop_front();
        check(vif.rd.valid, "issued flit missing on rd_o");
        check(vif.rd.sop == (e.index == 0), "rd_o sop");
        check(
            vif.rd.eop == e.eop, $sformatf(
            "rd_o eop %0d, expected %0d (packet %0d flit %0d)", vif.rd.eop, e.eop, e.pkt.id, e.index
            ));
        check(vif.rd.bank == e.pkt.bank, "rd_o bank");
        check(vif.rd.mask == e.pkt.mask, "rd_o mask");
        if (e.term) begin
          check(vif.rd.data == '0, "closing flit carries data");
        end else begin
          check(vif.rd.data == e.pkt.data[e.index], $sformatf(
                "rd_o data differs (packet %0d flit %0d)", e.pkt.id, e.index));
        end
        last_progress = cycle;
      end else begin
        check(!vif.rd.valid, "rd_o valid without an issue two cycles before");
      end

      // departure
      if (vif.done) begin
        check(active != null && engine_busy, "done without a grant");
        if (active != null) begin
          if (active.discard) begin
            check(!vif.issue.valid, "discard issued a flit");
            check(active.ended && cycle > active.end_cycle, "discard done before the packet ended");
          end else begin
            check(vif.issue.valid, "read done without the tail issue");
          end
          check(
              vif.depart.valid && 32'(vif.depart.vl) == active.vl && vif.depart.bank == active.bank,
              "depart differs from the grant");
          if (active.session == session && link_up && got_pool) begin
            due[active.vl] += longint'(active.charge());
          end
          active.done = 1;
          active = null;
        end
        engine_busy   = 0;
        last_progress = cycle;
      end else begin
        check(!vif.depart.valid, "depart without done");
      end

      // credit messages
      if (vif.credit.valid) begin
        credit_t c = vif.credit;
        check(link_up, "credit message while the link is down");
        if (adv_next <= NUM_VLS) begin
          if (adv_next == 0) begin
            foreach (all_pkts[i]) begin
              check(all_pkts[i].session == session || all_pkts[i].done || all_pkts[i].dropped,
                    "advertisement before the packets of the last session left");
            end
          end
          if (adv_next < NUM_VLS) begin
            check(c.op == CR_RESERVE && 32'(c.vl) == adv_next, "reserve expected");
            check(32'(c.num_units) == ((adv_next < active_vls) ? reserve : 0), "reserve amount");
            res[adv_next] = int'(c.num_units);
          end else begin
            check(c.op == CR_POOL && 32'(c.num_units) == BUF_UNITS, "pool expected");
            pool = int'(c.num_units);
            got_pool = 1;
            session_up_cycle = cycle;
            cov_adv++;
          end
          adv_next++;
        end else begin
          int unsigned cv = int'(c.vl);
          check(c.op == CR_RETURN, "return expected after the pool");
          check(cv < NUM_VLS, "return for a VL the build does not have");
          if (cv < NUM_VLS) begin
            returned[cv] += longint'(c.num_units);
            loop_cycle.push_back(cycle + longint'(credit_delay));
            loop_vl.push_back(cv);
            loop_amount.push_back(int'(c.num_units));
            check(returned[cv] <= due[cv], $sformatf(
                  "vl %0d returned %0d of %0d due", cv, returned[cv], due[cv]));
            if (c.token) begin
              tok_returned[cv]++;
              check(tok_returned[cv] <= tok_due[cv], "token returned twice");
            end
          end
        end
      end

      // overrun only when the sender breaks the rule
      if (vif.cause[CAUSE_OVERRUN]) begin
        overruns++;
        check(overrun_phase, "overrun with the credit rule kept");
      end
      check((vif.cause & ~(cause_vec_t'(1) << CAUSE_OVERRUN)) == '0, "unexpected cause");

      // a grant of this cycle takes the engine from the next cycle on
      if (granted_now != null) begin
        active = granted_now;
        engine_busy = 1;
        granted_now = null;
      end

      // coverage from the design, never used for expected values
      if (vif.skid_busy) begin
        cov_skid++;
        if (vif.wr.close) begin
          cov_close_skid++;
        end
      end
      if (vif.read_blocked) begin
        cov_block++;
      end
      if (!overrun_phase && model_cells() > cov_max_cells) begin
        cov_max_cells = model_cells();
      end
      if (!overrun_phase) begin
        check(model_cells() <= CELLS, "model holds more cells than the buffer");
      end
    endtask

    task automatic step();
      @(negedge vif.clk);
      cycle++;
      drive();
      #1;
      grant_phase();
      #1;
      sample ();
      if (cycle - last_progress > 20000) begin
        $fatal(1, "ibuf tb: no progress for 20000 cycles at cycle %0d", cycle);
      end
    endtask

    task automatic run(int unsigned cycles);
      repeat (cycles) step();
    endtask

    task automatic bring_up();
      vif.link_up <= 1'b1;
      link_up  = 1;
      adv_next = 0;
      got_pool = 0;
      while (!got_pool) begin
        step();
      end
    endtask

    // Link down in mid-traffic: the open packet is closed, the sender forgets its credit
    task automatic link_down();
      @(negedge vif.clk);
      cycle++;
      vif.link_up <= 1'b0;
      link_up  = 0;
      got_pool = 0;
      sending  = 0;
      for (int v = 0; v < NUM_VLS; v++) begin
        tok_stale[v] = tok_owed[v];
        tok_owed[v]  = 0;
      end
      drive();
      #1;
      grant_phase();
      #1;
      sample ();
      session++;
      for (int v = 0; v < NUM_VLS; v++) begin
        outstanding[v] = 0;
        due[v] = 0;
        returned[v] = 0;
        tok_due[v] = 0;
        tok_returned[v] = 0;
        res[v] = 0;
      end
      pool = 0;
      loop_cycle.delete();
      loop_vl.delete();
      loop_amount.delete();
      sending = 1;
    endtask

    // Reset in mid-traffic: the buffer forgets every packet and the link goes down with it. The
    // link is up again in the first cycle after the reset.
    task automatic reset_in_traffic();
      @(negedge vif.clk);
      cycle++;
      vif.rst_n <= 1'b0;
      vif.link_up <= 1'b0;
      vif.wr <= '0;
      vif.grant <= '0;
      vif.peer_serv <= '0;
      vif.peer_done <= '0;
      vif.ret <= '0;
      vif.tok_ret <= '0;
      vif.tok_take <= '0;
      for (int v = 0; v < NUM_VLS; v++) begin
        tok_owed[v]  = 0;
        tok_stale[v] = 0;
      end
      foreach (all_pkts[i]) begin
        if (!all_pkts[i].done) begin
          all_pkts[i].dropped = 1;
        end
      end
      await_hcell.delete();
      stored.delete();
      rd_expect.delete();
      active = null;
      pending = null;
      granted_now = null;
      engine_busy = 0;
      take_now = 0;
      tx_pkt = null;
      close_pending = 0;
      link_up = 0;
      got_pool = 0;
      session++;
      for (int v = 0; v < NUM_VLS; v++) begin
        outstanding[v] = 0;
        due[v] = 0;
        returned[v] = 0;
        tok_due[v] = 0;
        tok_returned[v] = 0;
        res[v] = 0;
      end
      pool = 0;
      loop_cycle.delete();
      loop_vl.delete();
      loop_amount.delete();
      repeat (3) begin
        @(negedge vif.clk);
        cycle++;
        #1;
        check(
            !vif.rd.valid && !vif.issue.valid && !vif.done && !vif.credit.valid &&
              !vif.hcell.valid && !vif.init_done,
            "outputs active in reset");
      end
      vif.rst_n <= 1'b1;
      last_progress = cycle;
      bring_up();
    endtask

    // Every packet leaves and every credit comes back
    task automatic quiesce();
      side_returns = 0;
      sending = 0;
      granting = 1;
      grant_percent = 100;
      while (tx_pkt != null || close_pending) begin
        sending = 1;
        step();
        sending = 0;
      end
      while (stored.size() != 0 || await_hcell.size() != 0 || pending != null || engine_busy) begin
        step();
      end
      run(40 + credit_delay);
      for (int v = 0; v < NUM_VLS; v++) begin
        check(returned[v] == due[v], $sformatf(
              "vl %0d: %0d amount returned, %0d due", v, returned[v], due[v]));
        check(tok_returned[v] == tok_due[v], $sformatf(
              "vl %0d: %0d tokens returned, %0d due", v, tok_returned[v], tok_due[v]));
        if (link_up) begin
          check(outstanding[v] == 0, $sformatf(
                "vl %0d: %0d amount still outstanding", v, outstanding[v]));
        end
      end
      foreach (all_pkts[i]) begin
        check(all_pkts[i].done || all_pkts[i].dropped, $sformatf(
              "packet %0d never left", all_pkts[i].id));
      end
    endtask

    // The sender ignores the credit rule with the link down: exactly the flits past the last free
    // cell are lost
    task automatic overrun_test();
      int unsigned extra = 3;
      link_down();
      granting = 0;
      sending = 1;
      overrun_phase = 1;
      overrun_left = CELLS + extra;
      early_eop_percent = 0;
      close_percent = 0;
      send_percent = 100;
      while (overrun_left != 0 || tx_pkt != null) begin
        step();
      end
      run(10);
      check(overruns == extra, $sformatf("%0d overruns, expected %0d", overruns, extra));
      check(await_hcell.size() == extra, $sformatf(
            "%0d packets without a head cell, expected %0d", await_hcell.size(), extra));
      while (await_hcell.size() != 0) begin
        ibuf_packet p = await_hcell.pop_back();
        p.dropped = 1;
      end
      overrun_phase = 0;
      for (int v = 0; v < NUM_VLS; v++) begin
        outstanding[v] = 0;
      end
      granting = 1;
      grant_percent = 100;
      while (stored.size() != 0 || pending != null || engine_busy) begin
        step();
      end
      run(20);
      last_progress = cycle;
    endtask

    function void report();
      $display("ibuf coverage: cut-through %0d, one-cell back-to-back %0d, one-cell slips %0d,",
               cov_cut_through, cov_one_cell_b2b, cov_one_cell_slip);
      $display("  grants waiting for the engine %0d, for a held output %0d", cov_grant_wait,
               cov_out_held);
      $display("  closing flits %0d,", cov_term_flit);
      $display("  eop after close %0d, early eop %0d, discards %0d (open %0d), skid cycles %0d,",
               cov_close_eop, cov_early_eop, cov_discard, cov_discard_open, cov_skid);
      $display("  blocked reads %0d, most cells held %0d of %0d, advertisements %0d, overruns %0d",
               cov_block, cov_max_cells, CELLS, cov_adv, overruns);
      $display("  closes meeting the skid %0d", cov_close_skid);
      $display("  token returns at once %0d, later %0d, after a fall %0d, tokens in the drain %0d",
               cov_tok_now, cov_tok_late, cov_tok_stale, cov_tok_drain);
    endfunction
  endclass

endpackage
