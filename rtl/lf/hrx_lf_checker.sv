// Bound assertions of the loop filter and PI code generator
module hrx_lf_checker
  import hrx_pkg::*;
#(
    parameter int PHASE_W = 27,
    parameter int STEP_W = 33,
    parameter int SYMBOLS = 144
) (
    input logic clk,
    input logic rst_n,
    input logic loop_hold,
    input logic cdr_hold,
    input logic eye_hold,
    input logic eye_offset,
    input logic cdr_freq_hold,
    input logic freq_clear,
    input logic eye_active,
    input hrx_pi_t pi_code,
    input hrx_pi_t pi_track_s7,
    input logic signed [HRX_PI_W-1:0] pi_applied_s7,
    input logic signed [HRX_PI_W:0] pi_applied_next_s6,
    input logic [3:0] pi_slew_s6,
    input logic [PHASE_W-1:0] phase_s6,
    input logic signed [HRX_FREQ_W-1:0] freq_s6,
    input logic signed [STEP_W-1:0] i_step_s5,
    input logic signed [STEP_W-1:0] f_step_s5,
    input logic [PHASE_W-1:0] k_step_s5,
    input logic gear_freq,
    input logic nrz_open,
    input logic slow_mode,
    input logic [PHASE_W-1:0] p_step_s5,
    input logic freq_hold_s5,
    input logic block_sparse_s5,
    input logic lf_lvl_sparse,
    input logic gear_phase,
    input logic level_adapt,
    input logic nrz_mode,
    input logic lobe_seen,
    input logic integral_lobe_hold,
    input logic track_bound,
    input logic track_lift,
    input logic signed [HRX_PD_W-1:0] pd_total,
    input logic signed [HRX_PD_W-1:0] filter_error,
    input logic [4:0] kp_left,
    input logic [4:0] ki_left,
    input logic p_hold
);

  localparam int WIDE_W = STEP_W + 3;
  localparam logic signed [WIDE_W-1:0] FREQ_MAX = WIDE_W'((1 << (HRX_FREQ_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] FREQ_MIN = -WIDE_W'(1 << (HRX_FREQ_W - 1));

  logic signed [WIDE_W-1:0] freq_wide;
  logic signed [WIDE_W-1:0] freq_wide_next;
  logic signed [WIDE_W-1:0] freq_step;
  logic freq_held;
  logic freq_step_up;
  logic freq_step_down;
  logic freq_over;
  logic freq_under;
  logic [PHASE_W-1:0] phase_free_next;
  logic signed [HRX_PI_W-1:0] code_move;
  logic [HRX_PI_W-1:0] code_move_size;

  assign freq_held = !freq_clear && (loop_hold || cdr_freq_hold);
  assign freq_wide = WIDE_W'(freq_s6);
  assign freq_step = (block_sparse_s5 || integral_lobe_hold ? '0 : WIDE_W'(i_step_s5)) +
      WIDE_W'(f_step_s5);
  assign freq_wide_next = freq_wide + freq_step;
  assign freq_step_up = !freq_hold_s5 && freq_step >= 0;
  assign freq_step_down = !freq_hold_s5 && freq_step <= 0;
  assign freq_over = !freq_hold_s5 && freq_wide_next > FREQ_MAX;
  assign freq_under = !freq_hold_s5 && freq_wide_next < FREQ_MIN;
  assign phase_free_next = phase_s6 + PHASE_W'(freq_s6);

  // The saturated sum that a free cycle must leave in freq
  logic signed [WIDE_W-1:0] freq_saturated_next;

  assign freq_saturated_next = (freq_wide_next > FREQ_MAX) ? FREQ_MAX :
      (freq_wide_next < FREQ_MIN) ? FREQ_MIN : freq_wide_next;

  // Last cycle's code and slew
  logic past_valid;
  hrx_pi_t past_code;
  logic [3:0] past_slew;
  logic signed [HRX_FREQ_W-1:0] past_freq;
  logic [PHASE_W-1:0] past_phase_free;
  logic past_step_up;
  logic past_step_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid      <= 1'b0;
      past_code       <= '0;
      past_slew       <= '0;
      past_freq       <= '0;
      past_phase_free <= '0;
      past_step_up    <= 1'b0;
      past_step_down  <= 1'b0;
    end else begin
      past_valid      <= 1'b1;
      past_code       <= pi_code;
      past_slew       <= pi_slew_s6;
      past_freq       <= freq_s6;
      past_phase_free <= phase_free_next;
      past_step_up    <= freq_step_up;
      past_step_down  <= freq_step_down;
    end
  end

  assign code_move = pi_code - past_code;
  assign code_move_size = code_move < 0 ? -code_move : code_move;

  // Slew limit, wrapping modulo 128 without a skip. A move of -64 reads as
  // 64 here because the size is taken unsigned.
  a_pi_slew :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid |-> code_move_size <= HRX_PI_W'(past_slew))
  else $error("lf: pi_code moved %0d -> %0d with slew %0d", past_code, pi_code, past_slew);

  // Frequency integrator holds
  a_freq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) freq_held |=> $stable(freq_s6))
  else $error("lf: frequency integrator moved while held");

  // The sequencer's clear after a timeout empties freq
  a_freq_clear :
  assert property (@(posedge clk) disable iff (!rst_n) freq_clear |=> freq_s6 == '0)
  else $error("lf: frequency integrator not cleared");

  // Frequency integrator saturates and never wraps
  a_freq_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && past_step_up |-> freq_s6 >= past_freq)
  else $error("lf: frequency integrator fell on a positive step");

  a_freq_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && past_step_down |-> freq_s6 <= past_freq)
  else $error("lf: frequency integrator rose on a negative step");

  a_freq_max :
  assert property (@(posedge clk) disable iff (!rst_n) freq_over |=> freq_wide == FREQ_MAX)
  else $error("lf: frequency integrator did not saturate high");

  a_freq_min :
  assert property (@(posedge clk) disable iff (!rst_n) freq_under |=> freq_wide == FREQ_MIN)
  else $error("lf: frequency integrator did not saturate low");

  a_freq_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) !freq_hold_s5 |=> freq_wide == $past(
      freq_saturated_next
  ))
  else $error("lf: frequency integrator is not the saturated sum of its steps");

  // Frequency detector steps act in the FREQ gear, and at 144 symbols in
  // pam4_53g PHASE as well
  a_step_gear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !gear_freq && !(gear_phase && !slow_mode && SYMBOLS >= 144) |-> f_step_s5 == '0)
  else $error("lf: frequency step outside the FREQ gear");

  a_kick_gear :
  assert property (@(posedge clk) disable iff (!rst_n) !gear_freq || loop_hold |-> k_step_s5 == '0)
  else $error("lf: phase kick outside the FREQ gear or under hold");

  // NRZ frequency acquisition moves the phase by freq and a pending kick only,
  // and freq by the detector's step only
  logic [PHASE_W-1:0] past_phase_kicked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_phase_kicked <= '0;
    end else begin
      past_phase_kicked <= phase_free_next + k_step_s5;
    end
  end

  a_nrz_open_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      nrz_open && !freq_clear |=> phase_s6 == past_phase_kicked)
  else $error("lf: proportional step in NRZ frequency acquisition");

  a_nrz_open_freq :
  assert property (@(posedge clk) disable iff (!rst_n) nrz_open |-> i_step_s5 == '0)
  else $error("lf: integral step in NRZ frequency acquisition");

  // At 26.5625 GBd and below 144 symbols only the detector moves freq in
  // FREQ, and the kick is an eighth of a UI at 26.5625 GBd against a quarter
  // in pam4_53g
  a_freq_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      gear_freq && (slow_mode || SYMBOLS < 144) |-> i_step_s5 == '0)
  else $error("lf: integral step in FREQ at 26.5625 GBd or below 144 symbols");

  // Phase acquisition in NRZ, and in every mode below 144 symbols, leaves
  // freq alone while the block pair is in a lobe and the levels do not adapt
  // yet, and the hold never reaches another gear, mode or climb step
  localparam bit LOBE_HOLD_ALL = SYMBOLS < 144;

  a_lobe_hold_freq :
  assert property (@(posedge clk) disable iff (!rst_n)
      gear_phase && !level_adapt && (nrz_mode || LOBE_HOLD_ALL) && lobe_seen |=> $stable(freq_s6))
  else $error("lf: integral step from a lobe in phase acquisition");

  a_lobe_hold_scope :
  assert property (@(posedge clk) disable iff (!rst_n)
      integral_lobe_hold |-> gear_phase && !level_adapt && (nrz_mode || LOBE_HOLD_ALL))
  else $error("lf: integral lobe hold outside phase acquisition");

  a_kick_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      k_step_s5 == '0 || k_step_s5 == PHASE_W'(1) << (slow_mode ? PHASE_W - 3 : PHASE_W - 2))
  else $error("lf: phase kick of %0d", k_step_s5);

  // Loop hold keeps only the frequency advance
  a_hold_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_hold && !freq_clear |=> phase_s6 == past_phase_free)
  else $error("lf: phase moved by more than the frequency while held");

  // A timeout turns the phase by half a UI beside the frequency advance
  a_timeout_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      freq_clear |=> phase_s6 == past_phase_free + (PHASE_W'(1) << (PHASE_W - 1)))
  else $error("lf: timeout did not turn the phase by half a UI");

  // Eye-scan offset kept apart from the tracking code
  logic [HRX_PI_W-1:0] offset_size;

  assign offset_size = pi_applied_s7 < 0 ? HRX_PI_W'(-pi_applied_s7) : HRX_PI_W'(pi_applied_s7);

  a_code_sum :
  assert property (@(posedge clk) disable iff (!rst_n) pi_code == pi_track_s7 + pi_applied_s7)
  else $error("lf: pi_code %0d is not tracking %0d plus offset %0d", pi_code, pi_track_s7,
               pi_applied_s7);

  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pi_applied_next_s6 >= -(HRX_PI_W + 1)'(64) && pi_applied_next_s6 <= (HRX_PI_W + 1)'(63))
  else $error("lf: applied offset would leave its range (%0d)", pi_applied_next_s6);

  // Outside a burst the offset only moves towards 0 and stops there
  a_offset_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      !eye_active |=> offset_size <= $past(offset_size) &&
          (pi_applied_s7 == '0 || (pi_applied_s7 < 0) == ($past(pi_applied_s7) < 0)))
  else $error("lf: applied offset moved away from 0 after a burst");

  a_offset_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      !eye_active && pi_applied_s7 != '0 && pi_slew_s6 != '0 |=> offset_size < $past(offset_size))
  else $error("lf: applied offset stalled after a burst");

  // Blocks sampled under an offset reach s5 seven to nine cycles later
  a_offset_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pi_applied_s7 != '0 |-> ##7 (p_step_s5 == '0 && freq_hold_s5) [* 3])
  else $error("lf: a block sampled at the eye-scan offset reached the loop");

  // The sequencer's view of the hold covers every held cycle outside its own
  // hold and every cycle with an offset applied
  a_eye_hold_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      (loop_hold && !cdr_hold) || pi_applied_s7 != '0 |-> eye_hold)
  else $error("lf: loop held or offset applied without telling the sequencer");

  // The output path's mark follows the applied offset cycle for cycle
  a_eye_offset_mark :
  assert property (@(posedge clk) disable iff (!rst_n) eye_offset == (pi_applied_s7 != '0))
  else $error("lf: eye-offset flag disagrees with the applied offset");

  // Once released the loop stays released until the next burst
  a_eye_hold_release :
  assert property (@(posedge clk) disable iff (!rst_n) !eye_hold && !eye_active |=> !eye_hold)
  else $error("lf: eye hold rose without a burst");

  // Sparse blocks contribute nothing and raise the flag
  a_sparse_zero :
  assert property (@(posedge clk) disable iff (!rst_n) block_sparse_s5 |-> p_step_s5 == '0)
  else $error("lf: sparse block reached the filter");

  a_sparse_flag :
  assert property (@(posedge clk) disable iff (!rst_n) block_sparse_s5 |=> lf_lvl_sparse)
  else $error("lf: sparse block without the flag");

  a_sparse_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      !block_sparse_s5 && !lf_lvl_sparse |=> !lf_lvl_sparse)
  else $error("lf: sparse flag rose without a sparse block");

  // Tracking bound
  localparam int BLOCK_SHIFT = $clog2(144 / SYMBOLS + 1) - 1;
  localparam int BOUND = 128 >> BLOCK_SHIFT;

  localparam int LIFT_RUN = 24;

  // Blocks in a row beyond the bound in one sign, sparse blocks skipped
  int beyond_run;
  logic beyond_negative;
  logic beyond_high;
  logic beyond_low;
  logic lift_expected;

  assign beyond_high = int'(pd_total) > BOUND;
  assign beyond_low = int'(pd_total) < -BOUND;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beyond_run <= 0;
      beyond_negative <= 1'b0;
    end else if (!track_bound || loop_hold) begin
      beyond_run <= 0;
    end else if (!block_sparse_s5) begin
      if (beyond_high || beyond_low) begin
        beyond_run <= (beyond_run > 0 && beyond_negative == beyond_low) ? beyond_run + 1 : 1;
        beyond_negative <= beyond_low;
      end else begin
        beyond_run <= 0;
      end
    end
  end

  assign lift_expected = track_bound && beyond_run >= LIFT_RUN &&
      (beyond_negative ? beyond_low : beyond_high);

  a_track_lift :
  assert property (@(posedge clk) disable iff (!rst_n) track_lift == lift_expected)
  else $error("lf: bound lift %0b after %0d blocks beyond the bound, total %0d", track_lift,
               beyond_run, pd_total);

  a_track_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_bound && !track_lift |-> filter_error == ((int'(pd_total) > BOUND) ? HRX_PD_W'(BOUND) :
          (int'(pd_total) < -BOUND) ? -HRX_PD_W'(BOUND) : pd_total))
  else $error("lf: tracking error %0d from a total of %0d", filter_error, pd_total);

  a_plain_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      !track_bound || track_lift |-> filter_error == pd_total)
  else $error("lf: error %0d outside the tracking bound's scope, total %0d", filter_error,
               pd_total);

  a_bound_scope :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_bound |-> !gear_freq && !gear_phase && !slow_mode)
  else $error("lf: tracking bound outside TRACK in pam4_53g");

  // Tracking lead at 26.5625 GBd, with the checker's own mean of the error
  localparam longint LEAD_HIGH = 2;
  localparam longint LEAD_LOW = 1;
  localparam int LEAD_SHIFT = 4;
  localparam longint LEAD_MAX = 192 <<< LEAD_SHIFT;

  logic lead_scope;
  int lead_mean;
  longint lead_sum;
  longint lead_error;
  logic [PHASE_W-1:0] lead_step;
  logic [PHASE_W-1:0] plain_step;

  assign lead_scope = !gear_freq && !gear_phase && slow_mode && SYMBOLS >= 144;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_mean <= 0;
    end else if (!lead_scope || loop_hold) begin
      lead_mean <= 0;
    end else if (!block_sparse_s5) begin
      lead_mean <= lead_mean + int'(pd_total) - (lead_mean >>> LEAD_SHIFT);
    end
  end

  assign lead_sum = LEAD_HIGH * (longint'(pd_total) <<< LEAD_SHIFT) -
      (LEAD_HIGH - LEAD_LOW) * longint'(lead_mean);
  assign lead_error = lead_sum > LEAD_MAX ? LEAD_MAX : lead_sum < -LEAD_MAX ? -LEAD_MAX : lead_sum;
  assign lead_step = PHASE_W'((lead_error <<< kp_left) >>> LEAD_SHIFT);
  assign plain_step = PHASE_W'(longint'(filter_error) <<< kp_left);

  a_lead_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_scope && !p_hold |-> p_step_s5 == lead_step)
  else $error("lf: led step %0d, expected %0d from a total of %0d and a mean of %0d", p_step_s5,
               lead_step, pd_total, lead_mean);

  a_lead_scope :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lead_scope && !p_hold && !nrz_open |-> p_step_s5 == plain_step)
  else $error("lf: proportional step %0d outside the lead's scope, expected %0d", p_step_s5,
               plain_step);

  a_lead_integral :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_scope |-> i_step_s5 == STEP_W'(longint'(pd_total) <<< ki_left))
  else $error("lf: integral step %0d under the lead from a total of %0d", i_step_s5, pd_total);

  // Cover points: the code wraps forward (127 to 0 side) and backward
  c_pi_wrap_forward :
  cover property (@(posedge clk) disable iff (!rst_n)
    past_valid && code_move > 0 && pi_code < past_code);

  c_pi_wrap_backward :
  cover property (@(posedge clk) disable iff (!rst_n)
    past_valid && code_move < 0 && pi_code > past_code);

