// Climb bounds from lane release and tracking under a long frequency ramp

localparam int LoopSignalDetectBlocks = 16;
localparam int LoopClimbLimit = 4;
localparam int LoopEventMargin = 64;
localparam real LoopRampPpmPerUs = 12.0;

// Registers of the bring-up, written while the lane is held in reset so that
// the implicit commit at its release loads them. Only the registers the run
// names are written: MODE, DETECT, LANE_CTRL, FFE_MAIN, and FFE_PRE1 and
// FFE_TAP when PRE1 or FFE_TAPS are given. The smaller build also scales the
// loop gains and the timers as the interface asks of its software.
// Waits for a rise of irq after the cycle since, at most limit cycles, and
// returns the cycle of the rise or -1
task automatic loop_wait_event(input longint since, input longint limit, output longint event_cycle);
  event_cycle = -1;
  while (cycle - since < limit) begin
    @(negedge clk);
    if (irq === 1'b1) begin
      // The reads before the wait may have run past the event, whose cycle
      // the edge monitor holds once it has run at this edge
      #1;
      event_cycle = irq_rise_cycle > since ? irq_rise_cycle : cycle;
      return;
    end
  end
endtask

task automatic loop_bring_up_in_reset(output bit free_taps_written);
  int taps[24];
  int main;
  bit pre1_written;
  // A choice between two string literals comes out padded to the longer one
  string reset_text = "at reset";
  string written_text = "written";
  string preset_text = "from the preset";
  string pre1_text;
  string taps_text;
  main = main_position;
  void'(hrx_tb_prepare_taps(
      {
        "dv/tests/cases/channel/",
        channel_name,
        tx_mode == int'(HRX_MODE_PAM4_53G) ? "_taps.txt" : "_26g_taps.txt"
      },
      tx_mode,
      main
  ));
  for (int j = 0; j < 24; j++) taps[j] = hrx_tb_tap(j);
  pre1_written = $test$plusargs("PRE1=");
  free_taps_written = $test$plusargs("FFE_TAPS=");
  void'(tap_knobs(main, taps));

  apb_write(AddrMode, 32'(tx_mode));
  apb_write(AddrDetect, 32'(detect));
  apb_write(AddrLaneCtrl, {16'h0, 8'd8, 6'h0, 1'(gray), 1'(precode)});
  if (free_taps_written) begin
    for (int j = 0; j < 24; j++) begin
      if (j != main && j != main - 1) apb_write(AddrFfeTap + 12'(4 * j), 32'(taps[j]) & 32'h1FF);
    end
  end
  apb_write(AddrFfeMain, {7'h0, 9'(taps[main]), 11'h0, 5'(main)});
  if (pre1_written && main > 0) apb_write(AddrFfePre1, 32'(taps[main-1]) & 32'h1FF);
  if (BlockScale > 1) begin
    apb_write(AddrCdrKp, 32'(HRX_CFG_DEFAULT.cdr.kp) - GainShift);
    apb_write(AddrCdrKi, 32'(HRX_CFG_DEFAULT.cdr.ki) - GainShift);
    apb_write(AddrSeqFreq, 32'(1024 * BlockScale));
    apb_write(AddrSeqPhase, 32'(512 * BlockScale));
    apb_write(AddrSeqAdapt, 32'(256 * BlockScale));
    apb_write(AddrSeqWatchdog, 32'(16384 * BlockScale));
  end
  apb_write(AddrIrqStatus, 32'h7F);
  apb_write(AddrIrqEnable, (32'h1 << IrqLock) | (32'h1 << IrqTimeout));

  pre1_text = pre1_written ? $sformatf("%0d", taps[main-1]) : reset_text;
  taps_text = free_taps_written ? written_text : preset_text;
  note($sformatf("FFE_MAIN %0d at position %0d, FFE_PRE1 %s, free taps %s", taps[main], main,
                 pre1_text, taps_text));
  for (int j = 0; j < 24; j++) programmed_taps[j] = taps[j];
  receive_as(tx_mode, main, precode, detect);
endtask

// The nrz_26g acquisition bound of the clock recovery covers the short and
// mid reaches at up to 200 ppm either way
function automatic bit loop_first_climb_bound_applies();
  return tx_mode == int'(HRX_MODE_NRZ_26G) && (channel_name == "short" || channel_name == "mid") &&
      ppm <= 200.0 && ppm >= -200.0;
endfunction

// Waits for the target step of the climb that the short watchdog ends and
// checks that its taps and targets have left their start values, so that the
// reload after the timeout has something to undo. DETECT is too short for
// the 40 reads at 144 symbols.
task automatic loop_check_forced_climb(input longint limit);
  logic [31:0] value;
  longint begin_cycle;
  begin_cycle = cycle;
  value = '0;
  while (cycle - begin_cycle < limit) begin
    apb_read(AddrStatus, value);
    if (value[11:8] == 4'(HRX_SEQ_ADAPT_TGT) || value[11:8] == 4'(HRX_SEQ_DETECT) ||
        value[ReloadStatusTimeout] || value[0]) break;
    wait_cycles(ReloadPollCycles);
  end
  check(value[11:8] == 4'(HRX_SEQ_ADAPT_TGT) || value[11:8] == 4'(HRX_SEQ_DETECT),
        "timeout_climb_forced_state", $sformatf(
        "STATUS 0x%08h (%s) %0d cycles into the climb that must time out", value,
        reload_state_name(value[11:8]), cycle - begin_cycle));
  reload_check_adapted("timeout_climb_forced", "in the target step of the climb that must time out",
                       1);
endtask

// Every climb from signal detect ends in lock or a timeout, and the climb
// after a timeout locks with pcs_valid back within the relock bound counted
// from the cycle IRQ_STATUS.timeout sets. In nrz_26g on the short and mid
// reaches the first climb must lock within its own bound. FORCE_TIMEOUT=1
// ends the first climb with a short SEQ_WATCHDOG in DETECT, half a window
// before it could lock, restores the reset watchdog once the timeout shows,
// and checks that the next climb starts from the registers.
task automatic test_timeout_climb();
  bit free_taps_written;
  bit locked;
  int climbs;
  int climb_limit;
  int timeouts;
  longint release_cycle;
  longint start;
  longint climb_start;
  longint event_cycle;
  longint timeout_cycle;
  longint lock_cycle;
  longint relock;
  longint first_bound;
  longint climb_watchdog;
  logic [31:0] events;
  int force_timeout;
  int keep_watchdog;
  longint short_watchdog;
  real errors_before;
  real bits_before;
  string relock_text;
  // A choice between two string literals comes out padded to the longer one
  string preset_word = "preset";
  string written_word = "written";

  if (!$value$plusargs("CLIMBS=%d", climb_limit)) climb_limit = LoopClimbLimit;
  first_bound = LoopSignalDetectBlocks + 3 + relock_bound();
  climb_watchdog = 16384 * BlockScale;
  if (!$value$plusargs("FORCE_TIMEOUT=%d", force_timeout)) force_timeout = 0;
  // Leaves the short watchdog in place, so that every climb times out. Only
  // to show that the relock check fails, never in a test list.
  if (!$value$plusargs("KEEP_WATCHDOG=%d", keep_watchdog)) keep_watchdog = 0;
  short_watchdog = reload_short_watchdog();

  // Lane reset with the configuration written, then release with the
  // signal present
  rst_n = 1'b0;
  wait_cycles(4);
  loop_bring_up_in_reset(free_taps_written);
  if (force_timeout != 0) begin
    apb_write(AddrSeqWatchdog, 32'(short_watchdog));
    note($sformatf("SEQ_WATCHDOG %0d blocks for the first climb", short_watchdog));
  end
  reload_mismatches = 0;
  reload_expect_bring_up(free_taps_written, $test$plusargs("PRE1="));
  release_lane(release_cycle, start);

  climbs = 1;
  timeouts = 0;
  locked = 1'b0;
  timeout_cycle = -1;
  lock_cycle = -1;
  climb_start = start;
  relock_text = "";
  errors_before = 0.0;
  bits_before = 0.0;
  while (climbs <= climb_limit) begin
    if (climbs == 1 && force_timeout != 0) loop_check_forced_climb(short_watchdog);
    loop_wait_event(climb_start, climb_watchdog + LoopEventMargin, event_cycle);
    check(event_cycle >= 0, "timeout_climb_end", $sformatf(
          "climb %0d %s", climbs, event_cycle >= 0 ? $sformatf(
          "ended %0d cycles after it started", event_cycle - climb_start) : $sformatf(
          "neither locked nor timed out within SEQ_WATCHDOG (%0d blocks)", climb_watchdog)));
    if (event_cycle < 0) break;
    apb_read(AddrIrqStatus, events);
    apb_write(AddrIrqStatus, 32'h7F);

    if (climbs == 1 && force_timeout != 0) begin
      check(events[IrqTimeout] && !events[IrqLock] &&
            event_cycle - start <= LoopSignalDetectBlocks + 3 + short_watchdog,
            "timeout_climb_forced", $sformatf(
            "IRQ_STATUS 0x%02h %0d cycles after release, SEQ_WATCHDOG %0d blocks", events[6:0],
            event_cycle - start, short_watchdog));
      if (keep_watchdog == 0) begin
        apb_write(AddrSeqWatchdog, 32'(climb_watchdog));
        apb_write(AddrCommit, 32'h1);
      end
      errors_before = hrx_sb_stat("errors");
      bits_before = hrx_sb_stat("bits");
    end

    if (events[IrqLock]) begin
      locked = 1'b1;
      lock_cycle = event_cycle;
      for (int i = 0; i < HRX_LANE_LAT + 8 && !pcs_valid; i++) @(negedge clk);
      // The edge monitor runs at the same negedge and records the rise
      #1;
    end

    // The short watchdog of FORCE_TIMEOUT ends the first climb before its
    // bound, so only the climbs after it are judged
    if (climbs == 1 && loop_first_climb_bound_applies() && force_timeout != 0) begin
      note("first climb ended by the short watchdog, its NRZ bound does not apply");
    end else if (climbs == 1 && loop_first_climb_bound_applies()) begin
      check(locked && lock_cycle - start <= first_bound, "timeout_climb_first", $sformatf(
            "first climb %s, bound %0d blocks from signal detect (%0d UI)",
            locked ? $sformatf("locked after %0d blocks", lock_cycle - start) : "timed out",
            first_bound, first_bound * SYMBOLS * ui_per_symbol(tx_mode)));
    end

    // The climb after the last timeout
    if (timeout_cycle >= 0) begin
      relock = locked && pcs_valid === 1'b1 ? pcs_rise_cycle - timeout_cycle : -1;
      check(relock >= 0 && relock <= relock_bound(), "timeout_climb_relock", $sformatf(
            "climb %0d after the timeout in cycle %0d: %s, bound %0d blocks", climbs,
            timeout_cycle, relock >= 0 ? $sformatf("pcs_valid back after %0d blocks", relock) :
            $sformatf("timed out again after %0d blocks", event_cycle - timeout_cycle),
            relock_bound()));
      relock_text = {relock_text, relock_text == "" ? "" : ",", relock >= 0 ?
                     $sformatf("%0d", relock) : "none"};
    end
    if (locked) break;

    check(events[IrqTimeout], "timeout_climb_event", $sformatf(
          "IRQ_STATUS 0x%02h at the end of climb %0d", events[6:0], climbs));
    if (!events[IrqTimeout]) break;
    timeouts++;
    timeout_cycle = event_cycle;
    climb_start = event_cycle;
    climbs++;

    // The climb after the forced timeout drops what the first one adapted
    if (climbs == 2 && force_timeout != 0) begin
      reload_check_climb("timeout_climb_reload", "the timeout", relock_bound());
    end
  end

  $display(
      "RESULT timeout_climb climbs=%0d timeouts=%0d lock_blocks=%0d relock_blocks=%s bound_blocks=%0d first_bound_blocks=%0d mode=%s channel=%s ppm=%0.1f taps=%s first_watchdog=%0d reload_mismatches=%0d",
      climbs > climb_limit ? climb_limit : climbs, timeouts, locked ? lock_cycle - start : -1,
      relock_text == "" ? "-" : relock_text, relock_bound(), first_bound, mode_name(tx_mode),
      channel_name, ppm, free_taps_written ? written_word : preset_word,
      force_timeout != 0 ? short_watchdog : climb_watchdog, reload_mismatches);
  if (timeouts == 0 && locked) note("the first climb locked, so no climb after a timeout ran");
  if (!locked) return;

  // Bits from the forced timeout on, so none between the relock and the
  // data run escapes
  if (force_timeout != 0) reload_check_data("timeout_climb", errors_before, bits_before);
  else run_data(data_cycles, "timeout_climb");
endtask

// Lock at the offset of PPM, then a triangle between +RAMP_PPM and -RAMP_PPM
// at the fastest ramp of the operating conditions for DATA_CYCLES, joined on
// its rising leg at the locked offset
task automatic test_ramp_hold();
  bit locked;
  longint lock_symbols;
  real peak;
  real leg_us;
  real lowest;
  real highest;
  int forward;
  int back;

  if (!$value$plusargs("RAMP_PPM=%f", peak)) peak = 100.0;
  leg_us = 2.0 * peak / LoopRampPpmPerUs;
  acquire(tx_mode, main_position, "ramp_hold", locked, lock_symbols);
  if (!locked) return;
  run_data(100, "ramp_hold_before");

  forward = wraps_forward;
  back = wraps_back;
  lowest = hrx_tb_ppm();
  highest = lowest;
  hrx_tb_set("ppm_ramp_ui", leg_us * 53125.0);
  hrx_tb_set("ppm_triangle", peak);
  hrx_ph_clear();
  phase_on = 1'b1;
  fork
    run_data(data_cycles, "ramp_hold");
    for (int i = 0; i < data_cycles; i++) begin
      @(negedge clk);
      if (hrx_tb_ppm() < lowest) lowest = hrx_tb_ppm();
      if (hrx_tb_ppm() > highest) highest = hrx_tb_ppm();
    end
  join
  phase_on = 1'b0;
  hrx_tb_set("ppm_ramp_ui", 0.0);

  check(lowest <= -0.98 * peak && highest >= 0.98 * peak, "ramp_hold_span", $sformatf(
        "transmitter offset from %0.1f to %0.1f ppm over %0d cycles, legs of %0.2f us", lowest,
        highest, data_cycles, leg_us));
  $display(
      "RESULT ramp_hold ramp_ppm=%0.1f..%0.1f leg_us=%0.2f phase_peak_ui=%0.4f slips=%0.0f errors=%0.0f wraps_forward=%0d wraps_back=%0d",
      lowest, highest, leg_us, hrx_ph_result("peak"), hrx_sb_stat("slips"), hrx_sb_stat("errors"),
      wraps_forward - forward, wraps_back - back);
endtask

task automatic run_loop_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "timeout_climb": test_timeout_climb();
    "ramp_hold": test_ramp_hold();
    default: found = 1'b0;
  endcase
endtask

`HRX_TB_GROUP(loop)
