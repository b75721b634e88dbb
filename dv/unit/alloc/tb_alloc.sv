// Unit testbench of the allocator: directed cases, a permutation rate measurement and random
// traffic, all checked against the models in tb_alloc_pkg

module tb_alloc;

  import gd_pkg::*;
  import tb_alloc_pkg::*;
  import gd_alloc_pkg::uc_hold_t;

  localparam int unsigned MAX_CYCLES = 60000;
  localparam int unsigned RATE_WARMUP = 20;
  localparam int unsigned RATE_WINDOW = 1000;
  localparam int unsigned WAITER_BOUND = 4;
  localparam int unsigned LONG_HEAD_BOUND = 8;
  // The handover from a stream costs the waiter one idle cycle and its grant leaves a cycle after
  // the commit, so it is presented four cycles after its first judgement and leaves voq in the fifth
  localparam int unsigned STREAM_WAITER_BOUND = 5;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  cfg_t                                   cfg;
  rc_state_t                              rc;
  sl2vl_t                                 sl2vl;
  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] head;
  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] next;
  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] third;
  logic      [NUM_PORTS-1:0][NUM_UCQ-1:0] fourth;
  logic      [NUM_PORTS-1:0][  NUM_Q-1:0] hoq;
  logic      [NUM_PORTS-1:0][  NUM_Q-1:0] starve;
  units_t    [NUM_PORTS-1:0][NUM_VLS-1:0] avail;
  flits_t    [NUM_PORTS-1:0][NUM_VLS-1:0] reach;
  pmask_t                                 room;
  pmask_t                                 up;
  chmask_t                                gate;
  pmask_t                                 hold;
  logic      [NUM_PORTS-1:0]              done;
  grant_t    [NUM_PORTS-1:0]              grant;
  deq_t      [NUM_PORTS-1:0]              deq;
  debit_t    [NUM_PORTS-1:0]              debit;
  pmask_t                                 busy;
  logic      [NUM_PORTS-1:0][  NUM_Q-1:0] hol_wait;
  logic      [NUM_PORTS-1:0][        1:0] occupancy;
  pmask_t                                 late_old;
  uc_hold_t  [NUM_PORTS-1:0]              claim;
  pmask_t                                 keep;
  pmask_t    [NUM_PORTS-1:0]              commit_mask;
  vmask_t    [NUM_PORTS-1:0]              split;
  uc_hold_t  [ HELD_LAG-1:0][NUM_PORTS-1:0] claim_late = '0;

  alloc_env                               env;
  answer_t                                answer;

  gd_alloc_harness u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .rc_i         (rc),
      .sl2vl_i      (sl2vl),
      .head_i       (head),
      .next_i       (next),
      .third_i      (third),
      .fourth_i     (fourth),
      .hoq_discard_i(hoq),
      .starve_i     (starve),
      .avail_i      (avail),
      .reach_i      (reach),
      .room_i       (room),
      .out_up_i     (up),
      .tok_gate_i   (gate),
      .tok_hold_i   (hold),
      .done_i       (done),
      .grant_o      (grant),
      .deq_o        (deq),
      .debit_o      (debit),
      .busy_o       (busy),
      .hol_wait_o   (hol_wait),
      .occupancy_o  (occupancy),
      .late_old_o   (late_old),
      .hold_o       (claim),
      .keep_o       (keep),
      .commit_mask_o(commit_mask),
      .split_o      (split)
  );

  always #5 clk = ~clk;

  // Models step at the clock edge and drive the next cycle's inputs
  always @(posedge clk) begin
    if (rst_n) begin
      env.advance();
    end
    cfg <= env.cfg;
    rc <= env.now.rc;
    sl2vl <= env.sl2vl;
    head <= env.now.head;
    next <= env.now.next;
    third <= env.now.third;
    fourth <= env.now.fourth;
    hoq <= env.now.hoq;
    starve <= env.now.starve;
    avail <= env.now.avail;
    reach <= env.now.reach;
    room <= env.now.room;
    up <= env.now.up;
    gate <= env.now.gate;
    hold <= env.now.hold;
    done <= env.now.done;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      answer.grant = grant;
      answer.deq = deq;
      answer.debit = debit;
      answer.busy = busy;
      answer.hol_wait = hol_wait;
      answer.late_old = late_old;
      answer.keep = keep;
      answer.commit_mask = commit_mask;
      answer.split = split;
      // tx forms its figures under the claim of HELD_LAG cycles before
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        uc_hold_t late;
        bit same;
        late = claim_late[HELD_LAG-1][o];
        same = env.held[o] && env.held_vl[o] == int'(late.vl);
        env.held[o] = late.valid && late.credit && late.room;
        env.held_vl[o] = int'(late.vl);
        env.held_age[o] = !env.held[o] ? 0 : same ? env.held_age[o] + 1 : 1;
      end
      for (int k = HELD_LAG - 1; k > 0; k--) begin
        claim_late[k] = claim_late[k-1];
      end
      claim_late[0] = claim;
      env.observe(answer);
    end else if (env != null) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        env.check(!grant[i].valid && !deq[i].valid && !debit[i].valid && !busy[i], $sformatf(
                  "port %0d active in reset", i));
      end
    end
  end

  always @(posedge clk) begin
    if (env != null && env.cycle > longint'(MAX_CYCLES)) begin
      $error("cycle watchdog: no end after %0d cycles", MAX_CYCLES);
      $finish;
    end
  end

  task automatic step(int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Waits until every queue is empty and every packet has ended
  task automatic drain(string name, int unsigned limit);
    int unsigned waited = 0;
    env.stop_arrivals = 1;
    while (!env.idle() && waited < limit) begin
      step(1);
      waited++;
    end
    env.check(env.idle(), $sformatf("%s: queues not drained after %0d cycles", name, limit));
    step(4);
  endtask

  function automatic void quiet_knobs();
    env.knobs = new();
    env.knobs.return_pct = 0;
    env.knobs.stall_pct = 0;
  endfunction

  function automatic void fresh_credit(int unsigned pool, int unsigned reserve, int unsigned cap);
    foreach (env.credit[o]) env.credit[o] = new(pool, reserve, cap);
  endfunction

  // Reset in mid-traffic; the read engines are reset with the allocator
  task automatic reset_in_traffic();
    int unsigned start_count;
    int unsigned waited = 0;
    rst_n = 1'b0;
    step(3);
    env.reset_engines();
    done = '0;
    rst_n = 1'b1;
    start_count = env.grants_total;
    while (env.grants_total == start_count && waited < 20) begin
      step(1);
      waited++;
    end
    $display("alloc: first grant %0d cycles after reset", waited);
    env.check(env.grants_total > start_count, "reset: no grant in 20 cycles after reset");
  endtask

  // A packet waiting when reset ends is granted within the allocator's latency budget
  task automatic test_reset_first_cycle();
    int unsigned start_count = env.grants_total;
    int unsigned waited = 0;
    quiet_knobs();
    rst_n = 1'b0;
    step(2);
    env.reset_engines();
    done = '0;
    void'(env.add_unicast(0, 1 % NUM_PORTS, 0, '0, len_t'(58), 1'b0));
    env.drive_heads();
    rst_n = 1'b1;
    while (env.grants_total == start_count && waited < 10) begin
      step(1);
      waited++;
    end
    $display("alloc: packet waiting at reset end granted in cycle %0d after it", waited);
    env.check(env.grants_total == start_count + 1 && waited <= 5,
              "reset: waiting packet not granted within 5 cycles");
    drain("reset first cycle", 50);
  endtask

  // A first packet goes through
  task automatic test_single();
    int unsigned start_count = env.grants_total;
    quiet_knobs();
    void'(env.add_unicast(0, 1 % NUM_PORTS, 0, '0, len_t'(58), 1'b0));
    step(6);
    env.check(env.grants_total == start_count + 1, "single packet: not granted exactly once");
    drain("single", 50);
  endtask

  // One 58-byte packet per input per cycle under a permutation
  task automatic test_permutation(int unsigned shift);
    int unsigned start[NUM_PORTS];
    quiet_knobs();
    fresh_credit(60000, 0, 60000);
    env.stop_arrivals = 0;
    env.knobs.perm_shift = int'(shift);
    env.knobs.max_queue = 4;
    step(RATE_WARMUP);
    foreach (start[i]) start[i] = env.grants_per_input[i];
    step(RATE_WINDOW);
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      int unsigned got = env.grants_per_input[i] - start[i];
      $display("alloc: permutation shift %0d input %0d: %0d grants in %0d cycles", shift, i, got,
               RATE_WINDOW);
      env.check(got == RATE_WINDOW, $sformatf(
                "permutation: input %0d reached %0d of %0d grants", i, got, RATE_WINDOW));
    end
    env.knobs.perm_shift = -1;
    drain("permutation", 200);
    fresh_credit(1024, 0, 1024);
  endtask

  // Two inputs contend for exactly one packet of credit
  task automatic test_one_credit();
    int unsigned start_count;
    quiet_knobs();
    fresh_credit(1024, 0, 1024);
    env.credit[0] = new(CELL_UNITS, 0, 1024);
    start_count   = env.data_grants_to[0];
    void'(env.add_unicast(1, 0, 0, '0, len_t'(58), 1'b0));
    void'(env.add_unicast(NUM_PORTS - 1, 0, 0, '0, len_t'(58), 1'b0));
    step(40);
    env.check(env.data_grants_to[0] == start_count + 1, $sformatf(
              "one credit: %0d grants instead of one", env.data_grants_to[0] - start_count));
    env.credit[0].give_back(0, CELL_UNITS);
    step(20);
    env.check(env.data_grants_to[0] == start_count + 2, "one credit: second packet not granted");
    drain("one credit", 50);
    env.credit[0] = new(1024, 0, 1024);
  endtask

  // Random traffic during a reconfiguration, then a full drain. With starving flags every unicast
  // head is flagged after eight cycles at the head, and only old packets arrive, because drop's
  // timer does not count a head at a closed token gate.
  task automatic test_random(int unsigned cycles, bit starve = 1'b0);
    quiet_knobs();
    env.knobs.arrival_pct = 40;
    env.knobs.mc_pct = 15;
    env.knobs.disc_pct = 4;
    env.knobs.new_pct = starve ? 0 : 30;
    if (starve) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned q = 0; q < NUM_UCQ; q++) env.starve_after[i][q] = 8;
      end
    end
    env.knobs.short_pct = 60;
    env.knobs.jumbo_pct = 3;
    env.knobs.gate_rise_pct = 1;
    env.knobs.hold_pct = 2;
    env.knobs.room_low_pct = 10;
    env.knobs.down_pct = 2;
    env.knobs.hoq_pct = 20;
    env.knobs.return_pct = 70;
    env.knobs.stall_pct = 10;
    env.knobs.max_queue = 6;
    env.cfg.faulty = pmask_t'($urandom()) & pmask_t'($urandom());
    fresh_credit(160 * CELL_UNITS, 4 * CELL_UNITS, 100 * CELL_UNITS);
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        for (int unsigned s = 0; s < NUM_SLS; s++) begin
          env.sl2vl[b][o][s] = vl_t'($urandom_range(NUM_VLS - 1));
        end
      end
    end
    env.cfg.vl_high = vmask_t'($urandom());
    for (int unsigned v = 0; v < NUM_VLS; v++) env.cfg.vl_weight[v] = 8'($urandom_range(1, 8));
    env.cfg.high_limit = 8'($urandom_range(0, 20));
    env.now.gate = '0;
    env.now.rc.active = 1'b1;
    env.stop_arrivals = 0;
    step(cycles / 2);
    reset_in_traffic();
    step(cycles / 2);

    env.stop_arrivals = 1;
    env.knobs.gate_rise_pct = 100;
    env.knobs.hold_pct = 0;
    env.knobs.room_low_pct = 0;
    env.knobs.down_pct = 0;
    env.knobs.return_pct = 100;
    drain("random", 20000);
    starve_off();
    env.now.rc.active = 1'b0;
    env.now.gate = '1;
    env.sl2vl = '0;
    env.cfg.vl_high = '0;
    env.cfg.vl_weight = '1;
    env.cfg.high_limit = '0;
    env.cfg.faulty = '0;
    fresh_credit(1024, 0, 1024);
  endtask

  // Keeps a unicast queue of one input supplied with packets of one length
  function automatic void feed(int unsigned i, int unsigned o, int unsigned flits);
    if (env.queue[i][o*NUM_VLS].size() < 3) begin
      void'(env.add_unicast(i, o, 0, '0, len_t'(flits * FLIT_BYTES), 1'b0));
    end
  endfunction

  // Two outputs that free on alternate cycles, so that a multicast over both only gets them
  // through a reservation
  task automatic staggered_streams(int unsigned first, int unsigned second, int unsigned cycles);
    for (int unsigned n = 0; n < cycles; n++) begin
      feed(3, first, 2);
      feed(2, second, 2);
      step(1);
    end
  endtask

  // Two multicast heads with the same mask, each able to reserve
  task automatic test_two_multicast();
    int unsigned start_count = env.mc_grants;
    pmask_t      mask = pmask_t'(4'b1100);
    int unsigned waited = 0;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(4096, 0, 4096);
    feed(3, 2, 2);
    step(1);
    staggered_streams(2, 3, 12);
    void'(env.add_multicast(0, mask, 0, '0, len_t'(58), 1'b0));
    void'(env.add_multicast(1, mask, 1 % NUM_VLS, '0, len_t'(58), 1'b0));
    while (env.mc_grants < start_count + 2 && waited < 2000) begin
      staggered_streams(2, 3, 1);
      waited++;
    end
    $display("alloc: two multicast heads granted after %0d cycles", waited);
    env.check(env.mc_grants == start_count + 2, "two multicast heads: not both granted");
    drain("two multicast", 500);
  endtask

  // A multicast head for outputs 2 and 3 among unicast streams of two-cell packets, two on each
  // output, so that the outputs seldom free together. Once the head has waited MC_WAIT_CYCLES
  // while eligible it reserves both outputs as they free. It then waits for R to take it, for the
  // reservation to reach M1 and for the packet in service and the one pending on each output,
  // which MC_BOUND allows with room to spare.
  task automatic test_multicast_reservation();
    localparam int unsigned MC_BOUND = 16 + 3 + 4 * 2 + 8;
    int unsigned mc_count = env.mc_grants;
    int unsigned worst = 0;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned waited = 0;
      for (int unsigned n = 0; n < 10 + k; n++) begin
        feed(1, 2, 2);
        feed(2, 2, 2);
        feed(2, 3, 2);
        feed(3, 3, 2);
        step(1);
      end
      void'(env.add_multicast(0, pmask_t'(4'b1100), 0, '0, len_t'(58), 1'b0));
      while (env.mc_grants == mc_count && waited < 400) begin
        feed(1, 2, 2);
        feed(2, 2, 2);
        feed(2, 3, 2);
        feed(3, 3, 2);
        step(1);
        waited++;
      end
      mc_count = env.mc_grants;
      if (waited > worst) worst = waited;
    end
    $display("alloc: multicast among four streams: worst %0d cycles to its grant", worst);
    env.check(worst <= MC_BOUND, $sformatf(
              "multicast among four streams: granted after %0d cycles", worst));
    drain("multicast reservation", 400);
  endtask

  // Keeps a unicast queue six one-cell packets deep, so that its input can commit in every cycle
  function automatic void feed_deep(int unsigned i, int unsigned o);
    while (env.queue[i][o*NUM_VLS].size() < 6) begin
      void'(env.add_unicast(i, o, 0, '0, len_t'(58), 1'b0));
    end
  endfunction

  // Input 0 streams one-cell packets to output 2 and input 1 to output 3, while input 0 also has a
  // multicast head for both. Input 0 commits to output 2 in every cycle, which voids its multicast
  // request in every first round and keeps it out of every second round, so the head can only go
  // through its reservation, after which input 0 requests nothing else. The bound adds the cycle
  // in which the head first shows, 17 counted cycles of waiting, two for R to read the readiness
  // that E registers and the candidate that voq registers from it, one to choose the holder, three for the reservation to reach M1, one in
  // which the last unicast commit voids the request, one for the commit and one for the grant.
  task automatic test_multicast_behind_own_stream();
    localparam int unsigned MC_WAIT = 16;
    localparam int unsigned BOUND = 1 + MC_WAIT + 2 + 1 + 1 + 3 + 1 + 1 + 1;
    int unsigned mc_count = env.mc_grants;
    int unsigned worst = 0;
    int unsigned granted = 0;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned waited = 0;
      for (int unsigned n = 0; n < 10 + k; n++) begin
        feed_deep(0, 2);
        feed_deep(1, 3);
        step(1);
      end
      void'(env.add_multicast(0, pmask_t'(4'b1100), 0, '0, len_t'(58), 1'b0));
      while (env.mc_grants == mc_count && waited < 400) begin
        feed_deep(0, 2);
        feed_deep(1, 3);
        step(1);
        waited++;
      end
      if (env.mc_grants != mc_count) granted++;
      mc_count = env.mc_grants;
      if (waited > worst) worst = waited;
    end
    $display("alloc: multicast behind its own input's stream: %0d of 4 granted, worst %0d cycles",
             granted, worst);
    env.check(granted == 4 && worst <= BOUND, $sformatf(
              "multicast behind its own input's stream: %0d of 4 granted, worst wait %0d cycles",
              granted, worst));
    drain("multicast behind own stream", 400);
  endtask

  // A reserving multicast whose input is still busy loses one output of its mask to a link drop.
  // It keeps its reservation on the other output and goes there alone once its input frees.
  task automatic test_reservation_drop();
    int unsigned start_count;
    int unsigned idle_count;
    int unsigned mc_count = env.mc_grants;
    int unsigned to_two;
    int unsigned waited = 0;
    quiet_knobs();
    env.knobs.return_pct  = 100;
    env.knobs.jumbo_stall = 150;
    fresh_credit(4096, 0, 4096);
    feed(3, 1, 2);
    step(1);
    staggered_streams(1, 2, 6);
    start_count = env.data_grants_to[3];
    void'(env.add_unicast(0, 3, 0, '0, len_t'(MAX_PKT_BYTES), 1'b0));
    while (env.data_grants_to[3] == start_count && waited < 20) begin
      staggered_streams(1, 2, 1);
      waited++;
    end
    void'(env.add_multicast(0, pmask_t'(4'b0110), 0, '0, len_t'(58), 1'b0));
    staggered_streams(1, 2, 30);
    idle_count = env.data_grants_to[1];
    staggered_streams(1, 2, 20);
    $display("alloc: output 1 served %0d packets while the multicast reserved it",
             env.data_grants_to[1] - idle_count);
    env.forced_down[2] = 1'b1;
    staggered_streams(1, 2, 4);
    to_two  = env.data_commits_to[2];
    waited = 0;
    while (env.mc_grants == mc_count && waited < 400) begin
      staggered_streams(1, 2, 1);
      waited++;
    end
    env.check(env.mc_grants == mc_count + 1, "reservation drop: multicast not granted");
    env.check(env.data_commits_to[2] == to_two, "reservation drop: output 2 granted while down");
    $display("alloc: multicast granted to its live output %0d cycles after the link drop",
             waited + 4);
    env.forced_down[2] = 1'b0;
    drain("reservation drop", 500);
  endtask

  // Inputs 1 and 2 stream one-cell packets to output 0 on VL 0 and VL 1, so each turn is one
  // input's run and each change of VL a handover. Every turn must be within one packet of the
  // rule's turn, a turn must run without an idle cycle, and a handover may cost one idle cycle.
  task automatic vl_share_case(int unsigned weight0, int unsigned weight1, bit high1,
                               int unsigned limit);
    vl_rule_model rule = new(weight0, weight1, 1'b0, high1, limit);
    int unsigned  shortest[2];
    int unsigned  longest[2];
    int unsigned  count[2] = '{0, 0};
    int unsigned  turns = 0;
    int unsigned  bad_turns = 0;
    int unsigned  turn_idle = 0;
    int unsigned  handover_idle = 0;
    int unsigned  run = 0;
    int unsigned  worst_run[2] = '{0, 0};
    int unsigned  least_run[2] = '{'1, '1};
    env.cfg.vl_weight[0] = 8'(weight0);
    env.cfg.vl_weight[1] = 8'(weight1);
    env.cfg.vl_high = high1 ? vmask_t'(2) : '0;
    env.cfg.high_limit = 8'(limit);
    rule.turn_lengths(CELL_UNITS, shortest, longest);
    for (int unsigned n = 0; n < 20; n++) begin
      feed_sl(1, 0, 0);
      feed_sl(2, 0, 1);
      step(1);
    end
    env.watch_vl.delete();
    env.watch_cycle.delete();
    env.watch_out = 0;
    for (int unsigned n = 0; n < 600; n++) begin
      feed_sl(1, 0, 0);
      feed_sl(2, 0, 1);
      step(1);
    end
    env.watch_out = -1;

    // The first and the last turn of the window are cut, so only the ones between are judged
    for (int unsigned k = 0; k < env.watch_vl.size(); k++) begin
      int unsigned vl = env.watch_vl[k];
      count[vl]++;
      if (k == 0) begin
        run = 1;
        continue;
      end
      if (vl == env.watch_vl[k-1]) begin
        run++;
        if (env.watch_cycle[k] != env.watch_cycle[k-1] + 1) turn_idle++;
        continue;
      end
      if (env.watch_cycle[k] > env.watch_cycle[k-1] + 2) handover_idle++;
      if (turns != 0) begin
        int unsigned last = env.watch_vl[k-1];
        if (run + 1 < shortest[last] || run > longest[last] + 1) bad_turns++;
        if (run > worst_run[last]) worst_run[last] = run;
        if (run < least_run[last]) least_run[last] = run;
      end
      turns++;
      run = 1;
    end
    $display("alloc: VL weights %0d/%0d high %0b limit %0d: %0d grants in 600, VL 0 share %0.3f",
             weight0, weight1, high1, limit, count[0] + count[1],
             real'(count[0]) / real'(count[0] + count[1]));
    $display("alloc:   turns of %0d to %0d and %0d to %0d packets, rule gives %0d and %0d",
             least_run[0], worst_run[0], least_run[1], worst_run[1], longest[0], longest[1]);
    env.check(turns > 10, $sformatf("VL arbitration: only %0d turns in 600 cycles", turns));
    env.check(bad_turns == 0, $sformatf(
              "VL arbitration: %0d of %0d turns more than one packet off the rule", bad_turns,
              turns - 1));
    env.check(turn_idle == 0, $sformatf(
              "VL arbitration: %0d idle cycles inside turns", turn_idle));
    env.check(handover_idle == 0, $sformatf(
              "VL arbitration: %0d handovers with more than one idle cycle", handover_idle));
    drain("VL weights", 200);
  endtask

  // Four entries keep a lone input streaming. Its queue holds each packet from the cycle in which
  // it is added to the second cycle after its commit, so three would carry three packets in four
  // cycles.
  function automatic void feed_sl(int unsigned i, int unsigned o, int unsigned sl);
    if (env.queue[i][o*NUM_VLS].size() < 4) begin
      void'(env.add_unicast(i, o, 0, sl_t'(sl), len_t'(58), 1'b0));
    end
  endfunction

  // Inputs 1 and 2 stream one-cell packets to output 0 on VL 0 and hand the output to each other,
  // and input 3 shows one packet on VL 1. With weights of one cell, VL 1 takes the turn after
  // the next VL 0 packet. We allow four stream commits from the cycle in which the packet is
  // added to its own commit, for the choices and commits already under way, at each phase of the
  // streams' handovers. A stream commit of the cycle before the packet is added is not counted,
  // though its grant comes after.
  task automatic vl_beside_streams_case();
    int unsigned worst = 0;
    int unsigned waited_most = 0;
    env.cfg.vl_weight[0] = 8'(CELL_UNITS);
    env.cfg.vl_weight[1] = 8'(CELL_UNITS);
    env.cfg.vl_high = '0;
    env.cfg.high_limit = '0;
    for (int unsigned phase = 0; phase < 6; phase++) begin
      int unsigned streamed = 0;
      int unsigned waited = 0;
      int unsigned seen;
      longint      added;
      longint      taken = -1;
      for (int unsigned n = 0; n < 20 + phase; n++) begin
        feed_sl(1, 0, 0);
        feed_sl(2, 0, 0);
        step(1);
      end
      seen  = env.commit_cycle[0].size();
      added = env.cycle;
      void'(env.add_unicast(3, 0, 0, sl_t'(1), len_t'(58), 1'b0));
      while (env.queue[3][0].size() != 0 && waited < 400) begin
        feed_sl(1, 0, 0);
        feed_sl(2, 0, 0);
        step(1);
        waited++;
      end
      env.check(env.queue[3][0].size() == 0, $sformatf(
                "VL 1 beside two VL 0 streams: not granted in %0d cycles", waited));
      for (int unsigned k = seen; k < env.commit_cycle[0].size(); k++) begin
        if (env.commit_input[0][k] == 3 && taken < 0) taken = env.commit_cycle[0][k];
      end
      env.check(taken >= 0, "VL 1 beside two VL 0 streams: no commit of input 3 seen");
      for (int unsigned k = seen; k < env.commit_cycle[0].size(); k++) begin
        if (env.commit_input[0][k] != 3 && env.commit_cycle[0][k] >= added &&
            env.commit_cycle[0][k] < taken)
          streamed++;
      end
      if (streamed > worst) worst = streamed;
      if (waited > waited_most) waited_most = waited;
    end
    $display("alloc: VL 1 beside two VL 0 streams: at most %0d stream commits and %0d cycles before it",
             worst, waited_most);
    env.check(worst <= 4, $sformatf(
              "VL 1 beside two VL 0 streams: %0d stream commits before it", worst));
    drain("VL 1 beside streams", 200);
  endtask

  // Input 1 sends bursts of one to eight one-cell packets on VL 0, and inputs 2 and 3 stream on
  // VL 1 and VL 2, with weights of 4, 1 and 1 cells. The bursts end VL 0's requests at every count
  // of its turn, with its choices still in flight. The rule gives VL 1 and VL 2 turns of one
  // packet while both ask, so each takes its own turn whenever VL 0's ends, and VL 0 turns of at
  // most 4 packets. We allow one packet more, as the other VL cases do. A build with two VLs has
  // VL 1 asking alone between the bursts, and only VL 0's turns are judged there.
  task automatic vl_after_burst_case();
    int unsigned vls = (NUM_VLS < 3) ? NUM_VLS : 3;
    int unsigned longest[3] = '{5, 2, 2};
    int unsigned worst[3] = '{0, 0, 0};
    int unsigned bad = 0;
    int unsigned runs = 0;
    int unsigned run = 0;
    int unsigned bursts = 0;
    env.cfg.vl_weight = '1;
    env.cfg.vl_weight[0] = 8'(4 * CELL_UNITS);
    for (int unsigned v = 1; v < vls; v++) env.cfg.vl_weight[v] = 8'(CELL_UNITS);
    env.cfg.vl_high = '0;
    env.cfg.high_limit = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned v = 0; v < vls; v++) env.sl2vl[b][0][v] = vl_t'(v);
    end
    for (int unsigned n = 0; n < 20; n++) begin
      for (int unsigned v = 1; v < vls; v++) feed_sl(v + 1, 0, v);
      step(1);
    end
    env.watch_vl.delete();
    env.watch_cycle.delete();
    env.watch_out = 0;
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned size = 1; size <= 8; size++) begin
        int unsigned waited = 0;
        for (int unsigned k = 0; k < size; k++) begin
          void'(env.add_unicast(1, 0, 0, sl_t'(0), len_t'(58), 1'b0));
        end
        while ((env.queue[1][0].size() != 0 || waited < 12 + round) && waited < 400) begin
          for (int unsigned v = 1; v < vls; v++) feed_sl(v + 1, 0, v);
          step(1);
          waited++;
        end
        bursts++;
      end
    end
    env.watch_out = -1;

    // The first and the last run of the window are cut, so only the ones between are judged
    for (int unsigned k = 1; k < env.watch_vl.size(); k++) begin
      int unsigned last = env.watch_vl[k-1];
      run++;
      if (env.watch_vl[k] == last) continue;
      if (runs != 0 && (vls == 3 || last == 0)) begin
        if (run > longest[last]) bad++;
        if (run > worst[last]) worst[last] = run;
      end
      runs++;
      run = 0;
    end
    $display("alloc: VL 0 bursts beside %0d streams: %0d bursts, %0d turns, longest %0d, %0d and %0d packets",
             vls - 1, bursts, runs, worst[0], worst[1], worst[2]);
    env.check(runs > 2 * bursts, $sformatf(
              "VL 0 bursts beside streams: only %0d turns in %0d bursts", runs, bursts));
    env.check(bad == 0, $sformatf(
              "VL 0 bursts beside streams: %0d turns longer than the rule allows", bad));
    env.cfg.vl_weight = '1;
    drain("VL 0 bursts beside streams", 200);
  endtask

  // Every input but 0 keeps two one-cell packets waiting for output 0 on each VL it feeds, so
  // every VL asks for the output in every cycle, mostly from several inputs. With one-cell
  // packets each turn is the weight rounded up to whole cells, so each VL's share of the units
  // must lie within 0.03 of that over the sum.
  task automatic vl_share_all_case(int unsigned weights[NUM_VLS], bit one_vl_per_input);
    int unsigned cells[NUM_VLS];
    int unsigned count[NUM_VLS];
    int unsigned rule_total = 0;
    int unsigned total = 0;
    int unsigned handovers = 0;
    longint      first;
    longint      last;
    string       line = "";
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      env.cfg.vl_weight[v] = 8'(weights[v]);
      cells[v] = (weights[v] + CELL_UNITS - 1) / CELL_UNITS;
      rule_total += cells[v];
      count[v] = 0;
    end
    env.cfg.vl_high = '0;
    env.cfg.high_limit = '0;
    for (int unsigned n = 0; n < 2200; n++) begin
      if (n == 200) begin
        env.watch_vl.delete();
        env.watch_cycle.delete();
        env.watch_out = 0;
      end
            for (int unsigned i = 1; i < NUM_PORTS; i++) begin
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          if (one_vl_per_input && v != (i - 1) % NUM_VLS) continue;
          if (env.queue[i][v].size() < 2) void'(env.add_unicast(i, 0, v, sl_t'(v), len_t'(58), 1'b0));
        end
      end
      step(1);
    end
    env.watch_out = -1;

    first = env.watch_cycle[0];
    last = env.watch_cycle[env.watch_cycle.size()-1];
    for (int unsigned k = 0; k < env.watch_vl.size(); k++) begin
      count[env.watch_vl[k]]++;
      total++;
      if (k == 0) continue;
      if (env.watch_vl[k] != env.watch_vl[k-1]) handovers++;
    end
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      real got = real'(count[v]) / real'(total);
      real want = real'(cells[v]) / real'(rule_total);
      line = {line, $sformatf(" %0.3f (rule %0.3f)", got, want)};
      env.check(got >= want - 0.03 && got <= want + 0.03, $sformatf(
                "VL arbitration over %0s: VL %0d share %0.3f, rule gives %0.3f",
                one_vl_per_input ? "one VL per input" : "every VL", v, got, want));
    end
    $display("alloc: VL shares, %0s:%s", one_vl_per_input ? "one VL per input" : "every VL", line);
    $display("alloc:   output busy %0.3f of %0d cycles, %0d changes of VL", real'(total) /
             real'(last - first + 1), last - first + 1, handovers);
    drain("VL shares", 2000);
  endtask

  // Inputs 1 and 2 stream one-cell packets to output 0 on VL 0 and input 3 on another VL, with
  // weights of one cell, so the two VLs take turns of one packet. The output grants VL 0 from
  // VL 0's own pointer, so inputs 1 and 2 take turns however the other VL's commits leave the
  // output, and neither takes two VL 0 commits in a row. At full size the other VL is 4, whose
  // index differs from VL 0's only in its top bit.
  task automatic vl_pointer_case();
    int unsigned other = (NUM_VLS > 4) ? 4 : NUM_VLS - 1;
    int unsigned first = 0;
    int unsigned last = NUM_PORTS;
    int unsigned repeats = 0;
    int unsigned vl0_commits = 0;
    env.cfg.vl_weight = '1;
    env.cfg.vl_weight[0] = 8'(CELL_UNITS);
    env.cfg.vl_weight[other] = 8'(CELL_UNITS);
    env.cfg.vl_high = '0;
    env.cfg.high_limit = '0;
    for (int unsigned b = 0; b < 2; b++) env.sl2vl[b][0][other] = vl_t'(other);
    for (int unsigned n = 0; n < 620; n++) begin
      if (n == 20) first = env.commit_cycle[0].size();
      feed_sl(1, 0, 0);
      feed_sl(2, 0, 0);
      feed_sl(3, 0, other);
      step(1);
    end
    for (int unsigned k = first; k < env.commit_cycle[0].size(); k++) begin
      if (env.commit_vl[0][k] != 0) continue;
      vl0_commits++;
      if (env.commit_input[0][k] == last) repeats++;
      last = env.commit_input[0][k];
    end
    $display("alloc: VL 0 pointer beside VL %0d: %0d VL 0 commits, %0d repeated inputs", other,
             vl0_commits, repeats);
    env.check(vl0_commits > 100, $sformatf(
              "VL 0 pointer beside VL %0d: only %0d VL 0 commits", other, vl0_commits));
    env.check(repeats == 0, $sformatf(
              "VL 0 pointer beside VL %0d: %0d VL 0 commits to the input of the one before",
              other, repeats));
    drain("VL 0 pointer", 200);
    for (int unsigned b = 0; b < 2; b++) env.sl2vl[b][0][other] = (other == 1) ? vl_t'(1) : '0;
  endtask

  // Weighted high and low arbitration between two output VLs
  task automatic test_vl_weights();
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.sl2vl = '0;
    for (int unsigned b = 0; b < 2; b++) env.sl2vl[b][0][1] = vl_t'(1);
    vl_share_case(4 * CELL_UNITS, CELL_UNITS, 0, 0);
    vl_share_case(CELL_UNITS, 2 * CELL_UNITS, 0, 0);
    vl_share_case(CELL_UNITS, CELL_UNITS, 1, 0);
    vl_share_case(CELL_UNITS, CELL_UNITS, 1, 2 * CELL_UNITS);
    vl_beside_streams_case();
    vl_pointer_case();
    env.sl2vl = '0;
    env.cfg.vl_high = '0;
    env.cfg.vl_weight = '1;
    env.cfg.high_limit = '0;
    fresh_credit(1024, 0, 1024);
  endtask

  task automatic test_vl_bursts();
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.sl2vl = '0;
    vl_after_burst_case();
    env.sl2vl = '0;
    env.cfg.vl_high = '0;
    env.cfg.vl_weight = '1;
    env.cfg.high_limit = '0;
    fresh_credit(1024, 0, 1024);
  endtask

  // Weighted arbitration over every VL of one output, fed from many inputs
  task automatic test_vl_shares();
    int unsigned full_weights[8] = '{43, 32, 23, 22, 39, 15, 22, 45};
    int unsigned weights[NUM_VLS];
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.sl2vl = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned v = 0; v < NUM_VLS; v++) env.sl2vl[b][0][v] = vl_t'(v);
    end
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      weights[v] = (NUM_VLS == 8) ? full_weights[v] : (v % 2 == 0) ? 31 : 12;
    end
    vl_share_all_case(weights, 1'b0);
    vl_share_all_case(weights, 1'b1);
    env.sl2vl = '0;
    env.cfg.vl_weight = '1;
    fresh_credit(1024, 0, 1024);
  endtask

  // A gated new multicast must not hold an output that an old packet needs
  task automatic test_gated_multicast();
    int unsigned mc_before = env.mc_grants;
    int unsigned out_before;
    int unsigned waited = 0;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(4096, 0, 4096);
    env.now.rc.active = 1'b1;
    env.now.gate = '1;
    env.now.gate[2*NUM_VLS+:NUM_VLS] = '0;
    void'(env.add_multicast(0, pmask_t'(4'b0110), 0, '0, len_t'(58), 1'b1));
    step(40);
    out_before = env.data_grants_to[1];
    for (int unsigned n = 0; n < 4; n++) begin
      void'(env.add_unicast(3, 1, 0, '0, len_t'(2 * FLIT_BYTES), 1'b0));
    end
    step(100);
    env.check(env.data_grants_to[1] == out_before + 4,
              "gated multicast: old packets held back on output 1");
    env.check(env.mc_grants == mc_before, "gated multicast: granted through a closed gate");
    env.now.gate = '1;
    while (env.mc_grants == mc_before && waited < 100) begin
      step(1);
      waited++;
    end
    env.check(env.mc_grants == mc_before + 1, "gated multicast: not granted once the gate opened");
    drain("gated multicast", 100);
    env.now.rc.active = 1'b0;
  endtask

  // Waits until queue q of input i is empty and gives the cycles from its head showing to its
  // grant, the packet having been added in the cycle before
  task automatic wait_granted(int unsigned i, int unsigned q, int unsigned limit,
                              output int unsigned delay);
    int unsigned waited = 0;
    while (env.queue[i][q].size() != 0 && waited < limit) begin
      step(1);
      waited++;
    end
    delay = (waited == 0) ? 0 : waited - 1;
  endtask

  // Keeps queue (o, in_vl) of input i supplied with one-cell packets of service level sl
  function automatic void feed_queue(int unsigned i, int unsigned o, int unsigned in_vl,
                                     int unsigned sl);
    if (env.queue[i][o*NUM_VLS+in_vl].size() < 3) begin
      void'(env.add_unicast(i, o, in_vl, sl_t'(sl), len_t'(58), 1'b0));
    end
  endfunction

  function automatic string pairs(int match[NUM_PORTS]);
    string text = "";
    foreach (match[i]) if (match[i] >= 0) text = {text, $sformatf(" %0d to %0d", i, match[i])};
    return (text == "") ? " none" : text;
  endfunction

  // One one-cell packet for every requested pair, shown together right after a reset, when every
  // round-robin pointer is at zero. The commits of the first two cycles that commit must be those
  // of the matching model, and every packet must be committed within the given number of cycles
  // from the first commit.
  task automatic pair_case(string name, bit req[NUM_PORTS][NUM_PORTS], int unsigned bound);
    match_model model = new();
    int         first[NUM_PORTS];
    int         second[NUM_PORTS];
    int         seen[NUM_PORTS];
    int         seen_first[NUM_PORTS];
    int unsigned packets = 0;
    int unsigned committed = 0;
    int unsigned waited = 0;
    int unsigned since = 0;
    quiet_knobs();
    fresh_credit(1024, 0, 1024);
    rst_n = 1'b0;
    step(2);
    env.reset_engines();
    done = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (!req[i][o]) continue;
        void'(env.add_unicast(i, o, 0, '0, len_t'(58), 1'b0));
        packets++;
      end
    end
    env.drive_heads();
    model.first_two_cycles(req, first, second);
    rst_n = 1'b1;

    // Dequeues show a cycle after their commit
    do begin
      step(1);
      waited++;
      foreach (seen[i]) seen[i] = (env.last_deq_q[i] < 0) ? -1 : env.last_deq_q[i] / NUM_VLS;
    end while (pairs(seen) == " none" && waited < 10);
    foreach (seen[i]) begin
      env.check(seen[i] == first[i], $sformatf(
                "%s: first commit of input %0d to output %0d, model gives %0d", name, i, seen[i],
                first[i]));
      if (seen[i] >= 0) committed++;
    end
    seen_first = seen;
    step(1);
    foreach (seen[i]) begin
      seen[i] = (env.last_deq_q[i] < 0) ? -1 : env.last_deq_q[i] / NUM_VLS;
      env.check(seen[i] == second[i], $sformatf(
                "%s: second commit of input %0d to output %0d, model gives %0d", name, i, seen[i],
                second[i]));
      if (seen[i] >= 0) committed++;
    end
    since = 2;
    while (committed < packets && since < 20) begin
      step(1);
      since++;
      foreach (env.last_deq_q[i]) if (env.last_deq_q[i] >= 0) committed++;
    end
    $display("alloc: %s: commits%s, then%s, all %0d packets in %0d cycles", name,
             pairs(seen_first), pairs(seen), packets, since);
    env.check(committed == packets && since <= bound, $sformatf(
              "%s: %0d of %0d packets committed after %0d cycles", name, committed, packets,
              since));
    drain(name, 50);
  endtask

  // Inputs 0 and 1 both want outputs 0 and 1. Round 1 gives both outputs to input 0, which takes
  // output 0, and leaves input 1 and output 1 free. Beside round 2, the next first round gives
  // output 1 to input 0, whose request for it still stands, and output 0, behind input 0's
  // single-cell packet, to input 1, so round 2's grant is dropped.
  task automatic test_pair_preempted();
    bit req[NUM_PORTS][NUM_PORTS] = '{default: 0};
    req[0][0] = 1;
    req[0][1] = 1;
    req[1][0] = 1;
    req[1][1] = 1;
    pair_case("pair taken by the next first round", req, 4);
  endtask

  // Input 0 wants outputs 0, 1 and 2 and input 1 only output 2. Round 1 gives every output to
  // input 0, which takes output 0, and leaves input 1 and output 2 free. Beside round 2, the next
  // first round takes output 1 for input 0, so round 2 matches input 1 with output 2.
  task automatic test_second_round();
    bit req[NUM_PORTS][NUM_PORTS] = '{default: 0};
    req[0][0] = 1;
    req[0][1] = 1;
    req[0][2] = 1;
    req[1][2] = 1;
    pair_case("pair left free by round 1", req, 4);
  endtask

  // Input 0 has one-cell packets for outputs 2 and 5, input 1 for output 5. The checks on every
  // grant catch a second source on an output; here we also want every queue to keep moving.
  task automatic test_two_sources();
    int unsigned out_a = 2 % NUM_PORTS;
    int unsigned out_b = 5 % NUM_PORTS;
    int unsigned start_a;
    int unsigned start_b;
    int unsigned start0;
    int unsigned start1;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    for (int unsigned n = 0; n < 20; n++) begin
      feed_queue(0, out_a, 0, 0);
      feed_queue(0, out_b, 0, 0);
      feed_queue(1, out_b, 0, 0);
      step(1);
    end
    start_a = env.data_grants_to[out_a];
    start_b = env.data_grants_to[out_b];
    start0  = env.grants_per_input[0];
    start1  = env.grants_per_input[1];
    for (int unsigned n = 0; n < 400; n++) begin
      feed_queue(0, out_a, 0, 0);
      feed_queue(0, out_b, 0, 0);
      feed_queue(1, out_b, 0, 0);
      step(1);
    end
    $display("alloc: two sources: output %0d %0d and output %0d %0d grants in 400 cycles", out_a,
             env.data_grants_to[out_a] - start_a, out_b, env.data_grants_to[out_b] - start_b);
    env.check(env.grants_per_input[0] - start0 >= 100 && env.grants_per_input[1] - start1 >= 100,
              "two sources: an input starved");
    env.check(env.data_grants_to[out_a] - start_a >= 100, "two sources: output 2 starved");

    drain("two sources", 200);

    // Output 5 then has one cell of credit, given back a cycle after tx counts its debit, so a
    // second debit after one compare overdraws it and fails the credit check of that commit. The
    // credit changes only while nothing is in flight, because tx never takes credit away.
    env.credit[out_b] = new(CELL_UNITS, 0, CELL_UNITS);
    env.trickle[out_b] = CELL_UNITS;
    start0 = env.queue_pops[0][out_b*NUM_VLS];
    start1 = env.queue_pops[1][out_b*NUM_VLS];
    for (int unsigned n = 0; n < 400; n++) begin
      feed_queue(0, out_a, 0, 0);
      feed_queue(0, out_b, 0, 0);
      feed_queue(1, out_b, 0, 0);
      step(1);
    end
    $display("alloc: two sources, one cell of credit: output %0d took %0d and %0d from inputs 0, 1",
             out_b, env.queue_pops[0][out_b*NUM_VLS] - start0,
             env.queue_pops[1][out_b*NUM_VLS] - start1);
    env.check(env.queue_pops[0][out_b*NUM_VLS] - start0 != 0 &&
              env.queue_pops[1][out_b*NUM_VLS] - start1 != 0,
              "two sources on one cell of credit: an input never got output 5");
    drain("two sources", 200);
    env.trickle[out_b] = 0;
    env.credit[out_b] = new(60000, 0, 60000);
  endtask

  // A maximum-length head on the channel that a stream of one-cell packets keeps busy, either from
  // another input or from another queue of the streaming input. With tight credit the channel has
  // room for the head plus four cells, one cell comes back a cycle after tx counts it, and only
  // the cycles in which the head fits the credit model count towards its wait. A compare with an
  // MTU margin never passes there.
  task automatic test_long_behind_stream(bit same_input, bit tight);
    int unsigned streamer = 3 % NUM_PORTS;
    int unsigned other = (streamer == 0) ? 1 : 0;
    int unsigned out = 5 % NUM_PORTS;
    int unsigned source = same_input ? streamer : other;
    int unsigned in_vl = same_input ? 1 % NUM_VLS : 0;
    int unsigned charge = pkt_units(len_t'(MAX_PKT_BYTES));
    int unsigned delay;
    int unsigned fit_cycles = 0;
    quiet_knobs();
    env.knobs.return_pct = tight ? 0 : 100;
    fresh_credit(60000, 0, 60000);
    if (tight) begin
      env.credit[out] = new(charge + 4 * CELL_UNITS, 0, charge + 4 * CELL_UNITS);
      env.trickle[out] = CELL_UNITS;
    end
    for (int unsigned n = 0; n < 20; n++) begin
      feed_queue(streamer, out, 0, 0);
      step(1);
    end
    void'(env.add_unicast(source, out, in_vl, '0, len_t'(MAX_PKT_BYTES), 1'b0));
    fork
      wait_granted(source, out * NUM_VLS + in_vl, 200, delay);
      while (env.queue[source][out*NUM_VLS+in_vl].size() != 0 && env.cycle < 60000) begin
        feed_queue(streamer, out, 0, 0);
        @(posedge clk);
        #1;
        if (env.credit[out].fits(0, charge)) fit_cycles++;
      end
    join
    $display("alloc: long head behind a stream (%s, %s credit): after %0d cycles, %0d with credit",
             same_input ? "same input" : "other input", tight ? "tight" : "ample", delay,
             fit_cycles);
    env.check(fit_cycles <= LONG_HEAD_BOUND && delay < 200, $sformatf(
              "long head behind a stream: granted after %0d cycles with credit", fit_cycles));
    env.knobs.return_pct = 100;
    drain("long behind stream", 400);
    env.trickle[out] = 0;
  endtask

  // A waiting input's head on an output that another input streams to, with one-cell packets
  task automatic test_stream_and_waiter();
    int unsigned streamer = 3 % NUM_PORTS;
    int unsigned waiter = (7 % NUM_PORTS == streamer) ? 0 : 7 % NUM_PORTS;
    int unsigned out = 5 % NUM_PORTS;
    int unsigned worst = 0;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    for (int unsigned n = 0; n < 20; n++) begin
      feed_queue(streamer, out, 0, 0);
      step(1);
    end
    for (int unsigned k = 0; k < 8; k++) begin
      int unsigned delay;
      void'(env.add_unicast(waiter, out, 0, '0, len_t'(58), 1'b0));
      fork
        wait_granted(waiter, out * NUM_VLS, 100, delay);
        while (env.queue[waiter][out*NUM_VLS].size() != 0 && env.cycle < 60000) begin
          feed_queue(streamer, out, 0, 0);
          @(posedge clk);
          #1;
        end
      join
      if (delay > worst) worst = delay;
      for (int unsigned n = 0; n < 5 + k; n++) begin
        feed_queue(streamer, out, 0, 0);
        step(1);
      end
    end
    $display("alloc: stream and a waiting input: worst %0d cycles from head to grant", worst);
    env.check(worst <= STREAM_WAITER_BOUND, $sformatf(
              "stream and a waiting input: head waited %0d cycles", worst));
    drain("stream and waiter", 200);
  endtask

  // The first-round accept of input 1 rests on an output whose packet ends late, and its packet
  // for an idle output must not wait for that tail
  task automatic test_idle_beside_late_tail();
    int unsigned busy_out = 1 % NUM_PORTS;
    int unsigned idle_out = 2 % NUM_PORTS;
    int unsigned start_count;
    int unsigned waited = 0;
    int unsigned delay;
    quiet_knobs();
    env.knobs.return_pct = 100;
    env.knobs.jumbo_stall = 30;
    fresh_credit(60000, 0, 60000);
    start_count = env.data_grants_to[busy_out];
    void'(env.add_unicast(0, busy_out, 0, '0, len_t'(MAX_PKT_BYTES), 1'b0));
    while (env.data_grants_to[busy_out] == start_count && waited < 20) begin
      step(1);
      waited++;
    end
    step(4);
    void'(env.add_unicast(1, busy_out, 0, '0, len_t'(58), 1'b0));
    void'(env.add_unicast(1, idle_out, 0, '0, len_t'(58), 1'b0));
    wait_granted(1, idle_out * NUM_VLS, 200, delay);
    $display("alloc: packet for an idle output beside a late tail: granted after %0d cycles", delay);
    env.check(delay <= WAITER_BOUND, $sformatf(
              "idle output beside a late tail: waited %0d cycles", delay));
    drain("late tail", 400);
    env.knobs.jumbo_stall = 0;
  endtask

  // Two VLs from one input to one output, each VL sending one packet per turn, must still make
  // one grant per cycle
  task automatic test_two_vls_one_output();
    int unsigned out = 2 % NUM_PORTS;
    int unsigned in_vl_b = 1 % NUM_VLS;
    int unsigned start;
    int unsigned start_vl[2];
    int unsigned got;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.sl2vl = '0;
    for (int unsigned b = 0; b < 2; b++) env.sl2vl[b][out][1] = vl_t'(1);
    env.cfg.vl_weight[0] = 8'(CELL_UNITS);
    env.cfg.vl_weight[1] = 8'(CELL_UNITS);
    for (int unsigned n = 0; n < 20; n++) begin
      feed_queue(0, out, 0, 0);
      feed_queue(0, out, in_vl_b, 1);
      step(1);
    end
    start = env.grants_per_input[0];
    start_vl[0] = env.queue_pops[0][out*NUM_VLS];
    start_vl[1] = env.queue_pops[0][out*NUM_VLS+in_vl_b];
    for (int unsigned n = 0; n < RATE_WINDOW; n++) begin
      feed_queue(0, out, 0, 0);
      feed_queue(0, out, in_vl_b, 1);
      step(1);
    end
    got = env.grants_per_input[0] - start;
    $display("alloc: two VLs to one output: %0d grants in %0d cycles (VL 0 %0d, VL 1 %0d)", got,
             RATE_WINDOW, env.queue_pops[0][out*NUM_VLS] - start_vl[0],
             env.queue_pops[0][out*NUM_VLS+in_vl_b] - start_vl[1]);
    env.check(got >= RATE_WINDOW - 2, $sformatf(
              "two VLs to one output: %0d grants in %0d cycles", got, RATE_WINDOW));
    env.check(env.queue_pops[0][out*NUM_VLS] - start_vl[0] >= RATE_WINDOW * 45 / 100 &&
              env.queue_pops[0][out*NUM_VLS+in_vl_b] - start_vl[1] >= RATE_WINDOW * 45 / 100,
              "two VLs to one output: the VLs do not share the output evenly");
    drain("two VLs", 200);
    env.sl2vl = '0;
    env.cfg.vl_weight = '1;
  endtask

  // Starvation hold

  // Wait from a flag to its head's commit by the starvation bound of the allocator design, with
  // packet times of the unit's read engines and no multicast copies
  function automatic longint starve_bound(int unsigned flagged_ahead, int unsigned packet,
                                          int unsigned holders, int unsigned silent,
                                          int unsigned unheld);
    return longint'((flagged_ahead + 2) * packet + holders * (packet + 5) + 2 * silent + 1 +
                    unheld);
  endfunction

  // Longest hold of one input, which an output that picked it may wait for without a holder
  function automatic int unsigned hold_time(int unsigned packet);
    return (NUM_VLS + 3) * packet + 5;
  endfunction

  // Full credit, no starvation flags yet, and SL s on VL s mod NUM_VLS of output o in both banks
  function automatic void hold_case_setup(int unsigned o);
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.clear_starve_log();
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned s = 0; s < NUM_SLS; s++) env.sl2vl[b][o][s] = vl_t'(s % NUM_VLS);
    end
  endfunction

  // Keeps queue (o, VL 0) of input i six packets deep
  function automatic void stream_to(int unsigned i, int unsigned o, int unsigned flits);
    while (env.queue[i][o*NUM_VLS].size() < 6) begin
      void'(env.add_unicast(i, o, 0, '0, len_t'(flits * FLIT_BYTES), 1'b0));
    end
  endfunction

  function automatic void stream_all_but(int unsigned skip, int unsigned o, int unsigned flits);
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (i != skip) stream_to(i, o, flits);
    end
  endfunction

  function automatic void starve_off();
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        env.starve_after[i][q] = -1;
        env.keep_marked[i][q]  = 1'b0;
      end
    end
  endfunction

  // Checks every logged commit of a flagged head and every head still flagged, but the one given,
  // against the bound
  function automatic longint check_starve_waits(string name, longint bound, int skip_input = -1,
                                                int skip_queue = -1);
    longint worst = 0;
    foreach (env.starve_wait[k]) begin
      if (env.starve_wait[k] > worst) worst = env.starve_wait[k];
      env.check(env.starve_wait[k] <= bound, $sformatf(
                "%s: input %0d queue %0d committed %0d cycles after its flag, bound %0d", name,
                env.starve_input[k], env.starve_queue[k], env.starve_wait[k], bound));
    end
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned q = 0; q < NUM_UCQ; q++) begin
        if (!env.starving[i][q] || (int'(i) == skip_input && int'(q) == skip_queue)) continue;
        env.check(env.cycle - env.flag_cycle[i][q] <= bound, $sformatf(
                  "%s: input %0d queue %0d still waits %0d cycles after its flag, bound %0d",
                  name, i, q, env.cycle - env.flag_cycle[i][q], bound));
      end
    end
    return worst;
  endfunction

  // Cycles from first to last, both included, in which output o had no data commit
  function automatic int unsigned idle_commit_cycles(int unsigned o, longint first, longint last);
    int unsigned idle = 0;
    for (longint c = first; c <= last; c++) begin
      bit found = 0;
      for (int k = 0; k < env.commit_cycle[o].size(); k++) begin
        if (env.commit_cycle[o][k] == c) found = 1;
      end
      if (!found) idle++;
    end
    return idle;
  endfunction

  function automatic bit queues_empty(int unsigned i, int unsigned first, int unsigned count);
    for (int unsigned q = first; q < first + count; q++) begin
      if (env.queue[i][q].size() != 0) return 0;
    end
    return 1;
  endfunction

  // Input 1 has one flagged head for output 2 on every VL, SL v on output VL v, while every other
  // input streams one-cell packets to output 2 on VL 0. One hold serves all of them, so the bound
  // has the other flagged heads of input 1 ahead of each and a single holder. The hold reaches M1
  // two cycles after R sees the flag, or three if R registers the flag first, and from then on only
  // input 1 commits to output 2 until its last flagged head has gone.
  task automatic test_starve_one_input();
    int unsigned out = 2 % NUM_PORTS;
    int unsigned holder = 1;
    longint      bound = starve_bound(NUM_VLS - 1, 1, 1, 0, 0);
    longint      flagged_at;
    longint      last = 0;
    int unsigned others = 0;
    int unsigned waited = 0;
    longint      worst;
    hold_case_setup(out);
    for (int unsigned n = 0; n < 20; n++) begin
      stream_all_but(holder, out, 1);
      step(1);
    end
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      void'(env.add_unicast(holder, out, v, sl_t'(v), len_t'(58), 1'b0));
      env.starve_after[holder][out*NUM_VLS+v] = 1;
    end
    while (!queues_empty(holder, out * NUM_VLS, NUM_VLS) && waited < 400) begin
      stream_all_but(holder, out, 1);
      step(1);
      waited++;
    end
    step(2);
    flagged_at = env.cycle;
    foreach (env.starve_wait[k]) begin
      longint at = env.flag_cycle[holder][env.starve_queue[k]];
      if (at < flagged_at) flagged_at = at;
    end
    for (int k = 0; k < env.commit_input[out].size(); k++) begin
      if (env.commit_input[out][k] == holder && env.commit_cycle[out][k] > last) begin
        last = env.commit_cycle[out][k];
      end
    end
    for (int k = 0; k < env.commit_input[out].size(); k++) begin
      if (env.commit_input[out][k] != holder && env.commit_cycle[out][k] >= flagged_at + 3 &&
          env.commit_cycle[out][k] <= last) begin
        others++;
      end
    end
    worst = check_starve_waits("one input's flagged heads", bound);
    $write("alloc: %0d flagged heads of one input among %0d streams: %0d committed, worst %0d",
           NUM_VLS, NUM_PORTS - 1, env.starve_wait.size(), worst);
    $display(" cycles after the flag, bound %0d, %0d commits of other inputs under the hold",
             bound, others);
    env.check(env.starve_wait.size() == NUM_VLS, $sformatf(
              "one input's flagged heads: %0d of %0d committed while flagged",
              env.starve_wait.size(), NUM_VLS));
    env.check(others == 0, $sformatf(
              "one input's flagged heads: output %0d committed %0d times to others under the hold",
              out, others));
    starve_off();
    drain("one input's flagged heads", 400);
    env.sl2vl = '0;
  endtask

  // Input 1 holds output 2 for a flagged head while it has discards pending, from its discard
  // queue and marked heads on every VL of output 0, so that a discard request is formed in every
  // cycle and input 1 forms no unicast request. Input 3 streams one-cell packets to output 2, which
  // must then commit in every cycle until the discards run short. The flagged head then commits
  // within the bound, which counts every cycle from its flag to the last discard as silent.
  task automatic test_starve_hold_discards();
    int unsigned out = 2 % NUM_PORTS;
    int unsigned marked_out = 0;
    int unsigned holder = 1;
    int unsigned streamer = 3 % NUM_PORTS;
    int unsigned flag_q = out * NUM_VLS;
    int unsigned waited = 0;
    int unsigned start_disc;
    longint      first_disc = -1;
    longint      last_disc = -1;
    longint      window_end = -1;
    longint      flagged_at;
    longint      bound;
    longint      worst;
    int unsigned idle;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.clear_starve_log();
    for (int unsigned n = 0; n < 20; n++) begin
      stream_to(streamer, out, 1);
      step(1);
    end
    start_disc = env.disc_grants;
    for (int unsigned n = 0; n < 12; n++) begin
      void'(env.add_discard(holder, 0, len_t'(58)));
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        void'(env.add_unicast(holder, marked_out, v, '0, len_t'(58), 1'b0));
      end
    end
    for (int unsigned v = 0; v < NUM_VLS; v++) env.keep_marked[holder][marked_out*NUM_VLS+v] = 1'b1;
    void'(env.add_unicast(holder, out, 0, '0, len_t'(58), 1'b0));
    env.starve_after[holder][flag_q] = 1;

    // The window ends when fewer than two discard sources are left
    while (env.queue[holder][flag_q].size() != 0 && waited < 1000) begin
      int unsigned sources = (env.queue[holder][DISCQ].size() != 0) ? 1 : 0;
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        if (env.queue[holder][marked_out*NUM_VLS+v].size() != 0) sources++;
      end
      if (sources < 2 && window_end < 0) window_end = env.cycle - 2;
      stream_to(streamer, out, 1);
      step(1);
      waited++;
      if (env.disc_grants != start_disc && first_disc < 0) first_disc = env.cycle;
      if (queues_empty(holder, marked_out * NUM_VLS, NUM_VLS) &&
          env.queue[holder][DISCQ].size() == 0 && last_disc < 0) begin
        last_disc = env.cycle;
      end
    end
    flagged_at = env.flag_cycle[holder][flag_q];
    if (last_disc < 0) last_disc = env.cycle;
    bound = starve_bound(0, 1, 1, int'(last_disc - flagged_at + 1), 0);
    idle = (first_disc < 0 || window_end < first_disc + 4) ? 0 :
        idle_commit_cycles(out, first_disc + 4, window_end);
    worst = check_starve_waits("hold beside discards", bound);
    $write("alloc: hold beside %0d discards: output %0d idle in %0d of %0d cycles of the",
           env.disc_grants - start_disc, out, idle, window_end - first_disc - 3);
    $display(" window, flagged head after %0d cycles, bound %0d", worst, bound);
    env.check(first_disc >= 0 && window_end > first_disc + 20, $sformatf(
              "hold beside discards: discard window of %0d cycles too short to judge",
              window_end - first_disc));
    env.check(idle == 0, $sformatf(
              "hold beside discards: output %0d idle in %0d cycles while the holder had discards",
              out, idle));
    env.check(env.starve_wait.size() == 1, "hold beside discards: flagged head not committed");
    starve_off();
    drain("hold beside discards", 400);
  endtask

  // Input 1 has flagged two-cell heads for outputs 2 and 3, which inputs 0 and 3 keep busy with
  // streams of eight-cell packets started in the same cycle. The heads are added just after the
  // streams take a packet, so that a hold is in place before both outputs free in the same cycle.
  // Input 1 holds one of them and takes it at once, and the other output waits for input 1 without
  // a holder, for at most one hold of input 1, while it runs the ordinary rounds. Neither output
  // may idle for longer than the first-commit term of the bound, and the first may idle only the
  // handover cycle.
  task automatic test_starve_two_outputs();
    localparam int unsigned STREAM_FLITS = 8;
    int unsigned holder = 1;
    int unsigned out[2] = '{2 % NUM_PORTS, 3 % NUM_PORTS};
    int unsigned source[2] = '{0, 3 % NUM_PORTS};
    int          key[2];
    longint      gap[2];
    longint      freed[2];
    int unsigned waited = 0;
    int unsigned taken;
    longint      bound = starve_bound(0, STREAM_FLITS, 1, 0, hold_time(STREAM_FLITS));
    longint      idle_bound = STREAM_FLITS + 4;
    longint      worst;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.clear_starve_log();
    for (int unsigned n = 0; n < 30; n++) begin
      foreach (out[k]) stream_to(source[k], out[k], STREAM_FLITS);
      step(1);
    end
    taken = env.grants_per_input[source[0]];
    while (env.grants_per_input[source[0]] == taken && waited < 2 * STREAM_FLITS) begin
      foreach (out[k]) stream_to(source[k], out[k], STREAM_FLITS);
      step(1);
      waited++;
    end
    waited = 0;
    foreach (out[k]) begin
      void'(env.add_unicast(holder, out[k], 0, '0, len_t'(2 * FLIT_BYTES), 1'b0));
      key[k] = int'(holder * CELLS + env.queue[holder][out[k]*NUM_VLS][0].hcell);
      env.starve_after[holder][out[k]*NUM_VLS] = 1;
    end
    while ((!env.grant_at.exists(key[0]) || !env.grant_at.exists(key[1])) && waited < 400) begin
      foreach (out[k]) stream_to(source[k], out[k], STREAM_FLITS);
      step(1);
      waited++;
    end
    foreach (out[k]) begin
      gap[k] = env.grant_gap.exists(key[k]) ? env.grant_gap[key[k]] : longint'(waited);
      freed[k] = env.grant_at.exists(key[k]) ? env.grant_at[key[k]] - gap[k] : -1;
    end
    worst = check_starve_waits("two held outputs", bound);
    $write("alloc: two held outputs freed in cycles %0d and %0d: idle %0d and %0d cycles before",
           freed[0], freed[1], gap[0], gap[1]);
    $display(" the flagged heads, worst %0d cycles after the flag, bound %0d", worst, bound);
    env.check(env.starve_wait.size() == 2, "two held outputs: flagged heads not both committed");
    env.check(freed[0] == freed[1], "two held outputs: the streams did not end in the same cycle");
    env.check((gap[0] <= 1 || gap[1] <= 1) && gap[0] <= idle_bound && gap[1] <= idle_bound,
              $sformatf("two held outputs: outputs idle %0d and %0d cycles, bounds 1 and %0d",
                        gap[0], gap[1], idle_bound));
    starve_off();
    drain("two held outputs", 400);
  endtask

  // Input 1 has a flagged head of the largest size for output 2, whose channel never has that
  // much credit, while input 3 streams one-cell packets there on one cell of returns per cycle.
  // The head is no candidate, so output 2 must commit in every cycle. A one-cell flagged head of
  // input 0 then holds the output and commits within the bound of a single holder.
  task automatic test_starve_no_fit();
    int unsigned out = 2 % NUM_PORTS;
    int unsigned big = 1;
    int unsigned small_in = 0;
    int unsigned streamer = 3 % NUM_PORTS;
    int unsigned charge = pkt_units(len_t'(MAX_PKT_BYTES));
    int unsigned idle;
    int unsigned waited = 0;
    longint      first;
    longint      bound = starve_bound(0, 1, 1, 0, 0);
    longint      worst;
    quiet_knobs();
    env.knobs.return_pct = 0;
    fresh_credit(60000, 0, 60000);
    env.credit[out] = new(charge - CELL_UNITS, 0, charge - CELL_UNITS);
    env.trickle[out] = CELL_UNITS;
    env.clear_starve_log();
    for (int unsigned n = 0; n < 20; n++) begin
      stream_to(streamer, out, 1);
      step(1);
    end
    void'(env.add_unicast(big, out, 0, '0, len_t'(MAX_PKT_BYTES), 1'b0));
    env.starve_after[big][out*NUM_VLS] = 1;
    for (int unsigned n = 0; n < 200; n++) begin
      stream_to(streamer, out, 1);
      step(1);
    end
    first = env.flag_cycle[big][out*NUM_VLS] + 4;
    idle = idle_commit_cycles(out, first, env.cycle - 2);
    $display("alloc: flagged head short of credit: output %0d idle in %0d of %0d cycles",
             out, idle, env.cycle - 1 - first);
    env.check(env.starving[big][out*NUM_VLS] && env.queue[big][out*NUM_VLS].size() != 0,
              "flagged head short of credit: head left or lost its flag");
    env.check(idle == 0, $sformatf(
              "flagged head short of credit: output %0d idle in %0d cycles", out, idle));

    void'(env.add_unicast(small_in, out, 0, '0, len_t'(58), 1'b0));
    env.starve_after[small_in][out*NUM_VLS] = 1;
    while (env.queue[small_in][out*NUM_VLS].size() != 0 && waited < 400) begin
      stream_to(streamer, out, 1);
      step(1);
      waited++;
    end
    worst = check_starve_waits("flagged head short of credit", bound, big, out * NUM_VLS);
    $write("alloc: flagged head beside one short of credit: committed %0d cycles after its", worst);
    $display(" flag, bound %0d", bound);
    env.check(env.starve_wait.size() == 1,
              "flagged head short of credit: the fitting flagged head was not committed");
    starve_off();
    env.trickle[out] = 0;
    env.credit[out].pool = 60000;
    env.credit[out].cap = 60000;
    env.knobs.return_pct = 100;
    drain("flagged head short of credit", 400);
  endtask

  // Every input keeps every VL queue for output 2 three packets deep, of one to the given number
  // of cells, and a head is flagged once it has waited 16 cycles, or half as many cycles as the
  // output has queues where that is fewer. The small build's output serves each of its eight
  // queues of one-cell packets within 16 cycles, and no head would be flagged. Each flagged head
  // must commit within the bound with every input holding in turn and each hold's heads and the
  // one after it ahead of it.
  task automatic test_starve_backlog(int unsigned cycles, int unsigned longest);
    int unsigned out = 2 % NUM_PORTS;
    int unsigned flag_after = (NUM_PORTS * NUM_VLS / 2 < 16) ? NUM_PORTS * NUM_VLS / 2 : 16;
    longint      bound = starve_bound(NUM_PORTS * (NUM_VLS + 1), longest, NUM_PORTS, 0, 0);
    longint      worst;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.clear_starve_log();
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned v = 0; v < NUM_VLS; v++) env.starve_after[i][out*NUM_VLS+v] = flag_after;
    end
    for (int unsigned n = 0; n < cycles; n++) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned v = 0; v < NUM_VLS; v++) begin
          if (env.queue[i][out*NUM_VLS+v].size() < 3) begin
            void'(env.add_unicast(i, out, v, sl_t'(v), len_t'($urandom_range(
                  MIN_PKT_BYTES, longest * FLIT_BYTES)), 1'b0));
          end
        end
      end
      step(1);
    end
    worst = check_starve_waits("backlog", bound);
    $write("alloc: backlog of %0d queues on one output, packets of up to %0d cells: %0d",
           NUM_PORTS * NUM_VLS, longest, env.starve_wait.size());
    $display(" flagged heads committed, worst %0d cycles after the flag, bound %0d", worst, bound);
    env.check(env.starve_wait.size() > 0, "backlog: no flagged head committed");
    starve_off();
    drain("backlog", 4000);
  endtask

  // Every input has two flagged heads, on VL 0 and VL 1, for every output, all shown in one cycle
  // right after a reset, so that every hold pointer rests on input 0. An input holds one output at
  // most, which the allocator's own assertions check under this load. Every flagged head must
  // commit within the bound, with every other flagged head of its output ahead of it, every input
  // holding in turn and, in the worst case, every pick of its output waiting for all other holds
  // of the picked input.
  task automatic test_starve_every_output(int unsigned flits);
    int unsigned vls = (NUM_VLS < 2) ? NUM_VLS : 2;
    longint      bound = starve_bound(NUM_PORTS * vls - 1, flits, NUM_PORTS, 0,
                                      NUM_PORTS * (NUM_PORTS - 1) * hold_time(flits));
    int unsigned waited = 0;
    longint      worst;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.clear_starve_log();
    rst_n = 1'b0;
    step(2);
    env.reset_engines();
    done = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        for (int unsigned v = 0; v < vls; v++) begin
          void'(env.add_unicast(i, o, v, sl_t'(v), len_t'(flits * FLIT_BYTES), 1'b0));
          env.starve_after[i][o*NUM_VLS+v] = 0;
        end
      end
    end
    env.drive_heads();
    rst_n = 1'b1;
    while (!env.all_empty() && waited < 20000) begin
      step(1);
      waited++;
    end
    worst = check_starve_waits("flagged heads on every output", bound);
    $write("alloc: two flagged heads of every input for every output: %0d committed in %0d",
           env.starve_wait.size(), waited);
    $display(" cycles, worst %0d cycles after the flag, bound %0d", worst, bound);
    env.check(env.starve_wait.size() == NUM_PORTS * NUM_PORTS * vls, $sformatf(
              "flagged heads on every output: %0d of %0d committed while flagged",
              env.starve_wait.size(), NUM_PORTS * NUM_PORTS * vls));
    starve_off();
    drain("flagged heads on every output", 400);
  endtask

  // Claims on one output

  localparam int unsigned MC_WAIT_CYCLES = 16;
  localparam int unsigned MC_FLAG_OFFSETS[7] = '{0, 4, 8, 12, 16, 18, 20};

  // Keeps queue (o, in_vl) of input i six packets deep, on service level sl
  function automatic void stream_vl(int unsigned i, int unsigned o, int unsigned in_vl,
                                    int unsigned sl, int unsigned flits);
    while (env.queue[i][o*NUM_VLS+in_vl].size() < 6) begin
      void'(env.add_unicast(i, o, in_vl, sl_t'(sl), len_t'(flits * FLIT_BYTES), 1'b0));
    end
  endfunction

  // Commit of a multicast head that waits on outputs busy with other inputs' packets of the given
  // flits, counted from the first cycle the head shows. E registers its readiness, voq counts
  // MC_WAIT_CYCLES cycles and one more and registers the candidate, R picks the holder, the reservation reaches M1 two
  // cycles later, and each output of the mask then frees within its packet in service and its
  // pending one.
  function automatic longint mc_bound(int unsigned packet);
    return longint'(1 + MC_WAIT_CYCLES + 1 + 1 + 1 + 2 + 2 * packet);
  endfunction

  // A second multicast holder after the first commits in c: R sees the commit in the deq_o
  // register at c+1, picks the new holder at c+2, M1 applies it at c+4, and the outputs free
  // within the first holder's packet and one pending packet of another input
  function automatic longint mc_next_bound(int unsigned packet);
    return longint'(4 + 2 * packet);
  endfunction

  // W of the starvation bound with multicast copies and without S and J
  function automatic longint hold_bound(int unsigned flagged_ahead, int unsigned copies,
                                        int unsigned packet, int unsigned holders);
    return longint'((flagged_ahead + 2 + copies) * packet + holders * (packet + 5) + 1);
  endfunction

  // Cycles from the flag to the mark of a head by the lifetime in the testbench's configuration,
  // in ticks of 256 cycles: flagged at max(2, L - L/4) ticks, marked past L
  function automatic longint flag_lifetime();
    int unsigned limit = int'(env.cfg.hoq_limit);
    int unsigned flag_ticks = (limit - limit / 4 > 2) ? limit - limit / 4 : 2;
    return longint'((limit + 1 - flag_ticks) * 256);
  endfunction

  // Commit cycle of the k-th commit on output o by input i at or after cycle from, or -1
  function automatic longint commit_of(int unsigned o, int unsigned i, longint from,
                                       int unsigned k = 0);
    int unsigned seen = 0;
    foreach (env.commit_cycle[o][n]) begin
      if (env.commit_input[o][n] != i || env.commit_cycle[o][n] < from) continue;
      if (seen == k) return env.commit_cycle[o][n];
      seen++;
    end
    return -1;
  endfunction

  // Longest run of cycles from first to last, both included, without a data commit on o
  function automatic int unsigned longest_idle(int unsigned o, longint first, longint last);
    int unsigned run = 0;
    int unsigned worst = 0;
    for (longint c = first; c <= last; c++) begin
      bit found = 0;
      foreach (env.commit_cycle[o][n]) if (env.commit_cycle[o][n] == c) found = 1;
      run = found ? 0 : run + 1;
      if (run > worst) worst = run;
    end
    return worst;
  endfunction

  // Ports of the claim cases, with the reduced builds folded onto four ports
  typedef struct {
    int unsigned out;
    int unsigned other;
    int unsigned mc;
    int unsigned mc2;
    int unsigned flagged;
    int unsigned flagged2;
    int unsigned stream_out;
    int unsigned stream_other;
  } claim_ports_t;

  // Two inputs stream two-cell packets to both outputs of the multicast mask, so that the
  // outputs seldom free together
  localparam int unsigned MC_STREAM_FLITS = 2;

  function automatic void mask_streams(claim_ports_t p);
    stream_to(p.stream_out, p.out, MC_STREAM_FLITS);
    stream_to(p.stream_other, p.out, MC_STREAM_FLITS);
    stream_to(p.stream_out, p.other, MC_STREAM_FLITS);
    stream_to(p.stream_other, p.other, MC_STREAM_FLITS);
  endfunction

  function automatic claim_ports_t claim_ports();
    claim_ports_t p;
    if (NUM_PORTS >= 8) p = '{5, 2, 4, 6, 7, 6, 3, 1};
    else p = '{1, 2, 0, 3, 3, 0, 2, 1};
    return p;
  endfunction

  // VL 0 of output o starts with no credit under a cap that VL 1 never reaches. The allocator
  // must see the empty VL before any head for it shows, because tx never takes credit back.
  localparam int unsigned VL_CAP_UNITS = 1000;

  function automatic void vl0_starved(int unsigned o);
    env.credit[o] = new(60000, 0, VL_CAP_UNITS);
    env.credit[o].outstanding[0] = VL_CAP_UNITS;
  endfunction

  // Inputs 0 and 1 stream two-cell packets to output 3 on VL 0. Each input sends one packet
  // every two cycles, and under the early offer of the allocator design (Holds and the late
  // checks) an output changes source without an idle cycle when the old packet ends on time, which
  // every packet of the unit's read engines does here. So the output must carry a flit in every
  // cycle.
  task automatic test_two_cell_handover();
    localparam int unsigned WINDOW = 200;
    int unsigned out = 3 % NUM_PORTS;
    int unsigned source[2] = '{0, 1};
    longint      first;
    longint      last;
    int unsigned busy = 0;
    int unsigned packets = 0;
    int unsigned per_input[2] = '{0, 0};
    int unsigned handovers = 0;
    longint      worst_own = 0;
    longint      worst_handover = 0;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.clear_starve_log();
    for (int unsigned n = 0; n < 20; n++) begin
      foreach (source[k]) stream_vl(source[k], out, 0, 0, 2);
      step(1);
    end
    first = env.cycle + 1;
    last  = first + WINDOW - 1;
    while (env.cycle < last + 4) begin
      foreach (source[k]) stream_vl(source[k], out, 0, 0, 2);
      step(1);
    end

    // A packet taken in cycle g issues its flits in g+1 to g+flits
    for (longint c = first; c <= last; c++) begin
      bit on = 0;
      foreach (env.taken_cycle[out][k]) begin
        if (c > env.taken_cycle[out][k] &&
            c <= env.taken_cycle[out][k] + longint'(env.taken_flits[out][k])) begin
          on = 1;
        end
      end
      if (on) busy++;
    end
    for (int k = 1; k < env.taken_cycle[out].size(); k++) begin
      longint gap = env.taken_cycle[out][k] -
          (env.taken_cycle[out][k-1] + longint'(env.taken_flits[out][k-1]));
      if (env.taken_cycle[out][k] < first || env.taken_cycle[out][k] > last) continue;
      packets++;
      foreach (source[s]) if (env.taken_input[out][k] == source[s]) per_input[s]++;
      if (env.taken_input[out][k] != env.taken_input[out][k-1]) begin
        handovers++;
        if (gap > worst_handover) worst_handover = gap;
      end else if (gap > worst_own) begin
        worst_own = gap;
      end
    end
    $write("alloc: two-cell packets of two inputs on one output: busy %0d of %0d cycles (%0.3f),",
           busy, WINDOW, real'(busy) / real'(WINDOW));
    $display(" %0d and %0d packets, %0d handovers, idle at most %0d at a handover and %0d inside",
             per_input[0], per_input[1], handovers, worst_handover, worst_own);
    env.check(busy == WINDOW, $sformatf(
              "two-cell handover: output %0d busy in %0d of %0d cycles", out, busy, WINDOW));
    env.check(worst_handover == 0 && worst_own == 0, $sformatf(
              "two-cell handover: %0d idle cycles at a handover, %0d between one input's packets",
              worst_handover, worst_own));
    env.check(per_input[0] != 0 && per_input[1] != 0, "two-cell handover: an input never served");
    drain("two-cell handover", 200);
  endtask

  // Input 0 queues a one-cell packet A and the largest packet B for output 5, and the channel
  // has credit for exactly both. Input 1 offers one-cell heads for output 5 from the given number
  // of cycles after A shows. A commits alone, and B is the next entry judged to fit behind it,
  // so B commits in the next cycle while input 0's pending A holds the output. Once B is
  // debited, one cell comes back per cycle, and input 1 may take the output only as B ends.
  task automatic long_after_short_case(int unsigned offset);
    int unsigned out = 5 % NUM_PORTS;
    int unsigned source = 0;
    int unsigned other = 1;
    int unsigned q = out * NUM_VLS;
    int unsigned charge = pkt_units(len_t'(58)) + pkt_units(len_t'(MAX_PKT_BYTES));
    int unsigned cell_a;
    int unsigned cell_b;
    int unsigned pops;
    int unsigned taken_a = 0;
    int unsigned taken_b = 0;
    int unsigned between = 0;
    int unsigned early = 0;
    int unsigned waited = 0;
    longint      shown;
    longint      commit_a;
    longint      commit_b;
    longint      b_end = -1;
    quiet_knobs();
    fresh_credit(60000, 0, 60000);
    env.credit[out] = new(charge, 0, charge);
    env.clear_starve_log();
    pops = env.queue_pops[source][q];
    void'(env.add_unicast(source, out, 0, '0, len_t'(58), 1'b0));
    void'(env.add_unicast(source, out, 0, '0, len_t'(MAX_PKT_BYTES), 1'b0));
    cell_a = int'(env.queue[source][q][0].hcell);
    cell_b = int'(env.queue[source][q][1].hcell);
    shown  = env.cycle + 1;
    while (waited < 200) begin
      if (waited >= offset) feed_queue(other, out, 0, 0);
      step(1);
      waited++;
      if (env.queue_pops[source][q] == pops + 2) env.trickle[out] = CELL_UNITS;
      foreach (env.taken_cycle[out][k]) begin
        if (env.taken_input[out][k] == source && env.taken_cell[out][k] == cell_b) begin
          b_end = env.taken_cycle[out][k] + longint'(env.taken_flits[out][k]);
        end
      end
      if (b_end >= 0 && env.cycle > b_end + 8) break;
    end
    commit_a = commit_of(out, source, shown, 0);
    commit_b = commit_of(out, source, shown, 1);
    foreach (env.commit_cycle[out][k]) begin
      if (env.commit_input[out][k] != source && commit_a >= 0 && commit_b >= 0 &&
          env.commit_cycle[out][k] > commit_a && env.commit_cycle[out][k] < commit_b) begin
        between++;
      end
    end
    foreach (env.taken_cycle[out][k]) begin
      if (env.taken_input[out][k] == source && env.taken_cell[out][k] == cell_a) taken_a++;
      if (env.taken_input[out][k] == source && env.taken_cell[out][k] == cell_b) taken_b++;
      if (env.taken_input[out][k] == other && (b_end < 0 || env.taken_cycle[out][k] < b_end)) begin
        early++;
      end
    end
    $write("alloc: one cell then the largest packet on exact credit, other input %0d cycles",
           offset);
    $display(" later: commits %0d and %0d cycles after A shows, %0d between, %0d grants during B",
             commit_a - shown, commit_b - shown, between, early);
    env.check(commit_a >= 0 && commit_b == commit_a + 1, $sformatf(
              "long after short: A committed at %0d and B at %0d", commit_a, commit_b));
    env.check(between == 0, $sformatf(
              "long after short: %0d commits of other inputs between A and B", between));
    env.check(early == 0, $sformatf(
              "long after short: input %0d granted %0d times while B was pending or in service",
              other, early));
    env.check(taken_a == 1 && taken_b == 1 && env.queue_pops[source][q] == pops + 2, $sformatf(
              "long after short: A granted %0d times, B %0d times, %0d dequeues", taken_a,
              taken_b, env.queue_pops[source][q] - pops));
    drain("long after short", 400);
    env.trickle[out] = 0;
    env.credit[out] = new(60000, 0, 60000);
  endtask

  // Output 2 has VL 0 heads of inputs 0 and 1 whose VL has no credit for the whole case, and
  // one-cell VL 1 packets from the given number of inputs with ample credit. From one input
  // VL 1 must commit in every cycle (an input keeps its own pace). From two, a handover costs
  // one idle cycle, so the output commits in runs with one idle cycle between the runs of
  // different inputs. The stream and waiting input example of the allocator design has runs
  // of two commits, so at least two thirds of the cycles commit.
  task automatic vl_beside_blocked_case(int unsigned sources);
    localparam int unsigned WINDOW = 200;
    int unsigned out = 2 % NUM_PORTS;
    int unsigned feeder[2] = '{2 % NUM_PORTS, 3 % NUM_PORTS};
    longint      first;
    longint      last;
    int unsigned commits = 0;
    int unsigned wrong_vl = 0;
    int unsigned long_idle = 0;
    int unsigned idle_in_run = 0;
    int unsigned idle = 0;
    longint      prev_cycle = -1;
    int          prev_input = -1;
    quiet_knobs();
    fresh_credit(60000, 0, 60000);
    vl0_starved(out);
    step(4);
    env.clear_starve_log();
    env.sl2vl = '0;
    for (int unsigned b = 0; b < 2; b++) env.sl2vl[b][out][1] = vl_t'(1);
    void'(env.add_unicast(0, out, 0, '0, len_t'(58), 1'b0));
    void'(env.add_unicast(1, out, 0, '0, len_t'(2 * FLIT_BYTES), 1'b0));
    for (int unsigned n = 0; n < 20 + WINDOW + 4; n++) begin
      for (int unsigned k = 0; k < sources; k++) stream_vl(feeder[k], out, 1, 1, 1);
      step(1);
      env.credit[out].give_back(1, VL_CAP_UNITS);
      if (n == 19) first = env.cycle;
    end
    last = first + WINDOW - 1;
    foreach (env.commit_cycle[out][k]) begin
      longint c = env.commit_cycle[out][k];
      if (c < first || c > last) continue;
      commits++;
      if (env.commit_vl[out][k] != 1) wrong_vl++;
      if (prev_cycle >= 0 && c > prev_cycle + 1) begin
        idle += int'(c - prev_cycle - 1);
        if (c > prev_cycle + 2) long_idle++;
        if (int'(env.commit_input[out][k]) == prev_input) idle_in_run++;
      end
      prev_cycle = c;
      prev_input = int'(env.commit_input[out][k]);
    end
    $display("alloc: VL 1 from %0d input(s) beside VL 0 heads without credit: %0d commits in %0d",
             sources, commits, WINDOW);
    env.check(wrong_vl == 0, $sformatf("VL beside blocked: %0d commits on VL 0", wrong_vl));
    if (sources == 1) begin
      env.check(commits == WINDOW, $sformatf(
                "VL beside blocked: one input made %0d VL 1 commits in %0d cycles", commits,
                WINDOW));
    end else begin
      env.check(commits >= 2 * WINDOW / 3 - 1, $sformatf(
                "VL beside blocked: two inputs made %0d VL 1 commits in %0d cycles, expected %0d",
                commits, WINDOW, 2 * WINDOW / 3 - 1));
      env.check(long_idle == 0 && idle_in_run == 0, $sformatf(
                "VL beside blocked: %0d gaps over one cycle, %0d gaps inside one input's run",
                long_idle, idle_in_run));
    end

    env.credit[out].give_back(0, VL_CAP_UNITS);
    env.credit[out].cap = 60000;
    drain("VL beside blocked", 400);
    env.sl2vl = '0;
    env.credit[out] = new(60000, 0, 60000);
  endtask

  // Multicast head of input 4 for outputs 5 and 2, and a flagged one-cell head of input 7 for
  // output 5 that shows, flagged, the given number of cycles after the multicast. The multicast
  // goes first and keeps its own bound, and the flagged head is bounded with the multicast copy
  // counted in M.
  task automatic mc_and_hold_case(int unsigned offset);
    claim_ports_t p = claim_ports();
    int unsigned  q = p.out * NUM_VLS;
    int unsigned  waited = 0;
    int unsigned  idle;
    longint       shown;
    longint       mc_at;
    longint       hold_at;
    longint       flag;
    longint       bound_h = hold_bound(0, 1, MC_STREAM_FLITS, 1);
    longint       bound_m = mc_bound(MC_STREAM_FLITS);
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.clear_starve_log();
    for (int unsigned n = 0; n < 20; n++) begin
      mask_streams(p);
      step(1);
    end
    void'(env.add_multicast(p.mc, (pmask_t'(1) << p.out) | (pmask_t'(1) << p.other), 0, '0,
                            len_t'(58), 1'b0));
    shown = env.cycle + 1;
    while ((env.queue[p.mc][MCQ_BASE].size() != 0 || env.queue[p.flagged][q].size() != 0 ||
            waited <= offset) && waited < 400) begin
      if (waited == offset) begin
        void'(env.add_unicast(p.flagged, p.out, 0, '0, len_t'(58), 1'b0));
        env.starve_after[p.flagged][q] = 0;
      end
      mask_streams(p);
      step(1);
      waited++;
    end
    flag = env.flag_cycle[p.flagged][q];
    mc_at = commit_of(p.out, p.mc, shown);
    hold_at = commit_of(p.out, p.flagged, flag);
    idle = longest_idle(p.out, (flag > shown) ? flag : shown,
                        ((mc_at < hold_at) ? mc_at : hold_at) - 1);
    void'(check_starve_waits("multicast and hold", bound_h));
    $write("alloc: multicast and output hold, flag %0d cycles after the multicast: multicast",
           offset);
    $display(" after %0d (bound %0d), flagged head %0d after its flag (bound %0d), idle run %0d",
             mc_at - shown, bound_m, hold_at - flag, bound_h, idle);
    env.check(mc_at >= 0 && mc_at - shown <= bound_m, $sformatf(
              "multicast and hold: multicast committed %0d cycles after it showed, bound %0d",
              mc_at - shown, bound_m));
    env.check(hold_at >= 0 && env.starve_wait.size() == 1, "multicast and hold: flagged head lost");
    env.check(idle <= ((bound_h < bound_m) ? bound_h : bound_m), $sformatf(
              "multicast and hold: output %0d idle %0d cycles with both heads waiting", p.out,
              idle));
    starve_off();
    drain("multicast and hold", 400);
  endtask

  // Flagged one-cell heads of two inputs for output 5, flagged in the same cycle, while input 3
  // streams one-cell packets there. Each holds in turn, so each is bounded with two holders and
  // the other's head ahead of it.
  task automatic test_two_holds();
    claim_ports_t p = claim_ports();
    int unsigned  q = p.out * NUM_VLS;
    int unsigned  waited = 0;
    longint       bound = hold_bound(1, 0, 1, 2);
    longint       worst;
    longint       first_at;
    longint       idle;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.clear_starve_log();
    for (int unsigned n = 0; n < 20; n++) begin
      stream_to(p.stream_out, p.out, 1);
      step(1);
    end
    void'(env.add_unicast(p.flagged, p.out, 0, '0, len_t'(58), 1'b0));
    void'(env.add_unicast(p.flagged2, p.out, 0, '0, len_t'(58), 1'b0));
    env.starve_after[p.flagged][q]  = 1;
    env.starve_after[p.flagged2][q] = 1;
    while ((env.queue[p.flagged][q].size() != 0 || env.queue[p.flagged2][q].size() != 0) &&
           waited < 400) begin
      stream_to(p.stream_out, p.out, 1);
      step(1);
      waited++;
    end
    first_at = commit_of(p.out, p.flagged, env.flag_cycle[p.flagged][q]);
    if (commit_of(p.out, p.flagged2, env.flag_cycle[p.flagged][q]) < first_at) begin
      first_at = commit_of(p.out, p.flagged2, env.flag_cycle[p.flagged][q]);
    end
    idle = longest_idle(p.out, env.flag_cycle[p.flagged][q], first_at - 1);
    worst = check_starve_waits("two holds", bound);
    $display("alloc: two flagged heads of two inputs on one output: worst %0d cycles (bound %0d)",
             worst, bound);
    env.check(env.starve_wait.size() == 2, "two holds: flagged heads not both committed");
    env.check(idle <= bound, $sformatf(
              "two holds: output %0d idle %0d cycles with both heads waiting", p.out, idle));
    starve_off();
    drain("two holds", 400);
  endtask

  // Two multicast heads of inputs 4 and 6 for outputs 5 and 2, shown together. One holds the
  // reservation at a time, so the second is bounded from the first one's commit.
  task automatic test_two_reservations();
    claim_ports_t p = claim_ports();
    pmask_t       mask = (pmask_t'(1) << p.out) | (pmask_t'(1) << p.other);
    int unsigned  waited = 0;
    longint       shown;
    longint       at[2];
    longint       first_at;
    longint       second_at;
    int unsigned  idle;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.clear_starve_log();
    for (int unsigned n = 0; n < 20; n++) begin
      mask_streams(p);
      step(1);
    end
    void'(env.add_multicast(p.mc, mask, 0, '0, len_t'(58), 1'b0));
    void'(env.add_multicast(p.mc2, mask, 0, '0, len_t'(58), 1'b0));
    shown = env.cycle + 1;
    while ((env.queue[p.mc][MCQ_BASE].size() != 0 || env.queue[p.mc2][MCQ_BASE].size() != 0) &&
           waited < 400) begin
      mask_streams(p);
      step(1);
      waited++;
    end
    at[0] = commit_of(p.out, p.mc, shown);
    at[1] = commit_of(p.out, p.mc2, shown);
    first_at  = (at[0] < at[1]) ? at[0] : at[1];
    second_at = (at[0] < at[1]) ? at[1] : at[0];
    idle = longest_idle(p.out, shown, second_at - 1);
    $write("alloc: two multicast reservations on one output: after %0d and %0d cycles",
           first_at - shown, second_at - shown);
    $display(" (bounds %0d and %0d after the first), idle run %0d", mc_bound(MC_STREAM_FLITS),
             mc_next_bound(MC_STREAM_FLITS), idle);
    env.check(first_at >= 0 && first_at - shown <= mc_bound(MC_STREAM_FLITS), $sformatf(
              "two reservations: first committed %0d cycles after showing, bound %0d",
              first_at - shown, mc_bound(MC_STREAM_FLITS)));
    env.check(second_at - first_at <= mc_next_bound(MC_STREAM_FLITS), $sformatf(
              "two reservations: second committed %0d cycles after the first, bound %0d",
              second_at - first_at, mc_next_bound(MC_STREAM_FLITS)));
    env.check(idle <= mc_bound(MC_STREAM_FLITS), $sformatf(
              "two reservations: output %0d idle %0d cycles with both heads waiting", p.out,
              idle));
    drain("two reservations", 400);
  endtask

  localparam int unsigned BLOCKER_FLITS = 8;

  // Input 1's flagged one-cell head for output 2 commits, and input 0's head there is flagged
  // the given number of cycles after input 1's, while input 3 streams one-cell packets to the
  // output. A hold that ends and its next holder are decided in the same cycle, and R reads the
  // flags one cycle after drop raises them, so when the second flag shows by the cycle of the
  // first flagged commit, no unflagged packet may commit between the two flagged commits. A later
  // flag reaches M1 at most four cycles after it shows.
  task automatic between_holds_case(int unsigned offset);
    int unsigned out = 2 % NUM_PORTS;
    int unsigned head_in[2] = '{1, 0};
    int unsigned streamer = 3 % NUM_PORTS;
    int unsigned blocker = 2 % NUM_PORTS;
    int unsigned q = out * NUM_VLS;
    int unsigned waited = 0;
    int unsigned unflagged = 0;
    longint      at[2];
    longint      flag[2];
    longint      first_at;
    longint      second_at;
    longint      second_flag;
    longint      from;
    longint      bound = hold_bound(1, 0, 1, 2);
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.clear_starve_log();
    for (int unsigned n = 0; n < 20; n++) begin
      stream_to(streamer, out, 1);
      step(1);
    end

    // The output takes an unflagged one-cell head within two cycles, before its flag. Input 2's
    // long packet keeps it busy while the heads show, so that their flags come first.
    void'(env.add_unicast(blocker, out, 0, '0, len_t'(BLOCKER_FLITS * FLIT_BYTES), 1'b0));
    while (env.queue[blocker][q].size() != 0 && waited < 100) begin
      stream_to(streamer, out, 1);
      step(1);
      waited++;
    end
    env.check(env.queue[blocker][q].size() == 0, "between two holds: long packet not committed");
    waited = 0;
    foreach (head_in[k]) begin
      void'(env.add_unicast(head_in[k], out, 0, '0, len_t'(58), 1'b0));
      env.flag_cycle[head_in[k]][q] = -1;
    end
    env.starve_after[head_in[0]][q] = 1;
    env.starve_after[head_in[1]][q] = 1 + int'(offset);
    while ((env.queue[head_in[0]][q].size() != 0 || env.queue[head_in[1]][q].size() != 0) &&
           waited < 400) begin
      stream_to(streamer, out, 1);
      step(1);
      waited++;
    end
    foreach (head_in[k]) begin
      flag[k] = env.flag_cycle[head_in[k]][q];
      at[k] = commit_of(out, head_in[k], flag[k]);
      env.check(flag[k] >= 0, $sformatf(
                "between two holds: input %0d committed before its flag", head_in[k]));
    end
    first_at = (at[0] < at[1]) ? at[0] : at[1];
    second_at = (at[0] < at[1]) ? at[1] : at[0];
    second_flag = (at[0] < at[1]) ? flag[1] : flag[0];

    // A commit within a cycle of the flag went through the ordinary rounds, before any hold
    env.check(at[0] >= flag[0] + 2, $sformatf(
              "between two holds: input %0d committed %0d cycles after its flag, before its hold",
              head_in[0], at[0] - flag[0]));
    from = (second_flag <= first_at) ? first_at + 1 : second_flag + 4;
    foreach (env.commit_cycle[out][k]) begin
      if (env.commit_cycle[out][k] >= from && env.commit_cycle[out][k] < second_at &&
          !env.commit_flagged[out][k]) begin
        unflagged++;
      end
    end
    void'(check_starve_waits("between two holds", bound));
    $write("alloc: between two holds, second flag %0d cycles after the first flagged commit:",
           second_flag - first_at);
    $display(" commits %0d cycles apart, %0d unflagged commits between", second_at - first_at,
             unflagged);
    env.check(env.starve_wait.size() == 2, "between two holds: flagged heads not both committed");
    env.check(unflagged == 0, $sformatf(
              "between two holds: %0d unflagged commits on output %0d from cycle %0d to %0d",
              unflagged, out, from, second_at));
    starve_off();
    drain("between two holds", 400);
  endtask

  // End of a credit hold case: flags off, queues drained and the output's receiver back to ample
  // credit
  task automatic credit_hold_done(string name, int unsigned out);
    starve_off();
    drain(name, 400);
    env.cfg.hoq_limit = '0;
    env.sl2vl = '0;
    env.credit[out] = new(60000, 0, 60000);
  endtask

  // Output 5 gets back one unit of VL 0 credit every second cycle, as tx would show it, and
  // inputs 0 to 2 stream one-cell packets to it on VL 0, which take every return. Input 7's
  // 10-unit head for it is flagged. With partner 1 a multicast head of input 4 for outputs 5 and
  // 2 on VL 1 of output 5 joins, and with partner 2 a flagged one-cell head of input 6 on VL 1,
  // both with ample credit. With partner 3 input 6 has a second flagged 10-unit head on VL 0. The
  // short heads must commit within their lifetime when short_judged is set, and the partners of
  // ample credit within their own bound.
  task automatic credit_hold_case(int unsigned partner, bit short_judged);
    int unsigned out = 5 % NUM_PORTS;
    int unsigned other = 2 % NUM_PORTS;
    int unsigned short_in = (NUM_PORTS >= 8) ? 7 : 3;
    int unsigned partner_in = (NUM_PORTS >= 8) ? ((partner == 1) ? 4 : 6) : 2;
    int unsigned streams = (NUM_PORTS >= 8 || partner == 0) ? 3 : 2;
    int unsigned q = out * NUM_VLS;
    int unsigned partner_q;
    longint      lifetime;
    longint      flag;
    longint      shown = -1;
    longint      short_at;
    longint      partner_at;
    longint      partner_bound;
    longint      waited = 0;
    pmask_t      mask;
    quiet_knobs();
    fresh_credit(60000, 0, 60000);
    vl0_starved(out);
    step(4);
    env.clear_starve_log();
    env.cfg.hoq_limit = 16'd4;
    lifetime = flag_lifetime();
    env.sl2vl = '0;
    for (int unsigned b = 0; b < 2; b++) env.sl2vl[b][out][1] = vl_t'(1);
    if (NUM_PORTS < 8) other = 3;
    mask = (pmask_t'(1) << out) | (pmask_t'(1) << other);
    partner_q = (partner == 1) ? MCQ_BASE + 1 : (partner == 2) ? q + 1 : q;
    void'(env.add_unicast(short_in, out, 0, '0, len_t'(10 * CREDIT_BYTES), 1'b0));
    env.starve_after[short_in][q] = 1;
    // The partner shows 20 cycles in, and the case runs until it has left as well
    while ((env.queue[short_in][q].size() != 0 ||
            (partner != 0 && (waited <= 20 || env.queue[partner_in][partner_q].size() != 0))) &&
           waited < lifetime + 60) begin
      for (int unsigned i = 0; i < streams; i++) stream_to(i, out, 1);
      if (partner != 0 && waited == 20) begin
        if (partner == 1) begin
          void'(env.add_multicast(partner_in, mask, 1, sl_t'(1), len_t'(58), 1'b0));
        end else if (partner == 2) begin
          void'(env.add_unicast(partner_in, out, 1, sl_t'(1), len_t'(58), 1'b0));
        end else begin
          void'(env.add_unicast(partner_in, out, 0, '0, len_t'(10 * CREDIT_BYTES), 1'b0));
        end
        if (partner != 1) env.starve_after[partner_in][partner_q] = 1;
        shown = env.cycle + 1;
      end
      step(1);
      waited++;
      if (env.cycle % 2 == 0) env.credit[out].give_back(0, 1);
      env.credit[out].give_back(1, VL_CAP_UNITS);
    end
    flag = env.flag_cycle[short_in][q];
    short_at = commit_of(out, short_in, flag);
    $write("alloc: flagged 10-unit head among one-cell streams on one unit per two cycles");
    if (short_at >= 0) $write(": committed %0d cycles after its flag", short_at - flag);
    else $write(": not committed %0d cycles after its flag", env.cycle - flag);
    $display(", lifetime %0d%s", lifetime,
             (partner == 1) ? ", multicast beside it" : (partner == 2) ? ", hold beside it" :
             (partner == 3) ? ", a second short head beside it" : "");
    if (short_judged) begin
      env.check(short_at >= 0 && short_at - flag <= lifetime, $sformatf(
                "credit hold: flagged head short of credit not committed within its lifetime %0d",
                lifetime));
    end
    if (partner == 3) begin
      flag = env.flag_cycle[partner_in][partner_q];
      partner_at = commit_of(out, partner_in, flag);
      $display("alloc:   second short head %s %0d cycles after its flag",
               (partner_at >= 0) ? "committed" : "not committed",
               (partner_at >= 0) ? partner_at - flag : env.cycle - flag);
      if (short_judged) begin
        env.check(partner_at >= 0 && partner_at - flag <= lifetime, $sformatf(
                  "credit hold: second flagged head short of credit not committed within %0d",
                  lifetime));
      end
    end else if (partner != 0) begin
      partner_at = commit_of(out, partner_in, shown);
      if (partner == 1) begin
        partner_bound = mc_bound(1);
      end else begin
        partner_bound = hold_bound(0, 0, 1, 1);
        shown = env.flag_cycle[partner_in][partner_q];
      end
      $display("alloc:   partner committed %0d cycles after %s, bound %0d", partner_at - shown,
               (partner == 1) ? "it showed" : "its flag", partner_bound);
      env.check(partner_at >= 0 && partner_at - shown <= partner_bound, $sformatf(
                "credit hold: %s beside the short head committed after %0d cycles, bound %0d",
                (partner == 1) ? "multicast" : "flagged head", partner_at - shown,
                partner_bound));
    end

    env.credit[out].give_back(0, VL_CAP_UNITS);
    env.credit[out].cap = 60000;
    credit_hold_done("credit hold", out);
  endtask

  // Output 5 has VL 0 over its one-cell reserve with 6 units of the pool free and VL 1's reserve
  // untouched, and input 7's flagged 10-unit head on VL 0 waits on the pool. Once it is flagged,
  // inputs 0 and 1 each bring a one-cell VL 1 head, and no VL 1 unit comes back until the flagged
  // head has committed. While it waits, VL 1 may take only its own reserve, so one of the two
  // commits before the flagged head and the other after it.
  task automatic credit_hold_two_vl_case();
    int unsigned out = 5 % NUM_PORTS;
    int unsigned short_in = (NUM_PORTS >= 8) ? 7 : 3;
    int unsigned q = out * NUM_VLS;
    int unsigned over = 40;
    longint      lifetime;
    longint      flag;
    longint      shown;
    longint      short_at;
    longint      vl1_at[2];
    longint      waited = 0;
    int unsigned early = 0;
    quiet_knobs();
    env.credit[out] = new(over + 2 * (NUM_VLS - 1) + 6, CELL_UNITS, 60000);
    env.credit[out].outstanding[0] = over;
    step(4);
    env.clear_starve_log();
    env.cfg.hoq_limit = 16'd4;
    lifetime = flag_lifetime();
    env.sl2vl = '0;
    for (int unsigned b = 0; b < 2; b++) env.sl2vl[b][out][1] = vl_t'(1);
    void'(env.add_unicast(short_in, out, 0, '0, len_t'(10 * CREDIT_BYTES), 1'b0));
    env.starve_after[short_in][q] = 1;
    while (!env.starving[short_in][q] && waited < 100) begin
      step(1);
      waited++;
    end
    flag = env.flag_cycle[short_in][q];
    step(10);
    for (int unsigned i = 0; i < 2; i++) begin
      void'(env.add_unicast(i, out, 1, sl_t'(1), len_t'(58), 1'b0));
    end
    shown = env.cycle;
    step(20);
    waited = 0;
    while (env.queue[short_in][q].size() != 0 && waited < lifetime + 60) begin
      step(1);
      waited++;
      if (env.cycle % 2 == 0) env.credit[out].give_back(0, 1);
    end
    short_at = commit_of(out, short_in, flag);
    env.credit[out].give_back(0, over);
    env.credit[out].give_back(1, 2 * CELL_UNITS);
    step(40);
    env.credit[out].give_back(1, 2 * CELL_UNITS);
    for (int unsigned i = 0; i < 2; i++) begin
      vl1_at[i] = commit_of(out, i, shown);
      if (vl1_at[i] >= 0 && (short_at < 0 || vl1_at[i] < short_at)) early++;
    end
    $display("alloc: flagged head on the pool beside two one-cell heads on another VL: %s %0d cycles after its flag, %0d of the two before it",
             (short_at >= 0) ? "committed" : "not committed",
             (short_at >= 0) ? short_at - flag : env.cycle - flag, early);
    env.check(short_at >= 0 && short_at - flag <= lifetime, $sformatf(
              "credit hold, two VLs: flagged head not committed within its lifetime %0d",
              lifetime));
    env.check(early == 1, $sformatf(
              "credit hold, two VLs: %0d one-cell heads of VL 1 committed while the flagged head waited on the pool, expected exactly the one that its reserve covers",
              early));
    env.check(vl1_at[0] >= 0 && vl1_at[1] >= 0,
              "credit hold, two VLs: a one-cell VL 1 head never committed");

    credit_hold_done("credit hold, two VLs", out);
  endtask

  // Output out's receiver keeps one cell of reserve per VL, VL 1 is over its reserve and the pool
  // has two cells left, so VL 1's figure is two cells, and its room under a credit hold on VL 0 is
  // zero. Input short_in's flagged 10-unit VL 0 head is short. In the cycle its claim is taken,
  // input s gets a one-cell VL 1 head, which its request stage judges against the plain figure
  // before the bar. The head commits on that figure, and its debit must reach tx while tx still
  // sends the plain figure.
  task automatic credit_hold_start_case();
    int unsigned out = 5 % NUM_PORTS;
    int unsigned short_in = (NUM_PORTS >= 8) ? 7 : 3;
    int unsigned s = 0;
    int unsigned q = out * NUM_VLS;
    int unsigned waited = 0;
    longint      taken = -1;
    longint      vl1_at;
    quiet_knobs();
    fresh_credit(60000, 0, 60000);
    env.credit[out] = new((NUM_VLS + 1) * CELL_UNITS + 10, CELL_UNITS, 60000);
    env.credit[out].outstanding[1] = 10;
    env.sl2vl = '0;
    for (int unsigned b = 0; b < 2; b++) env.sl2vl[b][out][1] = vl_t'(1);
    step(4);
    env.clear_starve_log();
    env.cfg.hoq_limit = 16'd4;
    void'(env.add_unicast(short_in, out, 0, '0, len_t'(10 * CREDIT_BYTES), 1'b0));
    env.starve_after[short_in][q] = 1;
    while (taken < 0 && waited < 100) begin
      step(1);
      waited++;
      if (claim[out].valid) begin
        taken = env.cycle;
        void'(env.add_unicast(s, out, 1, sl_t'(1), len_t'(58), 1'b0));
      end
    end
    step(20);
    vl1_at = (taken >= 0) ? commit_of(out, s, taken) : -1;
    $display("alloc: credit hold start: the VL 1 head judged before the bar committed %0d cycles after the claim",
             vl1_at - taken);
    env.check(taken >= 0, "credit hold start: the short head's claim was not taken");
    env.check(vl1_at >= 0 && vl1_at <= taken + 3, $sformatf(
              "credit hold start: the VL 1 head committed at %0d, not on its plain figure after %0d",
              vl1_at, taken));

    env.credit[out].pool = 60000;
    credit_hold_done("credit hold start", out);
  endtask

  // Input short_in holds output out for a flagged 10-unit VL 0 head that gets no credit back, so
  // the claim turns into a credit hold and stands. The same input and every other input then show
  // a flagged one-cell head for output other, which has ample credit. An output whose pick holds a
  // credit hold elsewhere must not wait for it, so the other inputs' heads commit within the bound
  // of their own holds, with one packet ahead of each (design review, CH4).
  task automatic credit_hold_elsewhere_case();
    int unsigned out = 5 % NUM_PORTS;
    int unsigned other = (NUM_PORTS >= 8) ? 9 : (out + 1) % NUM_PORTS;
    int unsigned short_in = (NUM_PORTS >= 8) ? 3 : NUM_PORTS - 1;
    int unsigned q = out * NUM_VLS;
    int unsigned oq = other * NUM_VLS;
    int unsigned waited = 0;
    int unsigned late = 0;
    longint      bound = hold_bound(1, 0, 1, NUM_PORTS);
    longint      worst = 0;
    quiet_knobs();
    fresh_credit(60000, 0, 60000);
    // The pool holds exactly the short head, and VL 1 keeps all of it but three cells
    env.credit[out] = new(pkt_units(len_t'(10 * CREDIT_BYTES)), 0, 60000);
    env.credit[out].outstanding[1] = pkt_units(len_t'(10 * CREDIT_BYTES)) - 3 * CELL_UNITS;
    step(4);
    env.clear_starve_log();
    env.cfg.hoq_limit = 16'd4;
    void'(env.add_unicast(short_in, out, 0, '0, len_t'(10 * CREDIT_BYTES), 1'b0));
    env.starve_after[short_in][q] = 1;
    while (!(claim[out].valid && claim[out].credit) && waited < 60) begin
      step(1);
      waited++;
    end
    env.check(claim[out].valid && claim[out].credit && int'(claim[out].port) == short_in,
              "credit hold elsewhere: the short head's claim did not become a credit hold");
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      if (i == out) continue;
      void'(env.add_unicast(i, other, 0, '0, len_t'(58), 1'b0));
      env.starve_after[i][oq] = 1;
    end
    waited = 0;
    while (waited < 200) begin
      step(1);
      waited++;
    end
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      longint at;
      if (i == out || i == short_in) continue;
      at = commit_of(other, i, env.flag_cycle[i][oq]);
      if (at < 0 || at - env.flag_cycle[i][oq] > bound) late++;
      if (at >= 0 && at - env.flag_cycle[i][oq] > worst) worst = at - env.flag_cycle[i][oq];
    end
    $display(
        "alloc: flagged heads beside an input with a credit hold elsewhere: worst %0d cycles after the flag, bound %0d, %0d late",
        worst, bound, late);
    env.check(late == 0, $sformatf(
              "credit hold elsewhere: %0d flagged heads for output %0d not committed within %0d",
              late,
              other,
              bound
              ));
    env.check(env.queue[short_in][q].size() != 0,
              "credit hold elsewhere: the short head left without credit");

    env.credit[out].pool = 60000;
    starve_off();
    drain("credit hold elsewhere", 400);
    env.cfg.hoq_limit = '0;
    env.credit[out]   = new(60000, 0, 60000);
  endtask

  // Output out gets one unit back every second cycle on VL 0, which is at its cap. Inputs a and b
  // each have a flagged 10-unit VL 0 head for it, and once a's claim is a credit hold, input m
  // shows a one-cell multicast for out and other whose copies are on VL 0. The multicast has
  // waited its 16 cycles by the time a's head commits, so it takes the reservation ahead of b's
  // credit hold, and it must commit before b's head (design review, CH3 and CH5).
  task automatic credit_hold_multicast_case();
    int unsigned out = 5 % NUM_PORTS;
    int unsigned other = 2 % NUM_PORTS;
    int unsigned a = (NUM_PORTS >= 8) ? 7 : 3;
    int unsigned b = (NUM_PORTS >= 8) ? 6 : 2;
    int unsigned m = (NUM_PORTS >= 8) ? 4 : 0;
    int unsigned q = out * NUM_VLS;
    int unsigned waited = 0;
    longint      lifetime;
    longint      shown = -1;
    longint      a_at;
    longint      b_at;
    longint      m_at;
    pmask_t      mask;
    if (NUM_PORTS < 8) other = 3;
    mask = (pmask_t'(1) << out) | (pmask_t'(1) << other);
    quiet_knobs();
    fresh_credit(60000, 0, 60000);
    vl0_starved(out);
    step(4);
    env.clear_starve_log();
    env.cfg.hoq_limit = 16'd4;
    lifetime = flag_lifetime();
    void'(env.add_unicast(a, out, 0, '0, len_t'(10 * CREDIT_BYTES), 1'b0));
    void'(env.add_unicast(b, out, 0, '0, len_t'(10 * CREDIT_BYTES), 1'b0));
    env.starve_after[a][q] = 1;
    env.starve_after[b][q] = 1;
    while ((env.queue[a][q].size() != 0 || env.queue[b][q].size() != 0 ||
            shown < 0 || env.queue[m][MCQ_BASE].size() != 0) && waited < lifetime + 60) begin
      if (shown < 0 && claim[out].valid && claim[out].credit) begin
        void'(env.add_multicast(m, mask, 0, '0, len_t'(58), 1'b0));
        shown = env.cycle + 1;
      end
      step(1);
      waited++;
      if (env.cycle % 2 == 0) env.credit[out].give_back(0, 1);
    end
    a_at = commit_of(out, a, 0);
    b_at = commit_of(out, b, 0);
    m_at = (shown >= 0) ? commit_of(out, m, shown) : -1;
    $display(
        "alloc: multicast beside two credit holds: heads committed %0d and %0d cycles after the first flag, multicast %0d cycles after it showed",
        a_at - env.flag_cycle[a][q], b_at - env.flag_cycle[a][q], m_at - shown);
    env.check(shown >= 0 && m_at >= 0 && m_at - shown <= lifetime,
              "credit hold and multicast: the multicast was not committed within its lifetime");
    env.check(
        a_at >= 0 && b_at >= 0 && a_at - env.flag_cycle[a][q] <= lifetime &&
              b_at - env.flag_cycle[b][q] <= lifetime,
        "credit hold and multicast: a flagged head was not committed within its lifetime");
    env.check(m_at >= 0 && b_at >= 0 && (a_at < b_at ? m_at < b_at : m_at < a_at), $sformatf(
              "credit hold and multicast: multicast at %0d behind both flagged heads (%0d, %0d)",
              m_at,
              a_at,
              b_at
              ));

    env.credit[out].give_back(0, VL_CAP_UNITS);
    env.credit[out].cap = 60000;
    starve_off();
    drain("credit hold and multicast", 400);
    env.cfg.hoq_limit = '0;
    env.credit[out]   = new(60000, 0, 60000);
  endtask

  // Output out's receiver keeps a reserve of four cells on every VL and a pool that leaves VL 0
  // exactly the charge of input short_in's flagged head, and VL 0 starts with all of it out. Inputs
  // 0 to NUM_VLS - 2 each stream one-cell packets to out on their own VL 1 to NUM_VLS - 1, whose
  // credit comes back in the next cycle, so out carries another VL's packet in every cycle and no
  // other VL leaves its reserve. VL 0 gets one unit back every second cycle. Those debits come out
  // of the other VLs' reserves, so once VL 0's last unit is back the head fits and must commit
  // within eight cycles: one each for tx, C, E and M1, and the rest for the claim to close out.
  task automatic credit_hold_reach_case();
    localparam int unsigned CHARGE = 10;
    localparam int unsigned BOUND = 8;
    int unsigned out = 5 % NUM_PORTS;
    int unsigned short_in = (NUM_PORTS >= 8) ? 7 : 3;
    int unsigned q = out * NUM_VLS;
    int unsigned reserve = 4 * CELL_UNITS;
    int unsigned waited = 0;
    int unsigned beside = 0;
    longint      lifetime;
    longint      flag;
    longint      back = -1;
    longint      short_at;
    quiet_knobs();
    fresh_credit(60000, 0, 60000);
    env.credit[out] = new((NUM_VLS - 1) * reserve + CHARGE * CELL_UNITS, reserve, 60000);
    env.credit[out].reserve[0] = 0;
    env.credit[out].outstanding[0] = CHARGE * CELL_UNITS;
    env.sl2vl = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned v = 1; v < NUM_VLS; v++) env.sl2vl[b][out][v] = vl_t'(v);
    end
    step(4);
    env.clear_starve_log();
    env.cfg.hoq_limit = 16'd4;
    lifetime = flag_lifetime();
    env.check(env.credit[out].reach_cells(0) == CHARGE,
              "credit hold at reach: the case's receiver does not give VL 0 a reach of the charge");
    void'(env.add_unicast(short_in, out, 0, '0, len_t'(CHARGE * FLIT_BYTES), 1'b0));
    env.starve_after[short_in][q] = 1;
    while (env.queue[short_in][q].size() != 0 && waited < lifetime + 60) begin
      for (int unsigned v = 1; v < NUM_VLS; v++) begin
        while (env.queue[v-1][q+v].size() < 6) begin
          void'(env.add_unicast(v - 1, out, v, sl_t'(v), len_t'(FLIT_BYTES), 1'b0));
        end
      end
      step(1);
      waited++;
      for (int unsigned v = 1; v < NUM_VLS; v++) env.credit[out].give_back(v, VL_CAP_UNITS);
      if (env.starving[short_in][q] && env.cycle % 2 == 0 &&
          env.credit[out].outstanding[0] != 0) begin
        env.credit[out].give_back(0, 1);
        if (env.credit[out].outstanding[0] == 0) back = env.cycle;
      end
    end
    flag = env.flag_cycle[short_in][q];
    short_at = commit_of(out, short_in, flag);
    foreach (env.commit_cycle[out][n]) begin
      if (env.commit_input[out][n] != short_in && back >= 0 &&
          env.commit_cycle[out][n] >= back - 10 && env.commit_cycle[out][n] < back) begin
        beside++;
      end
    end
    $display("alloc: flagged head at its reach beside %0d other VLs: %s %0d cycles after its credit was back (bound %0d), %0d commits of other VLs in the ten cycles before",
             NUM_VLS - 1, (short_at >= 0) ? "committed" : "not committed",
             (short_at >= 0 && back >= 0) ? short_at - back : env.cycle - back, BOUND, beside);
    env.check(back >= 0, "credit hold at reach: VL 0's credit never came back whole");
    env.check(beside >= 5, $sformatf(
              "credit hold at reach: only %0d commits of other VLs in the ten cycles before the return",
              beside));
    env.check(short_at >= 0 && back >= 0 && short_at - back <= BOUND, $sformatf(
              "credit hold at reach: flagged head not committed within %0d cycles of its credit",
              BOUND));

    for (int unsigned v = 0; v < NUM_VLS; v++) env.credit[out].give_back(v, VL_CAP_UNITS);
    env.credit[out].pool = 60000;
    credit_hold_done("credit hold at reach", out);
  endtask

  // Input p has flagged 10-unit heads for output out on VL 0 and VL 1, both short of the pool,
  // and input s streams one-cell VL 0 packets there. The pool gets two units back every second
  // cycle and nothing comes back on either VL's reserve, which the streams and the heads have
  // used up. When p's first head commits, the credit hold moves to the other VL. From then on
  // every unit that comes back belongs to p's second head, so no stream packet may commit until
  // it has, which the credit model checks through its free pool (design review, CH6).
  task automatic credit_hold_moves_case();
    int unsigned out = 5 % NUM_PORTS;
    int unsigned p = (NUM_PORTS >= 8) ? 7 : 3;
    int unsigned s = 0;
    int unsigned q = out * NUM_VLS;
    int unsigned waited = 0;
    int unsigned between = 0;
    longint      lifetime;
    longint      first;
    longint      second;
    quiet_knobs();
    fresh_credit(60000, 0, 60000);
    env.credit[out] = new(24 * CELL_UNITS, CELL_UNITS, 60000);
    env.credit[out].outstanding[0] = 12 * CELL_UNITS;
    env.credit[out].outstanding[1] = 12 * CELL_UNITS;
    env.sl2vl = '0;
    for (int unsigned k = 0; k < 2; k++) env.sl2vl[k][out][1] = vl_t'(1);
    step(4);
    env.clear_starve_log();
    env.cfg.hoq_limit = 16'd4;
    lifetime = flag_lifetime();
    void'(env.add_unicast(p, out, 0, '0, len_t'(10 * CREDIT_BYTES), 1'b0));
    void'(env.add_unicast(p, out, 1, sl_t'(1), len_t'(10 * CREDIT_BYTES), 1'b0));
    env.starve_after[p][q]   = 1;
    env.starve_after[p][q+1] = 1;
    while ((env.queue[p][q].size() != 0 || env.queue[p][q+1].size() != 0) &&
           waited < lifetime + 60) begin
      stream_to(s, out, 1);
      step(1);
      waited++;
      if (env.cycle % 2 == 0) begin
        if (env.credit[out].outstanding[0] > CELL_UNITS) env.credit[out].give_back(0, 2);
        else env.credit[out].give_back(1, 2);
      end
    end
    first  = commit_of(out, p, 0);
    second = commit_of(out, p, first + 1);
    foreach (env.commit_cycle[out][n]) begin
      if (env.commit_input[out][n] == s && env.commit_cycle[out][n] > first &&
          (second < 0 || env.commit_cycle[out][n] < second))
        between++;
    end
    $display(
        "alloc: credit hold moved to a second VL: heads committed %0d and %0d cycles after their flags, %0d stream packets between them",
        first - env.flag_cycle[p][q], second - env.flag_cycle[p][q+1], between);
    env.check(first >= 0 && second >= 0 && second - env.flag_cycle[p][q+1] <= lifetime,
              "credit hold moved: a flagged head was not committed within its lifetime");
    env.check(between == 0, $sformatf(
              "credit hold moved: %0d stream packets took pool units that the second head waited on",
              between
              ));

    env.credit[out].give_back(0, 60000);
    env.credit[out].give_back(1, 60000);
    credit_hold_done("credit hold moved", out);
  endtask

  // Multicast and one-cell unicast heads of one input, shown a cycle apart

  // Input 0 gets a one-cell unicast head for output 1 and, a cycle later, a multicast head for
  // outputs 2 and 3 on VL 1 (or the two the other way round), with credit everywhere and every
  // port idle. A head shown in cycle h is judged in E at h and commits in M1 at h+1. The one-cell
  // grant is taken at once by the idle read engine, so the input is offered again in the next
  // cycle, and the bypass voids a request only on an output that the input committed in the
  // cycle before, which the two packets never share. The second packet therefore commits in the
  // cycle after the first. With split_inputs the multicast comes from input 1, as a control.
  // Every copy is on output VL 0, the only VL in use, so that the multicast request is not held
  // back by the VL choice.
  task automatic mc_after_uc_case(bit mc_first, bit split_inputs);
    int unsigned uc_in = 0;
    int unsigned mc_in = split_inputs ? 1 : 0;
    int unsigned uc_out = 1;
    pmask_t      mc_mask = pmask_t'(4'b1100);
    int unsigned mc_vl = 1 % NUM_VLS;
    string       name;
    int unsigned mark[NUM_PORTS];
    longint      shown;
    longint      uc_at;
    longint      mc_at;
    longint      first_at;
    longint      second_at;
    int unsigned waited = 0;

    name = $sformatf("%s then %s, %s", mc_first ? "multicast" : "unicast",
                     mc_first ? "unicast" : "multicast", split_inputs ? "two inputs" : "one input");
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.sl2vl = '0;
    step(4);
    foreach (mark[o]) mark[o] = env.commit_cycle[o].size();

    // Heads shown in cycles shown and shown+1
    shown = env.cycle + 1;
    if (mc_first) void'(env.add_multicast(mc_in, mc_mask, mc_vl, '0, len_t'(58), 1'b0));
    else void'(env.add_unicast(uc_in, uc_out, 0, '0, len_t'(58), 1'b0));
    step(1);
    if (mc_first) void'(env.add_unicast(uc_in, uc_out, 0, '0, len_t'(58), 1'b0));
    else void'(env.add_multicast(mc_in, mc_mask, mc_vl, '0, len_t'(58), 1'b0));

    while ((env.queue[uc_in][uc_out*NUM_VLS].size() != 0 ||
            env.queue[mc_in][MCQ_BASE+mc_vl].size() != 0) && waited < 20) begin
      step(1);
      waited++;
    end
    env.check(env.queue[uc_in][uc_out*NUM_VLS].size() == 0 &&
              env.queue[mc_in][MCQ_BASE+mc_vl].size() == 0, $sformatf(
              "%s: packets not committed within 20 cycles", name));

    // One commit on each of the three outputs, the copies together
    uc_at = -1;
    mc_at = -1;
    env.check(env.commit_cycle[uc_out].size() == mark[uc_out] + 1 &&
              env.commit_cycle[2].size() == mark[2] + 1 &&
              env.commit_cycle[3].size() == mark[3] + 1, $sformatf(
              "%s: not one commit on each of outputs %0d, 2 and 3", name, uc_out));
    if (env.commit_cycle[uc_out].size() > mark[uc_out]) begin
      uc_at = env.commit_cycle[uc_out][mark[uc_out]];
    end
    if (env.commit_cycle[2].size() > mark[2]) mc_at = env.commit_cycle[2][mark[2]];
    env.check(env.commit_cycle[3].size() > mark[3] && env.commit_cycle[3][mark[3]] == mc_at,
              $sformatf("%s: multicast copies committed apart", name));

    first_at  = mc_first ? mc_at : uc_at;
    second_at = mc_first ? uc_at : mc_at;
    $display("alloc: %s: heads shown at %0d and %0d, commits at %0d and %0d", name, shown,
             shown + 1, first_at, second_at);
    env.check(first_at == shown + 1, $sformatf(
              "%s: first packet committed at %0d, expected %0d", name, first_at, shown + 1));
    env.check(second_at == shown + 2, $sformatf(
              "%s: second packet committed at %0d, expected %0d", name, second_at, shown + 2));
    drain(name, 50);
  endtask

  task automatic test_mc_after_uc();
    mc_after_uc_case(1'b0, 1'b0);
    mc_after_uc_case(1'b1, 1'b0);
    mc_after_uc_case(1'b0, 1'b1);
    mc_after_uc_case(1'b1, 1'b1);
  endtask

  // Input 1 sends a long packet to output 1 and then flags a one-cell head for output 0, which it
  // holds while its input is busy, so the hold pointer moves on to input 2. Inputs 2 and 3 then
  // flag one-cell heads on VL 1 for output 0, with output VL 1, and input 2 streams one-cell
  // packets there on VL 0 and output VL 0. Input 3 starts a long packet to output 2, so that its input is busy while its flag stands.
  // Input 1's flagged head is then marked and leaves through the discard slot, and the offset
  // moves the mark against the end of input 1's long packet. Once the mark has voided input 1's
  // starving request, input 2 alone can commit on output 0, also in the cycle before the hold
  // ends. The round robin must give the next hold to input 2, so input 3 may take it only once
  // input 2's flagged head has left. Input 1 keeps its hold for at most two cycles after its head
  // leaves, for the flag that R reads one cycle late.
  int unsigned skips_seen = 0;

  task automatic skip_case(int unsigned offset);
    int unsigned out = 0;
    int unsigned holder = 1;
    int unsigned waiter = 2;
    int unsigned other = 3;
    int unsigned hold_q = out * NUM_VLS;
    int unsigned flag_q = out * NUM_VLS + 1;
    int unsigned waited = 0;
    bit          held = 0;
    bit          other_held = 0;
    longint      left_at = -1;
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.clear_starve_log();
    void'(env.add_unicast(holder, 1, 0, '0, len_t'(MAX_PKT_BYTES), 1'b0));
    step(4);
    void'(env.add_unicast(holder, out, 0, '0, len_t'(58), 1'b0));
    env.starve_after[holder][hold_q] = 1;
    while (!held && waited < 40) begin
      step(1);
      waited++;
      held = u_dut.hold[out].valid && int'(u_dut.hold[out].port) == holder;
    end
    env.check(held, $sformatf("hold skip %0d: input %0d never held output %0d", offset, holder,
                              out));
    for (int unsigned b = 0; b < 2; b++) env.sl2vl[b][out][1] = vl_t'(1);
    for (int unsigned k = 0; k < 2; k++) begin
      int unsigned i = (k == 0) ? waiter : other;
      void'(env.add_unicast(i, out, 1, sl_t'(1), len_t'(58), 1'b0));
      env.starve_after[i][flag_q] = 1;
    end
    waited = 0;
    while (env.cycle + longint'(offset) + 8 < env.in_busy_until[holder] && waited < 400) begin
      stream_to(waiter, out, 1);
      step(1);
      waited++;
    end
    void'(env.add_unicast(other, 2, 0, '0, len_t'(MAX_PKT_BYTES), 1'b0));
    while (env.cycle + longint'(offset) < env.in_busy_until[holder] && waited < 400) begin
      stream_to(waiter, out, 1);
      step(1);
      waited++;
    end
    env.keep_marked[holder][hold_q] = 1'b1;
    waited = 0;
    while ((env.queue[waiter][flag_q].size() != 0 || env.queue[other][flag_q].size() != 0) &&
           waited < 400) begin
      stream_to(waiter, out, 1);
      step(1);
      waited++;
      if (u_dut.u_alloc.u_ucres.skip_d[0]) skips_seen++;
      if (env.queue[holder][hold_q].size() == 0 && left_at < 0) left_at = env.cycle;
      if (left_at >= 0 && env.cycle > left_at + 2) begin
        env.check(!(u_dut.hold[out].valid && int'(u_dut.hold[out].port) == holder), $sformatf(
                  "hold skip %0d: input %0d holds output %0d in cycle %0d after its head left",
                  offset, holder, out, env.cycle));
      end
      if (!other_held && u_dut.hold[out].valid && int'(u_dut.hold[out].port) == other) begin
        other_held = 1;
        env.check(env.queue[waiter][flag_q].size() == 0, $sformatf(
                  "hold skip %0d: input %0d took output %0d in cycle %0d before input %0d's %s",
                  offset, other, out, env.cycle, waiter, "flagged head left"));
      end
    end
    env.check(env.queue[waiter][flag_q].size() == 0 && env.queue[other][flag_q].size() == 0,
              $sformatf("hold skip %0d: flagged heads still queued", offset));
    $display("alloc: hold skip, mark %0d cycles before the holder's input frees: %0d skips so far",
             offset, skips_seen);
    starve_off();
    drain("hold skip", 600);
    for (int unsigned b = 0; b < 2; b++) env.sl2vl[b][out][1] = '0;
  endtask

  // Holder's count

  // Input 0 takes output 2 with its longest packet, and while that packet runs, input 1 shows one
  // flagged one-cell head for output 2 on every VL, so input 1 holds the output before it can
  // commit there. Meanwhile input 1 commits to other outputs, one-cell unicast packets to output 0
  // (mc clear) or multicast packets to outputs 0 and 3 (mc set). These are no data commits on
  // output 2, so they must not end the hold. Once the hold stands, input 3's head for output 2 is
  // flagged as well. By the holder rule input 1 keeps output 2 until its NUM_VLS flagged heads have
  // committed there, so no other input may commit on output 2 before the last of them.
  localparam int unsigned HOLD_COUNT_LIMIT = 600;

  task automatic hold_count_case(bit mc);
    int unsigned out = 2 % NUM_PORTS;
    int unsigned long_in = 0;
    int unsigned holder = 1;
    int unsigned waiter = 3 % NUM_PORTS;
    int unsigned side = 0;
    pmask_t      side_mask = (pmask_t'(1) << side) | (pmask_t'(1) << (3 % NUM_PORTS));
    int unsigned flits = int'(pkt_flits(len_t'(MAX_PKT_BYTES)));
    longint      bound = starve_bound(NUM_VLS, flits, 2, 0, 0);
    string       name = mc ? "hold beside multicast commits" : "hold beside unicast commits";
    int unsigned waited = 0;
    bit          held = 0;
    longint      long_at;
    longint      held_at = -1;
    longint      first_held = -1;
    longint      last_held = -1;
    int unsigned held_commits = 0;
    int unsigned side_commits = 0;
    int unsigned others = 0;
    hold_case_setup(out);

    // Long packet on the output
    void'(env.add_unicast(long_in, out, 0, '0, len_t'(MAX_PKT_BYTES), 1'b0));
    while (commit_of(out, long_in, 0) < 0 && waited < 40) begin
      step(1);
      waited++;
    end
    long_at = commit_of(out, long_in, 0);
    env.check(long_at >= 0, $sformatf("%s: long packet of input %0d not committed", name,
                                      long_in));

    // Holder's flagged heads, and its traffic to other outputs
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      void'(env.add_unicast(holder, out, v, sl_t'(v), len_t'(58), 1'b0));
      env.flag_cycle[holder][out*NUM_VLS+v] = -1;
      env.starve_after[holder][out*NUM_VLS+v] = 1;
    end
    waited = 0;
    while (!held && waited < 40) begin
      hold_count_side(mc, holder, side, side_mask);
      step(1);
      waited++;
      held = u_dut.hold[out].valid && int'(u_dut.hold[out].port) == holder;
    end
    held_at = env.cycle;
    env.check(held, $sformatf("%s: input %0d never held output %0d", name, holder, out));

    // Second flagged head, once the hold stands
    void'(env.add_unicast(waiter, out, 0, '0, len_t'(58), 1'b0));
    env.flag_cycle[waiter][out*NUM_VLS] = -1;
    env.starve_after[waiter][out*NUM_VLS] = 1;
    waited = 0;
    while ((!queues_empty(holder, out * NUM_VLS, NUM_VLS) ||
            env.queue[waiter][out*NUM_VLS].size() != 0) && waited < HOLD_COUNT_LIMIT) begin
      hold_count_side(mc, holder, side, side_mask);
      step(1);
      waited++;
    end
    env.check(waited < HOLD_COUNT_LIMIT, $sformatf(
              "%s: cycle watchdog, no end after %0d cycles", name, HOLD_COUNT_LIMIT));

    // The holder's flagged commits on out, and every other commit there before the last of them
    foreach (env.commit_cycle[out][k]) begin
      if (env.commit_input[out][k] == holder && env.commit_flagged[out][k]) begin
        held_commits++;
        if (first_held < 0) first_held = env.commit_cycle[out][k];
        last_held = env.commit_cycle[out][k];
      end
    end
    foreach (env.commit_cycle[out][k]) begin
      if (env.commit_input[out][k] != holder && env.commit_cycle[out][k] > long_at &&
          env.commit_cycle[out][k] < last_held) begin
        others++;
      end
    end
    foreach (env.commit_cycle[side][k]) begin
      if (env.commit_input[side][k] == holder && env.commit_cycle[side][k] >= held_at &&
          env.commit_cycle[side][k] < first_held) begin
        side_commits++;
      end
    end
    void'(check_starve_waits(name, bound));
    $write("alloc: %s: %0d commits of the holder on output %0d while it held output %0d,", name,
           side_commits, side, out);
    $display(" %0d flagged commits there, %0d commits of others before the last", held_commits,
             others);
    env.check(side_commits >= NUM_VLS, $sformatf(
              "%s: only %0d commits of input %0d on output %0d while it held output %0d", name,
              side_commits, holder, side, out));
    env.check(held_commits == NUM_VLS, $sformatf(
              "%s: %0d of %0d flagged heads of input %0d committed", name, held_commits, NUM_VLS,
              holder));
    env.check(commit_of(out, waiter, long_at) > last_held, $sformatf(
              "%s: input %0d committed on output %0d in cycle %0d, the holder's last %s %0d", name,
              waiter, out, commit_of(out, waiter, long_at), "flagged head in", last_held));
    env.check(others == 0, $sformatf(
              "%s: %0d commits of other inputs on output %0d before the holder's last flagged head",
              name, others, out));
    starve_off();
    drain(name, 400);
    env.sl2vl = '0;
  endtask

  function automatic void hold_count_side(bit mc, int unsigned i, int unsigned o, pmask_t mask);
    if (!mc) begin
      stream_to(i, o, 1);
    end else begin
      while (env.queue[i][MCQ_BASE].size() < 3) begin
        void'(env.add_multicast(i, mask, 0, '0, len_t'(58), 1'b0));
      end
    end
  endfunction

  // Handover to the inputs kept out

  // Ports of the cases below, with the reduced builds folded onto four ports. Inputs a and b
  // stream on VL 0, input c sends on VL 1, input d has the flagged head and input e the
  // multicast for outputs out and other.
  typedef struct {
    int unsigned out;
    int unsigned other;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned d;
    int unsigned e;
  } kept_ports_t;

  function automatic kept_ports_t kept_ports();
    kept_ports_t p;
    if (NUM_PORTS >= 8) p = '{5, 2, 0, 1, 3, 7, 4};
    else p = '{1, 3, 0, 2, 3, 2, 2};
    return p;
  endfunction

  // Weights of one cell on VL 0 and VL 1 of output out, and service level 1 on VL 1
  function automatic void kept_setup(kept_ports_t p);
    quiet_knobs();
    env.knobs.return_pct = 100;
    fresh_credit(60000, 0, 60000);
    env.clear_starve_log();
    env.cfg.vl_weight[0] = 8'(CELL_UNITS);
    env.cfg.vl_weight[1] = 8'(CELL_UNITS);
    env.cfg.vl_high = '0;
    env.cfg.high_limit = '0;
    env.sl2vl = '0;
    for (int unsigned b = 0; b < 2; b++) env.sl2vl[b][p.out][1] = vl_t'(1);
  endfunction

  function automatic void kept_restore();
    starve_off();
    env.forced_down = '0;
    env.trickle = '{default: 0};
    env.sl2vl = '0;
    env.cfg.vl_weight = '1;
    fresh_credit(1024, 0, 1024);
  endfunction

  // Most grants of other inputs on output o between two grants of input i, counting the runs
  // before the first and after the last grant of the log
  function automatic int unsigned most_between(int unsigned o, int unsigned i);
    int unsigned run = 0;
    int unsigned worst = 0;
    foreach (env.commit_input[o][k]) begin
      if (env.commit_input[o][k] == i) run = 0;
      else run++;
      if (run > worst) worst = run;
    end
    return worst;
  endfunction

  // Inputs a and b stream one-cell VL 0 packets to output out and input c one-cell VL 1 packets,
  // with weights of one cell. The rule then alternates one VL 0 and one VL 1 packet, and a turn
  // may run one packet past its weight or end one packet short, so a turn has two packets at
  // most. Input c waits for one VL 0 turn, and a VL 0 input for the other VL 0 input's turn and
  // the two VL 1 turns around it.
  task automatic kept_three_inputs_case();
    localparam int unsigned WINDOW = 600;
    localparam int unsigned VL0_GAP = 6;
    localparam int unsigned VL1_GAP = 2;
    kept_ports_t p = kept_ports();
    int unsigned gap[3];
    int unsigned count[3] = '{0, 0, 0};
    int unsigned source[3];
    source = '{p.a, p.b, p.c};
    kept_setup(p);
    for (int unsigned n = 0; n < 20 + WINDOW; n++) begin
      if (n == 20) env.clear_starve_log();
      stream_vl(p.a, p.out, 0, 0, 1);
      stream_vl(p.b, p.out, 0, 0, 1);
      stream_vl(p.c, p.out, 0, 1, 1);
      step(1);
    end
    foreach (source[k]) begin
      gap[k] = most_between(p.out, source[k]);
      foreach (env.commit_input[p.out][n]) if (env.commit_input[p.out][n] == source[k]) count[k]++;
    end
    $write("alloc: three inputs on two VLs: %0d, %0d and %0d grants in %0d cycles,", count[0],
           count[1], count[2], WINDOW);
    $display(" at most %0d, %0d and %0d grants of others between two", gap[0], gap[1], gap[2]);
    env.check(gap[0] <= VL0_GAP && gap[1] <= VL0_GAP, $sformatf(
              "three inputs on two VLs: VL 0 inputs wait %0d and %0d grants, bound %0d", gap[0],
              gap[1], VL0_GAP));
    env.check(gap[2] <= VL1_GAP, $sformatf(
              "three inputs on two VLs: VL 1 input waits %0d grants, bound %0d", gap[2], VL1_GAP));
    drain("three inputs on two VLs", 400);
    kept_restore();
  endtask

  // Inputs a and b stream one-cell VL 0 packets to output out, and input c shows one VL 1
  // packet, which drop marks the given number of cycles later, with output out's link going down
  // for a few cycles at the mark when link is set. Output out must go on serving a and b with no
  // idle cycle beyond the one of a handover and one for the request register, and after the link
  // comes back within the cycles that the link state takes through C, E and M1.
  localparam int unsigned KEPT_IDLE = 2;
  localparam int unsigned KEPT_DOWN = 6;
  localparam int unsigned KEPT_UP_FIRST = 4;

  task automatic kept_head_gone_case(bit link);
    kept_ports_t p = kept_ports();
    int unsigned q = p.out * NUM_VLS;
    int unsigned tested = 0;
    int unsigned worst_idle = 0;
    longint      worst_first = 0;
    kept_setup(p);
    for (int unsigned lead = 0; lead < 6; lead++) begin
      longint marked;
      longint up_at;
      longint first;
      int unsigned idle;
      for (int unsigned n = 0; n < 20 + lead; n++) begin
        stream_vl(p.a, p.out, 0, 0, 1);
        stream_vl(p.b, p.out, 0, 0, 1);
        step(1);
      end
      env.clear_starve_log();
      void'(env.add_unicast(p.c, p.out, 0, sl_t'(1), len_t'(58), 1'b0));
      for (int unsigned n = 0; n < 1 + lead; n++) begin
        stream_vl(p.a, p.out, 0, 0, 1);
        stream_vl(p.b, p.out, 0, 0, 1);
        step(1);
      end
      env.keep_marked[p.c][q] = 1'b1;
      marked = env.cycle;
      up_at = -1;
      if (link) env.forced_down[p.out] = 1'b1;
      for (int unsigned n = 0; n < 40; n++) begin
        if (link && n == KEPT_DOWN) env.forced_down[p.out] = 1'b0;
        if (link && n >= KEPT_DOWN && up_at < 0 && env.now.up[p.out]) up_at = env.cycle;
        stream_vl(p.a, p.out, 0, 0, 1);
        stream_vl(p.b, p.out, 0, 0, 1);
        step(1);
      end
      env.keep_marked[p.c][q] = 1'b0;
      env.check(env.queue[p.c][q].size() == 0, "kept-out head gone: marked head not discarded");
      if (commit_of(p.out, p.c, 0) >= 0) continue;
      tested++;
      if (!link) up_at = marked;
      first = -1;
      foreach (env.commit_cycle[p.out][k]) begin
        if (first < 0 && env.commit_cycle[p.out][k] > up_at) first = env.commit_cycle[p.out][k];
      end
      idle = longest_idle(p.out, link ? first : marked, marked + 38);
      if (idle > worst_idle) worst_idle = idle;
      if (link && first - up_at > worst_first) worst_first = first - up_at;

      env.check(first >= 0 && (!link || first - up_at <= KEPT_UP_FIRST), $sformatf(
                "kept-out head gone: first commit %0d cycles after the link came back, bound %0d",
                first - up_at, KEPT_UP_FIRST));
      env.check(idle <= KEPT_IDLE, $sformatf(
                "kept-out head gone%s: output %0d idle %0d cycles, bound %0d",
                link ? " with the link down" : "", p.out, idle, KEPT_IDLE));
    end
    $write("alloc: kept-out head discarded%s: %0d of 6 leads tested, idle at most %0d", link ?
               " with the link down" : "", tested, worst_idle);
    if (link) $write(", first commit %0d cycles after the link came back", worst_first);
    $display("");
    env.check(tested > 0, "kept-out head gone: the head was granted before its mark at every lead");
    drain("kept-out head gone", 400);
    kept_restore();
  endtask

  // Output out has no reserve and a pool that takes input c's largest VL 1 packet only while
  // VL 0 has at most 12 cells out, and no VL 0 credit comes back. Inputs a and b stream 8-flit
  // VL 0 packets there. Input c's packet shows when VL 0 has the given cells out, so it fits
  // while it is kept out, and the given number of cycles later c also shows its largest packet
  // for output other, which is free. c then reads that packet while the VL 0 stream takes the
  // pool below its VL 1 packet. VL 0 must go on with no gap beyond a packet, a handover's idle
  // cycle and one cycle for the request register, until its own credit runs low. Shows at which
  // c took output out while its packet fit test nothing and are counted apart.
  localparam int unsigned KEPT_POOL_FLITS = 8;

  task automatic kept_pool_short_case();
    kept_ports_t p = kept_ports();
    int unsigned q = p.out * NUM_VLS;
    int unsigned charge = int'(pkt_units(len_t'(MAX_PKT_BYTES)));
    int unsigned pool = charge + 12 * CELL_UNITS;
    int unsigned bound = KEPT_POOL_FLITS - 1 + KEPT_IDLE;
    int unsigned worst_idle = 0;
    int unsigned tested = 0;
    int unsigned shows = 0;
    kept_setup(p);
    env.knobs.return_pct = 0;
    for (int unsigned shown_at = 0; shown_at <= 8; shown_at += 4) begin
      for (int unsigned lead = 1; lead <= 4; lead++) begin
        longint      from = env.cycle;
        longint      to;
        int unsigned idle;
        shows++;
        env.credit[p.out] = new(pool, 0, 60000);
        env.clear_starve_log();
        while (env.credit[p.out].outstanding[0] < shown_at * CELL_UNITS &&
               env.cycle < from + 400) begin
          stream_vl(p.a, p.out, 0, 0, KEPT_POOL_FLITS);
          stream_vl(p.b, p.out, 0, 0, KEPT_POOL_FLITS);
          step(1);
        end
        void'(env.add_unicast(p.c, p.out, 0, sl_t'(1), len_t'(MAX_PKT_BYTES), 1'b0));
        from = env.cycle;
        while (env.credit[p.out].outstanding[0] + 2 * KEPT_POOL_FLITS * CELL_UNITS < pool &&
               env.queue[p.c][q].size() != 0 && env.cycle < from + 400) begin
          if (env.cycle == from + lead) begin
            void'(env.add_unicast(p.c, p.other, 0, '0, len_t'(MAX_PKT_BYTES), 1'b0));
          end
          stream_vl(p.a, p.out, 0, 0, KEPT_POOL_FLITS);
          stream_vl(p.b, p.out, 0, 0, KEPT_POOL_FLITS);
          step(1);
        end
        to = env.cycle - 4;
        if (env.queue[p.c][q].size() != 0) begin
          tested++;
          idle = longest_idle(p.out, from, to);
          if (idle > worst_idle) worst_idle = idle;
          env.check(idle <= bound, $sformatf(
                    "kept-out head short of pool credit: output %0d idle %0d cycles, bound %0d",
                    p.out, idle, bound));
        end
        env.credit[p.out] = new(60000, 0, 60000);
        drain("kept-out head short of pool credit", 800);
      end
    end
    $display("alloc: kept-out head short of pool credit: %0d of %0d shows tested, idle at most %0d",
             tested, shows, worst_idle);
    env.check(tested > 0, "kept-out head short of pool credit: granted while it fit every time");
    kept_restore();
  endtask

  // Input a streams one-cell VL 0 packets to output out and input c one-cell VL 1 packets, so
  // each keeps the other out at its turns. Input d's flagged one-cell head (mc clear) or input
  // e's multicast for out and other (mc set) shows the given number of cycles later. It must
  // commit within its own bound, and out must not idle beyond the handover and the closing of
  // the new claim.
  localparam int unsigned KEPT_CLAIM_IDLE = 3;

  task automatic kept_claim_case(bit mc, int unsigned offset);
    kept_ports_t p = kept_ports();
    int unsigned q = p.out * NUM_VLS;
    int unsigned waited = 0;
    int unsigned idle;
    longint      shown;
    longint      at;
    longint      bound;
    kept_setup(p);
    for (int unsigned n = 0; n < 20 + offset; n++) begin
      stream_vl(p.a, p.out, 0, 0, 1);
      stream_vl(p.c, p.out, 0, 1, 1);
      if (mc) begin
        stream_to(p.a, p.other, MC_STREAM_FLITS);
      end
      step(1);
    end
    env.clear_starve_log();
    if (mc) begin
      void'(env.add_multicast(p.e, (pmask_t'(1) << p.out) | (pmask_t'(1) << p.other), 0, '0,
                              len_t'(58), 1'b0));
      shown = env.cycle + 1;
      bound = mc_bound(1);
    end else begin
      void'(env.add_unicast(p.d, p.out, 0, '0, len_t'(58), 1'b0));
      env.starve_after[p.d][q] = 0;
      shown = -1;
      bound = hold_bound(0, 0, 1, 1);
    end
    while ((mc ? env.queue[p.e][MCQ_BASE].size() : env.queue[p.d][q].size()) != 0 &&
           waited < 400) begin
      stream_vl(p.a, p.out, 0, 0, 1);
      stream_vl(p.c, p.out, 0, 1, 1);
      if (mc) stream_to(p.a, p.other, MC_STREAM_FLITS);
      step(1);
      waited++;
    end
    if (!mc) shown = env.flag_cycle[p.d][q];
    at = commit_of(p.out, mc ? p.e : p.d, shown);
    idle = longest_idle(p.out, shown, (at < 0) ? env.cycle - 1 : at - 1);
    $display("alloc: %s beside a kept-out input, %0d cycles in: committed after %0d (bound %0d), idle run %0d",
             mc ? "multicast reservation" : "output hold", offset, at - shown, bound, idle);
    env.check(at >= 0 && at - shown <= bound, $sformatf(
              "%s beside a kept-out input: committed %0d cycles after %s, bound %0d", mc ?
                  "reservation" : "hold", at - shown, mc ? "showing" : "its flag", bound));
    env.check(idle <= KEPT_CLAIM_IDLE, $sformatf(
              "%s beside a kept-out input: output %0d idle %0d cycles, bound %0d", mc ?
                  "reservation" : "hold", p.out, idle, KEPT_CLAIM_IDLE));
    drain("claim beside a kept-out input", 400);
    kept_restore();
  endtask

  // Source of each run of commits on output o from cycle from on, a run being the commits of one
  // input in a row
  function automatic void runs_on(int unsigned o, longint from, ref int unsigned runs[$]);
    runs.delete();
    foreach (env.commit_cycle[o][n]) begin
      if (env.commit_cycle[o][n] < from) continue;
      if (runs.size() == 0 || runs[$] != env.commit_input[o][n]) begin
        runs.push_back(env.commit_input[o][n]);
      end
    end
  endfunction

  // The order of the handovers in the allocator design's example of the inputs kept out. Input c
  // streams VL 1 packets of the given flits to output out, and inputs a and b then show backlogs
  // of VL 0 packets, with weights of one cell. At c's turn both a and b are recorded, so the
  // first handover goes to one of them and the other keeps its place. While that one streams, c
  // is recorded beside it, so after each run of a VL 0 input the next two runs are those of the
  // other VL 0 input and of c, in either order.
  localparam int unsigned KEPT_ORDER_WINDOW = 400;

  task automatic kept_order_case(int unsigned flits);
    kept_ports_t p = kept_ports();
    int unsigned runs[$];
    int unsigned bad = 0;
    int unsigned judged = 0;
    longint      shown;
    string       order = "";
    string       first_bad = "";
    kept_setup(p);
    for (int unsigned n = 0; n < 12; n++) begin
      stream_vl(p.c, p.out, 0, 1, flits);
      step(1);
    end
    shown = env.cycle;
    for (int unsigned n = 0; n < KEPT_ORDER_WINDOW; n++) begin
      stream_vl(p.a, p.out, 0, 0, flits);
      stream_vl(p.b, p.out, 0, 0, flits);
      stream_vl(p.c, p.out, 0, 1, flits);
      step(1);
    end
    runs_on(p.out, shown - 2, runs);
    foreach (runs[k]) if (k < 16) order = {order, $sformatf(" %0d", runs[k])};
    env.check(runs.size() >= 8, $sformatf(
              "kept-out order, %0d flits: only %0d runs on output %0d", flits, runs.size(), p.out));
    env.check(runs.size() >= 2 && runs[0] == p.c && (runs[1] == p.a || runs[1] == p.b), $sformatf(
              "kept-out order, %0d flits: runs begin%s, not with %0d and then %0d or %0d", flits,
              order, p.c, p.a, p.b));

    // Every run of a VL 0 input but the last two
    for (int unsigned k = 1; k + 2 < runs.size(); k++) begin
      int unsigned other;
      if (runs[k] == p.c) continue;
      other = (runs[k] == p.a) ? p.b : p.a;
      judged++;
      if ((runs[k+1] == other && runs[k+2] == p.c) ||
          (runs[k+1] == p.c && runs[k+2] == other)) begin
        continue;
      end
      if (bad == 0) begin
        first_bad = $sformatf("run %0d of input %0d is followed by %0d and %0d", k, runs[k],
                              runs[k+1], runs[k+2]);
      end
      bad++;
    end
    $write("alloc: kept-out order, %0d-flit packets: %0d runs, %0d VL 0 runs judged,", flits,
           runs.size(), judged);
    $display(" %0d off the rule, first%s", bad, order);
    env.check(judged > 0 && bad == 0, $sformatf(
              "kept-out order, %0d flits: %0d of %0d VL 0 runs off the rule, first %s", flits, bad,
              judged, first_bad));
    drain("kept-out order", 800);
    kept_restore();
  endtask

  task automatic test_kept_order();
    kept_order_case(1);
    kept_order_case(3);
    kept_order_case(8);
  endtask

  task automatic test_kept_out();
    kept_three_inputs_case();
    kept_head_gone_case(1'b0);
    kept_head_gone_case(1'b1);
    kept_pool_short_case();
    for (int unsigned offset = 0; offset < 6; offset++) kept_claim_case(1'b0, offset);
    for (int unsigned offset = 0; offset < 6; offset++) kept_claim_case(1'b1, offset);
  endtask

  // Lone heads beside streams

  localparam int unsigned LONE_PROBES = 12;
  localparam int unsigned SHALLOW_VL = (NUM_VLS > 3) ? 3 : NUM_VLS - 1;

  // A head shown in cycle h is judged in E at h and commits in M1 at h+1 on an idle output
  localparam int unsigned IDLE_COMMIT = 1;

  // Bound from the cycle a lone one-cell head shows to its commit, when the VL arbitration picks
  // its VL next. When its request meets the output, the output may be carrying one packet of the
  // stream and may have committed the next. The arbitration then hands the output to the lone
  // head's VL, because a VL of weight 1 ends its turn with each packet of more than one unit and
  // a high VL goes first while the high limit is not reached. Each packet ahead holds the output
  // for its flits, one a cycle at the unit's read engines. This is the top-level bound with the
  // unit's commit latency in place of the switch's header-in to header-out latency, so 1 + 2 x 5
  // = 11 cycles beside a stream of 5-cell packets, 1 + 2 x 2 = 5 beside 2-cell packets, and
  // 1 + 4 x 2 = 9 with a rival's 2-cell packets as well.
  function automatic longint lone_bound(int unsigned ahead, int unsigned cells);
    return longint'(IDLE_COMMIT + ahead * cells);
  endfunction

  // First commit on output o by input i on output VL vl at or after cycle from, or -1
  function automatic longint commit_on_vl(int unsigned o, int unsigned i, int unsigned vl,
                                          longint from);
    foreach (env.commit_cycle[o][n]) begin
      if (env.commit_input[o][n] == i && env.commit_vl[o][n] == vl &&
          env.commit_cycle[o][n] >= from) begin
        return env.commit_cycle[o][n];
      end
    end
    return -1;
  endfunction

  function automatic void lone_feed(int unsigned a, int unsigned b, int unsigned out,
                                    int unsigned stream_cells, int unsigned stream_vl, bit rival);
    while (env.queue[a][out*NUM_VLS+stream_vl].size() < 4) begin
      void'(env.add_unicast(a, out, stream_vl, sl_t'(stream_vl),
                            len_t'(stream_cells * FLIT_BYTES), 1'b0));
    end
    while (rival && env.queue[b][out*NUM_VLS].size() < 4) begin
      void'(env.add_unicast(b, out, 0, '0, len_t'(2 * FLIT_BYTES), 1'b0));
    end
  endfunction

  // Input a streams packets of stream_cells cells on VL stream_vl to output out, kept four deep.
  // At a changing phase, one lone one-cell VL 0 packet at a time shows at a for out and must
  // commit within the bound. With high set, VL 0 is the only high VL, so the output prefers it
  // whenever it is offered, and stream_weight is the stream VL's weight in units (every other VL
  // weighs 1). With rival set, input b also streams 2-cell VL 0 packets to out. The lone head
  // may then lose one round to b and wait for one more packet of a, so four packets are ahead,
  // and a must get at least half of out's packets less two, because the turns alternate between
  // VL 0 and stream_vl and only a sends on stream_vl. Before the streams start, one lone head on
  // the idle output calibrates the commit latency.
  task automatic lone_head_case(string name, int unsigned stream_cells, int unsigned stream_vl,
                                bit high, bit rival, int unsigned stream_weight);
    int unsigned out = 2 % NUM_PORTS;
    int unsigned a = 0;
    int unsigned b = 3 % NUM_PORTS;
    int unsigned lone_q = out * NUM_VLS;
    int unsigned ahead = rival ? 4 : 2;
    int unsigned waited;
    int unsigned late = 0;
    int unsigned from_a = 0;
    int unsigned from_b = 0;
    longint      bound = lone_bound(ahead, rival ? 2 : stream_cells);
    longint      shown;
    longint      at;
    longint      worst = -1;
    longint      window_from;
    longint      carried;
    real         capacity;
    hold_case_setup(out);
    env.cfg.vl_high = high ? vmask_t'(1) : '0;
    env.cfg.high_limit = 8'd255;
    for (int unsigned v = 0; v < NUM_VLS; v++) env.cfg.vl_weight[v] = 8'd1;
    env.cfg.vl_weight[stream_vl] = 8'(stream_weight);
    step(4);

    void'(env.add_unicast(a, out, 0, '0, len_t'(58), 1'b0));
    shown = env.cycle + 1;
    step(8);
    at = commit_on_vl(out, a, 0, shown);
    env.check(at == shown + IDLE_COMMIT, $sformatf(
              "%s: a lone head on the idle output committed %0d cycles after it showed, not %0d",
              name, at - shown, IDLE_COMMIT));

    for (int unsigned n = 0; n < 100; n++) begin
      lone_feed(a, b, out, stream_cells, stream_vl, rival);
      step(1);
    end
    window_from = env.cycle;
    for (int unsigned k = 0; k < LONE_PROBES; k++) begin
      void'(env.add_unicast(a, out, 0, '0, len_t'(58), 1'b0));
      shown = env.cycle + 1;
      waited = 0;
      while (env.queue[a][lone_q].size() != 0 && waited < 400) begin
        lone_feed(a, b, out, stream_cells, stream_vl, rival);
        step(1);
        waited++;
      end
      at = commit_on_vl(out, a, 0, shown);
      if (at < 0 || at - shown > bound) late++;
      if (at >= 0 && at - shown > worst) worst = at - shown;
      env.check(at >= 0 && at - shown <= bound, $sformatf(
                "%s: lone head %0d %s %0d cycles after it showed, bound %0d", name, k,
                (at >= 0) ? "committed" : "not committed", (at >= 0) ? at - shown : waited,
                bound));
      if (at < 0) break;
      for (int unsigned n = 0; n < 5 + 3 * k; n++) begin
        lone_feed(a, b, out, stream_cells, stream_vl, rival);
        step(1);
      end
    end

    // The stream was real: at least half of what out can carry
    foreach (env.commit_cycle[out][n]) begin
      if (env.commit_cycle[out][n] < window_from) continue;
      if (env.commit_input[out][n] == a) from_a++;
      if (env.commit_input[out][n] == b) from_b++;
    end
    carried = from_a + from_b;
    capacity = real'(env.cycle - window_from) / real'(rival ? 2 : stream_cells);
    $display("alloc: %s: %0d lone heads beside a stream of %0d-cell VL %0d packets%s: worst %0d cycles from show to commit, bound %0d, %0d late; output %0d carried %0d packets in %0d cycles (%0d from input %0d, %0d from input %0d), room for %0.1f",
             name, LONE_PROBES, stream_cells, stream_vl, rival ? " and a rival's VL 0 stream" : "",
             worst, bound, late, out, carried, env.cycle - window_from, from_a, a, from_b, b,
             capacity);
    env.check(real'(carried) >= 0.5 * capacity, $sformatf(
              "%s: output %0d carried %0d packets in %0d cycles, at least %0.1f wanted", name, out,
              carried, env.cycle - window_from, 0.5 * capacity));
    if (rival) begin
      env.check(2 * from_a + 4 >= carried, $sformatf(
                "%s: input %0d got %0d of the %0d packets on output %0d", name, a, from_a, carried,
                out));
    end

    drain(name, 400);
    env.cfg.vl_high = '0;
    env.cfg.high_limit = '0;
    env.cfg.vl_weight = '1;
    env.sl2vl = '0;
  endtask

  // Turn offer

  localparam int unsigned TURN_OUT = 3;
  localparam int unsigned TURN_HOLDER = 2;
  localparam int unsigned TURN_RIVAL = 0;
  localparam int unsigned TURN_OTHER = 1;
  localparam int unsigned TURN_CYCLES = 1500;
  localparam int unsigned TURN_STREAM_FLITS = 4;
  localparam int unsigned TURN_STREAM_WEIGHTS[3] = '{1, 4, 8};
  localparam int unsigned TURN_OTHER_FLITS[4] = '{1, 2, 3, 5};
  localparam int unsigned TURN_STALLS[3] = '{10, 30, 60};

  // Counters of the turn offer cases, kept by the monitor below from the rounds' commits and the
  // hold state of output TURN_OUT
  bit          turn_watch = 1'b0;
  int          turn_last_vl = -1;
  int unsigned turn_m2_windows = 0;
  int unsigned turn_m2_commits = 0;
  int unsigned turn_m2_bad = 0;
  int unsigned turn_bad = 0;
  int unsigned turn_keeps = 0;
  int unsigned turn_keep_bad = 0;
  int unsigned turn_keep_rival = 0;
  bit          turn_keep_open = 1'b0;
  int          turn_chosen_before = -1;

  // The holder is closed by the refusal while another input is kept out, and the allocator design
  // offers it only its request on the chosen VL while that VL differs from the VL of the output's
  // last commit. The monitor keeps that last VL from the commits it sees, apart from the RTL's own
  // register. It also watches the keep behind the holder's single-flit grant: where the holder
  // asks there with a long packet on the chosen VL while the rival asks on that VL too, the
  // rival must commit before the holder's next packet on that VL. The situations are found from
  // the RTL's hold state and requests, and the expected outcome from the design's rules.
  always @(negedge clk) begin
    if (rst_n && turn_watch) begin
      logic   refused;
      logic   own;
      logic   committed;
      logic   from_old;
      int     vl;
      int     chosen;
      logic   rival_committed;
      refused = u_dut.u_alloc.u_hold.refused_q[TURN_OUT];
      own = u_dut.u_alloc.u_hold.own[TURN_HOLDER][TURN_OUT];
      committed = u_dut.u_alloc.commit[TURN_HOLDER].mask[TURN_OUT];
      rival_committed = 1'b0;
      from_old = u_dut.u_alloc.from_old[TURN_HOLDER];
      vl = int'(u_dut.u_alloc.commit_outvl[TURN_OUT]);
      chosen = int'(u_dut.u_alloc.chosen_old_q[TURN_OUT]);
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (i != TURN_HOLDER && u_dut.u_alloc.commit[i].mask[TURN_OUT]) begin
          rival_committed = 1'b1;
        end
      end

      // M2 in a cycle whose choice differs from that of its own allocation
      if (refused && own && !u_dut.u_alloc.old_out_busy[TURN_OUT] &&
          u_dut.u_alloc.uc_old_q[TURN_HOLDER][TURN_OUT].head &&
          u_dut.u_alloc.uc_old_q[TURN_HOLDER][TURN_OUT].head_chosen &&
          turn_chosen_before >= 0 && chosen != turn_chosen_before) begin
        turn_m2_windows++;
      end
      if (committed && from_old) turn_m2_commits++;
      if (committed && refused && own && vl == turn_last_vl) begin
        turn_bad++;
        if (from_old) turn_m2_bad++;
      end

      if (turn_keep_open && rival_committed) turn_keep_open = 1'b0;
      if (turn_keep_open && committed && vl == 0) begin
        turn_keep_bad++;
        turn_keep_open = 1'b0;
      end
      if (!turn_keep_open && refused && own &&
          u_dut.u_alloc.lead[TURN_OUT][TURN_HOLDER] && !u_dut.u_alloc.out_late[TURN_OUT] &&
          !u_dut.u_alloc.in_late[TURN_RIVAL] &&
          u_dut.u_alloc.u_match.uc_want[TURN_HOLDER][TURN_OUT] &&
          u_dut.u_alloc.u_match.uc_chosen1[TURN_HOLDER][TURN_OUT] &&
          u_dut.u_alloc.u_match.long1[TURN_HOLDER][TURN_OUT] && chosen != turn_last_vl &&
          u_dut.u_alloc.in_offer[TURN_RIVAL] &&
          u_dut.u_alloc.u_match.uc_want[TURN_RIVAL][TURN_OUT] &&
          u_dut.u_alloc.u_match.uc_chosen1[TURN_RIVAL][TURN_OUT]) begin
        turn_keeps++;
        if (rival_committed) begin
          turn_keep_rival++;
        end else if (committed && vl == 0) begin
          turn_keep_bad++;
        end else begin
          turn_keep_open = 1'b1;
        end
      end

      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (u_dut.u_alloc.commit[i].mask[TURN_OUT]) turn_last_vl = vl;
      end
      turn_chosen_before = chosen;
    end
  end

  function automatic void turn_setup();
    hold_case_setup(TURN_OUT);
    starve_off();
    env.cfg.vl_high = '0;
    env.cfg.high_limit = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) env.cfg.vl_weight[v] = 8'd1;
    turn_last_vl = -1;
    turn_chosen_before = -1;
    turn_keep_open = 1'b0;
  endfunction

  // The holder streams 4-cell VL 1 packets to the output at the given VL 1 weight, and the rival
  // asks for it with 2-cell VL 0 packets while it streams packets of the given length to another
  // output, which it can accept in place of the output in M1. Where M1 leaves the output
  // unmatched and V's choice turns to VL 0 in the next cycle, M2 must not commit the holder's
  // VL 1 stream over the refusal. A third input streams to the other output, and read engine
  // stalls and slow credit returns vary the phases.
  task automatic turn_m2_case(int unsigned stream_weight, int unsigned other_flits);
    turn_setup();
    env.cfg.vl_weight[1] = 8'(stream_weight);
    env.knobs.stall_pct = 30;
    env.knobs.return_pct = 50;
    turn_m2_windows = 0;
    turn_m2_commits = 0;
    turn_m2_bad = 0;
    turn_bad = 0;
    turn_watch = 1'b1;
    for (int unsigned n = 0; n < TURN_CYCLES; n++) begin
      stream_vl(TURN_HOLDER, TURN_OUT, 1, 1, TURN_STREAM_FLITS);
      stream_vl(TURN_RIVAL, TURN_OUT, 0, 0, 2);
      stream_vl(TURN_RIVAL, TURN_OTHER, 0, 0, other_flits);
      stream_vl(TURN_OUT, TURN_OTHER, 0, 0, 1 + n % 3);
      step(1);
    end
    turn_watch = 1'b0;
    $display("alloc: turn offer in M2, stream VL weight %0d, %0d-flit packets elsewhere: %0d windows, %0d M2 commits of the holder, %0d on its last VL over the refusal (%0d in either round)",
             stream_weight, other_flits, turn_m2_windows, turn_m2_commits, turn_m2_bad, turn_bad);
    env.check(turn_bad == 0, $sformatf(
              "turn offer in M2: %0d commits of the holder on its last VL over the refusal",
              turn_bad));
    drain("turn offer in M2", 800);
  endtask

  // The holder has one-cell VL 1 packets and 2-cell VL 0 packets for the output, and the rival
  // 2-cell VL 0 packets. Read engine stalls leave the output idle now and then, so V counts a
  // one-cell VL 1 commit and turns to VL 0 while that grant is still pending. Where the holder
  // then asks behind its own single-flit grant with its VL 0 packet and the rival asks on VL 0,
  // the rival must commit first.
  task automatic turn_keep_case(int unsigned stall_pct);
    turn_setup();
    env.knobs.stall_pct = stall_pct;
    turn_keeps = 0;
    turn_keep_bad = 0;
    turn_keep_rival = 0;
    turn_watch = 1'b1;
    for (int unsigned n = 0; n < TURN_CYCLES; n++) begin
      stream_vl(TURN_HOLDER, TURN_OUT, 1, 1, 1);
      stream_vl(TURN_HOLDER, TURN_OUT, 0, 0, 2);
      stream_vl(TURN_RIVAL, TURN_OUT, 0, 0, 2);
      step(1);
    end
    turn_watch = 1'b0;
    $display("alloc: turn offer behind a single-flit grant, stalls %0d%%: %0d keeps seen, rival first at %0d in the same cycle, holder's VL 0 packet first at %0d",
             stall_pct, turn_keeps, turn_keep_rival, turn_keep_bad);
    env.check(turn_keep_bad == 0, $sformatf(
              "turn offer behind a single-flit grant: the holder's VL 0 packet went first %0d times",
              turn_keep_bad));
    drain("turn offer behind a single-flit grant", 800);
  endtask

  // Each case must meet its situation at least once, or it shows nothing
  task automatic test_turn_m2();
    int unsigned windows = 0;
    foreach (TURN_STREAM_WEIGHTS[h]) begin
      foreach (TURN_OTHER_FLITS[k]) begin
        turn_m2_case(TURN_STREAM_WEIGHTS[h], TURN_OTHER_FLITS[k]);
        windows += turn_m2_windows;
      end
    end
    env.check(windows > 0, "turn offer in M2: the choice never turned between M1 and M2");
  endtask

  task automatic test_turn_keep();
    int unsigned keeps = 0;
    foreach (TURN_STALLS[k]) begin
      turn_keep_case(TURN_STALLS[k]);
      keeps += turn_keeps;
    end
    env.check(keeps > 0, "turn offer behind a single-flit grant: the keep never met the rival");
  endtask

  // Multicast short of credit and the pending multicast

  // Cycles a multicast head may wait at the head before drop can mark it, at the testbench's
  // lifetime of HOQ_LIMIT ticks of 256 cycles
  function automatic longint mc_lifetime();
    return longint'(int'(env.cfg.hoq_limit) * 256);
  endfunction

  // Longest wait at the head of any unicast queue that is not empty now, the case's streams
  // included
  function automatic int unsigned longest_head_age();
    int unsigned worst = 0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned q = 0; q < NUM_UCQ; q++) begin
        if (env.queue[i][q].size() != 0 && env.head_age[i][q] > worst) worst = env.head_age[i][q];
      end
    end
    return worst;
  endfunction

  // Multicast M of 33 cells from input m for outputs o1 and o2, both copies on VL 0. o2's
  // receiver reserves one cell per VL and leaves VL 0 a reach of M's charge and eight cells more,
  // VL 0 starts with all of that out, and one unit comes back every second cycle. Input s streams
  // one-cell VL 0 packets to o2, which take each unit as it comes back. o1 has ample credit. The
  // testbench flags M as drop does at the latest, three ticks of 256 cycles after it shows, and
  // M is then served copy by copy. Both copies must commit before its lifetime, with nothing
  // discarded and no stream head waiting past its lifetime. Without the stream, as a control, o2
  // returns nothing until M shows, and M commits once o2's credit covers it.
  task automatic mc_short_case(bit stream);
    int unsigned o1 = (NUM_PORTS >= 8) ? 5 : 1;
    int unsigned o2 = 2 % NUM_PORTS;
    int unsigned m = (NUM_PORTS >= 8) ? 4 : 0;
    int unsigned s = (NUM_PORTS >= 8) ? 0 : 3;
    int unsigned charge = pkt_units(len_t'(32 * FLIT_BYTES + MIN_PKT_BYTES));
    int unsigned pool = charge + 8 * CELL_UNITS + (NUM_VLS - 1) * CELL_UNITS;
    int unsigned discards;
    int unsigned stream_commits = 0;
    int unsigned worst_age = 0;
    int unsigned waited = 0;
    longint      lifetime;
    longint      shown;
    longint      at;
    bit          short_at_show;
    pmask_t      mask = (pmask_t'(1) << o1) | (pmask_t'(1) << o2);
    quiet_knobs();
    fresh_credit(60000, 0, 60000);
    env.credit[o2] = new(pool, CELL_UNITS, 60000);
    env.credit[o2].outstanding[0] = pool - (NUM_VLS - 1) * CELL_UNITS;
    env.sl2vl = '0;
    env.clear_starve_log();
    env.cfg.hoq_limit = 16'd4;
    lifetime = mc_lifetime();
    discards = env.disc_grants;
    env.check(charge == 33 * CELL_UNITS && env.credit[o2].reach_cells(0) == 33 + 8, $sformatf(
              "multicast short: charge %0d units and reach %0d cells, not 33 and 41 cells",
              charge, env.credit[o2].reach_cells(0)));
    step(4);
    for (int unsigned n = 0; stream && n < 100; n++) begin
      feed(s, o2, 1);
      step(1);
      if (env.cycle % 2 == 0) env.credit[o2].give_back(0, 1);
    end
    void'(env.add_multicast(m, mask, 0, '0, len_t'(32 * FLIT_BYTES + MIN_PKT_BYTES), 1'b0));
    env.starve_after[m][MCQ_BASE] = int'(mc_lifetime() - flag_lifetime()) + 256;
    shown = env.cycle + 1;
    short_at_show = !env.credit[o2].fits(0, charge);
    while (env.queue[m][MCQ_BASE].size() != 0 && waited < lifetime + 60) begin
      if (stream) feed(s, o2, 1);
      step(1);
      waited++;
      if (env.cycle % 2 == 0) env.credit[o2].give_back(0, 1);
      if (longest_head_age() > worst_age) worst_age = longest_head_age();
    end
    at = commit_of(o2, m, shown);
    foreach (env.commit_cycle[o2][n]) begin
      if (env.commit_input[o2][n] == s && env.commit_cycle[o2][n] >= shown &&
          (at < 0 || env.commit_cycle[o2][n] < at)) begin
        stream_commits++;
      end
    end
    $display("alloc: 33-cell multicast short on one output%s: %s %0d cycles after it showed, lifetime %0d; %0d stream commits on output %0d while it waited, longest unicast head wait %0d, %0d discards",
             stream ? " beside a one-cell stream" : ", no stream (control)",
             (at >= 0) ? "committed" : "not committed", (at >= 0) ? at - shown : waited, lifetime,
             stream_commits, o2, worst_age, env.disc_grants - discards);
    env.check(short_at_show, "multicast short: the multicast fitted on its short output when it showed");
    if (stream) begin
      env.check(stream_commits >= 20, $sformatf(
                "multicast short: only %0d stream commits took returned cells while the multicast waited",
                stream_commits));
    end
    env.check(at >= 0 && at - shown < lifetime, $sformatf(
              "multicast short: the 33-cell multicast %s within its lifetime of %0d cycles%s",
              (at >= 0) ? "was not committed" : "never committed", lifetime,
              stream ? " beside the stream" : " without a stream"));
    env.check(commit_of(o1, m, shown) >= 0 && commit_of(o1, m, shown) - shown < lifetime,
              "multicast short: the copy on the output with credit did not commit within the lifetime");
    env.check(worst_age < lifetime, $sformatf(
              "multicast short: a unicast head waited %0d cycles, lifetime %0d", worst_age,
              lifetime));
    env.check(env.disc_grants == discards, "multicast short: a packet was discarded");

    env.credit[o2].give_back(0, 60000);
    env.credit[o2].pool = 60000;
    env.starve_after[m][MCQ_BASE] = -1;
    drain("multicast short", 2000);
    env.cfg.hoq_limit = '0;
    env.credit[o2] = new(60000, 0, 60000);
  endtask

  // Input h1's flagged 10-unit head H1 holds (o1, VL 1) as a credit hold, because o1's receiver
  // frees one unit of VL 1 every eighth cycle. Multicast M1 of one cell from input m then shows
  // for o1 and o2, its copy to o1 on the held channel (o1, VL 1) and its copy to o2 on VL 0 with
  // ample credit. It fits once a cell is back on o1 but is barred there, so it waits for H1's
  // hold. In the same cycle input w's one-cell head W shows on (o1, VL 1) and is flagged, so
  // another input wants o1 when H1's hold ends, and at full size w comes ahead of m in o1's round
  // robin. Thirty cycles later input u's flagged 33-cell head U2 shows on (o2, v2), whose
  // receiver frees one unit every second cycle, while input s streams one-cell packets on
  // (o2, v2) that take each unit as it comes back, so U2 needs a credit hold of its own. M1 is
  // recorded at once and served copy by copy: its copy to o2 commits ahead of U2, which is
  // judged like any head beside that copy, and its copy to o1 takes o1's next claim once H1 has
  // committed, so it commits after H1 and before W. Every head, the streams' included, must
  // commit within its lifetime with nothing discarded (design review, DR22).
  task automatic mc_pending_case();
    int unsigned o1 = (NUM_PORTS >= 8) ? 5 : 1;
    int unsigned o2 = 2 % NUM_PORTS;
    int unsigned h1 = (NUM_PORTS >= 8) ? 7 : 3;
    int unsigned m = (NUM_PORTS >= 8) ? 4 : 0;
    int unsigned u = (NUM_PORTS >= 8) ? 6 : 1;
    int unsigned s = (NUM_PORTS >= 8) ? 0 : 2;
    int unsigned w = (NUM_PORTS >= 8) ? 3 : 2;
    int unsigned v2 = (NUM_VLS > 2) ? 2 : 1;
    int unsigned h1_q = o1 * NUM_VLS + 1;
    int unsigned w_q = o1 * NUM_VLS + 1;
    int unsigned u_q = o2 * NUM_VLS + v2;
    int unsigned charge = pkt_units(len_t'(32 * FLIT_BYTES + MIN_PKT_BYTES));
    int unsigned discards;
    int unsigned waited = 0;
    int unsigned stream_commits = 0;
    int unsigned worst_age = 0;
    bit          u_held = 1'b0;
    longint      lifetime;
    longint      mc_life;
    longint      held_at = -1;
    longint      m_shown = -1;
    longint      u_shown = -1;
    longint      pending = -1;
    longint      h1_at;
    longint      m_at;
    longint      m_held_at;
    longint      u_at;
    longint      w_at;
    bit          u_short;
    pmask_t      mask = (pmask_t'(1) << o1) | (pmask_t'(1) << o2);
    quiet_knobs();
    fresh_credit(60000, 0, 60000);
    env.credit[o1] = new(60000, 0, VL_CAP_UNITS);
    env.credit[o1].outstanding[1] = VL_CAP_UNITS;
    env.credit[o2] = new(60000, 0, VL_CAP_UNITS);
    env.credit[o2].outstanding[v2] = VL_CAP_UNITS;
    env.sl2vl = '0;
    for (int unsigned b = 0; b < 2; b++) begin
      env.sl2vl[b][o1][1] = vl_t'(1);
      env.sl2vl[b][o1][3] = vl_t'(1);
      env.sl2vl[b][o2][2] = vl_t'(v2);
      env.sl2vl[b][o2][3] = vl_t'(0);
    end
    step(4);
    env.clear_starve_log();
    env.cfg.hoq_limit = 16'd4;
    lifetime = flag_lifetime();
    mc_life = mc_lifetime();
    discards = env.disc_grants;

    void'(env.add_unicast(h1, o1, 1, sl_t'(1), len_t'(10 * CREDIT_BYTES), 1'b0));
    env.starve_after[h1][h1_q] = 1;
    while ((env.queue[h1][h1_q].size() != 0 || env.queue[m][MCQ_BASE].size() != 0 ||
            u_shown < 0 || env.queue[u][u_q].size() != 0 || env.queue[w][w_q].size() != 0) &&
           waited < lifetime + 200) begin
      while (env.queue[s][o2*NUM_VLS].size() < 3) begin
        void'(env.add_unicast(s, o2, 0, sl_t'(2), len_t'(58), 1'b0));
      end
      if (held_at < 0 && claim[o1].valid && claim[o1].credit && int'(claim[o1].port) == h1 &&
          int'(claim[o1].vl) == 1) begin
        held_at = env.cycle;
        void'(env.add_multicast(m, mask, 0, sl_t'(3), len_t'(58), 1'b0));
        m_shown = env.cycle + 1;
        void'(env.add_unicast(w, o1, 1, sl_t'(1), len_t'(58), 1'b0));
        env.starve_after[w][w_q] = 1;
      end
      if (m_shown >= 0 && u_shown < 0 && env.cycle == m_shown + 30) begin
        void'(env.add_unicast(u, o2, v2, sl_t'(2), len_t'(32 * FLIT_BYTES + MIN_PKT_BYTES), 1'b0));
        env.starve_after[u][u_q] = 1;
        u_shown = env.cycle + 1;
        u_short = !env.credit[o2].fits(v2, charge);
      end
      if (pending < 0 && m_shown >= 0 && env.queue[m][MCQ_BASE].size() != 0 &&
          env.credit[o1].fits(1, pkt_units(len_t'(58))) && claim[o1].valid && claim[o1].credit &&
          int'(claim[o1].port) == h1) begin
        pending = env.cycle;
      end
      step(1);
      waited++;
      if (env.cycle % 2 == 0) env.credit[o2].give_back(v2, 1);
      if (env.cycle % 8 == 0) env.credit[o1].give_back(1, 1);
      if (longest_head_age() > worst_age) worst_age = longest_head_age();
      if (claim[o2].valid && claim[o2].credit && int'(claim[o2].port) == u &&
          int'(claim[o2].vl) == v2) begin
        u_held = 1'b1;
      end
    end
    h1_at = commit_of(o1, h1, 0);
    m_at = (m_shown >= 0) ? commit_of(o2, m, m_shown) : -1;
    m_held_at = (m_shown >= 0) ? commit_of(o1, m, m_shown) : -1;
    u_at = (u_shown >= 0) ? commit_of(o2, u, u_shown) : -1;
    w_at = (m_shown >= 0) ? commit_of(o1, w, m_shown) : -1;
    foreach (env.commit_cycle[o2][n]) begin
      if (env.commit_input[o2][n] == s && m_shown >= 0 && env.commit_cycle[o2][n] >= m_shown &&
          (u_shown < 0 || env.commit_cycle[o2][n] < u_shown)) begin
        stream_commits++;
      end
    end
    $display("alloc: pending multicast beside two credit holds: H1 %s %0d cycles after its flag, M1's copies %0d (held channel) and %0d cycles after it showed, U2 %s %0d cycles after its flag (lifetime %0d); M1 fitted but was barred %0d cycles before U2's flag, %0d stream commits on output %0d in the 30 cycles before U2 showed, longest unicast head wait %0d, %0d discards",
             (h1_at >= 0) ? "committed" : "not committed",
             h1_at - env.flag_cycle[h1][h1_q], m_held_at - m_shown, m_at - m_shown,
             (u_at >= 0) ? "committed" : "not committed", (u_at >= 0) ? u_at - env.flag_cycle[u][u_q] : env.cycle - env.flag_cycle[u][u_q],
             lifetime, env.flag_cycle[u][u_q] - pending, stream_commits, o2, worst_age,
             env.disc_grants - discards);
    env.check(held_at >= 0, "pending multicast: H1's claim never became a credit hold on its VL");
    env.check(u_shown >= 0 && u_short, "pending multicast: U2 fitted when it showed");
    env.check(pending >= 0 && u_shown >= 0 && pending < env.flag_cycle[u][u_q],
              "pending multicast: M1 did not fit on the held channel before U2's flag");
    env.check(stream_commits >= 5, $sformatf(
              "pending multicast: only %0d stream commits on output %0d in the 30 cycles before U2 showed",
              stream_commits, o2));
    env.check(u_held, "pending multicast: U2's claim never became a credit hold on its VL");
    env.check(h1_at >= 0 && h1_at - env.flag_cycle[h1][h1_q] <= lifetime,
              "pending multicast: H1 not committed within its lifetime");
    env.check(m_at >= 0 && m_at - m_shown < mc_life && m_held_at >= 0 &&
              m_held_at - m_shown < mc_life,
              "pending multicast: M1 not committed on both outputs within its lifetime");
    env.check(m_held_at < 0 || h1_at < 0 || m_held_at > h1_at, $sformatf(
              "pending multicast: M1's copy committed at %0d, before H1 at %0d on the held channel",
              m_held_at, h1_at));
    $display("alloc: pending multicast: on output %0d H1 at %0d, M1's copy at %0d, W of input %0d at %0d; on output %0d M1's copy at %0d, U2 at %0d",
             o1, h1_at, m_held_at, w, w_at, o2, m_at, u_at);
    env.check(w_at >= 0 && w_at - env.flag_cycle[w][w_q] <= lifetime,
              "pending multicast: W not committed within its lifetime");
    env.check(m_held_at >= 0 && w_at >= 0 && m_held_at < w_at, $sformatf(
              "pending multicast: W of input %0d committed at %0d, ahead of the recorded copy of M1 at %0d",
              w, w_at, m_held_at));
    env.check(m_at >= 0 && u_at >= 0 && m_at < u_at, $sformatf(
              "pending multicast: U2 committed at %0d, not after M1's copy at %0d on output %0d",
              u_at, m_at, o2));
    env.check(u_at >= 0 && u_at - env.flag_cycle[u][u_q] <= lifetime,
              "pending multicast: U2 not committed within its lifetime");
    env.check(worst_age < mc_life, $sformatf(
              "pending multicast: a unicast head waited %0d cycles, lifetime %0d", worst_age,
              mc_life));
    env.check(env.disc_grants == discards, "pending multicast: a packet was discarded");

    env.credit[o1].give_back(1, 60000);
    env.credit[o1].cap = 60000;
    env.credit[o2].give_back(v2, 60000);
    env.credit[o2].cap = 60000;
    starve_off();
    drain("pending multicast", 2000);
    env.cfg.hoq_limit = '0;
    env.sl2vl = '0;
    env.credit[o1] = new(60000, 0, 60000);
    env.credit[o2] = new(60000, 0, 60000);
  endtask

  // +CASES=vl_weights runs the VL weight cases alone, +CASES=vl_shares the VL shares over every VL
  // of an output, +CASES=vl_bursts the VL turns beside bursts of one VL, +CASES=starve_cells the
  // starvation hold cases whose bound needs one-cell flagged heads committed back to back, +CASES=starve the other
  // starvation hold cases, +CASES=claims the cases of claims meeting on one output,
  // +CASES=between_holds the handover between two holds, +CASES=credit_hold the credit hold,
  // +CASES=credit_hold_mc the multicast between two credit holds of one output,
  // +CASES=credit_hold_reach the flagged head whose charge is its reach beside the other VLs,
  // +CASES=mc_after_uc the multicast head right behind a one-cell unicast of its input,
  // +CASES=hold_skip the hold that must wait for an input whose flag is one commit old,
  // +CASES=kept_out the handover to the inputs kept out, +CASES=kept_order and kept_order_two_cell
  // the order of those handovers, +CASES=hold_count the hold beside the
  // holder's commits on other outputs, +CASES=lone_head, shallow_same_input and
  // shallow_other_input the lone one-cell heads beside streams, +CASES=mc_pending the multicast
  // that waits for a credit hold while a later head takes one on its other output,
  // +CASES=mc_short the multicast short of credit, +CASES=turn_m2 and turn_keep the turn offer in
  // M2 and behind the holder's single-flit grant, and +CASES=main every other case, so
  // that each group can stand as a known failure apart from the rest
  initial begin
    int unsigned seed;
    string       cases;
    env = new();
    env.trace = $test$plusargs("trace");
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("CASES=%s", cases)) cases = "all";
    if (cases != "all" && cases != "main" && cases != "vl_weights" && cases != "vl_shares" &&
        cases != "vl_bursts" && cases != "starve" &&
        cases != "starve_cells" && cases != "claims" && cases != "between_holds" &&
        cases != "credit_hold" && cases != "credit_hold_mc" && cases != "mc_after_uc" &&
        cases != "credit_hold_reach" &&
        cases != "hold_skip" &&
        cases != "kept_out" && cases != "hold_count" && cases != "lone_head" &&
        cases != "shallow_same_input" && cases != "shallow_other_input" &&
        cases != "mc_pending" && cases != "mc_short" && cases != "turn_m2" &&
        cases != "turn_keep" && cases != "kept_order" &&
        cases != "kept_order_two_cell") begin
      $error("unknown +CASES=%s", cases);
      $finish;
    end
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    step(2);

    test_single();
    if (cases == "all" || cases == "starve_cells") begin
      test_starve_one_input();
      test_starve_backlog(NUM_PORTS * 200, 1);
    end
    if (cases == "all" || cases == "starve") begin
      test_starve_every_output(2);
      test_starve_hold_discards();
      test_starve_two_outputs();
      test_starve_no_fit();
      test_starve_backlog(NUM_PORTS * 200, 4);
      test_random(4000, 1'b1);
    end
    if (cases == "all" || cases == "main") begin
      test_reset_first_cycle();
      test_pair_preempted();
      test_second_round();
      test_two_sources();
      test_long_behind_stream(1'b0, 1'b0);
      test_long_behind_stream(1'b1, 1'b0);
      test_long_behind_stream(1'b0, 1'b1);
      test_long_behind_stream(1'b1, 1'b1);
      test_stream_and_waiter();
      test_idle_beside_late_tail();
      test_two_vls_one_output();
      test_permutation(1);
      test_permutation(NUM_PORTS / 2);
      test_one_credit();
      test_two_multicast();
      test_multicast_reservation();
      test_multicast_behind_own_stream();
      test_reservation_drop();
      test_gated_multicast();
    end
    if (cases == "all" || cases == "vl_weights") test_vl_weights();
    if (cases == "all" || cases == "vl_shares") test_vl_shares();
    if (cases == "all" || cases == "vl_bursts") test_vl_bursts();
    if (cases == "all" || cases == "claims") begin
      test_two_cell_handover();
      for (int unsigned offset = 1; offset <= 3; offset++) long_after_short_case(offset);
      vl_beside_blocked_case(1);
      vl_beside_blocked_case(2);
      foreach (MC_FLAG_OFFSETS[k]) mc_and_hold_case(MC_FLAG_OFFSETS[k]);
      test_two_holds();
      test_two_reservations();
      credit_hold_case(1, 1'b0);
      credit_hold_case(2, 1'b0);
    end
    if (cases == "all" || cases == "between_holds") begin
      for (int unsigned offset = 0; offset <= 6; offset++) between_holds_case(offset);
    end
    if (cases == "all" || cases == "credit_hold") begin
      for (int unsigned partner = 0; partner <= 3; partner++) credit_hold_case(partner, 1'b1);
      credit_hold_two_vl_case();
      credit_hold_elsewhere_case();
      credit_hold_moves_case();
      credit_hold_start_case();
    end
    if (cases == "all" || cases == "credit_hold_mc") credit_hold_multicast_case();
    if (cases == "all" || cases == "credit_hold_reach") credit_hold_reach_case();
    if (cases == "all" || cases == "mc_after_uc") test_mc_after_uc();
    if (cases == "all" || cases == "hold_skip") begin
      for (int unsigned offset = 0; offset <= 8; offset++) skip_case(offset);
      env.check(skips_seen != 0, "hold skip: no hold waited for an input with a stale flag");
    end
    if (cases == "all" || cases == "kept_out") test_kept_out();
    if (cases == "all" || cases == "kept_order") test_kept_order();
    if (cases == "all" || cases == "kept_order_two_cell") kept_order_case(2);
    if (cases == "all" || cases == "hold_count") begin
      hold_count_case(1'b0);
      hold_count_case(1'b1);
    end
    if (cases == "all" || cases == "lone_head") begin
      lone_head_case("lone head", 5, 1, 1'b1, 1'b0, 1);
      lone_head_case("lone head, heavy stream VL", 5, 1, 1'b1, 1'b0, 255);
    end
    if (cases == "all" || cases == "shallow_same_input") begin
      lone_head_case("shallow, same input", 2, SHALLOW_VL, 1'b0, 1'b0, 1);
    end
    if (cases == "all" || cases == "shallow_other_input") begin
      lone_head_case("shallow, other input", 2, SHALLOW_VL, 1'b0, 1'b1, 1);
    end
    if (cases == "all" || cases == "mc_pending") mc_pending_case();
    if (cases == "all" || cases == "mc_short") begin
      mc_short_case(1'b0);
      mc_short_case(1'b1);
    end
    if (cases == "all" || cases == "turn_m2") test_turn_m2();
    if (cases == "all" || cases == "turn_keep") test_turn_keep();
    if (cases == "all" || cases == "main") test_random(4000);

    if (env.errors == 0) begin
      $display("alloc: %0d checks passed (%0d grants, %0d multicast, %0d discards)", env.checks,
               env.grants_total, env.mc_grants, env.disc_grants);
    end else begin
      $display("alloc: FAILED, %0d of %0d checks", env.errors, env.checks);
    end
    $finish;
  end

endmodule
