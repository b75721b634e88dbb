// Virtual output queue unit testbench

module tb_voq;
  import gd_pkg::*;

  localparam int unsigned ROUNDS = 4;
  localparam int unsigned PACKETS = 48;

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;
  cfg_t cfg;
  rc_state_t rc;
  rt_t rt;
  hcell_t hcell;
  deq_t deq;
  depart_t depart;
  qhead_t [NUM_Q-1:0] head;
  qhead_t [NUM_Q-1:0] next;
  qhead_t [NUM_Q-1:0] third;
  vmask_t processed;
  vmask_t tok_ret;
  desc_t grant_desc;
  desc_t granted;
  logic granted_valid;

  gd_voq dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .rc_i         (rc),
      .swap_i       (1'b0),
      .rt_i         (rt),
      .hcell_i      (hcell),
      .deq_i        (deq),
      .depart_i     (depart),
      .head_o       (head),
      .processed_o  (processed),
      .tok_ret_o    (tok_ret),
      .sl2vl_i      ('0),
      .tok_gate_i   ('0),
      .hoq_discard_i('0),
      .starve_i     ('0),
      .credit_i     ('0),
      .debit_i      ('0),
      .debit_free_i ('0),
      .slot_busy_i  ('1),
      .up_i         ('0),
      .chosen_vl_i  ('0),
      .hold_i       ('0),
      .reach_i      ('1),
      .res_i        ('0),
      .res_ptr_i    ('0),
      .pend_i       ('0),
      .uc_req_o     (),
      .mc_req_o     (),
      .disc_req_o   (),
      .vl_req_o     (),
      .starve_o     (),
      .short_o      (),
      .mc_cand_o    (),
      .uc_mark_o    (),
      .uc_old_mark_o(),
      .mc_mark_o    (),
      .mc_old_mark_o(),
      .wanted_o     (),
      .hol_wait_o   (),
      .grant_desc_o (grant_desc),
      .grant_mask_i ('0),
      .pop_o        (),
      .grant_keep_o (),
      .sent_o       (),
      .trim_i       ('0),
      .dead_o       (),
      .empty_o      ()
  );

  // The second and third entries, which the voq keeps for its request stage
  assign next  = dut.next_q;
  assign third = dut.third_eff;

  // The granted descriptor is the head of the dequeued queue in the cycle of the dequeue, and
  // stays until the next dequeue
  always @(posedge clk) begin
    if (rst_n && granted_valid) begin
      check(grant_desc === granted, $sformatf(
            "granted descriptor %p, expected %p", grant_desc, granted));
    end
  end

  // Reference queues of descriptors, by queue index
  desc_t model[NUM_Q][$];
  depart_t departs[$];
  int unsigned checks = 0;
  int unsigned failures = 0;
  int unsigned late_cells = 0;
  int unsigned early_cells = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 20) $error("voq: %s", what);
    end
  endfunction

  function automatic int unsigned queue_of(desc_t d);
    if (d.discard) return DISCQ;
    if (d.mc) return MCQ_BASE + int'(d.vl);
    for (int o = 0; o < NUM_PORTS; o++) if (d.mask[o]) return o * NUM_VLS + int'(d.vl);
    return DISCQ;
  endfunction

  // Unicast, multicast or discarded packet with a random output set
  function automatic desc_t random_desc(cell_t head_cell);
    desc_t d;
    int unsigned kind;
    d = '0;
    d.hcell = head_cell;
    d.length = len_t'($urandom_range(MTU_MAX, MIN_PKT_BYTES));
    d.vl = vl_t'($urandom_range(NUM_VLS - 1, 0));
    d.sl = sl_t'($urandom_range(15, 0));
    kind = $urandom_range(9, 0);
    if (kind == 0) begin
      d.discard = 1'b1;
    end else if (kind <= 2) begin
      d.mc   = 1'b1;
      d.mask = pmask_t'($urandom_range(2 ** NUM_PORTS - 1, 1));
    end else begin
      d.mask  = pmask_t'(1) << $urandom_range(NUM_PORTS - 1, 0);
      d.outvl = vl_t'($urandom_range(NUM_VLS - 1, 0));
    end
    return d;
  endfunction

  // Route results and head cells of one batch, each side on its own schedule. A head cell comes
  // up to six cycles after its route result or up to three cycles before it, and the offset
  // moves by at most one cycle a packet, so both sides keep packet order and each FIFO in the
  // unit holds at most a few entries.
  task automatic enqueue(int unsigned base);
    desc_t batch[PACKETS];
    int rt_at[PACKETS];
    int hc_at[PACKETS];
    int last;
    int offset;
    offset = int'($urandom_range(9, 0)) - 3;
    for (int i = 0; i < PACKETS; i++) begin
      batch[i] = random_desc(cell_t'(base + i));
      rt_at[i] = 2 * i + 4;
      offset += int'($urandom_range(2, 0)) - 1;
      offset   = (offset < -3) ? -3 : (offset > 6) ? 6 : offset;
      hc_at[i] = rt_at[i] + offset;
      if (hc_at[i] > rt_at[i]) late_cells++;
      if (hc_at[i] < rt_at[i]) early_cells++;
      model[queue_of(batch[i])].push_back(batch[i]);
    end
    last = (rt_at[PACKETS-1] > hc_at[PACKETS-1]) ? rt_at[PACKETS-1] : hc_at[PACKETS-1];

    for (int t = 0; t <= last; t++) begin
      rt <= '0;
      hcell <= '0;
      for (int i = 0; i < PACKETS; i++) begin
        if (rt_at[i] == t) begin
          rt.valid   <= 1'b1;
          rt.what    <= HP_PKT;
          rt.mc      <= batch[i].mc;
          rt.vl      <= batch[i].vl;
          rt.sl      <= batch[i].sl;
          rt.length  <= batch[i].length;
          rt.bank    <= batch[i].bank;
          rt.hit     <= !batch[i].discard;
          rt.discard <= batch[i].discard;
          rt.mask    <= batch[i].mask;
          rt.outvl   <= batch[i].outvl;
        end
        if (hc_at[i] == t) begin
          hcell.valid <= 1'b1;
          hcell.idx   <= batch[i].hcell;
        end
      end
      @(negedge clk);
    end
    rt <= '0;
    hcell <= '0;
    repeat (4) @(negedge clk);
  endtask

  // Every head against the model, then one pop of a random non-empty queue
  function automatic void check_heads();
    for (int q = 0; q < NUM_Q; q++) begin
      if (model[q].size() == 0) begin
        check(head[q].valid === 1'b0, $sformatf("queue %0d shows a head but should be empty", q));
      end else begin
        check(head[q].valid === 1'b1 && head[q].desc === model[q][0], $sformatf(
              "queue %0d head %p, expected %p", q, head[q], model[q][0]));
      end
      if (model[q].size() < 2) begin
        check(next[q].valid === 1'b0, $sformatf("queue %0d shows a second entry", q));
      end else begin
        check(next[q].valid === 1'b1 && next[q].desc === model[q][1], $sformatf(
              "queue %0d second entry %p, expected %p", q, next[q], model[q][1]));
      end
      if (model[q].size() < 3) begin
        check(third[q].valid === 1'b0, $sformatf("queue %0d shows a third entry", q));
      end else begin
        check(third[q].valid === 1'b1 && third[q].desc === model[q][2], $sformatf(
              "queue %0d third entry %p, expected %p", q, third[q], model[q][2]));
      end
    end
  endfunction

  task automatic drain();
    int waiting;
    forever begin
      int candidates[$];
      check_heads();
      for (int q = 0; q < NUM_Q; q++) if (model[q].size() != 0) candidates.push_back(q);
      deq <= '0;
      depart <= '0;

      // Departures in grant order, a few cycles behind
      if (departs.size() != 0 && ($urandom_range(1, 0) == 1 || departs.size() >= 3)) begin
        depart <= departs.pop_front();
      end

      if (candidates.size() != 0 && departs.size() < 3 && $urandom_range(3, 0) != 0) begin
        int q;
        desc_t d;
        q = candidates[$urandom_range(candidates.size()-1, 0)];
        d = model[q].pop_front();
        deq <= '{valid: 1'b1, discard: d.discard, q: qidx_t'(q)};
        granted <= d;
        granted_valid <= 1'b1;
        departs.push_back('{valid: 1'b1, vl: d.vl, bank: d.bank});
      end else if (candidates.size() == 0 && departs.size() == 0) begin
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    deq <= '0;
    depart <= '0;
    @(negedge clk);
    check_heads();
  endtask

  initial begin
    rst_n = 1'b0;
    cfg = '0;
    cfg.active_vls = 4'(NUM_VLS);
    rc = '0;
    rt = '0;
    hcell = '0;
    deq = '0;
    depart = '0;
    granted = '0;
    granted_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int r = 0; r < ROUNDS; r++) begin
      enqueue((r * PACKETS) % CELLS);
      drain();
    end

    check(late_cells >= 10, $sformatf(
          "only %0d head cells came after their route result", late_cells));
    check(early_cells >= 10, $sformatf(
          "only %0d head cells came before their route result", early_cells));
    if (failures != 0) $fatal(1, "TEST voq: FAILED (%0d of %0d checks)", failures, checks);
    $display("TEST voq: PASSED (%0d checks, %0d late and %0d early head cells)", checks,
             late_cells, early_cells);
    $finish;
  end

endmodule
