// Top-level tests of the long channel from the registers' reset values

localparam int LongTimerFreq = 1024;
localparam int LongTimerPhase = 512;
localparam int LongTimerAdapt = 256;
localparam int LongWatchdog = 16384;
localparam int LongDetectWindows = 16;
// IRQ_STATUS bits that a clean first climb never sets
localparam logic [6:0] LongClimbEvents = 7'b110_1110;

// Firmware bring-up of the specification and nothing more: MODE, DETECT,
// precoding in LANE_CTRL, FFE_MAIN, CDR_KP and CDR_KI, the lock interrupt and
// COMMIT. The smaller build also scales the loop gains and the sequencer
// timers as the interface document asks of its software. Every other
// register, the free FFE taps among them, keeps its reset value.
task automatic long_bring_up(input int main, output int main_tap);
  int from_file;
  from_file = hrx_tb_prepare_taps("dv/tests/cases/channel/long_taps.txt", tx_mode, main);
  main_tap  = hrx_tb_tap(main);
  note($sformatf(
       "FFE_MAIN %0d at position %0d from %s, free taps at their reset value",
       main_tap,
       main,
       from_file ? "the channel's taps file" : "the testbench solver"
       ));

  apb_write(AddrMode, 32'(tx_mode));
  apb_write(AddrDetect, 32'(detect));
  apb_write(AddrLaneCtrl, {16'h0, 8'd8, 6'h0, 1'(gray), 1'(precode)});
  apb_write(AddrFfeMain, {7'h0, 9'(main_tap), 11'h0, 5'(main)});
  apb_write(AddrCdrKp, 32'(HRX_CFG_DEFAULT.cdr.kp) - GainShift);
  apb_write(AddrCdrKi, 32'(HRX_CFG_DEFAULT.cdr.ki) - GainShift);
  if (BlockScale > 1) begin
    apb_write(AddrSeqFreq, 32'(LongTimerFreq * BlockScale));
    apb_write(AddrSeqPhase, 32'(LongTimerPhase * BlockScale));
    apb_write(AddrSeqAdapt, 32'(LongTimerAdapt * BlockScale));
    apb_write(AddrSeqWatchdog, 32'(LongWatchdog * BlockScale));
  end
  apb_write(AddrIrqEnable, 32'h1 << IrqLock);
  apb_write(AddrCommit, 32'h1);

  for (int j = 0; j < 24; j++) programmed_taps[j] = 0;
  programmed_taps[main] = main_tap;
  receive_as(tx_mode, main, precode, detect);
endtask

// Lock on the first climb from signal detect, with no timeout, loss of lock
// or loss of signal on the way, and every bit of every valid block right
// from the first one after lock
task automatic test_long_bringup();
  bit locked;
  longint lock_cycle;
  longint climb_cycles;
  int main_tap;
  logic [31:0] status;
  logic [31:0] events;

  if (!load_long_channel()) begin
    check(1'b0, "long_bringup_setup", "channel files of long not found");
    return;
  end
  // The acquisition target's offset unless PPM is given. The transmitter's
  // period is set per segment, so the change goes through ppm_live.
  if (!$test$plusargs("PPM=")) begin
    ppm = 200.0;
    hrx_tb_set("ppm_live", ppm);
  end

  long_bring_up(main_position, main_tap);
  wait_cycles(2 * CommitFlightCycles + 8);
  apb_read(AddrStatus, status);
  check(status[0] == 1'b0 && status[11:8] == 4'(HRX_SEQ_WAIT_SD), "long_bringup_idle", $sformatf(
        "STATUS 0x%08h before signal detect", status));

  // The first climb ends in DETECT's last window at the latest
  climb_cycles = longint'(LongTimerFreq + LongTimerPhase + 3 * LongTimerAdapt) * BlockScale +
      longint'(LongDetectWindows) * (longint'(1) << hrx_cfg_default(SYMBOLS).seq.lock_window) + 64;
  scoreboard_on = 1'b1;
  signal_on();
  wait_lock(int'(climb_cycles), locked, lock_cycle);
  apb_read(AddrIrqStatus, events);
  if (lock_cycle < 0) lock_cycle = cycle;
  check(locked, "long_bringup_lock", $sformatf(
        "%s after %0d UI (%0d cycles) from signal detect, first climb ends by %0d cycles",
        locked ? "lock" : "no lock",
        (lock_cycle - sigdet_cycle) * SYMBOLS,
        lock_cycle - sigdet_cycle,
        climb_cycles
        ));
  check((events[6:0] & LongClimbEvents) == '0, "long_bringup_first_climb", $sformatf(
        "IRQ_STATUS 0x%02h after lock, no loss of lock, loss of signal or timeout may be set",
        events[6:0]
        ));
  if (!locked) return;
  $display("RESULT long_lock_ui=%0d cycles=%0d ppm=%0.0f", (lock_cycle - sigdet_cycle) * SYMBOLS,
           lock_cycle - sigdet_cycle, ppm);

  // Data from lock on, then the taps the lane adapted to
  run_data(data_cycles * BlockScale, "long_bringup_after");
  apb_read(AddrStatus, status);
  apb_read(AddrIrqStatus, events);
  check(status[0] == 1'b1 && (events[6:0] & LongClimbEvents) == '0 && events[IrqLock] == 1'b0,
        "long_bringup_no_relock", $sformatf(
        "STATUS 0x%08h, IRQ_STATUS 0x%02h after the data run", status, events[6:0]));
  check_all_data("long_bringup_all_data");
  note_live_taps();
endtask

task automatic run_long_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "long_bringup": test_long_bringup();
    default: found = 1'b0;
  endcase
endtask
