# Acquisition bound of hrx_seq: lock or timeout within the watchdog time,
# and the reload after a loss of lock, a loss of signal or a timeout in
# exactly the FREQ cycles of the next climb
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL hrx_pkg.sv hrx_sync.sv hrx_cfg_copy.sv hrx_seq.sv seq_bound_top.sv --top seq_bound_top
prep -top seq_bound_top
async2sync

[files]
rtl/common/hrx_pkg.sv
rtl/common/hrx_sync.sv
rtl/common/hrx_cfg_copy.sv
rtl/seq/hrx_seq.sv

[file seq_bound_top.sv]
// Formal harness: small constant timers, everything else free
module seq_bound_top
  import hrx_pkg::*;
(
    input logic clk,
    input logic sigdet_async,
    input logic adc_valid,
    input logic block_epoch,
    input hrx_mode_e mode,
    input logic [HRX_FFE_POS_W-1:0] main_pos,
    input logic eye_en,
    input logic [7:0] errors,
    input logic errors_valid,
    input hrx_level_count_t levels,
    input logic spacing_ok,
    input logic [7:0] near,
    input logic eye_hold
);

  localparam int WATCHDOG = 24;
  localparam int COUNT_W = 6;
  localparam int DWELL = 3;
  localparam int BURST = 2;

  // hrx_lf returns the offset by at least one code a cycle for any nonzero
  // slew, however much of the slew tracking takes, and then holds the loop
  // for 9 more cycles. An offset is at most 64 codes, so its hold ends within
  // 73 cycles of the last burst cycle.
  localparam int HOLD_MAX = 64 + 9;
  localparam int HOLD_W = 7;

  logic rst_n = 1'b0;
  logic first_cycle = 1'b1;
  hrx_cfg_t cfg;
  hrx_side_t side;
  hrx_seq_ctrl_t ctrl;
  logic reload;
  hrx_seq_status_t status;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    first_cycle <= !rst_n;
  end

  always_comb begin
    cfg = HRX_CFG_DEFAULT;
    cfg.lane.mode = mode;
    cfg.ffe.main_pos = main_pos;
    cfg.seq.sd_debounce = 16'd2;
    cfg.seq.t_freq = 20'd2;
    cfg.seq.t_phase = 20'd2;
    cfg.seq.t_adapt = 20'd1;
    cfg.seq.watchdog = 24'(WATCHDOG);
    cfg.seq.lock_window = 4'd1;
    cfg.seq.lock_good = 4'd2;
    cfg.seq.lock_fail = 4'd2;
    cfg.seq.lock_limit = 16'd3;
    cfg.mon.eye_en = eye_en;
    cfg.mon.dwell = 16'(DWELL);
    cfg.mon.burst = 8'(BURST);
    side = '0;
    side.epoch = block_epoch;
  end

  hrx_seq dut (
      .clk(clk),
      .rst_n(rst_n),
      .sigdet_async(sigdet_async),
      .adc_valid(adc_valid),
      .csr_lane_cfg(cfg),
      .tiadc_seq_side_s1(side),
      .lvl_seq_errors_s5(errors),
      .lvl_seq_valid_s5(errors_valid),
      .lvl_seq_levels_s5(levels),
      .lvl_seq_spacing_ok(spacing_ok),
      .lvl_seq_near_s5(near),
      .lf_seq_eye_hold_s7(eye_hold),
      .seq_lane_ctrl(ctrl),
      .seq_lane_reload(reload),
      .seq_csr_status(status)
  );

  // The implicit commit at lane release brings the small timers
  always_comb begin
    if (first_cycle) assume (block_epoch);
  end

  // The hold lasts at most HOLD_MAX cycles outside the sequencer's own hold.
  // The assertions below hold for any hold, and the scan bound follows from
  // them and this bound.
  logic [HOLD_W-1:0] hold_run = '0;

  always_ff @(posedge clk) begin
    hold_run <= (eye_hold && !ctrl.cdr_hold) ? hold_run + 1'b1 : '0;
  end

  always_comb begin
    if (eye_hold && !ctrl.cdr_hold) assume (hold_run < HOLD_W'(HOLD_MAX));
  end

  // Scan phases seen from the outputs: gap cycles so far, cycles since the
  // last load, burst cycles in a row and burst cycles of the scan
  logic epoch_seen = 1'b0;
  logic eye_gap;
  logic [1:0] gap_run = '0;
  logic [2:0] load_age = '0;
  logic [1:0] burst_run = '0;
  logic [2:0] scan_burst_cycles = '0;

  assign eye_gap = status.seq_state == HRX_SEQ_EYE && !ctrl.eye_active;

  always_ff @(posedge clk) begin
    epoch_seen <= rst_n && block_epoch;
    if (!eye_gap) begin
      gap_run <= '0;
    end else if (!(&gap_run)) begin
      gap_run <= gap_run + 1'b1;
    end
    if (!rst_n || block_epoch != epoch_seen) begin
      load_age <= '0;
    end else if (!(&load_age)) begin
      load_age <= load_age + 1'b1;
    end
    burst_run <= ctrl.eye_active ? burst_run + 1'b1 : '0;
    if (status.seq_state != HRX_SEQ_EYE) begin
      scan_burst_cycles <= '0;
    end else if (ctrl.eye_active && !(&scan_burst_cycles)) begin
      scan_burst_cycles <= scan_burst_cycles + 1'b1;
    end
  end

  // A gap that has run three cycles ends in its first cycle with the hold
  // low and no load in the last four cycles. A gap after a burst needs only
  // B cycles and the hold low, whatever the loads.
  logic gap_may_end_q = 1'b0;
  logic later_gap_may_end_q = 1'b0;
  logic held_gap_q = 1'b0;

  always_ff @(posedge clk) begin
    gap_may_end_q <= rst_n && eye_gap && gap_run >= 2'd2 && !eye_hold &&
        block_epoch == epoch_seen && load_age >= 3'd3;
    later_gap_may_end_q <= rst_n && eye_gap && scan_burst_cycles != '0 &&
        gap_run >= 2'(BURST - 1) && !eye_hold;
    held_gap_q <= rst_n && eye_gap && eye_hold;
  end

  // Watchdog seen from the outputs
  hrx_seq_state_e state;
  logic climbing;
  logic locked;
  logic observe_run = 1'b0;
  logic [COUNT_W-1:0] observe_count = '0;

  assign state = status.seq_state;
  assign climbing = state inside {HRX_SEQ_FREQ, HRX_SEQ_PHASE, HRX_SEQ_ADAPT_LVL,
                                  HRX_SEQ_ADAPT_FFE, HRX_SEQ_ADAPT_TGT, HRX_SEQ_DETECT};
  assign locked = state inside {HRX_SEQ_LOCKED, HRX_SEQ_EYE};

  always_ff @(posedge clk) begin
    if (!rst_n || state == HRX_SEQ_LOCKED || state == HRX_SEQ_TIMEOUT) begin
      observe_run <= 1'b0;
      observe_count <= '0;
    end else if (state == HRX_SEQ_FREQ && !observe_run) begin
      observe_run <= 1'b1;
      observe_count <= COUNT_W'(1);
    end else if (observe_run && !(&observe_count)) begin
      observe_count <= observe_count + 1'b1;
    end
  end

  // Falls seen from the events, up to the next PHASE
  logic fall_seen = 1'b0;
  logic fall_mark;

  assign fall_mark = fall_seen || status.lol_event || status.los_event || status.timeout_event;

  always_ff @(posedge clk) begin
    fall_seen <= rst_n && fall_mark && state != HRX_SEQ_PHASE;
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      // Reload in exactly the FREQ cycles of a climb after a fall
      assert (reload == (state == HRX_SEQ_FREQ && fall_mark));
      assert (!reload || !(ctrl.lvl_adapt || ctrl.ffe_adapt || ctrl.tgt_adapt || ctrl.lock));
      // Lock or timeout within the watchdog time of the first FREQ cycle
      assert (!(observe_run && observe_count >= COUNT_W'(WATCHDOG)) ||
              state == HRX_SEQ_LOCKED || state == HRX_SEQ_TIMEOUT);
      // No climbing state outside a watched climb
      assert (!climbing || observe_run || state == HRX_SEQ_FREQ);
      // Lock only in the locked states
      assert (ctrl.lock == locked && status.lock == locked);
      // Eye scan only while locked
      assert (!ctrl.eye_active || (state == HRX_SEQ_EYE && ctrl.cdr_hold));
      // Every gap ends once it may, no burst outlasts B and no scan holds
      // more than D burst cycles
      assert (!gap_may_end_q || !eye_gap);
      assert (!later_gap_may_end_q || !eye_gap);
      assert (burst_run <= 2'(BURST));
      assert (scan_burst_cycles <= 3'(DWELL));
      // No burst starts and no scan ends after a held gap cycle, and the
      // first burst comes five or more cycles after the last load
      assert (!held_gap_q || eye_gap || state == HRX_SEQ_WAIT_SD || state == HRX_SEQ_FREQ ||
              (state == HRX_SEQ_LOCKED && !status.eye_done_event));
      assert (!ctrl.eye_active || scan_burst_cycles != '0 || load_age >= 3'd4);
      // The leading gap lasts three cycles even when the load is long past
      assert (!ctrl.eye_active || scan_burst_cycles != '0 || gap_run == 2'd3);
    end
  end

endmodule
