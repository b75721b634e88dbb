// Output slice of one port. Crossbar flits get their header VL rewritten and queue in a small
// FIFO in front of the link, and we count the backlog from the read engine's issue to the link so
// that room_o keeps it under the configured caps. We also count, per output VL, the packets
// debited to this port and not yet issued and the flits issued and not yet on the link. A token of
// VL v leaves from its own register at the next flit boundary once nothing of v is counted, ahead
// of anything queued for other VLs and, if need be, inside a packet of another VL. Every copy
// that reaches us and does not leave whole, because its link fell after its grant, is counted
// once as DEAD_LINK. The downstream credit accounting sits in gd_tx_credit.

`include "gd_assert.svh"

module gd_tx
  import gd_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Only the backlog caps and the VL cap are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 port_en_i,
    input  logic                                 hold_i,
    input  vl_t       [        1:0][NUM_SLS-1:0] sl2vl_i,
    input  epoch_t                               epoch_i,
    input  xb_flit_t                             flit_i,
    input  xb_issue_t                            issue_i,
    output logic                                 room_o,
    input  debit_t                               debit_i,
    input  logic                                 held_i,
    input  vl_t                                  held_vl_i,
    output units_t    [NUM_VLS-1:0]              avail_o,
    output flits_t    [NUM_VLS-1:0]              reach_o,
    input  vmask_t                               tok_req_i,
    output vmask_t                               tok_sent_o,
    input  logic                                 start_req_i,
    output logic                                 start_sent_o,
    input  logic                                 link_up_i,
    input  logic                                 tx_ready_i,
    input  credit_t                              tx_credit_i,
    output flit_t                                tx_flit_o,
    output logic                                 port_en_o,
    output logic                                 dead_link_o,
    output cnt_evt_t                             cnt_o,
    output logic                                 empty_o
);

  // The flit cap register is four bits wide, so 16 entries hold any legal backlog
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1) + 1;

  // Issued flits on their way through the read engine and the crossbar (4 cycles from issue_i)
  localparam int unsigned TRANSIT_DEPTH = 8;
  localparam int unsigned TRANSIT_PTR_W = $clog2(TRANSIT_DEPTH);
  localparam int unsigned TRANSIT_CNT_W = $clog2(TRANSIT_DEPTH + 1);

  localparam int unsigned BACKLOG_FLITS_W = FIFO_CNT_W + 1;
  localparam int unsigned BACKLOG_BYTES_W = 13;
  localparam int unsigned ROOM_FLITS = 1;

  localparam int unsigned VL_CNT_W = $clog2(TRANSIT_DEPTH + FIFO_DEPTH + 1);

  // Packets granted to this output whose header has not arrived yet
  localparam int unsigned PKT_CNT_W = 5;

  // Debited packets whose first flit has not been issued. The allocator hands an output on no
  // earlier than the last flit of the packet in service, and one more packet at most waits for
  // its first issue beside it. The pop follows the issue by two cycles, so the debit of the
  // packet after that can arrive before the pop, and three is the most. The queue holds four,
  // because its pointers wrap at a power of two.
  localparam int unsigned DEBIT_MOST = 3;
  localparam int unsigned DEBIT_DEPTH = 4;
  localparam int unsigned DEBIT_PTR_W = $clog2(DEBIT_DEPTH);
  localparam int unsigned DEBIT_CNT_W = $clog2(DEBIT_DEPTH + 1);

  typedef logic [VL_CNT_W-1:0] vl_cnt_t;

  typedef struct packed {
    fbytes_t bytes;
    vl_t     vl;
  } transit_t;

  typedef struct packed {
    fbytes_t    bytes;
    vl_t        vl;
    logic       sop;
    logic       eop;
    flit_data_t data;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // Backlog in transit
  logic [TRANSIT_CNT_W-1:0] transit_count_q;
  logic [BACKLOG_BYTES_W-1:0] transit_sum_q;

  // Issued flits by VL, registered at the input
  xb_issue_t issue_q;
  vl_t issue_vl;
  vl_t packet_vl_q;
  vl_t [DEBIT_DEPTH-1:0] debit_vl_q;
  logic [DEBIT_PTR_W-1:0] debit_wr_q;
  logic [DEBIT_PTR_W-1:0] debit_rd_q;
  logic [DEBIT_CNT_W-1:0] debit_fill_q;
  logic [NUM_VLS-1:0][DEBIT_CNT_W-1:0] debited_vl_q;
  transit_t [TRANSIT_DEPTH-1:0] transit_q;
  logic [TRANSIT_PTR_W-1:0] transit_wr_q;
  logic [TRANSIT_PTR_W-1:0] transit_rd_q;
  logic [TRANSIT_CNT_W-1:0] transit_fill_q;
  vl_cnt_t [NUM_VLS-1:0] transit_vl_q;
  vl_cnt_t [NUM_VLS-1:0] queued_vl_q;
  vmask_t vl_busy_q;

  // Arrival side
  logic arrival_open_q;
  logic arrival_drop_q;
  logic [PKT_CNT_W-1:0] granted_q;
  logic [PKT_CNT_W-1:0] dead_q;

  // FIFO and link side
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic [BACKLOG_BYTES_W-1:0] fifo_sum_q;
  logic head_valid;
  entry_t head;
  logic wire_open_q;
  vl_t wire_vl_q;
  logic room_q;
  logic port_en_q;
  cnt_evt_t cnt_q;

  // Tokens
  vmask_t tok_credit;
  vmask_t tok_served_q;
  vmask_t tok_asked_q;
  logic start_served_q;
  vmask_t tok_sent_q;
  logic start_sent_q;
  logic tok_out_valid_q;
  hdr_t tok_out_hdr_q;

  logic issue;
  logic arrive;
  transit_t arrive_entry;
  logic arrive_drop;
  logic accept;
  logic link_take;
  logic send;
  logic send_token;
  flit_data_t rewritten;
  hdr_t flit_hdr;
  // Only kind, VL and length of the head are read, for the counter
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t head_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue = issue_i.valid;
  assign arrive = flit_i.valid;
  assign arrive_entry = transit_q[transit_rd_q];

  // VL rewrite on the header flit
  always_comb begin
    flit_hdr  = hdr_t'(flit_i.data[HDR_W-1:0]);
    rewritten = flit_i.data;
    if (flit_i.sop) begin
      flit_hdr.vl = sl2vl_i[flit_i.bank][flit_hdr.sl];
      rewritten[HDR_W-1:0] = flit_hdr;
    end
  end

  // Arrivals are dropped while the link is down. Every packet granted before the link fell is
  // dropped too, including the part that arrives after the link is back up, because its credit
  // belonged to the old link session. Grants reach the link in grant order, so a count of
  // granted packets not yet arrived tells which headers are dead.
  //
  // link_up_i arrives late in the cycle, so it only selects or clears register inputs. A flit
  // accepted while the link is down is flushed with the FIFO and cleared from every count in
  // the same cycle, so accept and send do without it.
  logic arrive_head;
  logic arrive_dead;
  logic [PKT_CNT_W-1:0] granted_d;

  assign arrive_head = arrive & flit_i.sop;
  assign arrive_dead = flit_i.sop ? (dead_q != '0) : (arrival_open_q & arrival_drop_q);
  assign arrive_drop = !link_up_i | arrive_dead;
  assign accept = arrive & !arrive_dead;
  assign granted_d = granted_q + PKT_CNT_W'(debit_i.valid) - PKT_CNT_W'(arrive_head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_open_q <= 1'b0;
      arrival_drop_q <= 1'b0;
      granted_q      <= '0;
      dead_q         <= '0;
    end else begin
      if (arrive) begin
        arrival_open_q <= !flit_i.eop;
        arrival_drop_q <= !flit_i.eop & arrive_drop;
      end else if (!link_up_i && arrival_open_q) begin
        arrival_drop_q <= 1'b1;
      end

      granted_q <= granted_d;
      if (!link_up_i) begin
        dead_q <= granted_d;
      end else if (arrive_head && dead_q != '0) begin
        dead_q <= dead_q - 1'b1;
      end
    end
  end

  // Output VL of each issued flit. The next packet to this output can be debited before the
  // current one has issued its last flit, so the VLs of the debits queue here in grant order. The
  // first flit of a packet takes the oldest, and its other flits keep it. A debit leads the first
  // issue of its packet by a cycle at least, and the pop waits for the registered issue, so the
  // queue needs no bypass. Debits queue while the link is down too, because the read engine
  // still issues the packets granted before the link fell.
  logic debit_push;
  logic debit_pop;

  assign debit_push = debit_i.valid;
  assign debit_pop  = issue_q.valid & issue_q.sop;
  assign issue_vl   = issue_q.sop ? debit_vl_q[debit_rd_q] : packet_vl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q      <= '0;
      packet_vl_q  <= '0;
      debit_vl_q   <= '0;
      debit_wr_q   <= '0;
      debit_rd_q   <= '0;
      debit_fill_q <= '0;
    end else begin
      issue_q <= issue_i;
      if (debit_push) begin
        debit_vl_q[debit_wr_q] <= debit_i.vl;
        debit_wr_q <= debit_wr_q + 1'b1;
      end
      if (debit_pop) begin
        packet_vl_q <= debit_vl_q[debit_rd_q];
        debit_rd_q  <= debit_rd_q + 1'b1;
      end
      debit_fill_q <= debit_fill_q + DEBIT_CNT_W'(debit_push) - DEBIT_CNT_W'(debit_pop);
    end
  end

  // Packets and flits ahead of each VL's token
  logic [NUM_VLS-1:0][DEBIT_CNT_W-1:0] debited_vl_d;
  vl_cnt_t [NUM_VLS-1:0] transit_vl_d;
  vl_cnt_t [NUM_VLS-1:0] queued_vl_d;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      debited_vl_d[v] = debited_vl_q[v];
      if (debit_push && 32'(debit_i.vl) == v) begin
        debited_vl_d[v] = debited_vl_d[v] + 1'b1;
      end
      if (debit_pop && 32'(issue_vl) == v) begin
        debited_vl_d[v] = debited_vl_d[v] - 1'b1;
      end

      transit_vl_d[v] = transit_vl_q[v];
      if (issue_q.valid && 32'(issue_vl) == v) begin
        transit_vl_d[v] = transit_vl_d[v] + vl_cnt_t'(1);
      end
      if (arrive && 32'(arrive_entry.vl) == v) begin
        transit_vl_d[v] = transit_vl_d[v] - vl_cnt_t'(1);
      end

      queued_vl_d[v] = queued_vl_q[v];
      if (accept && 32'(arrive_entry.vl) == v) begin
        queued_vl_d[v] = queued_vl_d[v] + vl_cnt_t'(1);
      end
      if (send && 32'(head.vl) == v) begin
        queued_vl_d[v] = queued_vl_d[v] - vl_cnt_t'(1);
      end
      if (!link_up_i) begin
        queued_vl_d[v] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transit_wr_q   <= '0;
      transit_rd_q   <= '0;
      transit_fill_q <= '0;
      debited_vl_q   <= '0;
      transit_vl_q   <= '0;
      queued_vl_q    <= '0;
      vl_busy_q      <= '0;
    end else begin
      if (issue_q.valid) begin
        transit_wr_q <= transit_wr_q + 1'b1;
      end
      if (arrive) begin
        transit_rd_q <= transit_rd_q + 1'b1;
      end
      transit_fill_q <= transit_fill_q + TRANSIT_CNT_W'(issue_q.valid) - TRANSIT_CNT_W'(arrive);
      debited_vl_q <= debited_vl_d;
      transit_vl_q <= transit_vl_d;
      queued_vl_q <= queued_vl_d;
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        vl_busy_q[v] <= (debited_vl_d[v] != '0) || (transit_vl_d[v] != '0) ||
            (queued_vl_d[v] != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_q.valid) begin
      transit_q[transit_wr_q] <= '{bytes: issue_q.bytes, vl: issue_vl};
    end
  end

  // FIFO
  entry_t push_entry;

  always_comb begin
    push_entry.bytes = arrive_entry.bytes;
    push_entry.vl    = arrive_entry.vl;
    push_entry.sop   = flit_i.sop;
    push_entry.eop   = flit_i.eop;
    push_entry.data  = rewritten;
  end

  gd_tx_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(!link_up_i),
      .offer_i(arrive),
      .push_i (accept),
      .data_i (push_entry),
      .pop_i  (send),
      .valid_o(head_valid),
      .data_o (head),
      .count_o(fifo_count)
  );

  // Dead-link drops
  //
  // A copy is live from the acceptance of its first flit until its last flit is sent, and a fall
  // loses every live copy. A first flit that arrives to be dropped, with the link down or for a
  // grant of an earlier link session, loses its copy too. One fall can lose several copies in a
  // cycle, so the count waits in pending_q and leaves one a cycle.
  localparam int unsigned LIVE_W = FIFO_CNT_W;
  localparam int unsigned PENDING_W = FIFO_CNT_W + 1;

  logic [LIVE_W-1:0] live_q;
  logic [PENDING_W-1:0] pending_q;
  logic dead_link_q;
  logic [LIVE_W-1:0] live_up;
  logic [PENDING_W-1:0] lost_up;
  logic [PENDING_W-1:0] lost_down;

  assign live_up   = live_q + LIVE_W'(accept & flit_i.sop) - LIVE_W'(send & head.eop);
  assign lost_up   = pending_q + PENDING_W'(arrive_head & arrive_dead);
  assign lost_down = pending_q + PENDING_W'(live_q) + PENDING_W'(arrive_head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= '0;
      pending_q   <= '0;
      dead_link_q <= 1'b0;
    end else if (link_up_i) begin
      live_q      <= live_up;
      pending_q   <= lost_up - PENDING_W'(lost_up != '0);
      dead_link_q <= lost_up != '0;
    end else begin
      live_q      <= '0;
      pending_q   <= lost_down - PENDING_W'(lost_down != '0);
      dead_link_q <= lost_down != '0;
    end
  end

  assign dead_link_o = dead_link_q;

  // Link output. A token in its register goes before the FIFO head. The flit shown is held until
  // the link takes it, so a token is loaded only into a slot that is free in the next cycle.
  logic out_valid;
  logic slot_free;

  assign out_valid = tok_out_valid_q | head_valid;
  assign link_take = out_valid & tx_ready_i;
  assign send_token = link_take & tok_out_valid_q;
  assign send = link_take & !tok_out_valid_q;
  assign slot_free = !out_valid | link_take;

  always_comb begin
    tx_flit_o.valid = out_valid;
    if (tok_out_valid_q) begin
      tx_flit_o.sop = 1'b1;
      tx_flit_o.eop = 1'b1;
      tx_flit_o.data = '0;
      tx_flit_o.data[HDR_W-1:0] = tok_out_hdr_q;
    end else begin
      tx_flit_o.sop  = head.sop;
      tx_flit_o.eop  = head.eop;
      tx_flit_o.data = head.data;
    end
  end

  // Packet open on the wire after this cycle
  logic wire_open_d;
  vl_t  wire_vl_d;

  always_comb begin
    wire_open_d = wire_open_q;
    wire_vl_d   = wire_vl_q;
    if (send) begin
      wire_open_d = !head.eop;
      if (head.sop) begin
        wire_vl_d = head.vl;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wire_open_q <= 1'b0;
      wire_vl_q   <= '0;
    end else begin
      wire_open_q <= wire_open_d & link_up_i;
      wire_vl_q   <= wire_vl_d;
    end
  end

  // Token choice: the start token goes first, then the lowest requesting VL that has its token
  // credit and no flit of its own VL ahead. A token may go between two flits of a packet of
  // another VL, never inside one of its own VL. Each request is served once, which keeps a
  // request that drops a cycle late from sending twice.
  //
  // The choice is made twice, for a live link and for a dead one, and link_up_i only selects the
  // result, because it arrives too late to pass through the priority pick.
  logic   start_pick;
  vmask_t tok_waiting;
  vmask_t tok_ready;
  vmask_t tok_pick;
  vmask_t dead_pick;
  logic   tok_any;
  logic   start_load;
  logic   tok_load;
  vl_t    token_vl;
  hdr_t   token_hdr;

  assign start_pick = start_req_i & !start_served_q;

  // A token goes no earlier than the cycle after its request, and not beside a debit of its VL,
  // because vl_busy_q shows a commit only two cycles after it. Every packet of the VL committed
  // before the token's own cycle is then ahead of it, and the allocator counts an old one
  // committed later as LATE_OLD.
  always_comb begin
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      tok_waiting[v] = tok_req_i[v] && tok_asked_q[v] && !tok_served_q[v] && !vl_busy_q[v] &&
          !(debit_push && 32'(debit_i.vl) == v) && !(issue_q.valid && 32'(issue_vl) == v);
      tok_ready[v] = tok_waiting[v] && tok_credit[v] && !(wire_open_d && 32'(wire_vl_d) == v);
    end
    tok_pick  = tok_ready & (~tok_ready + vmask_t'(1'b1));
    dead_pick = tok_waiting & (~tok_waiting + vmask_t'(1'b1));
  end

  assign tok_any = |tok_pick;

  always_comb begin
    token_vl = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (tok_pick[v]) begin
        token_vl = vl_t'(v);
      end
    end
  end

  // Loads on a dead link are cleared with the token register and the token credits
  assign start_load = start_pick & slot_free;
  assign tok_load   = !start_pick & tok_any & slot_free;

  always_comb begin
    token_hdr        = '0;
    token_hdr.kind   = start_load ? KIND_START : KIND_TOKEN;
    token_hdr.vl     = start_load ? '0 : token_vl;
    token_hdr.length = len_t'(MIN_PKT_BYTES);
    token_hdr.epoch  = epoch_i;
  end

  // On a dead link the token goes nowhere and is reported at once
  logic   start_sent;
  vmask_t tok_sent;

  assign start_sent = start_pick & (slot_free | !link_up_i);
  assign tok_sent   = start_pick ? '0 : !link_up_i ? dead_pick : slot_free ? tok_pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_out_valid_q <= 1'b0;
      tok_served_q    <= '0;
      tok_asked_q     <= '0;
      start_served_q  <= 1'b0;
      tok_sent_q      <= '0;
      start_sent_q    <= 1'b0;
    end else begin
      if (!link_up_i) begin
        tok_out_valid_q <= 1'b0;
      end else if (start_load || tok_load) begin
        tok_out_valid_q <= 1'b1;
      end else if (send_token) begin
        tok_out_valid_q <= 1'b0;
      end
      tok_served_q   <= tok_req_i & (tok_served_q | tok_sent);
      tok_asked_q    <= tok_req_i;
      start_served_q <= start_req_i & (start_served_q | start_sent);
      tok_sent_q     <= tok_sent;
      start_sent_q   <= start_sent;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_load || tok_load) begin
      tok_out_hdr_q <= token_hdr;
    end
  end

  assign tok_sent_o   = tok_sent_q;
  assign start_sent_o = start_sent_q;

  // Backlog from issue to the link, kept on the unregistered issue. The crossbar hands an issue
  // on a cycle after the read engine made it, so a flit may already have been issued on the room
  // shown in this cycle. The room of the next cycle therefore counts one full flit more whenever
  // room is shown, which keeps the backlog within the caps and costs nothing while a packet
  // streams.
  logic [TRANSIT_CNT_W-1:0] transit_count_d;
  logic [BACKLOG_BYTES_W-1:0] transit_sum_d;
  logic [BACKLOG_BYTES_W-1:0] fifo_sum_d;
  logic [FIFO_CNT_W-1:0] fifo_count_d;
  logic [BACKLOG_FLITS_W-1:0] backlog_flits_d;
  logic [BACKLOG_BYTES_W-1:0] backlog_bytes_d;

  always_comb begin
    transit_count_d = transit_count_q + TRANSIT_CNT_W'(issue) - TRANSIT_CNT_W'(arrive);
    transit_sum_d   = transit_sum_q;
    if (issue) begin
      transit_sum_d = transit_sum_d + BACKLOG_BYTES_W'(issue_i.bytes);
    end
    if (arrive) begin
      transit_sum_d = transit_sum_d - BACKLOG_BYTES_W'(arrive_entry.bytes);
    end

    fifo_sum_d   = fifo_sum_q;
    fifo_count_d = fifo_count + FIFO_CNT_W'(accept) - FIFO_CNT_W'(send);
    if (accept) begin
      fifo_sum_d = fifo_sum_d + BACKLOG_BYTES_W'(push_entry.bytes);
    end
    if (send) begin
      fifo_sum_d = fifo_sum_d - BACKLOG_BYTES_W'(head.bytes);
    end

    backlog_flits_d = BACKLOG_FLITS_W'(transit_count_d) + BACKLOG_FLITS_W'(fifo_count_d);
    backlog_bytes_d = transit_sum_d + fifo_sum_d;
  end

  // Room with the FIFO as it stands and with the FIFO flushed, chosen by the link state last
  logic [BACKLOG_FLITS_W-1:0] need_flits;
  logic [BACKLOG_BYTES_W-1:0] need_bytes;
  logic room_up;
  logic room_down;

  assign need_flits = BACKLOG_FLITS_W'(ROOM_FLITS) + BACKLOG_FLITS_W'(room_q);
  assign need_bytes = BACKLOG_BYTES_W'(ROOM_FLITS * FLIT_BYTES) +
      (room_q ? BACKLOG_BYTES_W'(FLIT_BYTES) : '0);

  assign room_up = (backlog_flits_d + need_flits <= BACKLOG_FLITS_W'(cfg_i.backlog_flits)) &&
                   (backlog_bytes_d + need_bytes <= BACKLOG_BYTES_W'(cfg_i.backlog_bytes));
  assign room_down = (BACKLOG_FLITS_W'(transit_count_d) + need_flits <=
                      BACKLOG_FLITS_W'(cfg_i.backlog_flits)) &&
                     (transit_sum_d + need_bytes <= BACKLOG_BYTES_W'(cfg_i.backlog_bytes));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transit_count_q <= '0;
      transit_sum_q   <= '0;
      fifo_sum_q      <= '0;
      room_q          <= 1'b0;
    end else begin
      transit_count_q <= transit_count_d;
      transit_sum_q <= transit_sum_d;
      fifo_sum_q <= link_up_i ? fifo_sum_d : '0;
      room_q <= link_up_i ? room_up : room_down;
    end
  end

  assign room_o = room_q;

  // Credit hold, HELD_LAG cycles late
  logic [HELD_LAG-1:0] held_q;
  vl_t  [HELD_LAG-1:0] held_vl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= '0;
      held_vl_q <= '0;
    end else begin
      held_q[0]    <= held_i;
      held_vl_q[0] <= held_vl_i;
      for (int unsigned k = 1; k < HELD_LAG; k++) begin
        held_q[k]    <= held_q[k-1];
        held_vl_q[k] <= held_vl_q[k-1];
      end
    end
  end

  // Downstream credit
  gd_tx_credit u_credit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_up_i   (link_up_i),
      .vl_cap_i    (cfg_i.vl_cap),
      .debit_i     (debit_i),
      .credit_i    (tx_credit_i),
      .tok_take_i  (tok_load ? tok_pick : '0),
      .held_i      (held_q[HELD_LAG-1]),
      .held_vl_i   (held_vl_q[HELD_LAG-1]),
      .avail_o     (avail_o),
      .reach_o     (reach_o),
      .tok_credit_o(tok_credit)
  );

  // Port enable and sent-packet counter
  assign head_hdr = hdr_t'(head.data[HDR_W-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_en_q <= 1'b0;
      cnt_q     <= '0;
    end else begin
      port_en_q   <= port_en_i & !hold_i;
      cnt_q.valid <= send & head.sop & (head_hdr.kind == KIND_UC || head_hdr.kind == KIND_MC);
      if (!link_up_i) begin
        cnt_q.valid <= 1'b0;
      end
      cnt_q.vl <= head_hdr.vl;
      cnt_q.num_units <= pkt_units(head_hdr.length);
    end
  end

  assign port_en_o = port_en_q;
  assign cnt_o = cnt_q;

  // No copy granted here and not yet sent or counted
  logic empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b1;
    end else begin
      empty_q <= !debit_i.valid && !issue_i.valid && !flit_i.valid && !issue_q.valid &&
          (granted_q == '0) && (debit_fill_q == '0) && (transit_count_q == '0) &&
          (fifo_count == '0) && !arrival_open_q && !wire_open_q && (pending_q == '0) &&
          !dead_link_q;
    end
  end

  assign empty_o = empty_q;

`ifndef SYNTHESIS
  logic held;
  int unsigned debited_sum;

  always_comb begin
    debited_sum = 0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      debited_sum += 32'(debited_vl_q[v]);
    end
  end

  assign held = out_valid && !link_take && link_up_i;

  // Every copy whose first flit reached us, against those that left whole on a live link and
  // those counted
  int unsigned heads_seen;
  int unsigned whole_sent;
  int unsigned dead_counted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heads_seen   <= 0;
      whole_sent   <= 0;
      dead_counted <= 0;
    end else begin
      heads_seen <= heads_seen + 32'(arrive_head);
      whole_sent   <= whole_sent + 32'(link_up_i && tx_ready_i && tx_flit_o.valid &&
                                       !tok_out_valid_q && tx_flit_o.eop);
      dead_counted <= dead_counted + 32'(dead_link_o);
    end
  end

  // Start token of the current epoch on this link, for the ordering check
  logic   start_seen_q;
  epoch_t start_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_seen_q  <= 1'b0;
      start_epoch_q <= '0;
    end else if (!link_up_i) begin
      start_seen_q <= 1'b0;
    end else if (start_load) begin
      start_seen_q  <= 1'b1;
      start_epoch_q <= epoch_i;
    end
  end
