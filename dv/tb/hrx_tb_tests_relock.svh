// Start values of the climbs after loss of lock, loss of signal and timeout

localparam logic [11:0] ReloadAddrTarget = 12'h180;
localparam logic [11:0] ReloadAddrTargetLive = 12'h380;
localparam int ReloadTargetReset[4] = '{-384, -128, 128, 384};
// Written targets differ from the reset ones and between every previous
// symbol, so a reload from the wrong bank or index shows
localparam int ReloadTargetWritten[4] = '{-372, -124, 124, 372};
localparam real ReloadStepUi = 0.55;
localparam int ReloadSignalGap = 100;
localparam int ReloadPollCycles = 16;
localparam int ReloadAdaptRounds = 10;
localparam int ReloadAdaptWait = 200;
localparam int ReloadStatusTimeout = 4;

// Registers as the test last committed them, and the start values they give
int reload_tap_regs[24];
int reload_main_value;
int reload_pre1_value;
int reload_target_regs[16];
string reload_tap_source;
string reload_target_source;
int reload_taps[24];
int reload_targets[16];
int reload_live_taps[24];
int reload_live_targets[16];
int reload_mismatches;

function automatic int reload_floor_div(input int value, input int divisor);
  return value >= 0 ? value / divisor : -((divisor - 1 - value) / divisor);
endfunction

// SEQ_WATCHDOG that ends a climb in DETECT half a window before it could lock
function automatic longint reload_short_watchdog();
  return climb_blocks() + 3 * (longint'(1) << lock_window_default()) / 2;
endfunction

function automatic string reload_state_name(input logic [3:0] code);
  hrx_seq_state_e state;
  string name;
  state = hrx_seq_state_e'(code);
  if (code > 4'(HRX_SEQ_TIMEOUT)) return $sformatf("state %0d", code);
  name = state.name();
  return name.substr(8, name.len() - 1);
endfunction

// Start taps of a restarting commit, from FFE_TAP, FFE_MAIN and FFE_PRE1 as
// written and the preset rule of the register map
task automatic reload_expect();
  bit programmed;
  bit ffe_en;
  int main;
  main = rx_main;
  ffe_en = adapt_ctrl < 0 ? 1'b1 : adapt_ctrl[4];
  programmed = 1'b0;
  for (int j = 0; j < 24; j++) begin
    if (j != main && j != main - 1 && reload_tap_regs[j] != 0) programmed = 1'b1;
  end
  for (int j = 0; j < 24; j++) reload_taps[j] = reload_tap_regs[j];
  if (ffe_en && !programmed && main <= 22) begin
    for (int j = 0; j < 24; j++) reload_taps[j] = 0;
    if (rx_mode == int'(HRX_MODE_PAM4_53G)) begin
      reload_taps[main+1] = -reload_floor_div(reload_main_value, 2);
      if (main + 2 <= 23) reload_taps[main+2] = reload_floor_div(reload_main_value, 8);
      if (main + 3 <= 23) reload_taps[main+3] = -reload_floor_div(reload_main_value, 8);
    end else begin
      reload_taps[main+1] = -reload_floor_div(reload_main_value, 8);
    end
    reload_tap_source = "the preset of FFE_MAIN";
  end else begin
    reload_tap_source = "FFE_TAP as written";
  end
  reload_taps[main] = reload_main_value;
  if (main > 0) reload_taps[main-1] = reload_pre1_value;
  for (int i = 0; i < 16; i++) reload_targets[i] = reload_target_regs[i];
endtask

// Start values of the registers as the bring-up left them. Free taps that
// were not written read 0, which selects the preset, and FFE_PRE1 keeps its
// reset value of 0 unless it was written.
task automatic reload_expect_bring_up(input bit free_taps_written, input bit pre1_written);
  for (int j = 0; j < 24; j++) begin
    reload_tap_regs[j] = free_taps_written ? int'($signed(9'(programmed_taps[j]))) : 0;
  end
  reload_main_value = int'($signed(9'(programmed_taps[rx_main])));
  reload_pre1_value = pre1_written && rx_main > 0 ?
      int'($signed(9'(programmed_taps[rx_main-1]))) : 0;
  for (int i = 0; i < 16; i++) reload_target_regs[i] = ReloadTargetReset[i/4];
  reload_target_source = "the reset values of LVL_TARGET";
  reload_expect();
endtask

