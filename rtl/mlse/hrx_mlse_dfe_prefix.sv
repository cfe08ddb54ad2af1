// Kogge-Stone prefix of the early DFE decision maps. Map k takes the decision
// before symbol 0 (the carry) to the decision of symbol k. At each level every
// map composes with the one 2^level symbols before it, in log2(SYMBOLS) levels
// of composition cells. No map feeds more than eight cells, where a Sklansky
// prefix fans out to 64, so the prefix needs no buffer trees.
module hrx_mlse_dfe_prefix #(
    parameter int SYMBOLS = 144,
    parameter int HYPOTHESES = 4
) (
    input  logic [SYMBOLS-1:0][HYPOTHESES-1:0][HYPOTHESES-1:0] dec_map,
    output logic [SYMBOLS-1:0][HYPOTHESES-1:0][HYPOTHESES-1:0] prefix_map
);
  /*verilator no_inline_module*/

  localparam int LEVELS = $clog2(SYMBOLS);

  typedef logic [HYPOTHESES-1:0][HYPOTHESES-1:0] onehot_map_t;

  // Row l holds the maps after l levels. Verilator splits the array by
  // element, so it sees no loop through one wide signal.
  onehot_map_t level_map[LEVELS+1][SYMBOLS]  /*verilator split_var*/;

  for (genvar k = 0; k < SYMBOLS; k++) begin : g_input
    assign level_map[0][k] = dec_map[k];
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar k = 0; k < SYMBOLS; k++) begin : g_symbol
      if (k >= (1 << level)) begin : g_cell
        hrx_mlse_dfe_cell #(
            .HYPOTHESES(HYPOTHESES)
        ) u_cell (
            .earlier_map(level_map[level][k-(1<<level)]),
            .later_map(level_map[level][k]),
            .composed_map(level_map[level+1][k])
        );
      end else begin : g_pass
        assign level_map[level+1][k] = level_map[level][k];
      end
    end
  end

  for (genvar k = 0; k < SYMBOLS; k++) begin : g_output
    assign prefix_map[k] = level_map[LEVELS][k];
  end

endmodule
