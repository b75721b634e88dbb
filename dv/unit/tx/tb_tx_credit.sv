// Downstream credit unit testbench, with resets and link drops between credit sessions

module tb_tx_credit;
  import gd_pkg::*;

  localparam int unsigned CAP = 200;
  localparam int unsigned SMALL_CAP = 40;
  // Leaves a few units of the pool beyond the cap of a held VL with nothing outstanding
  localparam int unsigned TIGHT_CAP = 110;
  localparam int unsigned RESERVE = 16;
  localparam int unsigned POOL = RESERVE * NUM_VLS + 100;
  localparam int unsigned SETTLE = 12;

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;
  logic link_up;
  debit_t debit;
  credit_t credit;
  units_t [NUM_VLS-1:0] avail;
  vmask_t tok_credit;
  flits_t [NUM_VLS-1:0] reach;
  units_t cap = units_t'(CAP);
  logic held = 1'b0;
  vl_t held_vl = '0;
  int unsigned cap_choice[3] = '{CAP, SMALL_CAP, TIGHT_CAP};

  gd_tx_credit dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .link_up_i   (link_up),
      .vl_cap_i    (cap),
      .debit_i     (debit),
      .credit_i    (credit),
      .tok_take_i  ('0),
      .held_i      (held),
      .held_vl_i   (held_vl),
      .avail_o     (avail),
      .reach_o     (reach),
      .tok_credit_o(tok_credit)
  );

  // Sender state of the credit rule, as the receiver advertised it
  int unsigned out[NUM_VLS];
  int unsigned res[NUM_VLS];
  int unsigned pool;
  bit pool_seen;
  int unsigned checks = 0;
  int unsigned reach_seen = 0;
  int unsigned reach_clear_seen = 0;
  int unsigned failures = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 20) $error("tx_credit: %s", what);
    end
  endfunction

  // Pool that the held VL cannot use under the cap, as the testbench works it out
  function automatic int unsigned spare_pool(int unsigned h);
    int used;
    int spare;
    used = 0;
    for (int unsigned u = 0; u < NUM_VLS; u++) used += (out[u] > res[u]) ? out[u] : res[u];
    spare = int'(pool) - used + int'(headroom(h)) - (int'(cap) - int'(out[h]));
    return (spare > 0) ? spare : 0;
  endfunction

  // Fall of every figure from one cycle to the next
  bit watch = 1'b0;
  bit watch_last = 1'b0;
  units_t [NUM_VLS-1:0] avail_last;
  int unsigned debit_last = 0;
  int unsigned fall_checks = 0;
  int unsigned head_paid_seen = 0;

  // The allocator takes the debits in flight off the figure it judges against, and avail_o
  // reflects every debit up to the cycle before, so a figure may fall by the one debit of the cycle
  // between two samples and no more. Sampled at the rising edge, ahead of the DUT's update.
  always @(posedge clk) begin
    if (watch && watch_last) begin
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        check(int'(avail[v]) >= int'(avail_last[v]) - int'(debit_last), $sformatf(
              "vl%0d credit fell from %0d to %0d past a debit of %0d (held %0d on vl%0d, cap %0d)",
              v,
              avail_last[v],
              avail[v],
              debit_last,
              held,
              held_vl,
              cap
              ));
      end
      fall_checks++;
    end
    watch_last = watch;
    avail_last = avail;
    debit_last = debit.valid ? int'(debit.num_units) : 0;
  end

  // Largest charge that VL v may start under the credit rule, or zero before POOL
  function automatic int unsigned allowed(int unsigned v);
    int others;
    int room;
    if (!pool_seen) return 0;
    others = 0;
    for (int unsigned u = 0; u < NUM_VLS; u++)
    if (u != v) others += (out[u] > res[u]) ? out[u] : res[u];
    room = int'(pool) - others - int'(out[v]);
    if (int'(cap) - int'(out[v]) < room) room = int'(cap) - int'(out[v]);
    return (room > 0) ? room : 0;
  endfunction

  // While a VL is held, another VL may take its headroom under its reserve and the pool that the
  // held VL cannot use under the cap, and no more
  function automatic int unsigned headroom(int unsigned v);
    return (res[v] > out[v]) ? res[v] - out[v] : 0;
  endfunction

  function automatic int unsigned expected(int unsigned v);
    int used;
    int spare;
    int unsigned h;
    h = int'(held_vl);
    if (!held || v == h || !pool_seen) return allowed(v);
    used = 0;
    for (int unsigned u = 0; u < NUM_VLS; u++) used += (out[u] > res[u]) ? out[u] : res[u];
    spare = int'(pool) - used + int'(headroom(h)) - (int'(cap) - int'(out[h]));
    if (spare < 0) spare = 0;
    return (headroom(v) + spare < allowed(v)) ? headroom(v) + spare : allowed(v);
  endfunction

  function automatic void clear_session();
    foreach (out[v]) out[v] = 0;
    foreach (res[v]) res[v] = 0;
    pool = 0;
    pool_seen = 0;
  endfunction

  task automatic send(cr_op_e op, int unsigned vl, int unsigned amount);
    credit = '{valid: 1'b1, op: op, vl: vl_t'(vl), num_units: units_t'(amount), token: 1'b0};
    @(negedge clk);
    credit = '0;
    case (op)
      CR_RESERVE: res[vl] = amount;
      CR_POOL: begin
        pool = amount;
        pool_seen = 1;
      end
      default: out[vl] -= amount;
    endcase
  endtask

  // Reach of a VL in cells: the cap, and the pool that the other reserves leave, up to the
  // largest figure of its width
  function automatic int unsigned reach_cells(int unsigned v);
    int left;
    if (!link_up || !pool_seen) return 0;
    left = int'(pool);
    for (int unsigned u = 0; u < NUM_VLS; u++) if (u != v) left -= int'(res[u]);
    if (int'(cap) < left) left = int'(cap);
    if (left < 0) left = 0;
    left = left / CELL_UNITS;
    return (left > (1 << FLITS_W) - 1) ? (1 << FLITS_W) - 1 : left;
  endfunction

  // Every VL's credit against the rule once nothing has moved for a while
  task automatic settle_and_check(string when);
    repeat (SETTLE) @(negedge clk);
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      check(int'(avail[v]) == int'(expected(v)), $sformatf(
            "%s: vl%0d credit %0d, expected %0d", when, v, avail[v], expected(v)));
      check(int'(reach[v]) == int'(reach_cells(v)), $sformatf(
            "%s: vl%0d reach %0d cells, expected %0d", when, v, reach[v], reach_cells(v)));
      if (reach[v] >= pkt_flits(len_t'(MAX_PKT_BYTES))) reach_seen++;
      else reach_clear_seen++;
    end
    check(tok_credit == '1, $sformatf("%s: token credits %b", when, tok_credit));
  endtask

  // RESERVE for every VL, then POOL, starting in the cycle after the call
  task automatic advertise(string when);
    for (int unsigned v = 0; v < NUM_VLS; v++) send(CR_RESERVE, v, RESERVE);
    settle_and_check({when, ", reserves only"});
    send(CR_POOL, 0, POOL);
    settle_and_check({when, ", after POOL"});
  endtask

  // Random packets within tx's figure, one every period cycles, with their charge returned a few
  // cycles later. tx's figure must keep the rule, and while a VL is held, the room of the others.
  task automatic traffic(int unsigned cycles, int unsigned period = 8);
    int unsigned due[$];
    int unsigned due_vl[$];
    int unsigned due_units[$];
    int unsigned sent;
    sent  = 0;
    watch = 1'b1;
    for (int unsigned t = 0; t < cycles || due.size() != 0; t++) begin
      debit  = '0;
      credit = '0;
      if (due.size() != 0 && due[0] <= t) begin
        credit = '{
            valid: 1'b1,
            op: CR_RETURN,
            vl: vl_t'(due_vl[0]),
            num_units: units_t'(due_units[0]),
            token: 1'b0
        };
        out[due_vl[0]] -= due_units[0];
        void'(due.pop_front());
        void'(due_vl.pop_front());
        void'(due_units.pop_front());
      end
      if (t < cycles && t % period == 0) begin
        int unsigned v;
        int unsigned amount;
        int unsigned held_before;
        int unsigned limit;
        v = $urandom_range(NUM_VLS - 1, 0);
        amount = $urandom_range(8, 1);
        limit = expected(v);
        check(int'(avail[v]) <= int'(limit), $sformatf(
              "vl%0d credit %0d above the rule's %0d (held %0d on vl%0d)",
              v,
              avail[v],
              limit,
              held,
              held_vl
              ));
        if (amount <= avail[v]) begin
          debit = '{valid: 1'b1, vl: vl_t'(v), num_units: units_t'(amount)};
          note_head_paid(v, amount);
          held_before = allowed(int'(held_vl));
          out[v] += amount;
          if (held && v != int'(held_vl)) begin
            int unsigned held_after = allowed(int'(held_vl));
            check(held_after >= held_before, $sformatf(
                  "debit of %0d on vl%0d lowered the held vl%0d from %0d to %0d",
                  amount,
                  v,
                  held_vl,
                  held_before,
                  held_after
                  ));
          end
          due.push_back(t + $urandom_range(40, 10));
          due_vl.push_back(v);
          due_units.push_back(amount);
          sent++;
        end
      end
      @(negedge clk);
    end
    debit  = '0;
    credit = '0;
    watch  = 1'b0;
    check(sent >= cycles / 16, $sformatf("only %0d packets sent in %0d cycles", sent, cycles));
  endtask

  // A debit of another VL under a hold that its headroom pays, while the held VL leaves a few
  // spare units. The spare pool must not lose that debit a second time.
  function automatic void note_head_paid(int unsigned v, int unsigned amount);
    int unsigned spare;
    if (!held || v == int'(held_vl) || amount >= headroom(v)) return;
    spare = spare_pool(int'(held_vl));
    if (spare > 0 && spare <= RESERVE) head_paid_seen++;
  endfunction

  task automatic headroom_debits(string when);
    int unsigned amount;
    cap = units_t'(TIGHT_CAP);
    held = 1'b1;
    held_vl = vl_t'($urandom_range(NUM_VLS - 1, 0));
    settle_and_check($sformatf("%s, vl%0d held, cap %0d, idle", when, held_vl, cap));
    check(
        spare_pool(int'(held_vl)) > 0 && spare_pool(int'(held_vl)) <= RESERVE, $sformatf(
        "%s: spare pool of vl%0d is %0d, not a few units", when, held_vl, spare_pool(int'(held_vl))
        ));
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (v == int'(held_vl)) continue;

      // Two debits under the reserve, the second while the first is still in the window
      watch = 1'b1;
      for (int unsigned k = 0; k < 2; k++) begin
        amount = RESERVE / 4;
        check(amount <= avail[v], $sformatf(
              "%s: vl%0d credit %0d below %0d", when, v, avail[v], amount));
        debit = '{valid: 1'b1, vl: vl_t'(v), num_units: units_t'(amount)};
        note_head_paid(v, amount);
        out[v] += amount;
        @(negedge clk);
        debit = '0;
        repeat (2) @(negedge clk);
      end
      repeat (SETTLE) @(negedge clk);
      watch = 1'b0;
      settle_and_check($sformatf("%s, vl%0d debited under its reserve", when, v));

      // Returns, a cycle apart
      watch = 1'b1;
      send(CR_RETURN, v, RESERVE / 4);
      send(CR_RETURN, v, RESERVE / 4);
      watch = 1'b0;
      settle_and_check($sformatf("%s, vl%0d returned", when, v));
    end
    held = 1'b0;
    cap  = units_t'(CAP);
    settle_and_check({when, ", hold released after headroom debits"});
  endtask

  // One VL held at each cap, first at the cycle of a packet every eighth cycle, then in every
  // cycle, so that the debits in flight overlap
  task automatic held_phases(string when);
    foreach (cap_choice[k]) begin
      cap = units_t'(cap_choice[k]);
      held = 1'b1;
      held_vl = vl_t'($urandom_range(NUM_VLS - 1, 0));
      settle_and_check($sformatf("%s, vl%0d held, cap %0d", when, held_vl, cap));
      traffic(300);
      settle_and_check($sformatf("%s, vl%0d held, cap %0d, after traffic", when, held_vl, cap));
      traffic(300, 1);
      settle_and_check($sformatf("%s, vl%0d held, cap %0d, after dense traffic", when, held_vl, cap
                       ));
    end
    held = 1'b0;
    cap  = units_t'(CAP);
    settle_and_check({when, ", hold released"});
    traffic(300, 1);
    settle_and_check({when, ", after dense traffic without a hold"});
  endtask

  task automatic reset_pulse();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    link_up = 1'b0;
    debit   = '0;
    credit  = '0;
    clear_session();
    reset_pulse();
    repeat (2) @(negedge clk);

    // Link-up, advertisement and traffic
    link_up = 1'b1;
    @(negedge clk);
    advertise("first session");
    traffic(400);
    settle_and_check("first session, after traffic");
    held_phases("first session");
    headroom_debits("first session");

    // Reset while the link stays up, with the peer's advertisement arriving in the first cycle
    // after it, as when the reset comes just after link-up and the link layer drops the link
    // only later. Nothing may be sent before POOL.
    reset_pulse();
    clear_session();
    advertise("reset with the link up");
    traffic(200);
    settle_and_check("reset with the link up, after traffic");

    // Link drop, then a fresh session
    link_up = 1'b0;
    clear_session();
    repeat (3) @(negedge clk);
    settle_and_check("link down");
    link_up = 1'b1;
    @(negedge clk);
    advertise("second link-up");
    traffic(200);
    settle_and_check("second link-up, after traffic");
    held_phases("second link-up");
    headroom_debits("second link-up");

    check(reach_seen != 0 && reach_clear_seen != 0, $sformatf(
          "reach of the largest packet in %0d checks and below it in %0d, both expected",
          reach_seen,
          reach_clear_seen
          ));
    check(fall_checks != 0 && head_paid_seen != 0, $sformatf(
          "%0d cycles of the fall check and %0d held debits paid by headroom, both expected",
          fall_checks,
          head_paid_seen
          ));
    if (failures != 0) $fatal(1, "TEST tx_credit: FAILED (%0d of %0d checks)", failures, checks);
    $display(
        "TEST tx_credit: PASSED (%0d checks, %0d cycles of the fall check, %0d held debits paid by headroom)",
        checks, fall_checks, head_paid_seen);
    $finish;
  end

endmodule