task automatic reload_read_live_taps();
  logic [31:0] value;
  for (int j = 0; j < 24; j++) begin
    apb_read(AddrFfeTapLive + 12'(4 * j), value);
    reload_live_taps[j] = $signed(value);
  end
endtask

task automatic reload_read_live_targets();
  logic [31:0] value;
  for (int i = 0; i < 16; i++) begin
    apb_read(ReloadAddrTargetLive + 12'(4 * i), value);
    reload_live_targets[i] = $signed(value);
  end
endtask

task automatic reload_read_live();
  reload_read_live_taps();
  reload_read_live_targets();
endtask

typedef enum int {
  RELOAD_LIVE_TAPS,
  RELOAD_TAPS,
  RELOAD_LIVE_TARGETS,
  RELOAD_TARGETS
} reload_list_e;

function automatic string reload_list(input reload_list_e which);
  string text;
  text = "";
  if (which == RELOAD_LIVE_TAPS || which == RELOAD_TAPS) begin
    for (int j = 0; j < 24; j++) begin
      text = {text, $sformatf(" %0d", which == RELOAD_TAPS ? reload_taps[j] : reload_live_taps[j])};
    end
  end else begin
    for (int i = 0; i < 16; i++) begin
      text = {text, $sformatf(
              " %0d", which == RELOAD_TARGETS ? reload_targets[i] : reload_live_targets[i])};
    end
  end
  return text;
endfunction

// Live entries that differ from the start values, and the largest difference
int reload_tap_diffs;
int reload_target_diffs;
int reload_tap_worst;
int reload_target_worst;
int reload_tap_at;
int reload_target_at;

function automatic void reload_count_adapted();
  int difference;
  reload_tap_diffs = 0;
  reload_target_diffs = 0;
  reload_tap_worst = 0;
  reload_target_worst = 0;
  reload_tap_at = -1;
  reload_target_at = -1;
  for (int j = 0; j < 24; j++) begin
    difference = reload_live_taps[j] - reload_taps[j];
    if (difference < 0) difference = -difference;
    if (difference != 0) reload_tap_diffs++;
    if (difference > reload_tap_worst) begin
      reload_tap_worst = difference;
      reload_tap_at = j;
    end
  end
  for (int i = 0; i < 16; i++) begin
    difference = reload_live_targets[i] - reload_targets[i];
    if (difference < 0) difference = -difference;
    if (difference != 0) reload_target_diffs++;
    if (difference > reload_target_worst) begin
      reload_target_worst = difference;
      reload_target_at = i;
    end
  end
endfunction

// The lane has adapted away from the start values, so a climb that keeps
// the adapted state fails the comparison after the fall
function automatic void reload_judge_adapted(input string name, input string when);
  check(reload_tap_diffs > 0 && reload_target_diffs > 0, {name, "_adapted"}, $sformatf(
        "%s, %0d of 24 live taps differ from the start taps of %s (largest %0d at tap %0d) and %0d of 16 live targets from those of %s (largest %0d at target %0d)",
        when, reload_tap_diffs, reload_tap_source, reload_tap_worst, reload_tap_at,
        reload_target_diffs, reload_target_source, reload_target_worst, reload_target_at));
  note($sformatf("%s: FFE_TAP_LIVE%s, LVL_TARGET_LIVE%s", when,
                 reload_list(RELOAD_LIVE_TAPS), reload_list(RELOAD_LIVE_TARGETS)));
endfunction

task automatic reload_check_adapted(input string name, input string when, input int rounds);
  for (int round = 0; round < rounds; round++) begin
    if (round > 0) wait_cycles(ReloadAdaptWait);
    reload_read_live();
    reload_count_adapted();
    if (reload_tap_diffs > 0 && reload_target_diffs > 0) break;
  end
  reload_judge_adapted(name, when);
endtask

// Reads STATUS until seq_state is one of states, the timeout flag shows or
// limit cycles from start have passed, and returns the last read
task automatic reload_poll_status(input bit [15:0] states, input longint start,
                                  input longint limit, input int gap,
                                  output logic [31:0] value);
  forever begin
    apb_read(AddrStatus, value);
    if (states[value[11:8]] || value[ReloadStatusTimeout] || cycle - start >= limit) return;
    wait_cycles(gap);
  end
endtask

// Polls STATUS until the climb is in PHASE and returns the states seen on the
// way, oldest first
task automatic reload_wait_phase(input longint limit, output bit found, output string states);
  logic [31:0] value;
  logic [3:0] last;
  longint start;
  start = cycle;
  found = 1'b0;
  states = "";
  last = 4'hF;
  while (cycle - start < limit) begin
    apb_read(AddrStatus, value);
    if (value[11:8] != last) begin
      states = {states, states == "" ? "" : " ", reload_state_name(value[11:8])};
      last = value[11:8];
    end
    if (value[11:8] == 4'(HRX_SEQ_PHASE)) begin
      found = 1'b1;
      return;
    end
    wait_cycles(ReloadPollCycles);
  end
endtask

// Live taps and targets read inside PHASE, against the start values
task automatic reload_check_climb(input string name, input string after, input longint limit);
  bit found;
  string states;
  logic [31:0] status;
  int tap_misses;
  int target_misses;
  string tap_text;
  string target_text;
  reload_wait_phase(limit, found, states);
  if (found) reload_read_live();
  apb_read(AddrStatus, status);
  check(found && status[11:8] == 4'(HRX_SEQ_PHASE), {name, "_in_phase"}, $sformatf(
        "STATUS.seq_state after %s went through %s, and reads %s after the 40 live reads",
        after, states, reload_state_name(status[11:8])));
  if (!found) return;

  tap_misses = 0;
  tap_text = "";
  for (int j = 0; j < 24; j++) begin
    if (reload_live_taps[j] != reload_taps[j]) begin
      tap_misses++;
      tap_text = {tap_text, $sformatf(" %0d:%0d/%0d", j, reload_live_taps[j], reload_taps[j])};
    end
  end
  target_misses = 0;
  target_text = "";
  for (int i = 0; i < 16; i++) begin
    if (reload_live_targets[i] != reload_targets[i]) begin
      target_misses++;
      target_text = {target_text, $sformatf(
                     " %0d:%0d/%0d", i, reload_live_targets[i], reload_targets[i])};
    end
  end
  reload_mismatches += tap_misses + target_misses;
  check(tap_misses == 0, {name, "_taps"}, $sformatf(
        "FFE_TAP_LIVE in PHASE after %s against the start taps of %s, %0d of 24 differ%s, live%s, expected%s",
        after, reload_tap_source, tap_misses,
        tap_misses == 0 ? "" : {" (tap:live/expected", tap_text, ")"},
        reload_list(RELOAD_LIVE_TAPS), reload_list(RELOAD_TAPS)));
  check(target_misses == 0, {name, "_targets"}, $sformatf(
        "LVL_TARGET_LIVE in PHASE after %s against %s, %0d of 16 differ%s, live%s, expected%s",
        after, reload_target_source, target_misses,
        target_misses == 0 ? "" : {" (target:live/expected", target_text, ")"},
        reload_list(RELOAD_LIVE_TARGETS), reload_list(RELOAD_TARGETS)));
endtask

// IRQ_STATUS after a fall holds the event that ended the lock and no other
task automatic reload_check_event(input string name, input int expected, input string what);
  logic [31:0] value;
  apb_read(AddrIrqStatus, value);
  check(value[expected] && (value[3:1] & ~(3'b1 << (expected - 1))) == 3'b0, {name, "_event"},
        $sformatf("IRQ_STATUS 0x%02h after %s, lol %0d los %0d timeout %0d", value[6:0], what,
                  value[IrqLol], value[IrqLos], value[IrqTimeout]));
  apb_write(AddrIrqStatus, 32'h7F);
endtask

// Bit errors on the valid blocks since a fall, then the checked data run
task automatic reload_check_data(input string name, input real errors_before,
                                 input real bits_before);
  run_data(data_cycles, name);
  check(hrx_sb_stat("errors") == errors_before && hrx_sb_stat("bits") > bits_before, {
        name, "_since_relock"}, $sformatf(
        "%0.0f bit errors in %0.0f bits of the valid blocks from the relock on",
        hrx_sb_stat("errors") - errors_before, hrx_sb_stat("bits") - bits_before));
endtask

task automatic test_relock_reload();
  bit locked;
  longint lock_symbols;
  longint lock_cycle;
  longint ui;
  longint fall_cycle;
  longint relock;
  longint start;
  longint short_watchdog;
  longint status_limit;
  longint tap_cycle;
  longint target_cycle;
  logic [3:0] tap_state;
  longint timeout_cycle;
  longint timeout_relock;
  logic [31:0] value;
  real errors_before;
  real bits_before;
  int falls_before;
  string lol_text;
  string los_text;
  string timeout_text;
  // A choice between two string literals comes out padded to the longer one
  string lock_word = "lock";
  string no_lock_word = "no lock";

  ui = longint'(SYMBOLS * ui_per_symbol(tx_mode));
  reload_mismatches = 0;
  acquire(tx_mode, main_position, "relock_reload", locked, lock_symbols);
  if (!locked) return;
  reload_expect_bring_up(1'b1, 1'b1);
  run_data(data_cycles, "relock_reload_first");

  // Loss of lock after a transmitter phase step that the loop does not pull in
  reload_check_adapted("relock_reload_lol", "locked before the phase step", ReloadAdaptRounds);
  apb_write(AddrIrqStatus, 32'h7F);
  falls_before = pcs_falls;
  start = cycle;
  hrx_tb_set("phase_step", ReloadStepUi);
  while (pcs_falls == falls_before && cycle - start < 4 * slip_to_fall_bound()) @(negedge clk);
  check(pcs_falls > falls_before, "relock_reload_lol_fall", $sformatf(
        "pcs_valid %s after a phase step of %0.2f UI",
        pcs_falls > falls_before ? $sformatf("fell %0d cycles", pcs_fall_cycle - start) :
            $sformatf("still high %0d cycles", cycle - start), ReloadStepUi));
  if (pcs_falls == falls_before) return;
  fall_cycle = pcs_fall_cycle;
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  reload_check_event("relock_reload_lol", IrqLol, "the phase step");
  reload_check_climb("relock_reload_lol", "the loss of lock", relock_bound());

  wait_relock(fall_cycle, 4 * relock_bound(), relock);
  check(relock >= 0 && relock <= relock_bound(), "relock_reload_lol_relock", $sformatf(
        "pcs_valid %s after its fall, bound %0d cycles (%0d UI)",
        relock < 0 ? "not back" : $sformatf("back %0d cycles (%0d UI)", relock, relock * ui),
        relock_bound(), relock_bound() * ui));
  lol_text = relock < 0 ? "none" : $sformatf("%0d", relock * ui);
  if (relock < 0) return;
  reload_check_data("relock_reload_lol_after", errors_before, bits_before);

  // New targets committed while locked. The commit keeps the adapted
  // targets, and the next climb must start from these.
  for (int i = 0; i < 16; i++) begin
    reload_target_regs[i] = ReloadTargetWritten[i/4] + 2 * (i % 4) - 3;
    apb_write(ReloadAddrTarget + 12'(4 * i), 32'(reload_target_regs[i]) & 32'h3FF);
  end
  apb_write(AddrCommit, 32'h1);
  reload_target_source = "LVL_TARGET as written";
  reload_expect();
  wait_cycles(2 * CommitFlightCycles);
  run_data(200, "relock_reload_target_commit");

  // Loss of signal
  reload_check_adapted("relock_reload_los", "locked before signal detect drops",
                       ReloadAdaptRounds);
  apb_write(AddrIrqStatus, 32'h7F);
  falls_before = pcs_falls;
  start = cycle;
  signal_off();
  wait_cycles(ReloadSignalGap);
  check(pcs_falls > falls_before && pcs_fall_cycle - start <= LossReactionCycles,
        "relock_reload_los_fall", $sformatf(
        "pcs_valid fell %0d times, %0d cycles after signal detect dropped", pcs_falls - falls_before,
        pcs_fall_cycle - start));
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  reload_check_event("relock_reload_los", IrqLos, "signal detect dropped");
  signal_on();
  start = cycle;
  reload_check_climb("relock_reload_los", "the loss of signal", relock_bound());
  wait_lock(int'(watchdog_cycles), locked, lock_cycle);
  if (!locked) lock_cycle = cycle;
  check(locked, "relock_reload_los_relock", $sformatf(
        "%s %0d cycles (%0d UI) after signal detect returned", locked ? lock_word : no_lock_word,
        lock_cycle - start, (lock_cycle - start) * ui));
  los_text = locked ? $sformatf("%0d", (lock_cycle - start) * ui) : "none";
  if (!locked) return;
  reload_check_data("relock_reload_los_after", errors_before, bits_before);

  // A climb that the watchdog ends in DETECT, half a window before it could
  // lock. The free taps go to zero with it, so the start taps are the preset.
  // Both are committed without signal, because the preset reloads the taps
  // at the commit and would disturb a locked lane.
  falls_before = pcs_falls;
  signal_off();
  wait_cycles(ReloadSignalGap);
  short_watchdog = reload_short_watchdog();
  for (int j = 0; j < 24; j++) begin
    if (j != rx_main && j != rx_main - 1) begin
      apb_write(AddrFfeTap + 12'(4 * j), 32'h0);
      reload_tap_regs[j] = 0;
    end
  end
  apb_write(AddrSeqWatchdog, 32'(short_watchdog));
  apb_write(AddrCommit, 32'h1);
  reload_expect();
  wait_cycles(2 * CommitFlightCycles);
  apb_write(AddrIrqStatus, 32'h7F);
  apb_write(AddrIrqEnable, 32'h1 << IrqTimeout);
  irq_rise_cycle = -1;
  signal_on();
  start = cycle;
  status_limit = short_watchdog + 64;

  // Taps in the target step, targets in DETECT. At 144 symbols DETECT
  // lasts only 96 cycles before this watchdog, enough for the 16 target
  // reads but not for all 40, so we read the taps first and poll for DETECT
  // back to back.
  reload_poll_status(16'(1) << HRX_SEQ_ADAPT_TGT | 16'(1) << HRX_SEQ_DETECT, start, status_limit,
                     ReloadPollCycles, value);
  tap_state = value[11:8];
  tap_cycle = cycle - start;
  reload_read_live_taps();
  reload_poll_status(16'(1) << HRX_SEQ_DETECT, start, status_limit, 0, value);
  check(value[11:8] == 4'(HRX_SEQ_DETECT), "relock_reload_timeout_detect", $sformatf(
        "STATUS 0x%08h (%s) %0d cycles after signal detect returned, SEQ_WATCHDOG %0d blocks",
        value, reload_state_name(value[11:8]), cycle - start, short_watchdog));
  target_cycle = cycle - start;
  reload_read_live_targets();
  reload_count_adapted();
  reload_judge_adapted("relock_reload_timeout", $sformatf(
                       "taps read in %s from cycle %0d and targets in DETECT from cycle %0d after signal detect returned, in the climb that times out",
                       reload_state_name(tap_state), tap_cycle, target_cycle));

  // Timeout flag, read afresh
  reload_poll_status(16'h0, start, status_limit, ReloadPollCycles, value);
  check(value[ReloadStatusTimeout] && !value[0], "relock_reload_timeout_status", $sformatf(
        "STATUS 0x%08h %0d cycles after signal detect returned, watchdog %0d blocks", value,
        cycle - start, short_watchdog));
  timeout_cycle = irq_rise_cycle;
  reload_check_event("relock_reload_timeout", IrqTimeout, "the watchdog expired");
  apb_write(AddrIrqEnable, 32'h1 << IrqLock);

  // The climb after a timeout drops what the timed-out climb adapted and
  // starts from the registers committed before it
  reload_expect();
  reload_check_climb("relock_reload_timeout", "the timeout", relock_bound());

  // The reset watchdog back, so that this climb can lock
  apb_write(AddrSeqWatchdog, 32'(16384 * BlockScale));
  apb_write(AddrCommit, 32'h1);
  start = cycle;
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  wait_lock(int'(watchdog_cycles), locked, lock_cycle);
  if (!locked) lock_cycle = cycle;
  check(locked, "relock_reload_timeout_relock", $sformatf(
        "%s %0d cycles (%0d UI) after the watchdog was restored in PHASE",
        locked ? lock_word : no_lock_word, lock_cycle - start, (lock_cycle - start) * ui));

  // Same bound as the relock after a loss of lock, from the timeout on
  for (int i = 0; i < 8 && locked && !pcs_valid; i++) @(negedge clk);
  timeout_relock = -1;
  if (locked && pcs_valid && timeout_cycle >= 0) timeout_relock = pcs_rise_cycle - timeout_cycle;
  check(timeout_relock >= 0 && timeout_relock <= relock_bound(),
        "relock_reload_timeout_relock_bound", $sformatf(
        "pcs_valid %s after the timeout, bound %0d cycles (%0d UI)",
        timeout_relock < 0 ? "not back" :
            $sformatf("back %0d cycles (%0d UI)", timeout_relock, timeout_relock * ui),
        relock_bound(), relock_bound() * ui));
  timeout_text = timeout_relock < 0 ? "none" : $sformatf("%0d", timeout_relock * ui);
  if (locked) reload_check_data("relock_reload_timeout_after", errors_before, bits_before);

  $display(
      "RESULT relock_reload lol_relock_ui=%s los_relock_ui=%s timeout_relock_ui=%s relock_bound_ui=%0d mismatches=%0d cycles=%0d",
      lol_text, los_text, timeout_text, relock_bound() * ui, reload_mismatches, cycle);
endtask

`HRX_TB_TEST(relock_reload)
