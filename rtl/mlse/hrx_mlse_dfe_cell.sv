// Composition of two one-hot decision maps of the early DFE prefix
module hrx_mlse_dfe_cell #(
    parameter int HYPOTHESES = 4
) (
    input  logic [HYPOTHESES-1:0][HYPOTHESES-1:0] earlier_map,
    input  logic [HYPOTHESES-1:0][HYPOTHESES-1:0] later_map,
    output logic [HYPOTHESES-1:0][HYPOTHESES-1:0] composed_map
);
  /*verilator no_inline_module*/

  // Row p of the earlier map picks the row of the later map it leads to
  always_comb begin
    for (int p = 0; p < HYPOTHESES; p++) begin
      composed_map[p] = '0;
      for (int q = 0; q < HYPOTHESES; q++) begin
        composed_map[p] = composed_map[p] | (earlier_map[p][q] ? later_map[q] : '0);
      end
    end
  end

endmodule
