// Random firmware activity on a lane in traffic, selected by +TEST=soak

localparam logic [11:0] SoakAddrCdrCtrl = 12'h05C;
localparam logic [11:0] SoakAddrPdMask = 12'h060;
localparam logic [11:0] SoakAddrLvlTarget = 12'h180;
localparam logic [11:0] SoakAddrLowconf = 12'h514;
localparam int SoakKinds = 15;
localparam int SoakCiOps = 120;
// Decision span of an output block in input blocks: the FFE history and the
// early DFE reach back two blocks at 16 symbols, two more for error
// propagation, and the MLSE traceback one ahead
localparam int SoakSpanBack = 4;
localparam int SoakSpanAhead = 1;
// A block counts as sampled under an eye-scan offset, for the data checks,
// when its data phase lies this many codes or more from the phase before
// the scan
localparam real SoakOffsetCodes = 2.0;
// Input blocks before an output block whose codes hold it back from the PCS
localparam int SoakHoldBack = (HRX_MLSE_WARMUP + HRX_FFE_TAPS - 1 + SYMBOLS - 1) / SYMBOLS;
// The scoreboard finds a slip from the nearest transmitted symbol, so the
// scan offsets stay a quarter UI clear of the half-UI point
localparam int SoakPiOffsetLimit = 32;
localparam int SoakPollCycles = 8;

typedef enum int {
  SOAK_STATUS,
  SOAK_READBACK,
  SOAK_DETECT,
  SOAK_LANE_CTRL,
  SOAK_ADAPT,
  SOAK_TABLES,
  SOAK_LOCK,
  SOAK_EYE,
  SOAK_TS,
  SOAK_HIST,
  SOAK_COUNTERS,
  SOAK_LOS,
  SOAK_BAD_ACCESS,
  SOAK_IRQ,
  SOAK_MON
} soak_kind_e;

string soak_kind_names[SoakKinds] = '{
    "status", "readback", "detect", "lane_ctrl", "adapt", "tables", "lock", "eye", "ts", "hist",
    "counters", "los", "bad_access", "irq", "mon"
};

int unsigned soak_state;
int soak_op;
string soak_op_text;
bit soak_stop;

// Per-cycle record from the start of the soak, index cycle - soak_origin:
// the data phase of the block on adc_sample, and pcs_valid, the bit errors
// and the running low-confidence count of the block on the PCS port
real soak_phase[$];
bit soak_valid[$];
int soak_errors[$];
real soak_lowconf[$];
longint soak_origin;
longint soak_low_cycle;
bit soak_fall_expected;
int soak_unexpected_falls;
string soak_fall_text;

// pcs_valid low outside the eye-scan holds, for the interrupt causes
longint soak_unheld_low_cycle;
longint soak_unheld_fall_cycle;
bit soak_run_expected;
bit soak_run_counted;

// An open eye-scan gap in the stream: the scoreboard's shift and alignment
// count at its start
bit soak_gap_open;
real soak_gap_base;
real soak_gap_alignments;
longint soak_gap_cycle;
int soak_gaps;

// Scans with a nonzero PI offset: first and last input block and the phase
// before, for the data checks
longint soak_scan_first[$];
longint soak_scan_last[$];
real soak_scan_base[$];

// pi_code of every recorded cycle, and per burst the cycles of pi_code that
// carry an applied offset: from first to sure for certain, and to last at most
int soak_code[$];
longint soak_run_first[$];
longint soak_run_sure[$];
longint soak_run_last[$];

// While a scan's runs are not yet found, the low cycles of pcs_valid wait
// here with their fall flag and the loss-of-signal flag of their cycle
bit soak_scan_pending;
longint soak_deferred_cycle[$];
bit soak_deferred_fall[$];
bit soak_deferred_expected[$];

// SOAK_DROP=n makes the record see pcs_valid low n cycles after each low run
// during a scan, as a lane that holds back a block too many would show it
int soak_drop_after;
longint soak_real_low_cycle;

// SOAK_TRACE=1 notes pi_code over every scan with its placed bursts
bit soak_trace;

int soak_checks[string];
int soak_failures[string];
string soak_first_failure[string];
int soak_kind_count[SoakKinds];

// Lane and register state as the test programmed it
int soak_lock_window;
bit soak_frozen;
int soak_irq_enable;
longint soak_irq_clear[7];
longint soak_irq_cause[7];
longint soak_disturb_cycle;
longint soak_commit_cycle;
bit soak_ts_taken;
logic [31:0] soak_eye_err;
logic [31:0] soak_eye_count;
int soak_mon_prbs;
bit soak_mon_raw;
longint soak_hist_clean_cycle;
longint soak_hist_seen[int];
bit soak_snapshot_taken;
longint soak_snapshot_cycle;
bit soak_snapshot_cleared;
logic [31:0] soak_snapshot_lowconf;
longint soak_snapshot_prbs_errors;
longint soak_snapshot_prbs_bits;
longint soak_ui_last;
longint soak_ts_ui;
logic [31:0] soak_ts_pi;

function automatic int soak_pick(input int low, input int high);
  soak_state ^= soak_state << 13;
  soak_state ^= soak_state >> 17;
  soak_state ^= soak_state << 5;
  return low + int'(soak_state % 32'(high - low + 1));
endfunction

function automatic void soak_check(input bit ok, input string name, input string detail);
  if (!soak_checks.exists(name)) begin
    soak_checks[name] = 0;
    soak_failures[name] = 0;
  end
  soak_checks[name]++;
  if (ok) return;
  soak_failures[name]++;
  if (soak_failures[name] <= 3) begin
    $display("NOTE soak failure %s at cycle %0d, op %0d (%s): %s", name, cycle, soak_op,
             soak_op_text, detail);
  end
  if (!soak_first_failure.exists(name)) begin
    soak_first_failure[name] = $sformatf("%s, cycle %0d, op %0d (%s)", detail, cycle, soak_op,
                                         soak_op_text);
  end
endfunction

function automatic real soak_abs(input real value);
  return value < 0.0 ? -value : value;
endfunction

// A cycle with pcs_valid low. Every cycle of a run that no loss of signal
// explains must be held back by a scan, from the fall to the rise.
function automatic void soak_judge_low(input longint low_cycle, input bit fall,
                                       input bit fall_expected);
  bit held;
  held = soak_held(low_cycle);
  soak_low_cycle = low_cycle;
  if (!held) soak_unheld_low_cycle = low_cycle;
  if (fall) begin
    soak_run_expected = fall_expected;
    soak_run_counted = 1'b0;
    if (!held) soak_unheld_fall_cycle = low_cycle;
  end
  if (!soak_run_expected && !fall_expected && !held && !soak_run_counted) begin
    soak_unexpected_falls++;
    soak_run_counted = 1'b1;
    if (soak_fall_text == "") begin
      soak_fall_text = $sformatf("first in cycle %0d, op %0d (%s)", low_cycle, soak_op,
                                 soak_op_text);
    end
  end
endfunction

