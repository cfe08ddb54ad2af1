// Top-level test of a transmitter phase step on a locked lane, selected by +TEST=

import "DPI-C" function real hrx_tb_block_phase_peak(
  longint cycle,
  real centre
);

localparam real PhaseTrackingTarget = 0.06;
localparam int PhaseSettleBlocks = 64;

// CDR_PPM, the live targets and the live taps, for a look at what the loop
// and the next climb start from
task automatic phase_loop_state(input string name);
  logic [31:0] value;
  string text;
  apb_read(AddrCdrPpm, value);
  text = $sformatf("%s: CDR_PPM %0.1f ppm, LVL_TARGET_LIVE", name, $signed(value) / 16.0);
  for (int i = 0; i < 16; i++) begin
    apb_read(AdaptAddrTargetLive + 12'(4 * i), value);
    text = {text, $sformatf(" %0d", $signed(value))};
  end
  note(text);
  check_live_taps("phase_step");
endtask

// One block of the watch after a step: the largest phase error about the
// old lock point, and the last block outside the tracking target
task automatic phase_watch_block(input longint step_cycle, input real centre, inout real worst,
                                 inout longint last_outside, output longint last_seen);
  real deviation;
  @(negedge clk);
  last_seen = cycle - 1;
  deviation = hrx_tb_block_phase_peak(last_seen, centre);
  if (deviation > worst) worst = deviation;
  if (deviation > PhaseTrackingTarget) last_outside = last_seen;
  if (verbose > 0 && (cycle - step_cycle) % (verbose > 1 ? 8 : 64) == 0) begin
    note($sformatf("cycle %0d after the step: pi_code %0d, data phase %0.3f UI, error %0.3f UI",
                   cycle - step_cycle, pi_code, hrx_tb_block_phase(last_seen), deviation));
  end
endtask

// The transmitter's stream jumps by STEP_UI symbol periods while the lane is
// locked and carries on without a restart. A positive step makes every later
// sample land STEP_UI UI later in its symbol. The interface specification
// has no rule for a phase step, so we check the bounds it gives for slipped
// data and for the relock after a loss of lock, and report the rest.
task automatic test_phase_step();
  bit locked;
  longint lock_symbols;
  real step_ui;
  real centre;
  real peak_before;
  real worst;
  real errors_before;
  real bits_before;
  real bad_before;
  real slips_before;
  real slipped_before;
  real shift;
  real slipped_blocks;
  int falls_before;
  longint ui;
  longint step_cycle;
  longint watch_cycles;
  longint last_outside;
  longint last_seen;
  longint slip_cycle;
  longint fall_cycle;
  longint settle;
  longint relock;
  string settle_text;
  string fall_text;
  string relock_text;
  string tracked_text;

  if (!$value$plusargs("STEP_UI=%f", step_ui)) step_ui = 0.25;
  ui = longint'(SYMBOLS * ui_per_symbol(tx_mode));
  acquire(tx_mode, main_position, "phase_step", locked, lock_symbols);
  if (!locked) return;

  // Clean data and the lock point before the step
  run_data_phase("phase_step_before", centre, peak_before);
  phase_loop_state("before the step");
  check(hrx_sb_stat("slips") == 0.0 && hrx_sb_stat("slip_cycle") < 0.0, "phase_step_before_lock",
        $sformatf("%0.0f slipped symbols since lock, mean phase %0.4f UI, peak error %0.4f UI",
                  hrx_sb_stat("slips"), centre, peak_before));

  // Step, then follow the phase, the slips and pcs_valid. The watch runs
  // for twice the time the lock monitor needs to flag a lane that keeps
  // slipping, so a lone slip that it never flags still overruns the bound.
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  bad_before = hrx_sb_stat("bad_blocks");
  slips_before = hrx_sb_stat("slips");
  slipped_before = hrx_sb_stat("slipped_blocks");
  falls_before = pcs_falls;
  watch_cycles = 2 * (slip_to_fall_bound() + HRX_LANE_LAT);
  if (watch_cycles < data_cycles) watch_cycles = data_cycles;
  step_cycle = cycle;
  last_outside = step_cycle;
  worst = 0.0;
  hrx_tb_set("phase_step", step_ui);
  forever begin
    phase_watch_block(step_cycle, centre, worst, last_outside, last_seen);
    if (pcs_falls > falls_before) break;
    if (cycle - step_cycle >= watch_cycles) break;
  end
  fall_cycle = pcs_falls > falls_before ? pcs_fall_cycle : -1;
  slip_cycle = hrx_sb_stat("slip_cycle") >= real'(step_cycle) ?
      longint'(hrx_sb_stat("slip_cycle")) : -1;
  shift = hrx_sb_stat("shift");
  slipped_blocks = hrx_sb_stat("slipped_blocks") - slipped_before;
  phase_loop_state("after the watch");
  settle = last_seen - last_outside >= PhaseSettleBlocks ? last_outside + 1 - step_cycle : -1;

  note($sformatf(
       "step of %0.3f UI: largest phase error %0.4f UI from the old lock point to the nearest symbol, %0.0f slipped symbols (net %0.0f), %0.0f valid blocks with slipped data, %0.0f bit errors in %0.0f bad blocks of %0.0f bits",
       step_ui, worst, hrx_sb_stat("slips") - slips_before, shift, slipped_blocks,
       hrx_sb_stat("errors") - errors_before, hrx_sb_stat("bad_blocks") - bad_before,
       hrx_sb_stat("bits") - bits_before));
  if (step_ui > -0.5 && step_ui < 0.5) begin
    if (hrx_sb_stat("slips") != slips_before) tracked_text = "slipped";
    else if (fall_cycle >= 0) tracked_text = "slipped no symbol, but the lane lost lock";
    else tracked_text = "was tracked without a slip";
    note({"the step is below half a UI and ", tracked_text,
          ", for which the specification has no rule"});
  end

  // Slipped data with pcs_valid high, against the bound for a lane that
  // keeps slipping
  check(slipped_blocks <= real'(slip_to_fall_bound()), "phase_step_slipped_data", $sformatf(
        "%0.0f valid blocks carried slipped data, first on the PCS port %s, pcs_valid %s, bound %0d blocks (%0d UI)",
        slipped_blocks,
        slip_cycle < 0 ? "never" : $sformatf("%0d cycles after the step", slip_cycle - step_cycle),
        fall_cycle < 0 ? $sformatf("high through %0d cycles", watch_cycles) :
            $sformatf("fell %0d cycles after the step", fall_cycle - step_cycle),
        slip_to_fall_bound(), slip_to_fall_bound() * ui));

  // Relock after a fall, within the climb bound. We wait four times as
  // long, to tell a slow relock from none.
  relock = -1;
  if (fall_cycle >= 0) begin
    wait_relock(fall_cycle, 4 * relock_bound(), relock);
    check(relock >= 0 && relock <= relock_bound(), "phase_step_relock", $sformatf(
          "pcs_valid %s after its fall, bound %0d cycles (%0d UI), data phase %0.3f UI",
          relock < 0 ? "not back" : $sformatf("back %0d cycles (%0d UI)", relock, relock * ui),
          relock_bound(), relock_bound() * ui, hrx_tb_block_phase(cycle - 1)));
  end

  settle_text = settle < 0 ? "none" : $sformatf("%0d", settle * ui);
  fall_text = fall_cycle < 0 ? "none" : $sformatf("%0d", (fall_cycle - step_cycle) * ui);
  relock_text = relock < 0 ? "none" : $sformatf("%0d", relock * ui);
  $display(
      "RESULT step_ui=%0.3f peak_ui=%0.4f slips=%0.0f net_shift=%0.0f slipped_blocks=%0.0f errors=%0.0f bad_blocks=%0.0f fall_ui=%s settle_ui=%s relock_ui=%s bounds_ui=%0d,%0d",
      step_ui, worst, hrx_sb_stat("slips") - slips_before, shift, slipped_blocks,
      hrx_sb_stat("errors") - errors_before, hrx_sb_stat("bad_blocks") - bad_before, fall_text,
      settle_text, relock_text, slip_to_fall_bound() * ui, relock_bound() * ui);
  if (fall_cycle >= 0 && relock < 0) return;

  // The transmitter is back within the operating conditions, so the lane
  // tracks it with clean data from here on
  run_data(data_cycles, "phase_step_after");
endtask

`HRX_TB_TEST(phase_step)
