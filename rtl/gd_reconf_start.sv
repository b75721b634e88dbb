// Reconfiguration state: IDLE or ACTIVE, current and target epoch, current bank. All start
// requests of one cycle are judged as one, by the first valid port and then the register, and
// the outcome is start, duplicate, stale or overlap. A reconfiguration token of the target epoch
// starts an IDLE switch whatever the other requests of its cycle are, because its channel has
// already taken it. The banks swap at completion, or at once on a BANK_SWAP write while IDLE.

`include "gd_assert.svh"

module gd_reconf_start
  import gd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  start_t    [  NUM_PORTS-1:0] start_i,
    input  start_t                      csr_start_i,
    input  logic                        csr_swap_i,
    // The token bit has no meaning for an epoch write
    /* verilator lint_off UNUSEDSIGNAL */
    input  start_t                      epoch_set_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        complete_i,
    output rc_state_t                   state_o,
    output logic      [BANK_COPIES-1:0] bank_o,
    output logic                        starting_o,
    output logic                        swap_o,
    output logic                        evt_dup_o,
    output logic                        evt_stale_o,
    output logic                        evt_overlap_o
);

  logic active_q;
  logic active_d;
  epoch_t cur_q;
  epoch_t cur_d;
  epoch_t target_q;
  epoch_t target_d;
  logic dup_q;
  logic stale_q;
  logic overlap_q;

  // The bank reaches every unit, so each group of readers gets a register of its own. The copies
  // must stay apart in synthesis, which would otherwise join them as equal registers and drive
  // every reader from one cell.
  (* dont_touch = "true" *)
  logic [BANK_COPIES-1:0] bank_q;
  logic [BANK_COPIES-1:0] bank_d;

  // Token starts are judged apart, so the token bit of the first is not read
  /* verilator lint_off UNUSEDSIGNAL */
  start_t first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic token_start;
  logic is_dup;
  logic is_stale;
  logic is_overlap;

  // First start of the cycle, register last
  always_comb begin
    first = csr_start_i;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (start_i[p].valid) begin
        first = start_i[p];
      end
    end
  end

  always_comb begin
    token_start = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (start_i[p].valid && start_i[p].token && start_i[p].epoch == target_q) begin
        token_start = 1'b1;
      end
    end
  end

  // Start table
  always_comb begin
    starting_o = 1'b0;
    is_dup = 1'b0;
    is_stale = 1'b0;
    is_overlap = 1'b0;
    if (token_start && !active_q) begin
      starting_o = 1'b1;
    end else if (first.valid) begin
      if (active_q) begin
        is_dup = first.epoch == target_q;
        is_overlap = first.epoch != target_q;
      end else begin
        starting_o = first.epoch == target_q;
        is_dup = first.epoch == cur_q;
        is_stale = (first.epoch != target_q) && (first.epoch != cur_q);
      end
    end
  end

  assign swap_o = complete_i || (csr_swap_i && !active_q);

  // State update
  always_comb begin
    active_d = active_q;
    cur_d = cur_q;
    target_d = target_q;
    bank_d = bank_q ^ {BANK_COPIES{swap_o}};
    if (complete_i) begin
      active_d = 1'b0;
      cur_d = target_q;
      target_d = target_q + epoch_t'(1);
    end else if (starting_o) begin
      active_d = 1'b1;
    end else if (epoch_set_i.valid && !active_q) begin
      // An EPOCH write that meets a start is dropped, because the start was judged by the old
      // epoch and the switch is ACTIVE from the next cycle.
      cur_d = epoch_set_i.epoch;
      target_d = epoch_set_i.epoch + epoch_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      bank_q <= '0;
      cur_q <= '0;
      target_q <= epoch_t'(1);
      dup_q <= 1'b0;
      stale_q <= 1'b0;
      overlap_q <= 1'b0;
    end else begin
      active_q <= active_d;
      bank_q <= bank_d;
      cur_q <= cur_d;
      target_q <= target_d;
      dup_q <= is_dup;
      stale_q <= is_stale;
      overlap_q <= is_overlap;
    end
  end

  assign state_o.active = active_q;
  assign state_o.cur_bank = bank_q[BANK_ALLOC];
  assign bank_o = bank_q;
  assign state_o.cur_epoch = cur_q;
  assign state_o.target_epoch = target_q;
  assign evt_dup_o = dup_q;
  assign evt_stale_o = stale_q;
  assign evt_overlap_o = overlap_q;

  // State and epoch consistency
  `GD_ASSERT(a_target_next, target_q == cur_q + epoch_t'(1))
  `GD_ASSERT(a_done_only_active, complete_i |-> active_q)
  `GD_ASSERT(a_done_ends_active, complete_i |=> !active_q)
  `GD_ASSERT(a_active_from_start, !active_q && active_d |-> starting_o)
  `GD_ASSERT(a_epoch_moves_at_done, active_q && !complete_i |=> $stable(cur_q))
  `GD_ASSERT(a_swap_bank, swap_o |=> bank_q[BANK_ALLOC] != $past(bank_q[BANK_ALLOC]))
  `GD_ASSERT(a_bank_copies_agree, bank_q == {BANK_COPIES{bank_q[0]}})
  `GD_ASSERT(a_one_outcome, $onehot0({starting_o, is_dup, is_stale, is_overlap}))
  `GD_ASSERT(a_outcome_when_valid, first.valid == (starting_o || is_dup || is_stale || is_overlap))
  `GD_ASSERT(a_token_starts_idle, token_start && !active_q |-> starting_o)
  `GD_COVER(c_token_start_beside_stale,
            token_start && !active_q && first.valid && first.epoch != target_q)

endmodule
