// Request stage of one input, driven as the switch drives voq, against a reference judgement

module tb_voq_req;
  import gd_pkg::*;
  import gd_alloc_pkg::*;

  localparam int unsigned INPUT_PORT = 1;
  localparam int unsigned SETTLE = 6;
  localparam int unsigned RANDOM_CYCLES = 6000;
  localparam int unsigned DISCARD_CYCLES = 2000;
  localparam int unsigned HOT_PORTS = (NUM_PORTS < 8) ? NUM_PORTS / 2 : 4;
  localparam int unsigned HOT_VLS = (NUM_VLS < 3) ? NUM_VLS : 3;
  localparam int unsigned MAX_LIVE = (CELLS < 40) ? CELLS - 8 : 32;

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;
  cfg_t cfg;
  rc_state_t rc;
  rt_t rt;
  hcell_t hcell;
  deq_t deq;
  depart_t depart;
  sl2vl_t sl2vl;
  chmask_t tok_gate;
  logic [NUM_Q-1:0] marks;
  logic [NUM_Q-1:0] starve;
  seen_t [NUM_PORTS-1:0][NUM_VLS-1:0] credit;
  debit_t [NUM_PORTS-1:0] debit;
  pmask_t up;
  pmask_t slot_busy = '1;
  vl_t [NUM_PORTS-1:0] chosen;
  // The choice that the request in M1 was formed on, as the stage registers it
  vl_t [NUM_PORTS-1:0] chosen_was = '0;
  always @(posedge clk) chosen_was <= chosen;
  uc_hold_t [NUM_PORTS-1:0] hold;
  flits_t [NUM_PORTS-1:0][NUM_VLS-1:0] reach = '1;
  mc_res_t res;
  slot_t res_ptr;

  qhead_t [NUM_Q-1:0] head;
  uc_req_t [NUM_PORTS-1:0] uc_req;
  mc_ask_t mc_req;
  disc_req_t disc_req;
  vmask_t [NUM_PORTS-1:0] vl_req;
  pmask_t starve_out;
  uc_short_t short_out;
  desc_t grant_desc;

  gd_voq #(
      .PORT_INDEX(INPUT_PORT)
  ) dut (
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
      .processed_o  (),
      .tok_ret_o    (),
      .sl2vl_i      (sl2vl),
      .tok_gate_i   (tok_gate),
      .hoq_discard_i(marks),
      .starve_i     (starve),
      .credit_i     (credit),
      .debit_i      (debit),
      .debit_free_i ('0),
      .slot_busy_i  (slot_busy),
      .up_i         (up),
      .chosen_vl_i  (chosen),
      .hold_i       (hold),
      .reach_i      (reach),
      .res_i        (res),
      .res_ptr_i    (res_ptr),
      .pend_i       ('0),
      .uc_req_o     (uc_req),
      .mc_req_o     (mc_req),
      .disc_req_o   (disc_req),
      .vl_req_o     (vl_req),
      .starve_o     (starve_out),
      .short_o      (short_out),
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

  // Reference queues and their last enqueue
  desc_t model[NUM_Q][$];
  int last_enq[NUM_Q];
  cell_t free_cells[$];
  depart_t departs[$];
  int cycle = 0;

  // Judgement of one cycle, compared at the next edge
  typedef struct {
    bit checked;
    bit vl_checked;
    bit any;
    bit cand[NUM_VLS];
    bit starving;
    bit held;
    desc_t head_of[NUM_VLS];
    bit next_ok[NUM_VLS];
    bit fit_after[NUM_VLS];
    desc_t next_of[NUM_VLS];
    bit bypass[NUM_VLS];
    vmask_t vl_low;
    vmask_t vl_high;
    // Look-past view of the VL requests: each queue's live entries, the request in M1 and the
    // slots in which the output is free
    bit head_ok[NUM_VLS];
    bit next_elig[NUM_VLS];
    bit third_sure[NUM_VLS];
    bit third_maybe[NUM_VLS];
    vl_t head_vl[NUM_VLS];
    vl_t next_vl_of[NUM_VLS];
    uc_req_t in_m1;
    vl_t chosen_m1;
    vl_t chosen_now;
    bit free_now;
    bit free_next;
    bit own_before;
    bit one_before;
    vmask_t mc_vls;
    string look;
  } uc_expect_t;

  uc_expect_t uc_expected[NUM_PORTS];
  bit mc_checked;
  bit mc_cand[NUM_VLS];
  bit mc_any;
  pmask_t mc_mask[NUM_VLS];
  bit mc_must;
  bit disc_checked;
  disc_req_t disc_expected;
  bit ready_prev[NUM_UCQ];
  uc_short_t short_expected;
  bit short_checked = 1'b0;
  // The report's last two values and whether the claim asked tx for the room in the last
  // HELD_LAG + 2 cycles, which tell whether the figures judged now are plain
  uc_short_t short_prev[2] = '{default: '0};
  bit room_prev[HELD_LAG+2] = '{default: 1'b0};
  int unsigned short_sure = 0;
  int unsigned num_barred = 0;
  int unsigned num_short = 0;
  bit judged_prev[NUM_UCQ];
  desc_t held_desc;
  bit held_valid = 1'b0;
  bit discard_phase = 1'b0;
  string group = "main";

  int unsigned checks = 0;
  int unsigned failures = 0;
  int unsigned num_uc_head = 0;
  int unsigned num_uc_none = 0;
  int unsigned num_next = 0;
  int unsigned num_bypass = 0;
  int unsigned num_bypass_next = 0;
  int unsigned num_starving = 0;
  int unsigned num_held_plain = 0;
  int unsigned num_mc = 0;
  int unsigned num_disc_queue = 0;
  int unsigned num_disc_mark = 0;
  int unsigned num_starve_flag = 0;
  int unsigned num_grant_wait = 0;
  int unsigned num_link_down = 0;
  int unsigned num_copy_old = 0;
  int unsigned num_looked_past = 0;

  // Copy VLs of each multicast head, read from the map when the packet became head
  vl_t head_copy_vl[NUM_VLS][NUM_PORTS];

  string failure_context = "";
  string output_context[NUM_PORTS];
  string mc_context;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 30) $error("voq_req cycle %0d: %s %s", cycle, what, failure_context);
    end
  endfunction

  function automatic int unsigned queue_of(desc_t d);
    if (d.discard) return DISCQ;
    if (d.mc) return MCQ_BASE + int'(d.vl);
    for (int o = 0; o < NUM_PORTS; o++) if (d.mask[o]) return o * NUM_VLS + int'(d.vl);
    return DISCQ;
  endfunction

  function automatic bit settled(int unsigned q);
    return cycle - last_enq[q] > int'(SETTLE);
  endfunction

  // Credit and gates
  function automatic int unsigned charge(desc_t d);
    return int'(pkt_units(d.length));
  endfunction

  // The broadcast credit is in cells, and the debit in units
  function automatic int unsigned credit_e(int unsigned o, vl_t v);
    int c;
    c = int'(credit[o][v]) * CELL_UNITS;
    if (debit[o].valid) c -= int'(debit[o].num_units);
    return (c < 0) ? 0 : c;
  endfunction

  // A flagged head counts toward a claim while it fits, or short of credit by no more than its
  // channel can ever hold (interface specification, Drops)
  function automatic bit counts(desc_t d, int unsigned o);
    return charge(d) <= credit_e(o, d.outvl) ||
        (int'(d.outvl) < NUM_VLS && pkt_flits(d.length) <= reach[o][d.outvl]);
  endfunction

  // Only a new packet, routed with the shadow bank, waits at a closed gate
  function automatic bit gate_open(int unsigned o, vl_t v, logic bank);
    return bank == rc.cur_bank || tok_gate[o*NUM_VLS+int'(v)];
  endfunction

  function automatic bit uc_ready(desc_t d, int unsigned o);
    return !d.discard && gate_open(o, d.outvl, d.bank);
  endfunction

  // A mark of drop belongs to the head it was set on, so it is ignored once that head has left
  function automatic bit head_marked(int unsigned q);
    return marks[q] && !(deq.valid && int'(deq.q) == q);
  endfunction

  // Head and entry behind it as the request stage sees them
  function automatic int unsigned depth_seen(int unsigned q);
    int unsigned s;
    s = model[q].size();
    if (deq.valid && int'(deq.q) == q) s--;
    return s;
  endfunction

  function automatic desc_t entry_seen(int unsigned q, int unsigned i);
    if (deq.valid && int'(deq.q) == q) return model[q][i+1];
    return model[q][i];
  endfunction

  function automatic void read_copy_vls(int unsigned q);
    desc_t h;
    if (q < MCQ_BASE || q >= MCQ_BASE + NUM_VLS || model[q].size() == 0) return;
    h = model[q][0];
    for (int o = 0; o < NUM_PORTS; o++) head_copy_vl[q-MCQ_BASE][o] = sl2vl[h.bank][o][h.sl];
  endfunction

  // The copy set leaves out every output whose link is down, and the faulty outputs of an old
  // packet
  function automatic pmask_t copy_set(desc_t h);
    return h.mask & up & ((h.bank == rc.cur_bank) ? ~cfg.faulty : '1);
  endfunction

  // A credit hold bars its channel to every entry but the holder's flagged heads (allocator
  // design, Credit hold)
  function automatic bit on_held_channel(int o, vl_t outvl);
    return hold[o].valid && hold[o].credit && outvl == hold[o].vl;
  endfunction

  function automatic bit mc_eligible(int unsigned v);
    int unsigned q;
    desc_t h;
    q = MCQ_BASE + v;
    if (deq.valid && int'(deq.q) == q) return 1'b0;
    if (model[q].size() == 0) return 1'b0;
    h = model[q][0];
    if (h.discard || head_marked(q) || copy_set(h) == '0) return 1'b0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (copy_set(h) [o]) begin
        vl_t cv;
        cv = head_copy_vl[v][o];
        if (!gate_open(o, cv, h.bank)) return 1'b0;
        if (charge(h) > credit_e(o, cv)) return 1'b0;
        if (cv != chosen[o]) return 1'b0;
        if (on_held_channel(o, cv)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Expected registers after the coming edge, from the inputs of this cycle
  function automatic void judge();
    bit mc_settled;
    bit this_settled;
    bit room_now;
    bit plain;
    mc_settled = 1'b1;
    for (int v = 0; v < NUM_VLS; v++) if (!settled(MCQ_BASE + v)) mc_settled = 1'b0;

    for (int q = 0; q < NUM_UCQ; q++) begin
      int unsigned o;
      o = q / NUM_VLS;
      judged_prev[q] = settled(q);
      ready_prev[q] = 1'b0;
      if (depth_seen(q) != 0) begin
        desc_t h;
        h = entry_seen(q, 0);
        ready_prev[q] = up[o] && uc_ready(h, o) && !head_marked(q) && counts(h, o);
      end
    end

    disc_checked = settled(DISCQ);
    for (int q = 0; q < NUM_Q; q++) if (marks[q] && !settled(q)) disc_checked = 1'b0;
    disc_expected = '0;
    if (!(deq.valid && int'(deq.q) == DISCQ) && model[DISCQ].size() != 0) begin
      disc_expected = '{valid: 1'b1, q: qidx_t'(DISCQ)};
    end else begin
      for (int q = 0; q < NUM_Q; q++) begin
        if (marks[q] && model[q].size() != 0 && !(deq.valid && int'(deq.q) == q)) begin
          disc_expected = '{valid: 1'b1, q: qidx_t'(q)};
          break;
        end
      end
    end

    for (int o = 0; o < NUM_PORTS; o++) begin
      uc_expect_t e;
      bit eligible[NUM_VLS];
      bit flagged_any;
      e = '{default: '0};
      e.checked = 1'b1;
      for (int v = 0; v < NUM_VLS; v++) if (!settled(o * NUM_VLS + v)) e.checked = 1'b0;
      e.held = hold[o].valid && int'(hold[o].port) == INPUT_PORT;
      flagged_any = 1'b0;

      for (int v = 0; v < NUM_VLS; v++) begin
        int unsigned q;
        q = o * NUM_VLS + v;
        eligible[v] = 1'b0;
        e.bypass[v] = deq.valid && int'(deq.q) == q;
        if (depth_seen(q) != 0) begin
          desc_t h;
          h = entry_seen(q, 0);
          e.head_of[v] = h;
          eligible[v] = up[o] && uc_ready(h, o) && !head_marked(q) &&
              charge(h) <= credit_e(o, h.outvl);
          if (on_held_channel(o, h.outvl) && !(e.held && starve[q] && !e.bypass[v])) begin
            if (eligible[v] && e.checked) num_barred++;
            eligible[v] = 1'b0;
          end
          if (!up[o] && e.checked) num_link_down++;
          e.fit_after[v] = charge(h) + CELL_UNITS <= credit_e(o, h.outvl);
          e.head_vl[v] = h.outvl;
          if (depth_seen(q) > 1) begin
            desc_t n;
            n = entry_seen(q, 1);
            e.next_of[v] = n;
            e.next_vl_of[v] = n.outvl;
            e.next_elig[v] = up[o] && uc_ready(n, o) &&
                charge(h) + charge(n) <= credit_e(o, n.outvl) && !on_held_channel(o, n.outvl);
            // The request stage knows the third entry's descriptor only where the queue was not
            // dequeued, so a discard entry there may still count
            if (depth_seen(q) > 2) begin
              e.third_maybe[v] = 1'b1;
              e.third_sure[v]  = !entry_seen(q, 2).discard;
            end
            e.next_ok[v] = !e.held && up[o] && uc_ready(n, o) &&
                charge(h) + charge(n) <= credit_e(o, n.outvl) && !on_held_channel(o, n.outvl);
          end
        end
        if (eligible[v]) begin
          e.head_ok[v] = 1'b1;
          if (e.held && starve[q] && !e.bypass[v]) flagged_any = 1'b1;
        end
      end

      // The request in M1 now and the slots of this output, for the look-past VL requests
      // (allocator design, VL requests)
      e.in_m1 = uc_req[o];
      e.chosen_m1 = chosen_was[o];
      e.chosen_now = chosen[o];
      e.own_before = deq.valid && !deq.discard && int'(deq.q) < NUM_UCQ &&
          int'(deq.q) / NUM_VLS == o;
      e.one_before = debit[o].num_units == units_t'(CELL_UNITS);
      e.free_now = !slot_busy[o] && !(debit[o].valid && !(e.own_before && e.one_before));
      e.free_next = !slot_busy[o] && !(debit[o].valid && !e.one_before);

      // A discard request holds back every other request of the input
      if (disc_expected.valid) begin
        for (int v = 0; v < NUM_VLS; v++) eligible[v] = 1'b0;
        flagged_any = 1'b0;
        e.vl_low = '0;
      end
      if (!disc_checked) e.checked = 1'b0;
      e.vl_checked = e.checked && mc_settled;

      e.starving   = e.held && flagged_any;
      for (int v = 0; v < NUM_VLS; v++) begin
        e.cand[v] = eligible[v] && (!e.starving || (starve[o*NUM_VLS+v] && !e.bypass[v]));
        if (e.cand[v]) e.any = 1'b1;
      end

      // A multicast head may add its copy VL; the specification does not say whether it does
      for (int v = 0; v < NUM_VLS; v++) begin
        int unsigned q;
        q = MCQ_BASE + v;
        if (model[q].size() != 0 && model[q][0].mask[o]) e.mc_vls[head_copy_vl[v][o]] = 1'b1;
      end
      uc_expected[o] = e;
      output_context[o] = (failures < 30) ? describe(o) : "";
    end

    // Report of the holder's request stage on the output this input holds. While the figures may
    // still be tx's room, a credit hold whose head has gone keeps its bar alone.
    short_expected = '0;
    this_settled = 1'b1;
    room_now = 1'b0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (hold[o].valid && int'(hold[o].port) == INPUT_PORT && hold[o].credit && hold[o].room)
        room_now = 1'b1;
    end
    plain = !(short_prev[1].valid && short_prev[1].room);
    foreach (room_prev[k]) plain &= !room_prev[k];
    for (int o = 0; o < NUM_PORTS; o++) begin
      bit stays;
      bit fits;
      bit left;
      uc_short_t lowest;
      if (!(hold[o].valid && int'(hold[o].port) == INPUT_PORT)) continue;
      stays = 1'b0;
      fits = 1'b0;
      left = 1'b0;
      lowest = '0;
      for (int v = 0; v < NUM_VLS; v++) begin
        int unsigned q;
        desc_t h;
        bit ready;
        q = o * NUM_VLS + v;
        if (!settled(q)) this_settled = 1'b0;
        if (depth_seen(q) == 0 || !starve[q] || (deq.valid && int'(deq.q) == q)) continue;
        h = entry_seen(q, 0);
        ready = up[o] && uc_ready(h, o) && !head_marked(q) && counts(h, o);
        if (!ready) continue;
        left = 1'b1;
        if (on_held_channel(o, h.outvl)) stays = 1'b1;
        if (charge(h) <= credit_e(o, h.outvl)) fits = 1'b1;
        else if (!lowest.valid || h.outvl < lowest.vl)
          lowest = '{valid: 1'b1, room: 1'b1, vl: h.outvl};
      end
      if (stays) short_expected = '{valid: 1'b1, room: 1'b1, vl: hold[o].vl};
      else if (hold[o].credit && left && !(plain && !room_now))
        short_expected = '{valid: 1'b1, room: 1'b0, vl: hold[o].vl};
      else if (plain && !room_now && !fits) short_expected = lowest;
    end
    short_prev[1] = short_prev[0];
    short_prev[0] = short_expected;
    for (int k = HELD_LAG + 1; k > 0; k--) room_prev[k] = room_prev[k-1];
    room_prev[0] = room_now;
    short_sure = this_settled ? short_sure + 1 : 0;
    short_checked = short_sure > 4;

    mc_checked = mc_settled;
    mc_any = 1'b0;
    for (int v = 0; v < NUM_VLS; v++) begin
      mc_cand[v] = mc_eligible(v);
      mc_mask[v] = (model[MCQ_BASE+v].size() != 0) ? copy_set(model[MCQ_BASE+v][0]) : '0;
      if (mc_cand[v]) mc_any = 1'b1;
    end
    if (disc_expected.valid) mc_any = 1'b0;
    if (!disc_checked) mc_checked = 1'b0;
    mc_must = mc_any && !res.valid;
    mc_context = (failures < 30) ? describe_mc() : "";

  endfunction

  // Reference view of one output, for failure messages
  function automatic string describe(int o);
    string text;
    text = $sformatf(
        "up %0b hold %p chosen %0d credit %p debit %p;",
        up[o],
        hold[o],
        chosen[o],
        credit[o],
        debit[o]
    );
    for (int v = 0; v < NUM_VLS; v++) begin
      int unsigned q;
      q = o * NUM_VLS + v;
      text = {
        text,
        $sformatf(" VL%0d depth %0d%s", v, depth_seen(q), uc_expected[o].bypass[v] ? " bypass" : "")
      };
      if (depth_seen(q) != 0) begin
        desc_t h;
        h = entry_seen(q, 0);
        text = {
          text,
          $sformatf(
              " (outvl %0d bank %0d gate %0b charge %0d credit %0d flag %0b)",
              h.outvl,
              h.bank,
              tok_gate[o*NUM_VLS+int'(h.outvl)],
              charge(
                  h
              ),
              credit_e(
                  o, h.outvl
              ),
              starve[q]
          )
        };
      end
    end
    return text;
  endfunction

  function automatic string describe_mc();
    string text;
    text = "";
    for (int v = 0; v < NUM_VLS; v++) begin
      int unsigned q;
      q = MCQ_BASE + v;
      text = {text, $sformatf(" VL%0d depth %0d", v, model[q].size())};
      if (deq.valid && int'(deq.q) == q) text = {text, " dequeued"};
      if (model[q].size() != 0) begin
        desc_t h;
        h = model[q][0];
        text = {
          text, $sformatf(" (mask %b bank %0d sl %0d charge %0d:", h.mask, h.bank, h.sl, charge(h))
        };
        for (int o = 0; o < NUM_PORTS; o++) begin
          if (h.mask[o]) begin
            vl_t cv;
            cv = head_copy_vl[v][o];
            text = {
              text,
              $sformatf(
                  " out%0d vl %0d chosen %0d up %0b gate %0b credit %0d",
                  o,
                  cv,
                  chosen[o],
                  up[o],
                  gate_open(
                      o, cv, h.bank
                  ),
                  credit_e(
                      o, cv
                  )
              )
            };
          end
        end
        text = {text, ")"};
      end
    end
    return text;
  endfunction

  // Expected VL requests of one output. A request counts as in flight where its output is free
  // for its slot and it is on the chosen VL: the one in M1 takes the queue's head as seen, and
  // the one formed in the judged cycle (r, registered now) its head or, behind the other, its next
  // entry. The one formed counts behind a longer request in M1 of another queue only if that one
  // cannot commit, whether or not it is on the chosen VL. A queue with an eligible head counts on
  // the first entry past those, and the input's only such queue on its head. Behind a dequeue the
  // stage knows only that a third entry exists, so there it counts even when that entry is a
  // discard.
  function automatic void look_past(int o, ref uc_expect_t e, input uc_req_t r);
    uc_req_t m;
    int q_now;
    int q_next;
    bit popped_now;
    bit ask_any;
    bit ask_now;
    bit one_now;
    bit ask_next;
    int taken[NUM_VLS];
    m = e.in_m1;
    e.vl_low = '0;
    e.vl_high = e.mc_vls;
    q_now = int'(m.vl);
    popped_now = e.bypass[q_now % NUM_VLS] && q_now < NUM_VLS;
    ask_any = e.free_now && (popped_now ? m.next : e.own_before ?
        (m.head && e.one_before && m.head_fit_after) : m.head);
    ask_now = ask_any && (popped_now ? (m.next_outvl == e.chosen_m1) : m.head_chosen);
    one_now = (popped_now ? m.next_cells : m.head_cells) == flits_t'(1);
    q_next = int'(r.vl);
    ask_next = r.head && e.free_next &&
        ((ask_any && q_next == q_now) ? (r.next && r.next_outvl == e.chosen_now) :
         (r.head_chosen && (!ask_any || (one_now && r.head_fit_after))));
    foreach (taken[v]) taken[v] = 0;
    if (ask_now && q_now < NUM_VLS) taken[q_now]++;
    if (ask_next && q_next < NUM_VLS) taken[q_next]++;
    for (int v = 0; v < NUM_VLS; v++) begin
      bit sole;
      if (!e.head_ok[v]) continue;
      sole = 1'b1;
      for (int u = 0; u < NUM_VLS; u++) if (u != v && e.head_ok[u]) sole = 1'b0;
      if (sole || taken[v] == 0) begin
        e.vl_low[e.head_vl[v]]  = 1'b1;
        e.vl_high[e.head_vl[v]] = 1'b1;
      end else if (taken[v] == 1) begin
        if (e.next_elig[v]) begin
          e.vl_low[e.next_vl_of[v]]  = 1'b1;
          e.vl_high[e.next_vl_of[v]] = 1'b1;
        end
      end else if (e.next_elig[v] && (e.bypass[v] ? e.third_maybe[v] : e.third_sure[v])) begin
        e.vl_low[e.next_vl_of[v]]  = 1'b1;
        e.vl_high[e.next_vl_of[v]] = 1'b1;
      end
      if (taken[v] != 0 && !sole && e.vl_checked) num_looked_past++;
    end
    if (disc_expected.valid) e.vl_low = '0;
    e.look = $sformatf(
        "in M1 %p ask %0b formed %p ask %0b free %0b%0b taken %p heads %p next %p third %p/%p",
        m, ask_now, r, ask_next, e.free_now, e.free_next, taken, e.head_ok, e.next_elig,
        e.third_sure, e.third_maybe);
  endfunction

  function automatic void compare_uc(int o);
    uc_expect_t e;
    uc_req_t r;
    e = uc_expected[o];
    r = uc_req[o];
    if (!e.checked) return;
    failure_context = output_context[o];
    look_past(o, e, r);
    if (e.vl_checked) begin
      check((vl_req[o] & e.vl_low) === e.vl_low && (vl_req[o] & ~e.vl_high) === '0, $sformatf(
            "output %0d: VL requests %b, expected at least %b and at most %b (%s)",
            o,
            vl_req[o],
            e.vl_low,
            e.vl_high,
            e.look
            ));
    end

    if (!e.any) begin
      num_uc_none++;
      check(r.head === 1'b0, $sformatf("output %0d: request %p with no eligible head", o, r));
    end else begin
      int v;
      desc_t h;
      v = int'(r.vl);
      check(r.head === 1'b1, $sformatf("output %0d: no request, eligible heads waiting", o));
      if (r.head !== 1'b1) return;
      if (v >= NUM_VLS || !e.cand[v]) begin
        check(1'b0, $sformatf("output %0d: request names VL %0d, not an eligible head", o, v));
        return;
      end
      num_uc_head++;
      if (e.bypass[v]) num_bypass++;
      if (e.starving) num_starving++;
      if (e.held && !e.starving) num_held_plain++;
      h = e.head_of[v];
      check(r.starving === e.starving, $sformatf(
            "output %0d: starving %b, expected %b", o, r.starving, e.starving));
      check(r.head_outvl === h.outvl && r.head_cells === pkt_flits(h.length
            ) && r.head_bank === h.bank && r.head_chosen === (h.outvl == chosen[o]) &&
                r.head_fit_after === e.fit_after[v],
            $sformatf(
            "output %0d VL %0d%s: head fields %p, expected outvl %0d cells %0d bank %0d chosen %0b fit_after %0b",
            o,
            v,
            e.bypass[v] ? " (bypass)" : "",
            r,
            h.outvl,
            pkt_flits(
                h.length
            ),
            h.bank,
            h.outvl == chosen[o],
            e.fit_after[v]
            ));
      check(r.next === e.next_ok[v], $sformatf(
            "output %0d VL %0d%s: next %b, expected %b",
            o,
            v,
            e.bypass[v] ? " (bypass)" : "",
            r.next,
            e.next_ok[v]
            ));
      if (e.next_ok[v] && r.next === 1'b1) begin
        desc_t n;
        n = e.next_of[v];
        num_next++;
        if (e.bypass[v]) num_bypass_next++;
        check(r.next_outvl === n.outvl && r.next_cells === pkt_flits(n.length
              ) && r.next_bank === n.bank && r.mc === 1'b0, $sformatf(
              "output %0d VL %0d%s: next fields %p, expected outvl %0d cells %0d bank %0d",
              o,
              v,
              e.bypass[v] ? " (bypass)" : "",
              r,
              n.outvl,
              pkt_flits(
                  n.length
              ),
              n.bank
              ));
      end
    end

  endfunction

  function automatic void compare_mc();
    if (!mc_checked) return;
    failure_context = mc_context;
    for (int v = 0; v < NUM_VLS; v++) begin
      desc_t h;
      if (model[MCQ_BASE+v].size() == 0) continue;
      h = model[MCQ_BASE+v][0];
      for (int o = 0; o < NUM_PORTS; o++)
      if (h.mask[o] && head_copy_vl[v][o] != sl2vl[h.bank][o][h.sl]) begin
        num_copy_old++;
        break;
      end
    end
    if (!mc_any) begin
      check(mc_req.valid === 1'b0, $sformatf("multicast request %p with no eligible head", mc_req));
      return;
    end
    if (mc_must) check(mc_req.valid === 1'b1, "no multicast request, an eligible head waits");
    if (mc_req.valid === 1'b1) begin
      int v;
      v = int'(mc_req.vl);
      if (v >= NUM_VLS || !mc_cand[v]) begin
        check(1'b0, $sformatf("multicast request names VL %0d, not an eligible head", v));
      end else begin
        desc_t h;
        h = model[MCQ_BASE+v][0];
        num_mc++;
        check(mc_req.mask === mc_mask[v] && mc_req.cells === pkt_flits(h.length
              ) && mc_req.bank === h.bank, $sformatf(
              "multicast request %p, expected mask %b cells %0d bank %0d",
              mc_req,
              mc_mask[v],
              pkt_flits(
                  h.length
              ),
              h.bank
              ));
      end
    end
  endfunction

  function automatic void compare_disc();
    if (!disc_checked) return;
    check(
        disc_req.valid === disc_expected.valid &&
              (!disc_expected.valid || disc_req.q === disc_expected.q),
        $sformatf("discard request %p, expected %p", disc_req, disc_expected));
    if (disc_expected.valid && int'(disc_expected.q) == DISCQ) num_disc_queue++;
    else if (disc_expected.valid) num_disc_mark++;
  endfunction

  // starve_o is registered: it shows the flags, dequeue and readiness of the cycle before, with
  // the link up and whether or not the head fits (allocator design, Credit hold), so each cycle
  // checks the expectation formed one cycle earlier
  bit starve_expect[NUM_PORTS];
  bit starve_known[NUM_PORTS];

  function automatic void compare_starve();
    for (int o = 0; o < NUM_PORTS; o++) begin
      bit ok;
      bit expect_flag;
      if (starve_known[o]) begin
        if (starve_expect[o]) num_starve_flag++;
        check(starve_out[o] === starve_expect[o], $sformatf(
              "output %0d: starving flag %b, expected %b", o, starve_out[o], starve_expect[o]));
      end
      ok = 1'b1;
      expect_flag = 1'b0;
      for (int v = 0; v < NUM_VLS; v++) begin
        int unsigned q;
        q = o * NUM_VLS + v;
        if (!judged_prev[q]) ok = 1'b0;
        if (starve[q] && !(deq.valid && int'(deq.q) == q) && ready_prev[q]) expect_flag = 1'b1;
      end
      starve_known[o]  = ok;
      starve_expect[o] = expect_flag;
    end
  endfunction

  function automatic void compare_heads();
    for (int q = 0; q < NUM_Q; q++) begin
      if (!settled(q)) continue;
      if (model[q].size() == 0) check(head[q].valid === 1'b0, $sformatf("queue %0d not empty", q));
      else
        check(head[q].valid === 1'b1 && head[q].desc === model[q][0], $sformatf(
              "queue %0d head %p, expected %p", q, head[q], model[q][0]));
    end
  endfunction

  // Stimulus of one cycle
  bit want_enq;
  desc_t enq_desc;
  bit want_deq;
  deq_t deq_last = '0;
  logic [NUM_Q-1:0] marks_prev = '0;
  int deq_q;
  bit deq_discard;

  function automatic desc_t random_desc();
    desc_t d;
    int unsigned kind;
    d = '0;
    d.length = len_t'($urandom_range(1400, MIN_PKT_BYTES));
    if ($urandom_range(7, 0) == 0) d.length = len_t'($urandom_range(MTU_MAX, MIN_PKT_BYTES));
    d.vl = vl_t'($urandom_range(HOT_VLS - 1, 0));
    if ($urandom_range(7, 0) == 0) d.vl = vl_t'($urandom_range(NUM_VLS - 1, 0));
    d.sl   = sl_t'($urandom_range(15, 0));
    d.bank = 1'($urandom_range(1, 0));
    kind   = $urandom_range(9, 0);
    if (discard_phase && kind == 0) begin
      d.discard = 1'b1;
    end else if (kind <= 2) begin
      d.mc   = 1'b1;
      d.mask = pmask_t'(1) << $urandom_range(NUM_PORTS - 1, 0);
      if ($urandom_range(1, 0) == 0) d.mask |= pmask_t'(1) << $urandom_range(NUM_PORTS - 1, 0);
    end else begin
      d.mask  = pmask_t'(1) << $urandom_range(HOT_PORTS - 1, 0);
      d.outvl = vl_t'($urandom_range(HOT_VLS - 1, 0));
    end
    return d;
  endfunction

  function automatic int unsigned random_credit();
    case ($urandom_range(
        7, 0
    ))
      0: return SEEN_MAX;
      1: return 0;
      default: return $urandom_range(30, 0);
    endcase
  endfunction

  task automatic randomize_inputs();
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VLS; v++) credit[o][v] = seen_t'(random_credit());
      debit[o] = '0;
      if ($urandom_range(2, 0) == 0) begin
        debit[o].valid = 1'b1;
        debit[o].vl = vl_t'($urandom_range(NUM_VLS - 1, 0));
        debit[o].num_units = units_t'($urandom_range(12, 1) * CELL_UNITS);
      end
      if ($urandom_range(3, 0) == 0) chosen[o] = vl_t'($urandom_range(HOT_VLS - 1, 0));
      slot_busy[o] = $urandom_range(2, 0) == 0;
      up[o]   = $urandom_range(7, 0) != 0 || (o < HOT_PORTS && group != "link");
      hold[o] = '0;
      // The credit group now and then gives an output the reach of a small receiver
      if (group == "credit" && $urandom_range(15, 0) == 0) begin
        for (int v = 0; v < NUM_VLS; v++) begin
          reach[o][v] = ($urandom_range(1, 0) == 0) ? '1 : flits_t'($urandom_range(12, 0));
        end
      end
      if ($urandom_range(3, 0) == 0) begin
        hold[o].valid = 1'b1;
        hold[o].port = ($urandom_range(1, 0) == 0) ? port_t'(INPUT_PORT) :
            port_t'($urandom_range(NUM_PORTS - 1, 0));
        if (group == "credit" && $urandom_range(1, 0) == 0) begin
          hold[o].credit = 1'b1;
          hold[o].room = $urandom_range(3, 0) != 0;
          hold[o].vl = vl_t'($urandom_range(HOT_VLS - 1, 0));
        end
      end
    end
    for (int c = 0; c < NUM_CH; c++) tok_gate[c] = $urandom_range(7, 0) != 0;
    // Only the hold group lets a held output meet a flagged head
    starve = '0;
    for (int q = 0; q < NUM_UCQ; q++) begin
      int unsigned o;
      o = q / NUM_VLS;
      starve[q] = $urandom_range(3, 0) == 0;
      if (group != "hold" && group != "credit" && hold[o].valid &&
          int'(hold[o].port) == INPUT_PORT)
        starve[q] = 1'b0;
    end
    if (deq_last.valid) marks[deq_last.q] = 1'b0;
    if (discard_phase)
      for (int q = 0; q < NUM_Q; q++)
        if (q != DISCQ && model[q].size() != 0 && $urandom_range(15, 0) == 0) marks[q] = 1'b1;
    res = '0;
    if ($urandom_range(7, 0) == 0) begin
      res.valid = 1'b1;
      res.port = port_t'($urandom_range(NUM_PORTS - 1, 0));
      res.vl = vl_t'($urandom_range(NUM_VLS - 1, 0));
      res.mask = pmask_t'($urandom);
    end
    res_ptr = slot_t'($urandom_range(NUM_MCQ_ALL - 1, 0));
    cfg.faulty = ($urandom_range(3, 0) == 0) ? pmask_t'($urandom) : '0;
  endtask

  task automatic random_traffic();
    int live;
    live = CELLS - free_cells.size();
    want_enq = live < int'(MAX_LIVE) && $urandom_range(1, 0) == 0;
    if (want_enq) enq_desc = random_desc();
    want_deq = 1'b0;
    if (departs.size() < 3 && $urandom_range(1, 0) == 0) begin
      int candidates[$];
      for (int q = 0; q < NUM_Q; q++)
      if (model[q].size() != 0 && settled(q)) candidates.push_back(q);
      if (candidates.size() != 0) begin
        want_deq = 1'b1;
        deq_q = candidates[$urandom_range(candidates.size()-1, 0)];
        deq_discard = deq_q == DISCQ || marks_prev[deq_q];
        if (!deq_discard && marks[deq_q]) want_deq = 1'b0;
      end
    end
  endtask

  // One cycle in two halves: check the registers of the last edge, and once the caller has set
  // this cycle's inputs, drive the queues, check the combinational outputs, judge and move the
  // model on. Inputs must change only between the halves, or the reference judges them a cycle
  // late.
  task automatic step_begin();
    @(negedge clk);
    cycle++;
    for (int o = 0; o < NUM_PORTS; o++) compare_uc(o);
    failure_context = "";
    compare_mc();
    failure_context = "";
    compare_disc();
  endtask

  task automatic step();
    step_begin();
    step_end();
  endtask

  task automatic step_end();

    rt = '0;
    hcell = '0;
    deq = '0;
    depart = '0;
    if (departs.size() != 0 && ($urandom_range(1, 0) == 1 || departs.size() >= 3))
      depart = departs.pop_front();
    if (want_deq) deq = '{valid: 1'b1, discard: deq_discard, q: qidx_t'(deq_q)};
    if (want_enq) begin
      int unsigned q;
      enq_desc.hcell = free_cells.pop_front();
      q = queue_of(enq_desc);
      rt.valid = 1'b1;
      rt.what = HP_PKT;
      rt.mc = enq_desc.mc;
      rt.vl = enq_desc.vl;
      rt.sl = enq_desc.sl;
      rt.length = enq_desc.length;
      rt.bank = enq_desc.bank;
      rt.hit = !enq_desc.discard;
      rt.discard = enq_desc.discard;
      rt.mask = enq_desc.mask;
      rt.outvl = enq_desc.outvl;
      hcell = '{valid: 1'b1, idx: enq_desc.hcell};
      model[q].push_back(enq_desc);
      last_enq[q] = cycle;
      if (model[q].size() == 1) read_copy_vls(q);
    end
    #1;

    compare_heads();
    compare_starve();
    if (short_checked) begin
      if (short_expected.valid) num_short++;
      check(short_out === short_expected, $sformatf(
            "report %p, expected %p", short_out, short_expected));
    end
    if (deq.valid) begin
      held_desc  = model[deq.q][0];
      held_valid = 1'b1;
      check(grant_desc === held_desc, $sformatf(
            "granted descriptor %p, expected %p (queue %0d)", grant_desc, held_desc, deq.q));
    end else if (held_valid) begin
      if (want_enq) num_grant_wait++;
      check(grant_desc === held_desc, $sformatf(
            "waiting grant's descriptor %p, expected %p", grant_desc, held_desc));
    end

    judge();

    if (deq.valid) begin
      desc_t d;
      d = model[deq.q].pop_front();
      read_copy_vls(deq.q);
      free_cells.push_back(d.hcell);
      departs.push_back('{valid: 1'b1, vl: d.vl, bank: d.bank});
    end
    deq_last   = deq;
    marks_prev = marks;
    want_enq   = 1'b0;
    want_deq   = 1'b0;
  endtask

  // Directed stimulus with ample credit, open gates and links up
  task automatic quiet_inputs();
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VLS; v++) credit[o][v] = seen_t'(SEEN_MAX);
      debit[o]  = '0;
      chosen[o] = '0;
      hold[o]   = '0;
    end
    slot_busy = '1;
    up = '1;
    cfg.faulty = '0;
    tok_gate = '1;
    starve = '0;
    marks = '0;
    res = '0;
  endtask

  task automatic settle_quiet();
    step_begin();
    quiet_inputs();
    step_end();
  endtask

  task automatic drain_all();
    for (int guard = 0; guard < 4000; guard++) begin
      int candidates[$];
      for (int q = 0; q < NUM_Q; q++)
      if (model[q].size() != 0 && settled(q) && !marks_prev[q]) candidates.push_back(q);
      if (candidates.size() == 0 && departs.size() == 0) begin
        bit empty;
        empty = 1'b1;
        for (int q = 0; q < NUM_Q; q++) if (model[q].size() != 0) empty = 1'b0;
        if (empty) break;
      end
      if (candidates.size() != 0 && departs.size() < 3) begin
        want_deq = 1'b1;
        deq_q = candidates[0];
        deq_discard = deq_q == DISCQ;
      end
      step();
    end
    for (int q = 0; q < NUM_Q; q++)
      check(model[q].size() == 0, $sformatf("queue %0d did not drain", q));
    repeat (SETTLE + 2) step();
  endtask

  task automatic push(int unsigned o, int unsigned v, int unsigned length, int unsigned outvl);
    enq_desc = '0;
    enq_desc.length = len_t'(length);
    enq_desc.vl = vl_t'(v);
    enq_desc.mask = pmask_t'(1) << o;
    enq_desc.outvl = vl_t'(outvl);
    enq_desc.sl = sl_t'(v);
    want_enq = 1'b1;
    step();
  endtask

  task automatic pop(int unsigned q);
    want_deq = 1'b1;
    deq_q = q;
    deq_discard = 1'b0;
  endtask

  task automatic push_mc(int unsigned v, pmask_t mask, int unsigned sl);
    enq_desc = '0;
    enq_desc.length = len_t'(64);
    enq_desc.vl = vl_t'(v);
    enq_desc.mc = 1'b1;
    enq_desc.mask = mask;
    enq_desc.sl = sl_t'(sl);
    want_enq = 1'b1;
    step();
  endtask

  // A map write while a multicast packet is head reaches the packets behind it but not the head.
  // With the chosen VL at 0 the head stays eligible on its old VL 0, and the next one, which
  // reads VL 1 on output 0, must not be asked for.
  task automatic directed_copy_vls();
    int unsigned start_count;
    int unsigned q;
    q = MCQ_BASE;
    settle_quiet();
    sl2vl[0][0][3] = '0;
    sl2vl[0][2][3] = '0;
    for (int i = 0; i < 3; i++) push_mc(0, pmask_t'(5), 3);
    repeat (SETTLE + 1) step();
    sl2vl[0][0][3] = vl_t'(1);
    start_count = num_mc;
    repeat (SETTLE + 1) step();
    check(num_mc >= start_count + SETTLE, $sformatf(
          "directed copy VLs: %0d requests of the old head, expected %0d",
          num_mc - start_count,
          SETTLE + 1
          ));
    pop(q);
    step();
    start_count = num_mc;
    repeat (SETTLE + 1) step();
    check(num_mc == start_count, $sformatf(
          "directed copy VLs: %0d requests of the new head on VL 1", num_mc - start_count));
    drain_all();
  endtask

  // The queue committed in the cycle before shows its second entry as head and its third as next,
  // once on its own and on two dequeues in a row, with the credit exactly covering both entries
  task automatic directed_bypass();
    int unsigned o;
    int unsigned q;
    int unsigned start_count;
    o = HOT_PORTS - 1;
    q = o * NUM_VLS;
    settle_quiet();
    drain_all();
    push(o, 0, 100, 0);
    push(o, 0, 3 * FLIT_BYTES, 1 % NUM_VLS);
    push(o, 0, 5 * FLIT_BYTES, 0);
    push(o, 0, 2 * FLIT_BYTES, 1 % NUM_VLS);
    push(o, 0, 7 * FLIT_BYTES, 0);
    repeat (SETTLE + 1) step();
    start_count = num_bypass_next;

    pop(q);
    step();
    step();
    step_begin();
    credit[o][0] = seen_t'(12);
    credit[o][1%NUM_VLS] = seen_t'(12);
    pop(q);
    step_end();
    pop(q);
    step();
    step_begin();
    credit[o][0] = seen_t'(SEEN_MAX);
    credit[o][1%NUM_VLS] = seen_t'(SEEN_MAX);
    step_end();
    repeat (2) step();
    check(num_bypass_next >= start_count + 3, $sformatf(
          "directed bypass: %0d bypass requests with a next entry, expected 3",
          num_bypass_next - start_count
          ));

    // The grant of the first entry waits while the queue behind it fills and moves on
    pop(q);
    step();
    for (int i = 0; i < 5; i++) push(o, 0, 64 * (i + 1), 0);
    repeat (SETTLE + 1) step();
    drain_all();
  endtask

  initial begin
    void'($value$plusargs("GROUP=%s", group));
    if (group != "main" && group != "hold" && group != "link" && group != "credit")
      $fatal(1, "unknown group %s", group);
    rst_n = 1'b0;
    cfg = '0;
    cfg.active_vls = 4'(NUM_VLS);
    rc = '0;
    rc.active = 1'b1;
    rc.cur_bank = 1'b1;
    rt = '0;
    hcell = '0;
    deq = '0;
    depart = '0;
    want_enq = 1'b0;
    want_deq = 1'b0;
    for (int b = 0; b < 2; b++)
    for (int o = 0; o < NUM_PORTS; o++)
    for (int s = 0; s < NUM_SLS; s++) sl2vl[b][o][s] = vl_t'($urandom_range(HOT_VLS - 1, 0));
    for (int c = 0; c < CELLS; c++) free_cells.push_back(cell_t'(c));
    for (int q = 0; q < NUM_Q; q++) last_enq[q] = -100;
    for (int q = 0; q < NUM_UCQ; q++) judged_prev[q] = 1'b0;
    for (int o = 0; o < NUM_PORTS; o++) starve_known[o] = 1'b0;
    quiet_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int q = 0; q < NUM_UCQ; q++) begin
      ready_prev[q]  = 1'b0;
      judged_prev[q] = 1'b1;
    end

    directed_bypass();

    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      step_begin();
      randomize_inputs();
      random_traffic();
      step_end();
    end
    settle_quiet();
    drain_all();

    discard_phase = 1'b1;
    for (int i = 0; i < DISCARD_CYCLES; i++) begin
      step_begin();
      randomize_inputs();
      random_traffic();
      step_end();
    end
    discard_phase = 1'b0;
    settle_quiet();
    drain_all();

    directed_copy_vls();

    // The checks above must have met every kind of case
    check(num_uc_head >= 500, $sformatf("only %0d unicast requests checked", num_uc_head));
    check(num_bypass >= 50, $sformatf("only %0d requests through the bypass", num_bypass));
    check(num_bypass_next >= 10, $sformatf(
          "only %0d bypass requests with a next entry", num_bypass_next));
    check(num_next >= 100, $sformatf("only %0d next entries checked", num_next));
    if (group == "hold" || group == "credit")
      check(num_starving >= 20, $sformatf("only %0d starving requests", num_starving));
    if (group == "credit")
      check(num_barred >= 20 && num_short >= 20, $sformatf(
            "only %0d barred heads and %0d reports", num_barred, num_short));
    check(num_held_plain >= 20, $sformatf(
          "only %0d requests on held outputs without a flag", num_held_plain));
    if (group == "link")
      check(num_link_down >= 20, $sformatf("only %0d unicast heads met a link down", num_link_down
            ));
    check(num_mc >= 20, $sformatf("only %0d multicast requests", num_mc));
    check(num_copy_old >= SETTLE, $sformatf(
          "only %0d multicast checks with copy VLs older than the map", num_copy_old));
    check(num_disc_queue >= 10 && num_disc_mark >= 10, $sformatf(
          "only %0d discard-queue and %0d marked picks", num_disc_queue, num_disc_mark));
    check(num_starve_flag >= 20, $sformatf("only %0d starving flags raised", num_starve_flag));
    check(num_grant_wait >= 20, $sformatf("only %0d waiting grants under enqueue", num_grant_wait));
    check(num_looked_past >= 30, $sformatf(
          "only %0d VL requests checked past a request in flight", num_looked_past));

    if (failures != 0)
      $fatal(1, "TEST voq_req %s: FAILED (%0d of %0d checks)", group, failures, checks);
    $display(
        "TEST voq_req %s: PASSED (%0d checks: %0d unicast, %0d empty, %0d next, %0d bypass, %0d bypass with next, %0d starving, %0d held plain, %0d multicast, %0d+%0d discard, %0d starving flags, %0d waiting grants, %0d barred heads, %0d reports, %0d VL requests past a request in flight)",
        group, checks, num_uc_head, num_uc_none, num_next, num_bypass, num_bypass_next,
        num_starving, num_held_plain, num_mc, num_disc_queue, num_disc_mark, num_starve_flag,
        num_grant_wait, num_barred, num_short, num_looked_past);
    $finish;
  end

endmodule
