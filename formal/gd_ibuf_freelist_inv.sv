// Invariant of one free list: its entries are distinct cells, none of them handed out

module gd_ibuf_freelist_inv #(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned HEADS   = 3,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               init_done_i,
    input  logic [ ADDR_W-1:0] init_addr_i,
    input  logic [ ADDR_W-1:0] wr_ptr_i,
    input  logic [ ADDR_W-1:0] rd_ptr_i,
    input  logic [COUNT_W-1:0] ram_count_i,
    input  logic [COUNT_W-1:0] count_i,
    input  logic               inflight_i,
    input  logic [ ADDR_W-1:0] rdata_i,
    input  logic [ ADDR_W-1:0] out_i      [HEADS],
    input  logic [        1:0] out_count_i,
    input  logic [ ADDR_W-1:0] mem_i      [DEPTH],
    input  logic [  DEPTH-1:0] held_i,
    output logic               distinct_o,
    output logic               unheld_o,
    output logic               shape_o
);

  // Pointers, counts and the fill sequence
  always_comb begin
    logic [COUNT_W:0] listed;
    listed = (COUNT_W + 1)'(ram_count_i) + (COUNT_W + 1)'(out_count_i)
        + (COUNT_W + 1)'(inflight_i);
    shape_o = 32'(ram_count_i) <= DEPTH && 32'(count_i) <= DEPTH;
    shape_o = shape_o && (COUNT_W + 1)'(count_i) == listed;
    shape_o = shape_o && wr_ptr_i == rd_ptr_i + ADDR_W'(ram_count_i);
    shape_o = shape_o && 32'(out_count_i) + 32'(inflight_i) <= HEADS;
    if (!init_done_i) begin
      shape_o = shape_o && rd_ptr_i == '0 && wr_ptr_i == init_addr_i;
      shape_o = shape_o && !inflight_i && out_count_i == '0 && held_i == '0;
      shape_o = shape_o && ram_count_i == COUNT_W'(init_addr_i);
      for (int unsigned j = 0; j < DEPTH; j++) begin
        if (j < 32'(init_addr_i)) begin
          shape_o = shape_o && 32'(mem_i[j]) == j;
        end
      end
    end
  end

  // Entries of the list: the array from the read pointer, the read register and the head slots.
  // No two are the same cell and none is held, which with the count means that every cell is in
  // the list or held, exactly once. Pairwise checks keep the induction free of counting.
  localparam int unsigned ENTRIES = DEPTH + 1 + HEADS;

  logic [ENTRIES-1:0]             entry_valid;
  logic [ENTRIES-1:0][ADDR_W-1:0] entry_cell;

  always_comb begin
    for (int unsigned j = 0; j < DEPTH; j++) begin
      entry_valid[j] = j < 32'(ram_count_i);
      entry_cell[j]  = mem_i[rd_ptr_i+ADDR_W'(j)];
    end
    entry_valid[DEPTH] = inflight_i;
    entry_cell[DEPTH]  = rdata_i;
    for (int unsigned h = 0; h < HEADS; h++) begin
      entry_valid[DEPTH+1+h] = h < 32'(out_count_i);
      entry_cell[DEPTH+1+h]  = out_i[h];
    end
  end

  always_comb begin
    distinct_o = 1'b1;
    unheld_o   = 1'b1;
    for (int unsigned a = 0; a < ENTRIES; a++) begin
      if (entry_valid[a] && held_i[entry_cell[a]]) begin
        unheld_o = 1'b0;
      end
      for (int unsigned b = a + 1; b < ENTRIES; b++) begin
        if (entry_valid[a] && entry_valid[b] && entry_cell[a] == entry_cell[b]) begin
          distinct_o = 1'b0;
        end
      end
    end
  end

endmodule
