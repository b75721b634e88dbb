// Allocator with the old port list for the unit testbench. The testbench drives queue heads
// without an output VL, so we fill it in for every unicast entry from the SL-to-VL map of the
// entry's bank, as route does when it routes the packet. The testbench writes no map entry of a
// queued packet, so the live map gives the same VL that route would have stored.

module gd_alloc_harness
  import gd_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  cfg_t                                   cfg_i,
    input  rc_state_t                              rc_i,
    input  sl2vl_t                                 sl2vl_i,
    input  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] head_i,
    input  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] next_i,
    input  qhead_t    [NUM_PORTS-1:0][  NUM_Q-1:0] third_i,
    input  logic      [NUM_PORTS-1:0][  NUM_Q-1:0] hoq_discard_i,
    input  logic      [NUM_PORTS-1:0][  NUM_Q-1:0] starve_i,
    input  units_t    [NUM_PORTS-1:0][NUM_VLS-1:0] avail_i,
    input  pmask_t                                 room_i,
    input  pmask_t                                 out_up_i,
    input  chmask_t                                tok_gate_i,
    input  pmask_t                                 tok_hold_i,
    input  logic      [NUM_PORTS-1:0]              done_i,
    output grant_t    [NUM_PORTS-1:0]              grant_o,
    output deq_t      [NUM_PORTS-1:0]              deq_o,
    output debit_t    [NUM_PORTS-1:0]              debit_o,
    output pmask_t                                 busy_o,
    output logic      [NUM_PORTS-1:0][  NUM_Q-1:0] hol_wait_o,
    output logic      [NUM_PORTS-1:0][        1:0] occupancy_o,
    output pmask_t                                 late_old_o
);

  qhead_t [NUM_PORTS-1:0][NUM_Q-1:0] head;
  qhead_t [NUM_PORTS-1:0][NUM_Q-1:0] next;
  qhead_t [NUM_PORTS-1:0][NUM_Q-1:0] third;

  function automatic qhead_t with_outvl(qhead_t entry, sl2vl_t sl2vl, int unsigned q);
    qhead_t result;
    result = entry;
    result.desc.outvl = '0;
    if (q < NUM_UCQ) begin
      result.desc.outvl = sl2vl[entry.desc.bank][q/NUM_VLS][entry.desc.sl];
    end
    return result;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        head[i][q]  = with_outvl(head_i[i][q], sl2vl_i, q);
        next[i][q]  = with_outvl(next_i[i][q], sl2vl_i, q);
        third[i][q] = with_outvl(third_i[i][q], sl2vl_i, q);
      end
    end
  end

  gd_alloc u_alloc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .rc_i         (rc_i),
      .sl2vl_i      (sl2vl_i),
      .head_i       (head),
      .next_i       (next),
      .third_i      (third),
      .hoq_discard_i(hoq_discard_i),
      .starve_i     (starve_i),
      .avail_i      (avail_i),
      .room_i       (room_i),
      .out_up_i     (out_up_i),
      .tok_gate_i   (tok_gate_i),
      .tok_hold_i   (tok_hold_i),
      .done_i       (done_i),
      .grant_o      (grant_o),
      .deq_o        (deq_o),
      .debit_o      (debit_o),
      .busy_o       (busy_o),
      .hol_wait_o   (hol_wait_o),
      .occupancy_o  (occupancy_o),
      .late_old_o   (late_old_o)
  );

endmodule
