// Assertions on the target integrators, the table and the error count
module hrx_lvl_checker
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int INT_W = 22,
    parameter int INT_FRAC = 12,
    parameter int SUM_W = 29,
    parameter int HYPOTHESES = 4
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              mlse_pd_valid_s4,
    input hrx_tgt_t         [HRX_TARGETS-1:0]                lvl_copy_target,
    input hrx_lvl_forms_t                                    lvl_mlse_tbl,
    input hrx_lvl_tbl_t                                      lvl_csr_tbl,
    input logic             [            7:0]                lvl_seq_errors_s5,
    input logic                                              lvl_seq_valid_s5,
    input hrx_level_count_t                                  lvl_seq_levels_s5,
    input logic                                              lvl_seq_spacing_ok,
    input logic             [    SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5,
    input hrx_mode_e                                         lvl_copy_mode,
    input logic             [HRX_TARGETS-1:0][    INT_W-1:0] lvl_integrator,
    input logic             [ HYPOTHESES-1:0][    SUM_W-1:0] lvl_row_step_s6,
    input logic             [HRX_TARGETS-1:0][    SUM_W-1:0] lvl_branch_step_s6,
    input logic                                              lvl_update,
    input logic                                              lvl_reload,
    input logic                                              seq_lane_reload,
    input logic                                              seq_lane_lock,
    input logic                                              lvl_branch_ready_s5,
    input logic                                              lvl_branch_on_s5,
    input hrx_y_t           [    SYMBOLS-1:0]                mlse_lvl_y_s4,
    input logic             [    SYMBOLS-1:0][HRX_SYM_W-1:0] lvl_prev_s4,
    input logic                                              lvl_nrz_s4,
    input logic             [            7:0]                lvl_seq_near_s5
);

  localparam int LEVEL_THRESHOLDS = HRX_THRESHOLDS / HYPOTHESES;
  localparam int WIDE_W = SUM_W + 2;

  logic started;
  hrx_mode_e mode_q;
  logic table_consistent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      mode_q  <= HRX_CFG_DEFAULT.lane.mode;
    end else begin
      started <= 1'b1;
      mode_q  <= lvl_copy_mode;
    end
  end

  // Every form must hold its own midpoints, and the two forms of one detect
  // setting the same targets
  always_comb begin
    logic signed [HRX_TGT_W:0] pair;
    logic signed [HRX_TGT_W:0] expected;
    hrx_lvl_tbl_t tbl;
    table_consistent = 1'b1;
    for (int form = 0; form < HRX_LVL_FORMS; form++) begin
      tbl = lvl_mlse_tbl[form];
      for (int p = 0; p < HYPOTHESES; p++) begin
        for (int j = 0; j < LEVEL_THRESHOLDS; j++) begin
          if (form[0]) begin
            pair = (HRX_TGT_W + 1)'(tbl.target[p]) +
                (HRX_TGT_W + 1)'(tbl.target[HYPOTHESES*(HYPOTHESES-1)+p]);
          end else begin
            pair = (HRX_TGT_W + 1)'(tbl.target[HYPOTHESES*j+p]) +
                (HRX_TGT_W + 1)'(tbl.target[HYPOTHESES*(j+1)+p]);
          end
          expected = pair >>> 1;
          if ((HRX_TGT_W + 1)'(tbl.thr[LEVEL_THRESHOLDS*p+j]) != expected) begin
            table_consistent = 1'b0;
          end
        end
      end
      if (form[1]) begin
        for (int a = 0; a < HYPOTHESES; a++) begin
          for (int p = 1; p < HYPOTHESES; p++) begin
            if (tbl.target[HYPOTHESES*a+p] != tbl.target[HYPOTHESES*a]) begin
              table_consistent = 1'b0;
            end
          end
        end
      end
      if (tbl.target != lvl_mlse_tbl[form^1].target) begin
        table_consistent = 1'b0;
      end
    end
  end

  lvl_valid_s5 :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> lvl_seq_valid_s5 == $past(
      mlse_pd_valid_s4
  ));

  lvl_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_seq_errors_s5 <= 8'(SYMBOLS));

  // Every symbol of a block is decided at exactly one level
  logic [HRX_LEVEL_COUNT_W+1:0] level_total;

  always_comb begin
    level_total = '0;
    for (int a = 0; a < HRX_LEVELS; a++) begin
      level_total = level_total + (HRX_LEVEL_COUNT_W + 2)'(lvl_seq_levels_s5[a]);
    end
  end

  lvl_level_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && lvl_seq_valid_s5 |-> level_total == (HRX_LEVEL_COUNT_W + 2)'(SYMBOLS));

  // Spacing rule recomputed from the per-branch targets of form 0 and the
  // mode of the block at s5, one cycle earlier
  localparam int MEAN_W = HRX_TGT_W + 2;
  localparam int SPAN_W = MEAN_W + HRX_LOCK_SPACING_SHIFT + 1;

  logic spacing_expected;
  logic spacing_expected_q;

  always_comb begin
    logic signed [MEAN_W-1:0] sum;
    logic signed [SPAN_W-1:0] mean [HRX_LEVELS];
    logic signed [SPAN_W-1:0] span;
    for (int a = 0; a < HRX_LEVELS; a++) begin
      sum = '0;
      for (int p = 0; p < HYPOTHESES; p++) begin
        sum = sum + MEAN_W'(lvl_mlse_tbl[0].target[HYPOTHESES*a+p]);
      end
      mean[a] = SPAN_W'(sum >>> 2);
    end
    span = mean[HRX_LEVELS-1] - mean[0];
    spacing_expected = span >= 1;
    if (lvl_copy_mode != HRX_MODE_NRZ_26G) begin
      for (int a = 0; a + 1 < HRX_LEVELS; a++) begin
        if ((mean[a+1] - mean[a]) * (1 <<< HRX_LOCK_SPACING_SHIFT) < span) begin
          spacing_expected = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    spacing_expected_q <= spacing_expected;
  end

  lvl_spacing_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> lvl_seq_spacing_ok == spacing_expected_q);

  // Near decisions recounted from the per-branch targets, with thresholds
  // and margins of our own
  int near_expected;
  int near_expected_q;

  always_comb begin
    int low;
    int high;
    int threshold;
    int margin;
    int distance;
    logic near;
    near_expected = 0;
    for (int k = 0; k < SYMBOLS; k++) begin
      near = 1'b0;
      for (int j = 0; j < LEVEL_THRESHOLDS; j++) begin
        low  = lvl_nrz_s4 ? int'(lvl_prev_s4[k]) : HYPOTHESES * j + int'(lvl_prev_s4[k]);
        high = lvl_nrz_s4 ? HYPOTHESES * (HYPOTHESES - 1) + int'(lvl_prev_s4[k]) :
            HYPOTHESES * (j + 1) + int'(lvl_prev_s4[k]);
        threshold = (int'(lvl_mlse_tbl[0].target[low]) + int'(lvl_mlse_tbl[0].target[high])) >>> 1;
        margin = (int'(lvl_mlse_tbl[0].target[high]) - int'(lvl_mlse_tbl[0].target[low])) >>> 2;
        distance = 4 * int'(mlse_lvl_y_s4[k]) - threshold;
        near = near || (distance <= margin && distance >= -margin);
      end
      near_expected += int'(near);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_expected_q <= 0;
    end else begin
      near_expected_q <= near_expected;
    end
  end

  lvl_near_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && lvl_seq_valid_s5 |-> int'(lvl_seq_near_s5) == near_expected_q);

  lvl_near_seen :
  cover property (@(posedge clk) disable iff (!rst_n) lvl_seq_valid_s5 && lvl_seq_near_s5 != '0);

  lvl_spacing_fails :
  cover property (@(posedge clk) disable iff (!rst_n) started && !lvl_seq_spacing_ok);

  lvl_level_unused :
  cover property (@(posedge clk) disable iff (!rst_n)
      lvl_seq_valid_s5 && lvl_seq_levels_s5[1] == '0 && lvl_seq_levels_s5[2] == '0);

  lvl_table_form :
  assert property (@(posedge clk) disable iff (!rst_n) table_consistent)
  else $error("thresholds are not the midpoints of the table's targets");

  lvl_table_only_on_change :
  assert property (@(posedge clk) disable iff (!rst_n) started && $stable(
      lvl_integrator
  ) |=> $stable(
      lvl_mlse_tbl
  ));

  // The view is the per-branch form in every detect setting
  lvl_csr_view :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_csr_tbl == lvl_mlse_tbl[hrx_lvl_form(
      HRX_DETECT_DFE1, mode_q
  )]);

  lvl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !lvl_update && !lvl_reload |=> $stable(
      lvl_integrator
  ));

  // Saturated sums computed from scratch, without the unit's clamp, and
  // registered for comparison with the integrators after the edge
  logic [HRX_TARGETS-1:0][INT_W-1:0] clamped;
  logic [HRX_TARGETS-1:0][INT_W-1:0] clamped_q;
  logic [HRX_TARGETS-1:0][INT_W-1:0] reload_q;
  logic [HRX_TARGETS-1:0][INT_W-1:0] integrator_q;
  logic [HRX_TARGETS-1:0] rising;
  logic [HRX_TARGETS-1:0] rising_q;
  logic [HRX_TARGETS-1:0] not_below;

  always_comb begin
    logic signed [WIDE_W-1:0] wide_sum;
    logic signed [WIDE_W-1:0] increment;
    for (int b = 0; b < HRX_TARGETS; b++) begin
      increment = WIDE_W'($signed(lvl_row_step_s6[b/HYPOTHESES])) +
          WIDE_W'($signed(lvl_branch_step_s6[b]));
      wide_sum = WIDE_W'($signed(lvl_integrator[b])) + increment;
      if (wide_sum > WIDE_W'((1 <<< (INT_W - 1)) - 1)) begin
        clamped[b] = {1'b0, {(INT_W - 1) {1'b1}}};
      end else if (wide_sum < -WIDE_W'(1 <<< (INT_W - 1))) begin
        clamped[b] = {1'b1, {(INT_W - 1) {1'b0}}};
      end else begin
        clamped[b] = INT_W'(wide_sum);
      end
      rising[b] = increment >= 0;
      not_below[b] = $signed(lvl_integrator[b]) >= $signed(integrator_q[b]) || !rising_q[b];
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < HRX_TARGETS; b++) begin
      clamped_q[b] <= clamped[b];
      reload_q[b] <= {lvl_copy_target[b], {INT_FRAC{1'b0}}};
      rising_q[b] <= rising[b];
      integrator_q[b] <= lvl_integrator[b];
    end
  end

  lvl_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_update && !lvl_reload |=> lvl_integrator == clamped_q);

  lvl_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_update && !lvl_reload |=> &not_below);

  lvl_reload_value :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_reload |=> lvl_integrator == reload_q);

  // The sequencer's reload puts every target back on the registers of the
  // block at s5, whatever update was due on the same edge
  lvl_sequencer_reload :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_lane_reload |=> lvl_integrator == reload_q);

  // In lock the branches adapt on the first ready block and on every 256th
  // ready block after it
  int unsigned locked_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_ready <= 0;
    end else if (!seq_lane_lock) begin
      locked_ready <= 0;
    end else if (lvl_branch_ready_s5) begin
      locked_ready <= locked_ready + 1;
    end
  end

  lvl_lock_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_branch_on_s5 == (lvl_branch_ready_s5 && (!seq_lane_lock || locked_ready % 256 == 0)));

  // A block that does not adapt the branches leaves no branch step in s6
  lvl_lock_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && !lvl_branch_on_s5 |=> lvl_branch_step_s6 == '0);

  lvl_lock_step :
  cover property (@(posedge clk) disable iff (!rst_n) seq_lane_lock && lvl_branch_on_s5);

  lvl_lock_skip :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_lane_lock && lvl_branch_ready_s5 && !lvl_branch_on_s5);

  lvl_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      lvl_mlse_tbl
  ) && !$isunknown(
      lvl_seq_valid_s5
  ));

  // The count of a block that is not valid may come from undefined decisions
  lvl_count_known :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_seq_valid_s5 |-> !$isunknown(
      lvl_seq_errors_s5
  ) && !$isunknown(
      lvl_adapt_err_s5
  ));

