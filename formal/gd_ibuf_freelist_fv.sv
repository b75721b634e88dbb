// Formal harness of one free list: the user pops any free cell and gives back only cells it holds

`include "gd_fv.svh"

module gd_ibuf_freelist_fv #(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              pop_i,
    input logic              push_i,
    input logic [ADDR_W-1:0] push_addr_i
);

  logic               pop;
  logic               avail;
  logic [ ADDR_W-1:0] head;
  logic               push;
  logic [COUNT_W-1:0] count;
  logic               init_done;
  logic [  DEPTH-1:0] held_q;
  logic [COUNT_W-1:0] held_count;
  logic [        1:0] wait_q;

  assign pop  = pop_i && init_done && avail;
  assign push = push_i && init_done && held_q[push_addr_i];

  gd_ibuf_freelist #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pop_i      (pop),
      .avail_o    (avail),
      .head_o     (head),
      .push_i     (push),
      .push_addr_i(push_addr_i),
      .count_o    (count),
      .init_done_o(init_done)
  );

  always_comb begin
    held_count = '0;
    for (int unsigned c = 0; c < DEPTH; c++) begin
      held_count = held_count + COUNT_W'(held_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (push) begin
        held_q[push_addr_i] <= 1'b0;
      end
      if (pop) begin
        held_q[head] <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  // Reset in the first cycle only
  logic reset_done_q = 1'b0;
  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end
  m_reset: assume property (@(posedge clk_i) rst_ni == reset_done_q);
`endif

  // Every cell is either in the list or held, never both and never twice
  `GD_FV_CHECK(a_pop_not_held, pop, !held_q[head])
  `GD_FV_CHECK(a_count_free, init_done, count == COUNT_W'(DEPTH) - held_count)

  // A cell in the list can be taken within two cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (init_done && count != '0 && !avail) begin
      wait_q <= wait_q + 2'd1;
    end else begin
      wait_q <= '0;
    end
  end
  `GD_FV_CHECK(a_avail_soon, 1'b1, wait_q <= 2'd2)

  // Strengthening for induction
  `GD_FV_CHECK(a_wait_one, wait_q == 2'd1, avail || u_dut.inflight_q)
  `GD_FV_CHECK(a_wait_two, wait_q == 2'd2, avail)

  // Every cell once: in the array, in the read register, in a head slot or held
  logic distinct;
  logic unheld;
  logic shape;

  gd_ibuf_freelist_inv #(
      .DEPTH(DEPTH)
  ) u_inv (
      .init_done_i(u_dut.init_done_q),
      .init_addr_i(u_dut.init_addr_q),
      .wr_ptr_i   (u_dut.wr_ptr_q),
      .rd_ptr_i   (u_dut.rd_ptr_q),
      .ram_count_i(u_dut.ram_count_q),
      .count_i    (u_dut.count_q),
      .inflight_i (u_dut.inflight_q),
      .rdata_i    (u_dut.ram_rdata),
      .out_i      (u_dut.out_q),
      .out_count_i(u_dut.out_count_q),
      .mem_i      (u_dut.u_ram.g_flop.mem_q),
      .held_i     (held_q),
      .distinct_o (distinct),
      .unheld_o   (unheld),
      .shape_o    (shape)
  );

  `GD_FV_CHECK(a_list_shape, 1'b1, shape)
  `GD_FV_CHECK(a_list_distinct, 1'b1, distinct)
  `GD_FV_CHECK(a_list_unheld, 1'b1, unheld)

endmodule
