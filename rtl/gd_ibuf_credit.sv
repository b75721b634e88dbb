// Input buffer credit manager: advertises reserves and the pool after link-up, then returns data
// and token credit to the upstream sender, at most one message per cycle. We advertise only once
// the buffer has drained, because packets left from before a link-down would otherwise overrun a
// sender that starts from scratch; their returns are dropped. A token return goes out only for a
// token taken in this link session, so a token that arrived before a fall gets none, while a
// token taken during the drain keeps its return until the advertisement is done.

`include "gd_assert.svh"

module gd_ibuf_credit
  import gd_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  units_t                reserve_i,
    input  logic    [VLCNT_W-1:0] active_vls_i,
    input  logic                  link_up_i,
    input  logic                  init_done_i,
    input  logic                  idle_i,
    input  ret_t                  done_ret_i,
    input  ret_t                  ret_i,
    input  vmask_t                tok_take_i,
    input  vmask_t                tok_ret_i,
    output credit_t               credit_o,
    output logic                  up_o,
    output logic                  open_o,
    output units_t  [NUM_VLS-1:0] reserve_o,
    output units_t  [NUM_VLS-1:0] reserve_next_o
);

  localparam int unsigned VL_W = (NUM_VLS > 1) ? $clog2(NUM_VLS) : 1;

  typedef logic [VL_W-1:0] vl_index_t;

  typedef enum logic [1:0] {
    ST_DOWN      = 2'd0,
    ST_DRAIN     = 2'd1,
    ST_ADVERTISE = 2'd2,
    ST_UP        = 2'd3
  } state_e;

  state_e                state_q;
  logic    [     VL_W:0] adv_index_q;
  logic    [   VL_W-1:0] rr_q;
  units_t  [NUM_VLS-1:0] pend_units_q;
  vmask_t                pend_token_q;
  vmask_t                owed_q;
  units_t  [NUM_VLS-1:0] reserve_q;
  credit_t               credit_q;

  vmask_t                pending;
  vmask_t                owed;
  vmask_t                tok_due;
  logic                  session;
  logic                  send;
  logic    [   VL_W-1:0] pick;
  units_t                adv_units;

  // Round robin over VLs with something to return: the lowest pending VL from the pointer up,
  // else the lowest pending VL
  always_comb begin
    logic upper_found;
    logic lower_found;
    vl_index_t upper_pick;
    vl_index_t lower_pick;
    pending = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      pending[v] = (pend_units_q[v] != '0) || pend_token_q[v];
    end
    send = (state_q == ST_UP) && (pending != '0);
    upper_found = 1'b0;
    lower_found = 1'b0;
    upper_pick = rr_q;
    lower_pick = rr_q;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (pending[v] && !lower_found) begin
        lower_found = 1'b1;
        lower_pick  = VL_W'(v);
      end
      if (pending[v] && (v >= 32'(rr_q)) && !upper_found) begin
        upper_found = 1'b1;
        upper_pick  = VL_W'(v);
      end
    end
    pick = upper_found ? upper_pick : lower_pick;
  end

  // Token credits the sender spent in this session and has not been given back
  assign session = link_up_i && (state_q != ST_DOWN);
  assign owed    = owed_q | tok_take_i;
  assign tok_due = tok_ret_i & owed;

  // Reserve of one VL as advertised
  assign adv_units = (32'(adv_index_q) < 32'(active_vls_i)) ? reserve_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_DOWN;
      adv_index_q  <= '0;
      rr_q         <= '0;
      pend_units_q <= '0;
      pend_token_q <= '0;
      owed_q       <= '0;
      reserve_q    <= '0;
      credit_q     <= '0;
    end else begin
      credit_q <= '0;

      // accumulate returns, only for the sender of this link session
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        units_t amount;
        logic   token;
        amount = pend_units_q[v];
        token  = pend_token_q[v];
        if (send && (32'(pick) == v)) begin
          amount = '0;
          token  = 1'b0;
        end
        if (done_ret_i.valid && (32'(done_ret_i.vl) == v)) begin
          amount = amount + done_ret_i.num_units;
        end
        if (ret_i.valid && (32'(ret_i.vl) == v)) begin
          amount = amount + ret_i.num_units;
        end
        token = token || tok_due[v];
        if (state_q != ST_UP || !link_up_i) begin
          amount = '0;
        end
        pend_units_q[v] <= amount;
        pend_token_q[v] <= token && session;
        owed_q[v]       <= owed[v] && !tok_due[v] && session;
      end

      if (send) begin
        credit_q.valid     <= 1'b1;
        credit_q.op        <= CR_RETURN;
        credit_q.vl        <= vl_t'(pick);
        credit_q.num_units <= pend_units_q[pick];
        credit_q.token     <= pend_token_q[pick];
        rr_q               <= (32'(pick) == NUM_VLS - 1) ? '0 : pick + 1'b1;
      end

      case (state_q)
        ST_DOWN: begin
          if (link_up_i && init_done_i) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          adv_index_q <= '0;
          if (idle_i) begin
            state_q <= ST_ADVERTISE;
          end
        end
        ST_ADVERTISE: begin
          credit_q.valid <= 1'b1;
          adv_index_q    <= adv_index_q + 1'b1;
          if (32'(adv_index_q) < NUM_VLS) begin
            credit_q.op    <= CR_RESERVE;
            credit_q.vl    <= vl_t'(adv_index_q);
            credit_q.num_units <= adv_units;
            reserve_q[adv_index_q[VL_W-1:0]] <= adv_units;
          end else begin
            credit_q.op        <= CR_POOL;
            credit_q.num_units <= units_t'(BUF_UNITS);
            state_q            <= ST_UP;
          end
        end
        ST_UP:   ;
        default: ;
      endcase

      if (!link_up_i) begin
        state_q  <= ST_DOWN;
        credit_q <= '0;
      end
    end
  end

  always_comb begin
    credit_o       = credit_q;
    credit_o.valid = credit_q.valid && link_up_i;
  end

  assign up_o      = state_q == ST_UP;
  assign open_o    = (state_q == ST_ADVERTISE) || (state_q == ST_UP);
  assign reserve_o = reserve_q;

  // Reserves of the next cycle
  always_comb begin
    reserve_next_o = reserve_q;
    if (state_q == ST_ADVERTISE && 32'(adv_index_q) < NUM_VLS) begin
      reserve_next_o[adv_index_q[VL_W-1:0]] = adv_units;
    end
  end

  `GD_ASSERT(a_reserve_next, 1'b1 |=> reserve_q == $past(reserve_next_o))
  `GD_ASSERT(a_token_one_owed, session |-> (tok_take_i & (owed_q | pend_token_q)) == '0)
  `GD_ASSERT(a_token_return_owed, session |-> (tok_ret_i & ~owed) == '0)
  `GD_ASSERT(a_token_sent_in_session, credit_q.valid && credit_q.token |-> $past(session))
  `GD_COVER(c_token_return_in_drain, session && state_q != ST_UP && tok_due != '0)
  `GD_ASSERT(a_silent_when_down, !link_up_i |-> !credit_o.valid)
  `GD_ASSERT(a_one_message, credit_q.valid |-> credit_q.op != CR_RSVD)
  `GD_ASSERT(
      a_return_nonempty,
      credit_q.valid && credit_q.op == CR_RETURN |-> credit_q.num_units != '0 || credit_q.token)

endmodule