// Record of every cycle
task automatic soak_record();
  real errors_last;
  real errors_now;
  bit valid_last;
  bit valid_seen;
  errors_last = hrx_sb_stat("errors");
  valid_last  = pcs_valid;
  @(negedge clk);
  soak_origin = cycle;
  forever begin
    // Past the testbench's own falling-edge work for this cycle
    #1;
    errors_now = hrx_sb_stat("errors");
    soak_phase.push_back(hrx_tb_block_phase(cycle));
    soak_valid.push_back(pcs_valid === 1'b1);
    soak_errors.push_back(int'(errors_now - errors_last));
    soak_lowconf.push_back(hrx_sb_stat("lowconf"));
    soak_code.push_back(int'(pi_code));
    soak_record_gap(valid_last);
    valid_seen = pcs_valid === 1'b1;
    if (!valid_seen) soak_real_low_cycle = cycle;
    else if (soak_drop_after > 0 && soak_scan_pending &&
             cycle - soak_real_low_cycle == soak_drop_after)
      valid_seen = 1'b0;
    if (!valid_seen) begin
      if (soak_scan_pending) begin
        soak_deferred_cycle.push_back(cycle);
        soak_deferred_fall.push_back(valid_last);
        soak_deferred_expected.push_back(soak_fall_expected);
      end else begin
        soak_judge_low(cycle, valid_last, soak_fall_expected);
      end
    end
    valid_last  = valid_seen;
    errors_last = errors_now;
    @(negedge clk);
  end
endtask

function automatic real soak_mean_phase(input longint first, input longint last);
  real sum_cos;
  real sum_sin;
  sum_cos = 0.0;
  sum_sin = 0.0;
  for (longint k = first; k <= last; k++) begin
    if (k < soak_origin || k - soak_origin >= soak_phase.size()) continue;
    sum_cos += $cos(2.0 * 3.14159265358979 * soak_phase[k-soak_origin]);
    sum_sin += $sin(2.0 * 3.14159265358979 * soak_phase[k-soak_origin]);
  end
  return $atan2(sum_sin, sum_cos) / (2.0 * 3.14159265358979);
endfunction

// Output block b leaves the port HRX_LANE_LAT cycles after input block b,
// and the interface holds it back when pi_code carried an applied offset in
// any cycle from b - SoakHoldBack - 2 to b - 1. With sure set only the
// cycles certain to carry one count.
function automatic bit soak_held(input longint port_cycle, input bit sure = 1'b0);
  longint block;
  block = port_cycle - HRX_LANE_LAT;
  foreach (soak_run_first[r]) begin
    if (soak_run_first[r] <= block - 1 &&
        (sure ? soak_run_sure[r] : soak_run_last[r]) >= block - SoakHoldBack - 2)
      return 1'b1;
  end
  return 1'b0;
endfunction

// The scoreboard aligns again after every gap in the stream. After a gap of
// a scan hold it must find the shift it had before, so no symbol was lost or
// repeated across the gap.
task automatic soak_record_gap(input bit valid_last);
  if (soak_gap_open && hrx_sb_stat("alignments") != soak_gap_alignments) begin
    soak_gaps++;
    soak_check(hrx_sb_stat("base") == soak_gap_base, "eye_stream", $sformatf(
               "the stream after the hold from cycle %0d is %0.0f symbols off its place before it",
               soak_gap_cycle, hrx_sb_stat("base") - soak_gap_base));
    soak_gap_open = 1'b0;
  end
  if (soak_fall_expected) soak_gap_open = 1'b0;
  if (valid_last && pcs_valid !== 1'b1 && !soak_fall_expected && !soak_gap_open &&
      (soak_scan_pending || soak_held(cycle))) begin
    soak_gap_open = 1'b1;
    soak_gap_base = hrx_sb_stat("base");
    soak_gap_alignments = hrx_sb_stat("alignments");
    soak_gap_cycle = cycle;
  end
endtask

// An output block is exempt when an input block of its decision span was
// sampled under the offset of a scan
function automatic bit soak_exempt(input longint port_cycle);
  longint block;
  block = port_cycle - HRX_LANE_LAT;
  foreach (soak_scan_first[s]) begin
    for (longint k = block - SoakSpanBack; k <= block + SoakSpanAhead; k++) begin
      if (k < soak_scan_first[s] || k > soak_scan_last[s]) continue;
      if (k < soak_origin || k - soak_origin >= soak_phase.size()) continue;
      if (soak_abs(mon_wrap(soak_phase[k-soak_origin] - soak_scan_base[s])) * 128.0 >=
          SoakOffsetCodes)
        return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Register access with the response the specification gives it
task automatic soak_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe, input bit expect_error,
                           output logic [31:0] rdata);
  bit error;
  apb_transfer(write, addr, data, strobe, rdata, error);
  soak_check(error == expect_error, "apb_response", $sformatf(
             "%s 0x%03h data 0x%08h strobes %b: PSLVERR %0d, expected %0d", write ? "write" : "read",
             addr, data, strobe, error, expect_error));
  if (addr != MonAddrHistData || error) begin
    soak_check(apb_waits == 1, "apb_waits", $sformatf(
               "%s 0x%03h took %0d wait states, expected 1", write ? "write" : "read", addr,
               apb_waits));
  end else begin
    soak_check(apb_waits >= 3 && apb_waits <= 5, "apb_waits", $sformatf(
               "HIST_DATA read took %0d wait states, expected 3 to 5", apb_waits));
  end
endtask

task automatic soak_read(input logic [11:0] addr, output logic [31:0] value);
  soak_access(1'b0, addr, 32'h0, 4'h0, 1'b0, value);
endtask

task automatic soak_write(input logic [11:0] addr, input logic [31:0] value);
  logic [31:0] ignore;
  soak_access(1'b1, addr, value, 4'hF, 1'b0, ignore);
endtask

// Read value of a shadowed or RW register after a write of value
function automatic logic [31:0] soak_readback(input logic [11:0] addr, input logic [31:0] value);
  if (addr >= AddrFfeTap && addr < AddrFfeTap + 12'd96) return 32'($signed(value[8:0]));
  if (addr >= SoakAddrLvlTarget && addr < SoakAddrLvlTarget + 12'd64)
    return 32'($signed(value[9:0]));
  case (addr)
    AddrMode, AddrDetect: return value & 32'h3;
    AddrLaneCtrl: return value & 32'hFF03;
    AddrFfeMain: return {{7{value[24]}}, value[24:16], 11'h0, value[4:0]};
    AddrFfePre1: return 32'($signed(value[8:0]));
    AddrCdrKp, AddrCdrKi: return value & 32'h1F;
    SoakAddrCdrCtrl: return value & 32'h00FF_0F0F;
    SoakAddrPdMask: return value & 32'hFFFF;
    AddrAdaptCtrl: return value & 32'hF13F;
    AdaptAddrMu: return value & 32'hFF_FFFF;
    AddrSeqSd: return value & 32'hFFFF;
    AddrSeqFreq, AddrSeqPhase, AddrSeqAdapt: return value & 32'hF_FFFF;
    AddrSeqWatchdog: return value & 32'hFF_FFFF;
    AddrLockCtrl: return value & 32'h0FFF_0FFF;
    EyeAddrLockLimit: return value & 32'hFFFF;
    AddrTsCtrl: return value & 32'h7;
    MonAddrEyePiOffset: return 32'($signed(value[6:0]));
    MonAddrEyeLvlOffset: return 32'($signed(value[7:0]));
    MonAddrEyeCtrl: return value & 32'hFFFF_FF01;
    MonAddrCtrl: return value & 32'hF7;
    AddrIrqEnable: return value & 32'h7F;
    MonAddrHistAddr: return value & 32'h3FF;
    default: return value;
  endcase
endfunction

function automatic bit soak_readable(input logic [11:0] addr);
  if (addr >= AddrFfeTap && addr < AddrFfeTap + 12'd96) return 1'b1;
  if (addr >= SoakAddrLvlTarget && addr < SoakAddrLvlTarget + 12'd64) return 1'b1;
  if (addr >= AddrMode && addr <= MonAddrCtrl) return 1'b1;
  return addr == AddrIrqEnable || addr == MonAddrHistAddr;
endfunction

// IRQ_STATUS: irq follows the enabled bits, and every set bit has a cause
// since it was last cleared. Lock and timeout need a cycle with pcs_valid
// low, loss of lock a fall of pcs_valid, neither held back by an eye scan,
// and the others their request.
task automatic soak_irq_read(output logic [31:0] value);
  longint cause;
  int slack;
  soak_read(AddrIrqStatus, value);
  soak_check(apb_irq_first === |(value[6:0] & 7'(soak_irq_enable)) && value[31:7] == 0, "irq_pin",
             $sformatf("IRQ_STATUS 0x%08h, IRQ_ENABLE 0x%02h, irq %b", value, soak_irq_enable,
                       apb_irq_first));
  for (int k = 0; k < 7; k++) begin
    if (!value[k]) continue;
    case (k)
      IrqLock, IrqTimeout: begin
        cause = soak_unheld_low_cycle > soak_irq_cause[k] ? soak_unheld_low_cycle :
            soak_irq_cause[k];
        slack = 4;
      end
      IrqLol: begin
        cause = soak_unheld_fall_cycle > soak_irq_cause[k] ? soak_unheld_fall_cycle :
            soak_irq_cause[k];
        slack = 4;
      end
      IrqLos: begin
        cause = soak_irq_cause[k];
        slack = 8;
      end
      IrqCommitDone: begin
        cause = soak_irq_cause[k];
        slack = 2 * CommitFlightCycles + 8;
      end
      default: begin
        cause = soak_irq_cause[k];
        slack = 4 * HRX_LANE_LAT;
      end
    endcase
    soak_check(cause + slack >= soak_irq_clear[k], "irq_cause", $sformatf(
               "IRQ_STATUS bit %0d set, cleared in cycle %0d, last cause in cycle %0d", k,
               soak_irq_clear[k], cause));
  end
endtask

task automatic soak_irq_clear_bits(input int bits);
  soak_write(AddrIrqStatus, 32'(bits));
  for (int k = 0; k < 7; k++) if (bits[k]) soak_irq_clear[k] = apb_done_cycle;
endtask

// Requires an IRQ_STATUS bit for an event that happened, then clears it
task automatic soak_irq_expect(input int bit_index, input string what);
  logic [31:0] value;
  soak_irq_read(value);
  soak_check(value[bit_index], {"irq_", what}, $sformatf("IRQ_STATUS 0x%02h", value[6:0]));
  soak_irq_clear_bits(32'h1 << bit_index);
endtask

// COMMIT, then wait until it has left flight and raised commit_done. With
// held set the request may wait for a commit already in flight.
task automatic soak_commit(input bit twice, input bit held = 1'b0);
  logic [31:0] status;
  longint start;
  soak_write(AddrCommit, 32'h1);
  start = apb_done_cycle;
  soak_commit_cycle = start;
  soak_irq_cause[IrqCommitDone] = start;
  if (twice) begin
    soak_write(AddrCommit, 32'h1);
    soak_read(AddrStatus, status);
    soak_check(status[2] && status[3], "commit_held", $sformatf(
               "STATUS 0x%08h after a second COMMIT during a flight", status));
  end
  do begin
    wait_cycles(SoakPollCycles);
    soak_read(AddrStatus, status);
  end while (status[3:2] != 2'b00 && cycle - start < 3 * CommitFlightCycles);
  soak_check(status[3:2] == 2'b00 && cycle - start <= (twice || held ? 2 : 1) * (CommitFlightCycles + 4) +
             SoakPollCycles + 8, "commit_flight", $sformatf(
             "STATUS 0x%08h %0d cycles after COMMIT", status, cycle - start));
  soak_irq_cause[IrqCommitDone] = cycle;
  soak_irq_expect(IrqCommitDone, "commit_done");
endtask

function automatic longint soak_relock_bound();
  return 16 + 3 + climb_blocks() + longint'(LockDetectWindows) * (longint'(1) << soak_lock_window) +
      8;
endfunction

// Every status, live and counter register
task automatic soak_op_status();
  logic [31:0] value;
  logic [31:0] high;
  logic [11:0] write_only[4];
  logic [31:0] status;
  longint ui;
  bit locked;
  locked = pcs_valid === 1'b1;
  soak_read(AddrId, value);
  soak_check(value == 32'h4852_5801, "id", $sformatf("ID 0x%08h", value));
  soak_read(AddrBuild, value);
  soak_check(value == {4'h0, 4'(ACS_PER_STAGE), 8'(MLSE_BLOCK), 8'(ADC_SLICES), 8'(SYMBOLS)},
             "build", $sformatf("BUILD 0x%08h", value));
  soak_read(AddrStatus, value);
  status = value;
  soak_check(value[31:13] == 0 && !value[5] && value[11:8] <= 4'(HRX_SEQ_TIMEOUT) && value[0] ==
             (value[11:8] == 4'(HRX_SEQ_LOCKED) || value[11:8] == 4'(HRX_SEQ_EYE)) &&
             (!locked || (value[0] && value[1] && !value[4] && !value[6] &&
                          value[11:8] == 4'(HRX_SEQ_LOCKED))), "status", $sformatf(
             "STATUS 0x%08h with pcs_valid %b and no scan running", value, locked));
  soak_irq_read(value);
  soak_read(AddrIrqEnable, value);
  soak_check(value == 32'(soak_irq_enable), "irq_enable", $sformatf(
             "IRQ_ENABLE 0x%08h, written 0x%02h", value, soak_irq_enable));

  soak_read(AddrUiCountLo, value);
  soak_read(AddrUiCountHi, high);
  ui = longint'({high, value});
  soak_read(AddrPiPhase, value);
  soak_check(value[31:7] == 0 && (!soak_ts_taken || value == soak_ts_pi), "pi_phase", $sformatf(
             "PI_PHASE 0x%08h, 0x%08h after the last capture", value, soak_ts_pi));
  soak_read(AddrLatencyUi, value);
  soak_check(value == (soak_ts_taken ? 32'(expected_latency_ui(rx_mode, rx_main)) : 32'h0),
             "latency_ui", $sformatf("LATENCY_UI 0x%08h, capture taken %0d", value, soak_ts_taken));
  // UI_COUNT and PI_PHASE hold the last capture until the next one
  soak_check(soak_ts_taken ? ui == soak_ts_ui : ui >= soak_ui_last, "ui_count", $sformatf(
             "UI_COUNT %0d, %0d after the last capture, %0d at the previous read", ui, soak_ts_ui,
             soak_ui_last));
  soak_ui_last = ui;

  soak_read(AddrCdrPpm, value);
  if (status[0] && ppm_readout_valid()) begin
    soak_check(ppm_readout_within(value), "cdr_ppm", $sformatf(
               "CDR_PPM %0d (%0.2f ppm), transmitter %0.1f ppm fast, tolerance %0.1f ppm",
               $signed(value), $signed(value) / 16.0, hrx_tb_ppm(), ppm_readout_tolerance()));
  end
  soak_read(AddrPiCode, value);
  soak_check(value[31:9] == 0 && value[7] == 1'b0, "pi_code", $sformatf("PI_CODE 0x%08h", value));

  for (int j = 0; j < 24; j++) begin
    soak_read(AddrFfeTapLive + 12'(4 * j), value);
    soak_check(value == 32'($signed(value[8:0])), "sign_extension", $sformatf(
               "FFE_TAP_LIVE[%0d] 0x%08h", j, value));
  end
  for (int i = 0; i < 16; i++) begin
    soak_read(AdaptAddrTargetLive + 12'(4 * i), value);
    soak_check(value == 32'($signed(value[9:0])), "sign_extension", $sformatf(
               "LVL_TARGET_LIVE[%0d] 0x%08h", i, value));
  end
  for (int i = 0; i < 12; i++) begin
    soak_read(MonAddrThrLive + 12'(4 * i), value);
    soak_check(value == 32'($signed(value[9:0])), "sign_extension", $sformatf(
               "LVL_THR_LIVE[%0d] 0x%08h", i, value));
  end
  for (int s = 0; s < ADC_SLICES; s++) begin
    logic [5:0] offset_before;
    logic [5:0] gain_before;
    logic [5:0] skew_before;
    offset_before = trim_offset[s];
    gain_before = trim_gain[s];
    skew_before = trim_skew[s];
    soak_read(EyeAddrTrimLive + 12'(4 * s), value);
    soak_check((value & 32'hFFC0_C0C0) == 0, "trim_live", $sformatf(
               "TRIM_LIVE[%0d] 0x%08h", s, value));
    if (trim_offset[s] == offset_before && trim_gain[s] == gain_before &&
        trim_skew[s] == skew_before) begin
      soak_check(value[5:0] == offset_before && value[13:8] == gain_before &&
                 value[21:16] == skew_before, "trim_live", $sformatf(
                 "TRIM_LIVE[%0d] 0x%08h, ports offset %0d gain %0d skew %0d", s, value,
                 offset_before, gain_before, skew_before));
    end
  end

  soak_read(MonAddrPrbsStatus, value);
  soak_check(value[31:1] == 0, "prbs_status", $sformatf("PRBS_STATUS 0x%08h", value));
  soak_read(MonAddrSnr, value);
  soak_check(value == 32'($signed(value[15:0])), "sign_extension", $sformatf("SNR 0x%08h", value));
  soak_read(MonAddrEyeErr, value);
  soak_check(value == soak_eye_err, "eye_kept", $sformatf(
             "EYE_ERR %0d, %0d after the last completed scan", value, soak_eye_err));
  soak_read(MonAddrEyeCount, value);
  soak_check(value == soak_eye_count, "eye_kept", $sformatf(
             "EYE_COUNT %0d, %0d after the last completed scan", value, soak_eye_count));
  soak_read(MonAddrHistCtrl, value);
  soak_check(value == 0, "hist_ctrl", $sformatf("HIST_CTRL 0x%08h outside a sweep", value));
  if (apb_written.exists(int'(MonAddrHistAddr))) begin
    soak_read(MonAddrHistAddr, value);
    soak_check(value == soak_readback(MonAddrHistAddr, apb_written[int'(MonAddrHistAddr)]),
               "readback", $sformatf("HIST_ADDR 0x%08h, written 0x%08h", value,
                                     apb_written[int'(MonAddrHistAddr)]));
  end
  write_only = '{AddrCommit, AddrIrqSet, AddrTsCapture, MonAddrCntCtrl};
  for (int k = 0; k < 4; k++) begin
    soak_read(write_only[k], value);
    soak_check(value == 0, "write_only_read", $sformatf("0x%03h read 0x%08h", write_only[k], value));
  end
endtask

// Shadows read back what was written, masked and sign-extended
task automatic soak_check_readback(input logic [11:0] addr);
  logic [31:0] value;
  soak_read(addr, value);
  soak_check(value == soak_readback(addr, apb_written[int'(addr)]), "readback", $sformatf(
             "0x%03h read 0x%08h, written 0x%08h", addr, value, apb_written[int'(addr)]));
endtask

task automatic soak_op_readback();
  int keys[$];
  foreach (apb_written[key]) if (soak_readable(12'(key))) keys.push_back(key);
  for (int n = 0; n < 8 && keys.size() > 0; n++) begin
    soak_check_readback(12'(keys[soak_pick(0, keys.size() - 1)]));
  end
endtask

task automatic soak_op_detect();
  int detector;
  detector = soak_pick(0, 2);
  soak_op_text = $sformatf("detect %0d", detector);
  soak_write(AddrDetect, 32'(detector));
  soak_commit(soak_pick(0, 3) == 0);
  rx_detect = detector;
endtask

// Gray, precoding and the low-confidence margin. The scoreboard takes the
// new bank at the first block that matches it completely.
task automatic soak_op_lane_ctrl();
  int new_gray;
  int new_precode;
  int margin;
  bit change;
  // Half the commits return to the transmitter's coding, so the PRBS checks
  // get a stretch to run on
  if (soak_pick(0, 1) == 0) begin
    new_gray = gray;
    new_precode = precode;
  end else begin
    new_gray = soak_pick(0, 1);
    new_precode = soak_pick(0, 1);
  end
  if (rx_mode == int'(HRX_MODE_NRZ_26G)) new_precode = 0;
  margin = soak_pick(0, 3) == 0 ? 0 : soak_pick(1, 40);
  soak_op_text = $sformatf("lane_ctrl gray %0d precode %0d margin %0d", new_gray, new_precode,
                           margin);
  change = rx_mode != int'(HRX_MODE_NRZ_26G) && (new_gray != rx_gray || new_precode != rx_precode);
  soak_write(AddrLaneCtrl, {16'h0, 8'(margin), 6'h0, 1'(new_gray), 1'(new_precode)});
  if (change) hrx_sb_bank(1, rx_mode, new_gray, new_precode, rx_main);
  else hrx_sb_bank(0, rx_mode, new_gray, new_precode, rx_main);
  soak_commit(1'b0);
  wait_cycles(HRX_LANE_LAT + 16);
  if (change) begin
    soak_check(hrx_sb_stat("alternate") == 0 &&
               hrx_sb_stat("switch_cycle") - soak_commit_cycle >= HRX_LANE_LAT &&
               hrx_sb_stat("switch_cycle") - soak_commit_cycle <= HRX_LANE_LAT + 4, "bank_switch",
               $sformatf("first block decoded with gray %0d precode %0d %0.0f cycles after the COMMIT%s",
                         new_gray, new_precode, hrx_sb_stat("switch_cycle") - soak_commit_cycle,
                         hrx_sb_stat("alternate") == 0 ? "" : ", none yet"));
    hrx_sb_bank(0, rx_mode, new_gray, new_precode, rx_main);
  end
  rx_gray = new_gray;
  rx_precode = new_precode;
  soak_disturb_cycle = cycle;
endtask

function automatic logic [31:0] soak_adapt_ctrl(input int decim, input bit tiadc_offset,
                                                input bit tiadc_gain, input bit tiadc_skew);
  logic [31:0] value;
  value = {16'h0, 4'(decim), 12'h0};
  value[0] = tiadc_offset;
  value[1] = tiadc_gain;
  value[2] = tiadc_skew;
  value[5:3] = soak_frozen ? 3'b000 : 3'b111;
  return value;
endfunction

// Adaptation controls and step sizes near their reset values
task automatic soak_op_adapt();
  logic [31:0] control;
  logic [31:0] mu;
  control = soak_adapt_ctrl(soak_pick(1, 6), soak_pick(0, 1), soak_pick(0, 1), soak_pick(0, 1));
  mu = 32'h0;
  mu[3:0] = 4'(soak_pick(9, 11));
  mu[7:4] = 4'(soak_pick(7, 9));
  mu[11:8] = 4'(soak_pick(9, 11));
  mu[15:12] = 4'(soak_pick(8, 10));
  mu[19:16] = 4'(soak_pick(11, 13));
  soak_op_text = $sformatf("adapt ctrl 0x%04h mu 0x%06h", control, mu);
  soak_write(AddrAdaptCtrl, control);
  soak_write(AdaptAddrMu, mu);
  soak_commit(1'b0);
  soak_check_readback(AddrAdaptCtrl);
  soak_check_readback(AdaptAddrMu);
endtask

// Taps and targets: either the live values written to FFE_TAP, FFE_MAIN,
// FFE_PRE1 and LVL_TARGET with their adaptation off, a one-LSB change of a
// far tap while off, or adaptation back on
task automatic soak_op_tables();
  logic [31:0] value;
  int taps[24];
  int targets[16];
  int choice;
  int tap;
  int mismatches;
  string text;
  text = "";
  choice = soak_frozen ? soak_pick(1, 2) : 0;
  soak_op_text = choice == 0 ? "tables freeze" : (choice == 1 ? "tables nudge" : "tables adapt");
  if (choice == 2) begin
    soak_frozen = 1'b0;
    soak_write(AddrAdaptCtrl, soak_adapt_ctrl(int'(HRX_CFG_DEFAULT.adapt.decim), 1'b1, 1'b1, 1'b1));
    soak_commit(1'b0);
    return;
  end

  if (choice == 0) begin
    for (int j = 0; j < 24; j++) begin
      soak_read(AddrFfeTapLive + 12'(4 * j), value);
      taps[j] = $signed(value);
    end
    for (int i = 0; i < 16; i++) begin
      soak_read(AdaptAddrTargetLive + 12'(4 * i), value);
      targets[i] = $signed(value);
    end
    for (int j = 0; j < 24; j++) begin
      if (j != rx_main && j != rx_main - 1) soak_write(AddrFfeTap + 12'(4 * j), 32'(taps[j]) & 32'h1FF);
    end
    soak_write(AddrFfeMain, {7'h0, 9'(taps[rx_main]), 11'h0, 5'(rx_main)});
    soak_write(AddrFfePre1, rx_main > 0 ? 32'(taps[rx_main-1]) & 32'h1FF : 32'h0);
    for (int i = 0; i < 16; i++) soak_write(SoakAddrLvlTarget + 12'(4 * i), 32'(targets[i]) & 32'h3FF);
    soak_frozen = 1'b1;
    soak_write(AddrAdaptCtrl, soak_adapt_ctrl(int'(HRX_CFG_DEFAULT.adapt.decim), 1'b1, 1'b1, 1'b1));
  end else begin
    tap = soak_pick(rx_main + 4, 23);
    value = apb_written[int'(AddrFfeTap) + 4 * tap];
    value = (value + (soak_pick(0, 1) ? 32'h1 : 32'h1FF)) & 32'h1FF;
    soak_op_text = $sformatf("tables nudge tap %0d to %0d", tap, $signed(value[8:0]));
    soak_write(AddrFfeTap + 12'(4 * tap), value);
  end
  soak_commit(1'b0);

  // With adaptation off the live taps and targets are the registers, in every
  // detect setting, and the thresholds follow from the targets.
  mismatches = 0;
  for (int j = 0; j < 24; j++) begin
    int expected;
    if (j == rx_main) expected = $signed(apb_written[int'(AddrFfeMain)][24:16]);
    else if (j == rx_main - 1) expected = $signed(apb_written[int'(AddrFfePre1)][8:0]);
    else expected = $signed(apb_written[int'(AddrFfeTap)+4*j][8:0]);
    soak_read(AddrFfeTapLive + 12'(4 * j), value);
    if ($signed(value) != expected) begin
      mismatches++;
      text = {text, $sformatf(" tap%0d=%0d/%0d", j, $signed(value), expected)};
    end
  end
  for (int i = 0; i < 16; i++) targets[i] = $signed(apb_written[int'(SoakAddrLvlTarget)+4*i][9:0]);
  for (int i = 0; i < 16; i++) begin
    soak_read(AdaptAddrTargetLive + 12'(4 * i), value);
    if ($signed(value) != targets[i]) begin
      mismatches++;
      text = {text, $sformatf(" target%0d=%0d/%0d", i, $signed(value), targets[i])};
    end
  end
  for (int i = 0; i < 12; i++) begin
    int expected;
    if (rx_mode == int'(HRX_MODE_NRZ_26G)) expected = (targets[i/3] + targets[12+i/3]) >>> 1;
    else expected = (targets[4*(i%3)+i/3] + targets[4*(i%3+1)+i/3]) >>> 1;
    soak_read(MonAddrThrLive + 12'(4 * i), value);
    if ($signed(value) != expected) begin
      mismatches++;
      text = {text, $sformatf(" thr%0d=%0d/%0d", i, $signed(value), expected)};
    end
  end
  soak_check(mismatches == 0, "tables_follow", $sformatf(
             "%0d of 52 live taps, targets and thresholds differ from the registers with adaptation off (live/expected):%s",
             mismatches, text));
endtask

// Lock-monitor settings around the build's reset values
task automatic soak_op_lock();
  int window;
  int good;
  int fail;
  int magnitude;
  int limit;
  window = int'(lock_window_default()) + soak_pick(-1, 1);
  good = soak_pick(1, 3);
  fail = soak_pick(2, 4);
  magnitude = soak_pick(16, 24);
  limit = (int'(HRX_CFG_DEFAULT.seq.lock_limit) << (window - int'(lock_window_default()) + 1)) *
      soak_pick(3, 6) / 8;
  soak_op_text = $sformatf("lock window %0d good %0d fail %0d magnitude %0d limit %0d", window, good,
                           fail, magnitude, limit);
  soak_write(AddrLockCtrl, {4'h0, LockMarginReset, 8'(magnitude), 4'h0, 4'(fail), 4'(good),
                            4'(window)});
  soak_write(EyeAddrLockLimit, 32'(limit));
  soak_commit(soak_pick(0, 3) == 0);
  soak_check_readback(AddrLockCtrl);
  soak_check_readback(EyeAddrLockLimit);
  soak_lock_window = window;
endtask

// pi_code of cycle c and its step from the cycle before, the short way round
function automatic int soak_code_at(input longint c);
  if (c < soak_origin || c - soak_origin >= soak_code.size()) return -1;
  return soak_code[c-soak_origin];
endfunction

function automatic int soak_code_step(input longint c);
  if (soak_code_at(c) < 0 || soak_code_at(c - 1) < 0) return 0;
  return (soak_code_at(c) - soak_code_at(c - 1) + 192) % 128 - 64;
endfunction

// How well the offset steps of a ramp (steps towards the offset, or away
// from it with sign negated) match pi_code from cycle c on
function automatic int soak_ramp_score(input longint c, input int sign, input int steps[$]);
  int score;
  score = 0;
  foreach (steps[j]) score += steps[j] * sign * soak_code_step(c + j);
  return score;
endfunction

typedef int soak_steps_t[$];

// An offset of that size taken in steps of slew at most, the last step the
// remainder. The ramp out and the ramp back both move this way.
function automatic soak_steps_t soak_slew_steps(input int size, input int slew);
  soak_steps_t steps;
  for (int rest = size; rest > 0; rest -= slew) steps.push_back(rest < slew ? rest : slew);
  return steps;
endfunction

// Bursts of one scan from the sequencer's schedule, added to the held runs.
// A burst from cycle S to E of seq_lane_ctrl.eye_active applies a non-zero
// offset on pi_code from S + 1 to E + R, where R is the cycles of the return
// ramp (Clock recovery, Code generator). R is exact for a one-code offset and
// otherwise lies between the slew alone and the slew less the largest
// tracking step, so the run's end keeps that range and nothing more.
function automatic void soak_scan_runs(input int pi_offset, input int burst, input int dwell,
                                       input longint start, input longint abort_cycle);
  int magnitude;
  int sign;
  int slew;
  int drift;
  int dwell_blocks;
  int bursts;
  int steps[$];
  int score;
  int ideal_total;
  int matched;
  longint burst_start;
  longint abort_load;
  string text;

  magnitude = pi_offset < 0 ? -pi_offset : pi_offset;
  sign = pi_offset < 0 ? -1 : 1;
  slew = apb_written.exists(int'(SoakAddrCdrCtrl)) ? int'(apb_written[int'(SoakAddrCdrCtrl)][11:8]) :
      int'(HRX_CFG_DEFAULT.cdr.slew);
  drift = int'($ceil(soak_abs(hrx_tb_ppm()) * 1.0e-6 * SYMBOLS * 128.0));
  if (drift < 1) drift = 1;
  if (drift > slew - 1) drift = slew - 1;
  steps = soak_slew_steps(magnitude, slew);
  dwell_blocks = dwell > 1 ? dwell : 1;
  bursts = (dwell_blocks + burst - 1) / burst;

  // First burst. The COMMIT that completes at the end of cycle start loads
  // one edge later, so the first block of its epoch is on adc_sample in
  // start + 2 (Configuration, shadows and commit) and at s1 in start + 3,
  // the sequencer's load cycle (doc/units/tiadc.rst). EYE follows two
  // cycles after the load, and the leading gap of max(B, 3) cycles puts the
  // first burst at start + B + 5 (doc/units/seq.rst, Eye scan). Every
  // commit before this one has left flight (soak_commit waits for it).
  burst_start = start + burst + 5;

  // An abort held behind the scan's own flight loads on the edge that ends
  // start + 62, the first cycle with commit_busy 0. The scan ends in the
  // sequencer's load cycle, two cycles after the load edge.
  abort_load = -1;
  if (abort_cycle >= 0) begin
    abort_load = abort_cycle + 1;
    if (abort_load < start + CommitFlightCycles + 2) abort_load = start + CommitFlightCycles + 2;
    abort_load += 2;
  end

  score = 0;
  ideal_total = 0;
  matched = 0;
  text = "";
  for (int k = 0; k < bursts; k++) begin
    int length;
    int reach_low;
    int reach_high;
    int ramp_low;
    int ramp_high;
    int gap_low;
    int gap_high;
    longint burst_end;
    longint next_start;
    bit cut;

    if (abort_load >= 0 && burst_start > abort_load) break;
    length = burst < dwell_blocks - k * burst ? burst : dwell_blocks - k * burst;
    burst_end = burst_start + length - 1;
    cut = abort_load >= 0 && burst_end >= abort_load;
    if (cut) burst_end = abort_load;

    // Offset reached and return ramp. Each step moves the offset by the
    // slew less the tracking step, at least slew - drift.
    reach_low = int'(burst_end - burst_start + 1) * (slew - drift);
    reach_high = int'(burst_end - burst_start + 1) * slew;
    if (reach_low > magnitude) reach_low = magnitude;
    if (reach_high > magnitude) reach_high = magnitude;
    ramp_low = (reach_low + slew - 1) / slew;
    ramp_high = (reach_high + slew - drift - 1) / (slew - drift);

    // Gap after the burst, max(B, R + 10) (doc/units/seq.rst, Eye scan).
    // Where R + 10 may exceed B, the next burst is found by its opening
    // steps on pi_code, which then also fixes R.
    gap_low = burst > ramp_low + 10 ? burst : ramp_low + 10;
    gap_high = burst > ramp_high + 10 ? burst : ramp_high + 10;
    next_start = burst_end + 1 + gap_low;
    if (k < bursts - 1 && !cut && gap_high > gap_low) begin
      longint latest;
      int best;
      int candidate;
      latest = burst_end + 1 + gap_high;
      if (abort_load >= 0 && latest > abort_load) latest = abort_load;
      best = soak_ramp_score(next_start + 1, sign, steps);
      for (longint c = next_start + 1; c <= latest; c++) begin
        candidate = soak_ramp_score(c + 1, sign, steps);
        if (candidate > best) begin
          next_start = c;
          best = candidate;
        end
      end
      if (next_start - burst_end - 1 > burst) begin
        ramp_low = int'(next_start - burst_end - 11);
        ramp_high = ramp_low;
      end else if (ramp_high > burst - 10) begin
        ramp_high = burst - 10;
      end
    end

    // The ramps show on pi_code only where a full slew step stands clear of
    // the tracking steps, so smaller offsets are placed by the schedule alone.
    // A burst shorter than its ramp turns back from the offset it reached.
    if (magnitude >= slew) begin
      int up[$];
      int down[$];
      int reached;
      reached = 0;
      foreach (steps[j]) begin
        if (j > burst_end - burst_start) break;
        up.push_back(steps[j]);
        reached += steps[j];
      end
      down = soak_slew_steps(reached, slew);
      score += soak_ramp_score(burst_start + 1, sign, up) +
          soak_ramp_score(burst_end + 2, -sign, down);
      foreach (up[j]) ideal_total += up[j] * up[j];
      foreach (down[j]) ideal_total += down[j] * down[j];
      matched++;
    end

    soak_run_first.push_back(burst_start + 1);
    soak_run_sure.push_back(burst_end + ramp_low);
    soak_run_last.push_back(burst_end + ramp_high);
    text = {text, $sformatf(" %0d-%0d/%0d", burst_start, burst_end, ramp_high)};
    burst_start = next_start;
  end

  if (soak_trace) begin
    string codes;
    codes = "";
    for (longint c = start; c <= soak_origin + soak_code.size() - 1; c++)
      codes = {codes, $sformatf(" %0d", soak_code_at(c))};
    note($sformatf("soak scan from cycle %0d, abort write %0d, bursts%s, pi_code:%s", start,
                   abort_cycle, text, codes));
  end
  soak_check(2 * score >= ideal_total, "eye_schedule", $sformatf(
             "offset steps of %0d bursts from cycle %0d match pi_code %0d of %0d", matched,
             start + burst + 5, score, ideal_total));
endfunction

// The runs of a scan are known, so the low cycles kept back meanwhile are
// judged in their order
function automatic void soak_scan_judge();
  soak_scan_pending = 1'b0;
  foreach (soak_deferred_cycle[i])
    soak_judge_low(soak_deferred_cycle[i], soak_deferred_fall[i], soak_deferred_expected[i]);
  soak_deferred_cycle.delete();
  soak_deferred_fall.delete();
  soak_deferred_expected.delete();
endfunction

// One eye scan, completed or ended early by a commit of eye_en = 0
task automatic soak_op_eye();
  logic [31:0] value;
  logic [31:0] status;
  int pi_offset;
  int lvl_offset;
  int burst;
  int dwell;
  int scan_cycles;
  int bursts;
  bit one_commit;
  bit abort;
  bit ended;
  bit done;
  longint start;
  longint stop;
  longint abort_cycle;
  real base;
  int unexpected_before;

  pi_offset = soak_pick(0, 3) == 0 ? 0 : soak_pick(-SoakPiOffsetLimit, SoakPiOffsetLimit);
  lvl_offset = soak_pick(0, 3) == 0 ? 0 : soak_pick(-40, 40);
  burst = soak_pick((pi_offset < 0 ? -pi_offset : pi_offset) / 6 + 12, 64);
  dwell = soak_pick(1, 400);
  one_commit = soak_pick(0, 1);
  abort = soak_pick(0, 3) == 0;
  eye_schedule(dwell, burst, scan_cycles, bursts);
  soak_op_text = $sformatf("eye pi %0d lvl %0d burst %0d dwell %0d one_commit %0d abort %0d",
                           pi_offset, lvl_offset, burst, dwell, one_commit, abort);
  if (!one_commit) begin
    soak_write(MonAddrEyePiOffset, 32'(pi_offset) & 32'h7F);
    soak_write(MonAddrEyeLvlOffset, 32'(lvl_offset) & 32'hFF);
    soak_commit(1'b0);
  end
  unexpected_before = soak_unexpected_falls;
  base = soak_mean_phase(cycle - 64, cycle - 1);
  if (one_commit) begin
    soak_write(MonAddrEyePiOffset, 32'(pi_offset) & 32'h7F);
    soak_write(MonAddrEyeLvlOffset, 32'(lvl_offset) & 32'hFF);
  end
  soak_write(MonAddrEyeCtrl, 32'(dwell) << 16 | 32'(burst) << 8 | 32'h1);
  if (pi_offset != 0) soak_scan_pending = 1'b1;
  soak_write(AddrCommit, 32'h1);
  start = apb_done_cycle;
  soak_irq_cause[IrqCommitDone] = start + CommitFlightCycles;
  soak_irq_cause[MonIrqEyeDone] = start + 2 * CommitFlightCycles + scan_cycles + 16;
  if (pi_offset != 0) begin
    soak_scan_first.push_back(start);
    soak_scan_last.push_back(start + 2 * CommitFlightCycles + scan_cycles + 64);
    soak_scan_base.push_back(base);
  end

  // Completion comes within the scan, the load and the ten cycles of the
  // registers after the COMMIT write, with the poll's own delay
  stop = abort ? start + soak_pick(1, scan_cycles + CommitFlightCycles) : start + scan_cycles + 32;
  done = 1'b0;
  while (!done && cycle < stop) begin
    wait_cycles(SoakPollCycles);
    if (soak_pick(0, 3) == 0) soak_read(AddrStatus, status);
    soak_read(AddrIrqStatus, value);
    done = value[MonIrqEyeDone];
  end
  ended = abort && !done;
  abort_cycle = -1;
  if (ended) begin
    soak_write(MonAddrEyeCtrl, 32'(dwell) << 16 | 32'(burst) << 8);
    soak_commit(1'b0, 1'b1);
    abort_cycle = soak_commit_cycle;
    wait_cycles(16);
    soak_irq_read(value);
    done = value[MonIrqEyeDone];
    soak_read(MonAddrEyeErr, value);
    soak_check(done || value == soak_eye_err, "eye_abort", $sformatf(
               "EYE_ERR %0d after an early end, %0d before", value, soak_eye_err));
    soak_read(MonAddrEyeCount, value);
    soak_check(done || value == soak_eye_count, "eye_abort", $sformatf(
               "EYE_COUNT %0d after an early end, %0d before", value, soak_eye_count));
  end
  if (!abort) begin
    soak_check(done, "eye_done", $sformatf(
               "no eye_done %0d cycles after the COMMIT of a scan of %0d cycles", cycle - start,
               scan_cycles));
  end
  if (done) begin
    soak_read(MonAddrEyeErr, soak_eye_err);
    soak_read(MonAddrEyeCount, soak_eye_count);
    soak_check(soak_eye_count == 32'(dwell * SYMBOLS) && soak_eye_err <= soak_eye_count &&
               (lvl_offset != 0 || soak_eye_err == 0), "eye_result", $sformatf(
               "EYE_ERR %0d EYE_COUNT %0d, dwell %0d blocks of %0d symbols", soak_eye_err,
               soak_eye_count, dwell, SYMBOLS));
    soak_irq_expect(MonIrqEyeDone, "eye_done");
  end
  soak_read(AddrStatus, status);
  if (pi_offset != 0) begin
    soak_scan_runs(pi_offset, burst, dwell, start, abort_cycle);
    soak_scan_judge();
  end
  soak_check(status[0] && status[11:8] == 4'(HRX_SEQ_LOCKED) &&
             soak_unexpected_falls == unexpected_before, "eye_lock", $sformatf(
             "STATUS 0x%08h after the scan, pcs_valid low %0d times outside the scan's holds",
             status, soak_unexpected_falls - unexpected_before));

  // eye_en back to 0, so the next scan is a new request. A scan picked to
  // be ended early may have completed first, and still needs it.
  if (!ended) begin
    soak_write(MonAddrEyeCtrl, 32'(dwell) << 16 | 32'(burst) << 8);
    soak_commit(1'b0);
  end
  if (pi_offset != 0) soak_scan_last[soak_scan_last.size()-1] = cycle + HRX_LANE_LAT;
  soak_disturb_cycle = cycle;
endtask

task automatic soak_op_ts();
  logic [31:0] value;
  logic [31:0] high;
  soak_op_text = "timestamp";
  soak_irq_cause[IrqTsDone] = cycle + 8 * HRX_LANE_LAT;
  ts_check($sformatf("soak_ts_%0d", soak_op));
  soak_read(AddrUiCountLo, value);
  soak_read(AddrUiCountHi, high);
  soak_ts_ui = longint'({high, value});
  soak_check(soak_ts_ui > soak_ui_last, "ui_count", $sformatf(
             "UI_COUNT %0d after a capture, %0d before", soak_ts_ui, soak_ui_last));
  soak_ui_last = soak_ts_ui;
  soak_read(AddrPiPhase, soak_ts_pi);
  soak_ts_taken = 1'b1;
  soak_irq_cause[IrqTsDone] = cycle;
  soak_irq_expect(IrqTsDone, "ts_done");
  soak_read(AddrStatus, value);
  soak_check(value[7], "ts_valid", $sformatf("STATUS 0x%08h after the capture", value));
endtask

// Histogram clear with reads inside the sweep, or a read of one bin
task automatic soak_op_hist();
  logic [31:0] value;
  logic [31:0] ignore;
  longint start;
  int key;
  if (soak_pick(0, 2) == 0) begin
    soak_op_text = "hist clear";
    soak_write(MonAddrHistCtrl, 32'h1);
    start = apb_done_cycle;
    soak_read(MonAddrHistCtrl, value);
    soak_check(value == 32'h1, "hist_sweep", $sformatf(
               "HIST_CTRL 0x%08h %0d cycles into the sweep", value, cycle - start));
    soak_access(1'b0, MonAddrHistData, 32'h0, 4'h0, 1'b1, value);
    soak_check(value == 0, "hist_sweep", $sformatf("HIST_DATA 0x%08h during the sweep", value));
    do begin
      wait_cycles(SoakPollCycles);
      soak_read(MonAddrHistCtrl, value);
    end while (value[0] && cycle - start < 400);
    soak_check(!value[0] && cycle - start >= 256 && cycle - start <= 256 + SoakPollCycles + 8,
               "hist_sweep", $sformatf("HIST_CTRL 0x%08h %0d cycles after the clear", value,
                                       cycle - start));
    soak_hist_clean_cycle = start + 256;
    soak_hist_seen.delete();
    return;
  end
  key = soak_pick(0, 3) << 8 | soak_pick(64, 192);
  soak_op_text = $sformatf("hist read level %0d bin %0d", key >> 8, key & 255);
  soak_write(MonAddrHistAddr, 32'(key));
  soak_read(MonAddrHistData, value);
  // One sample every second cycle at most, and counts only grow
  soak_check(longint'(value) <= (cycle - soak_hist_clean_cycle) / 2 + 2 &&
             (!soak_hist_seen.exists(key) || longint'(value) >= soak_hist_seen[key]), "hist_count",
             $sformatf("bin 0x%03h holds %0d, %0d cycles after the last clear, %0d before", key,
                       value, cycle - soak_hist_clean_cycle, soak_hist_seen.exists(key) ?
                           soak_hist_seen[key] : -1));
  soak_hist_seen[key] = longint'(value);
endtask

// Counter snapshot, with a clear now and then. LOWCONF_COUNT must equal the
// flags the scoreboard saw on the port between two snapshots, and the PRBS
// counts must follow the blocks while the checker can stay locked.
task automatic soak_op_counters();
  logic [31:0] lowconf;
  logic [31:0] symerr;
  logic [31:0] status;
  longint prbs_errors;
  longint prbs_bits;
  longint when;
  longint expected;
  bit clear;
  int errors;
  int index_now;
  int index_previous;
  real flags_now;
  real flags_previous;
  if (!soak_snapshot_taken || soak_pick(0, 1) == 0) begin
    // The PRBS checker needs its lock back before the first snapshot
    if (cycle < soak_disturb_cycle + 201) wait_cycles(int'(soak_disturb_cycle + 201 - cycle));
    soak_write(MonAddrCntCtrl, 32'h1);
    soak_snapshot_taken = 1'b1;
    soak_snapshot_cycle = apb_done_cycle;
    soak_snapshot_cleared = 1'b0;
    soak_read(SoakAddrLowconf, soak_snapshot_lowconf);
    mon_read64(MonAddrPrbsErrLo, MonAddrPrbsErrHi, soak_snapshot_prbs_errors);
    mon_read64(MonAddrPrbsBitsLo, MonAddrPrbsBitsHi, soak_snapshot_prbs_bits);
    wait_cycles(soak_pick(20, 2000));
  end
  clear = soak_pick(0, 3) == 0;
  soak_op_text = $sformatf("counters snapshot%s %0d cycles after the last", clear ? " and clear" :
                           "", cycle - soak_snapshot_cycle);
  soak_write(MonAddrCntCtrl, clear ? 32'h3 : 32'h1);
  when = apb_done_cycle;
  soak_read(SoakAddrLowconf, lowconf);
  soak_read(EyeAddrSymerr, symerr);
  soak_read(MonAddrPrbsStatus, status);
  mon_read64(MonAddrPrbsErrLo, MonAddrPrbsErrHi, prbs_errors);
  mon_read64(MonAddrPrbsBitsLo, MonAddrPrbsBitsHi, prbs_bits);
  if (soak_snapshot_taken && soak_snapshot_cycle - 3 >= soak_origin) begin
    index_now = int'(when - 3 - soak_origin);
    index_previous = int'(soak_snapshot_cycle - 3 - soak_origin);
    flags_now = soak_lowconf[index_now];
    flags_previous = soak_lowconf[index_previous];
    expected = (soak_snapshot_cleared ? 0 : longint'(soak_snapshot_lowconf)) +
        longint'(flags_now - flags_previous);
    soak_check(longint'(lowconf) == expected, "lowconf_count", $sformatf(
               "LOWCONF_COUNT %0d, expected %0d from the port between cycles %0d and %0d", lowconf,
               expected, soak_snapshot_cycle, when));
    errors = 0;
    for (int i = index_previous + 1; i <= index_now; i++) errors += soak_errors[i];
    // The transmitter sends PRBS31 with the knobs' Gray and precoding
    if (soak_mon_prbs == 3 && !soak_mon_raw && rx_gray == gray && rx_precode == precode &&
        soak_disturb_cycle + 200 < soak_snapshot_cycle && soak_low_cycle < soak_snapshot_cycle - 3 &&
        errors == 0) begin
      soak_check(status[0], "prbs_lock", $sformatf(
                 "PRBS_STATUS 0x%08h on clean PRBS31 with the checker set to it", status));
      expected = (soak_snapshot_cleared ? 0 : soak_snapshot_prbs_bits) +
          (rx_mode == int'(HRX_MODE_NRZ_26G) ? 1 : 2) * SYMBOLS * (when - soak_snapshot_cycle);
      soak_check(prbs_bits == expected && prbs_errors == (soak_snapshot_cleared ? 0 :
                                                         soak_snapshot_prbs_errors), "prbs_count",
                 $sformatf("PRBS_BITS %0d PRBS_ERR %0d, expected %0d bits and %0d errors", prbs_bits,
                           prbs_errors, expected, soak_snapshot_cleared ? 0 :
                               soak_snapshot_prbs_errors));
    end
  end
  soak_snapshot_taken = 1'b1;
  soak_snapshot_cycle = when;
  soak_snapshot_cleared = clear;
  soak_snapshot_lowconf = lowconf;
  soak_snapshot_prbs_errors = prbs_errors;
  soak_snapshot_prbs_bits = prbs_bits;
endtask

// PRBS checker and SNR window
task automatic soak_op_mon();
  soak_mon_prbs = soak_pick(0, 3) == 0 ? soak_pick(0, 2) : 3;
  soak_mon_raw = soak_pick(0, 5) == 0;
  soak_op_text = $sformatf("mon prbs %0d raw %0d", soak_mon_prbs, soak_mon_raw);
  soak_write(MonAddrCtrl, 32'(soak_pick(4, 12)) << 4 | 32'(soak_mon_raw) << 2 | 32'(soak_mon_prbs));
  soak_commit(1'b0);
  soak_check_readback(MonAddrCtrl);
  soak_disturb_cycle = cycle;
endtask

// Signal and signal detect drop together for a random gap, then the lane
// must relock within one climb
task automatic soak_op_los();
  logic [31:0] value;
  longint drop;
  longint start;
  longint bound;
  int gap;
  int falls_before;
  gap = soak_pick(0, 1) ? soak_pick(1, 40) : soak_pick(41, 3000);
  soak_op_text = $sformatf("loss of signal for %0d cycles", gap);
  falls_before = pcs_falls;
  soak_fall_expected = 1'b1;
  drop = cycle;
  soak_irq_cause[IrqLos] = drop;
  signal_off();
  for (int i = 0; i < gap || cycle - drop <= LossReactionCycles; i++) begin
    @(negedge clk);
    if (i + 1 == gap) signal_on();
  end
  soak_irq_cause[IrqLos] = cycle;
  soak_check(pcs_falls > falls_before && pcs_fall_cycle - drop <= LossReactionCycles, "los_fall",
             $sformatf("pcs_valid fell %0d cycles after signal detect dropped",
                       pcs_falls > falls_before ? pcs_fall_cycle - drop : -1));
  while (sigdet_async !== 1'b1) @(negedge clk);
  start = sigdet_cycle;
  bound = soak_relock_bound();
  while (pcs_valid !== 1'b1 && cycle - start <= bound) begin
    wait_cycles(256);
    if (soak_pick(0, 7) == 0) soak_read(AddrStatus, value);
  end
  soak_check(pcs_valid === 1'b1 && pcs_rise_cycle - start <= bound, "relock", $sformatf(
             "pcs_valid %s after signal detect returned, bound %0d cycles", pcs_valid === 1'b1 ?
             $sformatf("back %0d cycles", pcs_rise_cycle - start) : "not back", bound));
  soak_fall_expected = 1'b0;
  if (pcs_valid !== 1'b1) begin
    soak_stop = 1'b1;
    return;
  end
  wait_cycles(4);
  soak_irq_read(value);
  soak_check(value[IrqLos] && value[IrqLock], "irq_los_lock", $sformatf(
             "IRQ_STATUS 0x%02h after a loss of signal and relock", value[6:0]));
  soak_irq_clear_bits((32'h1 << IrqLos) | (32'h1 << IrqLock));
  soak_disturb_cycle = cycle;
endtask

// Accesses the specification answers with PSLVERR, and the ones it does not
task automatic soak_op_bad_access();
  logic [31:0] value;
  logic [31:0] previous;
  logic [11:0] addr;
  int choice;
  logic [11:0] unmapped[8];
  logic [11:0] read_only[8];
  unmapped = '{12'h01C, 12'h09C, 12'h160, 12'h1C0, 12'h214, 12'h22C, 12'h52C, 12'h700};
  read_only = '{
      AddrId, AddrStatus, AddrUiCountLo, AddrLatencyUi, AddrCdrPpm, AddrFfeTapLive,
      MonAddrEyeCount, MonAddrSnr
  };
  choice = soak_pick(0, 5);
  case (choice)
    0: begin
      addr = unmapped[soak_pick(0, 7)];
      soak_op_text = $sformatf("unmapped 0x%03h", addr);
      soak_access(soak_pick(0, 1), addr, 32'h1, 4'hF, 1'b1, value);
    end
    1: begin
      addr = read_only[soak_pick(0, 7)];
      soak_op_text = $sformatf("write to read-only 0x%03h", addr);
      soak_access(1'b1, addr, 32'h5A5A_5A5A, 4'hF, 1'b1, value);
      if (addr == AddrId) begin
        soak_read(AddrId, value);
        soak_check(value == 32'h4852_5801, "read_only_kept", $sformatf("ID 0x%08h", value));
      end
    end
    2: begin
      addr = AddrDetect | 12'(soak_pick(1, 3));
      soak_op_text = $sformatf("misaligned 0x%03h", addr);
      soak_access(soak_pick(0, 1), addr, 32'h0, 4'hF, 1'b1, value);
      soak_read(AddrDetect, value);
      soak_check(value == soak_readback(AddrDetect, apb_written[int'(AddrDetect)]), "no_effect",
                 $sformatf("DETECT 0x%08h after a misaligned access", value));
    end
    3: begin
      choice = soak_pick(0, 2);
      addr = choice == 0 ? AddrMode : (choice == 1 ? AddrDetect : AddrFfeMain);
      value = choice < 2 ? 32'h3 : apb_written[int'(AddrFfeMain)] & 32'hFFFF_FFE0 |
          32'(soak_pick(24, 31));
      soak_op_text = $sformatf("reserved 0x%08h to 0x%03h", value, addr);
      previous = apb_written[int'(addr)];
      soak_access(1'b1, addr, value, 4'hF, 1'b1, value);
      soak_read(addr, value);
      soak_check(value == soak_readback(addr, previous), "no_effect", $sformatf(
                 "0x%03h reads 0x%08h after a reserved write, 0x%08h before", addr, value, previous));
    end
    4: begin
      // A reserved value in an unstrobed byte is no error and writes nothing
      addr = soak_pick(0, 1) ? AddrMode : AddrDetect;
      soak_op_text = $sformatf("unstrobed reserved value to 0x%03h", addr);
      previous = apb_written[int'(addr)];
      soak_access(1'b1, addr, 32'h0000_0303, 4'b0010, 1'b0, value);
      soak_read(addr, value);
      soak_check(value == soak_readback(addr, previous), "strobes", $sformatf(
                 "0x%03h reads 0x%08h after a write of byte 1 only, 0x%08h before", addr, value,
                 previous));
    end
    default: begin
      // Commands without their byte strobe do nothing
      soak_op_text = "COMMIT without strobes";
      soak_access(1'b1, AddrCommit, 32'h1, 4'b1110, 1'b0, value);
      soak_read(AddrStatus, value);
      soak_check(value[3:2] == 2'b00, "strobes", $sformatf(
                 "STATUS 0x%08h after a COMMIT write without byte 0", value));
    end
  endcase
endtask

// IRQ_ENABLE, IRQ_SET and write-one-to-clear
task automatic soak_op_irq();
  logic [31:0] value;
  int set_bits;
  int clear_bits;
  soak_irq_enable = soak_pick(0, 127);
  soak_write(AddrIrqEnable, 32'(soak_irq_enable));
  set_bits = soak_pick(0, 1) ? 0 : soak_pick(1, 127);
  soak_op_text = $sformatf("irq enable 0x%02h set 0x%02h", soak_irq_enable, set_bits);
  if (set_bits != 0) begin
    soak_write(AddrIrqSet, 32'(set_bits));
    for (int k = 0; k < 7; k++) if (set_bits[k]) soak_irq_cause[k] = apb_done_cycle;
  end
  soak_irq_read(value);
  soak_check((value[6:0] & 7'(set_bits)) == 7'(set_bits), "irq_set", $sformatf(
             "IRQ_STATUS 0x%02h after IRQ_SET 0x%02h", value[6:0], set_bits));
  clear_bits = soak_pick(0, 127);
  soak_irq_clear_bits(clear_bits);
  soak_irq_read(value);
  soak_check((value[6:0] & 7'(clear_bits)) == 7'h0, "irq_clear", $sformatf(
             "IRQ_STATUS 0x%02h after writing 0x%02h to clear it", value[6:0], clear_bits));

  // Bits left set would stand in for the events the other operations expect
  soak_irq_clear_bits(32'h7F);
endtask

task automatic soak_run_op(input soak_kind_e kind);
  soak_op_text = soak_kind_names[int'(kind)];
  soak_kind_count[int'(kind)]++;
  case (kind)
    SOAK_STATUS: soak_op_status();
    SOAK_READBACK: soak_op_readback();
    SOAK_DETECT: soak_op_detect();
    SOAK_LANE_CTRL: soak_op_lane_ctrl();
    SOAK_ADAPT: soak_op_adapt();
    SOAK_TABLES: soak_op_tables();
    SOAK_LOCK: soak_op_lock();
    SOAK_EYE: soak_op_eye();
    SOAK_TS: soak_op_ts();
    SOAK_HIST: soak_op_hist();
    SOAK_COUNTERS: soak_op_counters();
    SOAK_LOS: soak_op_los();
    SOAK_BAD_ACCESS: soak_op_bad_access();
    SOAK_IRQ: soak_op_irq();
    default: soak_op_mon();
  endcase
endtask

function automatic soak_kind_e soak_random_kind();
  int weights[SoakKinds];
  int total;
  int draw;
  weights = '{3, 2, 2, 2, 2, 1, 1, 3, 2, 2, 3, 1, 2, 2, 1};
  total = 0;
  foreach (weights[k]) total += weights[k];
  draw = soak_pick(0, total - 1);
  foreach (weights[k]) begin
    if (draw < weights[k]) return soak_kind_e'(k);
    draw -= weights[k];
  end
  return SOAK_STATUS;
endfunction

task automatic test_soak();
  bit locked;
  longint lock_symbols;
  int ops;
  int order[$];
  real exempt_errors;
  int exempt_blocks;
  int checked_errors;
  int bad_blocks;
  longint first_bad;
  int held_valid;
  longint first_held_valid;
  string kinds_text;

  if (!$value$plusargs("SOAK_OPS=%d", ops)) ops = SoakCiOps;
  if (!$value$plusargs("SOAK_DROP=%d", soak_drop_after)) soak_drop_after = 0;
  soak_trace = $test$plusargs("SOAK_TRACE");
  if (!$test$plusargs("WATCHDOG=")) watchdog_cycles = cycle + 60000 * BlockScale + longint'(ops) *
      60000;
  soak_state = 32'h9E37_79B9 ^ 32'(seed);
  if (soak_state == 0) soak_state = 1;

  // PRBS31 from the transmitter gives the checker something to lock on
  if (prbs == 0) begin
    prbs = 3;
    hrx_tb_segment(tx_mode, gray, precode, prbs);
  end
  acquire(tx_mode, main_position, "soak", locked, lock_symbols);
  if (!locked) return;

  soak_lock_window = int'(lock_window_default());
  soak_eye_err = 0;
  soak_eye_count = 0;
  soak_irq_enable = 32'h1 << IrqLock;
  soak_hist_clean_cycle = origin_cycle + 256;
  soak_low_cycle = cycle;
  soak_unheld_low_cycle = cycle;
  soak_unheld_fall_cycle = pcs_fall_cycle;
  for (int k = 0; k < 7; k++) soak_irq_cause[k] = -1;
  fork
    soak_record();
  join_none
  wait_cycles(2);
  soak_irq_clear_bits(32'h7F);
  soak_op = 0;
  soak_op_text = "mon prbs 3";
  soak_mon_prbs = 3;
  soak_write(MonAddrCtrl, 32'(HRX_CFG_DEFAULT.mon.snr_window) << 4 | 32'h3);
  soak_commit(1'b0);
  soak_disturb_cycle = cycle;
  run_data(200, "soak_before");

  // Every kind once in a random order, then random draws
  for (int k = 0; k < SoakKinds; k++) order.push_back(k);
  for (int k = SoakKinds - 1; k > 0; k--) begin
    int other;
    int keep;
    other = soak_pick(0, k);
    keep = order[k];
    order[k] = order[other];
    order[other] = keep;
  end
  for (soak_op = 1; soak_op <= ops && !soak_stop; soak_op++) begin
    soak_kind_e kind;
    longint first;
    kind = soak_op <= SoakKinds ? soak_kind_e'(order[soak_op-1]) : soak_random_kind();
    first = cycle;
    soak_run_op(kind);
    note($sformatf("soak op %0d cycles %0d to %0d: %s", soak_op, first, cycle, soak_op_text));
    wait_cycles(soak_pick(0, 200));
  end
  soak_op_text = "final";
  if (!soak_stop) run_data(200, "soak_after");

  // Every valid block outside the exempt spans of the scans is correct
  exempt_errors = 0.0;
  exempt_blocks = 0;
  checked_errors = 0;
  bad_blocks = 0;
  first_bad = -1;
  for (int i = 0; i < soak_errors.size(); i++) begin
    if (!soak_valid[i]) continue;
    if (soak_exempt(soak_origin + i)) begin
      exempt_blocks++;
      exempt_errors += soak_errors[i];
    end else if (soak_errors[i] != 0) begin
      checked_errors += soak_errors[i];
      bad_blocks++;
      if (first_bad < 0) first_bad = soak_origin + i;
    end
  end
  check(checked_errors == 0 && soak_errors.size() > 0, "soak_all_data", $sformatf(
        "%0d bit errors in %0d blocks outside eye-scan offsets (first at cycle %0d), %0.0f in %0d exempt blocks, %0d cycles recorded",
        checked_errors, bad_blocks, first_bad, exempt_errors, exempt_blocks, soak_errors.size()));
  check(hrx_sb_stat("slips") == 0.0 && hrx_sb_stat("unaligned") == 0.0, "soak_no_slip", $sformatf(
        "%0.0f slipped symbols within a lock, %0.0f blocks not aligned", hrx_sb_stat("slips"),
        hrx_sb_stat("unaligned")));
  check(hrx_sb_stat("idle_errors") == 0.0, "soak_idle_outputs", $sformatf(
        "%0.0f blocks with pcs_valid low carried a set bit", hrx_sb_stat("idle_errors")));
  held_valid = 0;
  first_held_valid = -1;
  for (int i = 0; i < soak_valid.size(); i++) begin
    if (!soak_valid[i] || !soak_held(soak_origin + i, 1'b1)) continue;
    held_valid++;
    if (first_held_valid < 0) first_held_valid = soak_origin + i;
  end
  check(held_valid == 0, "soak_eye_held", $sformatf(
        "pcs_valid high in %0d blocks that the eye-scan rule holds back (first at cycle %0d)",
        held_valid, first_held_valid));
  check(soak_unexpected_falls == 0, "soak_valid", $sformatf(
        "pcs_valid low %0d times outside a loss of signal and the eye-scan holds %s",
        soak_unexpected_falls, soak_fall_text));


  kinds_text = "";
  for (int k = 0; k < SoakKinds; k++) begin
    kinds_text = {kinds_text, $sformatf(" %s=%0d", soak_kind_names[k], soak_kind_count[k])};
  end
  check(soak_op > ops && !soak_stop, "soak_ops", $sformatf(
        "%0d of %0d operations run:%s", soak_op - 1, ops, kinds_text));
  foreach (soak_checks[name]) begin
    check(soak_failures[name] == 0, {"soak_", name}, soak_failures[name] == 0 ? $sformatf(
          "%0d checks", soak_checks[name]) : $sformatf(
          "%0d of %0d checks failed, first: %s", soak_failures[name], soak_checks[name],
          soak_first_failure[name]));
  end
  $display("RESULT soak ops=%0d cycles=%0d scans=%0d gaps=%0d exempt_blocks=%0d checked_errors=%0d",
           soak_op - 1, soak_errors.size(), soak_scan_first.size(), soak_gaps, exempt_blocks,
           checked_errors);
endtask

`HRX_TB_TEST(soak)
