// Reset, bring-up, lock and data tasks of the top-level testbench

int rx_mode;
int rx_main;
int rx_precode;
int rx_gray;
int rx_detect;
int programmed_taps[24];
int seq_watchdog_blocks = -1;

// Taps as applied, against the programmed ones when FFE adaptation is off,
// because then the adapted state must follow the registers
task automatic check_live_taps(input string name);
  logic [31:0] value;
  int live[24];
  int mismatches;
  string text;
  mismatches = 0;
  text = "";
  for (int j = 0; j < 24; j++) begin
    apb_read(AddrFfeTapLive + 12'(4 * j), value);
    live[j] = $signed(value);
    text = {text, $sformatf(" %0d", live[j])};
    if (live[j] != programmed_taps[j]) mismatches++;
  end
  note($sformatf("FFE_TAP_LIVE%s", text));
  if (adapt_ctrl >= 0 && adapt_ctrl[4] == 1'b0) begin
    check(mismatches == 0, {name, "_live_taps"}, $sformatf(
          "%0d of 24 live taps differ from the programmed taps with FFE adaptation off", mismatches
          ));
  end
endtask

// Live taps in a note, as the lane adapted them
task automatic note_live_taps();
  logic [31:0] value;
  string text;
  text = "";
  for (int j = 0; j < 24; j++) begin
    apb_read(AddrFfeTapLive + 12'(4 * j), value);
    text = {text, $sformatf(" %0d", $signed(value))};
  end
  note($sformatf("FFE_TAP_LIVE%s", text));
endtask

// Both channel files of the long reach, 0 when either is missing
function automatic bit load_long_channel();
  channel_name = "long";
  return hrx_tb_load_channel("dv/tests/cases/channel/long.txt", 0) != 0 &&
      hrx_tb_load_channel("dv/tests/cases/channel/long_26g.txt", 1) != 0;
endfunction

function automatic int ui_per_symbol(input int mode);
  return mode == int'(HRX_MODE_PAM4_53G) ? 1 : 2;
endfunction

function automatic longint expected_latency_ui(input int mode, input int main);
  return longint'(ui_per_symbol(mode)) * (HRX_LANE_LAT * SYMBOLS + main);
endfunction

task automatic wait_cycles(input int count);
  repeat (count) @(negedge clk);
endtask

// Both pins low together clear both domains at once
task automatic power_up();
  rst_n = 1'b0;
  presetn = 1'b0;
  adc_valid = 1'b1;
  wait_cycles(8);
  rst_n = 1'b1;
  presetn = 1'b1;
  origin_cycle = cycle + 3;
  wait_cycles(6);
  idle_check_on = 1'b1;
endtask

// The transmitter starts, then signal detect follows
task automatic signal_on();
  hrx_tb_set("signal", 1.0);
  wait_cycles(4);
  sigdet_async = 1'b1;
  sigdet_cycle = cycle;
endtask

task automatic signal_off();
  sigdet_async = 1'b0;
  hrx_tb_set("signal", 0.0);
endtask

// Taps given as knobs replace those of the taps file: MAIN_TAP for the main
// tap, PRE1 for the first precursor, and FFE_TAPS as a comma list of the
// taps from main + 1 on, every other free tap then being zero
function automatic bit tap_knobs(input int main, inout int taps[24]);
  string text;
  int value;
  int position;
  int start;
  bit given;
  given = 1'b0;
  if ($value$plusargs("MAIN_TAP=%d", value)) begin
    taps[main] = value;
    given = 1'b1;
  end
  if (main > 0 && $value$plusargs("PRE1=%d", value)) begin
    taps[main-1] = value;
    given = 1'b1;
  end
  if ($value$plusargs("FFE_TAPS=%s", text)) begin
    for (int j = 0; j < 24; j++) if (j != main && j != main - 1) taps[j] = 0;
    position = main + 1;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (position <= 23) taps[position] = text.substr(start, i - 1).atoi();
        position++;
        start = i + 1;
      end
    end
    given = 1'b1;
  end
  return given;
endfunction

// Firmware bring-up: mode, detector, precoding, FFE, loop gains, commit.
// With at_restart set the commit restarts a locked lane, and the scoreboard
// keeps the old bank until pcs_valid falls.
task automatic bring_up(input int mode, input int detector, input int main, input bit use_precode,
                        input bit at_restart = 1'b0);
  int from_file;
  int taps[24];
  logic [31:0] value;
  from_file = hrx_tb_prepare_taps(
      {
        "dv/tests/cases/channel/",
        channel_name,
        mode == int'(HRX_MODE_PAM4_53G) ? "_taps.txt" : "_26g_taps.txt"
      },
      mode,
      main
  );
  for (int j = 0; j < 24; j++) taps[j] = hrx_tb_tap(j);
  if (tap_knobs(main, taps)) from_file = -1;
  note($sformatf(
       "FFE taps for main %0d from %s: main %0d pre1 %0d",
       main,
       from_file < 0 ? "the tap knobs" :
           from_file ? "the channel's taps file" : "the testbench solver",
       taps[main],
       main > 0 ? taps[main-1] : 0
       ));

  // MAIN_TAP writes FFE_MAIN alone, so the free taps start from their preset
  if (main_tap_alone >= 0) begin
    for (int j = 0; j < 24; j++) taps[j] = 0;
    taps[main] = main_tap_alone;
    note($sformatf("FFE_MAIN %0d at position %0d alone, no FFE_TAP or FFE_PRE1 write",
                   main_tap_alone, main));
  end

  apb_write(AddrMode, 32'(mode));
  apb_write(AddrDetect, 32'(detector));
  apb_write(AddrLaneCtrl, {16'h0, 8'd8, 6'h0, 1'(gray), 1'(use_precode)});
  if (main_tap_alone < 0) begin
    for (int j = 0; j < 24; j++) begin
      if (j != main && j != main - 1) apb_write(AddrFfeTap + 12'(4 * j), 32'(taps[j]) & 32'h1FF);
    end
  end
  apb_write(AddrFfeMain, {7'h0, 9'(taps[main]), 11'h0, 5'(main)});
  if (main_tap_alone < 0) apb_write(AddrFfePre1, main > 0 ? (32'(taps[main-1]) & 32'h1FF) : 32'h0);
  // The detector gain is proportional to the symbols per block, so a smaller
  // build lowers both shifts by log2 of the scale (3 at 16 symbols) to keep
  // the loop gain per update that the reset values give at 144 symbols.
  if (cdr_kp >= 0) apb_write(AddrCdrKp, 32'(cdr_kp));
  else if (BlockScale > 1) apb_write(AddrCdrKp, 32'(HRX_CFG_DEFAULT.cdr.kp) - GainShift);
  if (cdr_ki >= 0) apb_write(AddrCdrKi, 32'(cdr_ki));
  else if (BlockScale > 1) apb_write(AddrCdrKi, 32'(HRX_CFG_DEFAULT.cdr.ki) - GainShift);
  // The timer defaults count 144-symbol blocks, so a smaller build gets them
  // scaled to the same time in UI. The lock window's reset value already
  // follows the build.
  if (fast_timers != 0) begin
    apb_write(AddrSeqFreq, 32'(512 * BlockScale));
    apb_write(AddrSeqPhase, 32'(256 * BlockScale));
    apb_write(AddrSeqAdapt, 32'(128 * BlockScale));
  end else if (BlockScale > 1) begin
    apb_write(AddrSeqFreq, 32'(1024 * BlockScale));
    apb_write(AddrSeqPhase, 32'(512 * BlockScale));
    apb_write(AddrSeqAdapt, 32'(256 * BlockScale));
  end
  if (seq_watchdog_blocks >= 0) apb_write(AddrSeqWatchdog, 32'(seq_watchdog_blocks));
  else if (BlockScale > 1) apb_write(AddrSeqWatchdog, 32'(16384 * BlockScale));
  if (adapt_ctrl >= 0) apb_write(AddrAdaptCtrl, 32'(adapt_ctrl));
  apb_write(AddrIrqStatus, 32'h7F);
  apb_write(AddrIrqEnable, 32'h1 << IrqLock);
  apb_write(AddrCommit, 32'h1);
  commit_write_cycle = apb_done_cycle;
  for (int j = 0; j < 24; j++) programmed_taps[j] = taps[j];

  receive_as(mode, main, int'(use_precode), detector, at_restart);
  apb_read(AddrStatus, value);
endtask

// Settings the scoreboard decodes with. With at_restart set the old bank
// stays until pcs_valid falls.
function automatic void receive_as(input int mode, input int main, input int use_precode,
                                   input int detector, input bit at_restart = 1'b0);
  rx_mode = mode;
  rx_main = main;
  rx_precode = mode == int'(HRX_MODE_NRZ_26G) ? 0 : use_precode;
  rx_gray = gray;
  rx_detect = detector;
  if (at_restart) hrx_sb_restart_bank(rx_mode, rx_gray, rx_precode, rx_main);
  else hrx_sb_bank(0, rx_mode, rx_gray, rx_precode, rx_main);
endfunction

// Lane out of reset with the signal present. Signal detect counts from
// three cycles after the release.
task automatic release_lane(output longint release_cycle, output longint start);
  hrx_tb_set("signal", 1.0);
  sigdet_async = 1'b1;
  adc_valid = 1'b1;
  scoreboard_on = 1'b1;
  wait_cycles(4);
  rst_n = 1'b1;
  release_cycle = cycle;
  start = release_cycle + 3;
  sigdet_cycle = start;
endtask

// CDR_PPM readout against the transmitter's offset. CDR_PPM counts 1/16 ppm
// and is positive for a transmitter slower than the ADC clock, while the
// model's offset is positive for a faster one. The interface specification
// gives 1 ppm under a static offset and 3 ppm with the sinusoidal jitter of
// the operating conditions on top.
localparam real PpmReadoutTolerance = 1.0;
localparam real PpmReadoutJitterTolerance = 3.0;

longint ppm_static_cycle = 0;
real ppm_static_value = 0.0;

// Last cycle in which the model's offset changed
always @(negedge clk) begin
  if (hrx_tb_ppm() != ppm_static_value) begin
    ppm_static_value = hrx_tb_ppm();
    ppm_static_cycle = cycle;
  end
end

// Readout window in blocks, 2^P with P = 10 + floor(log2(144 / SYMBOLS))
function automatic longint ppm_window_blocks();
  int shift;
  shift = 0;
  while ((SYMBOLS << (shift + 1)) <= 144) shift++;
  return longint'(1) << (10 + shift);
endfunction

function automatic real ppm_readout_tolerance();
  return sj_uipp > 0.0 ? PpmReadoutJitterTolerance : PpmReadoutTolerance;
endfunction

// A read is covered once STATUS.lock has been set for 2^(P+1) + 1 cycles in
// a row, the first window after lock giving no mean, under an unchanged
// offset. Lock is seen at the port, where pcs_valid follows it HRX_LANE_LAT
// cycles later, so the span is counted from the rise of pcs_valid and is
// that much longer than the specification's. A commit can move the lock
// point, which the specification's limit leaves out, so the span must also
// hold no COMMIT write.
function automatic longint ppm_readout_span();
  return 2 * ppm_window_blocks() + 1 + HRX_LANE_LAT;
endfunction

// After a change of the offset the windows that start within 2^P blocks of
// it are not covered, so a read also waits until the offset has been static
// for 3 * 2^P + 1 cycles. The specification asks for lock over the same
// cycles, but a lock that rose after the change drops its first window, and
// the lock span alone then keeps the read off the early windows.
function automatic longint ppm_static_span();
  return 3 * ppm_window_blocks() + 1 + HRX_LANE_LAT;
endfunction

function automatic bit ppm_readout_valid();
  return pcs_valid === 1'b1 && pcs_rise_cycle >= 0 && cycle - pcs_rise_cycle >= ppm_readout_span() &&
      cycle - ppm_static_cycle >= ppm_static_span() &&
      cycle - apb_commit_cycle >= ppm_readout_span();
endfunction

function automatic bit ppm_readout_within(input logic [31:0] value);
  real error;
  error = real'($signed(value)) / 16.0 + hrx_tb_ppm();
  return error <= ppm_readout_tolerance() && error >= -ppm_readout_tolerance();
endfunction

bit ppm_check_armed = 1'b0;
string ppm_check_name;

// Waits on the lock until the readout is covered and checks it. A lane that
// drops lock meanwhile, or an offset that moves, leaves the read uncovered.
task automatic ppm_readout_wait(input string name);
  logic [31:0] value;
  longint start;
  start = cycle;
  while (!ppm_readout_valid() && cycle - start <= ppm_static_span() + 4 * HRX_LANE_LAT) begin
    @(negedge clk);
  end
  ppm_check_armed = 1'b0;
  if (!ppm_readout_valid()) begin
    note($sformatf("%s: CDR_PPM not checked, lock or offset not steady for a window", name));
    return;
  end
  apb_read(AddrCdrPpm, value);
  check(ppm_readout_within(value), {name, "_ppm_readout"}, $sformatf(
        "CDR_PPM %0d (%0.2f ppm) with the transmitter %0.1f ppm fast, tolerance %0.1f ppm",
        $signed(value), real'($signed(value)) / 16.0, hrx_tb_ppm(), ppm_readout_tolerance()));
endtask

// Called where a test sees lock. The read is made at once if it is already
// covered, and otherwise at the end of the test, so that the wait for a
// whole window does not move the test's own steps.
task automatic check_ppm_readout(input string name);
  if (ppm_readout_valid()) begin
    ppm_readout_wait(name);
  end else begin
    ppm_check_armed = 1'b1;
    ppm_check_name  = name;
  end
endtask

task automatic ppm_readout_final();
  if (ppm_check_armed) ppm_readout_wait(ppm_check_name);
endtask

// Waits for the lock interrupt, then confirms lock in STATUS and clears it
task automatic wait_lock(input int limit, output bit locked, output longint lock_cycle);
  logic [31:0] value;
  longint start;
  start = cycle;
  locked = 1'b0;
  lock_cycle = -1;
  while (cycle - start < limit) begin
    @(negedge clk);
    if (irq === 1'b1) begin
      lock_cycle = cycle;
      break;
    end
    if (verbose > 0 && (cycle - start) % (verbose > 1 ? 50 : 500) == 0) begin
      logic [31:0] ppm_value;
      apb_read(AddrStatus, value);
      apb_read(AddrCdrPpm, ppm_value);
      note($sformatf(
           "cycle %0d STATUS 0x%08h seq_state %0d pi_code %0d data phase %0.3f UI CDR_PPM %0.1f",
           cycle,
           value,
           value[11:8],
           pi_code,
           hrx_tb_block_phase(
               cycle - 1
           ),
           $signed(
               ppm_value
           ) / 16.0
           ));
    end
  end
  if (lock_cycle < 0) return;
  apb_read(AddrStatus, value);
  locked = value[0];
  apb_write(AddrIrqStatus, 32'h1 << IrqLock);
  if (locked) check_ppm_readout("lock");
endtask

// Checked traffic: every valid block against the transmitter, no valid drop
// and no slip. The scoreboard compares each symbol with the one the ADC
// sampled, so a lost or repeated symbol shows only in its slip count.
task automatic run_data(input int count, input string name);
  real errors_before;
  real bits_before;
  real slips_before;
  real alignments_before;
  int  falls_before;
  errors_before     = hrx_sb_stat("errors");
  bits_before       = hrx_sb_stat("bits");
  slips_before      = hrx_sb_stat("slips");
  alignments_before = hrx_sb_stat("alignments");
  falls_before      = pcs_falls;
  wait_cycles(count);
  check(hrx_sb_stat("slips") == slips_before && hrx_sb_stat("alignments") == alignments_before,
        {name, "_slip"}, $sformatf("%0.0f symbols lost or repeated, %0.0f new alignments",
        hrx_sb_stat("slips") - slips_before, hrx_sb_stat("alignments") - alignments_before));
  check(hrx_sb_stat("errors") == errors_before && hrx_sb_stat("bits") > bits_before, {name, "_data"
        }, $sformatf(
        "%0.0f bits checked, %0.0f errors, alignment offset %0.0f",
        hrx_sb_stat(
            "bits"
        ) - bits_before,
        hrx_sb_stat(
            "errors"
        ) - errors_before,
        hrx_sb_stat(
            "offset"
        )
        ));
  check(pcs_falls == falls_before && pcs_valid === 1'b1, {name, "_valid"}, $sformatf(
        "pcs_valid fell %0d times", pcs_falls - falls_before));
endtask

// Every bit since signal detect
function automatic void check_all_data(input string name);
  check(hrx_sb_stat("errors") == 0.0 && hrx_sb_stat("bits") > 0.0, name, $sformatf(
        "%0.0f bit errors in %0.0f bits since signal detect", hrx_sb_stat("errors"),
        hrx_sb_stat("bits")));
endfunction

// Clean data with the sampling phase recorded, for its circular mean and peak error
task automatic run_data_phase(input string name, output real centre, output real peak);
  hrx_ph_clear();
  phase_on = 1'b1;
  run_data(data_cycles, name);
  phase_on = 1'b0;
  centre = hrx_ph_result("center");
  peak = hrx_ph_result("peak");
endtask

// Cycles from the fall of pcs_valid to its return, once the lane locks
// within limit cycles, or -1
task automatic wait_relock(input longint fall_cycle, input longint limit, output longint relock);
  bit locked;
  longint lock_cycle;
  wait_lock(int'(limit), locked, lock_cycle);
  for (int i = 0; i < 8 && !pcs_valid; i++) @(negedge clk);
  relock = -1;
  if (locked && pcs_valid) relock = pcs_rise_cycle - fall_cycle;
endtask

// Brings the lane to lock from power-up with the signal arriving after
// configuration; returns the lock time in symbols of the mode
task automatic acquire(input int mode, input int main, input string name, output bit locked,
                       output longint lock_symbols);
  longint lock_cycle;
  bring_up(mode, detect, main, precode);
  wait_cycles(16);
  scoreboard_on = 1'b1;
  signal_on();
  wait_lock(int'(watchdog_cycles), locked, lock_cycle);
  lock_symbols = (lock_cycle - sigdet_cycle) * SYMBOLS;
  check(locked, {name, "_lock"}, $sformatf(
        "lock after %0d UI (%0d cycles) from signal detect, data phase %0.3f UI from the cursor",
        lock_symbols,
        lock_cycle - sigdet_cycle,
        hrx_tb_block_phase(
            cycle - 1
        )
        ));
endtask

// Waits for the lock interrupt after a disturbance and reports the time
task automatic relock(input string name, input int limit, output bit locked);
  longint lock_cycle;
  longint start;
  start = cycle;
  wait_lock(limit, locked, lock_cycle);
  check(locked, {name, "_relock"}, $sformatf(
        "relocked after %0d cycles, data phase %0.3f UI from the cursor",
        lock_cycle - start,
        hrx_tb_block_phase(
            cycle - 1
        )
        ));
endtask
