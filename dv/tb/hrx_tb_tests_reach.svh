// Lock on each reach from the bring-up writes, against the lock point phi_A

// Limits of the mean sampling phase after lock, from the clock recovery
// document's Lock point section: distance from phi_A in UI of the mode, and
// the fewest consecutive blocks the mean is taken over
localparam real ReachTolerance = 0.05;
localparam int ReachPhaseBlocks = 1000;
localparam string ReachTable = "dv/tests/cases/reach/lock_points.txt";
// IRQ_STATUS bits that end a climb without lock: lol, los and timeout
localparam logic [6:0] ReachClimbEvents = 7'b000_1110;

// Model lock point of one mode and channel
typedef struct {
  bit    found;
  bit    conditions;
  bit    programmed;
  bit    has_point;
  real   adapted_ui;
  string adapted_text;
  string rule_text;
  string detail;
} reach_point_t;

function automatic reach_point_t reach_lookup(input string mode, input string channel);
  reach_point_t point;
  int fd;
  string line;
  string words[8];
  real table_snr;
  int table_main;
  point.found = 1'b0;
  point.conditions = 1'b0;
  point.has_point = 1'b0;
  point.detail = "";
  fd = $fopen(ReachTable, "r");
  if (fd == 0) begin
    point.detail = {ReachTable, " not found (run from the repository root)"};
    return point;
  end
  while (!$feof(
      fd
  )) begin
    if ($fgets(line, fd) == 0) break;
    // A line with fewer words than the format makes $sscanf return -1, so the
    // words are cleared first and tested one by one
    foreach (words[i]) words[i] = "";
    void'($sscanf(
        line,
        "%s %s %s %s %s %s %s %s",
        words[0],
        words[1],
        words[2],
        words[3],
        words[4],
        words[5],
        words[6],
        words[7]
    ));
    if (words[0] == "#" && words[1] == "conditions" && words[7] != "") begin
      void'($sscanf(words[3], "%f", table_snr));
      void'($sscanf(words[5], "%d", table_main));
      point.conditions = table_snr == snr_db && table_main == main_position &&
          detect_code(words[7]) == detect;
      if (!point.conditions) begin
        point.detail =
            $sformatf("table made at SNR %s, main %s, detect %s", words[3], words[5], words[7]);
      end
    end
    if (words[0] == mode && words[1] == channel && words[6] != "") begin
      point.found = 1'b1;
      point.programmed = words[2] == "programmed";
      point.rule_text = words[3];
      point.adapted_text = words[5];
      point.has_point = words[5] != "none";
      if (point.has_point) void'($sscanf(words[5], "%f", point.adapted_ui));
    end
  end
  $fclose(fd);
  if (!point.found && point.detail == "") point.detail = {"no line for ", mode, " ", channel};
  if (point.found && !point.conditions && point.detail == "") point.detail = "no conditions line";
  return point;
endfunction

