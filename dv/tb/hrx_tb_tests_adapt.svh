// Top-level tests of the adaptation

localparam logic [11:0] AdaptAddrMu = 12'h068;
localparam logic [11:0] AdaptAddrTargetLive = 12'h380;
localparam int AdaptRunSymbols = 2000;
localparam int AdaptPulseTaps = 40;
localparam int AdaptPulsePre = 8;

// Converged taps of the float LMS model, one row per sampling phase
localparam string AdaptConvergedFile = "dv/tests/cases/adapt/converged_long.txt";

// Excess error power of the adapted taps over the LMS solution, LSB^2 of the
// FFE output, and the largest drift of the mean sampling phase between the
// last two quarters of the run, UI
localparam real AdaptExcessLimit = 4.0;
localparam real AdaptWalkLimit = 2.0 / 128.0;
localparam int AdaptQuarterCycles = 6000;
localparam int AdaptReadCycles = 4;

// Largest detector total of one block at lock, from the loop model at 30 dB
localparam int AdaptPdTotalMax = SYMBOLS == 144 ? 330 : 70;

real adapt_row_phase[$];
real adapt_row_taps[$];
real adapt_row_pulse[$];
real adapt_level_power;
real adapt_signal_power;
int adapt_file_main;

function automatic void adapt_split(input string line, ref string tokens[$]);
  string token;
  tokens.delete();
  token = "";
  for (int i = 0; i < line.len(); i++) begin
    if (line.getc(i) == " " || line.getc(i) == "\t" || line.getc(i) == "\n") begin
      if (token.len() > 0) tokens.push_back(token);
      token = "";
    end else begin
      token = {token, string'(line.getc(i))};
    end
  end
  if (token.len() > 0) tokens.push_back(token);
endfunction

// Rows of the converged-taps file: phase, 24 taps, then the UI-spaced pulse
function automatic bit adapt_load_converged();
  int fd;
  string line;
  string tokens[$];
  adapt_row_phase.delete();
  adapt_row_taps.delete();
  adapt_row_pulse.delete();
  adapt_level_power = -1.0;
  adapt_signal_power = -1.0;
  adapt_file_main = -1;
  fd = $fopen(AdaptConvergedFile, "r");
  if (fd == 0) return 1'b0;
  while ($fgets(
      line, fd
  ) > 0) begin
    adapt_split(line, tokens);
    if (tokens.size() == 0) continue;
    if (tokens[0] == "#") begin
      if (tokens.size() == 3) begin
        if (tokens[1] == "level_power") adapt_level_power = tokens[2].atoreal();
        if (tokens[1] == "signal_power") adapt_signal_power = tokens[2].atoreal();
        if (tokens[1] == "main") adapt_file_main = tokens[2].atoi();
      end
      continue;
    end
    if (tokens.size() != 1 + 24 + AdaptPulseTaps) begin
      $fclose(fd);
      return 1'b0;
    end
    adapt_row_phase.push_back(tokens[0].atoreal());
    for (int j = 0; j < 24; j++) adapt_row_taps.push_back(tokens[1+j].atoreal());
    for (int l = 0; l < AdaptPulseTaps; l++) adapt_row_pulse.push_back(tokens[25+l].atoreal());
  end
  $fclose(fd);
  return adapt_row_phase.size() > 0 && adapt_level_power > 0.0 && adapt_signal_power > 0.0;
endfunction

// Error power of a tap set against adapted branch targets: the cursor and the
// first post-cursor of the equalized response are free, every other lag is
// residual intersymbol interference
function automatic real adapt_error_power(input real taps[24], input int row, input int main);
  real noise;
  real power;
  real taps_power;
  noise = adapt_signal_power / (10.0 ** (snr_db / 10.0)) + 1.0 / 12.0;
  power = 0.0;
  taps_power = 0.0;
  for (int j = 0; j < 24; j++) taps_power += taps[j] * taps[j];
  for (int r = 0; r < AdaptPulseTaps + 23; r++) begin
    real f;
    int  lag;
    lag = r - AdaptPulsePre;
    if (lag == main || lag == main + 1) continue;
    f = 0.0;
    for (int j = 0; j < 24; j++) begin
      if (r - j >= 0 && r - j < AdaptPulseTaps) begin
        f += taps[j] * adapt_row_pulse[row*AdaptPulseTaps+r-j];
      end
    end
    f /= 64.0;
    power += f * f;
  end
  return adapt_level_power * power + noise * taps_power / 4096.0;
endfunction

function automatic int adapt_nearest_row(input real phase);
  int best;
  best = 0;
  foreach (adapt_row_phase[i]) begin
    if ((adapt_row_phase[i] - phase) ** 2 < (adapt_row_phase[best] - phase) ** 2) best = i;
  end
  return best;
endfunction

function automatic int adapt_abs(input int value);
  return value < 0 ? -value : value;
endfunction

// From the reset value of the free taps on the long channel: the taps come
// close to the LMS solution at the lock phase, the sampling phase stays put
// and the lane then runs error-free
task automatic test_adapt_converge();
  bit locked;
  longint lock_cycle;
  int quarter_cycles;
  real phase_sum[4];
  real phase_mean[4];
  real live[24];
  real solution[24];
  real excess;
  real optimum;
  real distance;
  int row;
  logic [31:0] value;
  string text;

  if (!adapt_load_converged() || adapt_file_main != main_position) begin
    check(1'b0, "adapt_converge_setup", $sformatf(
          "%s unreadable or for main position %0d, the test runs at %0d",
          AdaptConvergedFile,
          adapt_file_main,
          main_position
          ));
    return;
  end
  channel_name = "long";
  if (hrx_tb_load_channel("dv/tests/cases/channel/long.txt", 0) == 0) begin
    check(1'b0, "adapt_converge_setup", "channel file of long not found");
    return;
  end
  void'(hrx_tb_load_channel("dv/tests/cases/channel/long_26g.txt", 1));

  // Main tap and first precursor from the channel's taps file, free taps at reset
  bring_up(tx_mode, detect, main_position, precode);
  for (int j = 0; j < 24; j++) begin
    if (j != main_position && j != main_position - 1) apb_write(AddrFfeTap + 12'(4 * j), 32'h0);
  end
  apb_write(AddrCommit, 32'h1);
  wait_cycles(2 * CommitFlightCycles + 8);

  // A long run in UI, the same at both block sizes
  quarter_cycles  = AdaptQuarterCycles * BlockScale;
  watchdog_cycles = cycle + 80000 * BlockScale + 4 * longint'(quarter_cycles);
  scoreboard_on   = 1'b1;
  signal_on();
  wait_lock(int'(60000 * BlockScale), locked, lock_cycle);
  check(locked, "adapt_converge_lock", $sformatf(
        "lock after %0d cycles from signal detect", lock_cycle - sigdet_cycle));
  if (!locked) return;

  for (int q = 0; q < 4; q++) begin
    phase_sum[q] = 0.0;
    for (int c = 0; c < quarter_cycles; c++) begin
      @(negedge clk);
      phase_sum[q] += hrx_tb_block_phase(cycle - 1);
    end
    phase_mean[q] = phase_sum[q] / quarter_cycles;
  end
  note($sformatf(
       "mean sampling phase by quarter: %0.4f %0.4f %0.4f %0.4f UI from the cursor",
       phase_mean[0],
       phase_mean[1],
       phase_mean[2],
       phase_mean[3]
       ));

  // Adapted taps against the model's solution at the phase the loop holds
  text = "";
  for (int j = 0; j < 24; j++) begin
    apb_read(AddrFfeTapLive + 12'(4 * j), value);
    live[j] = real'($signed(value));
    text = {text, $sformatf(" %0d", $signed(value))};
  end
  row = adapt_nearest_row(phase_mean[3]);
  for (int j = 0; j < 24; j++) solution[j] = adapt_row_taps[row*24+j];
  optimum  = adapt_error_power(solution, row, main_position);
  excess   = adapt_error_power(live, row, main_position) - optimum;
  distance = 0.0;
  for (int j = 0; j < 24; j++) begin
    if ((live[j] - solution[j]) ** 2 > distance) distance = (live[j] - solution[j]) ** 2;
  end
  note($sformatf("FFE_TAP_LIVE%s", text));
  $display("RESULT adapt_excess=%0.3f optimum=%0.3f phase=%0.4f walk=%0.4f max_tap_diff=%0.1f",
           excess, optimum, phase_mean[3], phase_mean[3] - phase_mean[2], distance ** 0.5);
  check(excess <= AdaptExcessLimit, "adapt_converge_taps", $sformatf(
        "error power %0.3f LSB^2 above the LMS solution at %0.4f UI (%0.3f), limit %0.1f",
        excess,
        adapt_row_phase[row],
        optimum,
        AdaptExcessLimit
        ));
  check((phase_mean[3] - phase_mean[2]) ** 2 <= AdaptWalkLimit ** 2, "adapt_converge_phase_walk",
        $sformatf(
        "mean phase moved %0.4f UI between the last two quarters, limit %0.4f",
        phase_mean[3] - phase_mean[2],
        AdaptWalkLimit
        ));
  run_data(data_cycles, "adapt_converge_after");
endtask

// One register read per entry, twice, with both reads inside a window in
// which the specification freezes the value
task automatic adapt_read_set(input logic [11:0] base, input int index[$], ref int values[$]);
  logic [31:0] value;
  values.delete();
  foreach (index[i]) begin
    apb_read(base + 12'(4 * index[i]), value);
    values.push_back($signed(value));
  end
endtask

task automatic adapt_compare_set(input string name, input string what, input int index[$],
                                 input int first[$], input int second[$]);
  int changed;
  string text;
  changed = 0;
  text = "";
  foreach (index[i]) begin
    if (first[i] != second[i]) begin
      changed++;
      text = {text, $sformatf(" %s[%0d] %0d->%0d", what, index[i], first[i], second[i])};
    end
  end
  check(changed == 0 && index.size() > 0, name, $sformatf(
        "%0d of %0d %s entries changed while the run was in the lane%s",
        changed,
        index.size(),
        what,
        text
        ));
endtask

// Runs of one level: the frequency integrator barely moves, taps and levels
// hold while the run is in the lane, and no bit error follows
task automatic test_single_level();
  bit locked;
  longint lock_symbols;
  logic [31:0] freq_before;
  logic [31:0] freq_after;
  longint read_before;
  longint read_after;
  longint start;
  longint first_sparse;
  longint last_sparse;
  longint level_end;
  longint tap_end;
  longint levels_done;
  real errors_start;
  int free_taps[$];
  int tap_index[$];
  int target_index[$];
  int tap_first[$];
  int tap_second[$];
  int target_first[$];
  int target_second[$];
  int reads;
  int tap_reads;
  int target_reads;
  int next_tap;
  int next_target;
  int run;
  int moved;
  int blocks;
  int bound;
  string name;

  acquire(tx_mode, main_position, "single_level", locked, lock_symbols);
  if (!locked) return;
  run_data(100, "single_level_before");
  for (int j = 0; j < 24; j++) begin
    if (j != main_position && j != main_position - 1) free_taps.push_back(j);
  end
  next_tap = 0;
  next_target = 0;
  run = 0;

  for (int round = 0; round < 2; round++) begin
    for (int level = 0; level < 4; level++) begin
      if (tx_mode == int'(HRX_MODE_NRZ_26G) && (level == 1 || level == 2)) continue;
      name = $sformatf("single_level_%0d_%0d", level, round);

      apb_read(AddrCdrFreq, freq_before);
      read_before = apb_done_cycle - 1;
      errors_start = hrx_sb_stat("errors");
      start = cycle;
      hrx_tb_set("hold_level", real'(AdaptRunSymbols * 4 + level));

      // The run begins within two blocks of the request. The sparse flag
      // freezes the levels from 9 cycles after the first all-level block to
      // 14 after the last, and the taps applied from 10 cycles after the
      // first to 45 after the last.
      first_sparse = start + 2;
      last_sparse = start + AdaptRunSymbols / SYMBOLS - 1;
      level_end = last_sparse + 14;
      tap_end = last_sparse + 45;
      reads = int'((level_end - (first_sparse + 9)) / AdaptReadCycles);
      tap_reads = reads / 3 < 7 ? (reads / 3 > 0 ? reads / 3 : 1) : 7;
      target_reads = (reads - tap_reads) / 2 < 16 ? (reads - tap_reads) / 2 : 16;
      if (target_reads < 1) target_reads = 1;
      tap_index.delete();
      target_index.delete();
      for (int i = 0; i < tap_reads; i++) begin
        tap_index.push_back(free_taps[(next_tap+i)%free_taps.size()]);
      end
      for (int i = 0; i < target_reads; i++) target_index.push_back((next_target + i) % 16);
      next_tap += tap_reads;
      next_target += target_reads;

      while (cycle < first_sparse + 9) @(negedge clk);
      adapt_read_set(AdaptAddrTargetLive, target_index, target_first);
      adapt_read_set(AddrFfeTapLive, tap_index, tap_first);
      while (cycle + AdaptReadCycles * target_reads < level_end) @(negedge clk);
      adapt_read_set(AdaptAddrTargetLive, target_index, target_second);
      levels_done = apb_done_cycle;
      adapt_read_set(AddrFfeTapLive, tap_index, tap_second);
      check(levels_done <= level_end && apb_done_cycle <= tap_end, {name, "_window"}, $sformatf(
            "levels read by %0d, taps by %0d cycles after the request, limits %0d and %0d",
            levels_done - start,
            apb_done_cycle - start,
            level_end - start,
            tap_end - start
            ));
      adapt_compare_set({name, "_levels"}, "LVL_TARGET_LIVE", target_index, target_first,
                        target_second);
      adapt_compare_set({name, "_taps"}, "FFE_TAP_LIVE", tap_index, tap_first, tap_second);

      // Frequency integrator across the run, once it has passed s5
      while (cycle < start + AdaptRunSymbols / SYMBOLS + 10) @(negedge clk);
      apb_read(AddrCdrFreq, freq_after);
      read_after = apb_done_cycle - 1;
      blocks = int'(read_after - read_before) - (AdaptRunSymbols / SYMBOLS - 1);
      bound = blocks * AdaptPdTotalMax * (1 << (20 - 16));
      moved = adapt_abs($signed(freq_after) - $signed(freq_before));
      check(moved <= bound, {name, "_freq"}, $sformatf(
            "CDR_FREQ moved by %0d (%0d before, %0d after), limit %0d for %0d blocks with data",
            moved,
            $signed(
                freq_before
            ),
            $signed(
                freq_after
            ),
            bound,
            blocks
            ));

      wait_cycles(HRX_LANE_LAT + 8);
      check(hrx_sb_stat("errors") == errors_start && pcs_valid === 1'b1, {name, "_data"}, $sformatf(
            "%0.0f bit errors while the run passed the lane", hrx_sb_stat("errors") - errors_start
            ));
      run_data(150, {name, "_after"});
      run++;
    end
  end
  note($sformatf("%0d tap and %0d level read pairs over %0d runs", next_tap, next_target, run));
endtask

// Commits that change DETECT and MODE under traffic. Every valid block of a
// new epoch, the first ones included, must decode without error.
task automatic adapt_commit_detect(input string name, input int detector);
  real errors_before;
  int  falls_before;
  errors_before = hrx_sb_stat("errors");
  falls_before  = pcs_falls;
  apb_write(AddrDetect, 32'(detector));
  apb_write(AddrCommit, 32'h1);
  wait_cycles(2 * CommitFlightCycles + 16);
  check(hrx_sb_stat("errors") == errors_before && pcs_falls == falls_before && pcs_valid === 1'b1, {
        name, "_edge"}, $sformatf(
        "%0.0f bit errors and %0d pcs_valid falls from the COMMIT to %0d cycles after it",
        hrx_sb_stat(
            "errors"
        ) - errors_before,
        pcs_falls - falls_before,
        2 * CommitFlightCycles + 16
        ));
  rx_detect = detector;
  run_data(100, name);
endtask

task automatic adapt_commit_mode(input string name, input int mode, input int detector,
                                 output bit locked);
  real errors_before;
  longint commit_cycle;
  errors_before  = hrx_sb_stat("errors");
  pcs_fall_cycle = -1;

  // The receiver restarts first, so no valid block meets the other mode
  scoreboard_on  = 1'b0;
  bring_up(mode, detector, main_position, precode);
  commit_cycle = cycle;
  while (pcs_valid === 1'b1 && cycle - commit_cycle < 16) @(negedge clk);
  hrx_tb_segment(mode, gray, precode, prbs);
  hrx_sb_unalign();
  scoreboard_on = 1'b1;
  relock(name, int'(watchdog_cycles), locked);
  if (!locked) return;
  wait_cycles(HRX_LANE_LAT + 16);
  check(pcs_fall_cycle >= 0, {name, "_restart"}, "pcs_valid fell for the restart");
  check(hrx_sb_stat("errors") == errors_before, {name, "_first_blocks"}, $sformatf(
        "%0.0f bit errors in the valid blocks up to %0d cycles after lock",
        hrx_sb_stat(
            "errors"
        ) - errors_before,
        HRX_LANE_LAT + 16
        ));
  run_data(200, name);
endtask

task automatic test_commit_tables();
  bit locked;
  longint lock_symbols;
  int order[$];
  acquire(tx_mode, main_position, "commit_tables", locked, lock_symbols);
  if (!locked) return;
  run_data(100, "commit_tables_before");

  // Every ordered pair of detect settings once
  order = '{
      int'(HRX_DETECT_SLICER),
      int'(HRX_DETECT_MLSE),
      int'(HRX_DETECT_DFE1),
      int'(HRX_DETECT_MLSE),
      int'(HRX_DETECT_SLICER),
      int'(HRX_DETECT_DFE1)
  };
  foreach (order[i]) begin
    adapt_commit_detect($sformatf("commit_tables_%s_%0d", detect_label(order[i]), i), order[i]);
  end

  // A mode change with a new detect setting in the same commit, the detect
  // settings in nrz_26g, and back
  adapt_commit_mode("commit_tables_nrz", int'(HRX_MODE_NRZ_26G), int'(HRX_DETECT_SLICER), locked);
  if (!locked) return;
  adapt_commit_detect("commit_tables_nrz_dfe1", int'(HRX_DETECT_DFE1));
  adapt_commit_detect("commit_tables_nrz_mlse", int'(HRX_DETECT_MLSE));
  adapt_commit_detect("commit_tables_nrz_slicer", int'(HRX_DETECT_SLICER));
  adapt_commit_mode("commit_tables_pam4", int'(HRX_MODE_PAM4_53G), int'(HRX_DETECT_MLSE), locked);
  if (!locked) return;
  adapt_commit_detect("commit_tables_pam4_dfe1", int'(HRX_DETECT_DFE1));
endtask

function automatic string detect_label(input int detector);
  case (detector)
    int'(HRX_DETECT_SLICER): return "slicer";
    int'(HRX_DETECT_DFE1): return "dfe1";
    int'(HRX_DETECT_MLSE): return "mlse";
    default: return "unknown";
  endcase
endfunction

task automatic run_adapt_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "adapt_converge": test_adapt_converge();
    "single_level": test_single_level();
    "commit_tables": test_commit_tables();
    default: found = 1'b0;
  endcase
endtask
