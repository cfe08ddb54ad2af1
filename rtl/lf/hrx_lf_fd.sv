// Rotational frequency detector of the loop filter's FREQ gear.
// We class each pair of blocks as the early or late lobe of the detector's
// S-curve and step freq on every slip, by the order of the lobes in PAM4 and
// by the slip period in NRZ, where the step is sized from the length of the
// UI slipped between two entries into one lobe. Steps are cut at a bound
// beyond the offset range, and in PAM4 a dead-zone test kicks the phase out
// of a false zero, at most four times an acquisition below 144 symbols.
// Step and kick are registered, and the loop applies them one cycle later.
module hrx_lf_fd
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int PHASE_FRAC = 20
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  hrx_lf_fd_t                   lf_fd_block_s5,
    input  logic signed [HRX_FREQ_W-1:0] lf_fd_freq_s6,
    output logic signed [HRX_FREQ_W-1:0] fd_lf_step_s6,
    output logic                         fd_lf_kick_s6,
    output logic                         fd_lf_lobe_s5
);

  localparam int PHASE_W = HRX_PI_W + PHASE_FRAC;

  // Frequency detector
  localparam int PAIR_W = HRX_PD_W + 1;
  localparam int PAIR_COUNT_W = HRX_PD_CNT_W + 1;
  // At 144 symbols a UI at 200 ppm takes about 35 blocks, and on the long
  // reach at 26.5625 GBd both gaps of a UI can outlast 15 blocks, so the
  // run counters go to 63 there. pam4_53g keeps its span test at 15.
  localparam int FD_RUN_W = 6;
  localparam logic [FD_RUN_W-1:0] FD_RUN_MAX = {FD_RUN_W{1'b1}};
  localparam logic [FD_RUN_W-1:0] FD_RUN_FAST_MAX = FD_RUN_W'(15);
  localparam int FD_QUIET_W = 6;
  localparam logic [FD_QUIET_W-1:0] FD_QUIET_LAST = {FD_QUIET_W{1'b1}};
  // A step is about 27 ppm at any block size: half a code per block at 144
  // symbols, a sixteenth at 16
  localparam int FD_BLOCK_SHIFT = $clog2(144 / SYMBOLS + 1) - 1;
  localparam int FD_STEP_SHIFT = PHASE_FRAC - 1 - FD_BLOCK_SHIFT;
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
  // At 144 symbols the pair's noise is about 0.2 per kept term, so a weak
  // pam4_53g lobe below the full threshold never classes, as the early lobe
  // of the tap preset on the short reach (about 0.85 per kept term) does not.
  // Three quarters of the kept terms finds it and still clears the dead
  // zone. The pair at 16 symbols is far noisier and keeps the full threshold.
  localparam bit FD_FULL_BLOCK = FD_BLOCK_SHIFT == 0;

  typedef enum logic [1:0] {
    FD_NONE  = 2'd0,
    FD_EARLY = 2'd1,
    FD_LATE  = 2'd2
  } fd_lobe_e;

  // Block and controls from the loop
  logic signed [HRX_PD_W-1:0] pd_total_s5;
  logic [HRX_PD_CNT_W-1:0] pd_count_s5;
  logic p_hold_s5;
  logic loop_hold_s5;
  logic gear_freq_s5;
  logic gear_phase_s5;
  logic fd_nrz_s5;
  logic slow_mode_s5;
  logic signed [HRX_FREQ_W-1:0] freq_s6;

  assign pd_total_s5 = lf_fd_block_s5.error;
  assign pd_count_s5 = lf_fd_block_s5.count;
  assign p_hold_s5 = lf_fd_block_s5.block_hold;
  assign loop_hold_s5 = lf_fd_block_s5.loop_hold;
  assign gear_freq_s5 = lf_fd_block_s5.gear_freq;
  assign gear_phase_s5 = lf_fd_block_s5.gear_phase;
  assign fd_nrz_s5 = lf_fd_block_s5.nrz;
  assign slow_mode_s5 = lf_fd_block_s5.slow;
  assign freq_s6 = lf_fd_freq_s6;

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
  logic fd_fast_full_s5;
  logic fd_pam4_rule_s5;

  assign fd_enable_s5 = gear_freq_s5 && !fd_nrz_s5;
  assign fd_fast_full_s5 = FD_FULL_BLOCK && !slow_mode_s5;

  // At 144 symbols pam4_53g steps in PHASE as well, because the closed
  // integral path cannot pull in a residue the weak lobe does not hold
  assign fd_pam4_rule_s5 = fd_enable_s5 || (gear_phase_s5 && fd_fast_full_s5);
  assign fd_error_s5 = p_hold_s5 ? '0 : pd_total_s5;
  assign fd_count_s5 = p_hold_s5 ? '0 : pd_count_s5;
  assign fd_pair_s5 = PAIR_W'(fd_error_s5) + PAIR_W'(fd_error_s6);
  logic [PAIR_COUNT_W-1:0] fd_count_sum_s5;

  // NRZ has no dead zone to reject, so a fraction of the PAM4 threshold
  // finds its weaker lobe. Until the levels adapt the outer targets sit 4 %
  // above the compressed outer levels, and with FFE_PRE1 at 0 on the short
  // channel the late lobe then stays near a quarter per kept term.
  assign fd_count_sum_s5 = PAIR_COUNT_W'(fd_count_s5) + PAIR_COUNT_W'(fd_count_s6);
  logic [PAIR_COUNT_W-1:0] fd_count_quarter_s5;

  assign fd_count_quarter_s5 = fd_count_sum_s5 >> 2;

  always_comb begin
    if (fd_nrz_s5) begin
      fd_pair_count_s5 = (PAIR_W + 1)'(fd_count_sum_s5 >> FD_NRZ_CLASS_SHIFT);
    end else if (fd_fast_full_s5) begin
      fd_pair_count_s5 = (PAIR_W + 1)'(fd_count_sum_s5 - fd_count_quarter_s5);
    end else begin
      fd_pair_count_s5 = (PAIR_W + 1)'(fd_count_sum_s5);
    end
  end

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
  // 26.5625 GBd the lock crossing can outlast the late lobe, and so can it
  // beside a weak pam4_53g lobe at 144 symbols, so a change whose gap is
  // shorter than the one before the last change counts as well, because
  // every slipped UI alternates the lock crossing with the wider dead zone.
  fd_lobe_e fd_lobe_s6;
  logic [FD_RUN_W-1:0] fd_span_s6;
  logic [FD_RUN_W-1:0] fd_gap_s6;
  logic [FD_RUN_W-1:0] fd_last_gap_s6;
  logic [FD_RUN_W-1:0] fd_last_gap_next_s5;
  logic [FD_RUN_W-1:0] fd_span_next_s5;
  logic [FD_RUN_W-1:0] fd_gap_next_s5;
  logic [FD_RUN_W:0] fd_span_sum_s5;
  logic [FD_RUN_W-1:0] fd_run_max_s5;
  logic fd_lobe_seen_s5;
  logic fd_change_s5;
  logic fd_slip_s5;

  assign fd_lobe_seen_s5 = fd_class_s5 != FD_NONE;
  assign fd_change_s5 = fd_lobe_seen_s5 && fd_lobe_s6 != FD_NONE && fd_class_s5 != fd_lobe_s6;
  assign fd_slip_s5 = fd_change_s5 &&
      (fd_gap_s6 < fd_span_s6 ||
       ((slow_mode_s5 || fd_fast_full_s5) && fd_gap_s6 < fd_last_gap_s6));
  assign fd_span_sum_s5 = (FD_RUN_W + 1)'(fd_span_s6) + (FD_RUN_W + 1)'(fd_gap_s6) + 1'b1;
  assign fd_run_max_s5 = slow_mode_s5 ? FD_RUN_MAX : FD_RUN_FAST_MAX;

  // A count left above 15 by the slow modes drops to 15 at once in pam4_53g
  always_comb begin
    fd_span_next_s5 = fd_span_s6;
    fd_gap_next_s5  = (fd_gap_s6 >= fd_run_max_s5) ? fd_run_max_s5 : fd_gap_s6 + 1'b1;
    if (fd_lobe_seen_s5) begin
      fd_gap_next_s5 = '0;
      if (fd_class_s5 != fd_lobe_s6) begin
        fd_span_next_s5 = FD_RUN_W'(1);
      end else if (fd_span_sum_s5 > (FD_RUN_W + 1)'(fd_run_max_s5)) begin
        fd_span_next_s5 = fd_run_max_s5;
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
  logic fd_cut_s6;
  logic fd_cut_next_s5;
  logic fd_step_over_s5;
  logic fd_step_under_s5;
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
  assign fd_turn_s5 = fd_side_s6 != FD_NONE && fd_side_next_s5 != fd_side_s6;

  // Blocks since the side last turned, and since the last class of the side
  logic [FD_PERIOD_W-1:0] fd_side_run_s6;
  logic [FD_PERIOD_W-1:0] fd_side_run_next_s5;
  logic [FD_PERIOD_W-1:0] fd_away_s6;
  logic [FD_PERIOD_W-1:0] fd_away_next_s5;

  assign fd_side_run_next_s5 = (fd_side_next_s5 != fd_side_s6) ? '0 :
      (fd_side_run_s6 == FD_PERIOD_MAX) ? fd_side_run_s6 : fd_side_run_s6 + 1'b1;
  assign fd_away_next_s5 = (fd_lobe_seen_s5 && fd_class_s5 == fd_side_next_s5) ? '0 :
      (fd_away_s6 == FD_PERIOD_MAX) ? fd_away_s6 : fd_away_s6 + 1'b1;

  // Without noise the short channel's written taps leave an early side of
  // well under a quarter per kept term against the reset targets, so the
  // side never turns EARLY and only the late lobe marks the UI. An entry
  // into a lobe is therefore a turn of the side into it, or the side's own
  // lobe coming back after it was away for a quarter of the time being
  // measured. Before the first rise fd_period counts from the start of FREQ,
  // so the time since the side turned is measured instead.
  logic fd_back_s5;
  logic [FD_PERIOD_W-1:0] fd_measure_s5;
  logic fd_reentry_s5;
  logic fd_into_late_s5;
  logic fd_turn_guard_s5;
  logic fd_strong_s5;
  logic fd_switch_s5;
  fd_lobe_e fd_timed_s5;
  logic fd_strong_early_s6;
  logic fd_late_seen_s6;
  logic fd_timed_late_s6;

  assign fd_back_s5 = fd_side_next_s5 != FD_NONE && fd_side_next_s5 == fd_side_s6 &&
      fd_class_s5 == fd_side_next_s5 && fd_away_s6 != '0;
  assign fd_measure_s5 = fd_armed_s6 ? fd_period_s6 : fd_side_run_s6;
  assign fd_reentry_s5 = fd_back_s5 && {fd_away_s6, 2'b00} >= (FD_PERIOD_W + 2)'(fd_measure_s5);
  assign fd_into_late_s5 = fd_side_next_s5 == FD_LATE && (fd_side_s6 != FD_LATE ||
      (fd_back_s5 && {fd_away_s6, 2'b00} >= (FD_PERIOD_W + 2)'(fd_side_run_s6)));

  // The timed lobe is EARLY until a whole UI between two entries into LATE
  // passes without an EARLY pair above the full threshold. The entry that
  // finds this only restarts the count.
  assign fd_strong_s5 = (PAIR_W + 1)'(fd_pair_s5) > $signed((PAIR_W + 1)'(fd_count_sum_s5));
  assign fd_switch_s5 = fd_into_late_s5 && !fd_timed_late_s6 && fd_late_seen_s6 &&
      !fd_strong_early_s6;
  assign fd_timed_s5 = fd_timed_late_s6 ? FD_LATE : FD_EARLY;

  // No step can more than double the error, so a UI slipped in under a
  // quarter of the last one is noise and is not counted either. A slipped UI
  // also spends about a third of its length in the late lobe, while a burst
  // of LATE classes inside the early lobe turns the side for a few blocks
  // only, so a turn counts when the side before it lasted an eighth of the
  // period.
  assign fd_turn_guard_s5 = {fd_side_run_s6, 3'b000} >= (FD_PERIOD_W + 3)'(fd_period_s6);
  assign fd_rise_s5 = fd_side_next_s5 == fd_timed_s5 &&
      (fd_reentry_s5 || (fd_turn_s5 && fd_turn_guard_s5)) &&
      fd_period_s6 >= FD_NRZ_PERIOD_MIN &&
      {fd_period_s6, 2'b00} >= (FD_PERIOD_W + 2)'(fd_last_period_s6);

  // Starting an acquisition clears the period, its predecessor and the
  // direction. The sequencer's waiting states hold the loop in the FREQ gear,
  // so the start is the first unheld FREQ cycle. The first rise after it only
  // starts the count, because the blocks before it were no whole UI.
  assign fd_active_s5 = gear_freq_s5 && !loop_hold_s5;
  assign fd_entry_s5 = fd_active_s5 && !fd_active_s6;
  assign fd_measured_s5 = fd_rise_s5 && fd_armed_s6 && !fd_entry_s5;
  assign fd_armed_next_s5 = !fd_entry_s5 && (fd_armed_s6 || fd_rise_s5 || fd_switch_s5);
  assign fd_last_gap_next_s5 = fd_entry_s5 ? '0 : fd_change_s5 ? fd_gap_s6 : fd_last_gap_s6;

  // A full period without a rise means the error is below the smallest step,
  // so the NRZ steps end for the rest of the acquisition. A switch of the
  // timed lobe does not start them again: with no slip the phase rests at the
  // lock crossing, where the class flickers with noise.
  assign fd_done_next_s5 = !fd_entry_s5 &&
      (fd_done_s6 || fd_period_s6 == FD_PERIOD_MAX);
  assign fd_nrz_stepped_s5 = fd_measured_s5 && !fd_done_s6 && fd_period_s6 != FD_PERIOD_MAX;

  always_comb begin
    if (fd_entry_s5) begin
      fd_period_next_s5 = '0;
      fd_last_period_next_s5 = '0;
      fd_down_rule_s5 = 1'b0;
    end else begin
      fd_period_next_s5 = (fd_rise_s5 || fd_switch_s5) ? '0 :
          (fd_period_s6 == FD_PERIOD_MAX) ? fd_period_s6 : fd_period_s6 + 1'b1;
      fd_last_period_next_s5 = fd_measured_s5 ? fd_period_s6 : fd_last_period_s6;
      fd_down_rule_s5 = fd_down_s6 ^
          (fd_measured_s5 && !fd_cut_s6 && fd_period_s6 < fd_last_period_s6);
    end
  end

  // A step cut at the bound turns the NRZ direction back towards zero,
  // because freq beyond the offset range can only be too far out. The cut
  // step moved freq by less than the period asked for, or not at all, so the
  // next period is no test of the direction and the reversal skips it.
  assign fd_down_next_s5 = fd_entry_s5 ? 1'b0 : fd_step_over_s5 ? 1'b1 :
      fd_step_under_s5 ? 1'b0 : fd_down_rule_s5;
  assign fd_cut_next_s5 = !fd_entry_s5 &&
      (fd_step_over_s5 || fd_step_under_s5 || (fd_cut_s6 && !fd_measured_s5));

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
    if (fd_pam4_rule_s5 && fd_slip_s5) begin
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
  // with a lobe beside it, which the summed test takes for the dead zone.
  // On the short reach from the tap preset that zero lies near -0.25 UI and
  // the lane would be kicked from it every 64 to 100 blocks.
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
      fd_side_run_s6 <= '0;
      fd_away_s6 <= '0;
      fd_strong_early_s6 <= 1'b0;
      fd_late_seen_s6 <= 1'b0;
      fd_timed_late_s6 <= 1'b0;
      fd_cut_s6 <= 1'b0;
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
      fd_side_run_s6 <= fd_side_run_next_s5;
      fd_away_s6 <= fd_away_next_s5;
      fd_strong_early_s6 <= !fd_entry_s5 && !fd_into_late_s5 &&
          (fd_strong_early_s6 || fd_strong_s5);
      fd_late_seen_s6 <= !fd_entry_s5 && (fd_late_seen_s6 || fd_into_late_s5);
      fd_timed_late_s6 <= !fd_entry_s5 && (fd_timed_late_s6 || fd_switch_s5);
      fd_cut_s6 <= fd_cut_next_s5;
    end
  end

  assign fd_lf_step_s6 = fd_step_s6;
  assign fd_lf_kick_s6 = fd_kick_s6;
  assign fd_lf_lobe_s5 = fd_lobe_seen_s5;

endmodule
