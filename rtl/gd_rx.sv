// Receiver of one port. Flits are registered on arrival and classified at each first flit: a
// legal data packet is written to the input buffer and sends one header-path entry, tokens turn
// into start events or in-order token markers, even between two flits of a packet, and a malformed
// packet, or one whose charge exceeds the credit left on its VL, is swallowed with its charge
// returned at once. A reconfiguration token that no input channel takes gets its token credit
// back at once. The packet ends where its eop or its length comes first, and a link that falls
// closes the open packet and sends a link-down marker behind every earlier entry.

`include "gd_assert.svh"

module gd_rx
  import gd_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Broadcast structs, of which only a few fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                     cfg_i,
    input  rc_state_t                rc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  flit_t                    flit_i,
    input  logic                     link_up_i,
    input  units_t     [NUM_VLS-1:0] room_i,
    input  units_t     [NUM_VLS-1:0] spare_i,
    output wr_t                      wr_o,
    output ret_t                     ret_o,
    output hp_t                      hp_o,
    output start_t                   start_o,
    output vmask_t                   tok_take_o,
    output vmask_t                   tok_ret_o,
    output cnt_evt_t                 cnt_o,
    output cause_vec_t               cause_o,
    output logic                     empty_o
);

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_WRITE,
    RX_SKIP
  } rx_state_e;

  // Arrival register
  logic       flit_valid_q;
  logic       flit_sop_q;
  logic       flit_eop_q;
  flit_data_t flit_data_q;
  logic       link_q;
  logic       link_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q <= 1'b0;
      flit_sop_q   <= 1'b0;
      flit_eop_q   <= 1'b0;
      link_q       <= 1'b0;
      link_prev_q  <= 1'b0;
    end else begin
      flit_valid_q <= flit_i.valid;
      flit_sop_q   <= flit_i.sop;
      flit_eop_q   <= flit_i.eop;
      link_q       <= link_up_i;
      link_prev_q  <= link_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flit_i.valid) begin
      flit_data_q <= flit_i.data;
    end
  end

  // Header decode and checks
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t             hdr;  // carried fields are not decoded
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [LEN_W:0] length_limit;
  logic             length_ok;
  logic             vl_ok;
  logic             vl_active;
  logic             epoch_ok;
  logic             fits;
  flits_t           hdr_flits;
  units_t           hdr_units;
  epoch_t           next_epoch;

  assign hdr = hdr_t'(flit_data_q[HDR_W-1:0]);
  assign length_limit = {1'b0, cfg_i.mtu} + (LEN_W + 1)'(MIN_PKT_BYTES);
  assign length_ok = (hdr.length >= len_t'(MIN_PKT_BYTES)) &&
      ({1'b0, hdr.length} <= length_limit) && (hdr.length <= len_t'(MAX_PKT_BYTES));
  assign vl_ok = ({29'd0, hdr.vl} < NUM_VLS);
  assign vl_active = (VLCNT_W'(hdr.vl) < cfg_i.active_vls);
  assign next_epoch = rc_i.cur_epoch + epoch_t'(1);
  assign epoch_ok = rc_i.active ? (hdr.epoch == rc_i.target_epoch) : (hdr.epoch == next_epoch);
  assign hdr_flits = pkt_flits(hdr.length);
  assign hdr_units = pkt_units(hdr.length);

  // The room from ibuf misses the packet we accepted in the previous cycle (cnt_o), so we take it
  // off here. It costs its own VL its whole charge and the others what it takes beyond the spare
  // reserve of its VL. Adding the step to the charge rather than taking it off the room needs no
  // floor at zero, and gives the same answer because a packet of legal length has a charge of at
  // least one unit.
  units_t newest_spare;
  units_t newest_excess;

  always_comb begin
    newest_spare = '0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      if (32'(cnt_o.vl) == v) begin
        newest_spare = spare_i[v];
      end
    end
  end

  assign newest_excess = (cnt_o.num_units > newest_spare) ? cnt_o.num_units - newest_spare : '0;

  always_comb begin
    logic [UNITS_W:0] newest_step;
    fits = 1'b0;
    for (int unsigned v = 0; v < NUM_VLS; v++) begin
      newest_step = '0;
      if (cnt_o.valid) begin
        newest_step = (32'(cnt_o.vl) == v) ? {1'b0, cnt_o.num_units} : {1'b0, newest_excess};
      end
      if (32'(hdr.vl) == v) begin
        fits = {1'b0, hdr_units} + newest_step <= {1'b0, room_i[v]};
      end
    end
  end

  // A flit in the first cycle of link-up is ignored, because the sender cannot have credit or a
  // start request yet, and that keeps the link-up marker alone in its cycle.
  logic link_fell;
  logic link_rose;
  logic take;
  logic token_flit;

  assign link_fell = link_prev_q && !link_q;
  assign link_rose = !link_prev_q && link_q;
  assign take = flit_valid_q && link_q && link_prev_q;

  // Packet state
  rx_state_e state_q, state_d;
  flits_t remain_q, remain_d;
  logic late_q, late_d;
  vl_t vl_q, vl_d;

  // A token may arrive between two flits of a packet, and then it must be a single flit. A token
  // header without eop outside a packet still counts, and the flits up to its eop are skipped.
  assign token_flit = flit_sop_q && (hdr.kind == KIND_START || hdr.kind == KIND_TOKEN) &&
      (flit_eop_q || state_q == RX_IDLE);

  wr_t        wr_d;
  ret_t       ret_d;
  hp_t        hp_d;
  start_t     start_d;
  vmask_t     tok_take_d;
  vmask_t     tok_ret_d;
  cnt_evt_t   cnt_d;
  cause_vec_t cause_d;

  always_comb begin
    logic open_cut;
    logic last;

    state_d   = state_q;
    remain_d  = remain_q;
    late_d    = late_q;
    vl_d      = vl_q;
    wr_d      = '0;
    wr_d.data = flit_data_q;
    wr_d.vl   = vl_q;
    ret_d     = '0;
    hp_d      = '0;
    start_d   = '0;
    cnt_d     = '0;
    cause_d   = '0;
    open_cut  = 1'b0;
    last      = 1'b0;

    if (link_fell) begin
      // Close whatever is open, then mark the link down
      if (state_q == RX_WRITE) begin
        wr_d.close = 1'b1;
        cause_d[CAUSE_LINK_TRUNC] = 1'b1;
      end
      if (state_q == RX_SKIP && late_q) begin
        cause_d[CAUSE_LATE_EOP] = 1'b1;
      end
      hp_d.valid = 1'b1;
      hp_d.what  = HP_LINK_DOWN;
      state_d    = RX_IDLE;
      late_d     = 1'b0;
    end else if (link_rose) begin
      hp_d.valid = 1'b1;
      hp_d.what  = HP_LINK_UP;
      state_d    = RX_IDLE;
      late_d     = 1'b0;
    end else if (take && token_flit) begin
      // A token leaves the packet state alone, so a packet it interrupts goes on
      if (!flit_eop_q) begin
        state_d = RX_SKIP;
      end
      if (hdr.kind == KIND_START) begin
        start_d.valid = 1'b1;
        start_d.epoch = hdr.epoch;
      end else if (!vl_ok || !epoch_ok) begin
        cause_d[CAUSE_TOKEN_EPOCH] = 1'b1;
      end else begin
        // A token of the next epoch while idle also starts the reconfiguration
        start_d.valid = !rc_i.active;
        start_d.token = 1'b1;
        start_d.epoch = hdr.epoch;
        hp_d.valid    = vl_active;
        hp_d.what     = HP_TOKEN;
        hp_d.vl       = hdr.vl;
        hp_d.epoch    = hdr.epoch;
      end
    end else if (take && flit_sop_q) begin
      // A packet still open has lost its eop. It is closed here, and a data packet starting in
      // this cycle is swallowed, because the buffer cannot take a close and a write together.
      open_cut = (state_q == RX_WRITE);
      if (open_cut) begin
        wr_d.close = 1'b1;
        cause_d[CAUSE_EARLY_EOP] = 1'b1;
      end
      if (state_q == RX_SKIP && late_q) begin
        cause_d[CAUSE_LATE_EOP] = 1'b1;
      end
      late_d  = 1'b0;
      state_d = flit_eop_q ? RX_IDLE : RX_SKIP;

      case (hdr.kind)
        KIND_UC, KIND_MC: begin
          if (length_ok && vl_ok && !open_cut && fits) begin
            wr_d.valid      = 1'b1;
            wr_d.sop        = 1'b1;
            wr_d.eop        = flit_eop_q || (hdr_flits == flits_t'(1));
            wr_d.vl         = hdr.vl;
            vl_d            = hdr.vl;
            remain_d        = hdr_flits - flits_t'(1);

            hp_d.valid      = 1'b1;
            hp_d.what       = HP_PKT;
            hp_d.mc         = (hdr.kind == KIND_MC);
            hp_d.vl         = hdr.vl;
            hp_d.sl         = hdr.sl;
            hp_d.dst_id     = hdr.dst_id;
            hp_d.length     = hdr.length;
            hp_d.epoch      = hdr.epoch;

            cnt_d.valid     = 1'b1;
            cnt_d.vl        = hdr.vl;
            cnt_d.num_units = hdr_units;

            if (hdr_flits == flits_t'(1)) begin
              late_d = !flit_eop_q;
            end else if (flit_eop_q) begin
              cause_d[CAUSE_EARLY_EOP] = 1'b1;
            end else begin
              state_d = RX_WRITE;
            end
          end else begin
            // Swallowed: return the charge the sender took for it
            ret_d.valid     = vl_ok;
            ret_d.vl        = hdr.vl;
            ret_d.num_units = hdr_units;
            if (length_ok && vl_ok && !open_cut) begin
              cause_d[CAUSE_OVERRUN] = 1'b1;
            end else begin
              cause_d[CAUSE_MTU] = 1'b1;
            end
          end
        end

        // A token header without eop inside a packet only closes that packet
        KIND_START, KIND_TOKEN: ;

        default: ;
      endcase
    end else if (take) begin
      case (state_q)
        RX_WRITE: begin
          last       = (remain_q == flits_t'(1));
          wr_d.valid = 1'b1;
          wr_d.eop   = flit_eop_q || last;
          remain_d   = remain_q - flits_t'(1);
          if (flit_eop_q && !last) begin
            cause_d[CAUSE_EARLY_EOP] = 1'b1;
          end
          if (flit_eop_q) begin
            state_d = RX_IDLE;
          end else if (last) begin
            state_d = RX_SKIP;
            late_d  = 1'b1;
          end
        end

        RX_SKIP: begin
          if (flit_eop_q) begin
            state_d = RX_IDLE;
            late_d  = 1'b0;
            if (late_q) begin
              cause_d[CAUSE_LATE_EOP] = 1'b1;
            end
          end
        end

        // Stray flit outside a packet
        RX_IDLE: ;

        default: ;
      endcase
    end
  end

  // A reconfiguration token on a VL of the build takes that VL's token credit, which goes back at
  // once when no input channel takes the token. The VL is checked first, since no other VL holds
  // a credit.
  always_comb begin
    tok_take_d = '0;
    tok_ret_d  = '0;
    if (take && token_flit && hdr.kind == KIND_TOKEN && vl_ok) begin
      for (int unsigned v = 0; v < NUM_VLS; v++) begin
        tok_take_d[v] = (32'(hdr.vl) == v);
      end
      if (!epoch_ok || !vl_active) begin
        tok_ret_d = tok_take_d;
      end
    end
  end

  logic       wr_valid_q;
  logic       wr_sop_q;
  logic       wr_eop_q;
  logic       wr_close_q;
  vl_t        wr_vl_q;
  flit_data_t wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= RX_IDLE;
      remain_q   <= '0;
      late_q     <= 1'b0;
      vl_q       <= '0;
      wr_valid_q <= 1'b0;
      wr_sop_q   <= 1'b0;
      wr_eop_q   <= 1'b0;
      wr_close_q <= 1'b0;
      wr_vl_q    <= '0;
      ret_o      <= '0;
      hp_o       <= '0;
      start_o    <= '0;
      tok_take_o <= '0;
      tok_ret_o  <= '0;
      cnt_o      <= '0;
      cause_o    <= '0;
    end else begin
      state_q    <= state_d;
      remain_q   <= remain_d;
      late_q     <= late_d;
      vl_q       <= vl_d;
      wr_valid_q <= wr_d.valid;
      wr_sop_q   <= wr_d.sop;
      wr_eop_q   <= wr_d.eop;
      wr_close_q <= wr_d.close;
      wr_vl_q    <= wr_d.vl;
      ret_o      <= ret_d;
      hp_o       <= hp_d;
      start_o    <= start_d;
      tok_take_o <= tok_take_d;
      tok_ret_o  <= tok_ret_d;
      cnt_o      <= cnt_d;
      cause_o    <= cause_d;
    end
  end

  // The data register loads at every arrival, so the credit check does not drive the enable of
  // its flops. Its value counts only where wr_o.valid is set, and then it is the same.
  always_ff @(posedge clk_i) begin
    if (flit_valid_q) begin
      wr_data_q <= wr_d.data;
    end
  end

  assign wr_o.valid = wr_valid_q;
  assign wr_o.sop   = wr_sop_q;
  assign wr_o.eop   = wr_eop_q;
  assign wr_o.close = wr_close_q;
  assign wr_o.vl    = wr_vl_q;
  assign wr_o.data  = wr_data_q;

  // No packet arriving or open
  logic empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b1;
    end else begin
      empty_q <= !flit_i.valid && !flit_valid_q && !wr_valid_q && !wr_close_q &&
          (state_q != RX_WRITE);
    end
  end

  assign empty_o = empty_q;

  // Output-side packet tracking for the checks below
  logic   out_open_q;
  flits_t out_flits_q;
  flits_t out_limit_q;
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t   wr_hdr;  // only the length is checked
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_hdr = hdr_t'(wr_o.data[HDR_W-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q  <= 1'b0;
      out_flits_q <= '0;
      out_limit_q <= '0;
    end else if (wr_o.valid && wr_o.sop) begin
      out_open_q  <= !wr_o.eop;
      out_flits_q <= flits_t'(1);
      out_limit_q <= pkt_flits(wr_hdr.length);
    end else if (wr_o.valid) begin
      out_open_q  <= !wr_o.eop;
      out_flits_q <= out_flits_q + flits_t'(1);
    end else if (wr_o.close) begin
      out_open_q <= 1'b0;
    end
  end

  `GD_ASSERT(a_close_alone, wr_o.close |-> !wr_o.valid)
  `GD_ASSERT(a_close_open, wr_o.close |-> out_open_q)
  `GD_ASSERT(a_sop_not_open, (wr_o.valid && wr_o.sop) |-> !out_open_q)
  `GD_ASSERT(a_body_open, (wr_o.valid && !wr_o.sop) |-> out_open_q)
  `GD_ASSERT(a_body_within_length, (wr_o.valid && !wr_o.sop) |-> (out_flits_q < out_limit_q))
  `GD_ASSERT(a_sop_has_header, (wr_o.valid && wr_o.sop) |-> (hp_o.valid && hp_o.what == HP_PKT))
  `GD_ASSERT(a_header_has_sop, (hp_o.valid && hp_o.what == HP_PKT) |-> (wr_o.valid && wr_o.sop))
  `GD_ASSERT(a_body_same_vl, (wr_o.valid && !wr_o.sop) |-> (wr_o.vl == $past(wr_o.vl)))
  `GD_ASSERT(a_down_closes,
             (hp_o.valid && hp_o.what == HP_LINK_DOWN) |-> (!out_open_q || wr_o.close))
  `GD_ASSERT(a_vl_in_range, hp_o.valid |-> ({29'd0, hp_o.vl} < NUM_VLS))
  `GD_ASSERT(a_marker_alone, (hp_o.valid && hp_o.what != HP_PKT) |-> !wr_o.valid)
  `GD_ASSERT_KNOWN(a_wr_valid_known, wr_o.valid)
  `GD_ASSERT_KNOWN(a_hp_valid_known, hp_o.valid)
  `GD_ASSERT(a_token_keeps_packet, take && token_flit && flit_eop_q |=> (state_q == $past(state_q)
                                   && remain_q == $past(remain_q)))
  `GD_ASSERT(a_token_takes_one, $onehot0(tok_take_o))
  `GD_ASSERT(a_token_return_taken, (tok_ret_o & ~tok_take_o) == '0)
  `GD_ASSERT(a_token_slot_or_return,
             (hp_o.valid && hp_o.what == HP_TOKEN) == (tok_take_o != '0 && tok_ret_o == '0))
  `GD_COVER(c_token_in_packet, take && token_flit && state_q != RX_IDLE)
  `GD_COVER(c_token_discard_return, tok_ret_o != '0 && cause_o[CAUSE_TOKEN_EPOCH])
  `GD_COVER(c_token_inactive_return, tok_ret_o != '0 && !cause_o[CAUSE_TOKEN_EPOCH])
  `GD_COVER(c_late_eop, cause_o[CAUSE_LATE_EOP])
  `GD_COVER(c_early_eop, cause_o[CAUSE_EARLY_EOP])
  `GD_COVER(c_link_trunc, cause_o[CAUSE_LINK_TRUNC])
  `GD_COVER(c_overrun, cause_o[CAUSE_OVERRUN])

endmodule
