// Acquisition from the false zeros of the phase detector

// Start phases from the lock point in UI of the mode. The first three lie in
// the zone where climbs were seen to stall, the last in the dead zone half a
// UI away.
localparam int ZoneStartCount = 4;
localparam int ZoneDataCycles = 300;
localparam int ZoneGapCycles = 64;
localparam real ZoneStartTolerance = 0.02;

function automatic real zone_start(input int index);
  real start;
  if ($value$plusargs("START_UI=%f", start)) return start;
  case (index)
    0: return -0.42;
    1: return -0.35;
    2: return -0.49;
    default: return 0.5;
  endcase
endfunction

function automatic real zone_wrap(input real phase);
  return phase - $floor(phase + 0.5);
endfunction

// Signal detect to lock when the first climb locks at the last DETECT
// window, from the registers as programmed, with two cycles of synchronizer
// and one of status
task automatic zone_bound(output longint blocks);
  logic [31:0] value;
  apb_read(AddrSeqSd, value);
  blocks = longint'(value[15:0]) + 3;
  apb_read(AddrSeqFreq, value);
  blocks += longint'(value[19:0]);
  apb_read(AddrSeqPhase, value);
  blocks += longint'(value[19:0]);
  apb_read(AddrSeqAdapt, value);
  blocks += 3 * longint'(value[19:0]);
  apb_read(AddrLockCtrl, value);
  blocks += longint'(LockDetectWindows) * (longint'(1) << value[3:0]);
endtask

// Moves the transmitter's stream so that the first climb starts at the given
// phase. The loop is held until the climb starts, so only the offset moves
// the phase meanwhile, by ppm * 1e-6 * SYMBOLS UI per block.
task automatic zone_place(input real target, input longint blocks_ahead);
  real now;
  real drift;
  now = hrx_tb_block_phase(cycle - 1);
  drift = ppm * 1.0e-6 * SYMBOLS * real'(blocks_ahead);
  hrx_tb_set("phase_step", zone_wrap(target - drift - now));
endtask

// One climb from a placed start: the start phase at the first FREQ block,
// lock on the first climb within the bound, then clean data. The lock point
// is returned as the circular mean phase of that data.
task automatic zone_climb(input string name, input real lock_point, input real start,
                          input longint bound_blocks, output real new_point);
  bit locked;
  longint lock_cycle;
  longint lock_symbols;
  longint debounce;
  longint wait_blocks;
  longint timeout_cycle;
  longint relock_blocks;
  logic [31:0] value;
  real seen;
  int climbs;
  apb_read(AddrSeqSd, value);
  debounce = longint'(value[15:0]);

  // Long enough for a first climb that the watchdog ends and the climb after it
  apb_read(AddrSeqWatchdog, value);
  wait_blocks = longint'(value[23:0]) + bound_blocks + 64;
  if (wait_blocks < 2 * bound_blocks) wait_blocks = 2 * bound_blocks;
  apb_write(AddrIrqStatus, 32'h7F);
  zone_place(zone_wrap(lock_point + start), debounce + 8);
  signal_on();

  // The first FREQ block is the first with signal detect present
  wait_cycles(int'(debounce) + 4);
  seen = zone_wrap(hrx_tb_block_phase(sigdet_cycle + 2 + debounce) - lock_point);
  check(zone_wrap(seen - start) <= ZoneStartTolerance &&
        zone_wrap(seen - start) >= -ZoneStartTolerance, {name, "_start"}, $sformatf(
        "climb starts %0.3f UI from the lock point %0.3f UI, placed at %0.3f UI", seen, lock_point,
        start));

  reach_wait_lock(wait_blocks, locked, lock_cycle, climbs, timeout_cycle);
  lock_symbols = (lock_cycle - sigdet_cycle) * SYMBOLS;
  relock_blocks = -1;
  if (timeout_cycle >= 0) reach_check_timeout_relock(name, timeout_cycle, locked, relock_blocks);
  $display("RESULT zone mode=%s channel=%s ppm=%0.1f start_ui=%0.3f seen_ui=%0.3f lock_ui=%0d climbs=%0d bound_ui=%0d timeout_relock_ui=%0d",
           mode_name(tx_mode), channel_name, ppm, start, seen, locked ? lock_symbols : -1, climbs,
           bound_blocks * SYMBOLS, relock_blocks < 0 ? -1 : relock_blocks * SYMBOLS);
  new_point = lock_point;
  check(locked, {name, "_lock"}, $sformatf(
        "%s %0d UI after signal detect, climb %0d, data phase %0.3f UI",
        locked ? "lock" : "no lock", locked ? lock_symbols : (cycle - sigdet_cycle) * SYMBOLS, climbs,
        hrx_tb_block_phase(
            cycle - 1
        )));
  if (!locked) return;
  check(climbs == 1, {name, "_first_climb"}, $sformatf("locked on climb %0d", climbs));
  check(lock_symbols <= bound_blocks * SYMBOLS, {name, "_bound"}, $sformatf(
        "%0d UI from signal detect to lock, bound %0d UI (%0d blocks)", lock_symbols,
        bound_blocks * SYMBOLS, bound_blocks));
  hrx_ph_clear();
  phase_on = 1'b1;
  run_data(ZoneDataCycles, name);
  phase_on = 1'b0;
  new_point = hrx_ph_result("circular");
  note($sformatf("%s: lock point %0.3f UI from the cursor", name, new_point));
  ppm_readout_wait(name);
endtask

// The first climb after power-up starts in the zone, and every later one
// after a loss of signal, with the transmitter moved while the lane waits
task automatic test_false_zone();
  longint bound_blocks;
  real lock_point;
  real next_point;
  int starts;
  starts = $test$plusargs("START_UI=") ? 1 : ZoneStartCount;
  bring_up(tx_mode, detect, main_position, precode);
  apb_write(AddrIrqEnable, (32'h1 << IrqLock) | 32'(ReachClimbEvents));
  zone_bound(bound_blocks);
  wait_cycles(16);
  scoreboard_on = 1'b1;
  // The model's lock points lie within 0.005 UI of the cursor on every reach
  // (Clock recovery, Lock point), so the first start is placed from the cursor
  lock_point = 0.0;
  for (int i = 0; i < starts; i++) begin
    string name;
    name = $sformatf("false_zone_%0d", i);
    if (i > 0) begin
      signal_off();
      wait_cycles(ZoneGapCycles);
      check(pcs_valid !== 1'b1, {name, "_los"}, "pcs_valid low during the loss of signal");
    end
    zone_climb(name, lock_point, zone_start(i), bound_blocks, next_point);
    lock_point = next_point;
  end
endtask

task automatic run_zone_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "false_zone": test_false_zone();
    default: found = 1'b0;
  endcase
endtask

`HRX_TB_GROUP(zone)