// The specification's bring-up writes, with the sequencer timers and loop
// gains scaled in a smaller build as the interface document asks. FFE_TAP
// is written only where the FFE document tells firmware to program it, from
// the channel's taps file. Every other register keeps its reset value.
task automatic reach_bring_up(input bit programmed, output bit taps_found);
  int taps[24];
  string free_taps;
  taps_found = hrx_tb_prepare_taps(
      {
        "dv/tests/cases/channel/",
        channel_name,
        tx_mode == int'(HRX_MODE_PAM4_53G) ? "_taps.txt" : "_26g_taps.txt"
      },
      tx_mode,
      main_position
  ) != 0;
  for (int j = 0; j < 24; j++) taps[j] = hrx_tb_tap(j);
  free_taps = programmed ? "written from the taps file" : "at their reset value";
  note($sformatf(
       "FFE_MAIN %0d at position %0d, free taps %s", taps[main_position], main_position, free_taps
       ));

  apb_write(AddrMode, 32'(tx_mode));
  apb_write(AddrDetect, 32'(detect));
  apb_write(AddrLaneCtrl, {16'h0, 8'd8, 6'h0, 1'(gray), 1'(precode)});
  for (int j = 0; j < 24; j++) programmed_taps[j] = 0;
  if (programmed) begin
    for (int j = 0; j < 24; j++) begin
      if (j != main_position && j != main_position - 1) begin
        apb_write(AddrFfeTap + 12'(4 * j), 32'(taps[j]) & 32'h1FF);
        programmed_taps[j] = taps[j];
      end
    end
  end
  apb_write(AddrFfeMain, {7'h0, 9'(taps[main_position]), 11'h0, 5'(main_position)});
  programmed_taps[main_position] = taps[main_position];
  apb_write(AddrCdrKp, 32'(HRX_CFG_DEFAULT.cdr.kp) - GainShift);
  apb_write(AddrCdrKi, 32'(HRX_CFG_DEFAULT.cdr.ki) - GainShift);
  if (BlockScale > 1) begin
    apb_write(AddrSeqFreq, 32'(HRX_CFG_DEFAULT.seq.t_freq) * BlockScale);
    apb_write(AddrSeqPhase, 32'(HRX_CFG_DEFAULT.seq.t_phase) * BlockScale);
    apb_write(AddrSeqAdapt, 32'(HRX_CFG_DEFAULT.seq.t_adapt) * BlockScale);
    apb_write(AddrSeqWatchdog, 32'(HRX_CFG_DEFAULT.seq.watchdog) * BlockScale);
  end
  apb_write(AddrIrqEnable, (32'h1 << IrqLock) | 32'(ReachClimbEvents));
  apb_write(AddrCommit, 32'h1);

  receive_as(tx_mode, main_position, precode, detect);
endtask

// Signal detect to lock bound in blocks, from the registers as programmed:
// the clean climb in the PAM4 modes, and in nrz_26g the climb that DETECT
// ends at its last window. Both add two cycles of synchronizer and one of
// status.
task automatic reach_bound(output longint blocks);
  logic [31:0] value;
  longint windows;
  apb_read(AddrSeqSd, value);
  blocks = longint'(value[15:0]) + 3;
  apb_read(AddrSeqFreq, value);
  blocks += longint'(value[19:0]);
  apb_read(AddrSeqPhase, value);
  blocks += longint'(value[19:0]);
  apb_read(AddrSeqAdapt, value);
  blocks += 3 * longint'(value[19:0]);
  apb_read(AddrLockCtrl, value);
  windows = tx_mode == int'(HRX_MODE_NRZ_26G) ? 16 : longint'(value[7:4]);
  blocks += windows * (longint'(1) << value[3:0]);
endtask

// Blocks from a timeout to the rise of pcs_valid when the climb after it
// locks at the last DETECT window, from the registers as programmed
task automatic reach_relock_bound(output longint blocks);
  logic [31:0] value;
  apb_read(AddrSeqFreq, value);
  blocks = longint'(value[19:0]);
  apb_read(AddrSeqPhase, value);
  blocks += longint'(value[19:0]);
  apb_read(AddrSeqAdapt, value);
  blocks += 3 * longint'(value[19:0]);
  apb_read(AddrLockCtrl, value);
  blocks += longint'(LockDetectWindows) * (longint'(1) << value[3:0]);
endtask

// The climb after a timeout locks within the relock bound, counted from the
// cycle in which IRQ_STATUS.timeout set to the rise of pcs_valid
task automatic reach_check_timeout_relock(input string name, input longint timeout_cycle,
                                          input bit locked, output longint relock_blocks);
  longint bound_blocks;
  for (int i = 0; i < 8 && locked && !pcs_valid; i++) @(negedge clk);
  relock_blocks = locked && pcs_valid ? pcs_rise_cycle - timeout_cycle : -1;
  reach_relock_bound(bound_blocks);
  check(relock_blocks >= 0 && relock_blocks <= bound_blocks, {name, "_timeout_relock_bound"},
        $sformatf("pcs_valid %s after the timeout, bound %0d blocks (%0d UI)",
                  relock_blocks < 0 ? "not back" : $sformatf(
                      "back %0d blocks (%0d UI)", relock_blocks, relock_blocks * SYMBOLS),
                  bound_blocks, bound_blocks * SYMBOLS));
endtask

// Waits for lock and counts the climbs: every lol, los or timeout event
// before the lock event ends one climb and starts the next. The cycle in
// which IRQ_STATUS.timeout was first set is returned, or -1.
task automatic reach_wait_lock(input longint limit, output bit locked, output longint lock_cycle,
                               output int climbs, output longint timeout_cycle);
  logic [31:0] events;
  logic [31:0] value;
  longint start;
  start = cycle;
  locked = 1'b0;
  lock_cycle = -1;
  timeout_cycle = -1;
  climbs = 1;
  while (!locked && cycle - start < limit) begin
    @(negedge clk);
    if (verbose > 0 && (cycle - start) % (verbose > 1 ? 50 : 500) == 0) begin
      apb_read(AddrStatus, value);
      apb_read(AddrCdrPpm, events);
      note($sformatf(
           "cycle %0d seq_state %0d pi_code %0d data phase %0.3f UI CDR_PPM %0.1f",
           cycle - sigdet_cycle,
           value[11:8],
           pi_code,
           hrx_tb_block_phase(
               cycle - 1
           ),
           $signed(
               events
           ) / 16.0
           ));
    end
    if (irq !== 1'b1) continue;
    lock_cycle = cycle;
    apb_read(AddrIrqStatus, events);
    apb_write(AddrIrqStatus, events & 32'h7F);
    climbs += int'(events[1]) + int'(events[2]) + int'(events[3]);
    if (events[IrqTimeout] && timeout_cycle < 0) timeout_cycle = lock_cycle;
    locked = events[IrqLock];
    if (!locked) begin
      apb_read(AddrCdrPpm, value);
      note($sformatf(
           "climb ended by IRQ_STATUS 0x%02h %0d cycles after signal detect, data phase %0.3f UI, CDR_PPM %0.1f",
           events[6:0],
           lock_cycle - sigdet_cycle,
           hrx_tb_block_phase(
               lock_cycle - 1
           ),
           $signed(
               value
           ) / 16.0
           ));
    end
  end
  if (!locked) lock_cycle = -1;
  else check_ppm_readout("lock");
endtask

// Sampling phase of every sample from block first to block last - 1, taken
// from the lane's history two cycles behind so that every block is complete.
// The history holds 1024 blocks, and a block read after it has been
// overwritten gives no samples, which reach_phase_span catches. The circular
// means of the blocks from half are summed for a second figure.
task automatic reach_phase_watch(input longint first, input longint last, input longint half,
                                 output longint blocks, output real late_ui);
  longint next;
  real sum_cos;
  real sum_sin;
  next = first;
  blocks = 0;
  sum_cos = 0.0;
  sum_sin = 0.0;
  hrx_ph_clear();
  while (next < last) begin
    @(negedge clk);
    while (next < last && next < cycle - 1) begin
      hrx_ph_block(next);
      if (next >= half) begin
        sum_cos += $cos(2.0 * 3.14159265358979 * hrx_tb_block_phase(next));
        sum_sin += $sin(2.0 * 3.14159265358979 * hrx_tb_block_phase(next));
      end
      next++;
      blocks++;
    end
  end
  late_ui = $atan2(sum_sin, sum_cos) / (2.0 * 3.14159265358979);
endtask

// While pcs_valid is low the data, flags and marker must be zero
task automatic reach_idle_outputs();
  check(hrx_sb_stat("idle_errors") == 0.0, "reach_idle_outputs", $sformatf(
        "%0.0f blocks with pcs_valid low carried a set bit", hrx_sb_stat("idle_errors")));
endtask

task automatic test_reach();
  reach_point_t point;
  bit taps_found;
  bit locked;
  longint lock_cycle;
  longint lock_symbols;
  longint bound_blocks;
  longint after_lock;
  longint timeout_cycle;
  longint relock_blocks;
  int climbs;
  int sparse_reads;
  real settled;
  real late;
  real distance;
  longint phase_blocks;
  longint data_start;
  logic [31:0] status;
  logic [31:0] value;
  string text;
  string start_taps;
  distance = 0.0;

  point = reach_lookup(mode_name(tx_mode), channel_name);
  start_taps = point.programmed ? "programmed" : "preset";
  if (point.found && point.conditions) begin
    check(1'b1, "reach_model", $sformatf(
          "phi_L %s UI with %s start taps, phi_A %s UI",
          point.rule_text,
          start_taps,
          point.adapted_text
          ));
  end else begin
    check(1'b0, "reach_model", point.detail);
    return;
  end

  // The acquisition target's offset unless PPM is given. The transmitter's
  // period is set per segment, so the change goes through ppm_live.
  if (!$test$plusargs("PPM=")) begin
    ppm = 200.0;
    hrx_tb_set("ppm_live", ppm);
  end

  reach_bring_up(point.programmed, taps_found);
  check(taps_found, "reach_taps_file", $sformatf(
        "main tap of %s at position %0d in the channel's taps file", channel_name, main_position));
  wait_cycles(2 * CommitFlightCycles + 8);
  apb_read(AddrStatus, status);
  check(status[0] == 1'b0 && status[11:8] == 4'(HRX_SEQ_WAIT_SD), "reach_idle", $sformatf(
        "STATUS 0x%08h before signal detect", status));
  reach_bound(bound_blocks);

  // The data runs after lock must fit before the testbench's watchdog
  after_lock = 2 * longint'(data_cycles) * BlockScale + 2000;
  scoreboard_on = 1'b1;
  signal_on();
  reach_wait_lock(watchdog_cycles - cycle - after_lock, locked, lock_cycle, climbs, timeout_cycle);
  if (timeout_cycle >= 0) reach_check_timeout_relock("reach", timeout_cycle, locked, relock_blocks);
  lock_symbols = locked ? (lock_cycle - sigdet_cycle) * SYMBOLS : -1;
  if (locked) begin
    check(1'b1, "reach_lock", $sformatf(
          "lock after %0d UI (%0d cycles) from signal detect, climb %0d",
          lock_symbols,
          lock_cycle - sigdet_cycle,
          climbs
          ));
  end else begin
    check(1'b0, "reach_lock", $sformatf(
          "no lock %0d UI (%0d cycles) after signal detect, climb %0d",
          (cycle - sigdet_cycle) * SYMBOLS,
          cycle - sigdet_cycle,
          climbs
          ));
    reach_idle_outputs();
    $display("RESULT reach mode=%s channel=%s ppm=%0.1f lock_ui=-1 climbs=%0d bound_ui=%0d",
             mode_name(tx_mode), channel_name, ppm, climbs, bound_blocks * SYMBOLS);
    return;
  end
  check(climbs == 1, "reach_first_climb", $sformatf("locked on climb %0d", climbs));
  check(lock_symbols <= bound_blocks * SYMBOLS, "reach_bound", $sformatf(
        "%0d UI from signal detect to lock, bound %0d UI (%0d blocks)",
        lock_symbols,
        bound_blocks * SYMBOLS,
        bound_blocks
        ));

  // The mean sampling phase is taken from the block in which irq is first
  // seen high, because irq rises in the cycle IRQ_STATUS.lock sets, and over
  // every block of both data runs. The data runs start when the IRQ_STATUS
  // access of the lock event has ended.
  data_start = cycle;
  fork
    reach_phase_watch(lock_cycle, data_start + 2 * longint'(data_cycles) * BlockScale,
                      data_start + longint'(data_cycles) * BlockScale, phase_blocks, late);
    begin
      run_data(data_cycles * BlockScale, "reach_settle");
      run_data(data_cycles * BlockScale, "reach_settled");
    end
  join
  settled = hrx_ph_result("circular");
  apb_read(AddrIrqStatus, value);
  check((value[6:0] & (ReachClimbEvents | 7'(1 << IrqLock))) == '0, "reach_no_relock", $sformatf(
        "IRQ_STATUS 0x%02h after the data runs, no lock, lol, los or timeout event may be set",
        value[6:0]
        ));
  reach_idle_outputs();
  check_all_data("reach_all_data");

  // Adaptation holds while the sparse flag is up, so its share is reported
  // beside the taps the lane adapted to
  note_live_taps();
  sparse_reads = 0;
  for (int i = 0; i < 64; i++) begin
    apb_read(AddrPiCode, value);
    sparse_reads += int'(value[8]);
    wait_cycles(5);
  end
  note($sformatf("PI_CODE sparse flag set in %0d of 64 reads", sparse_reads));

  if (point.has_point) begin
    distance = settled - point.adapted_ui;
    distance = distance - $floor(distance + 0.5);
  end
  check(phase_blocks >= ReachPhaseBlocks && hrx_ph_result("count") == real'(phase_blocks * SYMBOLS),
        "reach_phase_span", $sformatf(
        "%0d blocks and %0.0f samples from the lock block, at least %0d blocks of %0d samples",
        phase_blocks,
        hrx_ph_result(
            "count"
        ),
        ReachPhaseBlocks,
        SYMBOLS
        ));
  check(point.has_point && distance <= ReachTolerance && distance >= -ReachTolerance, "reach_phase",
        $sformatf(
        "mean sampling phase %0.4f UI over %0d blocks from lock, phi_A %s UI, tolerance %0.2f UI",
        settled,
        phase_blocks,
        point.adapted_text,
        ReachTolerance
        ));
  note($sformatf(
       "mean sampling phase over the second data run %0.4f UI, phi_L %s UI",
       late,
       point.rule_text
       ));
  text = point.has_point ? $sformatf("%0.4f", distance) : "none";
  $display(
      "RESULT reach mode=%s channel=%s ppm=%0.1f lock_ui=%0d climbs=%0d bound_ui=%0d settled_ui=%0.4f phi_a_ui=%s distance_ui=%s late_ui=%0.4f phi_l_ui=%s",
      mode_name(tx_mode), channel_name, ppm, lock_symbols, climbs, bound_blocks * SYMBOLS, settled,
      point.adapted_text, text, late, point.rule_text);
endtask

task automatic run_reach_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reach": test_reach();
    default: found = 1'b0;
  endcase
endtask
