// Original and mutated hrx_seq side by side on the same free inputs
module hrx_seq_miter
  import hrx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sigdet_async,
    input logic adc_valid,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_side_t tiadc_seq_side_s1,
    input logic [7:0] lvl_seq_errors_s5,
    input logic lvl_seq_valid_s5,
    input hrx_level_count_t lvl_seq_levels_s5,
    input logic lvl_seq_spacing_ok,
    input logic [7:0] lvl_seq_near_s5,
    input logic lf_seq_eye_hold_s7
);

  hrx_seq_ctrl_t   original_ctrl;
  hrx_seq_ctrl_t   mutant_ctrl;
  logic            original_reload;
  logic            mutant_reload;
  hrx_seq_status_t original_status;
  hrx_seq_status_t mutant_status;

  hrx_seq u_original (
      .clk(clk),
      .rst_n(rst_n),
      .sigdet_async(sigdet_async),
      .adc_valid(adc_valid),
      .csr_lane_cfg(csr_lane_cfg),
      .tiadc_seq_side_s1(tiadc_seq_side_s1),
      .lvl_seq_errors_s5(lvl_seq_errors_s5),
      .lvl_seq_valid_s5(lvl_seq_valid_s5),
      .lvl_seq_levels_s5(lvl_seq_levels_s5),
      .lvl_seq_spacing_ok(lvl_seq_spacing_ok),
      .lvl_seq_near_s5(lvl_seq_near_s5),
      .lf_seq_eye_hold_s7(lf_seq_eye_hold_s7),
      .seq_lane_ctrl(original_ctrl),
      .seq_lane_reload(original_reload),
      .seq_csr_status(original_status)
  );

  hrx_seq_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .sigdet_async(sigdet_async),
      .adc_valid(adc_valid),
      .csr_lane_cfg(csr_lane_cfg),
      .tiadc_seq_side_s1(tiadc_seq_side_s1),
      .lvl_seq_errors_s5(lvl_seq_errors_s5),
      .lvl_seq_valid_s5(lvl_seq_valid_s5),
      .lvl_seq_levels_s5(lvl_seq_levels_s5),
      .lvl_seq_spacing_ok(lvl_seq_spacing_ok),
      .lvl_seq_near_s5(lvl_seq_near_s5),
      .lf_seq_eye_hold_s7(lf_seq_eye_hold_s7),
      .seq_lane_ctrl(mutant_ctrl),
      .seq_lane_reload(mutant_reload),
      .seq_csr_status(mutant_status)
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
      assert (original_ctrl == mutant_ctrl);
      assert (original_reload == mutant_reload);
      assert (original_status == mutant_status);
    end
  end

  // State that the mutation cannot touch
  logic shared_equal;
  logic monitor_equal;
  logic eye_equal;
  logic monitor_clear;
  hrx_seq_state_e state;

  assign state = u_original.state_q;

  assign shared_equal = u_original.state_q == u_mutant.state_q &&
      u_original.cfg_q == u_mutant.cfg_q &&
      u_original.u_cfg_copy.cfg_epoch == u_mutant.u_cfg_copy.cfg_epoch &&
      u_original.u_sigdet_sync.sync_chain_q == u_mutant.u_sigdet_sync.sync_chain_q &&
      u_original.sd_run_q == u_mutant.sd_run_q &&
      u_original.watchdog_run_q == u_mutant.watchdog_run_q &&
      u_original.watchdog_count_q == u_mutant.watchdog_count_q &&
      u_original.eye_pending_q == u_mutant.eye_pending_q &&
      u_original.fall_reload_q == u_mutant.fall_reload_q &&
      u_original.copy_age_q == u_mutant.copy_age_q;

  assign monitor_equal = u_original.window_count_q == u_mutant.window_count_q &&
      u_original.err_sum_q == u_mutant.err_sum_q &&
      u_original.good_run_q == u_mutant.good_run_q &&
      u_original.bad_run_q == u_mutant.bad_run_q &&
      u_original.detect_windows_q == u_mutant.detect_windows_q &&
      u_original.level_sum_q == u_mutant.level_sum_q &&
      u_original.spacing_bad_q == u_mutant.spacing_bad_q &&
      u_original.near_sum_q == u_mutant.near_sum_q;

  assign monitor_clear = u_original.window_count_q == '0 && u_original.err_sum_q == '0 &&
      u_original.good_run_q == '0 && u_original.bad_run_q == '0 &&
      u_original.detect_windows_q == '0 && u_original.level_sum_q == '0 &&
      u_original.spacing_bad_q == 1'b0 && u_original.near_sum_q == '0;

  assign eye_equal = u_original.eye_burst_q == u_mutant.eye_burst_q &&
      u_original.eye_count_q == u_mutant.eye_count_q &&
      u_original.eye_dwell_q == u_mutant.eye_dwell_q;

  always_comb begin
    if (!first_cycle) begin
      assert (shared_equal);
      assert (state <= HRX_SEQ_TIMEOUT);
      assert (state == HRX_SEQ_EYE || u_original.eye_burst_q == 1'b0);
`ifdef MUTANT_M07
      // A quiet exit from EYE keeps the step count, the eye counters and
      // the monitor counters, which EYE entry cleared and EYE never moves
      assert (state == HRX_SEQ_LOCKED || u_original.state_count_q == u_mutant.state_count_q);
      assert (state != HRX_SEQ_EYE || eye_equal);
      assert (monitor_equal);
      assert (state != HRX_SEQ_EYE || monitor_clear);
`endif
`ifdef MUTANT_M10
      // A quiet loss of signal keeps the step count, the eye counters and
      // the monitor counters, which WAIT_SD never reads
      assert (state == HRX_SEQ_WAIT_SD || u_original.state_count_q == u_mutant.state_count_q);
      assert (state != HRX_SEQ_EYE || eye_equal);
      assert (state == HRX_SEQ_WAIT_SD || monitor_equal);
`endif
    end
  end

endmodule
