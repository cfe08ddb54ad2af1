// Relock after a loss of lock that software forces through the lock registers

localparam int LolLockedBlocks = 300;
localparam int LolFallMargin = 16;

// The lane locks from the bring-up written in reset. About 300 blocks into
// the lock, LOCK_LIMIT 0 and a LOCK_CTRL that holds only the window are
// committed, so the next window ends the lock. Once pcs_valid is low both
// go back to the values read before the force. The climb after the loss of
// lock must lock without a timeout, with pcs_valid back within the relock
// bound of its fall, CDR_PPM within the readout accuracy and no wrong bit
// after it.
task automatic test_lol_relock();
  bit free_taps_written;
  bit locked;
  int climbs;
  int falls_before;
  int falls_at_relock;
  longint release_cycle;
  longint start;
  longint climb_start;
  longint climb_watchdog;
  longint event_cycle;
  longint lock_cycle;
  longint force_cycle;
  longint fall_bound;
  longint fall_cycle;
  longint relock_event;
  longint relock;
  longint window;
  longint ui;
  logic [31:0] events;
  logic [31:0] status;
  logic [31:0] value;
  logic [31:0] lock_limit;
  logic [31:0] lock_ctrl;
  real errors_before;
  real bits_before;
  real slips_before;
  string ppm_text;

  ui = longint'(SYMBOLS * ui_per_symbol(tx_mode));
  window = longint'(1) << lock_window_default();
  climb_watchdog = 16384 * BlockScale;
  fall_bound = 2 * window + LolFallMargin;
  ppm_text = "none";
  events = '0;

  // Registers written in lane reset, signal present at its release
  rst_n = 1'b0;
  wait_cycles(4);
  loop_bring_up_in_reset(free_taps_written);
  apb_write(AddrIrqEnable, (32'h1 << IrqLock) | (32'h1 << IrqLol) | (32'h1 << IrqTimeout));
  release_lane(release_cycle, start);

  // First lock, a timeout ending a climb on the way
  climbs = 1;
  locked = 1'b0;
  lock_cycle = -1;
  climb_start = start;
  while (climbs <= LoopClimbLimit) begin
    loop_wait_event(climb_start, climb_watchdog + LoopEventMargin, event_cycle);
    if (event_cycle < 0) break;
    apb_read(AddrIrqStatus, events);
    apb_write(AddrIrqStatus, 32'h7F);
    if (events[IrqLock]) begin
      locked = 1'b1;
      lock_cycle = event_cycle;
      break;
    end
    if (!events[IrqTimeout]) break;
    climb_start = event_cycle;
    climbs++;
  end
  check(locked, "lol_relock_first_lock", locked ? $sformatf(
        "locked on climb %0d, %0d blocks after the lane left reset", climbs, lock_cycle - start) :
        $sformatf("no lock in %0d climbs, last IRQ_STATUS 0x%02h", climbs, events[6:0]));
  if (!locked) return;
  for (int i = 0; i < HRX_LANE_LAT + 8 && pcs_valid !== 1'b1; i++) @(negedge clk);

  // Lock registers as the lane locked with them. They are read ahead of the
  // data run, which ends at a fixed cycle after the lock, so the reads do not
  // move the forced loss of lock.
  apb_read(AddrLockLimit, lock_limit);
  apb_read(AddrLockCtrl, lock_ctrl);
  run_data(LolLockedBlocks * BlockScale - int'(cycle - lock_cycle), "lol_relock_locked");
  if (pcs_valid !== 1'b1) return;

  // Every window bad from the commit on
  falls_before = pcs_falls;
  apb_write(AddrLockLimit, 32'h0);
  apb_write(AddrLockCtrl, 32'(lock_window_default()));
  apb_write(AddrCommit, 32'h1);
  force_cycle = apb_commit_cycle;
  while (pcs_falls == falls_before && cycle - force_cycle <= fall_bound) @(negedge clk);
  check(pcs_falls > falls_before, "lol_relock_fall", pcs_falls > falls_before ? $sformatf(
        "pcs_valid fell %0d cycles after the COMMIT of LOCK_LIMIT 0, bound %0d",
        pcs_fall_cycle - force_cycle, fall_bound) : $sformatf(
        "pcs_valid still high %0d cycles after the COMMIT of LOCK_LIMIT 0, bound %0d",
        cycle - force_cycle, fall_bound));
  if (pcs_falls == falls_before) return;
  fall_cycle = pcs_fall_cycle;
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  slips_before = hrx_sb_stat("slips");

  // The fall is a loss of lock and nothing else
  apb_read(AddrIrqStatus, events);
  apb_write(AddrIrqStatus, 32'h7F);
  check(events[IrqLol] && !events[IrqLock] && !events[IrqLos] && !events[IrqTimeout],
        "lol_relock_lol_event", $sformatf(
        "IRQ_STATUS 0x%02h after the fall, lol %0d lock %0d los %0d timeout %0d", events[6:0],
        events[IrqLol], events[IrqLock], events[IrqLos], events[IrqTimeout]));

  // Values read before the force back while the climb runs
  apb_write(AddrLockLimit, lock_limit);
  apb_write(AddrLockCtrl, lock_ctrl);
  apb_write(AddrCommit, 32'h1);
  note($sformatf("LOCK_LIMIT and LOCK_CTRL restored %0d cycles after the fall",
                 apb_commit_cycle - fall_cycle));

  // The climb after the loss of lock ends in lock, and no timeout comes first
  loop_wait_event(fall_cycle, climb_watchdog + LoopEventMargin, relock_event);
  events = '0;
  status = '0;
  if (relock_event >= 0) begin
    apb_read(AddrIrqStatus, events);
    apb_read(AddrStatus, status);
    apb_write(AddrIrqStatus, 32'h7F);
  end
  locked = relock_event >= 0 && events[IrqLock] && !events[IrqTimeout] && !events[IrqLol] &&
      status[0];
  check(locked, "lol_relock_one_climb", relock_event < 0 ? $sformatf(
        "no interrupt within %0d cycles of the fall", climb_watchdog + LoopEventMargin) :
        $sformatf(
        "first interrupt %0d cycles after the fall, IRQ_STATUS 0x%02h (lock %0d timeout %0d lol %0d), STATUS 0x%08h",
        relock_event - fall_cycle, events[6:0], events[IrqLock], events[IrqTimeout],
        events[IrqLol], status));
  for (int i = 0; i < HRX_LANE_LAT + 8 && locked && pcs_valid !== 1'b1; i++) @(negedge clk);
  relock = locked && pcs_valid === 1'b1 && pcs_rise_cycle > fall_cycle ?
      pcs_rise_cycle - fall_cycle : -1;
  check(relock >= 0 && relock <= relock_bound(), "lol_relock_bound", $sformatf(
        "pcs_valid %s after its fall, bound %0d blocks (%0d UI)",
        relock < 0 ? "not back" : $sformatf("back %0d blocks (%0d UI)", relock, relock * ui),
        relock_bound(), relock_bound() * ui));
  if (relock < 0) begin
    $display(
        "RESULT lol_relock first_lock_blocks=%0d climbs=%0d fall_blocks=%0d relock_blocks=none bound_blocks=%0d mode=%s channel=%s ppm=%0.1f",
        lock_cycle - start, climbs, fall_cycle - force_cycle, relock_bound(), mode_name(tx_mode),
        channel_name, ppm);
    return;
  end
  falls_at_relock = pcs_falls;

  // Data after the relock, then CDR_PPM once its window is covered
  run_data(data_cycles, "lol_relock_after");
  while (pcs_valid === 1'b1 && !ppm_readout_valid() &&
         cycle - pcs_rise_cycle <= ppm_readout_span() + 4) begin
    @(negedge clk);
  end
  if (ppm_readout_valid()) begin
    apb_read(AddrCdrPpm, value);
    ppm_text = $sformatf("%0.2f", real'($signed(value)) / 16.0);
    check(ppm_readout_within(value), "lol_relock_ppm_readout", $sformatf(
          "CDR_PPM %0d (%0.2f ppm) %0d cycles after the relock, transmitter %0.1f ppm fast, tolerance %0.1f ppm",
          $signed(value), real'($signed(value)) / 16.0, cycle - pcs_rise_cycle, hrx_tb_ppm(),
          ppm_readout_tolerance()));
  end else begin
    check(1'b0, "lol_relock_ppm_readout", $sformatf(
          "no covered CDR_PPM read, pcs_valid %b, %0d cycles since its rise", pcs_valid,
          cycle - pcs_rise_cycle));
  end

  check(hrx_sb_stat("errors") == errors_before && hrx_sb_stat("bits") > bits_before &&
        hrx_sb_stat("slips") == slips_before && pcs_falls == falls_at_relock &&
        pcs_valid === 1'b1, "lol_relock_since_relock", $sformatf(
        "%0.0f bit errors in %0.0f bits and %0.0f slipped symbols of the valid blocks since the fall, pcs_valid fell %0d times after the relock",
        hrx_sb_stat("errors") - errors_before, hrx_sb_stat("bits") - bits_before,
        hrx_sb_stat("slips") - slips_before, pcs_falls - falls_at_relock));

  $display(
      "RESULT lol_relock first_lock_blocks=%0d climbs=%0d fall_blocks=%0d relock_blocks=%0d relock_ui=%0d bound_blocks=%0d ppm_readout=%s mode=%s channel=%s ppm=%0.1f errors=%0.0f bits=%0.0f",
      lock_cycle - start, climbs, fall_cycle - force_cycle, relock, relock * ui, relock_bound(),
      ppm_text, mode_name(tx_mode), channel_name, ppm, hrx_sb_stat("errors") - errors_before,
      hrx_sb_stat("bits") - bits_before);
endtask

task automatic run_lol_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lol_relock": test_lol_relock();
    default: found = 1'b0;
  endcase
endtask

`HRX_TB_GROUP(lol)
