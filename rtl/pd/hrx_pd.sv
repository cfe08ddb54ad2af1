// Sign-error Mueller-Muller phase detector.
// We form one timing term per symbol from the early decisions and their error
// signs, keep the terms whose transition pattern is enabled in the mask, and
// reduce the term sum and the count of kept terms to carry-save form in one
// stage. hrx_lf does the final carry-propagate addition.
module hrx_pd
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input logic clk,
    input logic rst_n,
    input hrx_side_t mlse_pd_side_s4,
    input hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4,
    input hrx_cfg_t csr_lane_cfg,
    output hrx_pd_cs_t pd_lf_cs_s5
);

  // Terms are even, so the tree adds halves one bit narrower than the port
  localparam int HALF_W = HRX_PD_W - 1;
  localparam int OPERAND_W = 3;
  localparam int HALF_BIAS = 3;
  localparam int TERM_OPERANDS = SYMBOLS + 1;
  localparam int COUNT_OPERANDS = SYMBOLS;
  localparam logic [HALF_W-1:0] TERM_OFFSET = HALF_W'(-HALF_BIAS * SYMBOLS);
  // One mask bit per transition pattern of two symbols
  localparam int MASK_W = 1 << (2 * HRX_SYM_W);

  // Operand count after a number of 3:2 steps
  function automatic int tree_count(input int operands, input int steps);
    int count;
    count = operands;
    for (int step = 0; step < steps; step++) begin
      if (count > 2) begin
        count = 2 * (count / 3) + count % 3;
      end
    end
    return count;
  endfunction

  function automatic int tree_steps(input int operands);
    int steps;
    steps = 0;
    while (tree_count(
        operands, steps
    ) > 2) begin
      steps++;
    end
    return steps;
  endfunction

  localparam int TERM_STEPS = tree_steps(TERM_OPERANDS);
  localparam int COUNT_STEPS = tree_steps(COUNT_OPERANDS);

  // Configuration copy
  logic [MASK_W-1:0] cfg_mask_s4;
  logic [MASK_W-1:0] pd_mask_s4;
  logic cfg_load_s4;

  // The copy's epoch is only needed inside the wrapper
  /* verilator lint_off UNUSEDSIGNAL */
  logic cfg_epoch_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  hrx_cfg_copy #(
      .CFG_T(logic [MASK_W-1:0]),
      .RESET_VALUE(HRX_CFG_DEFAULT.cdr.pd_mask)
  ) u_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(mlse_pd_side_s4.epoch),
      .cfg_active(csr_lane_cfg.cdr.pd_mask),
      .cfg_local(cfg_mask_s4),
      .cfg_epoch(cfg_epoch_s4),
      .cfg_load(cfg_load_s4)
  );

  assign pd_mask_s4 = cfg_load_s4 ? csr_lane_cfg.cdr.pd_mask : cfg_mask_s4;

  // Last symbol of the previous block
  hrx_dec_t prev_dec_s4;
  logic prev_valid_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_dec_s4   <= '0;
      prev_valid_s4 <= 1'b0;
    end else begin
      prev_dec_s4   <= mlse_pd_dec_s4[SYMBOLS-1];
      prev_valid_s4 <= mlse_pd_side_s4.valid;
    end
  end

  // Per-symbol terms
  hrx_dec_t [SYMBOLS:0] dec_chain_s4;
  logic [SYMBOLS-1:0] term_kept_s4;
  logic [OPERAND_W-1:0] term_operand_s4[SYMBOLS];

  assign dec_chain_s4 = {mlse_pd_dec_s4, prev_dec_s4};

  always_comb begin
    for (int k = 0; k < SYMBOLS; k++) begin
      logic signed [3:0] level_prior;
      logic signed [3:0] level_current;
      logic signed [3:0] product_prior;
      logic signed [3:0] product_current;
      logic signed [3:0] term;
      logic [OPERAND_W-1:0] half;

      level_prior = 4'(hrx_level(dec_chain_s4[k].sym));
      level_current = 4'(hrx_level(dec_chain_s4[k+1].sym));
      product_prior = dec_chain_s4[k+1].esign ? -level_prior : level_prior;
      product_current = dec_chain_s4[k].esign ? -level_current : level_current;
      term = product_prior - product_current;
      half = OPERAND_W'(term >>> 1) + OPERAND_W'(HALF_BIAS);

      term_kept_s4[k] = mlse_pd_side_s4.valid &&
          pd_mask_s4[{dec_chain_s4[k].sym, dec_chain_s4[k+1].sym}] && (k > 0 || prev_valid_s4);
      term_operand_s4[k] = term_kept_s4[k] ? half : OPERAND_W'(HALF_BIAS);
    end
  end

  // Term tree
  // Split so the simulator orders the tree levels one by one
  logic [HALF_W-1:0] term_tree_s4[TERM_STEPS+1][TERM_OPERANDS]  /* verilator split_var */;

  for (genvar k = 0; k < SYMBOLS; k++) begin : g_term_operand
    assign term_tree_s4[0][k] = HALF_W'(term_operand_s4[k]);
  end
  assign term_tree_s4[0][SYMBOLS] = TERM_OFFSET;

  for (genvar step = 0; step < TERM_STEPS; step++) begin : g_term_step
    localparam int COUNT = tree_count(TERM_OPERANDS, step);
    localparam int GROUPS = COUNT / 3;
    localparam int LEFT = COUNT - 3 * GROUPS;
    localparam int NEXT = 2 * GROUPS + LEFT;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [HALF_W-1:0] a;
      logic [HALF_W-1:0] b;
      logic [HALF_W-1:0] c;

      assign a = term_tree_s4[step][3*group];
      assign b = term_tree_s4[step][3*group+1];
      assign c = term_tree_s4[step][3*group+2];
      assign term_tree_s4[step+1][2*group] = a ^ b ^ c;
      assign term_tree_s4[step+1][2*group+1] = HALF_W'({(a & b) | (a & c) | (b & c), 1'b0});
    end

    for (genvar left = 0; left < LEFT; left++) begin : g_left
      assign term_tree_s4[step+1][2*GROUPS+left] = term_tree_s4[step][3*GROUPS+left];
    end

    for (genvar unused = NEXT; unused < TERM_OPERANDS; unused++) begin : g_unused
      assign term_tree_s4[step+1][unused] = '0;
    end
  end

  // Count tree
  logic [HRX_PD_CNT_W-1:0] count_tree_s4[COUNT_STEPS+1][COUNT_OPERANDS]  /* verilator split_var */;

  for (genvar k = 0; k < SYMBOLS; k++) begin : g_count_operand
    assign count_tree_s4[0][k] = HRX_PD_CNT_W'(term_kept_s4[k]);
  end

  for (genvar step = 0; step < COUNT_STEPS; step++) begin : g_count_step
    localparam int COUNT = tree_count(COUNT_OPERANDS, step);
    localparam int GROUPS = COUNT / 3;
    localparam int LEFT = COUNT - 3 * GROUPS;
    localparam int NEXT = 2 * GROUPS + LEFT;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [HRX_PD_CNT_W-1:0] a;
      logic [HRX_PD_CNT_W-1:0] b;
      logic [HRX_PD_CNT_W-1:0] c;

      assign a = count_tree_s4[step][3*group];
      assign b = count_tree_s4[step][3*group+1];
      assign c = count_tree_s4[step][3*group+2];
      assign count_tree_s4[step+1][2*group] = a ^ b ^ c;
      assign count_tree_s4[step+1][2*group+1] = HRX_PD_CNT_W'({(a & b) | (a & c) | (b & c), 1'b0});
    end

    for (genvar left = 0; left < LEFT; left++) begin : g_left
      assign count_tree_s4[step+1][2*GROUPS+left] = count_tree_s4[step][3*GROUPS+left];
    end

    for (genvar unused = NEXT; unused < COUNT_OPERANDS; unused++) begin : g_unused
      assign count_tree_s4[step+1][unused] = '0;
    end
  end

  // Carry-save result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_lf_cs_s5 <= '0;
    end else begin
      pd_lf_cs_s5.side <= mlse_pd_side_s4;
      pd_lf_cs_s5.term_sum <= {term_tree_s4[TERM_STEPS][0], 1'b0};
      pd_lf_cs_s5.term_carry <= {term_tree_s4[TERM_STEPS][1], 1'b0};
      pd_lf_cs_s5.count_sum <= count_tree_s4[COUNT_STEPS][0];
      pd_lf_cs_s5.count_carry <= count_tree_s4[COUNT_STEPS][1];
    end
  end

endmodule
