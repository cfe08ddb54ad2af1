// Formal harnesses: adaptive integrators saturate and never wrap, seen on unit ports

// Frequency integrator of hrx_lf, read on lf_csr_status.freq
module saturation_lf
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 16
) (
    input logic clk,
    input logic rst_n,
    input hrx_pd_cs_t pd_lf_cs_s5,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_seq_ctrl_t seq_lane_ctrl
);

  localparam int BLOCK_SHIFT = $clog2(144 / SYMBOLS + 1) - 1;
  localparam int TRACK_BOUND = 128 >> BLOCK_SHIFT;
  localparam int WIDE_W = 40;
  localparam logic signed [WIDE_W-1:0] FREQ_MAX = WIDE_W'(2 ** (HRX_FREQ_W - 1) - 1);
  localparam logic signed [WIDE_W-1:0] FREQ_MIN = -WIDE_W'(2 ** (HRX_FREQ_W - 1));
  localparam logic signed [WIDE_W-1:0] FD_STEP = WIDE_W'(2 ** (19 - BLOCK_SHIFT));
  localparam logic signed [WIDE_W-1:0] FD_STEP_NRZ = WIDE_W'(2 ** 22);

  typedef logic signed [WIDE_W-1:0] wide_t;

  function automatic wide_t clamp_freq(input wide_t value);
    if (value > FREQ_MAX) return FREQ_MAX;
    if (value < FREQ_MIN) return FREQ_MIN;
    return value;
  endfunction

  hrx_pi_t pi_code;
  logic lf_lvl_sparse;
  logic lf_seq_eye_hold_s7;
  hrx_cdr_status_t lf_csr_status;

  hrx_lf #(
      .SYMBOLS(SYMBOLS)
  ) u_lf (
      .clk(clk),
      .rst_n(rst_n),
      .pd_lf_cs_s5(pd_lf_cs_s5),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .pi_code(pi_code),
      .lf_lvl_sparse(lf_lvl_sparse),
      .lf_seq_eye_hold_s7(lf_seq_eye_hold_s7),
      .lf_csr_status(lf_csr_status)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Bank of the block at s5
  logic bank_epoch_q;
  hrx_cfg_cdr_t bank_cdr_q;
  hrx_cfg_cdr_t bank_cdr;
  logic bank_nrz_q;
  logic bank_nrz;
  logic bank_nrz_last_q;
  logic bank_slow_q;
  logic bank_slow;
  logic bank_load;

  assign bank_load = pd_lf_cs_s5.side.epoch != bank_epoch_q;
  assign bank_cdr  = bank_load ? csr_lane_cfg.cdr : bank_cdr_q;
  assign bank_nrz  = bank_load ? (csr_lane_cfg.lane.mode == HRX_MODE_NRZ_26G) : bank_nrz_q;
  assign bank_slow = bank_load ? (csr_lane_cfg.lane.mode != HRX_MODE_PAM4_53G) : bank_slow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_epoch_q <= 1'b0;
      bank_cdr_q <= HRX_CFG_DEFAULT.cdr;
      bank_nrz_q <= HRX_CFG_DEFAULT.lane.mode == HRX_MODE_NRZ_26G;
      bank_nrz_last_q <= 1'b0;
      bank_slow_q <= HRX_CFG_DEFAULT.lane.mode != HRX_MODE_PAM4_53G;
    end else begin
      bank_epoch_q <= pd_lf_cs_s5.side.epoch;
      bank_cdr_q <= bank_cdr;
      bank_nrz_q <= bank_nrz;
      bank_nrz_last_q <= bank_nrz;
      bank_slow_q <= bank_slow;
    end
  end

  // Detector error and integral step
  logic signed [HRX_PD_W-1:0] total;
  logic [HRX_PD_CNT_W-1:0] count;
  logic sparse;
  logic held;
  logic clear;
  logic signed [HRX_PD_W-1:0] error;
  int ki_raised;
  int ki_eff;
  wide_t step_integral;
  wide_t step_detector;
  wide_t freq_now;
  logic [HRX_PD_CNT_W-1:0] kept;
  logic signed [HRX_PD_W-1:0] error_q;
  logic signed [HRX_PD_W-1:0] error_track;
  logic [HRX_PD_CNT_W-1:0] kept_q;
  logic signed [HRX_PD_W:0] pair;
  logic [HRX_PD_CNT_W:0] pair_count;
  logic [HRX_PD_CNT_W:0] pair_limit;
  logic lobe_hold;

  assign total = HRX_PD_W'(pd_lf_cs_s5.term_sum + pd_lf_cs_s5.term_carry);
  assign count = HRX_PD_CNT_W'(pd_lf_cs_s5.count_sum + pd_lf_cs_s5.count_carry);
  assign sparse = !pd_lf_cs_s5.side.valid || (count < HRX_PD_CNT_W'(bank_cdr.min_trans));
  assign clear = seq_lane_ctrl.cdr_freq_clear;
  assign held = !clear && (seq_lane_ctrl.cdr_hold || seq_lane_ctrl.cdr_freq_hold);
  assign error = (sparse || seq_lane_ctrl.cdr_hold) ? '0 : total;
  assign freq_now = WIDE_W'(lf_csr_status.freq);

  // Phase acquisition in NRZ, and in every mode below 144 symbols, drops the
  // integral step while this block and the one before sum beyond the class
  // threshold of the frequency detector, until the levels adapt. In NRZ that
  // is an eighth of their kept terms (a quarter at 144 symbols), and in PAM4
  // below 144 symbols all of them.
  assign kept = (sparse || seq_lane_ctrl.cdr_hold) ? '0 : count;
  assign pair = (HRX_PD_W + 1)'(error) + (HRX_PD_W + 1)'(error_q);
  assign pair_count = (HRX_PD_CNT_W + 1)'(kept) + (HRX_PD_CNT_W + 1)'(kept_q);
  assign pair_limit = bank_nrz ? pair_count >> (BLOCK_SHIFT > 0 ? 3 : 2) : pair_count;
  assign lobe_hold = seq_lane_ctrl.cdr_gear == HRX_GEAR_PHASE && !seq_lane_ctrl.lvl_adapt &&
      (bank_nrz || SYMBOLS < 144) &&
      (pair > $signed({1'b0, pair_limit}) || pair < -$signed({1'b0, pair_limit}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
      kept_q  <= '0;
    end else begin
      error_q <= error;
      kept_q  <= kept;
    end
  end

  // Run beyond the tracking bound, as hrx_lf counts it. The ports do not show
  // the post-burst hold, so only cdr_hold clears the run here.
  localparam int LIFT_RUN = 24;

  logic track_scope;
  logic beyond_high;
  logic beyond_low;
  logic track_lift;
  logic [4:0] lift_run_q;
  logic lift_negative_q;

  assign track_scope = seq_lane_ctrl.cdr_gear != HRX_GEAR_FREQ &&
      seq_lane_ctrl.cdr_gear != HRX_GEAR_PHASE && !bank_slow;
  assign beyond_high = int'(total) > TRACK_BOUND;
  assign beyond_low = int'(total) < -TRACK_BOUND;
  assign track_lift = track_scope && int'(lift_run_q) == LIFT_RUN &&
      (lift_negative_q ? beyond_low : beyond_high);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lift_run_q <= '0;
      lift_negative_q <= 1'b0;
    end else if (!track_scope || seq_lane_ctrl.cdr_hold) begin
      lift_run_q <= '0;
    end else if (!sparse) begin
      if (beyond_high || beyond_low) begin
        lift_run_q <= (lift_run_q != '0 && lift_negative_q == beyond_low) ?
            ((int'(lift_run_q) == LIFT_RUN) ? lift_run_q : lift_run_q + 1'b1) : 5'd1;
        lift_negative_q <= beyond_low;
      end else begin
        lift_run_q <= '0;
      end
    end
  end

  always_comb begin
    case (seq_lane_ctrl.cdr_gear)
      HRX_GEAR_FREQ: ki_raised = int'(bank_cdr.ki) - int'(bank_cdr.acq_gear);
      HRX_GEAR_PHASE: ki_raised = int'(bank_cdr.ki) - int'(bank_cdr.acq_gear / 2);
      default: ki_raised = int'(bank_cdr.ki);
    endcase
    ki_eff = (ki_raised < 0) ? 0 : (ki_raised > 20) ? 20 : ki_raised;
    // TRACK in pam4_53g bounds the error of the integral path until a long
    // run beyond the bound lifts it
    if (track_scope && !track_lift)
      error_track = (int'(error) > TRACK_BOUND) ? HRX_PD_W'(TRACK_BOUND) :
          (int'(error) < -TRACK_BOUND) ? -HRX_PD_W'(TRACK_BOUND) : error;
    else error_track = error;
    // Frequency acquisition opens the integral path at 26.5625 GBd, and in
    // every mode below 144 symbols
    if (seq_lane_ctrl.cdr_gear == HRX_GEAR_FREQ && (bank_slow || BLOCK_SHIFT > 0))
      step_integral = '0;
    else if (lobe_hold) step_integral = '0;
    else step_integral = WIDE_W'(error_track) <<< (20 - ki_eff);
    if (seq_lane_ctrl.cdr_gear != HRX_GEAR_FREQ) step_detector = '0;
    else if (bank_nrz || bank_nrz_last_q) step_detector = FD_STEP_NRZ;
    else step_detector = FD_STEP;
  end

  // The post-burst hold of the code generator follows its applied eye-scan
  // offset, which the ports do not show, so after the first burst freq may
  // also stay exactly where it was. The same hold zeroes the error that the
  // NRZ lobe test of the next cycle pairs with, so after a burst an NRZ block
  // in PHASE may also take its integral step whatever the lobe test here says.
  logic burst_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) burst_seen_q <= 1'b0;
    else if (seq_lane_ctrl.eye_active) burst_seen_q <= 1'b1;
  end

  // Expected range one cycle later
  logic  check_q;
  logic  settle_q;
  logic  held_q;
  wide_t freq_q;
  wide_t freq_low_q;
  wide_t freq_high_q;
  wide_t freq_paired_q;
  logic  paired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
      settle_q <= 1'b0;
      held_q <= 1'b0;
      freq_q <= '0;
      freq_low_q <= '0;
      freq_high_q <= '0;
      freq_paired_q <= '0;
      paired_q <= 1'b0;
    end else begin
      check_q <= 1'b1;
      settle_q <= burst_seen_q;
      held_q <= held;
      freq_q <= freq_now;
      freq_low_q <= clear ? '0 : held ? freq_now :
          clamp_freq(freq_now + step_integral - step_detector);
      freq_high_q <= clear ? '0 : held ? freq_now :
          clamp_freq(freq_now + step_integral + step_detector);
      paired_q <= burst_seen_q && lobe_hold && !held;
      freq_paired_q <= clamp_freq(freq_now + (WIDE_W'(error) <<< (20 - ki_eff)));
    end
  end

  // The frequency-detector step is internal, so in FREQ we only bound freq
  // by the largest detector step either way. The step was chosen a cycle
  // earlier, so an NRZ bank in either cycle allows the NRZ size.
  always_comb begin
    if (rst_n && check_q) begin
      if (held_q) assert (freq_now == freq_q);
      assert ((freq_now >= freq_low_q && freq_now <= freq_high_q) || (settle_q && freq_now == freq_q) ||
              (paired_q && freq_now == freq_paired_q));
    end
  end

endmodule

// Target integrators of hrx_lvl, read on the per-branch targets of form 0
module saturation_lvl
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 4,
    parameter int CHECK_CYCLES = 16
) (
    input logic clk,
    input logic rst_n,
    input hrx_side_t mlse_pd_side_s4,
    input hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4,
    input hrx_y_t [SYMBOLS-1:0] mlse_lvl_y_s4,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_seq_ctrl_t seq_lane_ctrl,
    input logic lf_lvl_sparse
);

  hrx_lvl_forms_t lvl_mlse_tbl;
  hrx_lvl_tbl_t lvl_csr_tbl;
  logic [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5;
  logic [7:0] lvl_seq_errors_s5;
  logic lvl_seq_valid_s5;
  hrx_level_count_t lvl_seq_levels_s5;
  logic lvl_seq_spacing_ok;

  hrx_lvl #(
      .SYMBOLS(SYMBOLS)
  ) u_lvl (
      .clk(clk),
      .rst_n(rst_n),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .lf_lvl_sparse(lf_lvl_sparse),
      .seq_lane_reload(1'b0),
      .lvl_mlse_tbl(lvl_mlse_tbl),
      .lvl_csr_tbl(lvl_csr_tbl),
      .lvl_adapt_err_s5(lvl_adapt_err_s5),
      .lvl_seq_errors_s5(lvl_seq_errors_s5),
      .lvl_seq_valid_s5(lvl_seq_valid_s5),
      .lvl_seq_levels_s5(lvl_seq_levels_s5),
      .lvl_seq_spacing_ok(lvl_seq_spacing_ok)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Bank of the block at s4, to rule out reloads
  logic bank_epoch_q;
  hrx_cfg_t bank_q;
  logic bank_load;

  assign bank_load = mlse_pd_side_s4.epoch != bank_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_epoch_q <= 1'b0;
      bank_q <= HRX_CFG_DEFAULT;
    end else if (bank_load) begin
      bank_epoch_q <= mlse_pd_side_s4.epoch;
      bank_q <= csr_lane_cfg;
    end
  end

  // A reload may set any target, so commits here keep the adapted values
  // and the sequencer's reload is tied off.
  // The step sizes still change freely, which lets a few blocks reach a rail.
  always_comb begin
    if (rst_n && bank_load) begin
      assume (!hrx_cfg_restarts(bank_q, csr_lane_cfg));
      assume (csr_lane_cfg.adapt.lvl_en || csr_lane_cfg.adapt.tgt_en);
    end
  end

  // Every error has the sign of one free, fixed direction
  logic rising;

  always_ff @(posedge clk) rising <= rising;

  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < SYMBOLS; k++) begin
        if (rising) begin
          assume (!lvl_adapt_err_s5[k][HRX_ERR_W-1]);
        end else begin
          assume (lvl_adapt_err_s5[k][HRX_ERR_W-1] || lvl_adapt_err_s5[k] == '0);
        end
      end
    end
  end

  // Targets never move against the errors, so they stop at a rail. The
  // check stops after CHECK_CYCLES to keep the unrolled proof small, which
  // still covers several updates at step shift 0 and both rails.
  hrx_tgt_t [HRX_TARGETS-1:0] target_q;
  logic target_real_q;
  logic [7:0] cycle_count = '0;

  always_ff @(posedge clk) begin
    if (cycle_count != '1) cycle_count <= cycle_count + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
      target_real_q <= 1'b0;
    end else begin
      target_q <= lvl_mlse_tbl[0].target;
      target_real_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && target_real_q && cycle_count < 8'(CHECK_CYCLES)) begin
      for (int i = 0; i < HRX_TARGETS; i++) begin
        if (rising) begin
          assert (lvl_mlse_tbl[0].target[i] >= target_q[i]);
        end else begin
          assert (lvl_mlse_tbl[0].target[i] <= target_q[i]);
        end
      end
    end
  end

endmodule

// Trim integrators of hrx_tiadc, read on the trim outputs
module saturation_tiadc
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 4,
    parameter int ADC_SLICES = 4
) (
    input logic clk,
    input logic rst_n,
    input hrx_sample_t [SYMBOLS-1:0] adc_sample,
    input hrx_side_t top_tiadc_side_s0,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_seq_ctrl_t seq_lane_ctrl,
    input logic [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_tiadc_err_s5
);

  hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1;
  hrx_side_t tiadc_ffe_side_s1;
  hrx_trim_code_t [ADC_SLICES-1:0] trim_offset;
  hrx_trim_code_t [ADC_SLICES-1:0] trim_gain;
  hrx_trim_code_t [ADC_SLICES-1:0] trim_skew;
  hrx_trim_t [ADC_SLICES-1:0] tiadc_csr_trim;

  hrx_tiadc #(
      .SYMBOLS(SYMBOLS),
      .ADC_SLICES(ADC_SLICES)
  ) u_tiadc (
      .clk(clk),
      .rst_n(rst_n),
      .adc_sample(adc_sample),
      .top_tiadc_side_s0(top_tiadc_side_s0),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .lvl_tiadc_err_s5(lvl_tiadc_err_s5),
      .tiadc_ffe_sample_s1(tiadc_ffe_sample_s1),
      .tiadc_ffe_side_s1(tiadc_ffe_side_s1),
      .trim_offset(trim_offset),
      .trim_gain(trim_gain),
      .trim_skew(trim_skew),
      .tiadc_csr_trim(tiadc_csr_trim)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Free, fixed directions of the three errors of slice 0
  logic offset_up;
  logic gain_up;
  logic skew_up;

  always_ff @(posedge clk) begin
    offset_up <= offset_up;
    gain_up   <= gain_up;
    skew_up   <= skew_up;
  end

  // Corrected samples and decision errors that fix the error signs. Slices 2
  // and up read zero, so c(0) is zero and c(1) carries the sign of y0 * y1.
  // Then eg(0) follows |y0| against |y1|, ek(0) = c(1) and ek(1) = -c(1).
  // The main position is kept at a multiple of the slice count, so error k
  // is charged to slice k. Only slice 0 has errors, and they are no larger
  // than eight times the sample total of their block, which has the sign of
  // offset_up. Then eo of every slice has that sign too. Samples and errors
  // take only the rails and the values next to zero, because the solver
  // stalls on the sign of free products. One window at step shift 0 still
  // carries every integrator to its rail.
  localparam int ErrLag = 4;

  int block_total;
  int total_lag[1:ErrLag];
  logic [ErrLag:1] valid_lag;

  always_comb begin
    block_total = 0;
    for (int i = 0; i < SYMBOLS; i++) block_total += int'(tiadc_ffe_sample_s1[i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_lag <= '0;
      for (int l = 1; l <= ErrLag; l++) total_lag[l] <= 0;
    end else begin
      valid_lag <= {valid_lag[ErrLag-1:1], tiadc_ffe_side_s1.valid};
      total_lag[1] <= block_total;
      for (int l = 2; l <= ErrLag; l++) total_lag[l] <= total_lag[l-1];
    end
  end

  always_comb begin
    if (rst_n && tiadc_ffe_side_s1.valid) begin
      if (offset_up) begin
        assume (block_total >= 1);
      end else begin
        assume (block_total <= -1);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < SYMBOLS; i++) begin
        int slice;
        slice = i % ADC_SLICES;
        if (slice >= 2) begin
          assume (tiadc_ffe_sample_s1[i] == '0);
        end else begin
          assume (tiadc_ffe_sample_s1[i] inside {-7'sd64, -7'sd1, 7'sd0, 7'sd1, 7'sd63});
        end
        if (slice == 0) begin
          if (gain_up) begin
            assume (magnitude(tiadc_ffe_sample_s1[i]) >= magnitude(tiadc_ffe_sample_s1[i+1]));
          end else begin
            assume (3 * magnitude(tiadc_ffe_sample_s1[i]) <= magnitude(tiadc_ffe_sample_s1[i+1]));
          end
          if (skew_up) begin
            assume ((tiadc_ffe_sample_s1[i] >= 0) == (tiadc_ffe_sample_s1[i+1] >= 0) ||
                    tiadc_ffe_sample_s1[i] == 0 || tiadc_ffe_sample_s1[i+1] == 0);
          end else begin
            assume ((tiadc_ffe_sample_s1[i] >= 0) != (tiadc_ffe_sample_s1[i+1] >= 0) ||
                    tiadc_ffe_sample_s1[i] == 0 || tiadc_ffe_sample_s1[i+1] == 0);
          end
        end
      end
    end
  end

  always_comb begin
    assume (int'(csr_lane_cfg.ffe.main_pos) % ADC_SLICES == 0);
    for (int k = 0; k < SYMBOLS; k++) begin
      assume (signed'(lvl_tiadc_err_s5[k]) inside {-11'sd1024, -11'sd1, 11'sd0, 11'sd1, 11'sd1023});
      if (k % ADC_SLICES >= 1 || !valid_lag[ErrLag]) begin
        assume (lvl_tiadc_err_s5[k] == '0);
      end else if (offset_up) begin
        assume (signed'(lvl_tiadc_err_s5[k]) >= 0);
        assume (int'(signed'(lvl_tiadc_err_s5[k])) <= 8 * total_lag[ErrLag]);
      end else begin
        assume (signed'(lvl_tiadc_err_s5[k]) <= 0);
        assume (int'(signed'(lvl_tiadc_err_s5[k])) >= 8 * total_lag[ErrLag]);
      end
    end
  end

  function automatic int magnitude(input hrx_sample_t value);
    return (value < 0) ? -int'(value) : int'(value);
  endfunction

  // Trims of the previous cycle
  hrx_trim_code_t [ADC_SLICES-1:0] offset_q;
  hrx_trim_code_t [ADC_SLICES-1:0] gain_q;
  hrx_trim_code_t [ADC_SLICES-1:0] skew_q;
  logic trims_real_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
      gain_q <= '0;
      skew_q <= '0;
      trims_real_q <= 1'b0;
    end else begin
      offset_q <= trim_offset;
      gain_q <= trim_gain;
      skew_q <= trim_skew;
      trims_real_q <= 1'b1;
    end
  end

  // Trims never move against their errors, so they stop at a rail. Slices 2
  // and up have a gain error of at most zero.
  always_comb begin
    if (rst_n && trims_real_q) begin
      for (int s = 0; s < ADC_SLICES; s++) begin
        if (offset_up) begin
          assert (trim_offset[s] >= offset_q[s]);
        end else begin
          assert (trim_offset[s] <= offset_q[s]);
        end
      end
      if (gain_up) begin
        assert (trim_gain[0] >= gain_q[0]);
      end else begin
        assert (trim_gain[0] <= gain_q[0]);
      end
      if (skew_up) begin
        assert (trim_skew[0] >= skew_q[0] && trim_skew[1] <= skew_q[1]);
      end else begin
        assert (trim_skew[0] <= skew_q[0] && trim_skew[1] >= skew_q[1]);
      end
      for (int s = 2; s < ADC_SLICES; s++) begin
        assert (trim_gain[s] <= gain_q[s]);
      end
    end
    if (rst_n) begin
      for (int s = 0; s < ADC_SLICES; s++) begin
        assert (tiadc_csr_trim[s].skew == trim_skew[s] && tiadc_csr_trim[s].gain == trim_gain[s] &&
                tiadc_csr_trim[s].offset == trim_offset[s]);
      end
    end
  end

endmodule

// FFE taps of hrx_adapt, read on the staged bank
module saturation_adapt
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 8
) (
    input logic clk,
    input logic rst_n,
    input hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1,
    input hrx_side_t tiadc_ffe_side_s1,
    input hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4,
    input logic [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_seq_ctrl_t seq_lane_ctrl,
    input logic lf_lvl_sparse
);

  localparam int MAIN = HRX_CFG_DEFAULT.ffe.main_pos;

  hrx_tap_t [HRX_FFE_TAPS-1:0] adapt_ffe_bank;
  logic adapt_ffe_swap;

  hrx_adapt #(
      .SYMBOLS(SYMBOLS)
  ) u_adapt (
      .clk(clk),
      .rst_n(rst_n),
      .tiadc_ffe_sample_s1(tiadc_ffe_sample_s1),
      .tiadc_ffe_side_s1(tiadc_ffe_side_s1),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .lvl_adapt_err_s5(lvl_adapt_err_s5),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .lf_lvl_sparse(lf_lvl_sparse),
      .seq_lane_reload(1'b0),
      .adapt_ffe_bank(adapt_ffe_bank),
      .adapt_ffe_swap(adapt_ffe_swap)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // No reload, the sequencer's tied off as well, and no leakage, which would
  // pull a tap towards zero against its gradient. Step size, decimation, gear
  // and sign-sign stay free. The post-cursor preset follows the main tap
  // value, so that is held too.
  always_comb begin
    assume (csr_lane_cfg.lane.mode == HRX_CFG_DEFAULT.lane.mode);
    assume (csr_lane_cfg.ffe.main_pos == HRX_CFG_DEFAULT.ffe.main_pos);
    assume (csr_lane_cfg.ffe.main_tap == HRX_CFG_DEFAULT.ffe.main_tap);
    assume (csr_lane_cfg.ffe.tap == HRX_CFG_DEFAULT.ffe.tap);
    assume (csr_lane_cfg.adapt.ffe_en);
    assume (csr_lane_cfg.adapt.leak == '0);
  end

  // Non-negative samples and errors of one free, fixed sign give every
  // gradient that sign, so the taps move the other way
  logic rising;

  always_ff @(posedge clk) rising <= rising;

  always_comb begin
    for (int i = 0; i < SYMBOLS; i++) assume (tiadc_ffe_sample_s1[i] >= 0);
    for (int k = 0; k < SYMBOLS; k++) begin
      if (rising) begin
        assume (lvl_adapt_err_s5[k][HRX_ERR_W-1] || lvl_adapt_err_s5[k] == '0);
      end else begin
        assume (!lvl_adapt_err_s5[k][HRX_ERR_W-1]);
      end
    end
  end

  // Taps never move against their gradient, so they stop at a rail, and the
  // main and first precursor entries never move
  hrx_tap_t [HRX_FFE_TAPS-1:0] bank_q;
  logic bank_real_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= '0;
      bank_real_q <= 1'b0;
    end else begin
      bank_q <= adapt_ffe_bank;
      bank_real_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && bank_real_q) begin
      for (int j = 0; j < HRX_FFE_TAPS; j++) begin
        if (j == MAIN || j == MAIN - 1) begin
          assert (adapt_ffe_bank[j] == bank_q[j]);
        end else if (rising) begin
          assert (adapt_ffe_bank[j] >= bank_q[j]);
        end else begin
          assert (adapt_ffe_bank[j] <= bank_q[j]);
        end
      end
    end
  end

endmodule

// All four from one reset, each with its own configuration so that the
// assumptions of one harness do not narrow another
module saturation_top
  import hrx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input hrx_cfg_t lf_cfg,
    input hrx_seq_ctrl_t lf_ctrl,
    input hrx_pd_cs_t pd_lf_cs_s5,
    input hrx_cfg_t lvl_cfg,
    input hrx_seq_ctrl_t lvl_ctrl,
    input hrx_side_t mlse_pd_side_s4,
    input hrx_dec_t [3:0] mlse_pd_dec_s4,
    input hrx_y_t [3:0] mlse_lvl_y_s4,
    input logic lf_lvl_sparse,
    input hrx_cfg_t tiadc_cfg,
    input hrx_seq_ctrl_t tiadc_ctrl,
    input hrx_sample_t [3:0] adc_sample,
    input hrx_side_t top_tiadc_side_s0,
    input logic [3:0][HRX_ERR_W-1:0] tiadc_err_s5,
    input hrx_cfg_t adapt_cfg,
    input hrx_seq_ctrl_t adapt_ctrl,
    input hrx_sample_t [7:0] adapt_sample_s1,
    input hrx_side_t adapt_side_s1,
    input hrx_dec_t [7:0] adapt_dec_s4,
    input logic [7:0][HRX_ERR_W-1:0] adapt_err_s5,
    input logic adapt_sparse
);

  saturation_lf #(
      .SYMBOLS(16)
  ) u_lf (
      .clk(clk),
      .rst_n(rst_n),
      .pd_lf_cs_s5(pd_lf_cs_s5),
      .csr_lane_cfg(lf_cfg),
      .seq_lane_ctrl(lf_ctrl)
  );

  saturation_lvl #(
      .SYMBOLS(4),
      .CHECK_CYCLES(16)
  ) u_lvl (
      .clk(clk),
      .rst_n(rst_n),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .csr_lane_cfg(lvl_cfg),
      .seq_lane_ctrl(lvl_ctrl),
      .lf_lvl_sparse(lf_lvl_sparse)
  );

  saturation_tiadc #(
      .SYMBOLS(4),
      .ADC_SLICES(4)
  ) u_tiadc (
      .clk(clk),
      .rst_n(rst_n),
      .adc_sample(adc_sample),
      .top_tiadc_side_s0(top_tiadc_side_s0),
      .csr_lane_cfg(tiadc_cfg),
      .seq_lane_ctrl(tiadc_ctrl),
      .lvl_tiadc_err_s5(tiadc_err_s5)
  );

  saturation_adapt #(
      .SYMBOLS(8)
  ) u_adapt (
      .clk(clk),
      .rst_n(rst_n),
      .tiadc_ffe_sample_s1(adapt_sample_s1),
      .tiadc_ffe_side_s1(adapt_side_s1),
      .mlse_pd_dec_s4(adapt_dec_s4),
      .lvl_adapt_err_s5(adapt_err_s5),
      .csr_lane_cfg(adapt_cfg),
      .seq_lane_ctrl(adapt_ctrl),
      .lf_lvl_sparse(adapt_sparse)
  );

endmodule
