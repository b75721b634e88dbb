// Input buffer of one port: the cell store, the read engine and the credit manager

`include "gd_assert.svh"

module gd_ibuf
  import gd_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Only the reserve and the active VL count are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       link_up_i,
    input  wr_t                        wr_i,
    input  ret_t                       ret_i,
    input  cnt_evt_t                   cnt_i,
    input  vmask_t                     tok_take_i,
    input  vmask_t                     tok_ret_i,
    output hcell_t                     hcell_o,
    input  grant_t                     grant_i,
    input  pmask_t     [NUM_PORTS-1:0] peer_serv_i,
    input  logic       [NUM_PORTS-1:0] peer_done_i,
    input  pmask_t                     room_i,
    output rd_flit_t                   rd_o,
    output rd_issue_t                  issue_o,
    output logic                       done_o,
    output pmask_t                     serv_o,
    output depart_t                    depart_o,
    output credit_t                    credit_o,
    output cause_vec_t                 cause_o,
    output units_t     [  NUM_VLS-1:0] room_o,
    output units_t     [  NUM_VLS-1:0] spare_o,
    output logic                       init_done_o,
    output logic                       empty_o
);

  // Store and read engine
  logic                     rd_intent;
  logic                     rd_intent_bank;
  logic       [        1:0] rd_block;
  logic                     rd_req;
  cell_t                    rd_cell;
  flit_data_t               rd_data;
  logic                     link_re;
  cell_t                    link_raddr;
  cell_t                    link_rdata;
  logic                     count_re;
  cell_t                    count_raddr;
  flits_t                   count_rdata;
  logic                     free;
  cell_t                    free_cell;
  vl_t                      free_vl;
  logic                     wr_open;
  cell_t                    wr_hcell;
  flits_t                   wr_count;
  cell_t                    wr_last;
  logic                     wr_open_next;
  flits_t                   wr_count_next;
  logic                     commit;
  vl_t                      commit_vl;
  logic                     overrun;
  logic                     head_lost;
  logic                     store_idle;
  logic                     store_init_done;
  logic                     read_busy;
  ret_t                     done_ret;
  pmask_t                   out_busy;

  // Credit manager
  logic                     credit_up;
  logic                     credit_open;
  units_t     [NUM_VLS-1:0] reserve;
  units_t     [NUM_VLS-1:0] reserve_next;
  ret_t                     ret_q;
  ret_t                     ret_d;

  gd_ibuf_store u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_i            (wr_i),
      .rd_intent_i     (rd_intent),
      .rd_intent_bank_i(rd_intent_bank),
      .rd_block_o      (rd_block),
      .rd_req_i        (rd_req),
      .rd_cell_i       (rd_cell),
      .rd_data_o       (rd_data),
      .link_re_i       (link_re),
      .link_raddr_i    (link_raddr),
      .link_rdata_o    (link_rdata),
      .count_re_i      (count_re),
      .count_raddr_i   (count_raddr),
      .count_rdata_o   (count_rdata),
      .free_i          (free),
      .free_cell_i     (free_cell),
      .wr_open_o       (wr_open),
      .wr_hcell_o      (wr_hcell),
      .wr_count_o      (wr_count),
      .wr_last_o       (wr_last),
      .wr_open_next_o  (wr_open_next),
      .wr_count_next_o (wr_count_next),
      .hcell_o         (hcell_o),
      .commit_o        (commit),
      .commit_vl_o     (commit_vl),
      .overrun_o       (overrun),
      .head_lost_o     (head_lost),
      .idle_o          (store_idle),
      .init_done_o     (store_init_done)
  );

  // Outputs that the read engines of every input, this one included, hold past this cycle. Each
  // engine's mask leaves a register and only its done comes late, so the end of a packet reaches
  // another input's take through one net and this OR.
  always_comb begin
    out_busy = '0;
    for (int unsigned k = 0; k < NUM_PORTS; k++) begin
      out_busy |= peer_done_i[k] ? '0 : peer_serv_i[k];
    end
  end

  gd_ibuf_read u_read (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .grant_i         (grant_i),
      .out_busy_i      (out_busy),
      .room_i          (room_i),
      .rd_intent_o     (rd_intent),
      .rd_intent_bank_o(rd_intent_bank),
      .rd_block_i      (rd_block),
      .rd_req_o        (rd_req),
      .rd_cell_o       (rd_cell),
      .rd_data_i       (rd_data),
      .link_re_o       (link_re),
      .link_raddr_o    (link_raddr),
      .link_rdata_i    (link_rdata),
      .count_re_o      (count_re),
      .count_raddr_o   (count_raddr),
      .count_rdata_i   (count_rdata),
      .free_o          (free),
      .free_cell_o     (free_cell),
      .free_vl_o       (free_vl),
      .wr_open_i       (wr_open),
      .wr_hcell_i      (wr_hcell),
      .wr_count_i      (wr_count),
      .wr_last_i       (wr_last),
      .wr_open_next_i  (wr_open_next),
      .wr_count_next_i (wr_count_next),
      .rd_o            (rd_o),
      .issue_o         (issue_o),
      .done_o          (done_o),
      .depart_o        (depart_o),
      .ret_o           (done_ret),
      .busy_o          (read_busy),
      .serv_o          (serv_o)
  );

  gd_ibuf_credit u_credit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reserve_i     (cfg_i.reserve),
      .active_vls_i  (cfg_i.active_vls),
      .link_up_i     (link_up_i),
      .init_done_i   (store_init_done),
      .idle_i        (store_idle && !read_busy),
      .done_ret_i    (done_ret),
      .ret_i         (ret_i),
      .tok_take_i    (tok_take_i),
      .tok_ret_i     (tok_ret_i),
      .credit_o      (credit_o),
      .up_o          (credit_up),
      .open_o        (credit_open),
      .reserve_o     (reserve),
      .reserve_next_o(reserve_next)
  );

  always_comb begin
    cause_o                = '0;
    cause_o[CAUSE_OVERRUN] = overrun;
  end

  assign init_done_o = store_init_done;

  // No cell taken, no write or grant coming in, and no read in flight. A flit leaves the read
  // engine two cycles after its issue, so the issues of the last two cycles count too.
  logic [1:0] issued_q;
  logic       empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      empty_q  <= 1'b1;
    end else begin
      issued_q <= {issued_q[0], issue_o.valid};
      empty_q  <= store_idle && !read_busy && !wr_i.valid && !wr_i.close && !grant_i.valid &&
          !issue_o.valid && (issued_q == '0) && !rd_o.valid;
    end
  end

  assign empty_o = empty_q;

  // Sender's credit as seen here
  //
  // rx swallows a packet whose charge the sender could not have held, so a sender that breaks the
  // credit rule never takes a cell from another packet. We keep the charge of every accepted
  // packet until its done return and give rx the room left for each VL under the sender's own
  // rule. A return here precedes the sender's, so a conforming sender always finds room.
  //
  // A VL holds its charge or its reserve, whichever is larger, and below_q records which. The room
  // of the next cycle misses the packet arriving on cnt_i, so we take that one off before room_q,
  // and rx takes the packet in its own charge register off room_o with the spare that we give it.
  // room_o and spare_o therefore come straight from registers, and no path runs from cnt_i back to
  // rx in the same cycle.
  //
  // The sum of the held units is too slow to follow the charges in the same cycle, so each VL's
  // room is prepared a cycle ahead (prep_q) as if no packet had come, and the packet of that cycle
  // is taken off afterwards. It costs its own VL its charge and the others what it took beyond its
  // VL's spare reserve (excess_q). The prepared room also misses what a return freed in that
  // cycle, which is registered beside it (relief_q) and added back. A return is registered first
  // and reaches room_q three cycles after done, which is still before the sender can spend it. The
  // room stays zero until the POOL message has gone out, because the sender holds no credit
  // before it.
  //
  // cnt_i comes late in the cycle, so the room of every VL is charged for each VL the packet can
  // be on, and only the select and the keep test follow the VL decode.
  localparam int unsigned VL_BITS = $clog2(NUM_VLS);
  localparam int unsigned ROOM_W = UNITS_W + VL_BITS + 2;

  // The charge on cnt_i comes from a header length of LEN_W bits, so it never needs more than
  // CHARGE_W bits, and the carry chain behind cnt_i is kept to that width.
  localparam int unsigned CHARGE_MAX = ((2 ** LEN_W - 1 + FLIT_BYTES - 1) / FLIT_BYTES) * CELL_UNITS;
  localparam int unsigned CHARGE_W = $clog2(CHARGE_MAX + 1);

  typedef logic [CHARGE_W-1:0] charge_t;
  typedef logic signed [ROOM_W-1:0] room_t;

  units_t  [NUM_VLS-1:0]              owed_q;
  units_t  [NUM_VLS-1:0]              owed_d;
  vmask_t                             below_q;
  vmask_t                             below_d;
  units_t  [NUM_VLS-1:0]              held_q;
  units_t  [NUM_VLS-1:0]              held_d;
  units_t  [NUM_VLS-1:0]              spare;
  units_t  [NUM_VLS-1:0]              spare_q;
  units_t  [NUM_VLS-1:0]              spare_d;
  logic    [UNITS_W+4:0]              held_total;
  room_t   [NUM_VLS-1:0]              prep_q;
  room_t   [NUM_VLS-1:0]              prep_d;
  vmask_t                             packet_vl_q;
  vmask_t                             packet_vl_d;
  charge_t                            packet_charge_q;
  charge_t                            packet_charge_d;
  charge_t                            excess_q;
  charge_t                            excess_d;
  charge_t [NUM_VLS-1:0]              last_step;
  units_t  [NUM_VLS-1:0]              relief_q;
  units_t  [NUM_VLS-1:0]              relief_d;
  room_t   [NUM_VLS-1:0]              room_base;
  room_t   [NUM_VLS-1:0][NUM_VLS-1:0] room_lift;
  vmask_t                             on_vl;
  vmask_t                             fits;
  logic                               fit_pick;
  units_t                             spare_pick;
  units_t  [NUM_VLS-1:0]              room_pick;
  units_t  [NUM_VLS-1:0]              room_q;
  units_t  [NUM_VLS-1:0]              room_next;
  logic                               charge_open;
  logic                               room_open;
  charge_t                            charge;

  always_comb begin
    ret_d = done_ret;
    ret_d.valid = credit_up && link_up_i && done_ret.valid;
  end

  // Charges and returns. Every VL is worked out both with and without the arriving charge, and
  // the packet's VL picks one at the end. The picks are masks because synthesis turned a select
  // into one adder behind the VL decode. A charge that wraps the count to zero is caught by
  // comparing it with the negated base.
  assign charge_open = credit_open && link_up_i;
  assign room_open   = credit_up && link_up_i;

  always_comb begin
    units_t base;
    units_t gap;
    units_t charged;
    logic   hit;
    logic   empty_select;
    logic   charged_select;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      base = owed_q[v];
      if (ret_q.valid && (32'(ret_q.vl) == v)) begin
        base = (owed_q[v] > ret_q.num_units) ? owed_q[v] - ret_q.num_units : '0;
      end
      gap = (reserve[v] > base) ? reserve[v] - base : '0;
      charged = base + cnt_i.num_units;
      hit = cnt_i.valid && (32'(cnt_i.vl) == v);

      empty_select = (gap != '0) || (base == '0);
      charged_select = (cnt_i.num_units < gap) || (cnt_i.num_units == -base);

      owed_d[v] = hit ? charged : base;
      below_d[v] = hit ? cnt_i.num_units < gap : gap != '0;
      held_d[v] = ({UNITS_W{hit && charged_select}} & reserve_next[v]) |
          ({UNITS_W{hit && !charged_select}} & charged) |
          ({UNITS_W{!hit}} & (empty_select ? reserve_next[v] : base));
      spare_d[v] = ({UNITS_W{hit && charged_select}} & (reserve_next[v] - charged)) |
          ({UNITS_W{!hit && empty_select}} & (reserve_next[v] - base));

      if (!charge_open) begin
        owed_d[v]  = '0;
        below_d[v] = 1'b1;
        held_d[v]  = reserve_next[v];
        spare_d[v] = reserve_next[v];
      end
    end
  end

  // Held units. The room is the pool less the VL's own charge and what the others hold. An empty
  // VL always holds its reserve, which covers the cycle in which the reserve is written.
  always_comb begin
    held_total = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      spare[v]   = held_q[v] - owed_q[v];
      held_total = held_total + (UNITS_W + 5)'(held_q[v]);
    end
  end

  // Room of each VL before the packet on cnt_i, which may be negative, prepared for the next cycle
  always_comb begin
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      prep_d[v] = room_t'(BUF_UNITS) - room_t'(held_total) + room_t'(held_q[v]) -
          room_t'(owed_q[v]);
    end
  end

  // Room that the return on ret_q frees, which the prepared room of the next cycle misses. The
  // returning VL gets back what its charge drops by, and the others what its held units drop by,
  // which is the part of that charge above its reserve.
  always_comb begin
    units_t owed_pick;
    units_t held_pick;
    units_t reserve_pick;
    units_t owed_drop;
    units_t over;
    units_t held_drop;
    owed_pick = '0;
    held_pick = '0;
    reserve_pick = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (32'(ret_q.vl) == v) begin
        owed_pick = owed_q[v];
        held_pick = held_q[v];
        reserve_pick = reserve[v];
      end
    end
    owed_drop = (owed_pick > ret_q.num_units) ? ret_q.num_units : owed_pick;
    over = held_pick - reserve_pick;
    held_drop = (owed_drop < over) ? owed_drop : over;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      relief_d[v] = '0;
      if (charge_open && ret_q.valid) begin
        relief_d[v] = (32'(ret_q.vl) == v) ? owed_drop : held_drop;
      end
    end
  end

  // A packet costs its own VL its whole charge and the others whatever it takes beyond its VL's
  // spare reserve. A packet within that spare leaves the other VLs at their base.
  assign charge = charge_t'(cnt_i.num_units);

  always_comb begin
    fit_pick   = 1'b0;
    spare_pick = '0;
    for (int unsigned u = 0; u < NUM_VLS; u++) begin
      on_vl[u]   = 32'(cnt_i.vl) == u;
      fits[u]    = (spare_q[u][UNITS_W-1:CHARGE_W] != '0) || (charge <= spare_q[u][CHARGE_W-1:0]);
      fit_pick   = fit_pick | (on_vl[u] & fits[u]);
      spare_pick = spare_pick | ({UNITS_W{on_vl[u]}} & spare_q[u]);
    end
  end

  // The packet as the prepared room of the next cycle will miss it. A packet beyond its VL's
  // spare has a spare below CHARGE_W bits.
  always_comb begin
    packet_vl_d     = '0;
    packet_charge_d = '0;
    excess_d        = '0;
    if (charge_open && cnt_i.valid) begin
      packet_vl_d     = on_vl;
      packet_charge_d = charge;
      if ((on_vl != '0) && !fit_pick) begin
        excess_d = charge - spare_pick[CHARGE_W-1:0];
      end
    end
  end

  // The charge is taken off the low CHARGE_W bits of a room, the bits above lose the borrow, and
  // the sign comes from them and the borrow.
  function automatic units_t charged_room(room_t room, charge_t amount);
    logic [          CHARGE_W:0] low;
    logic [UNITS_W-CHARGE_W-1:0] high;
    low  = {1'b0, room[CHARGE_W-1:0]} - {1'b0, amount};
    high = unsigned'(room[UNITS_W-1:CHARGE_W]);
    if (room[ROOM_W-1] || ((room[ROOM_W-1:CHARGE_W] == '0) && low[CHARGE_W])) begin
      return '0;
    end
    return {low[CHARGE_W] ? high - 1'b1 : high, low[CHARGE_W-1:0]};
  endfunction

  // Room of each VL after the packet of the cycle before, and that room with the spare reserve of
  // the packet's VL added
  always_comb begin
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      last_step[v] = packet_vl_q[v] ? packet_charge_q : excess_q;
      room_base[v] = prep_q[v] + room_t'(relief_q[v]) - room_t'(last_step[v]);
      for (int unsigned u = 0; u < NUM_VLS; u++) begin
        room_lift[v][u] = (u == v) ? room_base[v] : room_base[v] + room_t'(spare_q[u]);
      end
    end
  end

  // Room after the packet on cnt_i. Every room is charged before the select.
  always_comb begin
    logic on_none;
    logic keep;
    on_none = on_vl == '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      room_pick[v] = {UNITS_W{on_vl[v] || on_none}} & charged_room(room_base[v], charge);
      for (int unsigned u = 0; u < NUM_VLS; u++) begin
        if (u != v) begin
          room_pick[v] = room_pick[v] |
              ({UNITS_W{on_vl[u]}} & charged_room(room_lift[v][u], charge));
        end
      end
      keep = !cnt_i.valid || (!on_vl[v] && fit_pick);
      if (!room_open) begin
        room_next[v] = '0;
      end else if (keep) begin
        room_next[v] = room_base[v][ROOM_W-1] ? '0 : units_t'(room_base[v]);
      end else begin
        room_next[v] = room_pick[v];
      end
    end
  end

  `GD_ASSERT(a_charge_width, cnt_i.valid |-> cnt_i.num_units <= units_t'(CHARGE_MAX))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q          <= '0;
      below_q         <= '1;
      held_q          <= '0;
      ret_q           <= '0;
      relief_q        <= '0;
      room_q          <= '0;
      spare_q         <= '0;
      prep_q          <= '0;
      packet_vl_q     <= '0;
      packet_charge_q <= '0;
      excess_q        <= '0;
    end else begin
      owed_q          <= owed_d;
      below_q         <= below_d;
      held_q          <= held_d;
      ret_q           <= ret_d;
      relief_q        <= relief_d;
      room_q          <= room_next;
      spare_q         <= spare_d;
      prep_q          <= prep_d;
      packet_vl_q     <= packet_vl_d;
      packet_charge_q <= packet_charge_d;
      excess_q        <= excess_d;
    end
  end

  assign room_o  = room_q;
  assign spare_o = spare_q;

`ifndef SYNTHESIS
  units_t [NUM_VLS-1:0] held;
  units_t               cnt_spare;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      held[v] = (below_q[v] || owed_q[v] == '0) ? reserve[v] : owed_q[v];
    end
  end

  function automatic units_t packet_step(cnt_evt_t packet, units_t packet_spare, int unsigned v);
    packet_step = '0;
    if (packet.valid) begin
      if (32'(packet.vl) == v) begin
        packet_step = packet.num_units;
      end else if (packet.num_units > packet_spare) begin
        packet_step = packet.num_units - packet_spare;
      end
    end
  endfunction

  always_comb begin
    cnt_spare = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (32'(cnt_i.vl) == v) begin
        cnt_spare = spare[v];
      end
    end
  end

  // Room of the current state as the whole sum. room_q may lag it after a return and must equal
  // it where none was taken in the two cycles before.
  units_t [NUM_VLS-1:0] room_state;
  logic   [        1:0] steady_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steady_q <= '0;
    end else begin
      steady_q <= {steady_q[0], room_open && !ret_q.valid};
    end
  end

  always_comb begin
    logic [UNITS_W+4:0] room_wide;
    logic [UNITS_W+4:0] room_used;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      room_wide = (UNITS_W + 5)'(BUF_UNITS) + (UNITS_W + 5)'(held[v]);
      room_used = held_total + (UNITS_W + 5)'(owed_q[v]);
      room_state[v] = (room_wide > room_used) ? units_t'(room_wide - room_used) : '0;
    end
  end

  for (genvar v = 0; v < NUM_VLS; v++) begin : g_room_state
    `GD_ASSERT(a_held_registered, held_q[v] == held[v])
    `GD_ASSERT(a_room_within_state, $past(room_open) |-> room_q[v] <= room_state[v])
    `GD_ASSERT(a_room_state, steady_q == '1 |-> room_q[v] == room_state[v])
  end

  // Room in one cycle, with returns counted at once. The room that rx sees after taking off the
  // newer packet must never exceed it, and must equal it once no return has been counted for three
  // cycles in a session that has been up as long.
  units_t [NUM_VLS-1:0] rx_room;

  always_comb begin
    units_t newer;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      newer      = packet_step(cnt_i, cnt_spare, v);
      rx_room[v] = (room_o[v] > newer) ? room_o[v] - newer : '0;
    end
  end

  units_t [NUM_VLS-1:0] exact_owed_q;
  units_t [NUM_VLS-1:0] exact_owed_d;
  units_t [NUM_VLS-1:0] exact_spare_q;
  units_t [NUM_VLS-1:0] exact_spare_d;
  units_t [NUM_VLS-1:0] exact_room_q;
  units_t [NUM_VLS-1:0] exact_room_d;
  units_t [NUM_VLS-1:0] exact_room;
  logic   [        2:0] recent_ret_q;
  logic   [        2:0] recent_open_q;

  always_comb begin
    logic [UNITS_W+4:0] held_sum;
    logic [UNITS_W+4:0] room_wide;
    held_sum = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      exact_owed_d[v] = exact_owed_q[v];
      if (cnt_i.valid && (32'(cnt_i.vl) == v)) begin
        exact_owed_d[v] = exact_owed_d[v] + cnt_i.num_units;
      end
      if (ret_d.valid && (32'(ret_d.vl) == v)) begin
        exact_owed_d[v] = (exact_owed_d[v] > ret_d.num_units) ? exact_owed_d[v] - ret_d.num_units : '0;
      end
      if (!charge_open) begin
        exact_owed_d[v] = '0;
      end
      exact_spare_d[v] = (reserve[v] > exact_owed_d[v]) ? reserve[v] - exact_owed_d[v] : '0;
      held_sum = held_sum + (UNITS_W + 5)'(exact_owed_d[v]) + (UNITS_W + 5)'(exact_spare_d[v]);
    end
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      room_wide = (UNITS_W + 5)'(BUF_UNITS) + (UNITS_W + 5)'(exact_spare_d[v]);
      exact_room_d[v] = (charge_open && (room_wide > held_sum)) ? units_t'(room_wide - held_sum) : '0;
    end
  end

  always_comb begin
    units_t spare_used;
    units_t step;
    spare_used = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (32'(cnt_i.vl) == v) begin
        spare_used = exact_spare_q[v];
      end
    end
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      step = '0;
      if (cnt_i.valid) begin
        if (32'(cnt_i.vl) == v) begin
          step = cnt_i.num_units;
        end else if (cnt_i.num_units > spare_used) begin
          step = cnt_i.num_units - spare_used;
        end
      end
      exact_room[v] = (exact_room_q[v] > step) ? exact_room_q[v] - step : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exact_owed_q  <= '0;
      exact_spare_q <= '0;
      exact_room_q  <= '0;
      recent_ret_q  <= '0;
      recent_open_q <= '0;
    end else begin
      exact_owed_q  <= exact_owed_d;
      exact_spare_q <= exact_spare_d;
      exact_room_q  <= exact_room_d;
      recent_ret_q  <= {recent_ret_q[1:0], ret_d.valid};
      recent_open_q <= {recent_open_q[1:0], room_open};
    end
  end

  for (genvar v = 0; v < NUM_VLS; v++) begin : g_room_check
    `GD_ASSERT(a_spare_registered, spare_o[v] == spare[v])
    `GD_ASSERT(a_room_not_above_exact, rx_room[v] <= exact_room[v])
    `GD_ASSERT(a_room_exact_without_returns,
               recent_open_q == '1 && recent_ret_q == '0 |-> rx_room[v] == exact_room[v])
  end

  // Receiver invariant: every VL's reserve stays free for it while the link session runs
  logic [NUM_VLS-1:0][CELL_W:0] occupied_q;
  logic [UNITS_W+4:0]           committed_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        occupied_q[v] <= occupied_q[v] + (CELL_W + 1)'(commit && (32'(commit_vl) == v))
            - (CELL_W + 1)'(free && (32'(free_vl) == v));
      end
    end
  end

  always_comb begin
    committed_sum = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      logic [UNITS_W+4:0] amount;
      amount = (UNITS_W + 5)'(occupied_q[v]) * (UNITS_W + 5)'(CELL_UNITS);
      if (amount < (UNITS_W + 5)'(reserve[v])) begin
        amount = (UNITS_W + 5)'(reserve[v]);
      end
      committed_sum = committed_sum + amount;
    end
  end

  // Units charged to the packets in the buffer since the advertisement, the arriving one
  // included. The buffer is empty when the advertisement goes out, so while a sender keeps the
  // credit rule this sum stays within the pool.
  logic   [UNITS_W+4:0] charged_q;
  logic   [UNITS_W+4:0] charged_now;
  units_t               arrival_units;
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t                 arrival_hdr;  // only the length is used
  /* verilator lint_on UNUSEDSIGNAL */

  assign arrival_hdr = hdr_t'(wr_i.data[HDR_W-1:0]);
  assign arrival_units = pkt_units(arrival_hdr.length);
  assign charged_now = charged_q + ((wr_i.valid && wr_i.sop) ? (UNITS_W + 5)'(arrival_units) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charged_q <= '0;
    end else if (!credit_up) begin
      charged_q <= '0;
    end else begin
      charged_q <= charged_now - (done_ret.valid ? (UNITS_W + 5)'(done_ret.num_units) : '0);
    end
  end

  `GD_ASSERT(a_receiver_invariant, credit_up |-> committed_sum <= (UNITS_W + 5)'(BUF_UNITS))
  `GD_ASSERT(a_no_overrun, credit_up |-> !overrun)
  `GD_ASSERT(a_conforming_kept,
             credit_up && (charged_now <= (UNITS_W + 5)'(BUF_UNITS)) |-> !overrun)

  // rx has already sent the header of a first flit, so losing that flit would make voq pair the
  // header with the next packet's head cell
  `GD_ASSERT(a_head_kept, credit_up |-> !head_lost)
`endif

endmodule
