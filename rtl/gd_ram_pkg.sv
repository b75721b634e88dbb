// Macro choice for the RAM tile wrappers

package gd_ram_pkg;

  localparam int unsigned MAX_MACROS = 8;

  // Each macro is charged a fixed 300 um2 on top of its own area for its halo and its read mux
  // input, so that a wide or deep array is not split into dozens of tiny macros.
  localparam int unsigned MACRO_CHARGE = 300;

  // One macro of the PDK, area in um2. A slot with depth zero is empty.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } macro_t;

  typedef macro_t macro_table_t[MAX_MACROS];

  // Area of the macros for a depth by width array, or the largest value for an empty slot
  function automatic int unsigned macro_cost(macro_t macro, int unsigned depth, int unsigned width);
    int unsigned rows;
    int unsigned cols;
    if (macro.depth == 0) begin
      return '1;
    end
    rows = (depth + macro.depth - 1) / macro.depth;
    cols = (width + macro.width - 1) / macro.width;
    return rows * cols * (macro.area + MACRO_CHARGE);
  endfunction

  // Cheapest macro of the table for a depth by width array, the first one on a tie
  function automatic int unsigned best_macro(macro_table_t macros, int unsigned depth,
                                             int unsigned width);
    int unsigned best = 0;
    int unsigned best_cost = macro_cost(macros[0], depth, width);
    for (int unsigned k = 1; k < MAX_MACROS; k++) begin
      int unsigned cost = macro_cost(macros[k], depth, width);
      if (cost < best_cost) begin
        best = k;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
