// Sum of 2-bit signed terms, one per symbol, as a balanced tree
module hrx_lvl_sign_sum #(
    parameter int SYMBOLS = 144,
    parameter int SUM_W   = $clog2(SYMBOLS + 1) + 1
) (
    input  logic        [SYMBOLS-1:0][1:0] term,
    output logic signed [  SUM_W-1:0]      sum
);
  /*verilator no_inline_module*/

  localparam int LEVELS = $clog2(SYMBOLS);
  localparam int LEAVES = 1 << LEVELS;

  logic signed [SUM_W-1:0] node[LEAVES];

  // Pairs are added level by level, so the depth is log2 of the term count
  // whatever order synthesis would give a running sum. Synthesis trims each
  // add to the width its sign-extended operands need.
  always_comb begin
    for (int i = 0; i < LEAVES; i++) begin
      node[i] = '0;
    end
    for (int i = 0; i < SYMBOLS; i++) begin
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
