// Bound checker of the start-up sequencer
module hrx_seq_checker
  import hrx_pkg::*;
#(
    parameter int DWELL_W = $bits(HRX_CFG_DEFAULT.mon.dwell),
    parameter int BURST_W = $bits(HRX_CFG_DEFAULT.mon.burst),
    parameter int WATCHDOG_W = $bits(HRX_CFG_DEFAULT.seq.watchdog)
) (
    input logic clk,
    input logic rst_n,
    input hrx_seq_state_e state_q,
    input hrx_seq_ctrl_t seq_lane_ctrl,
    input logic seq_lane_reload,
    input hrx_seq_status_t seq_csr_status,
    input hrx_cfg_seq_t cfg_seq,
    input logic [DWELL_W-1:0] cfg_dwell,
    input logic [BURST_W-1:0] cfg_burst,
    input logic cfg_load,
    input logic lf_seq_eye_hold_s7,
    input logic sigdet_present,
    input logic watchdog_run_q,
    input logic [WATCHDOG_W-1:0] watchdog_count_q,
    input logic watchdog_expired,
    input logic window_end,
    input logic window_bad,
    input logic state_change,
    input hrx_mode_e cfg_mode,
    input logic lvl_seq_valid_s5,
    input hrx_level_count_t lvl_seq_levels_s5,
    input logic lvl_seq_spacing_ok,
    input logic [7:0] lvl_seq_near_s5,
    input logic large_bad
);

  localparam int COUNT_W = WATCHDOG_W + 2;
  localparam int AGE_W = 3;

  // hrx_lf copies the bank when the load's block reaches s5, four cycles
  // after the sequencer at s1, and uses it from the cycle after that
  localparam int LF_COPY_READY = 5;
  localparam int LEAD_MIN = 3;

  logic climbing;
  logic locked;

  assign climbing = state_q inside {HRX_SEQ_FREQ, HRX_SEQ_PHASE, HRX_SEQ_ADAPT_LVL,
                                    HRX_SEQ_ADAPT_FFE, HRX_SEQ_ADAPT_TGT, HRX_SEQ_DETECT};
  assign locked = state_q inside {HRX_SEQ_LOCKED, HRX_SEQ_EYE};

  function automatic logic [COUNT_W-1:0] at_least_one(input logic [COUNT_W-1:0] value);
    return (value == '0) ? COUNT_W'(1) : value;
  endfunction

  // Cycles in the current state since entry or since the last load
  hrx_seq_state_e state_seen_q;
  logic load_seen_q;
  logic [COUNT_W-1:0] state_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_seen_q <= HRX_SEQ_RESET;
      load_seen_q  <= 1'b0;
      state_age_q  <= '0;
    end else begin
      state_seen_q <= state_q;
      load_seen_q  <= cfg_load;
      if (state_q != state_seen_q || load_seen_q) begin
        state_age_q <= COUNT_W'(1);
      end else if (!(&state_age_q)) begin
        state_age_q <= state_age_q + 1'b1;
      end
    end
  end

  logic [COUNT_W-1:0] state_age;
  logic [COUNT_W-1:0] state_bound;
  logic state_bounded;
  logic [COUNT_W-1:0] dwell_blocks;
  logic [COUNT_W-1:0] burst_blocks;
  logic [COUNT_W-1:0] lead_blocks;
  logic [COUNT_W-1:0] scan_cycles;
  logic [COUNT_W-1:0] scan_wait_q;

  // Scan length: leading gap, then n bursts each followed by a gap, and
  // every gap cycle that waited on hrx_lf
  assign dwell_blocks = at_least_one(COUNT_W'(cfg_dwell));
  assign burst_blocks = at_least_one(COUNT_W'(cfg_burst));
  assign lead_blocks = (burst_blocks > COUNT_W'(LEAD_MIN)) ? burst_blocks : COUNT_W'(LEAD_MIN);
  assign scan_cycles = dwell_blocks + lead_blocks +
      ((dwell_blocks + burst_blocks - 1'b1) / burst_blocks) * burst_blocks + scan_wait_q;

  assign state_age = (state_q != state_seen_q || load_seen_q) ? '0 : state_age_q;

  always_comb begin
    state_bounded = 1'b1;
    state_bound   = '1;
    unique case (state_q)
      HRX_SEQ_RESET, HRX_SEQ_TIMEOUT: state_bound = COUNT_W'(1);
      HRX_SEQ_FREQ: state_bound = at_least_one(COUNT_W'(cfg_seq.t_freq));
      HRX_SEQ_PHASE: state_bound = at_least_one(COUNT_W'(cfg_seq.t_phase));
      HRX_SEQ_ADAPT_LVL, HRX_SEQ_ADAPT_FFE, HRX_SEQ_ADAPT_TGT:
      state_bound = at_least_one(COUNT_W'(cfg_seq.t_adapt));
      HRX_SEQ_DETECT: state_bound = COUNT_W'(16) << cfg_seq.lock_window;
      HRX_SEQ_EYE: state_bound = scan_cycles;
      HRX_SEQ_WAIT_SD: begin
        state_bounded = watchdog_run_q;
        state_bound   = at_least_one(COUNT_W'(cfg_seq.watchdog));
      end
      default: state_bounded = 1'b0;
    endcase
  end

  // Watchdog seen from the outputs: it starts at the first FREQ cycle of a
  // climb and must see LOCKED or TIMEOUT within the watchdog time.
  logic observe_run_q;
  logic observe_load_q;
  logic [COUNT_W-1:0] observe_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      observe_run_q   <= 1'b0;
      observe_load_q  <= 1'b0;
      observe_count_q <= '0;
    end else if (state_q inside {HRX_SEQ_LOCKED, HRX_SEQ_TIMEOUT}) begin
      observe_run_q   <= 1'b0;
      observe_load_q  <= 1'b0;
      observe_count_q <= '0;
    end else if (state_q == HRX_SEQ_FREQ && !observe_run_q) begin
      observe_run_q   <= 1'b1;
      observe_load_q  <= cfg_load;
      observe_count_q <= COUNT_W'(1);
    end else if (observe_run_q) begin
      observe_load_q <= observe_load_q || cfg_load;
      if (!(&observe_count_q)) begin
        observe_count_q <= observe_count_q + 1'b1;
      end
    end
  end

  // Cycles since the last load, saturating
  logic [AGE_W-1:0] bank_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_age_q <= '1;
    end else if (cfg_load) begin
      bank_age_q <= AGE_W'(1);
    end else if (!(&bank_age_q)) begin
      bank_age_q <= bank_age_q + 1'b1;
    end
  end

  // Eye scan seen from the outputs: the gap cycles just before this one
  // and the burst cycles of the scan so far
  logic [COUNT_W-1:0] scan_gap_q;
  logic [COUNT_W-1:0] scan_burst_q;
  logic scan_load_q;
  logic scan_waiting;

  // A gap cycle may wait on the loop hold, and the leading gap also on the
  // copy of hrx_lf after a load
  assign scan_waiting = state_q == HRX_SEQ_EYE && !seq_lane_ctrl.eye_active &&
      (lf_seq_eye_hold_s7 || (scan_burst_q == '0 &&
                              (cfg_load || bank_age_q < AGE_W'(LF_COPY_READY - 1))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_gap_q   <= '0;
      scan_burst_q <= '0;
      scan_load_q  <= 1'b0;
    end else if (state_q != HRX_SEQ_EYE) begin
      scan_gap_q   <= '0;
      scan_burst_q <= '0;
      scan_load_q  <= 1'b0;
    end else begin
      scan_load_q <= scan_load_q || cfg_load;
      if (seq_lane_ctrl.eye_active) begin
        scan_gap_q <= '0;
        if (!(&scan_burst_q)) begin
          scan_burst_q <= scan_burst_q + 1'b1;
        end
      end else if (!(&scan_gap_q)) begin
        scan_gap_q <= scan_gap_q + 1'b1;
      end
    end
  end

  // Waiting gap cycles since the bound last restarted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_wait_q <= '0;
    end else if (state_q != HRX_SEQ_EYE || state_seen_q != HRX_SEQ_EYE || load_seen_q) begin
      scan_wait_q <= COUNT_W'(scan_waiting);
    end else if (scan_waiting && !(&scan_wait_q)) begin
      scan_wait_q <= scan_wait_q + 1'b1;
    end
  end

  // Control and status
  a_lock_state :
  assert property (@(posedge clk) disable iff (!rst_n) seq_lane_ctrl.lock == locked);

  a_eye_burst_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_ctrl.eye_active |-> state_q == HRX_SEQ_EYE && seq_lane_ctrl.cdr_hold);

  // The later units load their copies after us, so a scan must open with a
  // gap, and every burst and the end of the scan follow a full gap
  a_eye_opens_with_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == HRX_SEQ_EYE && state_seen_q != HRX_SEQ_EYE |-> !seq_lane_ctrl.eye_active);

  a_eye_gap_before_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_ctrl.eye_active && scan_gap_q != '0 |->
    scan_gap_q >= at_least_one(COUNT_W'($past(cfg_burst))));

  a_eye_gap_before_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_csr_status.eye_done_event |-> scan_gap_q >= at_least_one(COUNT_W'($past(cfg_burst))));

  a_eye_lead_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_ctrl.eye_active && scan_burst_q == '0 && scan_gap_q != '0 |->
    scan_gap_q >= COUNT_W'(LEAD_MIN));

  // The first burst of a scan runs on the bank that hrx_lf holds
  a_eye_first_burst_copied :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_ctrl.eye_active && scan_burst_q == '0 |-> bank_age_q >= AGE_W'(LF_COPY_READY));

  // No burst starts and no scan ends while hrx_lf holds the loop, so the
  // last cycle of every gap ran closed
  a_eye_burst_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == HRX_SEQ_EYE && seq_lane_ctrl.eye_active && $past(
      state_q == HRX_SEQ_EYE && !seq_lane_ctrl.eye_active
  ) |-> !$past(
      lf_seq_eye_hold_s7
  ));

  a_eye_done_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_csr_status.eye_done_event |-> !$past(lf_seq_eye_hold_s7) && !$past(seq_lane_ctrl.cdr_hold));

  // A completed scan holds the dwell in bursts, exactly when no load came during it
  a_eye_dwell :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_csr_status.eye_done_event |->
    scan_burst_q >= at_least_one(COUNT_W'($past(cfg_dwell))) &&
    (scan_load_q || scan_burst_q == at_least_one(COUNT_W'($past(cfg_dwell)))));

  a_status_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_csr_status.lock == seq_lane_ctrl.lock &&
    seq_csr_status.eye_active == seq_lane_ctrl.eye_active &&
    seq_csr_status.seq_state == state_q);

  a_sigdet_status :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> seq_csr_status.sigdet == $past(
      sigdet_present
  ));

  a_adapt_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!seq_lane_ctrl.tgt_adapt || seq_lane_ctrl.ffe_adapt) &&
    (!seq_lane_ctrl.ffe_adapt || seq_lane_ctrl.lvl_adapt) &&
    (!seq_lane_ctrl.lvl_adapt || seq_lane_ctrl.tiadc_adapt));

  a_no_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      seq_lane_ctrl
  ) && !$isunknown(
      seq_csr_status
  ) && !$isunknown(
      state_q
  ));

  // Every state is left within its bound
  a_state_bound :
  assert property (@(posedge clk) disable iff (!rst_n) state_bounded |-> state_age < state_bound);

  // Signal loss
  a_los_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (climbing || locked) && !sigdet_present |=> state_q inside {HRX_SEQ_WAIT_SD, HRX_SEQ_TIMEOUT});

  a_wait_sd_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == HRX_SEQ_WAIT_SD |-> seq_lane_ctrl.cdr_hold && seq_lane_ctrl.cdr_freq_hold &&
    !seq_lane_ctrl.tiadc_adapt && !seq_lane_ctrl.lock);

  // A timeout clears freq for the next climb
  a_timeout_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == HRX_SEQ_TIMEOUT |-> seq_lane_ctrl.cdr_gear == HRX_GEAR_FREQ &&
    seq_lane_ctrl.cdr_hold && seq_lane_ctrl.cdr_freq_hold && seq_lane_ctrl.cdr_freq_clear);

  a_clear_only_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_ctrl.cdr_freq_clear |-> state_q == HRX_SEQ_TIMEOUT);

  // Watchdog rule
  a_climb_watched :
  assert property (@(posedge clk) disable iff (!rst_n) climbing |-> watchdog_run_q);

  a_locked_unwatched :
  assert property (@(posedge clk) disable iff (!rst_n) locked |-> !watchdog_run_q);

  a_watchdog_starts_at_freq :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      watchdog_run_q
  ) |-> state_q == HRX_SEQ_FREQ && watchdog_count_q == '0);

  a_watchdog_keeps_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    watchdog_run_q |=> watchdog_run_q || state_q inside {HRX_SEQ_LOCKED, HRX_SEQ_TIMEOUT});

  a_watchdog_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    observe_run_q && !observe_load_q &&
    observe_count_q >= at_least_one(
      COUNT_W'(cfg_seq.watchdog)
  ) |-> state_q inside {HRX_SEQ_LOCKED, HRX_SEQ_TIMEOUT});

  a_climb_from_freq :
  assert property (@(posedge clk) disable iff (!rst_n)
    climbing |-> observe_run_q || state_q == HRX_SEQ_FREQ);

  // After a bad window in DETECT, no lock until TA blocks have passed since
  // the last one ended
  logic detect_bad_seen_q;
  logic [COUNT_W-1:0] detect_bad_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detect_bad_seen_q <= 1'b0;
      detect_bad_age_q  <= '0;
    end else if (state_q != HRX_SEQ_DETECT) begin
      detect_bad_seen_q <= 1'b0;
      detect_bad_age_q  <= '0;
    end else if (window_end && window_bad) begin
      detect_bad_seen_q <= 1'b1;
      detect_bad_age_q  <= '0;
    end else if (!(&detect_bad_age_q)) begin
      detect_bad_age_q <= detect_bad_age_q + 1'b1;
    end
  end

  a_lock_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == HRX_SEQ_DETECT && detect_bad_seen_q &&
    ({1'b0, detect_bad_age_q} + 1'b1) < (COUNT_W + 1)'(cfg_seq.t_adapt) |=>
    state_q != HRX_SEQ_LOCKED);

  // Events
  a_lock_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> seq_csr_status.lock_event ==
    (state_q == HRX_SEQ_LOCKED && $past(
      state_q
  ) == HRX_SEQ_DETECT));

  a_lol_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_csr_status.lol_event |-> state_q == HRX_SEQ_FREQ && $past(
      state_q
  ) == HRX_SEQ_LOCKED);

  a_los_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_csr_status.los_event |->
    state_q == HRX_SEQ_WAIT_SD && $past(
      climbing || locked
  ) && !$past(
      sigdet_present
  ));

  a_timeout_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_csr_status.timeout_event == (state_q == HRX_SEQ_TIMEOUT));

  a_eye_done_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_csr_status.eye_done_event |-> state_q == HRX_SEQ_LOCKED && $past(
      state_q
  ) == HRX_SEQ_EYE);

  a_timeout_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> seq_csr_status.timeout == $past(
      seq_csr_status.timeout
  ) || seq_csr_status.timeout_event || seq_csr_status.lock_event);

  a_timeout_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_csr_status.timeout_event |-> seq_csr_status.timeout);

  // Coarse FFE gear only in the two adaptation steps that adapt the taps
  a_ffe_coarse_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_ctrl.ffe_coarse |->
      seq_lane_ctrl.ffe_adapt && state_q inside {HRX_SEQ_ADAPT_FFE, HRX_SEQ_ADAPT_TGT});

  // Reload: in every FREQ cycle of a climb that follows a loss of lock, a
  // loss of signal or a timeout, seen from the events, and never elsewhere
  logic fall_seen_q;
  logic fall_mark;

  assign fall_mark = fall_seen_q || seq_csr_status.lol_event || seq_csr_status.los_event ||
      seq_csr_status.timeout_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fall_seen_q <= 1'b0;
    end else begin
      fall_seen_q <= fall_mark && state_q != HRX_SEQ_PHASE;
    end
  end

  a_reload_after_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_reload == (state_q == HRX_SEQ_FREQ && fall_mark));

  a_reload_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_reload |-> !seq_lane_ctrl.tiadc_adapt && !seq_lane_ctrl.lvl_adapt &&
    !seq_lane_ctrl.ffe_adapt && !seq_lane_ctrl.tgt_adapt && !seq_lane_ctrl.lock);

  // A climb after a fall leaves FREQ with the reload done on the edge before
  a_reload_before_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == HRX_SEQ_PHASE && state_seen_q == HRX_SEQ_FREQ && fall_seen_q |->
    $past(seq_lane_reload));

  // Loss of lock seen since the last lock
  logic lol_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lol_seen_q <= 1'b0;
    end else if (seq_csr_status.lock_event) begin
      lol_seen_q <= 1'b0;
    end else if (seq_csr_status.lol_event) begin
      lol_seen_q <= 1'b1;
    end
  end

  // Level and margin checks of the windows, with sums of our own. A window
  // that breaks a spacing, use or margin rule is bad, and one that breaks
  // none is bad only through its large errors.
  localparam int LEVEL_SUM_W = 32;

  logic monitoring;
  logic [HRX_LEVELS-1:0][LEVEL_SUM_W-1:0] use_q;
  logic [HRX_LEVELS-1:0][LEVEL_SUM_W-1:0] use_now;
  logic [LEVEL_SUM_W-1:0] use_total;
  logic spacing_low_q;
  logic level_rule_broken;
  logic [LEVEL_SUM_W-1:0] near_q;
  logic [LEVEL_SUM_W-1:0] near_now;
  logic margin_rule_broken;
  logic reset_margin_broken;

  assign monitoring = state_q inside {HRX_SEQ_DETECT, HRX_SEQ_LOCKED};

  always_comb begin
    use_total = '0;
    for (int a = 0; a < HRX_LEVELS; a++) begin
      use_now[a] = use_q[a] + (lvl_seq_valid_s5 ? LEVEL_SUM_W'(lvl_seq_levels_s5[a]) : '0);
      use_total  = use_total + use_now[a];
    end
    level_rule_broken = spacing_low_q || !lvl_seq_spacing_ok;
    if (cfg_mode == HRX_MODE_NRZ_26G) begin
      level_rule_broken = level_rule_broken || use_now[0] * 8 < use_total ||
          use_now[HRX_LEVELS-1] * 8 < use_total;
    end else begin
      for (int a = 0; a < HRX_LEVELS; a++) begin
        level_rule_broken = level_rule_broken || use_now[a] * 16 < use_total;
      end
    end
    near_now = near_q + (lvl_seq_valid_s5 ? LEVEL_SUM_W'(lvl_seq_near_s5) : '0);
    margin_rule_broken = (64'(near_now) << cfg_seq.lock_margin) > 64'(use_total);
    reset_margin_broken = near_now * 32 > use_total;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_q <= '0;
      near_q <= '0;
      spacing_low_q <= 1'b0;
    end else if (state_change || !monitoring || window_end) begin
      use_q <= '0;
      near_q <= '0;
      spacing_low_q <= 1'b0;
    end else begin
      use_q <= use_now;
      near_q <= near_now;
      spacing_low_q <= spacing_low_q || !lvl_seq_spacing_ok;
    end
  end

  a_level_rule_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
    monitoring && window_end && level_rule_broken |-> window_bad);

  a_margin_rule_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
    monitoring && window_end && margin_rule_broken |-> window_bad);

  a_level_rule_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    monitoring && window_end && !level_rule_broken && !margin_rule_broken |->
        window_bad == large_bad);

  // Cover points
  c_level_window_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
    state_q == HRX_SEQ_LOCKED && window_end && window_bad && !large_bad && level_rule_broken);

  c_level_detect_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
    state_q == HRX_SEQ_DETECT && window_end && window_bad && !large_bad && level_rule_broken);

  c_margin_window_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
    state_q == HRX_SEQ_LOCKED && window_end && window_bad && !large_bad && !level_rule_broken);

  c_margin_detect_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
    state_q == HRX_SEQ_DETECT && window_end && window_bad && !large_bad && !level_rule_broken);

  c_margin_lowered_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
    state_q == HRX_SEQ_LOCKED && window_end && !window_bad && reset_margin_broken);

  c_los_while_locked :
  cover property (@(posedge clk) disable iff (!rst_n) seq_csr_status.los_event && $past(locked));

  c_lol :
  cover property (@(posedge clk) disable iff (!rst_n) seq_csr_status.lol_event);

  c_lol_relock :
  cover property (@(posedge clk) disable iff (!rst_n) seq_csr_status.lock_event && lol_seen_q);

  c_watchdog_fires :
  cover property (@(posedge clk) disable iff (!rst_n)
    watchdog_expired && !(state_q inside {HRX_SEQ_RESET, HRX_SEQ_TIMEOUT}));

endmodule

bind hrx_seq hrx_seq_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .state_q(state_q),
    .seq_lane_ctrl(seq_lane_ctrl),
    .seq_lane_reload(seq_lane_reload),
    .seq_csr_status(seq_csr_status),
    .cfg_seq(cfg_q.seq),
    .cfg_dwell(cfg_q.dwell),
    .cfg_burst(cfg_q.burst),
    .cfg_load(cfg_load),
    .lf_seq_eye_hold_s7(lf_seq_eye_hold_s7),
    .sigdet_present(sigdet_present),
    .watchdog_run_q(watchdog_run_q),
    .watchdog_count_q(watchdog_count_q),
    .watchdog_expired(watchdog_expired),
    .window_end(window_end),
    .window_bad(window_bad),
    .state_change(state_change),
    .cfg_mode(cfg_q.mode),
    .lvl_seq_valid_s5(lvl_seq_valid_s5),
    .lvl_seq_levels_s5(lvl_seq_levels_s5),
    .lvl_seq_spacing_ok(lvl_seq_spacing_ok),
    .lvl_seq_near_s5(lvl_seq_near_s5),
    .large_bad(large_bad)
);
