// Top-level tests, selected by +TEST=

localparam int LossReactionCycles = 8;
localparam int CommitFlightCycles = HRX_LANE_LAT;
// The restart block is loaded at the block boundary after the COMMIT write
// and leaves pcs_valid low when it reaches the port
localparam int RestartDropCycles = CommitFlightCycles + 2;

int wraps_forward;
int wraps_back;
int last_pi = -1;
longint latency_seen[3][24];
real ts_worst;
int ts_count;

// PI wrap counting on the code as it leaves the lane
always @(negedge clk) begin
  if (last_pi >= 0 && pi_code !== 'x) begin
    if (int'(pi_code) - last_pi < -64) wraps_forward++;
    if (int'(pi_code) - last_pi > 64) wraps_back++;
  end
  last_pi = int'(pi_code);
end

function automatic string mode_name(input int mode);
  case (mode)
    0: return "pam4_53g";
    1: return "pam4_26g";
    2: return "nrz_26g";
    default: return "unknown";
  endcase
endfunction

// Timestamp capture against the ADC model's sampling instant of the marked
// symbol, with the marker position and LATENCY_UI
task automatic ts_check(input string name);
  int markers_before;
  longint arm_cycle;
  longint count;
  logic [31:0] phase;
  logic [31:0] latency;
  logic [31:0] status;
  longint block;
  int position;
  int step;
  real truth;
  real reported;
  real error_steps;
  markers_before = marker_count;
  apb_write(AddrTsCapture, 32'h1);
  arm_cycle = apb_done_cycle;
  for (int i = 0; i < 4 * HRX_LANE_LAT && marker_count == markers_before; i++) @(negedge clk);
  wait_cycles(4);
  check(marker_count == markers_before + 1, {name, "_marker"}, $sformatf(
        "%0d markers on valid blocks after TS_CAPTURE", marker_count - markers_before));
  if (marker_count == markers_before) return;

  apb_read_ui_count(count);
  apb_read(AddrPiPhase, phase);
  apb_read(AddrLatencyUi, latency);
  apb_read(AddrStatus, status);
  check(status[7], {name, "_ts_valid"}, $sformatf("STATUS 0x%08h", status));

  block = marker_cycle - HRX_LANE_LAT - (rx_main > 0 ? 1 : 0);
  position = rx_main > 0 ? SYMBOLS - rx_main : 0;
  step = hrx_tb_block_rate(block) == 1 ? 2 : 1;
  truth = hrx_ts_truth(block, position);
  reported = real'(count) + real'(phase[6:0]) * step / 128.0;
  error_steps = (reported - truth) * 128.0 / step;
  ts_count++;
  if ((error_steps < 0 ? -error_steps : error_steps) > ts_worst) begin
    ts_worst = error_steps < 0 ? -error_steps : error_steps;
  end
  check(error_steps <= 2.0 && error_steps >= -2.0, {name, "_arrival"}, $sformatf(
        "UI_COUNT %0d PI_PHASE %0d reported %0.4f truth %0.4f UI, error %0.2f PI steps",
        count,
        phase[6:0],
        reported,
        truth,
        error_steps
        ));
  check(int'(phase[6:0]) == hrx_tb_block_pi(block), {name, "_pi_phase"}, $sformatf(
        "PI_PHASE %0d, code in effect for block %0d was %0d",
        phase[6:0],
        block,
        hrx_tb_block_pi(
            block
        )
        ));
  check(block - arm_cycle >= 1 && block - arm_cycle <= 4, {name, "_marked_block"}, $sformatf(
        "marked block %0d cycles after the TS_CAPTURE write", block - arm_cycle));
  check(longint'(latency[15:0]) == expected_latency_ui(rx_mode, rx_main), {name, "_latency_ui"},
        $sformatf(
        "LATENCY_UI %0d, expected %0d", latency[15:0], expected_latency_ui(rx_mode, rx_main)));
  if (latency_seen[rx_mode][rx_main] < 0) latency_seen[rx_mode][rx_main] = longint'(latency[15:0]);
  check(latency_seen[rx_mode][rx_main] == longint'(latency[15:0]), {name, "_latency_constant"},
        $sformatf("LATENCY_UI %0d, first seen %0d", latency[15:0], latency_seen[rx_mode][rx_main]));
endtask

// Signal loss and return, then lock again
task automatic loss_and_relock(input string name, input int gap, output bit locked);
  signal_off();
  wait_cycles(gap);
  signal_on();
  relock(name, int'(watchdog_cycles), locked);
endtask

// Switches receiver and transmitter to a mode and main position. The lane
// goes first and the transmitter follows once the restart has dropped
// pcs_valid. A new transmitter segment starts at a random phase, which is
// outside the operating conditions, so it must not reach a valid block of
// the old lock. Blocks in flight at the commit are checked under the old
// bank.
task automatic reconfigure(input int mode, input int main, input string name, output bit locked);
  bring_up(mode, detect, main, precode, 1'b1);
  while (pcs_valid === 1'b1 && cycle - commit_write_cycle <= RestartDropCycles) @(negedge clk);
  check(pcs_valid !== 1'b1, {name, "_restart_drop"}, $sformatf(
        "pcs_valid low %0d cycles after the restarting COMMIT", cycle - commit_write_cycle));
  hrx_tb_segment(mode, gray, precode, prbs);
  relock(name, int'(watchdog_cycles), locked);
endtask

task automatic test_top_acquire();
  bit locked;
  longint lock_symbols;
  logic [31:0] value;
  acquire(tx_mode, main_position, "acquire", locked, lock_symbols);
  if (!locked) return;
  if (tx_mode == int'(HRX_MODE_PAM4_53G) && SYMBOLS == 144) begin
    check(lock_symbols <= 400000, "acquire_target", $sformatf(
          "%0d UI from signal detect to lock, target 400000", lock_symbols));
  end else begin
    note($sformatf(
         "acquisition took %0d UI of %s at %0d symbols per block",
         lock_symbols,
         mode_name(
             tx_mode
         ),
         SYMBOLS
         ));
  end
  run_data(data_cycles, "acquire");
  check_live_taps("acquire");

  check_ppm_readout("acquire");
  // LATENCY_UI is set by a capture and reads zero before the first one
  apb_read(AddrLatencyUi, value);
  check(value == 32'h0, "acquire_latency_ui_before_capture",
        $sformatf("LATENCY_UI %0d before any capture, expected 0", value[15:0]));
  ts_check("acquire_ts");
  $display("RESULT lock_ui=%0d errors=%0.0f bits=%0.0f ber=%0.2e", lock_symbols, hrx_sb_stat(
           "errors"), hrx_sb_stat("bits"), hrx_sb_stat("errors") / hrx_sb_stat("bits"));
endtask

task automatic test_top_sj();
  bit locked;
  longint lock_symbols;
  int period_cycles;
  int measure_cycles;
  real peak;
  real bound;
  int allowed_errors;
  real errors_before;
  real bits_before;
  real errors;
  real bits;
  acquire(tx_mode, main_position, "sj", locked, lock_symbols);
  if (!locked) return;
  period_cycles  = int'(53.125e9 / (sj_mhz * 1e6) / (SYMBOLS * ui_per_symbol(tx_mode)));
  measure_cycles = data_cycles > 3 * period_cycles ? data_cycles : 3 * period_cycles;
  wait_cycles(200);
  hrx_ph_clear();
  phase_on = 1'b1;
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  run_data(measure_cycles, "sj");
  phase_on = 1'b0;
  peak = hrx_ph_result("peak");
  $display(
      "RESULT phase_peak_ui=%0.4f rms=%0.4f samples=%0.0f mode=%s sj=%0.3fUIpp@%0.2fMHz ppm=%0.1f",
      peak, hrx_ph_result("rms"), hrx_ph_result("count"), mode_name(tx_mode), sj_uipp, sj_mhz, ppm);
  check(peak <= 0.06, "sj_phase_error", $sformatf(
        "peak sampling-phase error %0.4f UI in %s, limit 0.06", peak, mode_name(tx_mode)));

  // Figures a run must not fall behind, where the target is a listed miss
  if ($value$plusargs("SJ_BOUND=%f", bound)) begin
    check(peak <= bound, "sj_peak_bound", $sformatf(
          "peak sampling-phase error %0.4f UI in %s, bound %0.4f UI", peak, mode_name(tx_mode),
          bound));
  end
  if ($value$plusargs("SJ_ERRORS=%d", allowed_errors)) begin
    errors = hrx_sb_stat("errors") - errors_before;
    bits = hrx_sb_stat("bits") - bits_before;
    check(errors <= real'(allowed_errors) && bits > 0.0, "sj_error_bound", $sformatf(
          "%0.0f bit errors in %0.0f bits under the jitter, at most %0d allowed", errors, bits,
          allowed_errors));
  end
endtask

// Loss of lock after LockFailWindows bad windows of the lock monitor, whose
// reset values (LOCK_CTRL, LOCK_LIMIT) the bring-up leaves in place
localparam int LockFailWindows = 3;
localparam int LockDetectWindows = 16;

// Sequencer timers as the bring-up programs them, in blocks
function automatic longint climb_blocks();
  longint freq_blocks;
  longint phase_blocks;
  longint adapt_blocks;
  freq_blocks  = fast_timers != 0 ? 512 : 1024;
  phase_blocks = fast_timers != 0 ? 256 : 512;
  adapt_blocks = fast_timers != 0 ? 128 : 256;
  return longint'(BlockScale) * (freq_blocks + phase_blocks + 3 * adapt_blocks);
endfunction

// Cycles from the first slipped block on the PCS port to the first block
// with pcs_valid low, when every window from the slip on is bad: its errors
// reach the monitor at s5, the window they land in may still end good, then
// LockFailWindows bad windows and two cycles to the port
function automatic longint slip_to_fall_bound();
  return longint'(LockFailWindows + 1) * (longint'(1) << lock_window_default()) + 6 -
      HRX_LANE_LAT;
endfunction

// Cycles from the fall of pcs_valid to its rise when the lane relocks on its
// first climb, DETECT taking all of its windows
function automatic longint relock_bound();
  return climb_blocks() + longint'(LockDetectWindows) * (longint'(1) << lock_window_default());
endfunction

task automatic test_pi_wrap();
  bit locked;
  longint lock_symbols;
  int forward;
  int back;
  int falls_before;
  real errors_before;
  real bits_before;
  real slips_before;
  longint step_cycle;
  longint watch_cycles;
  longint slip_cycle;
  longint fall_cycle;
  longint slip_to_fall;
  longint relock;
  longint ui;
  string slip_text;
  string relock_text;
  acquire(tx_mode, main_position, "pi_wrap", locked, lock_symbols);
  if (!locked) return;
  forward = wraps_forward;
  back = wraps_back;
  run_data(data_cycles, "pi_wrap_up");
  check(hrx_sb_stat("slips") == 0.0 && hrx_sb_stat("slip_cycle") < 0.0, "pi_wrap_up_slip",
        $sformatf("%0.0f slipped symbols at %0.1f ppm", hrx_sb_stat("slips"), ppm));

  // Step to -PPM, then watch for a slip and the fall of pcs_valid
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  slips_before = hrx_sb_stat("slips");
  falls_before = pcs_falls;
  step_cycle = cycle;
  watch_cycles = 100 + data_cycles;
  hrx_tb_set("ppm_live", -ppm);
  forever begin
    @(negedge clk);
    slip_cycle = longint'(hrx_sb_stat("slip_cycle"));
    if (pcs_falls > falls_before) break;
    if (slip_cycle < 0 && cycle - step_cycle >= watch_cycles) break;
    if (slip_cycle >= 0 && cycle - slip_cycle > 4 * slip_to_fall_bound() + watch_cycles) break;
  end
  fall_cycle = pcs_falls > falls_before ? pcs_fall_cycle : -1;
  ui = longint'(SYMBOLS * ui_per_symbol(tx_mode));
  check(hrx_sb_stat("errors") == errors_before && hrx_sb_stat("slips") == slips_before,
        "pi_wrap_step_data", $sformatf(
        "%0.0f bits checked after the step to %0.1f ppm, %0.0f errors, %0.0f slipped symbols",
        hrx_sb_stat(
            "bits"
        ) - bits_before,
        -ppm,
        hrx_sb_stat(
            "errors"
        ) - errors_before,
        hrx_sb_stat(
            "slips"
        ) - slips_before
        ));
  check(fall_cycle < 0, "pi_wrap_step_valid", $sformatf(
        "pcs_valid fell %0d times", pcs_falls - falls_before));

  // A slip must be flagged within the bound, then the lane relocks alone
  slip_to_fall = -1;
  if (slip_cycle >= 0) begin
    slip_to_fall = fall_cycle - slip_cycle;
    check(fall_cycle >= 0 && slip_to_fall <= slip_to_fall_bound(), "pi_wrap_slip_to_fall",
          $sformatf(
          "slip on the PCS port %0d cycles after the step, pcs_valid %s, bound %0d cycles (%0d UI)",
          slip_cycle - step_cycle,
          fall_cycle < 0 ? "did not fall" : $sformatf(
              "fell %0d cycles (%0d UI) later", slip_to_fall, slip_to_fall * ui),
          slip_to_fall_bound(),
          slip_to_fall_bound() * ui
          ));
  end
  relock = -1;
  if (fall_cycle >= 0) begin
    wait_relock(fall_cycle, 2 * relock_bound(), relock);
    check(relock >= 0 && relock <= relock_bound(), "pi_wrap_relock", $sformatf(
          "pcs_valid %s after its fall, bound %0d cycles (%0d UI)",
          relock < 0 ? "not back" : $sformatf("back %0d cycles (%0d UI)", relock, relock * ui),
          relock_bound(),
          relock_bound() * ui
          ));
  end
  if (slip_cycle < 0) slip_text = "none";
  else if (fall_cycle < 0) slip_text = "no_fall";
  else slip_text = $sformatf("%0d", slip_to_fall * ui);
  relock_text = relock < 0 ? "none" : $sformatf("%0d", relock * ui);
  $display("RESULT slip_to_fall_ui=%s relock_ui=%s step_ppm=%0.1f bounds_ui=%0d,%0d", slip_text,
           relock_text, -2.0 * ppm, slip_to_fall_bound() * ui, relock_bound() * ui);
  if (fall_cycle >= 0 && relock < 0) return;

  slips_before = hrx_sb_stat("slips");
  run_data(data_cycles, "pi_wrap_down");
  check(hrx_sb_stat("slips") == slips_before, "pi_wrap_down_slip", $sformatf(
        "%0.0f slipped symbols at %0.1f ppm", hrx_sb_stat("slips") - slips_before, -ppm));
  check(wraps_forward > forward && wraps_back > back, "pi_wrap_both", $sformatf(
        "%0d forward and %0d backward wraps of pi_code", wraps_forward - forward, wraps_back - back
        ));
endtask

// Fastest frequency ramp of the operating conditions
localparam real RampPpmPerUs = 12.0;

// The transmitter's offset ramps from +PPM to -PPM and back, with each leg
// RAMP_US long. By default the legs run at the fastest ramp of the operating
// conditions, 16.7 us at 100 ppm (a 30 kHz triangle).
task automatic test_pi_wrap_ramp();
  bit locked;
  longint lock_symbols;
  int forward;
  int back;
  int falls_before;
  real leg_us;
  real leg_ui;
  real errors_before;
  real bits_before;
  real lowest;
  real highest;
  real slips_before;
  real rate;
  longint run_cycles;
  if (!$value$plusargs("RAMP_US=%f", leg_us)) leg_us = 2.0 * (ppm < 0 ? -ppm : ppm) / RampPpmPerUs;
  rate = 2.0 * (ppm < 0 ? -ppm : ppm) / leg_us;
  acquire(tx_mode, main_position, "pi_wrap_ramp", locked, lock_symbols);
  if (!locked) return;
  run_data(100, "pi_wrap_ramp_before");

  forward = wraps_forward;
  back = wraps_back;
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  slips_before = hrx_sb_stat("slips");
  falls_before = pcs_falls;
  lowest = ppm;
  highest = ppm;
  leg_ui = leg_us * 53125.0;
  run_cycles = longint'(2.0 * leg_ui / (SYMBOLS * ui_per_symbol(tx_mode))) + 200;
  hrx_tb_set("ppm_ramp_ui", leg_ui);
  hrx_ph_clear();
  phase_on = 1'b1;
  for (longint i = 0; i < run_cycles; i++) begin
    @(negedge clk);
    if (hrx_tb_ppm() < lowest) lowest = hrx_tb_ppm();
    if (hrx_tb_ppm() > highest) highest = hrx_tb_ppm();
  end
  phase_on = 1'b0;
  hrx_tb_set("ppm_ramp_ui", 0.0);

  check(lowest <= -0.98 * (ppm < 0 ? -ppm : ppm) && highest >= 0.98 * (ppm < 0 ? -ppm : ppm),
        "pi_wrap_ramp_span", $sformatf(
        "transmitter offset from %0.1f to %0.1f ppm over %0d cycles, legs of %0.1f us", lowest,
        highest, run_cycles, leg_us));
  check(hrx_sb_stat("errors") == errors_before && hrx_sb_stat("bits") > bits_before,
        "pi_wrap_ramp_data", $sformatf(
        "%0.0f bits checked, %0.0f errors", hrx_sb_stat("bits") - bits_before,
        hrx_sb_stat("errors") - errors_before));
  check(hrx_sb_stat("slips") == slips_before, "pi_wrap_ramp_slip", $sformatf(
        "%0.0f slipped symbols at %0.1f ppm/us", hrx_sb_stat("slips") - slips_before, rate));
  check(pcs_falls == falls_before && pcs_valid === 1'b1, "pi_wrap_ramp_valid", $sformatf(
        "pcs_valid fell %0d times", pcs_falls - falls_before));
  check(wraps_forward > forward && wraps_back > back, "pi_wrap_ramp_both", $sformatf(
        "%0d forward and %0d backward wraps of pi_code", wraps_forward - forward, wraps_back - back
        ));
  $display(
      "RESULT ramp_ppm=%0.1f..%0.1f leg_us=%0.2f rate_ppm_us=%0.2f phase_peak_ui=%0.4f wraps_forward=%0d wraps_back=%0d",
      lowest, highest, leg_us, rate, hrx_ph_result("peak"), wraps_forward - forward,
      wraps_back - back);
endtask

task automatic test_los_relock();
  bit locked;
  longint lock_symbols;
  longint event_cycle;
  acquire(tx_mode, main_position, "los", locked, lock_symbols);
  if (!locked) return;
  run_data(200, "los_before");

  // Signal detect and the signal go away together
  pcs_fall_cycle = -1;
  event_cycle = cycle;
  signal_off();
  wait_cycles(40);
  check(pcs_fall_cycle >= 0 && pcs_fall_cycle - event_cycle <= LossReactionCycles,
        "los_sigdet_fall", $sformatf(
        "pcs_valid fell %0d cycles after signal detect dropped", pcs_fall_cycle - event_cycle));
  wait_cycles(60);
  signal_on();
  relock("los_sigdet", int'(watchdog_cycles), locked);
  if (!locked) return;
  run_data(200, "los_sigdet_after");

  // The ADC stops delivering blocks
  pcs_fall_cycle = -1;
  event_cycle = cycle;
  adc_valid = 1'b0;
  wait_cycles(100);
  check(pcs_fall_cycle >= 0 && pcs_fall_cycle - event_cycle <= LossReactionCycles,
        "los_adc_valid_fall", $sformatf(
        "pcs_valid fell %0d cycles after adc_valid dropped", pcs_fall_cycle - event_cycle));
  adc_valid = 1'b1;
  relock("los_adc_valid", int'(watchdog_cycles), locked);
  if (!locked) return;
  run_data(200, "los_adc_valid_after");
endtask

task automatic test_sigdet_flap();
  bit locked;
  longint start;
  longint lock_cycle;
  logic [31:0] value;
  int watchdog_blocks;
  int gap;
  if (!$value$plusargs("SEQ_WATCHDOG=%d", watchdog_blocks)) watchdog_blocks = 3000 * BlockScale;

  // Signal first arrives long after reset, beyond the acquisition watchdog,
  // which counts blocks at every size
  seq_watchdog_blocks = watchdog_blocks;
  bring_up(tx_mode, detect, main_position, precode);
  apb_write(AddrIrqEnable, (32'h1 << IrqLock) | (32'h1 << IrqTimeout));
  scoreboard_on = 1'b1;
  wait_cycles(watchdog_blocks + 500);
  // The watchdog only starts on signal detect, so waiting in WAIT_SD raises
  // nothing. The bring-up commit leaves commit_done set.
  apb_read(AddrIrqStatus, value);
  check(value == 32'h1 << IrqCommitDone, "flap_no_signal_quiet", $sformatf(
        "IRQ_STATUS 0x%02h after %0d cycles without signal, expected 0x%02h", value,
        watchdog_blocks + 500, 32'h1 << IrqCommitDone));
  apb_write(AddrIrqStatus, 32'h7F);
  signal_on();
  wait_lock(int'(watchdog_cycles), locked, lock_cycle);
  apb_read(AddrIrqStatus, value);
  check(locked, "flap_late_signal", $sformatf(
        "lock %0d cycles after a signal that came %0d cycles after reset",
        lock_cycle - sigdet_cycle,
        sigdet_cycle - origin_cycle
        ));
  if (!locked) return;
  run_data(200, "flap_late_signal");

  // Signal detect flapping faster than any wait timer but slower than its
  // debounce, so each return restarts the climb: lock or timeout must come
  // within the watchdog, counted from the first debounced detect
  apb_write(AddrIrqEnable, 32'h1 << IrqTimeout);
  apb_write(AddrIrqStatus, 32'h7F);
  start = cycle;
  irq_rise_cycle = -1;
  while (cycle - start < watchdog_blocks + 400 && irq_rise_cycle < 0) begin
    sigdet_async = 1'b0;
    wait_cycles(2 + $urandom_range(0, 8));
    sigdet_async = 1'b1;
    gap = 24 + $urandom_range(0, 300);
    for (int i = 0; i < gap && irq_rise_cycle < 0; i++) @(negedge clk);
  end
  apb_read(AddrIrqStatus, value);
  check(value[IrqTimeout] || value[IrqLock], "flap_bounded", $sformatf(
        "IRQ_STATUS 0x%02h, first event %0d cycles after flapping began (watchdog %0d blocks)",
        value,
        irq_rise_cycle - start,
        watchdog_blocks
        ));
  check(irq_rise_cycle >= 0 && irq_rise_cycle - start <= watchdog_blocks + 40, "flap_within_bound",
        $sformatf(
        "event %0d cycles after the first detect, bound %0d",
        irq_rise_cycle - start,
        watchdog_blocks + 40
        ));
  apb_write(AddrIrqEnable, 32'h1 << IrqLock);
  apb_write(AddrIrqStatus, 32'h7F);
  hrx_tb_set("signal", 1.0);
  sigdet_async = 1'b1;
  sigdet_cycle = cycle;
  wait_lock(int'(watchdog_cycles), locked, lock_cycle);
  check(locked, "flap_recover", $sformatf(
        "lock %0d cycles after signal detect settled", lock_cycle - sigdet_cycle));
  if (!locked) return;
  run_data(200, "flap_after");
endtask

// Lane reset alone in mid-traffic
task automatic test_reset_lane();
  bit locked;
  longint lock_symbols;
  logic [31:0] value;
  logic [31:0] mode_before;
  logic [31:0] main_before;
  bit error;
  int low_cycles;
  acquire(tx_mode, main_position, "reset_lane", locked, lock_symbols);
  if (!locked) return;
  run_data(200, "reset_lane_before");
  apb_read(AddrMode, mode_before);
  apb_read(AddrFfeMain, main_before);

  @(negedge clk);
  rst_n = 1'b0;
  wait_cycles(4);
  low_cycles = 0;
  for (int i = 0; i < 12; i++) begin
    @(negedge clk);
    if (pcs_valid !== 1'b0) low_cycles++;
  end
  check(low_cycles == 0, "reset_lane_pcs_low", $sformatf(
        "pcs_valid high in %0d reset cycles", low_cycles));
  apb_transfer(1'b0, AddrLatencyUi, 32'h0, 4'h0, value, error);
  check(error, "reset_lane_pslverr", "lane-side read during lane reset");
  apb_transfer(1'b1, AddrTsCapture, 32'h1, 4'hF, value, error);
  check(error, "reset_lane_ts_pslverr", "TS_CAPTURE during lane reset");
  apb_read(AddrStatus, value);
  check(value[5] && value[0] == 1'b0 && value[11:8] == 4'h0, "reset_lane_status", $sformatf(
        "STATUS 0x%08h during lane reset", value));
  apb_read(AddrMode, value);
  check(value == mode_before, "reset_lane_shadow_mode", $sformatf("MODE 0x%08h", value));
  apb_read(AddrFfeMain, value);
  check(value == main_before, "reset_lane_shadow_ffe_main", $sformatf("FFE_MAIN 0x%08h", value));

  // Release, with a lane-side access whose setup phase is the cycle in which
  // rst_n rises. Its first access cycle ends on the second edge, before the
  // lane leaves reset on the third, so it must answer PSLVERR.
  @(negedge clk);
  rst_n = 1'b1;
  origin_cycle = cycle + 3;
  hrx_sb_unalign();
  apb_transfer(1'b0, AddrLatencyUi, 32'h0, 4'h0, value, error, 1'b1);
  check(error && apb_waits == 1, "reset_lane_first_access", $sformatf(
        "LATENCY_UI read set up with the rst_n release: PSLVERR %0d, %0d wait states", error,
        apb_waits));
  wait_cycles(4);
  apb_transfer(1'b0, AddrLatencyUi, 32'h0, 4'h0, value, error);
  check(!error, "reset_lane_after_access", $sformatf(
        "LATENCY_UI read after the lane left reset, PSLVERR %0d", error));

  // Two more short resets for the edge of the window. Set up one cycle after
  // the release, the access is still judged before the third edge. Set up
  // two cycles after, it is judged after it.
  for (int delay = 1; delay <= 2; delay++) begin
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(6);
    rst_n = 1'b1;
    origin_cycle = cycle + 3;
    repeat (delay) @(negedge clk);
    apb_transfer(1'b0, AddrLatencyUi, 32'h0, 4'h0, value, error, 1'b1);
    check(error == (delay == 1) && apb_waits == 1, $sformatf(
          "reset_lane_access_%0d", delay), $sformatf(
          "LATENCY_UI read set up %0d cycles after the rst_n release: PSLVERR %0d, %0d wait states",
          delay, error, apb_waits));
  end

  relock("reset_lane", int'(watchdog_cycles), locked);
  if (!locked) return;
  run_data(200, "reset_lane_after");
  ts_check("reset_lane_ts");
endtask

// APB reset alone in mid-traffic
task automatic test_reset_apb();
  bit locked;
  longint lock_symbols;
  logic [31:0] value;
  bit error;
  real errors_before;
  int falls_before;
  acquire(tx_mode, main_position, "reset_apb", locked, lock_symbols);
  if (!locked) return;
  run_data(100, "reset_apb_before");
  apb_write(AddrIrqEnable, 32'h7F);
  apb_write(AddrIrqSet, 32'h40);
  wait_cycles(2);
  check(irq === 1'b1, "reset_apb_irq_set", "irq after IRQ_SET");

  errors_before = hrx_sb_stat("errors");
  falls_before  = pcs_falls;
  @(negedge clk);
  presetn = 1'b0;
  wait_cycles(10);

  // Release, with an access in the first cycle after it
  @(negedge clk);
  presetn = 1'b1;
  apb_transfer(1'b0, AddrId, 32'h0, 4'h0, value, error, 1'b1);
  check(!error && value == 32'h4852_5801, "reset_apb_first_access", $sformatf(
        "ID 0x%08h, PSLVERR %0d, %0d wait states", value, error, apb_waits));
  check(irq === 1'b0, "reset_apb_irq_clear", "irq after APB reset");
  apb_read(AddrIrqStatus, value);
  check(value == 0, "reset_apb_irq_status", $sformatf("IRQ_STATUS 0x%08h", value));
  apb_read(AddrIrqEnable, value);
  check(value == 0, "reset_apb_irq_enable", $sformatf("IRQ_ENABLE 0x%08h", value));
  apb_read(AddrMode, value);
  check(value == 0, "reset_apb_mode_default", $sformatf("MODE 0x%08h", value));
  apb_read(AddrDetect, value);
  check(value == 1, "reset_apb_detect_default", $sformatf("DETECT 0x%08h", value));
  apb_read(AddrLaneCtrl, value);
  check(value == 32'h0802, "reset_apb_lane_ctrl_default", $sformatf("LANE_CTRL 0x%08h", value));
  apb_read(AddrFfeMain, value);
  check(value == 32'h0080_0004, "reset_apb_ffe_main_default", $sformatf("FFE_MAIN 0x%08h", value));
  apb_read(AddrCdrKp, value);
  check(value == 8, "reset_apb_kp_default", $sformatf("CDR_KP 0x%08h", value));
  apb_read(AddrLockCtrl, value);
  check(value == {4'h0, LockMarginReset, 16'h1203, 4'h2, lock_window_default()},
        "reset_apb_lock_ctrl_default",
        $sformatf("LOCK_CTRL 0x%08h at %0d symbols", value, SYMBOLS));
  apb_read(AddrStatus, value);
  check(value[0], "reset_apb_lock_kept", $sformatf("STATUS 0x%08h", value));
  wait_cycles(200);
  check(hrx_sb_stat("errors") == errors_before && pcs_falls == falls_before && pcs_valid === 1'b1,
        "reset_apb_traffic", $sformatf(
        "%0.0f errors, %0d pcs_valid falls across the APB reset",
        hrx_sb_stat(
            "errors"
        ) - errors_before,
        pcs_falls - falls_before
        ));
endtask

// COMMIT twice back to back with no change: the second is held, then fires
task automatic test_commit_back2back();
  bit locked;
  longint lock_symbols;
  logic [31:0] status;
  logic [31:0] first;
  logic [31:0] value;
  acquire(tx_mode, main_position, "commit", locked, lock_symbols);
  if (!locked) return;
  run_data(100, "commit_before");
  apb_read(AddrStatus, first);
  apb_write(AddrCommit, 32'h1);
  apb_write(AddrCommit, 32'h1);
  apb_write(AddrCommit, 32'h1);
  apb_read(AddrStatus, status);
  check(status[2] && status[3], "commit_held", $sformatf("STATUS 0x%08h after three COMMITs", status
        ));
  check(status[12] != first[12], "commit_epoch_first", $sformatf(
        "epoch %0d then %0d", first[12], status[12]));
  wait_cycles(CommitFlightCycles + 4);
  apb_read(AddrStatus, value);
  check(value[2] && !value[3] && value[12] == first[12], "commit_second_fires", $sformatf(
        "STATUS 0x%08h one flight later", value));
  wait_cycles(CommitFlightCycles + 4);
  apb_read(AddrStatus, value);
  check(!value[2] && !value[3] && value[12] == first[12], "commit_merged", $sformatf(
        "STATUS 0x%08h two flights later, the held requests merged into one", value));
  run_data(200, "commit_after");
endtask

// A shadow write and COMMIT while a commit is in flight: the held commit
// carries the write
task automatic test_commit_inflight();
  bit locked;
  longint lock_symbols;
  longint write_cycle;
  real switch_cycle;
  acquire(tx_mode, main_position, "commit_inflight", locked, lock_symbols);
  if (!locked) return;
  run_data(100, "commit_inflight_before");
  apb_write(AddrCommit, 32'h1);
  write_cycle = apb_done_cycle;
  apb_write(AddrLaneCtrl, {16'h0, 8'd8, 6'h0, 1'(rx_gray), 1'(!rx_precode)});
  apb_write(AddrCommit, 32'h1);
  hrx_sb_bank(1, rx_mode, rx_gray, !rx_precode, rx_main);
  rx_precode = !rx_precode;
  wait_cycles(3 * CommitFlightCycles);
  switch_cycle = hrx_sb_stat("switch_cycle");
  check(switch_cycle > 0 && hrx_sb_stat("alternate") == 0, "commit_inflight_switch", $sformatf(
        "decoding switched to the new bank at output cycle %0.0f, %0.0f cycles after the first COMMIT",
        switch_cycle,
        switch_cycle - write_cycle
        ));
  check(switch_cycle - write_cycle >= 2 * CommitFlightCycles, "commit_inflight_held", $sformatf(
        "the held commit loaded %0.0f cycles after the first",
        switch_cycle - write_cycle - CommitFlightCycles
        ));
  run_data(200, "commit_inflight_after");
endtask

// Commit of one field under traffic, with each output block checked against
// the bank of its epoch
task automatic commit_field(input string name, input logic [11:0] addr, input logic [31:0] data,
                            input int new_precode);
  longint write_cycle;
  real switch_cycle;
  apb_write(addr, data);
  if (new_precode != rx_precode) hrx_sb_bank(1, rx_mode, rx_gray, new_precode, rx_main);
  apb_write(AddrCommit, 32'h1);
  write_cycle = apb_done_cycle;
  wait_cycles(2 * CommitFlightCycles);
  if (new_precode != rx_precode) begin
    switch_cycle = hrx_sb_stat("switch_cycle");
    check(switch_cycle > write_cycle && hrx_sb_stat("alternate") == 0, {name, "_switch"}, $sformatf(
          "new bank from output cycle %0.0f, %0.0f cycles after the COMMIT write",
          switch_cycle,
          switch_cycle - write_cycle
          ));
    check(
        switch_cycle - write_cycle >= HRX_LANE_LAT && switch_cycle - write_cycle <= HRX_LANE_LAT + 4,
        {name, "_epoch_edge"}, $sformatf(
        "first new-bank block %0.0f cycles after COMMIT", switch_cycle - write_cycle));
    rx_precode = new_precode;
  end
  run_data(150, name);
endtask

task automatic test_commit_detect();
  bit locked;
  longint lock_symbols;
  acquire(tx_mode, main_position, "commit_detect", locked, lock_symbols);
  if (!locked) return;
  run_data(100, "commit_detect_before");
  commit_field("commit_detect_slicer", AddrDetect, 32'(HRX_DETECT_SLICER), rx_precode);
  commit_field("commit_detect_dfe1", AddrDetect, 32'(HRX_DETECT_DFE1), rx_precode);
endtask

task automatic test_commit_precode();
  bit locked;
  longint lock_symbols;
  acquire(tx_mode, main_position, "commit_precode", locked, lock_symbols);
  if (!locked) return;
  run_data(100, "commit_precode_before");
  commit_field("commit_precode_flip", AddrLaneCtrl, {16'h0, 8'd8, 6'h0, 1'(rx_gray), 1'(!rx_precode)
               }, !rx_precode);
  commit_field("commit_precode_back", AddrLaneCtrl, {16'h0, 8'd8, 6'h0, 1'(rx_gray), 1'(!rx_precode)
               }, !rx_precode);
endtask

// A new main position restarts the start-up sequence
task automatic test_commit_ffe_main();
  bit locked;
  longint lock_symbols;
  int next_main;
  logic [31:0] value;
  acquire(tx_mode, main_position, "commit_ffe_main", locked, lock_symbols);
  if (!locked) return;
  run_data(100, "commit_ffe_main_before");
  next_main = main_position == 4 ? 7 : 4;
  pcs_fall_cycle = -1;
  hrx_sb_unalign();
  bring_up(tx_mode, detect, next_main, precode, 1'b1);
  wait_cycles(HRX_LANE_LAT + 8);
  check(pcs_fall_cycle >= 0, "commit_ffe_main_restart", "pcs_valid fell after the FFE_MAIN commit");
  relock("commit_ffe_main", int'(watchdog_cycles), locked);
  if (!locked) return;
  run_data(200, "commit_ffe_main_after");
  ts_check("commit_ffe_main_ts");
  check_every_block("commit_ffe_main");
endtask

task automatic test_mode_switch();
  bit locked;
  longint lock_symbols;
  acquire(tx_mode, main_position, "mode_switch", locked, lock_symbols);
  if (!locked) return;
  run_data(200, "mode_switch_before");
  pcs_fall_cycle = -1;
  reconfigure(to_mode, main_position, "mode_switch", locked);
  check(pcs_fall_cycle >= 0, "mode_switch_restart", "pcs_valid fell for the restart");
  if (!locked) return;
  run_data(data_cycles, "mode_switch_after");
  ts_check("mode_switch_ts");
  check_every_block("mode_switch");
endtask

// Every valid block of the run, not only those of the data windows. The
// stimulus stays within the operating conditions of the interface
// specification whenever pcs_valid can be high, so each such block must be
// correct, and no symbol may be lost or repeated within a lock.
task automatic check_every_block(input string name);
  check(hrx_sb_stat("errors") == 0.0 && hrx_sb_stat("bits") > 0.0, {name, "_all_data"}, $sformatf(
        "%0.0f bit errors in %0.0f bits of %0.0f valid blocks (%0.0f not aligned) over the run",
        hrx_sb_stat("errors"), hrx_sb_stat("bits"), hrx_sb_stat("blocks"),
        hrx_sb_stat("unaligned")));
  check(hrx_sb_stat("slips") == 0.0, {name, "_no_slip"}, $sformatf(
        "%0.0f slipped symbols within a lock", hrx_sb_stat("slips")));
  check(hrx_sb_stat("idle_errors") == 0.0, {name, "_idle_outputs"}, $sformatf(
        "%0.0f blocks with pcs_valid low carried a set bit", hrx_sb_stat("idle_errors")));
endtask

// Timestamps over relocks, in each mode and at two main positions
task automatic test_ts_relock();
  ts_relock_run();
  check_every_block("ts_relock");
endtask

task automatic ts_relock_run();
  bit locked;
  longint lock_symbols;
  string modes;
  int mode_list[$];
  int main_list[$];
  int first;
  int second;
  if (!$value$plusargs("TS_MODES=%s", modes)) modes = "all";
  if (modes == "all") mode_list = '{0, 1, 2};
  else mode_list.push_back(mode_code(modes));
  if (!$value$plusargs("MAIN2=%d", second)) second = 9;
  main_list = '{main_position, second};

  first = 1;
  foreach (mode_list[i]) begin
    foreach (main_list[j]) begin
      if (first) begin
        if (mode_list[i] != tx_mode) hrx_tb_segment(mode_list[i], gray, precode, prbs);
        acquire(mode_list[i], main_list[j], "ts", locked, lock_symbols);
        first = 0;
      end else begin
        reconfigure(mode_list[i], main_list[j], "ts", locked);
      end
      if (!locked) return;
      wait_cycles(20);
      ts_check($sformatf("ts_%s_m%0d_lock", mode_name(mode_list[i]), main_list[j]));
      for (int r = 0; r < relocks; r++) begin
        loss_and_relock($sformatf("ts_%s_m%0d_%0d", mode_name(mode_list[i]), main_list[j], r), 60,
                        locked);
        if (!locked) return;
        wait_cycles(20);
        ts_check($sformatf("ts_%s_m%0d_%0d", mode_name(mode_list[i]), main_list[j], r));
      end
      run_data(100, $sformatf("ts_%s_m%0d", mode_name(mode_list[i]), main_list[j]));
    end
  end
  $display("RESULT timestamps=%0d worst_error_pi_steps=%0.2f", ts_count, ts_worst);
endtask

// The ADC pauses while locked; the UI counter keeps running
task automatic test_ui_pause();
  bit locked;
  longint lock_symbols;
  acquire(tx_mode, main_position, "ui_pause", locked, lock_symbols);
  if (!locked) return;
  ts_check("ui_pause_before");
  adc_valid = 1'b0;
  wait_cycles(1000);
  adc_valid = 1'b1;
  relock("ui_pause", int'(watchdog_cycles), locked);
  if (!locked) return;
  wait_cycles(20);
  ts_check("ui_pause_after");
  run_data(200, "ui_pause_after");
endtask

// Offset trims against the ADC model's slice offsets once the loop has
// settled. A trim is the integer part of its integrator, so it rests up to
// one code below four times its slice's offset in LSB, and we allow half a
// code more for noise and what is left of the settling.
localparam real TrimOffsetLimit = 1.5;

task automatic test_tiadc_trims();
  bit locked;
  longint lock_symbols;
  logic [31:0] value;
  int misses;
  real worst;
  real trim_sum;
  real want_sum;
  acquire(tx_mode, main_position, "trims", locked, lock_symbols);
  if (!locked) return;
  run_data(data_cycles, "trims");

  misses = 0;
  worst = 0.0;
  trim_sum = 0.0;
  want_sum = 0.0;
  for (int s = 0; s < ADC_SLICES; s++) begin
    int trim;
    real want;
    real miss;
    apb_read(EyeAddrTrimLive + 12'(4 * s), value);
    trim = int'($signed(value[5:0]));
    want = 4.0 * hrx_tb_slice_offset(s);
    miss = real'(trim) - want;
    trim_sum += real'(trim);
    want_sum += want;
    if (miss < 0.0) miss = -miss;
    if (miss > worst) worst = miss;
    if (miss > TrimOffsetLimit) begin
      misses++;
      note($sformatf("slice %0d offset trim %0d, four times its offset %0.2f", s, trim, want));
    end
  end
  check(misses == 0, "trims_offset", $sformatf(
        "%0d of %0d offset trims more than %0.1f codes from four times their slice's offset, worst %0.2f",
        misses, ADC_SLICES, TrimOffsetLimit, worst));
  $display("RESULT tiadc_trims mean_trim=%0.2f mean_want=%0.2f worst=%0.2f misses=%0d blocks=%0d",
           trim_sum / ADC_SLICES, want_sum / ADC_SLICES, worst, misses, data_cycles);
endtask

// Reset window of the lock monitor: 2^6 blocks at 144 symbols, and in a
// smaller build the largest window that holds no more symbols than that
function automatic logic [3:0] lock_window_default();
  int window;
  window = 6;
  while ((SYMBOLS << (window + 1 - 6)) <= 144) window++;
  return 4'(window);
endfunction

// Test list. Each test is started in a process of its own, because Verilator
// compiles a process into one coroutine, and a coroutine that holds every
// test is too large for gcc to optimize. A test is added with one line here,
// and a file of tests with its own run_<name>_test dispatcher with one
// HRX_TB_GROUP line.
`HRX_TB_TEST(top_acquire)
`HRX_TB_TEST(top_sj)
`HRX_TB_TEST(pi_wrap)
`HRX_TB_TEST(pi_wrap_ramp)
`HRX_TB_TEST(los_relock)
`HRX_TB_TEST(sigdet_flap)
`HRX_TB_TEST(reset_lane)
`HRX_TB_TEST(reset_apb)
`HRX_TB_TEST(commit_back2back)
`HRX_TB_TEST(commit_inflight)
`HRX_TB_TEST(commit_detect)
`HRX_TB_TEST(commit_precode)
`HRX_TB_TEST(commit_ffe_main)
`HRX_TB_TEST(mode_switch)
`HRX_TB_TEST(ts_relock)
`HRX_TB_TEST(ui_pause)
`HRX_TB_TEST(tiadc_trims)
`HRX_TB_GROUP(mlse)
`HRX_TB_GROUP(adapt)
`HRX_TB_GROUP(mon)
`HRX_TB_GROUP(nrz)
`HRX_TB_GROUP(long)
`HRX_TB_GROUP(reach)

// Power-up, then the test's own process takes over. We return only when no
// process took the name.
task automatic run_test();
  for (int m = 0; m < 24; m++) for (int k = 0; k < 3; k++) latency_seen[k][m] = -1;
  power_up();
  test_start = 1'b1;
  if (test_listed.exists(test_name)) forever @(test_start);
  wait (test_groups_declined == test_groups);
  check(1'b0, "setup", {"unknown test ", test_name});
endtask
