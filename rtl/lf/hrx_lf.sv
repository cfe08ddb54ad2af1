// Clock-recovery loop filter and PI code generator.
// The filter stage finishes the detector's carry-save sum and feeds it through
// a proportional path and a saturating frequency integrator into a phase
// accumulator. In the FREQ gear the frequency detector (hrx_lf_fd) steps the
// integrator and kicks the phase, and at 26.5625 GBd or below 144 symbols only
// the detector moves the integrator there. In NRZ the PHASE gear integrates
// only blocks near a crossing, and in TRACK at 26.5625 GBd the proportional
// path takes a limited lead. The code stage keeps a tracking code that
// follows the accumulator's integer part the short way round and a linear
// eye-scan offset beside it, and pi_code is their sum modulo 128, moved by at
// most the programmed slew per cycle. The CDR_PPM readout window is in
// hrx_lf_ppm.
module hrx_lf
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input logic clk,
    input logic rst_n,
    input hrx_pd_cs_t pd_lf_cs_s5,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_seq_ctrl_t seq_lane_ctrl,
    output hrx_pi_t pi_code,
    output logic lf_lvl_sparse,
    output logic lf_seq_eye_hold_s7,
    output logic lf_out_eye_offset_s7,
    output hrx_cdr_status_t lf_csr_status
);

  localparam int PHASE_FRAC = 20;
  localparam int PHASE_W = HRX_PI_W + PHASE_FRAC;
  localparam int STEP_W = HRX_PD_W + PHASE_FRAC;
  localparam int FREQ_SUM_W = STEP_W + 2;
  localparam int SHIFT_W = $bits(csr_lane_cfg.cdr.kp);
  localparam int GEAR_W = $bits(csr_lane_cfg.cdr.acq_gear);
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(PHASE_FRAC);
  localparam logic signed [HRX_FREQ_W-1:0] FREQ_MAX = {1'b0, {(HRX_FREQ_W - 1) {1'b1}}};
  localparam logic signed [HRX_FREQ_W-1:0] FREQ_MIN = {1'b1, {(HRX_FREQ_W - 1) {1'b0}}};
  localparam int SPARSE_HANG_W = 4;
  localparam logic [SPARSE_HANG_W-1:0] SPARSE_HANG = SPARSE_HANG_W'(8);
  localparam int SLEW_W = $bits(csr_lane_cfg.cdr.slew);

  // A code reaches s5 seven cycles later, and the FFE history and the
  // detector's carry-over reach up to two blocks further back at 16 symbols,
  // so the loop stays held for nine cycles after the last offset code
  localparam int EYE_SETTLE_W = 4;
  localparam logic [EYE_SETTLE_W-1:0] EYE_SETTLE = EYE_SETTLE_W'(9);

  // A kick from lock must land where the detector still pulls the phase
  // back. At 53.125 GBd that holds a quarter UI late on every reach, but at
  // 26.5625 GBd the short reach's late lobe ends near 0.22 UI, so the slow
  // modes kick by an eighth.
  localparam int FD_KICK_SHIFT = PHASE_W - 2;
  localparam int FD_KICK_SLOW_SHIFT = PHASE_W - 3;

  localparam bit FREQ_OPEN_FAST = SYMBOLS < 144;

  // Tracking bound, 128 at 144 symbols and 16 at 16
  localparam int BLOCK_SHIFT = $clog2(144 / SYMBOLS + 1) - 1;
  localparam logic signed [HRX_PD_W-1:0] TRACK_BOUND = HRX_PD_W'(128 >> BLOCK_SHIFT);

  // The bang-bang limit cycle against the 9-cycle delay keeps one sign for
  // about 18 blocks, so a longer run beyond the bound is a frequency error
  localparam int LIFT_RUN_W = 5;
  localparam logic [LIFT_RUN_W-1:0] LIFT_RUN = LIFT_RUN_W'(24);

  // Tracking lead of the 26.5625 GBd modes: proportional gain above and below
  // the corner, the mean's time constant (2^n blocks) and the limit of the
  // led error. The reduced build keeps the plain path.
  localparam bit LEAD_BUILT = SYMBOLS >= 144;
  localparam int LEAD_HIGH = 2;
  localparam int LEAD_LOW = 1;
  localparam int LEAD_SHIFT = 4;
  localparam int LEAD_LIMIT = 192;
  localparam int LEAD_W = HRX_PD_W + LEAD_SHIFT;
  localparam int LEAD_SCALED_W = LEAD_W + 2;

  typedef struct packed {
    hrx_mode_e mode;
    hrx_cfg_cdr_t cdr;
    logic signed [HRX_PI_W-1:0] pi_offset;
  } lf_cfg_t;

  localparam lf_cfg_t LF_CFG_DEFAULT = '{
      mode: HRX_CFG_DEFAULT.lane.mode,
      cdr: HRX_CFG_DEFAULT.cdr,
      pi_offset: HRX_CFG_DEFAULT.mon.pi_offset
  };

  // Configuration copy
  lf_cfg_t cfg_active_s5;
  lf_cfg_t cfg_s6;
  logic cfg_load_s5;

  // The copy's epoch is only needed inside the wrapper
  /* verilator lint_off UNUSEDSIGNAL */
  logic cfg_epoch_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg_active_s5 = '{
          mode: csr_lane_cfg.lane.mode,
          cdr: csr_lane_cfg.cdr,
          pi_offset: csr_lane_cfg.mon.pi_offset
      };

  hrx_cfg_copy #(
      .CFG_T(lf_cfg_t),
      .RESET_VALUE(LF_CFG_DEFAULT)
  ) u_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(pd_lf_cs_s5.side.epoch),
      .cfg_active(cfg_active_s5),
      .cfg_local(cfg_s6),
      .cfg_epoch(cfg_epoch_s5),
      .cfg_load(cfg_load_s5)
  );

  // Shift amounts and the sparse test are worked out for both banks and
  // picked late, to keep the epoch compare off the path into the shifter.
  function automatic logic [2*SHIFT_W-1:0] gear_shifts(
      input logic [SHIFT_W-1:0] kp, input logic [SHIFT_W-1:0] ki, input logic [GEAR_W-1:0] acq_gear,
      input hrx_gear_e gear);
    logic [SHIFT_W-1:0] ki_raise;
    logic [SHIFT_W-1:0] ki_raised;
    logic [SHIFT_W-1:0] kp_left;
    logic [SHIFT_W-1:0] ki_left;

    case (gear)
      HRX_GEAR_FREQ: ki_raise = SHIFT_W'(acq_gear);
      HRX_GEAR_PHASE: ki_raise = SHIFT_W'(acq_gear >> 1);
      default: ki_raise = '0;
    endcase

    ki_raised = (ki > ki_raise) ? ki - ki_raise : '0;
    kp_left   = (kp > SHIFT_MAX) ? '0 : SHIFT_MAX - kp;
    ki_left   = (ki_raised > SHIFT_MAX) ? '0 : SHIFT_MAX - ki_raised;
    return {kp_left, ki_left};
  endfunction

  // Final detector addition and sparse test
  logic signed [HRX_PD_W-1:0] pd_total_s5;
  logic [HRX_PD_CNT_W-1:0] pd_count_s5;
  logic sparse_active_s5;
  logic sparse_local_s5;
  logic block_sparse_s5;

  assign pd_total_s5 = pd_lf_cs_s5.term_sum + pd_lf_cs_s5.term_carry;
  assign pd_count_s5 = pd_lf_cs_s5.count_sum + pd_lf_cs_s5.count_carry;
  assign sparse_active_s5 = pd_count_s5 < HRX_PD_CNT_W'(cfg_active_s5.cdr.min_trans);
  assign sparse_local_s5 = pd_count_s5 < HRX_PD_CNT_W'(cfg_s6.cdr.min_trans);
  assign block_sparse_s5 = !pd_lf_cs_s5.side.valid || (cfg_load_s5 ? sparse_active_s5 : sparse_local_s5);

  // Gear shifts
  logic [2*SHIFT_W-1:0] shifts_active_s5;
  logic [2*SHIFT_W-1:0] shifts_local_s5;
  logic [  SHIFT_W-1:0] kp_left_s5;
  logic [  SHIFT_W-1:0] ki_left_s5;

  assign shifts_active_s5 = gear_shifts(
      cfg_active_s5.cdr.kp, cfg_active_s5.cdr.ki, cfg_active_s5.cdr.acq_gear, seq_lane_ctrl.cdr_gear
  );
  assign shifts_local_s5 = gear_shifts(
      cfg_s6.cdr.kp, cfg_s6.cdr.ki, cfg_s6.cdr.acq_gear, seq_lane_ctrl.cdr_gear
  );
  assign {kp_left_s5, ki_left_s5} = cfg_load_s5 ? shifts_active_s5 : shifts_local_s5;

  // Loop hold: the sequencer's hold, or blocks still sampled at an eye-scan
  // offset on their way to s5
  logic [EYE_SETTLE_W-1:0] eye_settle_s6;
  logic loop_hold_s5;

  assign loop_hold_s5 = seq_lane_ctrl.cdr_hold || eye_settle_s6 != '0;

  // Proportional and integral steps
  logic p_hold_s5;
  logic freq_hold_s5;
  logic [PHASE_W-1:0] p_shifted_s5;
  logic [PHASE_W-1:0] p_step_s5;
  logic signed [STEP_W-1:0] i_step_s5;

  logic gear_freq_s5;
  logic gear_phase_s5;
  hrx_mode_e block_mode_s5;
  logic fd_nrz_s5;
  logic nrz_open_s5;
  logic slow_mode_s5;
  logic freq_open_s5;

  assign gear_freq_s5 = seq_lane_ctrl.cdr_gear == HRX_GEAR_FREQ;
  assign gear_phase_s5 = seq_lane_ctrl.cdr_gear == HRX_GEAR_PHASE;
  assign block_mode_s5 = cfg_load_s5 ? cfg_active_s5.mode : cfg_s6.mode;
  assign fd_nrz_s5 = block_mode_s5 == HRX_MODE_NRZ_26G;
  assign slow_mode_s5 = block_mode_s5 != HRX_MODE_PAM4_53G;

  assign p_hold_s5 = loop_hold_s5 || block_sparse_s5;
  assign freq_hold_s5 = loop_hold_s5 || seq_lane_ctrl.cdr_freq_hold;

  // NRZ frequency acquisition runs with the proportional and integral paths
  // open, so the phase slips at exactly the frequency error the detector
  // measures. Where one lobe of the S-curve is much weaker than the other, the
  // integral path follows the stronger lobe while the phase slips or a kick
  // is pulled in, and runs freq to a rail. FREQ therefore keeps it open at
  // 26.5625 GBd, and below 144 symbols in pam4_53g too, where the tap preset
  // leaves the short reach such a curve.
  assign nrz_open_s5 = gear_freq_s5 && fd_nrz_s5;
  assign freq_open_s5 = gear_freq_s5 && (slow_mode_s5 || FREQ_OPEN_FAST);

  // Near the quantization alone the detector is a bang-bang detector within
  // 0.01 UI of lock, so in TRACK the bound sets the loop's step and with it
  // the limit cycle. The 26.5625 GBd modes need the full step for the jitter.
  logic gear_track_s5;
  logic track_bound_s5;
  logic total_high_s5;
  logic total_low_s5;
  logic signed [HRX_PD_W-1:0] track_error_s5;
  logic signed [HRX_PD_W-1:0] filter_error_s5;

  assign gear_track_s5 = !gear_freq_s5 && !gear_phase_s5;
  assign track_bound_s5 = gear_track_s5 && !slow_mode_s5;
  assign total_high_s5 = pd_total_s5 > TRACK_BOUND;
  assign total_low_s5 = pd_total_s5 < -TRACK_BOUND;
  assign track_error_s5 = total_high_s5 ? TRACK_BOUND : total_low_s5 ? -TRACK_BOUND : pd_total_s5;

  // Bound lift on a long one-signed run. The bounded paths hold only about
  // 27 ppm and follow 0.1 ppm per block at 144 symbols, so a frequency step
  // takes the plain error while every block stays beyond the bound in the
  // run's sign. Sparse blocks leave the run as it is.
  logic [LIFT_RUN_W-1:0] lift_run_s6;
  logic [LIFT_RUN_W-1:0] lift_run_next_s5;
  logic lift_sign_s6;
  logic lift_clear_s5;
  logic lift_enable_s5;
  logic lift_extend_s5;
  logic track_lift_s5;

  assign lift_clear_s5 = !track_bound_s5 || loop_hold_s5;
  assign lift_enable_s5 = lift_clear_s5 || !block_sparse_s5;
  assign lift_extend_s5 = lift_run_s6 != '0 && (lift_sign_s6 ? total_low_s5 : total_high_s5);
  assign track_lift_s5 = track_bound_s5 && lift_run_s6 == LIFT_RUN && lift_extend_s5;

  assign lift_run_next_s5 = lift_clear_s5 ? '0 :
      lift_extend_s5 ? ((lift_run_s6 == LIFT_RUN) ? LIFT_RUN : lift_run_s6 + 1'b1) :
      (total_high_s5 || total_low_s5) ? LIFT_RUN_W'(1) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lift_run_s6  <= '0;
      lift_sign_s6 <= 1'b0;
    end else if (lift_enable_s5) begin
      lift_run_s6  <= lift_run_next_s5;
      lift_sign_s6 <= total_low_s5;
    end
  end

  assign filter_error_s5 = (track_bound_s5 && !track_lift_s5) ? track_error_s5 : pd_total_s5;

  // Tracking lead at 26.5625 GBd. The proportional path takes
  // LEAD_HIGH * e - (LEAD_HIGH - LEAD_LOW) * mean, where mean follows e with a
  // time constant of 2^LEAD_SHIFT blocks, limited to +/-LEAD_LIMIT. The gain
  // is 2 above the corner and 1 below it, so a frequency step is held as
  // before, and the limit keeps the bang-bang step of a steep S-curve near its
  // plain size. The integral path keeps the plain error.
  logic gear_lead_s5;
  logic lead_clear_s5;
  logic lead_enable_s5;
  logic signed [LEAD_W-1:0] lead_mean_s6;
  logic signed [LEAD_W-1:0] lead_mean_decay_s5;
  logic signed [LEAD_W-1:0] lead_mean_sum_s5;
  logic signed [LEAD_W-1:0] lead_mean_next_s5;
  logic signed [LEAD_SCALED_W-1:0] lead_sum_s5;
  logic signed [LEAD_SCALED_W-1:0] lead_error_s5;

  // Bits below the step and above the phase are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [LEAD_SCALED_W+PHASE_FRAC-1:0] lead_shifted_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic signed [LEAD_SCALED_W-1:0] LEAD_MAX = LEAD_SCALED_W'(LEAD_LIMIT <<< LEAD_SHIFT);

  assign gear_lead_s5 = gear_track_s5 && slow_mode_s5 && LEAD_BUILT;
  assign lead_clear_s5 = !gear_lead_s5 || loop_hold_s5;
  assign lead_enable_s5 = lead_clear_s5 || !block_sparse_s5;

  // The decay is kept apart from the select, because an unsigned '0 in the
  // select would turn the arithmetic shift into a logical one
  assign lead_mean_decay_s5 = lead_mean_s6 >>> LEAD_SHIFT;
  assign lead_mean_sum_s5 = lead_mean_s6 + LEAD_W'(pd_total_s5) - lead_mean_decay_s5;
  assign lead_mean_next_s5 = lead_clear_s5 ? '0 : lead_mean_sum_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_mean_s6 <= '0;
    end else if (lead_enable_s5) begin
      lead_mean_s6 <= lead_mean_next_s5;
    end
  end

  // Scaled by 2^LEAD_SHIFT, so the step stays exact down to the phase LSB
  assign lead_sum_s5 = LEAD_SCALED_W'(LEAD_HIGH) * (LEAD_SCALED_W'(pd_total_s5) <<< LEAD_SHIFT) -
      LEAD_SCALED_W'(LEAD_HIGH - LEAD_LOW) * LEAD_SCALED_W'(lead_mean_s6);
  assign lead_error_s5 = (lead_sum_s5 > LEAD_MAX) ? LEAD_MAX :
      (lead_sum_s5 < -LEAD_MAX) ? -LEAD_MAX : lead_sum_s5;
  assign lead_shifted_s5 = (LEAD_SCALED_W + PHASE_FRAC)'(lead_error_s5) <<< kp_left_s5;

  // Only the bits the phase keeps modulo 2^27 are formed
  assign p_shifted_s5 = gear_lead_s5 ? lead_shifted_s5[LEAD_SHIFT+:PHASE_W] :
      PHASE_W'(STEP_W'(filter_error_s5) <<< kp_left_s5);
  assign p_step_s5 = (p_hold_s5 || nrz_open_s5) ? '0 : p_shifted_s5;
  assign i_step_s5 = freq_open_s5 ? '0 : STEP_W'(filter_error_s5) <<< ki_left_s5;

  // Frequency detector
  hrx_lf_fd_t lf_fd_block_s5;
  logic signed [HRX_FREQ_W-1:0] freq_s6;
  logic signed [HRX_FREQ_W-1:0] fd_lf_step_s6;
  logic fd_lf_kick_s6;
  logic fd_lf_lobe_s5;

  assign lf_fd_block_s5 = '{
          error: pd_total_s5,
          count: pd_count_s5,
          block_hold: p_hold_s5,
          loop_hold: loop_hold_s5,
          gear_freq: gear_freq_s5,
          gear_phase: gear_phase_s5,
          nrz: fd_nrz_s5,
          slow: slow_mode_s5
      };

  hrx_lf_fd #(
      .SYMBOLS(SYMBOLS),
      .PHASE_FRAC(PHASE_FRAC)
  ) u_fd (
      .clk(clk),
      .rst_n(rst_n),
      .lf_fd_block_s5(lf_fd_block_s5),
      .lf_fd_freq_s6(freq_s6),
      .fd_lf_step_s6(fd_lf_step_s6),
      .fd_lf_kick_s6(fd_lf_kick_s6),
      .fd_lf_lobe_s5(fd_lf_lobe_s5)
  );

  logic signed [STEP_W-1:0] f_step_s5;
  logic [PHASE_W-1:0] k_step_s5;
  logic phase_steps_s5;

  // At 144 symbols pam4_53g keeps the detector's steps through PHASE and the
  // adaptation steps, so a residue that a weak lobe cannot hold is stepped in
  // instead of left to the integral path, which follows the lobes' mean while
  // the phase slips. The kick stays in FREQ.
  assign phase_steps_s5 = gear_phase_s5 && !slow_mode_s5 && !FREQ_OPEN_FAST;
  assign f_step_s5 = (gear_freq_s5 || phase_steps_s5) ? STEP_W'(fd_lf_step_s6) : '0;
  assign k_step_s5 = (gear_freq_s5 && fd_lf_kick_s6 && !loop_hold_s5) ?
      PHASE_W'(1) << (slow_mode_s5 ? FD_KICK_SLOW_SHIFT : FD_KICK_SHIFT) : '0;

  // Phase accumulator and frequency integrator
  logic [PHASE_W-1:0] phase_s6;
  logic [PHASE_W-1:0] phase_next_s5;
  logic signed [HRX_FREQ_W-1:0] freq_next_s5;
  logic [PHASE_W-1:0] phase_base_s5;
  logic signed [FREQ_SUM_W-1:0] freq_sum_s5;
  logic signed [FREQ_SUM_W-1:0] freq_detector_sum_s5;
  logic signed [FREQ_SUM_W-1:0] freq_chosen_s5;

  assign phase_base_s5 = phase_s6 + PHASE_W'(freq_s6) + k_step_s5;

  // A timeout also turns the phase by half a UI, so the next climb cannot
  // start where the failed one ended. Half a UI from anywhere in the dead
  // zone lies in a lobe, and from a lock point in the dead zone, which the
  // kick leaves. The loop is held then, so only the top bit flips.
  assign phase_next_s5 = (phase_base_s5 + p_step_s5) ^
      {seq_lane_ctrl.cdr_freq_clear, {(PHASE_W - 1) {1'b0}}};
  assign freq_sum_s5   = FREQ_SUM_W'(freq_s6) + FREQ_SUM_W'(f_step_s5) + FREQ_SUM_W'(i_step_s5);
  assign freq_detector_sum_s5 = FREQ_SUM_W'(freq_s6) + FREQ_SUM_W'(f_step_s5);

  // Phase acquisition integrates only blocks near a crossing in NRZ, and in
  // every mode below 144 symbols, where FREQ leaves up to about 240 ppm on
  // the proportional path and PHASE can open inside a slip. A lobe that
  // pulls the phase in or slips past would otherwise gather the mean of
  // unequal lobes, and freq would run to its rail. The hold ends when the
  // levels start to adapt. Held on, it would leave the residue of FREQ in
  // freq for the proportional path to carry with the phase in a lobe, and
  // the taps and targets would adapt around that phase.
  logic integral_lobe_hold_s5;

  assign integral_lobe_hold_s5 = seq_lane_ctrl.cdr_gear == HRX_GEAR_PHASE &&
      !seq_lane_ctrl.lvl_adapt && (fd_nrz_s5 || FREQ_OPEN_FAST) && fd_lf_lobe_s5;

  // A sparse block drops the integral step but never the detector's step,
  // because an NRZ block at 16 symbols is sparse about 40 % of the time and
  // dropped steps upset the slip-rate rule. The sparse test and the lobe hold
  // select last.
  assign freq_chosen_s5 = (block_sparse_s5 || integral_lobe_hold_s5) ? freq_detector_sum_s5 :
      freq_sum_s5;

  logic freq_clear_s5;

  assign freq_clear_s5 = seq_lane_ctrl.cdr_freq_clear;

  always_comb begin
    if (freq_clear_s5) begin
      freq_next_s5 = '0;
    end else if (freq_hold_s5) begin
      freq_next_s5 = freq_s6;
    end else if (freq_chosen_s5 > FREQ_SUM_W'(FREQ_MAX)) begin
      freq_next_s5 = FREQ_MAX;
    end else if (freq_chosen_s5 < FREQ_SUM_W'(FREQ_MIN)) begin
      freq_next_s5 = FREQ_MIN;
    end else begin
      freq_next_s5 = HRX_FREQ_W'(freq_chosen_s5);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_s6 <= '0;
      freq_s6  <= '0;
    end else begin
      phase_s6 <= phase_next_s5;
      freq_s6  <= freq_next_s5;
    end
  end

  // Sparse hang-over
  logic [SPARSE_HANG_W-1:0] sparse_hang_s6;
  logic [SPARSE_HANG_W-1:0] sparse_hang_next_s5;

  assign sparse_hang_next_s5 = block_sparse_s5 ? SPARSE_HANG :
      (sparse_hang_s6 != '0) ? sparse_hang_s6 - 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sparse_hang_s6 <= '0;
      lf_lvl_sparse  <= 1'b0;
    end else begin
      sparse_hang_s6 <= sparse_hang_next_s5;
      lf_lvl_sparse  <= sparse_hang_next_s5 != '0;
    end
  end

  // Code generator
  function automatic logic signed [HRX_PI_W:0] clamp_step(input logic signed [HRX_PI_W:0] diff,
                                                         input logic [SLEW_W-1:0] limit);
    logic signed [HRX_PI_W:0] bound;

    bound = (HRX_PI_W + 1)'(limit);
    if (diff > bound) return bound;
    if (diff < -bound) return -bound;
    return diff;
  endfunction

  hrx_pi_t pi_track_s7;
  logic signed [HRX_PI_W-1:0] pi_applied_s7;
  logic [SLEW_W-1:0] pi_slew_s6;
  logic signed [HRX_PI_W-1:0] pi_goal_s6;

  logic signed [HRX_PI_W:0] pi_offset_diff_s6;

  assign pi_slew_s6 = cfg_s6.cdr.slew;
  assign pi_goal_s6 = seq_lane_ctrl.eye_active ? cfg_s6.pi_offset : '0;
  assign pi_offset_diff_s6 = (HRX_PI_W + 1)'(pi_goal_s6) - (HRX_PI_W + 1)'(pi_applied_s7);

  // Tracking step, the short way round modulo 128
  logic signed [HRX_PI_W-1:0] pi_track_diff_s6;
  logic [SLEW_W-1:0] pi_track_limit_s6;
  logic signed [HRX_PI_W:0] pi_track_step_s6;

  assign pi_track_diff_s6 = phase_s6[PHASE_W-1-:HRX_PI_W] - pi_track_s7;

  // One code of the slew is kept back for a pending offset, so the offset
  // still returns when tracking alone would take the whole slew
  assign pi_track_limit_s6 = (pi_offset_diff_s6 != '0 && pi_slew_s6 != '0) ? pi_slew_s6 - 1'b1 :
      pi_slew_s6;
  assign pi_track_step_s6 = clamp_step((HRX_PI_W + 1)'(pi_track_diff_s6), pi_track_limit_s6);

  // Offset step from the slew that tracking left over
  logic [SLEW_W-1:0] pi_track_size_s6;
  logic [SLEW_W-1:0] pi_room_s6;
  logic signed [HRX_PI_W:0] pi_offset_step_s6;

  // The top bit is read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [HRX_PI_W:0] pi_applied_next_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pi_track_size_s6 = SLEW_W'(pi_track_step_s6 < 0 ? -pi_track_step_s6 : pi_track_step_s6);
  assign pi_room_s6 = pi_slew_s6 - pi_track_size_s6;
  assign pi_offset_step_s6 = clamp_step(pi_offset_diff_s6, pi_room_s6);
  assign pi_applied_next_s6 = (HRX_PI_W + 1)'(pi_applied_s7) + pi_offset_step_s6;

  // The offset never leaves -64 to 63 because it only moves towards a goal
  // in that range, so dropping the top bit is exact
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi_track_s7 <= '0;
      pi_applied_s7 <= '0;
      pi_code <= '0;
    end else begin
      pi_track_s7 <= pi_track_s7 + HRX_PI_W'(pi_track_step_s6);
      pi_applied_s7 <= HRX_PI_W'(pi_applied_next_s6);
      pi_code <= pi_code + HRX_PI_W'(pi_track_step_s6 + pi_offset_step_s6);
    end
  end

  // Post-burst settle count
  logic [EYE_SETTLE_W-1:0] eye_settle_next_s6;
  logic eye_hold_next_s6;

  assign eye_settle_next_s6 = (pi_applied_s7 != '0) ? EYE_SETTLE :
      (eye_settle_s6 != '0) ? eye_settle_s6 - 1'b1 : '0;

  // The sequencer waits on this before a burst. It includes the offset
  // itself, because in the first cycle after a short burst the settle count
  // has not been loaded yet.
  assign eye_hold_next_s6 = HRX_PI_W'(pi_applied_next_s6) != '0 || eye_settle_next_s6 != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_settle_s6 <= '0;
      lf_seq_eye_hold_s7 <= 1'b0;
      lf_out_eye_offset_s7 <= 1'b0;
    end else begin
      eye_settle_s6 <= eye_settle_next_s6;
      lf_seq_eye_hold_s7 <= eye_hold_next_s6;
      lf_out_eye_offset_s7 <= HRX_PI_W'(pi_applied_next_s6) != '0;
    end
  end

  // Readout window
  logic signed [HRX_PPM_W-1:0] ppm_lf_readout_s8;

  hrx_lf_ppm #(
      .SYMBOLS(SYMBOLS)
  ) u_ppm (
      .clk(clk),
      .rst_n(rst_n),
      .seq_ppm_lock_s6(seq_lane_ctrl.lock),
      .lf_ppm_freq_s6(freq_s6),
      .ppm_lf_readout_s8(ppm_lf_readout_s8)
  );

  assign lf_csr_status = '{
          pi_code: pi_code,
          freq: freq_s6,
          ppm: ppm_lf_readout_s8,
          sparse: lf_lvl_sparse
      };

`ifdef FORMAL
  // Yosys takes the slew property only as an immediate assertion, so we keep
  // last cycle's code and slew here and compare in every cycle out of reset.
  logic formal_past_valid;
  hrx_pi_t formal_past_code;
  logic [$bits(cfg_s6.cdr.slew)-1:0] formal_past_slew;
  logic signed [HRX_PI_W-1:0] formal_move;
  logic [HRX_PI_W:0] formal_move_size;

  initial formal_past_valid = 1'b0;

  always_ff @(posedge clk) begin
    formal_past_valid <= rst_n;
    formal_past_code  <= pi_code;
    formal_past_slew  <= cfg_s6.cdr.slew;
  end

  assign formal_move = pi_code - formal_past_code;
  assign formal_move_size = formal_move < 0 ? -(HRX_PI_W + 1)'(formal_move) : (HRX_PI_W + 1)'(formal_move);

  always_comb begin
    if (formal_past_valid && rst_n) begin
      assert (formal_move_size <= (HRX_PI_W + 1)'(formal_past_slew));
    end
  end
`endif

endmodule
