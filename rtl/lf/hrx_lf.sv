// Clock-recovery loop filter and PI code generator.
// The filter stage finishes the detector's carry-save sum and feeds it through
// a proportional path and a saturating frequency integrator into a phase
// accumulator. In the FREQ gear a rotational frequency detector watches the
// detector's lobes and steps the integrator on each slip, by their order in
// PAM4 (with a kick out of the dead zone) and in NRZ by the slip rate, with a
// step sized from the length of the slipped UI and the loop itself open. At
// 26.5625 GBd only the detector moves the integrator in FREQ, and in NRZ the
// PHASE gear integrates only blocks near a crossing. The code stage keeps a
// tracking code that follows the accumulator's integer part the short way
// round and a linear eye-scan offset beside it, and pi_code is their sum
// modulo 128, moved by at most the programmed slew per cycle.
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

  // Frequency detector
  localparam int PAIR_W = HRX_PD_W + 1;
  localparam int PAIR_COUNT_W = HRX_PD_CNT_W + 1;
  localparam int FD_RUN_W = 4;
  localparam logic [FD_RUN_W-1:0] FD_RUN_MAX = {FD_RUN_W{1'b1}};
  localparam int FD_QUIET_W = 6;
  localparam logic [FD_QUIET_W-1:0] FD_QUIET_LAST = {FD_QUIET_W{1'b1}};
  // A step is about 27 ppm at any block size: half a code per block at 144
  // symbols, a sixteenth at 16
  localparam int FD_BLOCK_SHIFT = $clog2(144 / SYMBOLS + 1) - 1;
  localparam int FD_STEP_SHIFT = PHASE_FRAC - 1 - FD_BLOCK_SHIFT;
  // A kick from lock must land where the detector still pulls the phase
  // back. At 53.125 GBd that holds a quarter UI late on every reach, but at
  // 26.5625 GBd the short reach's late lobe ends near 0.22 UI, so the slow
  // modes kick by an eighth.
  localparam int FD_KICK_SHIFT = PHASE_W - 2;
  localparam int FD_KICK_SLOW_SHIFT = PHASE_W - 3;
  // A UI slipped in P blocks is a frequency error of 2^27 / P. The NRZ step is
  // 2^(26 - floor(log2 P)), between half and all of it, and never below the
  // PAM4 step, which is what a saturated period gives.
  localparam int FD_PERIOD_W = 8 + FD_BLOCK_SHIFT;
  localparam logic [FD_PERIOD_W-1:0] FD_PERIOD_MAX = {FD_PERIOD_W{1'b1}};
  localparam int FD_NRZ_LOG_MIN = 4;
  // A UI slipped in fewer blocks than this would be twice the range of freq,
  // so it is noise flickering the class at a crossing and is not counted
  localparam logic [FD_PERIOD_W-1:0] FD_NRZ_PERIOD_MIN = FD_PERIOD_W'(8 << FD_BLOCK_SHIFT);
  localparam int FD_NRZ_SHIFT_TOP = PHASE_W - 1;
  // The detector's steps keep freq within the offset range of +/-200 ppm
  // plus a margin of 100 ppm, in freq LSBs of 2^-PHASE_W UI per block
  localparam longint FD_FREQ_BOUND_PPM = 300;
  localparam logic signed [HRX_FREQ_W-1:0] FD_FREQ_BOUND = HRX_FREQ_W'(
      (FD_FREQ_BOUND_PPM * SYMBOLS * (longint'(1) << PHASE_W)) / 1000000);
  // The NRZ lobe side turns when the votes, which saturate at +/-2^B, reach
  // the new lobe's rail, so a class flickering at a crossing cannot fake a slip
  localparam int FD_VOTE_W = FD_BLOCK_SHIFT + 2;
  localparam logic signed [FD_VOTE_W-1:0] FD_VOTE_MAX = FD_VOTE_W'(1 << FD_BLOCK_SHIFT);
  // NRZ classes against a quarter of the PAM4 threshold, and against an
  // eighth where the side takes more than one vote, which rides out the
  // flicker that the lower threshold brings at a crossing
  localparam int FD_NRZ_CLASS_SHIFT = (FD_BLOCK_SHIFT > 0) ? 3 : 2;

  typedef enum logic [1:0] {
    FD_NONE  = 2'd0,
    FD_EARLY = 2'd1,
    FD_LATE  = 2'd2
  } fd_lobe_e;

  // One code per block is 1e6 / (128 * SYMBOLS) ppm. The readout counts
  // sixteenths of a ppm, so it is freq * 2e6 / SYMBOLS / 2^24.
  localparam int PPM_SHIFT = 24;
  localparam int PPM_SCALE = (2000000 + SYMBOLS / 2) / SYMBOLS;
  localparam int PPM_SCALE_W = $clog2(PPM_SCALE + 1) + 1;
  localparam int PPM_PRODUCT_W = (HRX_FREQ_W + PPM_SCALE_W > PPM_SHIFT + HRX_PPM_W) ?
      HRX_FREQ_W + PPM_SCALE_W : PPM_SHIFT + HRX_PPM_W + 1;
  localparam logic signed [HRX_PPM_W-1:0] PPM_MAX = {1'b0, {(HRX_PPM_W - 1) {1'b1}}};
  localparam logic signed [HRX_PPM_W-1:0] PPM_MIN = {1'b1, {(HRX_PPM_W - 1) {1'b0}}};
  // The readout averages freq over a window of 2^(10 + B) locked blocks, about
  // 140,000 UI in either build, which holds the 0.2 UIpp of jitter in the
  // operating conditions to about 1.5 ppm
  localparam int PPM_WINDOW_SHIFT = 10 + FD_BLOCK_SHIFT;
  localparam int PPM_SUM_W = HRX_FREQ_W + PPM_WINDOW_SHIFT;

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
  hrx_mode_e block_mode_s5;
  logic fd_nrz_s5;
  logic nrz_open_s5;
  logic slow_mode_s5;
  logic freq_open_s5;

  assign gear_freq_s5 = seq_lane_ctrl.cdr_gear == HRX_GEAR_FREQ;
  assign block_mode_s5 = cfg_load_s5 ? cfg_active_s5.mode : cfg_s6.mode;
  assign fd_nrz_s5 = block_mode_s5 == HRX_MODE_NRZ_26G;
  assign slow_mode_s5 = block_mode_s5 != HRX_MODE_PAM4_53G;

  assign p_hold_s5 = loop_hold_s5 || block_sparse_s5;
  assign freq_hold_s5 = loop_hold_s5 || seq_lane_ctrl.cdr_freq_hold;

  // NRZ frequency acquisition runs with the proportional and integral paths
  // open, so the phase slips at exactly the frequency error the detector
  // measures. At 26.5625 GBd the S-curve's lobes are unequal, and while the
  // phase slips the integral path would follow their mean and run freq to a
  // rail, so FREQ keeps it open in pam4_26g as well.
  assign nrz_open_s5 = gear_freq_s5 && fd_nrz_s5;
  assign freq_open_s5 = gear_freq_s5 && slow_mode_s5;

  // Only the bits the phase keeps modulo 2^27 are formed
  assign p_shifted_s5 = PHASE_W'(STEP_W'(pd_total_s5) <<< kp_left_s5);
  assign p_step_s5 = (p_hold_s5 || nrz_open_s5) ? '0 : p_shifted_s5;
  assign i_step_s5 = freq_open_s5 ? '0 : STEP_W'(pd_total_s5) <<< ki_left_s5;

  // Frequency detector: lobe class of the last two blocks
  logic signed [HRX_PD_W-1:0] fd_error_s5;
  logic [HRX_PD_CNT_W-1:0] fd_count_s5;
  logic signed [HRX_PD_W-1:0] fd_error_s6;
  logic [HRX_PD_CNT_W-1:0] fd_count_s6;
  logic signed [PAIR_W-1:0] fd_pair_s5;
  logic signed [PAIR_W:0] fd_pair_count_s5;
  fd_lobe_e fd_class_s5;

  // The NRZ S-curve has no dead zone to tell the lock crossing from the wrap,
  // so NRZ steers by the slip rate instead and never kicks.
  logic fd_enable_s5;

  assign fd_enable_s5 = gear_freq_s5 && !fd_nrz_s5;
  assign fd_error_s5 = p_hold_s5 ? '0 : pd_total_s5;
  assign fd_count_s5 = p_hold_s5 ? '0 : pd_count_s5;
  assign fd_pair_s5 = PAIR_W'(fd_error_s5) + PAIR_W'(fd_error_s6);
  logic [PAIR_COUNT_W-1:0] fd_count_sum_s5;

  // NRZ has no dead zone to reject, so a fraction of the PAM4 threshold
  // finds its weaker lobe. Until the levels adapt the outer targets sit 4 %
  // above the compressed outer levels, and with FFE_PRE1 at 0 on the short
  // channel the late lobe then stays near a quarter per kept term.
  assign fd_count_sum_s5 = PAIR_COUNT_W'(fd_count_s5) + PAIR_COUNT_W'(fd_count_s6);
  assign fd_pair_count_s5 = fd_nrz_s5 ? (PAIR_W + 1)'(fd_count_sum_s5 >> FD_NRZ_CLASS_SHIFT) :
      (PAIR_W + 1)'(fd_count_sum_s5);

  always_comb begin
    if ((PAIR_W + 1)'(fd_pair_s5) > fd_pair_count_s5) begin
      fd_class_s5 = FD_EARLY;
    end else if ((PAIR_W + 1)'(fd_pair_s5) < -fd_pair_count_s5) begin
      fd_class_s5 = FD_LATE;
    end else begin
      fd_class_s5 = FD_NONE;
    end
  end

  // Slip test: a change of lobe within the span of the lobe before it. At
  // 26.5625 GBd the lock crossing can outlast the late lobe, so a change whose
  // gap is shorter than the one before the last change counts as well,
  // because every slipped UI alternates the lock crossing with the wider
  // dead zone.
  fd_lobe_e fd_lobe_s6;
  logic [FD_RUN_W-1:0] fd_span_s6;
  logic [FD_RUN_W-1:0] fd_gap_s6;
  logic [FD_RUN_W-1:0] fd_last_gap_s6;
  logic [FD_RUN_W-1:0] fd_last_gap_next_s5;
  logic [FD_RUN_W-1:0] fd_span_next_s5;
  logic [FD_RUN_W-1:0] fd_gap_next_s5;
  logic [FD_RUN_W:0] fd_span_sum_s5;
  logic fd_lobe_seen_s5;
  logic fd_change_s5;
  logic fd_slip_s5;

  assign fd_lobe_seen_s5 = fd_class_s5 != FD_NONE;
  assign fd_change_s5 = fd_lobe_seen_s5 && fd_lobe_s6 != FD_NONE && fd_class_s5 != fd_lobe_s6;
  assign fd_slip_s5 = fd_change_s5 &&
      (fd_gap_s6 < fd_span_s6 || (slow_mode_s5 && fd_gap_s6 < fd_last_gap_s6));
  assign fd_span_sum_s5 = (FD_RUN_W + 1)'(fd_span_s6) + (FD_RUN_W + 1)'(fd_gap_s6) + 1'b1;

  always_comb begin
    fd_span_next_s5 = fd_span_s6;
    fd_gap_next_s5  = (fd_gap_s6 == FD_RUN_MAX) ? fd_gap_s6 : fd_gap_s6 + 1'b1;
    if (fd_lobe_seen_s5) begin
      fd_gap_next_s5 = '0;
      if (fd_class_s5 != fd_lobe_s6) begin
        fd_span_next_s5 = FD_RUN_W'(1);
      end else if (fd_span_sum_s5 > (FD_RUN_W + 1)'(FD_RUN_MAX)) begin
        fd_span_next_s5 = FD_RUN_MAX;
      end else begin
        fd_span_next_s5 = FD_RUN_W'(fd_span_sum_s5);
      end
    end
  end

  // Frequency step and phase kick. Both are registered and act one cycle
  // later, which keeps the lobe test off the paths into freq and phase.
  logic signed [HRX_FREQ_W-1:0] fd_step_s6;
  logic signed [HRX_FREQ_W-1:0] fd_step_next_s5;
  logic fd_kick_s6;
  logic fd_kick_next_s5;
  logic [FD_QUIET_W-1:0] fd_quiet_s6;
  logic [FD_QUIET_W-1:0] fd_quiet_next_s5;

  // NRZ slip period: one step per slipped UI, reversed when the slips come
  // faster than the UI before
  logic fd_rise_s5;
  logic fd_entry_s5;
  logic fd_active_s5;
  logic fd_active_s6;
  logic fd_armed_s6;
  logic fd_armed_next_s5;
  logic fd_measured_s5;
  logic [FD_PERIOD_W-1:0] fd_period_s6;
  logic [FD_PERIOD_W-1:0] fd_period_next_s5;
  logic [FD_PERIOD_W-1:0] fd_last_period_s6;
  logic [FD_PERIOD_W-1:0] fd_last_period_next_s5;
  logic fd_down_s6;
  logic fd_down_next_s5;
  logic fd_down_rule_s5;
  logic fd_step_over_s5;
  logic fd_step_under_s5;
  logic signed [HRX_FREQ_W-1:0] freq_s6;
  logic fd_done_s6;
  logic fd_done_next_s5;
  logic fd_nrz_stepped_s5;

  // Lobe side by votes of the class
  logic signed [FD_VOTE_W-1:0] fd_vote_s6;
  logic signed [FD_VOTE_W-1:0] fd_vote_next_s5;
  fd_lobe_e fd_side_s6;
  fd_lobe_e fd_side_next_s5;
  logic fd_turn_s5;

  always_comb begin
    fd_vote_next_s5 = fd_vote_s6;
    if (fd_class_s5 == FD_EARLY && fd_vote_s6 != FD_VOTE_MAX) begin
      fd_vote_next_s5 = fd_vote_s6 + 1'b1;
    end else if (fd_class_s5 == FD_LATE && fd_vote_s6 != -FD_VOTE_MAX) begin
      fd_vote_next_s5 = fd_vote_s6 - 1'b1;
    end
  end

  assign fd_side_next_s5 = (fd_vote_next_s5 == FD_VOTE_MAX) ? FD_EARLY :
      (fd_vote_next_s5 == -FD_VOTE_MAX) ? FD_LATE : fd_side_s6;
  assign fd_turn_s5 = fd_side_s6 == FD_LATE && fd_side_next_s5 == FD_EARLY;

  // No step can more than double the error, so a UI slipped in under a
  // quarter of the last one is noise and is not counted either
  assign fd_rise_s5 = fd_turn_s5 && fd_period_s6 >= FD_NRZ_PERIOD_MIN &&
      {fd_period_s6, 2'b00} >= (FD_PERIOD_W + 2)'(fd_last_period_s6);

  // Starting an acquisition clears the period, its predecessor and the
  // direction. The sequencer's waiting states hold the loop in the FREQ gear,
  // so the start is the first unheld FREQ cycle. The first rise after it only
  // starts the count, because the blocks before it were no whole UI.
  assign fd_active_s5 = gear_freq_s5 && !loop_hold_s5;
  assign fd_entry_s5 = fd_active_s5 && !fd_active_s6;
  assign fd_measured_s5 = fd_rise_s5 && fd_armed_s6 && !fd_entry_s5;
  assign fd_armed_next_s5 = !fd_entry_s5 && (fd_armed_s6 || fd_rise_s5);
  assign fd_last_gap_next_s5 = fd_entry_s5 ? '0 : fd_change_s5 ? fd_gap_s6 : fd_last_gap_s6;

  // A full period without a rise means the error is below the smallest step,
  // so the NRZ steps end for the rest of the acquisition
  assign fd_done_next_s5 = !fd_entry_s5 && (fd_done_s6 || fd_period_s6 == FD_PERIOD_MAX);
  assign fd_nrz_stepped_s5 = fd_measured_s5 && !fd_done_s6 && fd_period_s6 != FD_PERIOD_MAX;

  always_comb begin
    if (fd_entry_s5) begin
      fd_period_next_s5 = '0;
      fd_last_period_next_s5 = '0;
      fd_down_rule_s5 = 1'b0;
    end else begin
      fd_period_next_s5 = fd_rise_s5 ? '0 : (fd_period_s6 == FD_PERIOD_MAX) ? fd_period_s6 :
          fd_period_s6 + 1'b1;
      fd_last_period_next_s5 = fd_measured_s5 ? fd_period_s6 : fd_last_period_s6;
      fd_down_rule_s5 = fd_down_s6 ^ (fd_measured_s5 && fd_period_s6 < fd_last_period_s6);
    end
  end

  // A step cut at the bound turns the NRZ direction back towards zero,
  // because freq beyond the offset range can only be too far out
  assign fd_down_next_s5 = fd_entry_s5 ? 1'b0 : fd_step_over_s5 ? 1'b1 :
      fd_step_under_s5 ? 1'b0 : fd_down_rule_s5;

  // floor(log2) of the slipped UI's length, at least FD_NRZ_LOG_MIN
  logic [$clog2(FD_PERIOD_W)-1:0] fd_period_log_s5;
  logic signed [HRX_FREQ_W-1:0] fd_nrz_step_s5;

  always_comb begin
    fd_period_log_s5 = $clog2(FD_PERIOD_W)'(FD_NRZ_LOG_MIN);
    for (int bit_index = FD_NRZ_LOG_MIN + 1; bit_index < FD_PERIOD_W; bit_index++) begin
      if (fd_period_s6[bit_index]) fd_period_log_s5 = $clog2(FD_PERIOD_W)'(bit_index);
    end
  end

  assign fd_nrz_step_s5 = HRX_FREQ_W'(1) << (FD_NRZ_SHIFT_TOP - int'(fd_period_log_s5));

  logic signed [HRX_FREQ_W-1:0] fd_step_rule_s5;
  logic signed [HRX_FREQ_W+1:0] fd_step_target_s5;

  always_comb begin
    if (fd_enable_s5 && fd_slip_s5) begin
      fd_step_rule_s5 = (fd_class_s5 == FD_EARLY) ? HRX_FREQ_W'(1) <<< FD_STEP_SHIFT :
          -(HRX_FREQ_W'(1) <<< FD_STEP_SHIFT);
    end else if (gear_freq_s5 && fd_nrz_s5 && fd_nrz_stepped_s5) begin
      fd_step_rule_s5 = fd_down_rule_s5 ? -fd_nrz_step_s5 : fd_nrz_step_s5;
    end else begin
      fd_step_rule_s5 = '0;
    end
  end

  // Step bound. Votes and slips that noise gives while the phase hardly moves
  // can otherwise step freq past the range where a UI still takes the blocks
  // the rules count, and FREQ could not bring it back.
  assign fd_step_target_s5 = (HRX_FREQ_W + 2)'(freq_s6) + (HRX_FREQ_W + 2)'(fd_step_rule_s5);
  assign fd_step_over_s5 = fd_step_rule_s5 > 0 &&
      fd_step_target_s5 > (HRX_FREQ_W + 2)'(FD_FREQ_BOUND);
  assign fd_step_under_s5 = fd_step_rule_s5 < 0 &&
      fd_step_target_s5 < -(HRX_FREQ_W + 2)'(FD_FREQ_BOUND);

  always_comb begin
    if (fd_step_over_s5) begin
      fd_step_next_s5 = (freq_s6 < FD_FREQ_BOUND) ? FD_FREQ_BOUND - freq_s6 : '0;
    end else if (fd_step_under_s5) begin
      fd_step_next_s5 = (freq_s6 > -FD_FREQ_BOUND) ? -FD_FREQ_BOUND - freq_s6 : '0;
    end else begin
      fd_step_next_s5 = fd_step_rule_s5;
    end
  end

  // Dead-zone test. At 16 symbols about one block in ten of the dead zone
  // classes as a lobe on noise alone, so 64 quiet blocks in a row hardly ever
  // come and the phase can rest on a false zero there. Below 144 symbols the
  // quiet count therefore restarts only on a lobe in the sum of 2^(B+1)
  // blocks, which holds about as many terms as the pair at 144 symbols.
  localparam bit FD_ZONE_SUMMED = FD_BLOCK_SHIFT > 0;
  localparam int FD_ZONE_SHIFT = FD_BLOCK_SHIFT + 1;
  localparam int FD_ZONE_ERROR_W = HRX_PD_W + FD_ZONE_SHIFT;
  localparam int FD_ZONE_COUNT_W = HRX_PD_CNT_W + FD_ZONE_SHIFT;

  logic signed [FD_ZONE_ERROR_W-1:0] fd_zone_error_s6;
  logic signed [FD_ZONE_ERROR_W-1:0] fd_zone_error_next_s5;
  logic [FD_ZONE_COUNT_W-1:0] fd_zone_count_s6;
  logic [FD_ZONE_COUNT_W-1:0] fd_zone_count_next_s5;
  logic [FD_ZONE_SHIFT-1:0] fd_zone_index_s6;
  logic signed [FD_ZONE_ERROR_W:0] fd_zone_bound_s5;
  logic fd_zone_end_s5;
  logic fd_zone_lobe_s5;
  logic fd_quiet_lobe_s5;

  assign fd_zone_error_next_s5 = fd_zone_error_s6 + FD_ZONE_ERROR_W'(fd_error_s5);
  assign fd_zone_count_next_s5 = fd_zone_count_s6 + FD_ZONE_COUNT_W'(fd_count_s5);
  assign fd_zone_bound_s5 = (FD_ZONE_ERROR_W + 1)'(fd_zone_count_next_s5);
  assign fd_zone_end_s5 = &fd_zone_index_s6;
  assign fd_zone_lobe_s5 = fd_zone_end_s5 &&
      ((FD_ZONE_ERROR_W + 1)'(fd_zone_error_next_s5) > fd_zone_bound_s5 ||
       (FD_ZONE_ERROR_W + 1)'(fd_zone_error_next_s5) < -fd_zone_bound_s5);
  assign fd_quiet_lobe_s5 = FD_ZONE_SUMMED ? fd_zone_lobe_s5 : fd_lobe_seen_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_zone_error_s6 <= '0;
      fd_zone_count_s6 <= '0;
      fd_zone_index_s6 <= '0;
    end else begin
      fd_zone_error_s6 <= fd_zone_end_s5 ? '0 : fd_zone_error_next_s5;
      fd_zone_count_s6 <= fd_zone_end_s5 ? '0 : fd_zone_count_next_s5;
      fd_zone_index_s6 <= fd_zone_index_s6 + 1'b1;
    end
  end

  // Below 144 symbols an acquisition kicks at most four times. That leaves
  // the dead zone in every mode, and further kicks come only from a zero
  // with a lobe beside it. Each of those drags the closed integral path
  // through a pull-in, and every 64 blocks they ran freq to its rail on the
  // short channel from the tap preset, whose detector zero lies near -0.3 UI.
  localparam int FD_KICKS_W = 3;
  localparam logic [FD_KICKS_W-1:0] FD_KICK_BUDGET = FD_KICKS_W'(4);

  logic [FD_KICKS_W-1:0] fd_kicks_s6;
  logic fd_kicks_spent_s5;

  assign fd_kicks_spent_s5 = FD_ZONE_SUMMED && fd_kicks_s6 == FD_KICK_BUDGET;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_kicks_s6 <= '0;
    end else if (fd_entry_s5) begin
      fd_kicks_s6 <= '0;
    end else if (fd_kick_next_s5 && !fd_kicks_spent_s5) begin
      fd_kicks_s6 <= fd_kicks_s6 + 1'b1;
    end
  end

  assign fd_kick_next_s5 = fd_enable_s5 && !loop_hold_s5 && !fd_quiet_lobe_s5 &&
      fd_quiet_s6 == FD_QUIET_LAST && !fd_kicks_spent_s5;
  assign fd_quiet_next_s5 = (fd_quiet_lobe_s5 || loop_hold_s5 || !gear_freq_s5) ? '0 :
      fd_quiet_s6 + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_error_s6 <= '0;
      fd_count_s6 <= '0;
      fd_lobe_s6 <= FD_NONE;
      fd_span_s6 <= '0;
      fd_gap_s6 <= FD_RUN_MAX;
      fd_last_gap_s6 <= '0;
      fd_quiet_s6 <= '0;
      fd_step_s6 <= '0;
      fd_kick_s6 <= 1'b0;
      fd_period_s6 <= '0;
      fd_last_period_s6 <= '0;
      fd_down_s6 <= 1'b0;
      fd_active_s6 <= 1'b0;
      fd_armed_s6 <= 1'b0;
      fd_vote_s6 <= '0;
      fd_side_s6 <= FD_NONE;
      fd_done_s6 <= 1'b0;
    end else begin
      fd_error_s6 <= fd_error_s5;
      fd_count_s6 <= fd_count_s5;
      if (fd_lobe_seen_s5) begin
        fd_lobe_s6 <= fd_class_s5;
      end
      fd_span_s6 <= fd_span_next_s5;
      fd_gap_s6 <= fd_gap_next_s5;
      fd_last_gap_s6 <= fd_last_gap_next_s5;
      fd_quiet_s6 <= fd_quiet_next_s5;
      fd_step_s6 <= fd_step_next_s5;
      fd_kick_s6 <= fd_kick_next_s5;
      fd_period_s6 <= fd_period_next_s5;
      fd_last_period_s6 <= fd_last_period_next_s5;
      fd_down_s6 <= fd_down_next_s5;
      fd_active_s6 <= fd_active_s5;
      fd_armed_s6 <= fd_armed_next_s5;
      fd_vote_s6 <= fd_vote_next_s5;
      fd_side_s6 <= fd_side_next_s5;
      fd_done_s6 <= fd_done_next_s5;
    end
  end

  logic signed [STEP_W-1:0] f_step_s5;
  logic [PHASE_W-1:0] k_step_s5;

  assign f_step_s5 = gear_freq_s5 ? STEP_W'(fd_step_s6) : '0;
  assign k_step_s5 = (gear_freq_s5 && fd_kick_s6 && !loop_hold_s5) ?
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

  // NRZ phase acquisition integrates only blocks near a crossing. While a
  // lobe pulls the phase in, the strong early lobe would gather more than the
  // weak late lobe can hold, and the phase would slip on with freq running
  // to its rail.
  logic integral_lobe_hold_s5;

  assign integral_lobe_hold_s5 = seq_lane_ctrl.cdr_gear == HRX_GEAR_PHASE && fd_nrz_s5 &&
      fd_lobe_seen_s5;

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
    end else begin
      eye_settle_s6 <= eye_settle_next_s6;
      lf_seq_eye_hold_s7 <= eye_hold_next_s6;
    end
  end

  // Readout window
  logic lock_s6;
  logic [PPM_WINDOW_SHIFT-1:0] ppm_count_s7;
  logic [PPM_WINDOW_SHIFT-1:0] ppm_count_next_s6;
  logic signed [PPM_SUM_W-1:0] ppm_sum_s7;
  logic signed [PPM_SUM_W-1:0] ppm_sum_next_s6;
  logic signed [PPM_SUM_W-1:0] ppm_total_s6;
  logic signed [HRX_FREQ_W-1:0] ppm_mean_s7;
  logic ppm_window_end_s6;
  logic ppm_mean_en_s6;
  logic ppm_averaged_s7;
  logic ppm_settled_s7;
  logic ppm_settled_en_s6;

  assign lock_s6 = seq_lane_ctrl.lock;
  assign ppm_total_s6 = ppm_sum_s7 + PPM_SUM_W'(freq_s6);
  assign ppm_window_end_s6 = lock_s6 && ppm_count_s7 == {PPM_WINDOW_SHIFT{1'b1}};

  // The first window after lock rises is dropped, because the lock point
  // and the integrator are still settling then. In nrz_26g at 16 symbols its
  // mean was up to 2.1 ppm off where the next one was within 0.44 ppm.
  assign ppm_settled_en_s6 = !lock_s6 || ppm_window_end_s6;
  assign ppm_mean_en_s6 = ppm_window_end_s6 && ppm_settled_s7;

  // A window that lock leaves is dropped
  assign ppm_count_next_s6 = lock_s6 ? ppm_count_s7 + 1'b1 : '0;
  assign ppm_sum_next_s6 = (lock_s6 && !ppm_window_end_s6) ? ppm_total_s6 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ppm_count_s7 <= '0;
      ppm_sum_s7   <= '0;
    end else begin
      ppm_count_s7 <= ppm_count_next_s6;
      ppm_sum_s7   <= ppm_sum_next_s6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ppm_settled_s7 <= 1'b0;
    end else if (ppm_settled_en_s6) begin
      ppm_settled_s7 <= lock_s6;
    end
  end

  // The mean is floored, a bias below one LSB of freq
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ppm_mean_s7 <= '0;
      ppm_averaged_s7 <= 1'b0;
    end else if (ppm_mean_en_s6) begin
      ppm_mean_s7 <= HRX_FREQ_W'(ppm_total_s6 >>> PPM_WINDOW_SHIFT);
      ppm_averaged_s7 <= 1'b1;
    end
  end

  // Status
  // Until the first mean after reset the readout follows freq itself.
  // The fraction below the readout LSB is dropped after rounding.
  logic signed [HRX_FREQ_W-1:0] ppm_source_s7;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PPM_PRODUCT_W-1:0] ppm_product_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [PPM_PRODUCT_W-PPM_SHIFT-1:0] ppm_rounded_s7;
  logic signed [HRX_PPM_W-1:0] ppm_next_s7;
  logic signed [HRX_PPM_W-1:0] ppm_s8;

  assign ppm_source_s7 = ppm_averaged_s7 ? ppm_mean_s7 : freq_s6;
  assign ppm_product_s7 = PPM_PRODUCT_W'(ppm_source_s7) * PPM_PRODUCT_W'(PPM_SCALE) +
      PPM_PRODUCT_W'(1 << (PPM_SHIFT - 1));
  assign ppm_rounded_s7 = ppm_product_s7[PPM_PRODUCT_W-1:PPM_SHIFT];

  always_comb begin
    if (ppm_rounded_s7 > (PPM_PRODUCT_W - PPM_SHIFT)'(PPM_MAX)) begin
      ppm_next_s7 = PPM_MAX;
    end else if (ppm_rounded_s7 < (PPM_PRODUCT_W - PPM_SHIFT)'(PPM_MIN)) begin
      ppm_next_s7 = PPM_MIN;
    end else begin
      ppm_next_s7 = HRX_PPM_W'(ppm_rounded_s7);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ppm_s8 <= '0;
    end else begin
      ppm_s8 <= ppm_next_s7;
    end
  end

  assign lf_csr_status = '{pi_code: pi_code, freq: freq_s6, ppm: ppm_s8, sparse: lf_lvl_sparse};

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
