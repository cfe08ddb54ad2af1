// Top-level test of a transmitter frequency step on a locked lane, selected by +TEST=

localparam real FreqStepLimitPpm = 40.0;
localparam real FreqOffsetLimitPpm = 200.0;
localparam int FreqSettleConstants = 5;

function automatic real freq_abs(input real value);
  return value < 0.0 ? -value : value;
endfunction

function automatic string ppm_text(input real value);
  return $sformatf("%s%0.1f ppm", value < 0.0 ? "-" : "+", freq_abs(value));
endfunction

// Shifts as the bring-up programs them
function automatic int freq_step_kp();
  return cdr_kp >= 0 ? cdr_kp : int'(HRX_CFG_DEFAULT.cdr.kp) - GainShift;
endfunction

function automatic int freq_step_ki();
  return cdr_ki >= 0 ? cdr_ki : int'(HRX_CFG_DEFAULT.cdr.ki) - GainShift;
endfunction

// Blocks for the loop to settle after a step. The proportional path answers
// within a few tens of blocks, and the integral path then takes over the new
// frequency with a time constant just under 2^(ki - kp) blocks (256 with the
// reset shifts at either size). Five of them leave under 1 % of the phase
// error that the proportional path held.
function automatic longint freq_settle_blocks();
  return longint'(FreqSettleConstants) << (freq_step_ki() - freq_step_kp());
endfunction

// The settling blocks, then the longest that a lock-monitor fall caused by
// the last of them can take to reach the port
function automatic longint freq_watch_cycles();
  return freq_settle_blocks() + slip_to_fall_bound() + HRX_LANE_LAT;
endfunction

// One xorshift draw from the seed, in 0 to span - 1
function automatic int freq_step_draw(input int span);
  logic [31:0] state;
  state = 32'h9E37_79B9 ^ 32'(seed);
  if (state == 0) state = 1;
  repeat (4) begin
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
  end
  return int'(state % 32'(span));
endfunction

