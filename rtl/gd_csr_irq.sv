// Interrupt status and enable

`include "gd_assert.svh"

module gd_csr_irq
  import gd_pkg::*;
  import gd_csr_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  reg_wreq_t        wreq_i,
    output logic             wr_hit_o,
    input  reg_rreq_t        rreq_i,
    output logic             rd_hit_o,
    output logic      [31:0] rd_data_o,
    // Duplicate starts are only counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  rc_evt_t          rc_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             irq_o
);

  typedef logic [NUM_IRQS-1:0] irq_vec_t;

  irq_vec_t event_q;
  irq_vec_t event_d;
  irq_vec_t status_q;
  irq_vec_t status_d;
  irq_vec_t enable_q;
  irq_vec_t enable_d;
  irq_vec_t clear;
  logic irq_q;
  logic read_hit_q;
  logic [31:0] read_data_q;

  // Events are registered so that one sampled in the handshake cycle of a W1C write meets
  // that write in the cycle it is applied, and wins
  always_comb begin
    event_d = '0;
    event_d[IRQ_RECONF_DONE_LSB+:IRQ_RECONF_DONE_WIDTH] = rc_evt_i.done;
    event_d[IRQ_WATCHDOG_LSB+:IRQ_WATCHDOG_WIDTH] = rc_evt_i.watchdog;
    event_d[IRQ_RECONF_REJECT_LSB+:IRQ_RECONF_REJECT_WIDTH] =
        rc_evt_i.start_overlap || rc_evt_i.start_stale;
  end

  assign clear = (wreq_i.valid && wreq_i.addr == REG_IRQ_STATUS) ? wreq_i.data[NUM_IRQS-1:0] : '0;
  assign status_d = (status_q & ~clear) | event_q;
  assign enable_d = (wreq_i.valid && wreq_i.addr == REG_IRQ_ENABLE) ?
      wreq_i.data[NUM_IRQS-1:0] : enable_q;

  assign wr_hit_o = (wreq_i.addr == REG_IRQ_STATUS) || (wreq_i.addr == REG_IRQ_ENABLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      status_q <= '0;
      enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      event_q <= event_d;
      status_q <= status_d;
      enable_q <= enable_d;
      irq_q <= |(status_d & enable_d);
    end
  end

  assign irq_o = irq_q;

  // Read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hit_q  <= 1'b0;
      read_data_q <= '0;
    end else begin
      read_hit_q <= rreq_i.valid &&
          (rreq_i.addr == REG_IRQ_STATUS || rreq_i.addr == REG_IRQ_ENABLE);
      read_data_q <= '0;
      if (rreq_i.valid && rreq_i.addr == REG_IRQ_STATUS) begin
        read_data_q[NUM_IRQS-1:0] <= status_q;
      end
      if (rreq_i.valid && rreq_i.addr == REG_IRQ_ENABLE) begin
        read_data_q[NUM_IRQS-1:0] <= enable_q;
      end
    end
  end

  assign rd_hit_o  = read_hit_q;
  assign rd_data_o = read_data_q;

  `GD_ASSERT(a_event_wins, |event_q |=> ((status_q & $past(event_q)) == $past(event_q)))
  `GD_ASSERT(a_irq_level, irq_o == |(status_q & enable_q))

endmodule
