// Directed cases of the multicast reservation pick on candidates one cycle old, with the expected
// holder and pointer taken from the round robin over every multicast queue
module tb_alloc_mcres;
  import gd_pkg::*;
  import gd_alloc_pkg::*;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  mc_cand_t [NUM_PORTS-1:0] cand;
  deq_t     [NUM_PORTS-1:0] deq;
  uc_hold_t [NUM_PORTS-1:0] hold;
  mc_res_t                  res;
  vl_t      [NUM_PORTS-1:0] res_vl;
  slot_t                    ptr;
  int unsigned              checks = 0;
  int unsigned              errors = 0;

  gd_alloc_mcres u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mc_cand_i(cand),
      .deq_i    (deq),
      .hold_i   (hold),
      .res_o    (res),
      .res_vl_o (res_vl),
      .ptr_o    (ptr)
  );

  always #5 clk = ~clk;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("mcres: %s", what);
    end
  endfunction

  function automatic mc_cand_t offer(int unsigned vl, pmask_t mask, bit past, bit ready = 1'b1);
    mc_cand_t c = '0;
    c.valid = 1'b1;
    c.past  = past;
    c.ready = ready;
    c.vl    = vl_t'(vl);
    c.mask  = mask;
    return c;
  endfunction

  function automatic uc_hold_t claim(int unsigned port, bit credit = 1'b0);
    uc_hold_t h = '0;
    h.valid  = 1'b1;
    h.port   = port_t'(port);
    h.credit = credit;
    h.room   = credit;
    return h;
  endfunction

  function automatic deq_t popped(int unsigned vl);
    deq_t d = '0;
    d.valid = 1'b1;
    d.q     = qidx_t'(MCQ_BASE + vl);
    return d;
  endfunction

  function automatic void quiet();
    cand = '0;
    deq  = '0;
    hold = '0;
  endfunction

  // Inputs change at the falling edge, and the registers are checked after the next rising one
  task automatic cycle();
    @(posedge clk);
    #1;
  endtask

  function automatic void expect_holder(string name, bit valid, int unsigned port, int unsigned vl,
                                        int unsigned pointer);
    check(res.valid == valid && (!valid || (int'(res.port) == port && int'(res.vl) == vl)),
          $sformatf("%s: holder %p, expected valid %0d input %0d VL %0d", name, res, valid, port,
                    vl));
    check(int'(ptr) == pointer, $sformatf("%s: pointer %0d, expected %0d", name, ptr, pointer));
  endfunction

  // Input 0 takes a reservation on VL 1, so the pointer moves to slot 2, and lets go once its
  // queue commits. The fresh holder is kept on a clear keep bit in its first cycle only.
  task automatic take_and_release();
    quiet();
    cand[0] = offer(1, pmask_t'(1), 1'b1);
    cycle();
    expect_holder("first pick", 1, 0, 1, 2);
    cand[0].keep = 1'b0;
    cycle();
    expect_holder("first cycle of the hold", 1, 0, 1, 2);
    quiet();
    deq[0] = popped(1);
    cycle();
    expect_holder("release on the commit", 0, 0, 0, 2);
    quiet();
  endtask

  // Input 1 waits on VL 0 (slot 2, at the pointer) and VL 1 (slot 3), input 3 on slot 6. Slot 2
  // commits in the cycle before, while input 1's candidate still names it. The round robin over
  // every queue takes slot 3 next, so no holder is taken until input 1 offers it.
  task automatic stale_candidate();
    cand[1] = offer(0, pmask_t'(2), 1'b1);
    cand[3] = offer(0, pmask_t'(4), 1'b1);
    deq[1]  = popped(0);
    cycle();
    expect_holder("candidate just committed", 0, 0, 0, 2);
    quiet();
    cand[1] = offer(1, pmask_t'(2), 1'b1);
    cand[3] = offer(0, pmask_t'(4), 1'b1);
    cycle();
    expect_holder("next queue of the same input", 1, 1, 1, 4);
    quiet();
    deq[1] = popped(1);
    cycle();
    quiet();
    cycle();
  endtask

  // Input 3's candidate (slot 6) is no longer ready, and input 2's (slot 4) meets input 0's
  // unicast hold on output 3. Neither may take the reservation, and the pointer stays. Input 2's
  // own hold on that output does not block its multicast.
  task automatic not_ready_and_claimed();
    cand[3] = offer(0, pmask_t'(2), 1'b1, 1'b0);
    cycle();
    expect_holder("candidate no longer ready", 0, 0, 0, 4);
    quiet();
    cand[2] = offer(0, pmask_t'(8), 1'b1);
    hold[3] = claim(0);
    cycle();
    expect_holder("candidate meets an older unicast hold", 0, 0, 0, 4);
    hold[3] = claim(2);
    cycle();
    expect_holder("candidate beside its own input's hold", 1, 2, 0, 5);
    quiet();
    deq[2] = popped(0);
    cycle();
    quiet();
    cycle();
  endtask

  // Input 2 offers slot 5, at the pointer, on output 3, which it holds itself as a credit hold,
  // and input 3 offers slot 6. A candidate on a credit-held output is passed over rather than
  // waited for, whoever holds it, so input 3 takes the reservation and the pointer moves past it.
  task automatic beside_credit_hold();
    cand[2] = offer(1, pmask_t'(8), 1'b1);
    cand[3] = offer(0, pmask_t'(2), 1'b1);
    hold[3] = claim(2, 1'b1);
    cycle();
    expect_holder("candidate on its own input's credit hold", 1, 3, 0, 7);
    quiet();
    deq[3] = popped(0);
    cycle();
    quiet();
    cycle();
  endtask

  // Input 0 takes slot 0 below the pointer while input 2 waits on slot 5. The hold outlives its
  // first cycle on a set keep bit, and a clear keep bit after that releases it with no commit.
  // Input 2 is taken only in the cycle after, since a new holder is chosen only when there is none.
  task automatic release_on_clear_keep();
    cand[0] = offer(0, pmask_t'(3), 1'b0);
    cycle();
    expect_holder("pick below the pointer", 1, 0, 0, 1);
    cand[0].keep = 1'b1;
    cand[2] = offer(1, pmask_t'(4), 1'b1);
    cycle();
    expect_holder("first cycle with a waiting candidate", 1, 0, 0, 1);
    cycle();
    expect_holder("kept on a set keep bit", 1, 0, 0, 1);
    cand[0].keep = 1'b0;
    cycle();
    expect_holder("release on a clear keep bit", 0, 0, 0, 1);
    cand[0] = '0;
    cycle();
    expect_holder("next holder after the release", 1, 2, 1, 6);
    quiet();
    deq[2] = popped(1);
    cycle();
    quiet();
    cycle();
  endtask

  initial begin
    quiet();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle();
    take_and_release();
    stale_candidate();
    not_ready_and_claimed();
    beside_credit_hold();
    release_on_clear_keep();
    if (errors == 0) $display("mcres: %0d checks passed", checks);
    else $display("mcres: FAILED, %0d of %0d checks", errors, checks);
    $finish;
  end
endmodule
