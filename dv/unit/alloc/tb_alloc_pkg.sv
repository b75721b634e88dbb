// Reference models of the allocator's surroundings and the checks on every grant

package tb_alloc_pkg;

  import gd_pkg::*;

  localparam int unsigned MAX_MASK_PORTS = NUM_PORTS;

  // Knobs of one test phase
  class alloc_knobs;
    int unsigned arrival_pct   = 0;  // chance per input and cycle of a new packet
    int unsigned mc_pct        = 0;  // share of multicast among arrivals
    int unsigned disc_pct      = 0;  // share sent to the discard queue
    int unsigned new_pct       = 0;  // share routed with the new bank
    int unsigned short_pct     = 60;  // share of one-cell packets
    int unsigned jumbo_pct     = 5;  // share of MTU-sized packets
    int unsigned gate_rise_pct = 0;  // chance per closed gate and cycle to open
    int unsigned hold_pct      = 0;  // chance per output and cycle to start a token hold
    int unsigned room_low_pct  = 0;  // chance per output and cycle of no room
    int unsigned down_pct      = 0;  // chance per output and cycle of a link drop
    int unsigned hoq_pct       = 0;  // chance per input and cycle of flagging a head
    int unsigned return_pct    = 50;  // chance per output and cycle of a credit return
    int unsigned stall_pct     = 10;  // chance of a read engine stall per long packet
    int unsigned max_queue     = 8;  // arrivals stop past this many entries per queue
    int          perm_shift    = -1;  // when set, input i feeds output i + shift only
    int unsigned jumbo_stall   = 0;  // extra read cycles of every MTU-sized packet
  endclass

  // Downstream credit of one output, by the sender rule of the interface specification. tx shows
  // a debit in its credit figure in the cycle after alloc presents it.
  class credit_model;
    int unsigned outstanding[NUM_VLS];
    int unsigned hidden[NUM_VLS];
    int unsigned reserve[NUM_VLS];
    int unsigned pool;
    int unsigned cap;

    function new(int unsigned pool_units, int unsigned reserve_units, int unsigned cap_units);
      pool = pool_units;
      cap  = cap_units;
      foreach (outstanding[v]) begin
        outstanding[v] = 0;
        hidden[v] = 0;
        reserve[v] = reserve_units;
      end
    endfunction

    function int unsigned visible(int unsigned vl);
      return outstanding[vl] - hidden[vl];
    endfunction

    // Called once per cycle before the grants of the cycle just observed are debited
    function void reveal();
      foreach (hidden[v]) hidden[v] = 0;
    endfunction

    function automatic int unsigned max2(int unsigned a, int unsigned b);
      return (a > b) ? a : b;
    endfunction

    function int unsigned committed();
      int unsigned sum = 0;
      foreach (outstanding[v]) sum += max2(outstanding[v], reserve[v]);
      return sum;
    endfunction

    function int unsigned avail(int unsigned vl);
      int unsigned sum = 0;
      int signed   shared;
      int signed   capped;
      foreach (outstanding[v]) sum += max2(visible(v), reserve[v]);
      shared = int'(pool) - int'(sum) + int'(max2(visible(vl), reserve[vl])) - int'(visible(vl));
      capped = int'(cap) - int'(visible(vl));
      if (capped < shared) shared = capped;
      return (shared < 0) ? 0 : shared;
    endfunction

    // Figure tx sends for VL u while the output's claim is a credit hold on VL h: at most the
    // headroom under u's reserve plus the pool that h cannot use under the cap (allocator design,
    // Credit hold)
    function int unsigned held_figure(int unsigned u, int unsigned h);
      int signed sum = 0;
      int signed head_u;
      int signed head_h;
      int signed spare;
      int unsigned room;
      int unsigned plain;
      foreach (outstanding[v]) sum += int'(max2(visible(v), reserve[v]));
      head_u = int'(reserve[u]) - int'(visible(u));
      head_h = int'(reserve[h]) - int'(visible(h));
      if (head_u < 0) head_u = 0;
      if (head_h < 0) head_h = 0;
      spare = int'(pool) - sum + head_h - (int'(cap) - int'(visible(h)));
      if (spare < 0) spare = 0;
      room  = unsigned'(head_u + spare);
      plain = avail(u);
      return (room < plain) ? room : plain;
    endfunction

    // Reach of a VL in cells: the most a packet there can ever be charged, from the cap and the
    // pool left by the other VLs' reserves (interface specification, Drops), up to the largest
    // figure of its width
    function int unsigned reach_cells(int unsigned vl);
      int signed left = int'(pool);
      foreach (reserve[v]) if (v != vl) left -= int'(reserve[v]);
      if (int'(cap) < left) left = int'(cap);
      if (left < 0) left = 0;
      left = left / CELL_UNITS;
      return (left > (1 << FLITS_W) - 1) ? (1 << FLITS_W) - 1 : left;
    endfunction

    // Credit of a VL by the rule, from every unit sent so far
    function int unsigned true_avail(int unsigned vl);
      int signed shared;
      int signed capped;
      shared = int'(pool) - int'(committed()) + int'(max2(outstanding[vl], reserve[vl])) -
          int'(outstanding[vl]);
      capped = int'(cap) - int'(outstanding[vl]);
      if (capped < shared) shared = capped;
      return (shared < 0) ? 0 : shared;
    endfunction

    // True when a packet of this charge may start on the VL
    function bit fits(int unsigned vl, int unsigned charge);
      int unsigned sum = 0;
      if (outstanding[vl] + charge > cap) return 0;
      foreach (outstanding[v]) begin
        if (v == vl) sum += max2(outstanding[v] + charge, reserve[v]);
        else sum += max2(outstanding[v], reserve[v]);
      end
      return sum <= pool;
    endfunction

    function void debit(int unsigned vl, int unsigned charge);
      outstanding[vl] += charge;
      hidden[vl] += charge;
    endfunction

    // Only units that tx has already counted can come back
    function void give_back(int unsigned vl, int unsigned charge);
      outstanding[vl] -= (charge > visible(vl)) ? visible(vl) : charge;
    endfunction
  endclass

  // Two-round separable matching of the allocator design for unicast requests. Each output grants
  // round robin among the inputs that request it and may take part, and each input accepts round
  // robin among its grants. First-round commits move both pointers past the matched port.
  class match_model;
    int unsigned grant_ptr [NUM_PORTS];
    int unsigned accept_ptr[NUM_PORTS];

    function new();
      reset();
    endfunction

    function void reset();
      foreach (grant_ptr[o]) grant_ptr[o] = 0;
      foreach (accept_ptr[i]) accept_ptr[i] = 0;
    endfunction

    function void round(input bit req[NUM_PORTS][NUM_PORTS], input bit in_ok[NUM_PORTS],
                        input bit out_ok[NUM_PORTS], output int match[NUM_PORTS]);
      int granted[NUM_PORTS];
      foreach (granted[o]) begin
        granted[o] = -1;
        if (!out_ok[o]) continue;
        for (int unsigned k = 0; k < NUM_PORTS; k++) begin
          int unsigned i = (grant_ptr[o] + k) % NUM_PORTS;
          if (in_ok[i] && req[i][o]) begin
            granted[o] = int'(i);
            break;
          end
        end
      end
      foreach (match[i]) begin
        match[i] = -1;
        if (!in_ok[i]) continue;
        for (int unsigned k = 0; k < NUM_PORTS; k++) begin
          int unsigned o = (accept_ptr[i] + k) % NUM_PORTS;
          if (granted[o] == int'(i)) begin
            match[i] = int'(o);
            break;
          end
        end
      end
    endfunction

    function void move_pointers(int match[NUM_PORTS]);
      foreach (match[i]) begin
        if (match[i] < 0) continue;
        accept_ptr[i] = (match[i] + 1) % NUM_PORTS;
        grant_ptr[match[i]] = (i + 1) % NUM_PORTS;
      end
    endfunction

    // Commits of the first two cycles that commit anything, for one-cell packets, one queue per
    // requested pair, idle read engines and plenty of credit, all heads judged in the same cycle.
    // In the second cycle a queue committed in the first has no entry left, an output committed
    // in the first is open to every input, because its own input has no packet left for it, round
    // 2 of the first allocation runs over the ports that round 1 left unmatched, and its accepts
    // are dropped where they meet an accept of the first round beside it.
    function void first_two_cycles(input bit req[NUM_PORTS][NUM_PORTS],
                                   output int first[NUM_PORTS], output int second[NUM_PORTS]);
      bit all_ok[NUM_PORTS];
      bit next_req[NUM_PORTS][NUM_PORTS];
      bit in_free[NUM_PORTS];
      bit out_free[NUM_PORTS];
      int owner[NUM_PORTS];
      int beside[NUM_PORTS];
      int late[NUM_PORTS];
      bit out_taken[NUM_PORTS];

      foreach (all_ok[p]) all_ok[p] = 1'b1;
      round(req, all_ok, all_ok, first);
      move_pointers(first);

      foreach (owner[o]) owner[o] = -1;
      foreach (first[i]) if (first[i] >= 0) owner[first[i]] = int'(i);
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned o = 0; o < NUM_PORTS; o++) begin
          next_req[i][o] = req[i][o] && first[i] != int'(o);
        end
      end
      round(next_req, all_ok, all_ok, beside);

      foreach (in_free[i]) in_free[i] = first[i] < 0;
      foreach (out_free[o]) out_free[o] = owner[o] < 0;
      round(req, in_free, out_free, late);
      move_pointers(beside);

      foreach (out_taken[o]) out_taken[o] = 1'b0;
      foreach (beside[i]) if (beside[i] >= 0) out_taken[beside[i]] = 1'b1;
      foreach (second[i]) begin
        second[i] = beside[i];
        if (late[i] >= 0 && beside[i] < 0 && !out_taken[late[i]]) second[i] = late[i];
      end
    endfunction
  endclass

  // Weighted high and low VL arbitration of one output between VL 0 and VL 1, both always
  // waiting. High VLs are served while the high units sent since the last low packet are at most
  // the limit, and within a class a VL keeps its turn until it has sent its weight.
  class vl_rule_model;
    int unsigned weight[2];
    bit          high  [2];
    int unsigned limit;
    int unsigned high_units;
    int unsigned sent  [2];
    int unsigned turn;

    function new(int unsigned weight0, int unsigned weight1, bit high0, bit high1,
                 int unsigned high_limit);
      weight[0] = weight0;
      weight[1] = weight1;
      high[0] = high0;
      high[1] = high1;
      limit = high_limit;
      high_units = 0;
      sent = '{0, 0};
      turn = 0;
    endfunction

    // VL of the next packet of the given charge
    function int unsigned next(int unsigned units);
      int unsigned vl;
      if (high[0] != high[1]) begin
        bit serve_high = high_units <= limit;
        vl = (high[1] == serve_high) ? 1 : 0;
      end else begin
        if (sent[turn] >= weight[turn]) begin
          turn = 1 - turn;
          sent[turn] = 0;
        end
        vl = turn;
      end
      sent[vl] += units;
      high_units = high[vl] ? high_units + units : 0;
      return vl;
    endfunction

    // Shortest and longest run of each VL over many turns
    function void turn_lengths(int unsigned units, output int unsigned shortest[2],
                               output int unsigned longest[2]);
      int unsigned last = next(units);
      int unsigned run = 1;
      bit          first_run = 1'b1;
      shortest = '{'1, '1};
      longest  = '{0, 0};
      for (int unsigned n = 0; n < 400; n++) begin
        int unsigned vl = next(units);
        if (vl == last) begin
          run++;
          continue;
        end
        if (!first_run) begin
          if (run < shortest[last]) shortest[last] = run;
          if (run > longest[last]) longest[last] = run;
        end
        first_run = 1'b0;
        last = vl;
        run = 1;
      end
    endfunction
  endclass

  // Everything the testbench drives into the allocator for one cycle
  typedef struct packed {
    qhead_t [NUM_PORTS-1:0][NUM_Q-1:0]   head;
    qhead_t [NUM_PORTS-1:0][NUM_Q-1:0]   next;
    qhead_t [NUM_PORTS-1:0][NUM_Q-1:0]   third;
    logic [NUM_PORTS-1:0][NUM_UCQ-1:0]   fourth;
    logic [NUM_PORTS-1:0][NUM_Q-1:0]     hoq;
    logic [NUM_PORTS-1:0][NUM_Q-1:0]     starve;
    units_t [NUM_PORTS-1:0][NUM_VLS-1:0] avail;
    flits_t [NUM_PORTS-1:0][NUM_VLS-1:0] reach;
    pmask_t                              room;
    pmask_t                              up;
    chmask_t                             gate;
    pmask_t                              hold;
    logic [NUM_PORTS-1:0]                done;
    rc_state_t                           rc;
  } drive_t;

  // What the allocator answered in one cycle
  typedef struct packed {
    grant_t [NUM_PORTS-1:0]          grant;
    deq_t [NUM_PORTS-1:0]            deq;
    debit_t [NUM_PORTS-1:0]          debit;
    pmask_t                          busy;
    logic [NUM_PORTS-1:0][NUM_Q-1:0] hol_wait;
    pmask_t                          late_old;
    // The request stages' keep bits of the dequeues, the pending grant masks and the split heads
    pmask_t                          keep;
    pmask_t [NUM_PORTS-1:0]          commit_mask;
    vmask_t [NUM_PORTS-1:0]          split;
  } answer_t;

  class alloc_env;
    alloc_knobs  knobs;
    credit_model credit          [NUM_PORTS];
    // Credit hold per output as tx reads it from the claim broadcast
    bit          held            [NUM_PORTS];
    int unsigned held_vl         [NUM_PORTS];
    int unsigned held_age        [NUM_PORTS];
    sl2vl_t      sl2vl;
    cfg_t        cfg;

    // Queues and free cells per input
    desc_t       queue           [NUM_PORTS] [NUM_Q] [$];
    int unsigned free_cells      [NUM_PORTS] [    $];
    bit          flagged         [NUM_PORTS] [NUM_Q];

    // Starving flags as drop presents them: a head is flagged once it has been at the head for
    // starve_after cycles (never while that is negative), and the flag clears when the head
    // leaves. Every data commit of a flagged head is logged with its wait since the flag.
    bit          starving        [NUM_PORTS] [NUM_Q];
    int          starve_after    [NUM_PORTS] [NUM_Q];
    int unsigned head_age        [NUM_PORTS] [NUM_Q];
    longint      flag_cycle      [NUM_PORTS] [NUM_Q];
    int unsigned starve_input    [$];
    int unsigned starve_queue    [$];
    longint      starve_wait     [$];

    // Marks kept on the head of these queues, so that each of their entries is discarded
    bit          keep_marked     [NUM_PORTS] [NUM_Q];

    // Data commits per output, with their inputs, and the cycle of each data grant by input and
    // cell with the idle cycles on its output before it
    longint      commit_cycle    [NUM_PORTS] [$];
    int unsigned commit_input    [NUM_PORTS] [$];
    int unsigned commit_vl       [NUM_PORTS] [$];
    bit          commit_flagged  [NUM_PORTS] [$];
    longint      grant_gap       [int];
    longint      grant_at        [int];

    // Data grants per output as the read engines take them, with input, cell and flits
    longint      taken_cycle     [NUM_PORTS] [$];
    int unsigned taken_input     [NUM_PORTS] [$];
    int unsigned taken_cell      [NUM_PORTS] [$];
    int unsigned taken_flits     [NUM_PORTS] [$];

    // Old commits seen in the last two cycles and their output VLs, for the late-old flag
    pmask_t      old_seen        [2];
    int unsigned old_vl_seen     [2] [NUM_PORTS];

    // Inputs of the current cycle and of the three before
    drive_t      now;
    drive_t      prev;
    drive_t      prev2;
    drive_t      prev3;
    drive_t      prev4;

    // The grant each input showed in the cycle before, and whether its read engine took it
    grant_t      shown           [NUM_PORTS];
    bit          shown_taken     [NUM_PORTS];

    // Committed grants that the read engine has not taken yet, and the last dequeue
    desc_t       expect_grant    [NUM_PORTS] [    $];
    bit          expect_discard  [NUM_PORTS] [    $];
    bit          expect_keep     [NUM_PORTS] [    $];
    int          last_deq_q      [NUM_PORTS];
    int          prev_deq_q      [NUM_PORTS];

    // Read engine and connection state
    longint      cycle;
    longint      in_busy_until   [NUM_PORTS];
    longint      out_busy_until  [NUM_PORTS];
    longint      busy_from       [NUM_PORTS];
    longint      busy_until      [NUM_PORTS];
    longint      done_at         [NUM_PORTS] [    $];
    int unsigned hold_left       [NUM_PORTS];

    // Effects of the cycle just observed, applied at the clock edge
    int unsigned pop_q           [NUM_PORTS];
    bit          pop_valid       [NUM_PORTS];
    // A copy of a split multicast head that leaves the head in its queue
    bit          trim_valid      [NUM_PORTS];
    pmask_t      trim_mask       [NUM_PORTS];
    int unsigned debit_vl        [NUM_PORTS];
    int unsigned debit_units     [NUM_PORTS];
    bit          debit_valid     [NUM_PORTS];


    // Results
    int unsigned checks;
    int unsigned errors;
    int unsigned grants_per_input[NUM_PORTS];
    int unsigned queue_pops      [NUM_PORTS] [NUM_Q];
    int unsigned grants_total;
    int unsigned data_grants_to  [NUM_PORTS];
    int unsigned data_commits_to [NUM_PORTS];
    int unsigned mc_grants;
    int unsigned disc_grants;
    bit          stop_arrivals;
    bit          trace;
    pmask_t      forced_down;

    // Units given back on VL 0 of each output in every cycle, out of those tx counted a cycle
    // or more before
    int unsigned trickle         [NUM_PORTS];

    // Debits of one watched output, in order, with their cycles
    int          watch_out;
    int unsigned watch_vl        [$];
    longint      watch_cycle     [$];

    function new();
      knobs = new();
      cycle = 0;
      foreach (credit[o]) credit[o] = new(1024, 0, 1024);
      foreach (held[o]) begin
        held[o] = 1'b0;
        held_vl[o] = 0;
        held_age[o] = 0;
      end
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned c = 0; c < CELLS; c++) free_cells[i].push_back(c);
        in_busy_until[i] = -1;
        out_busy_until[i] = -1;
        busy_from[i] = 0;
        busy_until[i] = -1;
        hold_left[i] = 0;
        pop_valid[i] = 0;
        trim_valid[i] = 0;
        debit_valid[i] = 0;
        last_deq_q[i] = -1;
        prev_deq_q[i] = -1;
        grants_per_input[i] = 0;
        foreach (queue_pops[i][q]) queue_pops[i][q] = 0;
        data_grants_to[i] = 0;
        data_commits_to[i] = 0;
        trickle[i] = 0;
      end
      checks = 0;
      errors = 0;
      grants_total = 0;
      mc_grants = 0;
      disc_grants = 0;
      stop_arrivals = 0;
      forced_down = '0;
      watch_out = -1;
      sl2vl = '0;
      cfg = '0;
      cfg.vl_weight = '1;
      // Element by element, because the head arrays are too wide for one fill
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned q = 0; q < NUM_Q; q++) begin
          now.head[i][q] = '0;
          now.next[i][q] = '0;
          now.third[i][q] = '0;
          if (q < NUM_UCQ) now.fourth[i][q] = 1'b0;
          now.hoq[i][q]  = 1'b0;
          now.starve[i][q] = 1'b0;
          starving[i][q] = 1'b0;
          starve_after[i][q] = -1;
          head_age[i][q] = 0;
          flag_cycle[i][q] = 0;
          keep_marked[i][q] = 1'b0;
        end
      end
      now.avail = '0;
      now.reach = '0;
      now.done = '0;
      now.hold = '0;
      now.room = '1;
      now.up = '1;
      now.gate = '1;
      now.rc.active = 1'b0;
      now.rc.cur_bank = 1'b0;
      prev  = now;
      prev2 = now;
      prev3 = now;
      prev4 = now;
      foreach (old_seen[k]) old_seen[k] = '0;
      foreach (old_vl_seen[k, o]) old_vl_seen[k][o] = 0;
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        $error("cycle %0d: %s", cycle, what);
      end
    endfunction

    // Stimulus helpers
    function int unsigned queue_entries(int unsigned i);
      int unsigned n = 0;
      for (int unsigned q = 0; q < NUM_Q; q++) n += queue[i][q].size();
      return n;
    endfunction

    function bit all_empty();
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (queue_entries(i) != 0) return 0;
      end
      return 1;
    endfunction

    // Read engines and connections start empty after a reset
    function void reset_engines();
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        in_busy_until[i] = -1;
        out_busy_until[i] = -1;
        busy_from[i] = 0;
        busy_until[i] = -1;
        done_at[i].delete();
        pop_valid[i]   = 0;
        trim_valid[i]  = 0;
        debit_valid[i] = 0;
        last_deq_q[i]  = -1;
        prev_deq_q[i]  = -1;
        expect_grant[i].delete();
        expect_discard[i].delete();
        expect_keep[i].delete();
        shown[i] = '0;
        shown_taken[i] = 1'b0;
        for (int unsigned q = 0; q < NUM_Q; q++) begin
          starving[i][q] = 1'b0;
          head_age[i][q] = 0;
        end
      end
      foreach (old_seen[k]) old_seen[k] = '0;
      now.done = '0;
    endfunction

    function bit idle();
      if (!all_empty()) return 0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (in_busy_until[i] >= cycle || done_at[i].size() != 0) return 0;
        if (expect_grant[i].size() != 0) return 0;
      end
      return 1;
    endfunction

    function len_t random_length();
      int unsigned pick = $urandom_range(99);
      if (pick < knobs.short_pct) return len_t'($urandom_range(MIN_PKT_BYTES, FLIT_BYTES));
      if (pick < knobs.short_pct + knobs.jumbo_pct) begin
        return len_t'($urandom_range(MAX_PKT_BYTES - FLIT_BYTES, MAX_PKT_BYTES));
      end
      return len_t'($urandom_range(FLIT_BYTES + 1, 4 * FLIT_BYTES));
    endfunction

    // Enqueue one descriptor; returns 0 when the input has no free cell
    function bit enqueue(int unsigned i, int unsigned q, desc_t desc);
      if (free_cells[i].size() == 0) return 0;
      desc.hcell = cell_t'(free_cells[i].pop_front());
      queue[i][q].push_back(desc);
      return 1;
    endfunction

    function bit add_unicast(int unsigned i, int unsigned o, int unsigned in_vl, sl_t sl,
                             len_t length, logic bank);
      desc_t desc = '0;
      desc.length = length;
      desc.vl = vl_t'(in_vl);
      desc.sl = sl;
      desc.bank = bank;
      desc.mask = pmask_t'(1) << o;
      return enqueue(i, o * NUM_VLS + in_vl, desc);
    endfunction

    function bit add_multicast(int unsigned i, pmask_t mask, int unsigned in_vl, sl_t sl,
                               len_t length, logic bank);
      desc_t desc = '0;
      desc.length = length;
      desc.vl = vl_t'(in_vl);
      desc.sl = sl;
      desc.bank = bank;
      desc.mc = 1'b1;
      desc.mask = mask;
      return enqueue(i, MCQ_BASE + in_vl, desc);
    endfunction

    function bit add_discard(int unsigned i, int unsigned in_vl, len_t length);
      desc_t desc = '0;
      desc.length = length;
      desc.vl = vl_t'(in_vl);
      desc.bank = now.rc.cur_bank;
      desc.discard = 1'b1;
      return enqueue(i, DISCQ, desc);
    endfunction

    function void permutation_arrivals();
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        int unsigned o = (i + knobs.perm_shift) % NUM_PORTS;
        if (queue[i][o*NUM_VLS].size() < knobs.max_queue) begin
          void'(add_unicast(i, o, 0, '0, len_t'(58), now.rc.cur_bank));
        end
      end
    endfunction

    function void random_arrivals();
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        int unsigned kind;
        int unsigned in_vl;
        logic        bank;
        sl_t         sl;
        if ($urandom_range(99) >= knobs.arrival_pct) continue;
        kind = $urandom_range(99);
        in_vl = $urandom_range(NUM_VLS - 1);
        sl = sl_t'($urandom_range(NUM_SLS - 1));
        bank = ($urandom_range(99) < knobs.new_pct) ? !now.rc.cur_bank : now.rc.cur_bank;
        if (kind < knobs.disc_pct) begin
          if (queue[i][DISCQ].size() < knobs.max_queue)
            void'(add_discard(i, in_vl, random_length()));
        end else if (kind < knobs.disc_pct + knobs.mc_pct) begin
          pmask_t mask;
          mask = pmask_t'($urandom()) & ~(pmask_t'(1) << i);
          if ($countones(mask) < 2) mask = ~(pmask_t'(1) << i);
          if (queue[i][MCQ_BASE+in_vl].size() < knobs.max_queue) begin
            void'(add_multicast(i, mask, in_vl, sl, random_length(), bank));
          end
        end else begin
          int unsigned o = $urandom_range(NUM_PORTS - 1);
          if (queue[i][o*NUM_VLS+in_vl].size() < knobs.max_queue) begin
            void'(add_unicast(i, o, in_vl, sl, random_length(), bank));
          end
        end
      end
    endfunction

    function void random_conditions();
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        // Token holds last a few cycles
        if (hold_left[o] != 0) hold_left[o]--;
        else if ($urandom_range(999) < knobs.hold_pct * 10) hold_left[o] = $urandom_range(1, 6);
        now.hold[o] = hold_left[o] != 0;
        now.room[o] = $urandom_range(99) >= knobs.room_low_pct;
        if (now.up[o] && $urandom_range(999) < knobs.down_pct) now.up[o] = 1'b0;
        else if (!now.up[o] && $urandom_range(99) < 20) now.up[o] = 1'b1;
        if (forced_down[o]) now.up[o] = 1'b0;
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          if (!now.gate[o*NUM_VLS+v] && $urandom_range(99) < knobs.gate_rise_pct) begin
            now.gate[o*NUM_VLS+v] = 1'b1;
          end
        end
        // Downstream returns
        if ($urandom_range(99) < knobs.return_pct) begin
          int unsigned v = $urandom_range(NUM_VLS - 1);
          credit[o].give_back(v, $urandom_range(1, 4 * CELL_UNITS));
        end
      end
      // Head-of-queue flags from drop, held until the head leaves
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if ($urandom_range(999) < knobs.hoq_pct) begin
          int unsigned q = $urandom_range(NUM_Q - 2);
          if (queue[i][q].size() != 0) flagged[i][q] = 1'b1;
        end
      end
    endfunction

    // Apply the effects of the observed cycle and form the next cycle's inputs
    function void advance();
      prev4 = prev3;
      prev3 = prev2;
      prev2 = prev;
      prev  = now;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (pop_valid[i]) begin
          desc_t gone = queue[i][pop_q[i]].pop_front();
          free_cells[i].push_back(int'(gone.hcell));
          flagged[i][pop_q[i]] = 1'b0;
          starving[i][pop_q[i]] = 1'b0;
          head_age[i][pop_q[i]] = 0;
        end
        pop_valid[i] = 0;
        if (trim_valid[i]) queue[i][pop_q[i]][0].mask &= ~trim_mask[i];
        trim_valid[i] = 0;
        if (trickle[i] != 0) credit[i].give_back(0, trickle[i]);
        // Once a credit hold has stood for the four cycles from judgement to debit, no debit on
        // another VL of its output may lower the held VL's credit
        if (debit_valid[i] && held[i] && held_age[i] >= 4 && debit_vl[i] != held_vl[i]) begin
          int unsigned held_before = credit[i].true_avail(held_vl[i]);
          credit[i].debit(debit_vl[i], debit_units[i]);
          check(credit[i].true_avail(held_vl[i]) >= held_before, $sformatf(
                "output %0d: a debit of %0d units on VL %0d took credit from VL %0d under its credit hold",
                i, debit_units[i], debit_vl[i], held_vl[i]));
        end else if (debit_valid[i]) begin
          credit[i].debit(debit_vl[i], debit_units[i]);
        end
        credit[i].reveal();
        debit_valid[i] = 0;
      end
      cycle++;
      age_heads();

      if (!stop_arrivals) begin
        if (knobs.perm_shift >= 0) permutation_arrivals();
        else random_arrivals();
      end
      random_conditions();
      drive_heads();
    endfunction

    // Counts the cycles each unicast head has waited and raises its flag as drop would
    function void age_heads();
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned q = 0; q < DISCQ; q++) begin
          if (queue[i][q].size() == 0) continue;
          head_age[i][q]++;
          if (!starving[i][q] && starve_after[i][q] >= 0 && head_age[i][q] > starve_after[i][q])
          begin
            starving[i][q] = 1'b1;
            flag_cycle[i][q] = cycle;
          end
        end
        for (int unsigned q = 0; q < NUM_Q; q++) begin
          if (keep_marked[i][q] && queue[i][q].size() != 0) flagged[i][q] = 1'b1;
        end
      end
    endfunction

    function void clear_starve_log();
      starve_input.delete();
      starve_queue.delete();
      starve_wait.delete();
      grant_gap.delete();
      grant_at.delete();
      foreach (commit_cycle[o]) begin
        commit_cycle[o].delete();
        commit_input[o].delete();
        commit_vl[o].delete();
        commit_flagged[o].delete();
        taken_cycle[o].delete();
        taken_input[o].delete();
        taken_cell[o].delete();
        taken_flits[o].delete();
      end
    endfunction

    function void drive_heads();
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned q = 0; q < NUM_Q; q++) begin
          now.head[i][q] = '0;
          now.next[i][q] = '0;
          if (queue[i][q].size() > 0) begin
            now.head[i][q].valid = 1'b1;
            now.head[i][q].desc  = queue[i][q][0];
          end
          if (queue[i][q].size() > 1) begin
            now.next[i][q].valid = 1'b1;
            now.next[i][q].desc  = queue[i][q][1];
          end
          now.third[i][q] = '0;
          if (queue[i][q].size() > 2) begin
            now.third[i][q].valid = 1'b1;
            now.third[i][q].desc  = queue[i][q][2];
          end
          if (q < NUM_UCQ) now.fourth[i][q] = queue[i][q].size() > 3;
          now.hoq[i][q] = flagged[i][q];
          now.starve[i][q] = (q < DISCQ) && starving[i][q];
        end
        now.done[i] = 0;
        while (done_at[i].size() != 0 && done_at[i][0] == cycle) begin
          void'(done_at[i].pop_front());
          now.done[i] = 1'b1;
        end
      end
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          now.avail[o][v] = units_t'((held[o] && held_vl[o] != v) ?
                                     credit[o].held_figure(v, held_vl[o]) : credit[o].avail(v));
          now.reach[o][v] = now.up[o] ? flits_t'(credit[o].reach_cells(v)) : '0;
        end
      end
    endfunction

    // Checks on the answer of the current cycle. A dequeue and its debit leave in the cycle after
    // the commit, and the grant follows once the read engine is free. The commit ran on room and
    // token hold registered a cycle earlier and on the live link state, and its request on the
    // link state of the cycle before that.
    function void observe(answer_t ans);
      pmask_t used = '0;
      pmask_t late_now = '0;
      pmask_t old_now = '0;
      int unsigned old_vl_now[NUM_PORTS];
      pmask_t uc_outputs;
      debit_t due[NUM_PORTS];

      foreach (due[o]) due[o] = '0;
      foreach (old_vl_now[o]) old_vl_now[o] = 0;

      // An old commit is late when its channel's gate is open two cycles on, with its link up
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        late_now[o] = old_seen[1][o] && prev.up[o] && prev.gate[o*NUM_VLS+old_vl_seen[1][o]];
      end

      // Outputs of this cycle's unicast commits, which a multicast beside them cannot have
      uc_outputs = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (ans.deq[i].valid && !ans.deq[i].discard && int'(ans.deq[i].q) < NUM_UCQ) begin
          uc_outputs[int'(ans.deq[i].q)/NUM_VLS] = 1'b1;
        end else if (ans.deq[i].valid && !ans.deq[i].discard && int'(ans.deq[i].q) >= MCQ_BASE &&
                     int'(ans.deq[i].q) < DISCQ && ans.split[i][int'(ans.deq[i].q)-MCQ_BASE]) begin
          uc_outputs |= ans.commit_mask[i];
        end
      end

      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        desc_t d;
        int unsigned q;
        pmask_t targets;
        last_deq_q[i] = -1;
        if (!ans.deq[i].valid) continue;
        q = int'(ans.deq[i].q);
        check(q < NUM_Q && queue[i][q].size() != 0, $sformatf(
              "input %0d dequeued empty queue %0d", i, q));
        if (!(q < NUM_Q && queue[i][q].size() != 0)) continue;
        d = queue[i][q][0];
        last_deq_q[i] = int'(q);
        pop_q[i] = q;
        // A data dequeue of a split multicast head keeps the head while a copy is left that is
        // live once the committed copies are taken off, with the links the request stage reads
        // (one cycle old) and FAULTY for an old packet
        begin
          bit keep_expected = 1'b0;
          if (q >= MCQ_BASE && q < DISCQ && !ans.deq[i].discard && ans.split[i][q-MCQ_BASE]) begin
            pmask_t faulty_old;
            faulty_old = (d.bank == now.rc.cur_bank) ? cfg.faulty : '0;
            keep_expected = (d.mask & prev.up & ~faulty_old & ~ans.commit_mask[i]) != '0;
          end
          check(ans.keep[i] == keep_expected, $sformatf(
                "input %0d dequeue of queue %0d keep %0b, expected %0b", i, q, ans.keep[i],
                keep_expected));
          pop_valid[i] = !ans.keep[i];
          trim_valid[i] = ans.keep[i];
          trim_mask[i] = ans.commit_mask[i];
          expect_keep[i].push_back(ans.keep[i]);
        end
        if (pop_valid[i]) queue_pops[i][q]++;
        expect_grant[i].push_back(d);
        expect_discard[i].push_back(ans.deq[i].discard);
        if (trace) begin
          $display("cycle %0d: input %0d dequeues queue %0d cell %0d length %0d%s", cycle, i, q,
                   d.hcell, d.length, ans.deq[i].discard ? " discard" : "");
        end

        if (ans.deq[i].discard) begin
          check(q == DISCQ || (flagged[i][q] && prev.hoq[i][q]), $sformatf(
                "input %0d discard of queue %0d that is not marked", i, q));
          continue;
        end

        check(q != DISCQ, $sformatf("input %0d discard queue granted as data", i));
        if (q < NUM_UCQ && starving[i][q]) begin
          starve_input.push_back(i);
          starve_queue.push_back(q);
          starve_wait.push_back(cycle - 1 - flag_cycle[i][q]);
        end
        check(!prev.hoq[i][q], $sformatf(
              "input %0d queue %0d committed as data while drop marked it", i, q));
        // A multicast copies to the outputs that were up when its request was formed, less the
        // faulty ones for an old packet. The first round runs on requests formed a cycle before
        // the commit and the second on requests formed a cycle earlier, which the debits tell.
        targets = d.mask;
        if (q >= MCQ_BASE && ans.split[i][q-MCQ_BASE]) begin
          // A split head's copy commits alone, and the pending grant names it
          pmask_t debited;
          targets = ans.commit_mask[i];
          for (int unsigned o = 0; o < NUM_PORTS; o++) debited[o] = ans.debit[o].valid;
          check(targets != '0 && (targets & ~d.mask) == '0 && (targets & ~debited) == '0,
                $sformatf("input %0d split multicast committed to %b, remaining set %b", i,
                          targets, d.mask));
        end else if (q >= MCQ_BASE) begin
          pmask_t first;
          pmask_t second;
          pmask_t debited;
          first = d.mask & prev3.up & ((d.bank == prev2.rc.cur_bank) ? ~cfg.faulty : '1);
          second = d.mask & prev4.up & ((d.bank == prev3.rc.cur_bank) ? ~cfg.faulty : '1);
          for (int unsigned o = 0; o < NUM_PORTS; o++) debited[o] = ans.debit[o].valid;
          debited &= ~uc_outputs & (first | second);
          targets = (debited == second) ? second : first;
          check(targets != '0 && debited == targets, $sformatf(
                "input %0d multicast debited on %b, copy sets %b and %b", i, debited, first,
                second));
        end

        for (int unsigned o = 0; o < NUM_PORTS; o++) begin
          int unsigned outvl;
          int unsigned charge;
          bit target;
          target = (q >= MCQ_BASE) ? targets[o] : (o == q / NUM_VLS);
          if (!target) continue;
          data_commits_to[o]++;
          commit_cycle[o].push_back(cycle - 1);
          commit_input[o].push_back(i);
          commit_flagged[o].push_back(q < NUM_UCQ && starving[i][q]);
          outvl  = int'(sl2vl[d.bank][o][d.sl]);
          charge = int'(pkt_units(d.length));
          commit_vl[o].push_back(outvl);
          check(!used[o], $sformatf("output %0d committed to two inputs", o));
          used[o] = 1'b1;
          check(prev2.room[o] && prev2.up[o] && prev.up[o], $sformatf(
                "output %0d committed without room or link", o));
          check(!prev2.hold[o], $sformatf("output %0d committed during a token hold", o));
          if (d.bank != prev2.rc.cur_bank) begin
            check(prev2.gate[o*NUM_VLS+outvl] || prev3.gate[o*NUM_VLS+outvl], $sformatf(
                  "new packet committed on closed channel %0d.%0d", o, outvl));
          end
          due[o] = '{valid: 1'b1, vl: vl_t'(outvl), num_units: units_t'(charge)};
          check(credit[o].fits(outvl, charge), $sformatf(
                "output %0d VL %0d overdrawn by %0d units (outstanding %0d)",
                o,
                outvl,
                charge,
                credit[o].outstanding[outvl]
                ));
          debit_vl[o] = outvl;
          debit_units[o] = charge;
          debit_valid[o] = 1;
          if (prev.rc.active && d.bank == prev.rc.cur_bank) begin
            old_now[o] = 1'b1;
            old_vl_now[o] = outvl;
          end
        end
      end

      // Debits of the commits just dequeued
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        check(ans.debit[o].valid == due[o].valid && (!due[o].valid ||
              (ans.debit[o].vl == due[o].vl && ans.debit[o].num_units == due[o].num_units)),
              $sformatf(
              "output %0d debit %0b %0d units on VL %0d, expected %0b %0d on VL %0d",
              o,
              ans.debit[o].valid,
              ans.debit[o].num_units,
              ans.debit[o].vl,
              due[o].valid,
              due[o].num_units,
              due[o].vl
              ));
        check(ans.late_old[o] == late_now[o], $sformatf(
              "output %0d late-old flag %0b", o, ans.late_old[o]));
        // tx takes a debit only within the figure it sends in the same cycle, which under a
        // credit hold is the room of the other VLs
        if (due[o].valid && now.up[o]) begin
          check(int'(due[o].num_units) <= int'(now.avail[o][due[o].vl]), $sformatf(
                "output %0d debit of %0d units on VL %0d above tx's figure of %0d", o,
                due[o].num_units, due[o].vl, now.avail[o][due[o].vl]));
        end
      end

      if (watch_out >= 0 && ans.debit[watch_out].valid) begin
        watch_vl.push_back(int'(ans.debit[watch_out].vl));
        watch_cycle.push_back(cycle);
      end

      // Grants taken by the read engines. grant_o shows the pending grant until its read engine
      // takes it, which it does in the first cycle in which its own packet ends or it has none,
      // and no other input's packet holds an output of the grant past that cycle. The allocator
      // takes the grant by the same rule, so a grant not taken must be shown again unchanged, and
      // a grant taken must be gone in the next cycle.
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        grant_t g = ans.grant[i];
        desc_t d;
        bit discard;
        bit take;
        if (shown[i].valid && !shown_taken[i]) begin
          check(g == shown[i], $sformatf(
                "input %0d pending grant (cell %0d) changed or withdrawn before its take", i,
                shown[i].hcell));
        end
        if (shown[i].valid && shown_taken[i]) begin
          check(!(g.valid && g == shown[i]), $sformatf(
                "input %0d grant (cell %0d) shown again after its take", i, shown[i].hcell));
        end
        shown[i] = g;
        shown_taken[i] = 1'b0;
        if (!g.valid) continue;
        take = in_busy_until[i] <= cycle;
        for (int unsigned o = 0; o < NUM_PORTS; o++) begin
          if (g.mask[o] && out_busy_until[o] > cycle) take = 1'b0;
        end
        if (!take) continue;
        shown_taken[i] = 1'b1;
        check(expect_grant[i].size() != 0, $sformatf("input %0d grant without a commit", i));
        if (expect_grant[i].size() == 0) continue;
        d = expect_grant[i].pop_front();
        discard = expect_discard[i].pop_front();
        check(g.keep == expect_keep[i].pop_front(), $sformatf(
              "input %0d grant keep bit %0b against its dequeue", i, g.keep));
        grants_per_input[i]++;
        grants_total++;
        check(g.hcell == d.hcell && g.length == d.length && g.vl == d.vl && g.bank == d.bank &&
              g.discard == discard, $sformatf(
              "input %0d grant is not the committed entry (cell %0d, committed cell %0d)",
              i,
              g.hcell,
              d.hcell
              ));
        if (trace) begin
          $display("cycle %0d: input %0d grant cell %0d length %0d mask %b%s", cycle, i, g.hcell,
                   g.length, g.mask, g.discard ? " discard" : "");
        end

        if (g.discard) begin
          disc_grants++;
          check(g.mask == '0, "discard grant with outputs");
          in_busy_until[i] = cycle + 1 + longint'($urandom_range(3));
          done_at[i].push_back(in_busy_until[i]);
          continue;
        end

        if (d.mc) begin
          mc_grants++;
          check(g.mask != '0 && (g.mask & ~d.mask) == '0, $sformatf(
                "input %0d multicast granted to %b, mask %b", i, g.mask, d.mask));
        end else begin
          check(g.mask == d.mask, $sformatf("input %0d unicast granted to mask %b", i, g.mask));
        end

        for (int unsigned o = 0; o < NUM_PORTS; o++) begin
          if (!g.mask[o]) continue;
          data_grants_to[o]++;
          grant_gap[int'(i*CELLS+g.hcell)] = cycle - out_busy_until[o];
          grant_at[int'(i*CELLS+g.hcell)] = cycle;
          taken_cycle[o].push_back(cycle);
          taken_input[o].push_back(i);
          taken_cell[o].push_back(int'(g.hcell));
          taken_flits[o].push_back(int'(pkt_flits(g.length)));
        end

        begin
          // The read of any packet may slip behind a buffer write
          longint done_cycle = cycle + longint'(pkt_flits(d.length));
          if ($urandom_range(99) < knobs.stall_pct) done_cycle += longint'($urandom_range(1, 3));
          if (int'(d.length) > MAX_PKT_BYTES - FLIT_BYTES)
            done_cycle += longint'(knobs.jumbo_stall);
          done_at[i].push_back(done_cycle);
          in_busy_until[i] = done_cycle;
          for (int unsigned o = 0; o < NUM_PORTS; o++) begin
            if (g.mask[o]) begin
              out_busy_until[o] = done_cycle;
              busy_from[o] = cycle + 1;
              busy_until[o] = done_cycle;
            end
          end
        end
      end

      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (busy_until[o] >= cycle && busy_from[o] <= cycle) begin
          check(ans.busy[o], $sformatf("output %0d not busy while its packet runs", o));
        end
      end

      // Head-of-line wait never counts an empty queue or a head stopped by its gate. The request
      // stage judged the entry behind the head of a queue dequeued in the cycle before.
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned q = 0; q < NUM_UCQ; q++) begin
          if (ans.hol_wait[i][q]) begin
            qhead_t h = (prev_deq_q[i] == int'(q)) ? prev.next[i][q] : prev.head[i][q];
            int unsigned o = q / NUM_VLS;
            check(h.valid && (h.desc.bank == prev.rc.cur_bank ||
                  prev.gate[o*NUM_VLS+int'(sl2vl[h.desc.bank][o][h.desc.sl])]), $sformatf(
                  "input %0d queue %0d counted as waiting", i, q));
          end
        end
      end
      prev_deq_q = last_deq_q;
      old_seen[1] = old_seen[0];
      old_vl_seen[1] = old_vl_seen[0];
      old_seen[0] = old_now;
      old_vl_seen[0] = old_vl_now;
    endfunction
  endclass

endpackage
