// Statistics counters: packets and 64-byte units in and out per port and VL, drop and error
// causes per port, and switch-level reconfiguration events. Every counter is 32 bits, wraps,
// and is cleared only by reset. Events are registered first, and each port and direction has
// one adder pair shared by its VLs, since a port reports at most one packet per cycle each way.

`include "gd_assert.svh"

module gd_csr_cnt
  import gd_pkg::*;
  import gd_csr_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  reg_rreq_t                  rreq_i,
    output logic                       rd_hit_o,
    output logic       [         31:0] rd_data_o,
    input  rc_evt_t                    rc_evt_i,
    input  cnt_evt_t   [NUM_PORTS-1:0] cnt_in_i,
    input  cnt_evt_t   [NUM_PORTS-1:0] cnt_out_i,
    input  cause_vec_t [NUM_PORTS-1:0] cause_i,
    input  pmask_t     [NUM_PORTS-1:0] dead_i
);

  localparam int unsigned VL_W = (NUM_VLS > 1) ? $clog2(NUM_VLS) : 1;
  localparam int unsigned FIELD_W = 4;
  localparam int unsigned PORT_SHIFT = $clog2(CNT_TRAFFIC_PORT_STRIDE);
  localparam int unsigned VL_SHIFT = $clog2(CNT_TRAFFIC_VL_STRIDE);
  localparam int unsigned CAUSE_PORT_SHIFT = $clog2(CNT_CAUSE_PORT_STRIDE);
  localparam int unsigned CAUSE_SHIFT = $clog2(CNT_CAUSE_STRIDE);
  localparam int unsigned NUM_SWITCH = 5;
  localparam int unsigned SW_DONE = 0;
  localparam int unsigned SW_WATCHDOG = 1;
  localparam int unsigned SW_OVERLAP = 2;
  localparam int unsigned SW_STALE = 3;
  localparam int unsigned SW_DUP = 4;

  typedef logic [31:0] count_t;

  cnt_evt_t [NUM_PORTS-1:0] in_q;
  cnt_evt_t [NUM_PORTS-1:0] out_q;
  cause_vec_t [NUM_PORTS-1:0] cause_q;
  rc_evt_t rc_evt_q;

  count_t [NUM_PORTS-1:0][NUM_VLS-1:0] pkts_in_q;
  count_t [NUM_PORTS-1:0][NUM_VLS-1:0] units_in_q;
  count_t [NUM_PORTS-1:0][NUM_VLS-1:0] pkts_out_q;
  count_t [NUM_PORTS-1:0][NUM_VLS-1:0] units_out_q;
  count_t [NUM_PORTS-1:0][NUM_CAUSES-1:0] causes_q;
  count_t [NUM_SWITCH-1:0] switch_q;
  logic [NUM_SWITCH-1:0] switch_event;

  logic read_hit_d;
  count_t read_data_d;
  logic read_hit_q;
  count_t read_data_q;
  logic [FIELD_W-1:0] read_port;
  logic [FIELD_W-1:0] read_vl;
  logic [3:0] read_kind;
  logic [FIELD_W-1:0] read_cause;
  logic [FIELD_W-1:0] cause_port;

  // Event registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
      out_q <= '0;
      cause_q <= '0;
      rc_evt_q <= '0;
    end else begin
      in_q <= cnt_in_i;
      out_q <= cnt_out_i;
      cause_q <= cause_i;
      rc_evt_q <= rc_evt_i;
    end
  end

  // Multicast copies left out at the grant, one mask per input. Several inputs can leave out
  // the same output in one cycle, so they are summed per output a cycle before the DEAD_LINK add.
  localparam int unsigned DEAD_W = $clog2(NUM_PORTS + 1);

  typedef logic [DEAD_W-1:0] dead_count_t;

  pmask_t      [NUM_PORTS-1:0] dead_q;
  dead_count_t [NUM_PORTS-1:0] dead_count_d;
  dead_count_t [NUM_PORTS-1:0] dead_count_q;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      dead_count_d[o] = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        dead_count_d[o] += dead_count_t'(dead_q[i][o]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q       <= '0;
      dead_count_q <= '0;
    end else begin
      dead_q       <= dead_i;
      dead_count_q <= dead_count_d;
    end
  end

  // Traffic counters, one shared adder pair per port and direction
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [VL_W-1:0] vl_in;
    logic [VL_W-1:0] vl_out;
    count_t pkts_in_sum;
    count_t units_in_sum;
    count_t pkts_out_sum;
    count_t units_out_sum;

    assign vl_in = in_q[port].vl[VL_W-1:0];
    assign vl_out = out_q[port].vl[VL_W-1:0];
    assign pkts_in_sum = pkts_in_q[port][vl_in] + 32'd1;
    assign units_in_sum = units_in_q[port][vl_in] + 32'(in_q[port].num_units);
    assign pkts_out_sum = pkts_out_q[port][vl_out] + 32'd1;
    assign units_out_sum = units_out_q[port][vl_out] + 32'(out_q[port].num_units);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pkts_in_q[port]   <= '0;
        units_in_q[port]  <= '0;
        pkts_out_q[port]  <= '0;
        units_out_q[port] <= '0;
      end else begin
        if (in_q[port].valid) begin
          pkts_in_q[port][vl_in]  <= pkts_in_sum;
          units_in_q[port][vl_in] <= units_in_sum;
        end
        if (out_q[port].valid) begin
          pkts_out_q[port][vl_out]  <= pkts_out_sum;
          units_out_q[port][vl_out] <= units_out_sum;
        end
      end
    end

    // Causes can coincide, so each has its own incrementer. DEAD_LINK also takes the copies
    // left out at the grant.
    for (genvar cause = 0; cause < NUM_CAUSES; cause++) begin : g_cause
      count_t step;

      if (cause == CAUSE_DEAD_LINK) begin : g_dead
        assign step = 32'(cause_q[port][cause]) + 32'(dead_count_q[port]);
      end else begin : g_one
        assign step = 32'(cause_q[port][cause]);
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          causes_q[port][cause] <= '0;
        end else if (step != '0) begin
          causes_q[port][cause] <= causes_q[port][cause] + step;
        end
      end
    end

    `GD_ASSERT(a_in_vl_range, in_q[port].valid |-> (32'(in_q[port].vl) < NUM_VLS))
    `GD_ASSERT(a_out_vl_range, out_q[port].valid |-> (32'(out_q[port].vl) < NUM_VLS))
  end

  // Switch-level events
  always_comb begin
    switch_event = '0;
    switch_event[SW_DONE] = rc_evt_q.done;
    switch_event[SW_WATCHDOG] = rc_evt_q.watchdog;
    switch_event[SW_OVERLAP] = rc_evt_q.start_overlap;
    switch_event[SW_STALE] = rc_evt_q.start_stale;
    switch_event[SW_DUP] = rc_evt_q.start_dup;
  end

  for (genvar index = 0; index < NUM_SWITCH; index++) begin : g_switch
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        switch_q[index] <= '0;
      end else if (switch_event[index]) begin
        switch_q[index] <= switch_q[index] + 32'd1;
      end
    end
  end

  // Read decode
  assign read_port = rreq_i.addr[PORT_SHIFT+:FIELD_W];
  assign read_vl = rreq_i.addr[VL_SHIFT+:FIELD_W];
  assign read_kind = rreq_i.addr[3:0];
  assign read_cause = rreq_i.addr[CAUSE_SHIFT+:FIELD_W];
  assign cause_port = rreq_i.addr[CAUSE_PORT_SHIFT+:FIELD_W];

  always_comb begin
    read_hit_d  = 1'b0;
    read_data_d = '0;
    // Selected by comparison rather than by index, because a port or cause field can name
    // entries past the arrays when the sizes are not powers of two
    if (rreq_i.addr[15:12] == REG_CNT_TRAFFIC[15:12] && rreq_i.addr[1:0] == 2'b00) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned vl = 0; vl < NUM_VLS; vl++) begin
          if (32'(read_port) == port && 32'(read_vl) == vl) begin
            read_hit_d = 1'b1;
            case (32'(read_kind))
              CNT_PKTS_IN: read_data_d = pkts_in_q[port][vl];
              CNT_UNITS_IN: read_data_d = units_in_q[port][vl];
              CNT_PKTS_OUT: read_data_d = pkts_out_q[port][vl];
              CNT_UNITS_OUT: read_data_d = units_out_q[port][vl];
              default: read_hit_d = 1'b0;
            endcase
          end
        end
      end
    end else if (rreq_i.addr[15:10] == REG_CNT_CAUSE[15:10] && rreq_i.addr[1:0] == 2'b00) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned cause = 0; cause < NUM_CAUSES; cause++) begin
          if (32'(cause_port) == port && 32'(read_cause) == cause) begin
            read_hit_d  = 1'b1;
            read_data_d = causes_q[port][cause];
          end
        end
      end
    end else begin
      case (rreq_i.addr)
        REG_CNT_RECONF_DONE: read_data_d = switch_q[SW_DONE];
        REG_CNT_WATCHDOG: read_data_d = switch_q[SW_WATCHDOG];
        REG_CNT_START_OVERLAP: read_data_d = switch_q[SW_OVERLAP];
        REG_CNT_START_STALE: read_data_d = switch_q[SW_STALE];
        REG_CNT_START_DUP: read_data_d = switch_q[SW_DUP];
        default: read_data_d = '0;
      endcase
      read_hit_d = (rreq_i.addr == REG_CNT_RECONF_DONE) || (rreq_i.addr == REG_CNT_WATCHDOG) ||
          (rreq_i.addr == REG_CNT_START_OVERLAP) || (rreq_i.addr == REG_CNT_START_STALE) ||
          (rreq_i.addr == REG_CNT_START_DUP);
    end

    if (!rreq_i.valid) begin
      read_hit_d  = 1'b0;
      read_data_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hit_q  <= 1'b0;
      read_data_q <= '0;
    end else begin
      read_hit_q  <= read_hit_d;
      read_data_q <= read_data_d;
    end
  end

  assign rd_hit_o  = read_hit_q;
  assign rd_data_o = read_data_q;

endmodule
