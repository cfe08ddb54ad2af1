// Balanced adder tree over signed terms
module hrx_lvl_adder_tree #(
    parameter int TERMS  = 144,
    parameter int TERM_W = 2,
    parameter int SUM_W  = 9
) (
    input  logic        [TERMS-1:0][TERM_W-1:0] term,
    output logic signed [SUM_W-1:0]             sum
);

  localparam int LEVELS = $clog2(TERMS);
  localparam int LEAVES = 1 << LEVELS;

  logic signed [SUM_W-1:0] node[LEAVES];

  // Pairs are added level by level, so the depth is log2 of the term count
  // whatever order synthesis would give a running sum.
  always_comb begin
    for (int i = 0; i < LEAVES; i++) begin
      node[i] = '0;
    end
    for (int i = 0; i < TERMS; i++) begin
      node[i] = SUM_W'($signed(term[i]));
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int i = 0; i < LEAVES; i += 2 << level) begin
        node[i] = node[i] + node[i+(1<<level)];
      end
    end
  end

  assign sum = node[0];

endmodule
