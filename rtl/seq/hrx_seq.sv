// Start-up sequencer and lock supervisor of the lane.
// We debounce signal detect, walk the clock recovery and the adaptation
// through a fixed climb to lock, and then watch the error rate, the spacing
// of the adapted levels, the use of each level and the share of decisions
// close to a threshold in windows.
// One acquisition watchdog bounds every climb however often signal detect
// comes and goes, and the locked state hosts the eye scan. A climb after a
// loss of lock, a loss of signal or a timeout asks the adaptation units to
// reload their state from the registers for as long as it stays in FREQ.
module hrx_seq
  import hrx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sigdet_async,
    input logic adc_valid,
    input hrx_cfg_t csr_lane_cfg,
    // Only the epoch of the s1 block is used
    /* verilator lint_off UNUSEDSIGNAL */
    input hrx_side_t tiadc_seq_side_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [7:0] lvl_seq_errors_s5,
    input logic lvl_seq_valid_s5,
    input hrx_level_count_t lvl_seq_levels_s5,
    input logic lvl_seq_spacing_ok,
    input logic [7:0] lvl_seq_near_s5,
    input logic lf_seq_eye_hold_s7,
    output hrx_seq_ctrl_t seq_lane_ctrl,
    output logic seq_lane_reload,
    output hrx_seq_status_t seq_csr_status
);

  localparam int SD_RUN_W = $bits(HRX_CFG_DEFAULT.seq.sd_debounce);
  localparam int STATE_COUNT_W = $bits(HRX_CFG_DEFAULT.seq.t_freq);
  localparam int WATCHDOG_W = $bits(HRX_CFG_DEFAULT.seq.watchdog);
  localparam int WINDOW_W = 1 << $bits(HRX_CFG_DEFAULT.seq.lock_window);
  localparam int ERR_SUM_W = $bits(HRX_CFG_DEFAULT.seq.lock_limit) + 1;
  localparam int LEVEL_SUM_W = WINDOW_W + HRX_LEVEL_COUNT_W;
  localparam int USE_W = LEVEL_SUM_W + HRX_LOCK_USE_SHIFT_PAM4;
  localparam int NEAR_W = LEVEL_SUM_W + (1 << $bits(HRX_CFG_DEFAULT.seq.lock_margin)) - 1;
  localparam int RUN_W = $bits(HRX_CFG_DEFAULT.seq.lock_good);
  localparam int EYE_COUNT_W = $bits(HRX_CFG_DEFAULT.mon.burst);
  localparam int DWELL_W = $bits(HRX_CFG_DEFAULT.mon.dwell);
  localparam logic [RUN_W-1:0] DETECT_LAST_WINDOW = '1;

  // hrx_lf loads its copy when a block reaches s5, four cycles after we load
  // at s1, and a scan enters EYE one cycle after our copy has the request at
  // the earliest. The first burst therefore waits until four cycles after the
  // last load, and the leading gap lasts at least three.
  localparam int COPY_LAG = 5 - 1;
  localparam int EYE_LEAD_MIN = COPY_LAG - 1;
  localparam int COPY_AGE_W = $clog2(COPY_LAG);
  localparam logic [COPY_AGE_W-1:0] COPY_AGE_READY = COPY_AGE_W'(COPY_LAG - 1);

  // Fields kept from the active bank
  typedef struct packed {
    hrx_mode_e mode;
    logic [HRX_FFE_POS_W-1:0] main_pos;
    hrx_cfg_seq_t seq;
    logic eye_en;
    logic [DWELL_W-1:0] dwell;
    logic [EYE_COUNT_W-1:0] burst;
  } seq_cfg_t;

  function automatic hrx_seq_ctrl_t ctrl_decode(input hrx_seq_state_e state, input logic burst);
    hrx_seq_ctrl_t ctrl;
    ctrl = '0;
    ctrl.cdr_gear = HRX_GEAR_FREQ;
    unique case (state)
      HRX_SEQ_FREQ: begin
      end
      HRX_SEQ_PHASE: begin
        ctrl.cdr_gear = HRX_GEAR_PHASE;
        ctrl.tiadc_adapt = 1'b1;
      end
      HRX_SEQ_ADAPT_LVL: begin
        ctrl.cdr_gear = HRX_GEAR_PHASE;
        ctrl.tiadc_adapt = 1'b1;
        ctrl.lvl_adapt = 1'b1;
      end
      HRX_SEQ_ADAPT_FFE: begin
        ctrl.cdr_gear = HRX_GEAR_PHASE;
        ctrl.tiadc_adapt = 1'b1;
        ctrl.lvl_adapt = 1'b1;
        ctrl.ffe_adapt = 1'b1;
      end
      HRX_SEQ_ADAPT_TGT: begin
        ctrl.cdr_gear = HRX_GEAR_PHASE;
        ctrl.tiadc_adapt = 1'b1;
        ctrl.lvl_adapt = 1'b1;
        ctrl.ffe_adapt = 1'b1;
        ctrl.tgt_adapt = 1'b1;
      end
      HRX_SEQ_DETECT, HRX_SEQ_LOCKED: begin
        ctrl.cdr_gear = HRX_GEAR_TRACK;
        ctrl.tiadc_adapt = 1'b1;
        ctrl.lvl_adapt = 1'b1;
        ctrl.ffe_adapt = 1'b1;
        ctrl.tgt_adapt = 1'b1;
        ctrl.detect_en = 1'b1;
        ctrl.lock = state == HRX_SEQ_LOCKED;
      end
      HRX_SEQ_EYE: begin
        ctrl.cdr_gear = HRX_GEAR_TRACK;
        ctrl.cdr_hold = burst;
        ctrl.detect_en = 1'b1;
        ctrl.lock = 1'b1;
        ctrl.eye_active = burst;
      end
      default: begin
        ctrl.cdr_hold = 1'b1;
        ctrl.cdr_freq_hold = 1'b1;
        ctrl.cdr_freq_clear = state == HRX_SEQ_TIMEOUT;
      end
    endcase
    return ctrl;
  endfunction

  localparam seq_cfg_t SEQ_CFG_RESET = '{
      mode: HRX_CFG_DEFAULT.lane.mode,
      main_pos: HRX_CFG_DEFAULT.ffe.main_pos,
      seq: HRX_CFG_DEFAULT.seq,
      eye_en: HRX_CFG_DEFAULT.mon.eye_en,
      dwell: HRX_CFG_DEFAULT.mon.dwell,
      burst: HRX_CFG_DEFAULT.mon.burst
  };

  // Configuration copy
  seq_cfg_t cfg_incoming;
  seq_cfg_t cfg_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cfg_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  hrx_cfg_t restart_old;
  hrx_cfg_t restart_new;
  logic cfg_load;
  logic cfg_restart;
  logic eye_request_set;
  logic eye_request_clear;

  assign cfg_incoming = '{
          mode: csr_lane_cfg.lane.mode,
          main_pos: csr_lane_cfg.ffe.main_pos,
          seq: csr_lane_cfg.seq,
          eye_en: csr_lane_cfg.mon.eye_en,
          dwell: csr_lane_cfg.mon.dwell,
          burst: csr_lane_cfg.mon.burst
      };

  hrx_cfg_copy #(
      .CFG_T(seq_cfg_t),
      .RESET_VALUE(SEQ_CFG_RESET)
  ) u_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(tiadc_seq_side_s1.epoch),
      .cfg_active(cfg_incoming),
      .cfg_local(cfg_q),
      .cfg_epoch(cfg_epoch),
      .cfg_load(cfg_load)
  );

  // Only mode and main position survive in the copy, so both sides of the
  // restart test are reduced to those two fields before the comparison.
  always_comb begin
    restart_old = '0;
    restart_old.lane.mode = cfg_q.mode;
    restart_old.ffe.main_pos = cfg_q.main_pos;
    restart_new = '0;
    restart_new.lane.mode = cfg_incoming.mode;
    restart_new.ffe.main_pos = cfg_incoming.main_pos;
  end

  assign cfg_restart = cfg_load && hrx_cfg_restarts(restart_old, restart_new);
  assign eye_request_set = cfg_load && cfg_incoming.eye_en && !cfg_q.eye_en;
  assign eye_request_clear = cfg_load && !cfg_incoming.eye_en;

  // Signal detect
  logic sigdet_sync;
  logic sigdet_raw;
  logic sigdet_present;
  logic [SD_RUN_W-1:0] sd_run_q;
  logic [SD_RUN_W-1:0] sd_run_next;

  hrx_sync #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_sigdet_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(sigdet_async),
      .sync_out(sigdet_sync)
  );

  assign sigdet_raw = sigdet_sync && adc_valid;
  assign sigdet_present = sigdet_raw &&
      (({1'b0, sd_run_q} + 1'b1) >= {1'b0, cfg_q.seq.sd_debounce});

  always_comb begin
    sd_run_next = '0;
    if (sigdet_raw) begin
      sd_run_next = (&sd_run_q) ? sd_run_q : sd_run_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_run_q <= '0;
    end else begin
      sd_run_q <= sd_run_next;
    end
  end

  // Registers of the climb
  hrx_seq_state_e state_q;
  hrx_seq_state_e state_next;
  logic state_change;
  logic [STATE_COUNT_W-1:0] state_count_q;
  logic [STATE_COUNT_W-1:0] state_count_next;
  logic [STATE_COUNT_W-1:0] state_timer;
  logic state_timer_done;
  logic climbing;
  logic locked;

  // Watchdog
  logic watchdog_run_q;
  logic watchdog_run_next;
  logic [WATCHDOG_W-1:0] watchdog_count_q;
  logic [WATCHDOG_W-1:0] watchdog_count_next;
  logic watchdog_expired;

  // Lock monitor
  logic [WINDOW_W-1:0] window_count_q;
  logic [WINDOW_W-1:0] window_count_next;
  logic [WINDOW_W-1:0] window_last;
  logic [ERR_SUM_W-1:0] err_sum_q;
  logic [ERR_SUM_W-1:0] err_sum_next;
  logic [ERR_SUM_W-1:0] err_sum_block;
  logic [ERR_SUM_W:0] err_sum_total;
  logic [7:0] block_errors;
  logic [RUN_W-1:0] good_run_q;
  logic [RUN_W-1:0] good_run_next;
  logic [RUN_W-1:0] bad_run_q;
  logic [RUN_W-1:0] bad_run_next;
  logic [RUN_W-1:0] detect_windows_q;
  logic [RUN_W-1:0] detect_windows_next;
  logic monitor_active;
  logic window_end;
  logic window_bad;
  logic [HRX_LEVELS-1:0][LEVEL_SUM_W-1:0] level_sum_q;
  logic [HRX_LEVELS-1:0][LEVEL_SUM_W-1:0] level_sum_next;
  logic [HRX_LEVELS-1:0][LEVEL_SUM_W-1:0] level_sum_block;
  logic [USE_W-1:0] level_total;
  logic level_rare;
  logic spacing_bad_q;
  logic spacing_bad_next;
  logic [LEVEL_SUM_W-1:0] near_sum_q;
  logic [LEVEL_SUM_W-1:0] near_sum_next;
  logic [LEVEL_SUM_W-1:0] near_sum_block;
  logic large_bad;
  logic near_bad;
  logic errors_bad;
  logic levels_bad;
  logic detect_settled;
  logic lock_found;
  logic lock_lost;
  logic detect_expired;

  // Eye scan
  logic eye_pending_q;
  logic eye_pending_next;
  logic eye_burst_q;
  logic eye_burst_next;
  logic [EYE_COUNT_W-1:0] eye_count_q;
  logic [EYE_COUNT_W-1:0] eye_count_next;
  logic [DWELL_W-1:0] eye_dwell_q;
  logic [DWELL_W-1:0] eye_dwell_next;
  logic [DWELL_W-1:0] eye_dwell_step;
  logic eye_part_end;
  logic eye_burst_end;
  logic eye_gap_long;
  logic eye_gap_end;
  logic eye_scan_done;
  logic [COPY_AGE_W-1:0] copy_age_q;
  logic [COPY_AGE_W-1:0] copy_age_next;
  logic copy_age_en;
  logic copies_ready;

  // Events
  logic lock_entry;
  logic lol_entry;
  logic los_entry;
  logic timeout_entry;
  logic eye_done_entry;

  // Reload after a fall
  logic fall_reload_q;
  logic fall_reload_next;

  assign climbing = state_q inside {HRX_SEQ_FREQ, HRX_SEQ_PHASE, HRX_SEQ_ADAPT_LVL,
                                    HRX_SEQ_ADAPT_FFE, HRX_SEQ_ADAPT_TGT, HRX_SEQ_DETECT};
  assign locked = state_q inside {HRX_SEQ_LOCKED, HRX_SEQ_EYE};

  // Timers of the fixed-length steps
  always_comb begin
    unique case (state_q)
      HRX_SEQ_FREQ: state_timer = cfg_q.seq.t_freq;
      HRX_SEQ_PHASE: state_timer = cfg_q.seq.t_phase;
      default: state_timer = cfg_q.seq.t_adapt;
    endcase
  end

  assign state_timer_done = ({1'b0, state_count_q} + 1'b1) >= {1'b0, state_timer};
  assign watchdog_expired = watchdog_run_q &&
      (({1'b0, watchdog_count_q} + 1'b1) >= {1'b0, cfg_q.seq.watchdog});

  // Window sums
  assign monitor_active = state_q inside {HRX_SEQ_DETECT, HRX_SEQ_LOCKED};
  assign block_errors = lvl_seq_valid_s5 ? lvl_seq_errors_s5 : '0;
  assign err_sum_total = {1'b0, err_sum_q} + (ERR_SUM_W + 1)'(block_errors);
  assign err_sum_block = err_sum_total[ERR_SUM_W] ? '1 : err_sum_total[ERR_SUM_W-1:0];
  assign window_last = (WINDOW_W'(1) << cfg_q.seq.lock_window) - 1'b1;
  assign window_end = window_count_q >= window_last;
  assign large_bad = err_sum_block > (ERR_SUM_W)'(cfg_q.seq.lock_limit);

  // Level use of the window so far. A window never holds more than 2^15
  // blocks of at most 255 decisions, so the sums do not overflow.
  always_comb begin
    level_total = '0;
    level_rare  = 1'b0;
    for (int a = 0; a < HRX_LEVELS; a++) begin
      level_sum_block[a] = level_sum_q[a] +
          (lvl_seq_valid_s5 ? LEVEL_SUM_W'(lvl_seq_levels_s5[a]) : '0);
      level_total = level_total + USE_W'(level_sum_block[a]);
    end
    for (int a = 0; a < HRX_LEVELS; a++) begin
      if (cfg_q.mode != HRX_MODE_NRZ_26G) begin
        level_rare = level_rare ||
            ((USE_W'(level_sum_block[a]) << HRX_LOCK_USE_SHIFT_PAM4) < level_total);
      end else if (a == 0 || a == HRX_LEVELS - 1) begin
        level_rare = level_rare ||
            ((USE_W'(level_sum_block[a]) << HRX_LOCK_USE_SHIFT_NRZ) < level_total);
      end
    end
  end

  // Margin check, against the decisions of the same valid blocks
  assign near_sum_block = near_sum_q + (lvl_seq_valid_s5 ? LEVEL_SUM_W'(lvl_seq_near_s5) : '0);
  assign near_bad = (NEAR_W'(near_sum_block) << cfg_q.seq.lock_margin) > NEAR_W'(level_total);
  assign errors_bad = large_bad || near_bad;

  assign levels_bad = level_rare || spacing_bad_q || !lvl_seq_spacing_ok;
  assign window_bad = errors_bad || levels_bad;

  // A bad window in DETECT means the taps and targets were adapted at another
  // phase, and they need time to follow the loop once it has moved. So after
  // one we lock no earlier than TA blocks after the last bad window ended,
  // timed by the step counter. The good run falls behind the window count at
  // the first bad window.
  assign detect_settled = (good_run_q == detect_windows_q) || state_timer_done;
  assign lock_found = (state_q == HRX_SEQ_DETECT) && window_end && !window_bad &&
      (({1'b0, good_run_q} + 1'b1) >= {1'b0, cfg_q.seq.lock_good}) && detect_settled;
  assign lock_lost = (state_q == HRX_SEQ_LOCKED) && window_end && window_bad &&
      (({1'b0, bad_run_q} + 1'b1) >= {1'b0, cfg_q.seq.lock_fail});
  assign detect_expired = (state_q == HRX_SEQ_DETECT) && window_end && !lock_found &&
      (detect_windows_q == DETECT_LAST_WINDOW);

  // Burst and gap ends
  assign eye_dwell_step = (&eye_dwell_q) ? eye_dwell_q : eye_dwell_q + 1'b1;
  assign eye_part_end = ({1'b0, eye_count_q} + 1'b1) >= {1'b0, cfg_q.burst};
  assign eye_burst_end = eye_part_end || (eye_dwell_step >= cfg_q.dwell);

  // A gap before any burst (dwell still 0) is the leading one. Every gap
  // also waits for hrx_lf to release the loop, so its last cycle runs closed.
  assign eye_gap_long = eye_part_end &&
      ((|eye_dwell_q) || eye_count_q >= EYE_COUNT_W'(EYE_LEAD_MIN - 1));
  assign eye_gap_end = eye_gap_long && !lf_seq_eye_hold_s7 && ((|eye_dwell_q) || copies_ready);
  assign eye_scan_done = !eye_burst_q && eye_gap_end && (|eye_dwell_q) &&
      (eye_dwell_q >= cfg_q.dwell);

  // Cycles since the last load
  assign copies_ready = !cfg_load && copy_age_q == COPY_AGE_READY;
  assign copy_age_en = cfg_load || copy_age_q != COPY_AGE_READY;
  assign copy_age_next = cfg_load ? '0 : copy_age_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_age_q <= COPY_AGE_READY;
    end else if (copy_age_en) begin
      copy_age_q <= copy_age_next;
    end
  end

  // Next state, in priority order
  always_comb begin
    state_next = state_q;
    state_change = 1'b0;
    lock_entry = 1'b0;
    lol_entry = 1'b0;
    los_entry = 1'b0;
    timeout_entry = 1'b0;
    eye_done_entry = 1'b0;

    if (state_q == HRX_SEQ_RESET || state_q == HRX_SEQ_TIMEOUT) begin
      state_next   = HRX_SEQ_WAIT_SD;
      state_change = 1'b1;
    end else if (watchdog_expired || detect_expired) begin
      state_next = HRX_SEQ_TIMEOUT;
      state_change = 1'b1;
      timeout_entry = 1'b1;
    end else if ((climbing || locked) && !sigdet_present) begin
      state_next = HRX_SEQ_WAIT_SD;
      state_change = 1'b1;
      los_entry = 1'b1;
    end else if ((climbing || locked) && cfg_restart) begin
      state_next   = HRX_SEQ_FREQ;
      state_change = 1'b1;
    end else begin
      unique case (state_q)
        HRX_SEQ_WAIT_SD: begin
          if (sigdet_present) begin
            state_next   = HRX_SEQ_FREQ;
            state_change = 1'b1;
          end
        end
        HRX_SEQ_FREQ: begin
          if (state_timer_done) begin
            state_next   = HRX_SEQ_PHASE;
            state_change = 1'b1;
          end
        end
        HRX_SEQ_PHASE: begin
          if (state_timer_done) begin
            state_next   = HRX_SEQ_ADAPT_LVL;
            state_change = 1'b1;
          end
        end
        HRX_SEQ_ADAPT_LVL: begin
          if (state_timer_done) begin
            state_next   = HRX_SEQ_ADAPT_FFE;
            state_change = 1'b1;
          end
        end
        HRX_SEQ_ADAPT_FFE: begin
          if (state_timer_done) begin
            state_next   = HRX_SEQ_ADAPT_TGT;
            state_change = 1'b1;
          end
        end
        HRX_SEQ_ADAPT_TGT: begin
          if (state_timer_done) begin
            state_next   = HRX_SEQ_DETECT;
            state_change = 1'b1;
          end
        end
        HRX_SEQ_DETECT: begin
          if (lock_found) begin
            state_next   = HRX_SEQ_LOCKED;
            state_change = 1'b1;
            lock_entry   = 1'b1;
          end
        end
        HRX_SEQ_LOCKED: begin
          if (lock_lost) begin
            state_next = HRX_SEQ_FREQ;
            state_change = 1'b1;
            lol_entry = 1'b1;
          end else if (eye_pending_q && !eye_request_clear) begin
            state_next   = HRX_SEQ_EYE;
            state_change = 1'b1;
          end
        end
        HRX_SEQ_EYE: begin
          if (eye_request_clear) begin
            state_next   = HRX_SEQ_LOCKED;
            state_change = 1'b1;
          end else if (eye_scan_done) begin
            state_next = HRX_SEQ_LOCKED;
            state_change = 1'b1;
            eye_done_entry = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Step timer and watchdog
  always_comb begin
    state_count_next = (&state_count_q) ? state_count_q : state_count_q + 1'b1;
    if (state_change || (state_q == HRX_SEQ_DETECT && window_end && window_bad)) begin
      state_count_next = '0;
    end

    watchdog_run_next   = watchdog_run_q;
    watchdog_count_next = watchdog_count_q;
    if (timeout_entry || lock_entry) begin
      watchdog_run_next   = 1'b0;
      watchdog_count_next = '0;
    end else if (state_change && state_next == HRX_SEQ_FREQ && !watchdog_run_q) begin
      watchdog_run_next   = 1'b1;
      watchdog_count_next = '0;
    end else if (watchdog_run_q && !(&watchdog_count_q)) begin
      watchdog_count_next = watchdog_count_q + 1'b1;
    end
  end

  // Lock monitor
  always_comb begin
    window_count_next = window_count_q;
    err_sum_next = err_sum_q;
    good_run_next = good_run_q;
    bad_run_next = bad_run_q;
    detect_windows_next = detect_windows_q;
    level_sum_next = level_sum_q;
    spacing_bad_next = spacing_bad_q;
    near_sum_next = near_sum_q;
    if (state_change) begin
      window_count_next = '0;
      err_sum_next = '0;
      level_sum_next = '0;
      near_sum_next = '0;
      spacing_bad_next = 1'b0;
      good_run_next = '0;
      bad_run_next = '0;
      detect_windows_next = '0;
    end else if (monitor_active) begin
      if (window_end) begin
        window_count_next = '0;
        err_sum_next = '0;
        level_sum_next = '0;
        near_sum_next = '0;
        spacing_bad_next = 1'b0;
        if (window_bad) begin
          good_run_next = '0;
          bad_run_next  = (&bad_run_q) ? bad_run_q : bad_run_q + 1'b1;
        end else begin
          good_run_next = (&good_run_q) ? good_run_q : good_run_q + 1'b1;
          bad_run_next  = '0;
        end
        detect_windows_next = (&detect_windows_q) ? detect_windows_q : detect_windows_q + 1'b1;
      end else begin
        window_count_next = window_count_q + 1'b1;
        err_sum_next = err_sum_block;
        level_sum_next = level_sum_block;
        near_sum_next = near_sum_block;
        spacing_bad_next = spacing_bad_q || !lvl_seq_spacing_ok;
      end
    end
  end

  // Eye-scan request, bursts and gaps
  always_comb begin
    eye_pending_next = eye_pending_q;
    if (eye_request_clear) begin
      eye_pending_next = 1'b0;
    end else if (eye_request_set) begin
      eye_pending_next = 1'b1;
    end else if (state_change && state_next == HRX_SEQ_EYE) begin
      eye_pending_next = 1'b0;
    end

    eye_burst_next = eye_burst_q;
    eye_count_next = eye_count_q;
    eye_dwell_next = eye_dwell_q;

    if (state_change) begin
      eye_burst_next = 1'b0;
      eye_count_next = '0;
      eye_dwell_next = '0;
    end else if (state_q == HRX_SEQ_EYE) begin
      if (eye_burst_q) begin
        eye_dwell_next = eye_dwell_step;
        if (eye_burst_end) begin
          eye_burst_next = 1'b0;
          eye_count_next = '0;
        end else begin
          eye_count_next = eye_count_q + 1'b1;
        end
      end else if (eye_gap_end) begin
        eye_burst_next = 1'b1;
        eye_count_next = '0;
      end else if (!eye_gap_long) begin
        eye_count_next = eye_count_q + 1'b1;
      end
    end
  end

  // A fall marks the next climb, which reloads until it leaves FREQ. A
  // timeout marks it too, because the climb that timed out may have adapted
  // on wrong decisions. hrx_lf turns the phase by half a UI at the timeout,
  // so the reloaded climb does not repeat the start that failed.
  always_comb begin
    fall_reload_next = fall_reload_q;
    if (lol_entry || los_entry || timeout_entry) begin
      fall_reload_next = 1'b1;
    end else if (state_change && state_next == HRX_SEQ_PHASE) begin
      fall_reload_next = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HRX_SEQ_RESET;
      state_count_q <= '0;
      watchdog_run_q <= 1'b0;
      watchdog_count_q <= '0;
      window_count_q <= '0;
      err_sum_q <= '0;
      good_run_q <= '0;
      bad_run_q <= '0;
      detect_windows_q <= '0;
      level_sum_q <= '0;
      near_sum_q <= '0;
      spacing_bad_q <= 1'b0;
      eye_pending_q <= 1'b0;
      eye_burst_q <= 1'b0;
      eye_count_q <= '0;
      eye_dwell_q <= '0;
      fall_reload_q <= 1'b0;
    end else begin
      state_q <= state_next;
      state_count_q <= state_count_next;
      watchdog_run_q <= watchdog_run_next;
      watchdog_count_q <= watchdog_count_next;
      window_count_q <= window_count_next;
      err_sum_q <= err_sum_next;
      good_run_q <= good_run_next;
      bad_run_q <= bad_run_next;
      detect_windows_q <= detect_windows_next;
      level_sum_q <= level_sum_next;
      near_sum_q <= near_sum_next;
      spacing_bad_q <= spacing_bad_next;
      eye_pending_q <= eye_pending_next;
      eye_burst_q <= eye_burst_next;
      eye_count_q <= eye_count_next;
      eye_dwell_q <= eye_dwell_next;
      fall_reload_q <= fall_reload_next;
    end
  end

  // Registered controls and status
  hrx_seq_ctrl_t ctrl_next;

  // Coarse FFE gear in the two climb steps that adapt the taps
  always_comb begin
    ctrl_next = ctrl_decode(state_next, eye_burst_next);
    ctrl_next.ffe_coarse = state_next inside {HRX_SEQ_ADAPT_FFE, HRX_SEQ_ADAPT_TGT};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_lane_ctrl  <= ctrl_decode(HRX_SEQ_RESET, 1'b0);
      seq_lane_reload <= 1'b0;
      seq_csr_status <= '0;
    end else begin
      seq_lane_ctrl <= ctrl_next;
      seq_lane_reload <= fall_reload_next && state_next == HRX_SEQ_FREQ;
      seq_csr_status.lock <= ctrl_next.lock;
      seq_csr_status.sigdet <= sigdet_present;
      seq_csr_status.timeout <= timeout_entry || (seq_csr_status.timeout && !lock_entry);
      seq_csr_status.eye_active <= ctrl_next.eye_active;
      seq_csr_status.seq_state <= state_next;
      seq_csr_status.lock_event <= lock_entry;
      seq_csr_status.lol_event <= lol_entry;
      seq_csr_status.los_event <= los_entry;
      seq_csr_status.timeout_event <= timeout_entry;
      seq_csr_status.eye_done_event <= eye_done_entry;
    end
  end

endmodule