// The transmitter locks at PPM (by default -STEP_PPM / 2) and steps by
// STEP_PPM at a seeded cycle. A step of at most 40 ppm that ends within
// +/-200 ppm is within the operating conditions, and the lane must carry it
// without a slip, an error or a fall of pcs_valid. A larger step may slip,
// and then the slipped data, the fall of pcs_valid and the relock are held
// to the bounds of the interface specification.
task automatic test_freq_step();
  bit locked;
  bit in_conditions;
  bit end_in_range;
  bit settled;
  longint lock_symbols;
  real step_ppm;
  real from_ppm;
  real to_ppm;
  real centre;
  real peak_before;
  real worst;
  real errors_before;
  real bits_before;
  real bad_before;
  real slips_before;
  real slipped_before;
  real alignments_before;
  real step_errors;
  real step_bits;
  real step_slips;
  real slipped_blocks;
  real after_errors;
  real after_bits;
  int falls_before;
  int delay;
  longint ui;
  longint step_cycle;
  longint watch_cycles;
  longint watched;
  longint last_outside;
  longint last_seen;
  longint slip_cycle;
  longint fall_cycle;
  longint slip_to_fall;
  longint relock;
  string outcome;
  string conditions_text;
  string settle_text;
  string fall_text;
  string relock_text;
  string after_text;

  if (!$value$plusargs("STEP_PPM=%f", step_ppm)) step_ppm = FreqStepLimitPpm;
  from_ppm = $test$plusargs("PPM=") ? ppm : -step_ppm / 2.0;
  to_ppm = from_ppm + step_ppm;
  end_in_range = freq_abs(from_ppm) <= FreqOffsetLimitPpm && freq_abs(to_ppm) <= FreqOffsetLimitPpm;
  in_conditions = end_in_range && freq_abs(step_ppm) <= FreqStepLimitPpm;
  ui = longint'(SYMBOLS * ui_per_symbol(tx_mode));
  watch_cycles = freq_watch_cycles();
  ppm = from_ppm;
  hrx_tb_set("ppm_live", from_ppm);
  if (in_conditions) conditions_text = "within";
  else conditions_text = "outside";
  note($sformatf(
       "step of %s from %s to %s, %s the operating conditions, watched for %0d blocks (%0d settling, kp %0d, ki %0d)",
       ppm_text(step_ppm), ppm_text(from_ppm), ppm_text(to_ppm), conditions_text, watch_cycles,
       freq_settle_blocks(), freq_step_kp(), freq_step_ki()));

  acquire(tx_mode, main_position, "freq_step", locked, lock_symbols);
  if (!locked) return;

  // Clean data and the lock point before the step
  run_data_phase("freq_step_before", centre, peak_before);
  check(hrx_sb_stat("slips") == 0.0 && hrx_sb_stat("slip_cycle") < 0.0, "freq_step_lock_clean",
        $sformatf("%0.0f slipped symbols since lock at %s, expected 0, mean phase %0.4f UI, peak error %0.4f UI",
                  hrx_sb_stat("slips"), ppm_text(from_ppm), centre, peak_before));

  // The step lands anywhere in a lock-monitor window, so the seeds cover
  // the window phase that the fall bound depends on
  delay = freq_step_draw(1 << lock_window_default());
  wait_cycles(delay);
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  bad_before = hrx_sb_stat("bad_blocks");
  slips_before = hrx_sb_stat("slips");
  slipped_before = hrx_sb_stat("slipped_blocks");
  alignments_before = hrx_sb_stat("alignments");
  falls_before = pcs_falls;
  step_cycle = cycle;
  last_outside = step_cycle - 1;
  worst = 0.0;
  hrx_tb_set("ppm_live", to_ppm);
  ppm = to_ppm;

  // Watch until pcs_valid falls or the watch ends. After a slip the watch
  // goes on to twice the fall bound, to measure a late fall as well.
  forever begin
    phase_watch_block(step_cycle, centre, worst, last_outside, last_seen);
    slip_cycle = hrx_sb_stat("slip_cycle") >= real'(step_cycle) ?
        longint'(hrx_sb_stat("slip_cycle")) : -1;
    if (pcs_falls > falls_before) break;
    if (cycle - step_cycle >= watch_cycles &&
        (slip_cycle < 0 || cycle - slip_cycle > 2 * slip_to_fall_bound())) break;
  end
  watched = cycle - step_cycle;
  fall_cycle = pcs_falls > falls_before ? pcs_fall_cycle : -1;
  step_errors = hrx_sb_stat("errors") - errors_before;
  step_bits = hrx_sb_stat("bits") - bits_before;
  step_slips = hrx_sb_stat("slips") - slips_before;
  slipped_blocks = hrx_sb_stat("slipped_blocks") - slipped_before;
  settled = fall_cycle < 0 && last_seen - last_outside >= PhaseSettleBlocks;
  if (step_slips == 0.0 && slipped_blocks == 0.0 && step_errors == 0.0 && fall_cycle < 0)
    outcome = "clean";
  else if (slip_cycle >= 0 && fall_cycle >= 0) outcome = "slip_then_fall";
  else if (slip_cycle >= 0) outcome = "slip_without_fall";
  else if (fall_cycle >= 0) outcome = "fall_without_slip";
  else outcome = "errors_only";
  note($sformatf(
       "step at cycle %0d after a seeded wait of %0d cycles: largest phase error %0.4f UI from the lock point to the nearest symbol, %0.0f slipped symbols, %0.0f valid blocks with slipped data, %0.0f bit errors in %0.0f bad blocks of %0.0f bits, outcome %s",
       step_cycle, delay, worst, step_slips, slipped_blocks, step_errors,
       hrx_sb_stat("bad_blocks") - bad_before, step_bits, outcome));

  if (in_conditions) begin
    check(step_slips == 0.0 && slipped_blocks == 0.0 && hrx_sb_stat("alignments") ==
          alignments_before, "freq_step_slip", $sformatf(
          "%0.0f symbols lost or repeated and %0.0f valid blocks with slipped data in %0d blocks after a step of %s, expected 0 and 0",
          step_slips, slipped_blocks, watched, ppm_text(step_ppm)));
    check(step_errors == 0.0 && step_bits > 0.0, "freq_step_data", $sformatf(
          "%0.0f bit errors in %0.0f bits over %0d blocks after the step, expected 0", step_errors,
          step_bits, watched));
    check(fall_cycle < 0 && pcs_valid === 1'b1, "freq_step_valid", $sformatf(
          "pcs_valid %s over %0d blocks after the step, expected high throughout",
          fall_cycle < 0 ? "high" : $sformatf("fell %0d cycles after the step", fall_cycle -
          step_cycle), watched));
    check(settled, "freq_step_settle", $sformatf(
          "phase within %0.2f UI of the lock point for the last %0d of %0d blocks watched, at least %0d expected, largest error %0.4f UI",
          PhaseTrackingTarget, last_seen - last_outside, watched, PhaseSettleBlocks, worst));
  end
  // Outside the conditions only the bounds for a slipping lane apply. We
  // check them after a slip within the conditions as well, to see how far
  // the lane strayed.
  if (!in_conditions || step_slips > 0.0 || slipped_blocks > 0.0) begin
    check(slipped_blocks <= real'(slip_to_fall_bound()), "freq_step_slipped_data", $sformatf(
          "%0.0f valid blocks carried slipped data after a step of %s, bound %0d blocks (%0d UI)",
          slipped_blocks, ppm_text(step_ppm), slip_to_fall_bound(), slip_to_fall_bound() * ui));
    if (slip_cycle >= 0) begin
      slip_to_fall = fall_cycle >= 0 ? fall_cycle - slip_cycle : -1;
      check(fall_cycle >= 0 && slip_to_fall <= slip_to_fall_bound(), "freq_step_fall", $sformatf(
            "first slipped input block b at cycle %0d, %0d after the step, pcs_valid %s, bound low from b + %0d",
            slip_cycle - HRX_LANE_LAT, slip_cycle - HRX_LANE_LAT - step_cycle,
            fall_cycle < 0 ? $sformatf("still high at b + %0d", cycle - slip_cycle + HRX_LANE_LAT) :
                $sformatf("low from b + %0d", fall_cycle - slip_cycle + HRX_LANE_LAT),
            slip_to_fall_bound() + HRX_LANE_LAT));
    end
  end

  // Relock after any fall. The climb bound holds only when the offset after
  // the step is static and within the conditions.
  relock = -1;
  if (fall_cycle >= 0) begin
    wait_relock(fall_cycle, 2 * relock_bound(), relock);
    relock_text = relock < 0 ? "not back" : $sformatf("back %0d blocks (%0d UI)", relock,
                                                       relock * ui);
    if (freq_abs(to_ppm) <= FreqOffsetLimitPpm) begin
      check(relock >= 0 && relock <= relock_bound(), "freq_step_relock", $sformatf(
            "pcs_valid %s after its fall at %s, bound %0d blocks (%0d UI)", relock_text,
            ppm_text(to_ppm), relock_bound(), relock_bound() * ui));
    end else begin
      note($sformatf("pcs_valid %s after its fall at %s, which is outside the conditions",
                     relock_text, ppm_text(to_ppm)));
    end
  end

  // Data at the new offset, after the settled step or the relock
  after_errors = -1.0;
  after_bits = 0.0;
  if ((fall_cycle < 0 || relock >= 0) && freq_abs(to_ppm) <= FreqOffsetLimitPpm) begin
    after_errors = hrx_sb_stat("errors");
    after_bits = hrx_sb_stat("bits");
    run_data(data_cycles, "freq_step_after");
    after_errors = hrx_sb_stat("errors") - after_errors;
    after_bits = hrx_sb_stat("bits") - after_bits;
  end

  settle_text = settled ? $sformatf("%0d", (last_outside + 1 - step_cycle) * ui) : "none";
  fall_text = slip_cycle < 0 || fall_cycle < 0 ? "none" : $sformatf("%0d", (fall_cycle - slip_cycle) * ui);
  relock_text = relock < 0 ? "none" : $sformatf("%0d", relock * ui);
  after_text = after_errors < 0.0 ? "none" : $sformatf("%0.0f/%0.0f", after_errors, after_bits);
  $display(
      "RESULT freq_step step_ppm=%0.1f from_ppm=%0.1f to_ppm=%0.1f in_conditions=%0d outcome=%s delay=%0d peak_ui=%0.4f slips=%0.0f slipped_blocks=%0.0f errors=%0.0f bits=%0.0f fall_ui=%s settle_ui=%s slip_to_fall_ui=%s relock_ui=%s after_errors=%s bounds_ui=%0d,%0d",
      step_ppm, from_ppm, to_ppm, in_conditions, outcome, delay, worst, step_slips, slipped_blocks,
      step_errors, step_bits, fall_cycle < 0 ? "none" : $sformatf("%0d", (fall_cycle - step_cycle) * ui),
      settle_text, fall_text, relock_text, after_text, slip_to_fall_bound() * ui, relock_bound() * ui);
endtask

`HRX_TB_TEST(freq_step)