`endif

  `GD_ASSERT(a_transit_no_overflow, issue |-> (32'(transit_count_q) < TRANSIT_DEPTH || arrive))
  `GD_ASSERT(a_arrival_was_issued, arrive |-> (transit_count_q != '0 && transit_fill_q != '0))
  `GD_ASSERT(a_arrival_vl, accept && flit_i.sop |-> (flit_hdr.vl == arrive_entry.vl))
  `GD_ASSERT(a_debit_no_overflow, debit_push |-> (32'(debit_fill_q) < DEBIT_DEPTH || debit_pop))
  `GD_ASSERT(a_issue_was_debited, debit_pop |-> (debit_fill_q != '0))
  `GD_ASSERT(a_debit_most, 32'(debit_fill_q) <= DEBIT_MOST)
  `GD_ASSERT(a_debited_by_vl, debited_sum == 32'(debit_fill_q))
  `GD_ASSERT(a_header_was_granted, arrive_head |-> (granted_q != '0))
  `GD_ASSERT(a_granted_no_overflow, debit_i.valid |-> (granted_q != '1 || arrive_head))
  `GD_ASSERT(a_fifo_no_overflow, accept |-> (32'(fifo_count) < FIFO_DEPTH))
  `GD_ASSERT(a_live_no_overflow, live_q <= LIVE_W'(FIFO_DEPTH + 1))
  `GD_ASSERT(a_pending_no_overflow, pending_q <= PENDING_W'(FIFO_DEPTH + 1))
  `GD_ASSERT(
      a_copies_balance,
      heads_seen == whole_sent + dead_counted + 32'(live_q) + 32'(pending_q) + 32'(dead_link_q))
  `GD_ASSERT(a_drained_none_live,
             (fifo_count == '0 && !arrival_open_q && !wire_open_q) |-> live_q == '0)
  `GD_ASSERT(a_token_not_in_own_vl,
             tok_load && link_up_i |-> !(wire_open_d && wire_vl_d == token_vl))
  `GD_ASSERT(a_token_has_credit, tok_load && link_up_i |-> ((tok_pick & ~tok_credit) == '0))
  `GD_ASSERT(a_start_before_token,
             tok_load && link_up_i |-> (start_seen_q && start_epoch_q == epoch_i))
  `GD_ASSERT(a_one_token_per_cycle, $onehot0({start_sent, tok_sent}))
  `GD_ASSERT(a_held_until_taken, held |=> !link_up_i || (out_valid && $stable(tx_flit_o)))
  `GD_ASSERT(a_quiet_while_down, !link_up_i ##1 !link_up_i |-> !tx_flit_o.valid)
  `GD_ASSERT_KNOWN(a_room_known, room_o)
  `GD_ASSERT_KNOWN(a_flit_valid_known, tx_flit_o.valid)
  `GD_ASSERT_KNOWN(a_sent_known, {start_sent_o, tok_sent_o})
  `GD_ASSERT_KNOWN(a_port_en_known, port_en_o)

endmodule
