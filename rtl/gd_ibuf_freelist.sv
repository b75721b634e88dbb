// Free cell list of one buffer bank: a FIFO in a 1R1W array with three prefetched heads in flops

`include "gd_assert.svh"

module gd_ibuf_freelist #(
    parameter  int unsigned DEPTH   = 256,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               pop_i,
    output logic               avail_o,
    output logic [ ADDR_W-1:0] head_o,
    input  logic               push_i,
    input  logic [ ADDR_W-1:0] push_addr_i,
    output logic [COUNT_W-1:0] count_o,
    output logic               init_done_o
);

  localparam int unsigned HEADS = 3;

  logic               init_done_q;
  logic [ ADDR_W-1:0] init_addr_q;
  logic [ ADDR_W-1:0] wr_ptr_q;
  logic [ ADDR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] ram_count_q;
  logic [COUNT_W-1:0] ram_count_d;
  logic [COUNT_W-1:0] count_q;
  logic               inflight_q;
  logic [ ADDR_W-1:0] out_q       [HEADS];
  logic [ ADDR_W-1:0] out_d       [HEADS];
  logic [        1:0] out_count_q;
  logic [        1:0] out_count_d;
  logic [        2:0] held;

  logic               ram_we;
  logic [ ADDR_W-1:0] ram_waddr;
  logic [ ADDR_W-1:0] ram_wdata;
  logic               ram_re;
  logic [ ADDR_W-1:0] ram_rdata;
  logic               bypass;

  // Entries in the heads and on their way from the array. The prefetch and the bypass are
  // decided without this cycle's pop, which arrives late from the store's bank steering, so we
  // keep a third head slot to cover one pop per cycle.
  assign held   = 3'(out_count_q) + 3'(inflight_q);

  // A freed cell skips the array when the array is empty and a head slot is open, so that it
  // can be taken again in the next cycle
  assign bypass = init_done_q && push_i && (ram_count_q == '0) && (held < 3'(HEADS));
  assign ram_re = init_done_q && (ram_count_q != '0) && (held < 3'(HEADS));

  always_comb begin
    ram_we    = 1'b0;
    ram_waddr = wr_ptr_q;
    ram_wdata = push_addr_i;
    if (!init_done_q) begin
      ram_we    = 1'b1;
      ram_wdata = init_addr_q;
    end else if (push_i && !bypass) begin
      ram_we = 1'b1;
    end
  end

  always_comb begin
    ram_count_d = ram_count_q;
    if (ram_we) begin
      ram_count_d = ram_count_d + 1'b1;
    end
    if (ram_re) begin
      ram_count_d = ram_count_d - 1'b1;
    end
  end

  // Head slots
  always_comb begin
    logic [1:0] fill;
    out_d = out_q;
    if (pop_i) begin
      for (int unsigned i = 0; i < HEADS - 1; i++) begin
        out_d[i] = out_q[i+1];
      end
    end
    fill = out_count_q - 2'(pop_i);
    if (inflight_q) begin
      out_d[fill] = ram_rdata;
      fill = fill + 1'b1;
    end
    if (bypass) begin
      out_d[fill] = push_addr_i;
      fill = fill + 1'b1;
    end
    out_count_d = fill;
  end

  gd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ADDR_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_addr_q <= '0;
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      count_q     <= '0;
      inflight_q  <= 1'b0;
      out_count_q <= '0;
    end else begin
      if (!init_done_q) begin
        init_addr_q <= init_addr_q + 1'b1;
        if (32'(init_addr_q) == DEPTH - 1) begin
          init_done_q <= 1'b1;
        end
      end
      if (ram_we) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_re) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_d;
      count_q     <= count_q + COUNT_W'(ram_we && !init_done_q) + COUNT_W'(push_i && init_done_q)
          - COUNT_W'(pop_i);
      inflight_q <= ram_re;
      out_count_q <= out_count_d;
    end
  end

  // Head slots hold cell numbers only
  always_ff @(posedge clk_i) begin
    out_q <= out_d;
  end

  assign avail_o     = out_count_q != '0;
  assign head_o      = out_q[0];
  assign count_o     = count_q;
  assign init_done_o = init_done_q;

  `GD_ASSERT(a_depth_pow2, (DEPTH & (DEPTH - 1)) == 0)
  `GD_ASSERT(a_pop_avail, pop_i |-> avail_o)
  `GD_ASSERT(a_no_access_in_init, !init_done_q |-> !pop_i && !push_i)
  `GD_ASSERT(a_count_bound, 32'(count_q) <= DEPTH)
  `GD_ASSERT(a_no_overflow, push_i |-> 32'(count_q) < DEPTH)
  `GD_ASSERT(a_heads_bound, held <= 3'(HEADS))
  `GD_ASSERT(a_count_match,
             init_done_q |-> count_q == ram_count_q + COUNT_W'(out_count_q) + COUNT_W'(inflight_q))
  `GD_ASSERT(a_heads_ready,
             init_done_q && (count_q != '0) && !inflight_q && (ram_count_q == '0) |-> avail_o)

  // Two cycles after the fill, a free cell is always in the heads, which the store's no-drop
  // argument relies on
  `GD_ASSERT(a_free_visible, init_done_q && $past(init_done_q, 2) && (count_q != '0) |-> avail_o)

endmodule