endmodule

bind hrx_lf hrx_lf_checker #(
    .PHASE_W(PHASE_W),
    .STEP_W(STEP_W),
    .SYMBOLS(SYMBOLS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .loop_hold(loop_hold_s5),
    .cdr_hold(seq_lane_ctrl.cdr_hold),
    .eye_hold(lf_seq_eye_hold_s7),
    .eye_offset(lf_out_eye_offset_s7),
    .cdr_freq_hold(seq_lane_ctrl.cdr_freq_hold),
    .freq_clear(seq_lane_ctrl.cdr_freq_clear),
    .eye_active(seq_lane_ctrl.eye_active),
    .pi_code(pi_code),
    .pi_track_s7(pi_track_s7),
    .pi_applied_s7(pi_applied_s7),
    .pi_applied_next_s6(pi_applied_next_s6),
    .pi_slew_s6(cfg_s6.cdr.slew),
    .phase_s6(phase_s6),
    .freq_s6(freq_s6),
    .i_step_s5(i_step_s5),
    .f_step_s5(f_step_s5),
    .k_step_s5(k_step_s5),
    .gear_freq(gear_freq_s5),
    .nrz_open(nrz_open_s5),
    .slow_mode(slow_mode_s5),
    .p_step_s5(p_step_s5),
    .freq_hold_s5(freq_hold_s5),
    .block_sparse_s5(block_sparse_s5),
    .lf_lvl_sparse(lf_lvl_sparse),
    .gear_phase(seq_lane_ctrl.cdr_gear == HRX_GEAR_PHASE),
    .level_adapt(seq_lane_ctrl.lvl_adapt),
    .nrz_mode(fd_nrz_s5),
    .lobe_seen(fd_lf_lobe_s5),
    .integral_lobe_hold(integral_lobe_hold_s5),
    .track_bound(track_bound_s5),
    .track_lift(track_lift_s5),
    .pd_total(pd_total_s5),
    .filter_error(filter_error_s5),
    .kp_left(kp_left_s5),
    .ki_left(ki_left_s5),
    .p_hold(p_hold_s5)
);