endmodule

bind hrx_lvl hrx_lvl_checker #(
    .SYMBOLS(SYMBOLS),
    .INT_W(INT_W),
    .INT_FRAC(INT_FRAC),
    .SUM_W(SUM_W),
    .HYPOTHESES(HYPOTHESES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mlse_pd_valid_s4(mlse_pd_side_s4.valid),
    .lvl_copy_target(lvl_cfg_copy.adapt.target),
    .lvl_mlse_tbl(lvl_mlse_tbl),
    .lvl_csr_tbl(lvl_csr_tbl),
    .lvl_seq_errors_s5(lvl_seq_errors_s5),
    .lvl_seq_valid_s5(lvl_seq_valid_s5),
    .lvl_seq_levels_s5(lvl_seq_levels_s5),
    .lvl_seq_spacing_ok(lvl_seq_spacing_ok),
    .lvl_adapt_err_s5(lvl_adapt_err_s5),
    .lvl_copy_mode(lvl_cfg_copy.lane.mode),
    .lvl_integrator(lvl_integrator),
    .lvl_row_step_s6(lvl_row_step_s6),
    .lvl_branch_step_s6(lvl_branch_step_s6),
    .lvl_update(lvl_update),
    .lvl_reload(lvl_reload),
    .seq_lane_reload(seq_lane_reload),
    .seq_lane_lock(seq_lane_ctrl.lock),
    .lvl_branch_ready_s5(lvl_branch_ready_s5),
    .lvl_branch_on_s5(lvl_branch_on_s5),
    .mlse_lvl_y_s4(mlse_lvl_y_s4),
    .lvl_prev_s4(lvl_prev_s4),
    .lvl_nrz_s4(lvl_nrz_s4),
    .lvl_seq_near_s5(lvl_seq_near_s5)
);
