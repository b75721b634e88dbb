// Completion test and watchdog. The reconfiguration is complete when every input channel is
// processed and every output channel has sent its token or is inactive, and the completion is a
// registered pulse that swaps the banks. The watchdog counts ACTIVE cycles from the start, and
// once the limit has passed it reports the channels still open, live, until the next start.

`include "gd_assert.svh"

module gd_reconf_done
  import gd_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic    [31:0] wdog_limit_i,
    input  logic           active_i,
    input  logic           starting_i,
    input  chmask_t        processed_i,
    input  logic           processed_valid_i,
    input  chmask_t        out_done_i,
    output logic           complete_o,
    output logic           evt_watchdog_o,
    output chmask_t        stuck_in_o,
    output chmask_t        stuck_out_o
);

  logic           complete_q;
  logic           complete_d;
  logic    [31:0] count_q;
  logic    [31:0] count_d;
  logic           fired_q;
  logic           fired_d;
  logic           fire;
  logic           evt_q;
  chmask_t        stuck_in_q;
  chmask_t        stuck_in_d;
  chmask_t        stuck_out_q;
  chmask_t        stuck_out_d;

  logic           running;

  assign running = active_i && !complete_q;

  // Completion
  assign complete_d = running && processed_valid_i && (&processed_i) && (&out_done_i);

  // Watchdog
  assign fire = running && !fired_q && (wdog_limit_i != '0) && (count_q >= wdog_limit_i);

  // The count is held at one in every IDLE cycle rather than loaded by the start, which keeps the
  // start decision out of the 32-bit increment. The first ACTIVE cycle still sees one.
  always_comb begin
    count_d = count_q;
    if (!active_i) begin
      count_d = 32'd1;
    end else if (running && count_q != '1) begin
      count_d = count_q + 32'd1;
    end
  end

  always_comb begin
    fired_d = fired_q;
    stuck_in_d = stuck_in_q;
    stuck_out_d = stuck_out_q;
    if (starting_i) begin
      fired_d = 1'b0;
      stuck_in_d = '0;
      stuck_out_d = '0;
    end else if (running) begin
      if (fire || fired_q) begin
        fired_d = 1'b1;
        stuck_in_d = ~processed_i;
        stuck_out_d = ~out_done_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q <= 1'b0;
      count_q <= '0;
      fired_q <= 1'b0;
      evt_q <= 1'b0;
      stuck_in_q <= '0;
      stuck_out_q <= '0;
    end else begin
      complete_q <= complete_d;
      count_q <= count_d;
      fired_q <= fired_d;
      evt_q <= fire;
      stuck_in_q <= stuck_in_d;
      stuck_out_q <= stuck_out_d;
    end
  end

  assign complete_o = complete_q;
  assign evt_watchdog_o = evt_q;
  assign stuck_in_o = stuck_in_q;
  assign stuck_out_o = stuck_out_q;

  `GD_ASSERT(a_done_pulse, complete_q |=> !complete_q)
  `GD_ASSERT(a_done_all_processed, complete_q |-> $past(&processed_i))
  `GD_ASSERT(a_watchdog_once, fired_q |-> !fire)

endmodule
