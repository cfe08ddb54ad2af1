// Original and mutated hrx_lvl side by side on the same free inputs
module hrx_lvl_miter
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 16
) (
    input logic clk,
    input logic rst_n,
    input hrx_side_t mlse_pd_side_s4,
    input hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4,
    input hrx_y_t [SYMBOLS-1:0] mlse_lvl_y_s4,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_seq_ctrl_t seq_lane_ctrl,
    input logic lf_lvl_sparse,
    input logic seq_lane_reload
);

  hrx_lvl_forms_t original_tbl;
  hrx_lvl_forms_t mutant_tbl;
  hrx_lvl_tbl_t original_csr_tbl;
  hrx_lvl_tbl_t mutant_csr_tbl;
  logic [SYMBOLS-1:0][HRX_ERR_W-1:0] original_err;
  logic [SYMBOLS-1:0][HRX_ERR_W-1:0] mutant_err;
  logic [7:0] original_errors;
  logic [7:0] mutant_errors;
  logic original_valid;
  logic mutant_valid;
  hrx_level_count_t original_levels;
  hrx_level_count_t mutant_levels;
  logic original_spacing;
  logic mutant_spacing;
  logic [7:0] original_near;
  logic [7:0] mutant_near;

  hrx_lvl #(
      .SYMBOLS(SYMBOLS)
  ) u_original (
      .clk(clk),
      .rst_n(rst_n),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .lf_lvl_sparse(lf_lvl_sparse),
      .seq_lane_reload(seq_lane_reload),
      .lvl_mlse_tbl(original_tbl),
      .lvl_csr_tbl(original_csr_tbl),
      .lvl_seq_errors_s5(original_errors),
      .lvl_seq_valid_s5(original_valid),
      .lvl_seq_levels_s5(original_levels),
      .lvl_seq_spacing_ok(original_spacing),
      .lvl_seq_near_s5(original_near),
      .lvl_adapt_err_s5(original_err)
  );

  hrx_lvl_mutant #(
      .SYMBOLS(SYMBOLS)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .lf_lvl_sparse(lf_lvl_sparse),
      .seq_lane_reload(seq_lane_reload),
      .lvl_mlse_tbl(mutant_tbl),
      .lvl_csr_tbl(mutant_csr_tbl),
      .lvl_seq_errors_s5(mutant_errors),
      .lvl_seq_valid_s5(mutant_valid),
      .lvl_seq_levels_s5(mutant_levels),
      .lvl_seq_spacing_ok(mutant_spacing),
      .lvl_seq_near_s5(mutant_near),
      .lvl_adapt_err_s5(mutant_err)
  );

  // Both copies start in reset, rst_n is free afterwards
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Outputs
  always_comb begin
    if (!first_cycle) begin
      assert (original_tbl == mutant_tbl);
      assert (original_csr_tbl == mutant_csr_tbl);
      assert (original_err == mutant_err);
      assert (original_errors == mutant_errors);
      assert (original_valid == mutant_valid);
      assert (original_levels == mutant_levels);
      assert (original_spacing == mutant_spacing);
      assert (original_near == mutant_near);
    end
  end

  // Every register but the update flag is the same in both copies, and
  // where the flags differ the steps beside them are zero
  logic shared_equal;
  logic steps_zero;

  assign shared_equal = u_original.lvl_cfg_copy == u_mutant.lvl_cfg_copy &&
      u_original.lvl_cfg_epoch == u_mutant.lvl_cfg_epoch &&
      u_original.lvl_last_sym == u_mutant.lvl_last_sym &&
      u_original.lvl_sym_s5 == u_mutant.lvl_sym_s5 &&
      u_original.lvl_prev_s5 == u_mutant.lvl_prev_s5 &&
      u_original.lvl_sign_s5 == u_mutant.lvl_sign_s5 &&
      u_original.lvl_reload_s5 == u_mutant.lvl_reload_s5 &&
      u_original.lvl_lock_count == u_mutant.lvl_lock_count &&
      u_original.lvl_row_step_s6 == u_mutant.lvl_row_step_s6 &&
      u_original.lvl_branch_step_s6 == u_mutant.lvl_branch_step_s6 &&
      u_original.lvl_integrator == u_mutant.lvl_integrator &&
      u_original.lvl_margin == u_mutant.lvl_margin &&
      u_original.lvl_seq_near_s5 == u_mutant.lvl_seq_near_s5;

  assign steps_zero = u_original.lvl_row_step_s6 == '0 && u_original.lvl_branch_step_s6 == '0;

  always_comb begin
    if (!first_cycle) begin
      assert (shared_equal);
      assert (u_original.lvl_update_s6 == u_mutant.lvl_update_s6 || steps_zero);
    end
  end

endmodule
