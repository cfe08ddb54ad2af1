// Top-level tests of the monitor, selected by +TEST=

localparam logic [11:0] MonAddrCtrl = 12'h098;
localparam logic [11:0] MonAddrCntCtrl = 12'h500;
localparam logic [11:0] MonAddrPrbsErrLo = 12'h504;
localparam logic [11:0] MonAddrPrbsErrHi = 12'h508;
localparam logic [11:0] MonAddrPrbsBitsLo = 12'h50C;
localparam logic [11:0] MonAddrPrbsBitsHi = 12'h510;
localparam logic [11:0] MonAddrPrbsStatus = 12'h51C;
localparam logic [11:0] MonAddrEyePiOffset = 12'h08C;
localparam logic [11:0] MonAddrEyeLvlOffset = 12'h090;
localparam logic [11:0] MonAddrEyeCtrl = 12'h094;
localparam logic [11:0] MonAddrThrLive = 12'h3C0;
localparam logic [11:0] MonAddrSnr = 12'h520;
localparam logic [11:0] MonAddrEyeErr = 12'h524;
localparam logic [11:0] MonAddrEyeCount = 12'h528;
localparam logic [11:0] MonAddrHistCtrl = 12'h600;
localparam logic [11:0] MonAddrHistAddr = 12'h604;
localparam logic [11:0] MonAddrHistData = 12'h608;
localparam int MonIrqEyeDone = 6;
localparam int MonCountCycles = 400;
localparam int MonSnrWindow = 10;
localparam int MonHistCycles = 24000;
localparam int MonEyeBurst = 128;
localparam int MonEyeDwell = 1024;

task automatic mon_read64(input logic [11:0] low, input logic [11:0] high, output longint value);
  logic [31:0] word_low;
  logic [31:0] word_high;
  apb_read(low, word_low);
  apb_read(high, word_high);
  value = {word_high, word_low};
endtask

// Snapshot, read both PRBS counters and note the cycle the write returned
task automatic mon_snapshot(output longint errors, output longint bits, output longint when);
  apb_write(MonAddrCntCtrl, 32'h1);
  when = cycle;
  mon_read64(MonAddrPrbsErrLo, MonAddrPrbsErrHi, errors);
  mon_read64(MonAddrPrbsBitsLo, MonAddrPrbsBitsHi, bits);
endtask

// Two snapshots taken the same way are exactly as many cycles apart as
// their edges, so a checker locked throughout adds M bits per cycle between
// them. Errors must match the scoreboard's over the same stretch.
task automatic mon_count_window(input string name, input int bits_per_block);
  longint errors_first;
  longint bits_first;
  longint when_first;
  longint errors_last;
  longint bits_last;
  longint when_last;
  real scoreboard_first;
  real scoreboard_errors;
  logic [31:0] status;

  apb_read(MonAddrPrbsStatus, status);
  check(status[0], {name, "_prbs_lock"}, $sformatf("PRBS_STATUS 0x%08h", status));
  scoreboard_first = hrx_sb_stat("errors");
  mon_snapshot(errors_first, bits_first, when_first);
  wait_cycles(MonCountCycles);
  mon_snapshot(errors_last, bits_last, when_last);
  scoreboard_errors = hrx_sb_stat("errors") - scoreboard_first;
  apb_read(MonAddrPrbsStatus, status);
  check(status[0], {name, "_prbs_still_locked"}, $sformatf("PRBS_STATUS 0x%08h", status));
  check(bits_last - bits_first == longint'(bits_per_block) * (when_last - when_first),
        {name, "_prbs_bits"}, $sformatf(
        "%0d bits over %0d cycles of %0d bits",
        bits_last - bits_first,
        when_last - when_first,
        bits_per_block
        ));
  check(real'(errors_last - errors_first) == scoreboard_errors, {name, "_prbs_errors"}, $sformatf(
        "%0d PRBS errors, %0.0f scoreboard errors", errors_last - errors_first, scoreboard_errors));
endtask

task automatic test_mon_prbs_los();
  bit locked;
  longint lock_symbols;
  int kind;
  int bits_per_block;
  logic [31:0] status;

  // The checker needs a pattern, so random data becomes PRBS31
  kind = prbs > 0 ? prbs : 3;
  if (prbs == 0) begin
    prbs = kind;
    hrx_tb_segment(tx_mode, gray, precode, prbs);
  end
  bits_per_block = tx_mode == int'(HRX_MODE_NRZ_26G) ? SYMBOLS : 2 * SYMBOLS;

  acquire(tx_mode, main_position, "mon_prbs", locked, lock_symbols);
  if (!locked) return;
  apb_write(MonAddrCtrl, 32'(HRX_CFG_DEFAULT.mon.snr_window) << 4 | 32'(kind));
  apb_write(AddrCommit, 32'h1);
  run_data(200, "mon_prbs_before");
  mon_count_window("mon_prbs_before", bits_per_block);

  // Loss of signal drops pcs_valid, which unlocks the checker
  signal_off();
  wait_cycles(100);
  apb_read(MonAddrPrbsStatus, status);
  check(!status[0], "mon_prbs_los_unlock", $sformatf("PRBS_STATUS 0x%08h", status));
  wait_cycles(60);
  signal_on();
  relock("mon_prbs_los", int'(watchdog_cycles), locked);
  if (!locked) return;
  run_data(200, "mon_prbs_after");
  mon_count_window("mon_prbs_after", bits_per_block);
endtask

function automatic real mon_wrap(input real phase);
  return phase - $floor(phase + 0.5);
endfunction

// Waits, returning the circular mean of the model's data phase. Every
// block's phase is also kept for the model's SNR.
task automatic mon_wait_phase(input int count, output real phase);
  real sum_cos;
  real sum_sin;
  real block_phase;
  sum_cos = 0.0;
  sum_sin = 0.0;
  repeat (count) begin
    @(negedge clk);
    block_phase = hrx_tb_block_phase(cycle - 1);
    hrx_tb_snr_phase_add(block_phase);
    sum_cos += $cos(2.0 * 3.14159265358979 * block_phase);
    sum_sin += $sin(2.0 * 3.14159265358979 * block_phase);
  end
  phase = $atan2(sum_sin, sum_cos) / (2.0 * 3.14159265358979);
endtask

task automatic mon_commit();
  logic [31:0] status;
  apb_write(AddrCommit, 32'h1);
  do apb_read(AddrStatus, status); while (status[3:2] != 2'b00);
endtask

// The model filters with the taps as applied and decides with the live thresholds
task automatic mon_model_taps();
  logic [31:0] value;
  for (int j = 0; j < 24; j++) begin
    apb_read(AddrFfeTapLive + 12'(4 * j), value);
    hrx_tb_ffe_tap(j, $signed(value));
  end
  hrx_tb_set("ffe_main", real'(rx_main));
  for (int i = 0; i < 12; i++) begin
    apb_read(MonAddrThrLive + 12'(4 * i), value);
    hrx_tb_eye_threshold(i, $signed(value));
  end
endtask

// Reads the bins of one level from low to high
task automatic mon_read_level(input int level, input int low, input int high, output real count,
                              output real mean, output real spread);
  logic [31:0] value;
  real sum;
  real square;
  count = 0.0;
  sum = 0.0;
  square = 0.0;
  for (int y = low; y <= high; y++) begin
    apb_write(MonAddrHistAddr, 32'(level) << 8 | 32'(y + 128));
    apb_read(MonAddrHistData, value);
    count += real'(value);
    sum += real'(value) * y;
    square += real'(value) * y * y;
  end
  mean = count > 0.0 ? sum / count : 0.0;
  spread = count > 1.0 ? $sqrt((square - sum * mean) / (count - 1.0)) : 0.0;
endtask

// Clears the histograms, collects at the model's phase, then compares each
// level and the SNR register with the model
task automatic mon_hist_point(input string name);
  logic [31:0] value;
  longint start;
  real phase;
  real model_mean[4];
  real model_sigma[4];
  real count[4];
  real mean[4];
  real spread[4];
  real total;
  real limit;
  real model_snr;
  real snr;
  int low;
  int high;

  apb_write(MonAddrHistCtrl, 32'h1);
  do apb_read(MonAddrHistCtrl, value); while (value[0]);
  start = cycle;
  hrx_tb_snr_phase_clear();
  mon_wait_phase(MonHistCycles, phase);
  apb_read(MonAddrSnr, value);
  snr = real'($signed(value)) / 256.0;
  mon_model_taps();

  total = 0.0;
  for (int level = 0; level < 4; level++) begin
    model_mean[level] = hrx_tb_ffe_level_mean(level, phase);
    model_sigma[level] = hrx_tb_ffe_level_sigma(level, phase);
    low = $rtoi($floor(model_mean[level] - 8.0 * model_sigma[level])) - 8;
    high = $rtoi($ceil(model_mean[level] + 8.0 * model_sigma[level])) + 8;
    mon_read_level(level, low < -128 ? -128 : low, high > 127 ? 127 : high, count[level],
                   mean[level], spread[level]);
    total += count[level];
  end

  // One sample every second cycle, and the reads let a few more in
  check(total >= 0.98 * MonHistCycles / 2.0 && total <= (cycle - start) / 2.0 + 4.0,
        {name, "_hist_total"}, $sformatf(
        "%0.0f samples in the read bins, %0d cycles collecting, %0d in all",
        total, MonHistCycles, cycle - start));
  for (int level = 0; level < 4; level++) begin
    limit = 0.5 + 4.0 * model_sigma[level] / $sqrt(count[level] > 1.0 ? count[level] : 1.0);
    check(count[level] > 0.2 * total && count[level] < 0.3 * total &&
          mean[level] - model_mean[level] <= limit && model_mean[level] - mean[level] <= limit,
          $sformatf("%s_level%0d_mean", name, level), $sformatf(
          "%0.0f samples, mean %0.2f LSB, model %0.2f LSB, limit %0.2f LSB",
          count[level], mean[level], model_mean[level], limit));
    limit = 0.3 + 0.1 * model_sigma[level] +
        3.0 * model_sigma[level] / $sqrt(2.0 * (count[level] > 1.0 ? count[level] : 1.0));
    check(spread[level] - model_sigma[level] <= limit &&
          model_sigma[level] - spread[level] <= limit,
          $sformatf("%s_level%0d_spread", name, level), $sformatf(
          "spread %0.3f LSB, model %0.3f LSB, limit %0.3f LSB",
          spread[level], model_sigma[level], limit));
  end

  // The register holds the last whole window before the read, which lies
  // within the newest two windows of blocks. The loop moves the phase from
  // block to block, and the targets settle on each branch's mean over those
  // phases, so the model takes its error over the same blocks rather than
  // at their mean phase alone.
  model_snr = hrx_tb_ffe_snr_mix_db(2 << MonSnrWindow);
  note($sformatf("%s: model SNR %0.2f dB at the mean phase alone, phase spread %0.4f UI rms",
                 name, hrx_tb_ffe_snr_db(phase), hrx_tb_snr_phase_rms(2 << MonSnrWindow)));
  check(snr - model_snr <= 0.5 && model_snr - snr <= 0.5, {name, "_snr"}, $sformatf(
        "SNR %0.2f dB, model %0.2f dB over the sampled phases, mean data phase %0.3f UI", snr,
        model_snr, phase));
endtask

task automatic test_mon_hist_snr();
  bit locked;
  longint lock_symbols;

  acquire(tx_mode, main_position, "mon_hist", locked, lock_symbols);
  if (!locked) return;
  apb_write(MonAddrCtrl, 32'(MonSnrWindow) << 4);
  mon_commit();
  run_data(400, "mon_hist_settle");
  mon_hist_point($sformatf("mon_hist_snr%0d", $rtoi(snr_db)));

  // Less SNR, then two whole windows before the register is read
  hrx_tb_set("snr_db", snr_db - 5.0);
  wait_cycles(2 * (1 << MonSnrWindow) + 200);
  mon_hist_point($sformatf("mon_hist_snr%0d", $rtoi(snr_db - 5.0)));
  run_data(200, "mon_hist_after");
endtask

// One eye scan at an offset. The blocks that were sampled furthest from the
// phase before the scan stand in for the counted ones, as many as EYE_COUNT
// holds, so the model sees the offset actually applied.
task automatic mon_eye_point(input string name, input int pi_offset, input int lvl_offset,
                             output real fraction, output real expected);
  logic [31:0] value;
  logic [31:0] errors;
  logic [31:0] symbols;
  real base;
  real phases[$];
  real distance[$];
  real sorted[$];
  real offset;
  real sum;
  real limit;
  int blocks;
  int taken;
  longint start;

  apb_write(MonAddrEyeCtrl, 32'h0);
  mon_commit();
  mon_model_taps();
  mon_wait_phase(64, base);
  apb_write(MonAddrEyePiOffset, 32'(pi_offset) & 32'h7F);
  apb_write(MonAddrEyeLvlOffset, 32'(lvl_offset) & 32'hFF);
  apb_write(MonAddrEyeCtrl, 32'(MonEyeDwell) << 16 | 32'(MonEyeBurst) << 8 | 32'h1);
  apb_write(AddrCommit, 32'h1);

  start = cycle;
  while (irq !== 1'b1 && cycle - start < 4 * (MonEyeDwell + MonEyeBurst) + 2000) begin
    @(negedge clk);
    phases.push_back(hrx_tb_block_phase(cycle - 1));
  end
  apb_read(AddrIrqStatus, value);
  check(value[MonIrqEyeDone], {name, "_done"}, $sformatf(
        "IRQ_STATUS 0x%08h after %0d cycles", value, cycle - start));
  apb_write(AddrIrqStatus, 32'h1 << MonIrqEyeDone);
  apb_read(MonAddrEyeErr, errors);
  apb_read(MonAddrEyeCount, symbols);
  check(symbols == MonEyeDwell * SYMBOLS, {name, "_count"}, $sformatf(
        "EYE_COUNT %0d, dwell %0d blocks", symbols, MonEyeDwell));

  foreach (phases[k]) begin
    offset = mon_wrap(phases[k] - base);
    distance.push_back(offset < 0.0 ? offset : -offset);
  end
  sorted = distance;
  sorted.sort();
  blocks = int'(symbols) / SYMBOLS;
  if (blocks > sorted.size()) blocks = sorted.size();
  taken = 0;
  sum = 0.0;
  foreach (phases[k]) begin
    if (taken < blocks && distance[k] <= sorted[blocks-1]) begin
      sum += hrx_tb_eye_fraction(lvl_offset, phases[k]);
      taken++;
    end
  end
  expected = blocks > 0 ? sum / blocks : 0.0;
  fraction = symbols > 0 ? real'(errors) / real'(symbols) : 0.0;

  // Counting noise of both figures, and a fifth of the model figure for the
  // first blocks of every burst, sampled while the code still ramps
  limit = 0.2 * expected + 3.0 * $sqrt(expected * (1.0 / (symbols > 0 ? symbols : 1) + 1.0 / 32768.0))
      + 2.0 / (symbols > 0 ? symbols : 1);
  check(fraction - expected <= limit && expected - fraction <= limit, {name, "_fraction"},
        $sformatf("pi %0d lvl %0d: %0d of %0d, fraction %0.5f, model %0.5f, limit %0.5f",
                  pi_offset, lvl_offset, errors, symbols, fraction, expected, limit));
endtask

task automatic test_mon_bringup();
  bit locked;
  longint lock_symbols;
  real errors_before;
  real alignments_before;
  real slips_before;
  real unaligned_before;
  real offset_before;
  int falls_before;
  real centre;
  real expected;
  real up;
  real down;
  real left;
  real right;
  real near;
  real low;
  real outer;

  acquire(tx_mode, main_position, "mon_bringup", locked, lock_symbols);
  if (!locked) return;
  run_data(400, "mon_bringup_before");
  errors_before = hrx_sb_stat("errors");
  alignments_before = hrx_sb_stat("alignments");
  slips_before = hrx_sb_stat("slips");
  unaligned_before = hrx_sb_stat("unaligned");
  offset_before = hrx_sb_stat("offset");
  falls_before = pcs_falls;
  apb_write(AddrIrqStatus, 32'h7F);
  apb_write(AddrIrqEnable, 32'h1 << MonIrqEyeDone);

  // Vertical at the centre
  mon_eye_point("mon_eye_v0", 0, 0, centre, expected);
  check(centre < 1e-4, "mon_eye_v0_zero", $sformatf("fraction %0.5f", centre));
  mon_eye_point("mon_eye_v8", 0, 8, near, expected);
  check(near < 1e-3, "mon_eye_v8_small", $sformatf("fraction %0.5f", near));
  mon_eye_point("mon_eye_v20", 0, 20, low, expected);
  mon_eye_point("mon_eye_v26", 0, 26, up, expected);
  mon_eye_point("mon_eye_vm26", 0, -26, down, expected);
  mon_eye_point("mon_eye_v30", 0, 30, outer, expected);
  // A scan at PI offset zero leaves the PCS data untouched and holds back no block
  check(hrx_sb_stat("errors") == errors_before && pcs_falls == falls_before,
        "mon_bringup_vertical_clean", $sformatf(
        "%0.0f bit errors and %0d falls of pcs_valid during the scans at PI offset zero",
        hrx_sb_stat("errors") - errors_before, pcs_falls - falls_before));
  check(near <= low && low <= up && up <= outer && outer > near && down > near,
        "mon_eye_vertical_rise", $sformatf(
        "fractions %0.5f at 8, %0.5f at 20, %0.5f at 26, %0.5f at 30, %0.5f at -26 LSB",
        near, low, up, outer, down));

  // Horizontal at a fixed level offset
  mon_eye_point("mon_eye_p0", 0, 24, centre, expected);
  mon_eye_point("mon_eye_p20", 20, 24, right, expected);
  mon_eye_point("mon_eye_m20", -20, 24, left, expected);
  check(left >= centre && right >= centre && left + right > 2.0 * centre,
        "mon_eye_horizontal_rise", $sformatf(
        "fractions %0.5f at -20, %0.5f at 0, %0.5f at +20 codes", left, centre, right));

  apb_write(MonAddrEyeCtrl, 32'h0);
  mon_commit();
  run_data(200, "mon_bringup_after");
  // The bursts at a PI offset leave gaps in pcs_valid, and the scoreboard
  // aligns once after each. It must find the same offset every time.
  check(hrx_sb_stat("errors") == errors_before &&
        hrx_sb_stat("alignments") - alignments_before == pcs_falls - falls_before &&
        hrx_sb_stat("unaligned") == unaligned_before && hrx_sb_stat("offset") == offset_before &&
        hrx_sb_stat("slips") == slips_before, "mon_bringup_stream",
        $sformatf(
        "%0.0f errors, %0.0f alignments, %0.0f unaligned blocks, %0.0f slipped symbols, offset %0.0f to %0.0f, %0d valid falls",
        hrx_sb_stat("errors") - errors_before, hrx_sb_stat("alignments") - alignments_before,
        hrx_sb_stat("unaligned") - unaligned_before, hrx_sb_stat("slips") - slips_before,
        offset_before, hrx_sb_stat("offset"), pcs_falls - falls_before));
endtask

// Eye scan whose bursts carry far more large errors than a lock-monitor
// window may hold, on a locked lane
localparam logic [11:0] EyeAddrLockLimit = 12'h084;
localparam logic [11:0] EyeAddrSymerr = 12'h518;
localparam logic [11:0] EyeAddrTrimLive = 12'h400;
localparam int EyeBurstLongest = 64;
localparam int EyeBursts = 32;
localparam int EyePiOffset = 48;
localparam int EyeLvlOffset = 12;
// A burst against the tracking direction opens with slew - 2 |t| + f codes,
// which the last proportional step before the hold can bring below 4 codes
// at 144 symbols, so we look for steps of 3 codes or more
localparam int EyeStepCodes = 3;
localparam int EyeNearCodes = 4;
// The loop integrates between the CDR_PPM read and each burst, so the
// held frequency may move by this much, in codes per block
localparam real EyeTrackMargin = 0.1;
// The last state read ends this many cycles before the scan does
localparam int EyeReadSlack = 48;
// The FFE history and the early DFE's carried decision reach back two
// blocks at 16 symbols, and we allow two more for error propagation
localparam int EyeFfeSpan = 4;
localparam int EyeStateCount = 24 + 16 + 12 + ADC_SLICES;

// Burst and dwell of this build's scans, set by the test
int eye_burst;
int eye_dwell;

// Per-cycle record of a scan, index i is cycle eye_record_start + i: the
// model's data phase of the block on adc_sample, and pcs_valid and the
// scoreboard's bit errors of the block on the PCS port. The tracking code,
// applied offset and eye_active of hrx_lf are read inside the RTL, because
// the ports show only their sum on pi_code, so a netlist records none.
real eye_record_phase[$];
bit eye_record_valid[$];
int eye_record_code[$];
int eye_record_errors[$];
int eye_record_track[$];
int eye_record_offset[$];
bit eye_record_active[$];
bit eye_record_inside;
longint eye_record_start;
bit eye_recording;

task automatic eye_record();
  real errors_last;
  real errors_now;
  eye_record_phase.delete();
  eye_record_valid.delete();
  eye_record_code.delete();
  eye_record_errors.delete();
  eye_record_track.delete();
  eye_record_offset.delete();
  eye_record_active.delete();
  errors_last = hrx_sb_stat("errors");
  @(negedge clk);
  eye_record_start = cycle;
  while (eye_recording) begin
    // Past the testbench's own falling-edge work for this cycle
    #1;
    errors_now = hrx_sb_stat("errors");
    eye_record_phase.push_back(hrx_tb_block_phase(cycle));
    eye_record_valid.push_back(pcs_valid);
    eye_record_code.push_back(int'(pi_code));
    eye_record_errors.push_back(int'(errors_now - errors_last));
`ifdef HRX_GATE
    eye_record_inside = 1'b0;
`else
    eye_record_inside = 1'b1;
    eye_record_track.push_back(int'(u_dut.u_lf.pi_track_s7));
    eye_record_offset.push_back(int'($signed(u_dut.u_lf.pi_applied_s7)));
    eye_record_active.push_back(u_dut.u_lf.seq_lane_ctrl.eye_active);
`endif
    errors_last = errors_now;
    @(negedge clk);
  end
endtask

// Taps, targets, thresholds and trims as applied
task automatic eye_read_state(output int state[EyeStateCount]);
  logic [31:0] value;
  for (int j = 0; j < 24; j++) begin
    apb_read(AddrFfeTapLive + 12'(4 * j), value);
    state[j] = $signed(value);
  end
  for (int i = 0; i < 16; i++) begin
    apb_read(AdaptAddrTargetLive + 12'(4 * i), value);
    state[24+i] = $signed(value);
  end
  for (int i = 0; i < 12; i++) begin
    apb_read(MonAddrThrLive + 12'(4 * i), value);
    state[40+i] = $signed(value);
  end
  for (int s = 0; s < ADC_SLICES; s++) begin
    apb_read(EyeAddrTrimLive + 12'(4 * s), value);
    state[52+s] = int'(value[21:0]);
  end
endtask

function automatic real eye_offset_codes(input int index, input real base);
  return mon_wrap(eye_record_phase[index] - base) * 128.0;
endfunction

function automatic real eye_quantized(input real phase);
  return $floor(phase * 512.0 + 0.5) / 512.0;
endfunction

// Blocks an eye scan holds back. Output block b leaves the port
// HRX_LANE_LAT cycles after input block b and has pcs_valid low when pi_code
// carried a non-zero applied offset in any cycle from b - EyeHoldBlocks - 2
// to b - 1. The FFE history and the detector's warm-up reach EyeHoldBlocks
// blocks back.
localparam int EyeHoldBlocks = (HRX_MLSE_WARMUP + HRX_FFE_TAPS - 1 + SYMBOLS - 1) / SYMBOLS;
localparam int EyeApplyCodes = 4;

bit eye_record_applied[$];
int eye_edge_forgiven;

// Tracking code drift in codes per cycle under the held frequency. CDR_PPM
// gives its size, and the codes over the whole recording its sign.
function automatic real eye_track_drift(input real held_ppm);
  int moved;
  real size;
  moved = 0;
  for (int c = 1; c < eye_record_code.size(); c++)
    moved += (eye_record_code[c] - eye_record_code[c-1] + 192) % 128 - 64;
  size = (held_ppm < 0.0 ? -held_ppm : held_ppm) * 1.0e-6 * SYMBOLS * 128.0;
  return moved < 0 ? -size : size;
endfunction

// Marks the recorded cycles whose pi_code carries an applied offset, and
// returns the number of runs. Through a burst and the slew back the tracking
// code moves with the held frequency alone (drift), so a run starts at the
// first step of EyeApplyCodes or more towards the offset from the tracking
// code before it, and lasts until the code is back within a code of the
// tracking code. The last step back can be small when tracking takes part
// of the slew, so the run does not end on the start threshold. A run counts
// only when it comes within one slew of the offset, and a move that has not
// done so after the ramp is taken as tracking.
function automatic int eye_mark_applied(input int pi_offset, input int slew, input real drift);
  int magnitude;
  int reference;
  int start;
  int peak;
  int runs;
  int ramp;
  magnitude = pi_offset < 0 ? -pi_offset : pi_offset;
  ramp = (magnitude + slew - 1) / slew + 2;
  reference = eye_record_code.size() > 0 ? eye_record_code[0] : 0;
  start = -1;
  peak = 0;
  runs = 0;
  eye_record_applied.delete();
  for (int c = 0; c < eye_record_code.size(); c++) eye_record_applied.push_back(1'b0);
  for (int c = 0; c < eye_record_code.size(); c++) begin
    int moved;
    int tracked;
    tracked = reference + $rtoi($floor(drift * (start >= 0 ? c - start + 1 : 1) + 0.5));
    moved = (eye_record_code[c] - tracked + 192) % 128 - 64;
    if (pi_offset < 0) moved = -moved;
    if ((start < 0 ? moved >= EyeApplyCodes : moved >= 2) &&
        !(start >= 0 && c - start >= ramp && peak < magnitude - slew)) begin
      if (start < 0) begin
        start = c;
        peak = 0;
      end
      if (moved > peak) peak = moved;
    end else begin
      if (start >= 0 && peak >= magnitude - slew) begin
        for (int k = start; k < c; k++) eye_record_applied[k] = 1'b1;
        runs++;
      end
      start = -1;
      reference = eye_record_code[c];
    end
  end
  return runs;
endfunction

// Marks the recorded cycles whose pi_code carries a non-zero applied offset
// and counts their runs, and how many of them reach the offset. Every cycle
// must show pi_code as the tracking code plus the offset, and every step
// must follow the code generator (doc/units/cdr.rst, Code generator) from
// the recorded eye_active, with tracking served first and the offset taking
// the rest of the slew. off_rule counts the cycles that break either.
function automatic void eye_mark_recorded(input int pi_offset, input int slew, output int runs,
                                          output int reached, output int off_rule,
                                          output int first_off);
  int peak;
  runs = 0;
  reached = 0;
  off_rule = 0;
  first_off = -1;
  peak = 0;
  eye_record_applied.delete();
  for (int c = 0; c < eye_record_offset.size(); c++) begin
    bit broken;
    eye_record_applied.push_back(eye_record_offset[c] != 0);
    broken = eye_record_code[c] != (eye_record_track[c] + eye_record_offset[c] + 128) % 128;

    if (c > 0) begin
      int goal;
      int offset_diff;
      int track_step;
      int track_size;
      int track_limit;
      int offset_limit;
      int offset_step;
      goal = eye_record_active[c-1] ? pi_offset : 0;
      offset_diff = goal - eye_record_offset[c-1];
      track_step = (eye_record_track[c] - eye_record_track[c-1] + 192) % 128 - 64;
      track_size = track_step < 0 ? -track_step : track_step;
      track_limit = offset_diff != 0 && slew != 0 ? slew - 1 : slew;
      offset_limit = slew - track_size;
      offset_step = offset_diff > offset_limit ? offset_limit :
          offset_diff < -offset_limit ? -offset_limit : offset_diff;
      broken |= track_size > track_limit ||
          eye_record_offset[c] != eye_record_offset[c-1] + offset_step;
    end
    if (broken) begin
      off_rule++;
      if (first_off < 0) first_off = c;
    end

    // Runs of a non-zero offset
    if (eye_record_offset[c] != 0) begin
      if (c == 0 || eye_record_offset[c-1] == 0) peak = 0;
      if (eye_record_offset[c] == pi_offset) peak = 1;
      if (c == eye_record_offset.size() - 1 || eye_record_offset[c+1] == 0) begin
        runs++;
        reached += peak;
      end
    end
  end
endfunction

// Output block i of the recording is held back by the rule when pi_code
// carried an applied offset in any cycle of its reach
function automatic bit eye_rule_low(input int i);
  int block;
  bit expected_low;
  block = i - HRX_LANE_LAT;
  expected_low = 1'b0;
  for (int c = block - EyeHoldBlocks - 2; c <= block - 1; c++)
    expected_low |= eye_record_applied[c];
  return expected_low;
endfunction

// pcs_valid against the hold-back rule over the recording, for the output
// blocks whose whole reach was recorded. With edge_slack set, a block that
// differs is forgiven when the rule changes between it and a neighbour. A
// found run of pi_code can be a cycle off at either end when tracking takes
// part of the slew, because the last step back is then a code or two, like
// tracking itself (at 100 ppm, say). eye_edge_forgiven counts them.
function automatic void eye_valid_rule(output int held, output int held_expected,
                                       output int mismatches, output int first_mismatch,
                                       input bit edge_slack = 1'b0);
  int first;
  int last;
  first = HRX_LANE_LAT + EyeHoldBlocks + 2;
  last = eye_record_valid.size() - 1;
  held = 0;
  held_expected = 0;
  mismatches = 0;
  first_mismatch = -1;
  eye_edge_forgiven = 0;
  for (int i = first; i <= last; i++) begin
    bit expected_low;
    bit run_edge;
    expected_low = eye_rule_low(i);
    held += !eye_record_valid[i];
    held_expected += expected_low;
    if (expected_low != eye_record_valid[i]) continue;
    run_edge = (i > first && eye_rule_low(i - 1) != expected_low) ||
        (i < last && eye_rule_low(i + 1) != expected_low);
    if (edge_slack && run_edge) begin
      eye_edge_forgiven++;
      continue;
    end
    mismatches++;
    if (first_mismatch < 0) first_mismatch = i;
  end
endfunction

// Scan schedule of the sequencer. A settle gap opens the scan and follows
// every burst, each as long as a full burst, so a scan of D blocks takes
// max(D, 1) plus n + 1 gaps of max(B, 1) cycles in EYE.
function automatic void eye_schedule(input int dwell, input int burst, output int cycles,
                                     output int bursts);
  int dwell_blocks;
  int burst_blocks;
  dwell_blocks = dwell > 1 ? dwell : 1;
  burst_blocks = burst > 1 ? burst : 1;
  bursts = (dwell_blocks + burst_blocks - 1) / burst_blocks;
  cycles = dwell_blocks + (bursts + 1) * burst_blocks;
endfunction

// One scan. The lane must stay locked through it and the PCS stream must
// keep every symbol, with clean data wherever the phase is the normal one.
// With one_commit set the offsets go in with the enable, as firmware would
// write them.
task automatic eye_lock_scan(input string name, input int pi_offset, input int lvl_offset,
                             input int window, input int lock_limit, input int err_mag,
                             input bit one_commit);
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] eye_errors;
  logic [31:0] eye_symbols;
  int state_first[EyeStateCount];
  int state_last[EyeStateCount];
  int state_changes;
  int scan_cycles;
  int bursts;
  int ramp_limit;
  int slew;
  int track_least;
  int track_most;
  real track_codes;
  real held_ppm;
  real drift_codes;
  real toward;
  longint read_cycles;
  longint read_start;
  longint last_read_at;
  longint commit_cycle;
  longint poll_cycle;
  longint eye_first;
  longint locked_again;
  longint snapshot_next;
  longint snapshot_when[$];
  longint snapshot_count[$];
  bit first_read;
  bit last_read;
  bit last_inside;
  string last_end;
  string missed_text;
  real quiet_step;
  int bad_states;
  int lock_low;
  int active_high;
  int active_low;
  real base;
  real errors_before;
  real alignments_before;
  real unaligned_before;
  real offset_before;
  real slips_before;
  int falls_before;
  real model_large[$];
  real window_sum;
  real window_min;
  real window_max;
  int symerr_min;
  int symerr_max;
  int burst_start[$];
  int bursts_timed;
  int first_start;
  int first_bad;
  int first_worst_block;
  real first_worst;
  real first_low;
  real first_high;
  real first_worst_moved;
  string first_ramp;
  real worst_last;
  real worst_back;
  int scan_end;
  real expected_eye;
  int counted;
  int normal_blocks;
  int normal_errors;
  int offset_blocks;
  int offset_errors;
  int valid_low;
  bit normal;
  real limit;
  int runs;
  int held;
  int held_expected;
  int mismatches;
  int first_mismatch;
  real drift_codes_pi;

  eye_schedule(eye_dwell, eye_burst, scan_cycles, bursts);

  // Without one_commit the offsets go in with eye_en at 0 ahead of the scan.
  // With it they arrive in the commit that starts the scan, and the loop
  // filter's copy takes them during the opening gap.
  if (!one_commit) begin
    apb_write(MonAddrEyePiOffset, 32'(pi_offset) & 32'h7F);
    apb_write(MonAddrEyeLvlOffset, 32'(lvl_offset) & 32'hFF);
  end
  apb_write(MonAddrEyeCtrl, 32'h0);
  mon_commit();
  mon_model_taps();
  for (int i = 0; i < 16; i++) begin
    apb_read(AdaptAddrTargetLive + 12'(4 * i), value);
    hrx_tb_eye_target(i, $signed(value));
  end
  mon_wait_phase(64, base);

  // During a burst and its hold the tracking code follows the held frequency
  // alone. Tracking is served first, so the offset gains slew less
  // track_least to track_most codes a block, and the data phase drifts by
  // the transmitter's offset less the held one. CDR_PPM is positive for a
  // slower transmitter, the model's ppm for a faster one.
  apb_read(AddrCdrPpm, value);
  held_ppm = -real'($signed(value)) / 16.0;
  slew = int'(HRX_CFG_DEFAULT.cdr.slew);
  track_codes = (held_ppm < 0.0 ? -held_ppm : held_ppm) * 1.0e-6 * SYMBOLS * 128.0;
  drift_codes = (ppm - held_ppm) * 1.0e-6 * SYMBOLS * 128.0;
  toward = pi_offset < 0 ? -drift_codes : drift_codes;
  track_most = $rtoi($floor(track_codes + EyeTrackMargin)) + 1;
  track_least = $rtoi($ceil(track_codes - EyeTrackMargin)) - 1;
  if (track_least < 0) track_least = 0;
  ramp_limit = (pi_offset < 0 ? -pi_offset : pi_offset) / (slew - track_most) + 2;
  note($sformatf({"%s: %0.2f ppm held against %0.1f ppm sent. Tracking takes %0.2f codes a ",
                  "block, so the offset gains %0d to %0d codes a block and ramps within %0d ",
                  "blocks, and the held loop drifts %0.3f codes a block"}, name, held_ppm, ppm,
                 track_codes, slew - track_most, slew - track_least, ramp_limit, drift_codes));

  apb_write(AddrIrqStatus, 32'h7F);
  errors_before = hrx_sb_stat("errors");
  alignments_before = hrx_sb_stat("alignments");
  unaligned_before = hrx_sb_stat("unaligned");
  offset_before = hrx_sb_stat("offset");
  slips_before = hrx_sb_stat("slips");
  falls_before = pcs_falls;

  eye_first = -1;
  locked_again = -1;
  first_read = 1'b0;
  last_read = 1'b0;
  last_inside = 1'b0;
  bad_states = 0;
  lock_low = 0;
  active_high = 0;
  active_low = 0;
  eye_recording = 1'b1;
  fork
    eye_record();
    begin
      if (one_commit) begin
        apb_write(MonAddrEyePiOffset, 32'(pi_offset) & 32'h7F);
        apb_write(MonAddrEyeLvlOffset, 32'(lvl_offset) & 32'hFF);
      end
      apb_write(MonAddrEyeCtrl, 32'(eye_dwell) << 16 | 32'(eye_burst) << 8 | 32'h1);
      apb_write(AddrCommit, 32'h1);
      commit_cycle = cycle;

      // STATUS is polled throughout. A snapshot of the counters every window
      // and the adapted state near both ends of the scan go in between.
      while (cycle - commit_cycle < scan_cycles + 400 &&
             (locked_again < 0 || cycle < locked_again + 100)) begin
        if (eye_first >= 0 && locked_again < 0 && !first_read && cycle >= eye_first + 64) begin
          read_start = cycle;
          eye_read_state(state_first);
          read_cycles = cycle - read_start;
          first_read = 1'b1;
          continue;
        end

        // The last read takes as long as the first and ends inside the scan
        if (first_read && !last_read && locked_again < 0 &&
            cycle + read_cycles + EyeReadSlack >= eye_first + scan_cycles) begin
          last_read_at = cycle - eye_first;
          eye_read_state(state_last);
          last_read = 1'b1;
          last_inside = cycle < eye_first + scan_cycles;
          continue;
        end

        if (eye_first >= 0 && locked_again < 0 && cycle + 240 < eye_first + scan_cycles) begin
          if (cycle + 3 >= snapshot_next) begin
            // Snapshots exactly a window apart
            while (cycle < snapshot_next) @(negedge clk);
            apb_write(MonAddrCntCtrl, 32'h1);
            snapshot_when.push_back(apb_done_cycle);
            apb_read(EyeAddrSymerr, value);
            snapshot_count.push_back(longint'(value));
            snapshot_next += longint'(1) << window;
            continue;
          end
        end
        apb_read(AddrStatus, status);
        poll_cycle = apb_done_cycle - 1;
        if (status[11:8] == 4'(HRX_SEQ_EYE)) begin
          if (eye_first < 0) begin
            eye_first = poll_cycle;
            snapshot_next = eye_first + 16;
          end
          if (locked_again >= 0) bad_states++;
          if (status[6]) active_high++;
          else active_low++;
        end else if (status[11:8] == 4'(HRX_SEQ_LOCKED)) begin
          if (eye_first >= 0 && locked_again < 0) locked_again = poll_cycle;
          if (status[6]) bad_states++;
        end else begin
          bad_states++;
        end
        if (!status[0]) lock_low++;
      end
      eye_recording = 1'b0;
    end
  join

  // Lane state through and after the scan
  check(eye_first >= 0 && locked_again >= 0, {name, "_ran"}, $sformatf(
        "EYE first seen %0d cycles after the commit, LOCKED again %0d cycles later",
        eye_first - commit_cycle, locked_again - eye_first));
  check(locked_again - eye_first >= scan_cycles - 3 && locked_again - eye_first <= scan_cycles + 3,
        {name, "_length"}, $sformatf(
        "%0d cycles in EYE by the STATUS polls (3 cycles apart), schedule %0d", locked_again -
        eye_first, scan_cycles));
  check(bad_states == 0 && lock_low == 0 && active_high > 0 && active_low > 0, {name, "_status"},
        $sformatf({"%0d polls in a state other than EYE then LOCKED, %0d with lock low, ",
                   "eye_active high in %0d and low in %0d polls of EYE"}, bad_states, lock_low,
                  active_high, active_low));
  apb_read(AddrIrqStatus, value);
  check(value[MonIrqEyeDone] && value[IrqLock] == 1'b0 && value[IrqLol] == 1'b0 &&
        value[IrqLos] == 1'b0 && value[IrqTimeout] == 1'b0, {name, "_irq"}, $sformatf(
        "IRQ_STATUS 0x%02h, eye_done must be set and lock, lol, los and timeout clear", value[6:0]));
  check(irq_rise_cycle >= locked_again + 6 && irq_rise_cycle <= locked_again + 11, {name,
        "_done_time"}, $sformatf(
        "irq rose %0d cycles after LOCKED was first polled, expected 6 to 11",
        irq_rise_cycle - locked_again));
  apb_read(AddrStatus, status);
  check(status[0] && status[11:8] == 4'(HRX_SEQ_LOCKED) && !status[6] && !status[4], {name,
        "_locked"}, $sformatf("STATUS 0x%08h", status));
  apb_write(AddrIrqStatus, 32'h1 << MonIrqEyeDone);

  // Adaptation frozen between the two reads
  if (last_inside) last_end = "within";
  else last_end = "after";
  state_changes = 0;
  for (int k = 0; k < EyeStateCount; k++) state_changes += state_first[k] != state_last[k];
  check(first_read && last_read && last_inside && state_changes == 0, {name, "_frozen"}, $sformatf(
        {"%0d of %0d taps, targets, thresholds and trims changed between the reads from cycles ",
         "64 and %0d of the scan, reads of %0d cycles, the last one ending %0s the scan of %0d ",
         "cycles"}, state_changes, EyeStateCount, last_read_at, read_cycles, last_end,
        scan_cycles));

  // Bursts as the model's phase shows them. Tracking leaves the data phase
  // where it was, and a burst starts with a step of most of the slew towards
  // the offset, in the first counted block. The offset must still be there
  // in the last counted block and be gone ramp_limit blocks later.
  bursts_timed = 0;
  missed_text = "";
  for (int i = 1; i < eye_record_phase.size(); i++) begin
    real step;
    step = eye_offset_codes(i, base) - eye_offset_codes(i - 1, base);
    if (pi_offset < 0) step = -step;
    if (step >= EyeStepCodes && (burst_start.size() == 0 ||
                                 i >= burst_start[$] + eye_burst + ramp_limit))
      burst_start.push_back(i);
  end
  worst_last = 0.0;
  worst_back = 0.0;
  foreach (burst_start[k]) begin
    int last;
    int back;
    real at_last;
    real at_back;
    last = burst_start[k] + eye_burst - 1;
    back = last + ramp_limit + 1;
    if (back >= eye_record_phase.size()) continue;
    at_last = eye_offset_codes(last, base) - eye_offset_codes(burst_start[k] - 1, base) -
        pi_offset - eye_burst * drift_codes;
    at_back = eye_offset_codes(back, base) - eye_offset_codes(burst_start[k] - 1, base) -
        (back - burst_start[k] + 1) * drift_codes;
    at_last = at_last < 0.0 ? -at_last : at_last;
    at_back = at_back < 0.0 ? -at_back : at_back;
    if (at_last > worst_last) worst_last = at_last;
    if (at_back > worst_back) worst_back = at_back;
    if (at_last <= EyeNearCodes && at_back <= EyeNearCodes) bursts_timed++;
    else if (missed_text == "" && burst_start[k] >= 4) begin
      missed_text = $sformatf("%s: burst %0d of the scan, %0d cycles after the commit, sat at",
                              name, k + 1, eye_record_start + burst_start[k] - commit_cycle);
      for (int i = burst_start[k] - 2; i <= back; i++)
        missed_text = {missed_text, $sformatf(" %0.1f", eye_offset_codes(i, base) -
                                              eye_offset_codes(burst_start[k] - 1, base))};
      missed_text = {missed_text, " codes from the block before it, and pi_code two cycles",
                     " earlier moved"};
      for (int i = burst_start[k] - 2; i <= back; i++) begin
        int moved;
        moved = (eye_record_code[i-2] - eye_record_code[burst_start[k]-3] + 192) % 128 - 64;
        missed_text = {missed_text, $sformatf(" %0d", moved)};
      end
      note(missed_text);
    end
  end
  quiet_step = 0.0;
  for (int i = 1; i < eye_record_phase.size(); i++) begin
    real step;
    bit in_burst;
    in_burst = 1'b0;
    foreach (burst_start[k])
      if (i >= burst_start[k] - 1 && i <= burst_start[k] + eye_burst + ramp_limit) in_burst = 1'b1;
    step = eye_offset_codes(i, base) - eye_offset_codes(i - 1, base);
    if (step < 0.0) step = -step;
    if (!in_burst && step > quiet_step) quiet_step = step;
  end
  check(burst_start.size() == bursts && bursts_timed == bursts, {name, "_bursts"}, $sformatf(
        {"%0d bursts seen in the sampling phase, %0d scheduled. In the last counted block ",
         "the phase was up to %0.1f codes from %0d, and %0d blocks later up to %0.1f codes ",
         "from 0, against the block before the burst and with the held drift, limit %0d ",
         "codes for both. Outside the bursts no block moved more than %0.1f codes"},
        burst_start.size(), bursts, worst_last, pi_offset, ramp_limit + 1, worst_back,
        EyeNearCodes, quiet_step));

  // The first burst block by block. It starts at the first step of
  // EyeStepCodes either way after the commit. Each of its counted blocks must
  // lie on the ramp towards this scan's offset, which gains what tracking
  // leaves of the slew, plus the held drift, within EyeNearCodes.
  first_start = -1;
  for (int i = 1; i < eye_record_phase.size() && first_start < 0; i++) begin
    real step;
    step = eye_offset_codes(i, base) - eye_offset_codes(i - 1, base);
    if (eye_record_start + i > commit_cycle && (step >= EyeStepCodes || step <= -EyeStepCodes))
      first_start = i;
  end
  first_bad = 0;
  first_worst = 0.0;
  first_worst_block = -1;
  first_ramp = "";
  if (first_start >= 0) begin
    for (int k = 0; k < eye_burst && first_start + k < eye_record_phase.size(); k++) begin
      int magnitude;
      real moved;
      real low;
      real high;
      real miss;
      magnitude = pi_offset < 0 ? -pi_offset : pi_offset;
      moved = eye_offset_codes(first_start + k, base) - eye_offset_codes(first_start - 1, base);
      if (pi_offset < 0) moved = -moved;
      low = real'((k + 1) * (slew - track_most) < magnitude ? (k + 1) * (slew - track_most) :
                  magnitude) + (k + 1) * toward - EyeNearCodes;
      high = real'((k + 1) * (slew - track_least) < magnitude ? (k + 1) * (slew - track_least) :
                   magnitude) + (k + 1) * toward + EyeNearCodes;
      miss = moved < low ? low - moved : (moved > high ? moved - high : 0.0);
      if (miss > 0.0) first_bad++;
      if (miss > first_worst) begin
        first_worst = miss;
        first_worst_block = k;
        first_low = low;
        first_high = high;
        first_worst_moved = moved;
      end
      if (k <= ramp_limit)
        first_ramp = k == 0 ? $sformatf("%0.1f", pi_offset < 0 ? -moved : moved) :
            {first_ramp, $sformatf(", %0.1f", pi_offset < 0 ? -moved : moved)};
    end
  end
  note($sformatf("%s: the first burst's first %0d blocks sat at %s codes from the block before it",
                 name, ramp_limit + 1, first_ramp));
  check(first_start >= 0 && first_start + eye_burst <= eye_record_phase.size() && first_bad == 0,
        {name, "_first_burst"}, first_worst_block < 0 ? $sformatf(
        "first burst %0d cycles after the commit, every one of %0d blocks on the ramp to %0d codes",
        eye_record_start + first_start - commit_cycle, eye_burst, pi_offset) : $sformatf(
        {"first burst %0d cycles after the commit, %0d of %0d blocks off the ramp to %0d codes. ",
         "Block %0d moved %0.1f codes towards the offset, allowed %0.1f to %0.1f"},
        eye_record_start + first_start - commit_cycle, first_bad, eye_burst, pi_offset,
        first_worst_block, first_worst_moved, first_low, first_high));

  // Large errors per window, by the model and by SYMERR_COUNT
  for (int i = 0; i < eye_record_phase.size(); i++) begin
    model_large.push_back(SYMBOLS * hrx_tb_large_fraction(err_mag,
                                                          eye_quantized(eye_record_phase[i])));
  end
  window_min = -1.0;
  window_max = 0.0;
  if (burst_start.size() > 0) begin
    window_sum = 0.0;
    scan_end = burst_start[$] + eye_burst + ramp_limit;
    if (scan_end > eye_record_phase.size()) scan_end = eye_record_phase.size();
    for (int i = burst_start[0]; i < scan_end; i++) begin
      window_sum += model_large[i];
      if (i - burst_start[0] >= (1 << window)) window_sum -= model_large[i-(1<<window)];
      if (i - burst_start[0] >= (1 << window) - 1) begin
        if (window_min < 0.0 || window_sum < window_min) window_min = window_sum;
        if (window_sum > window_max) window_max = window_sum;
      end
    end
  end
  symerr_min = -1;
  symerr_max = 0;
  for (int k = 1; k < snapshot_when.size(); k++) begin
    int amount;
    amount = int'(snapshot_count[k] - snapshot_count[k-1]);
    if (snapshot_when[k] - snapshot_when[k-1] == longint'(1) << window) begin
      if (symerr_min < 0 || amount < symerr_min) symerr_min = amount;
      if (amount > symerr_max) symerr_max = amount;
    end
  end
  note($sformatf({"%s: a window of %0d blocks fails with more than %0d large errors. ",
                  "The model puts %0.0f to %0.0f in every window of the scan, and SYMERR_COUNT ",
                  "grew by %0d to %0d over windows of the scan"}, name, 1 << window,
                 lock_limit, window_min, window_max, symerr_min, symerr_max));
  check(window_min >= 1.5 * (lock_limit + 1), {name, "_model_errors"}, $sformatf(
        "the model's emptiest window holds %0.0f large errors, at least 1.5 times the %0d of a failing window",
        window_min, lock_limit + 1));
  check(symerr_min > lock_limit, {name, "_lane_errors"}, $sformatf(
        "SYMERR_COUNT grew by at least %0d per window over %0d windows, limit %0d", symerr_min,
        snapshot_when.size() - 1, lock_limit));

  // EYE_COUNT exact, EYE_ERR against the model's counted blocks
  apb_read(MonAddrEyeErr, eye_errors);
  apb_read(MonAddrEyeCount, eye_symbols);
  check(eye_symbols == eye_dwell * SYMBOLS, {name, "_count"}, $sformatf(
        "EYE_COUNT %0d, dwell %0d blocks of %0d", eye_symbols, eye_dwell, SYMBOLS));
  expected_eye = 0.0;
  counted = 0;
  foreach (burst_start[k]) begin
    for (int i = burst_start[k]; i < burst_start[k] + eye_burst && i < eye_record_phase.size(); i++) begin
      expected_eye += SYMBOLS * hrx_tb_eye_chain_fraction(lvl_offset,
                                                           eye_quantized(eye_record_phase[i]));
      counted++;
    end
  end
  if (lvl_offset == 0) begin
    // The table is frozen, so the second slicer is the early DFE itself
    check(eye_errors == 0, {name, "_eye_err"}, $sformatf(
          "EYE_ERR %0d at level offset 0, the model gives %0.0f", eye_errors, expected_eye));
  end else begin
    limit = 0.2 * expected_eye + 3.0 * $sqrt(expected_eye * (1.0 + eye_symbols / 32768.0)) + 2.0;
    check(real'(eye_errors) - expected_eye <= limit && expected_eye - real'(eye_errors) <= limit &&
          eye_errors <= eye_symbols, {name, "_eye_err"}, $sformatf(
          "EYE_ERR %0d of %0d, model %0.0f over %0d blocks, limit %0.0f", eye_errors, eye_symbols,
          expected_eye, counted, limit));
  end

  // PCS blocks: pcs_valid low exactly on the blocks held back, and clean
  // wherever it is high
  drift_codes_pi = eye_track_drift(held_ppm);
  normal_blocks = 0;
  normal_errors = 0;
  offset_blocks = 0;
  offset_errors = 0;
  valid_low = 0;
  for (int i = 0; i < eye_record_valid.size(); i++) begin
    int input_block;
    valid_low += !eye_record_valid[i];
    input_block = i - HRX_LANE_LAT;
    if (input_block - EyeFfeSpan < 0) continue;
    normal = 1'b1;
    foreach (burst_start[k]) begin
      if (input_block - EyeFfeSpan < burst_start[k] + eye_burst + ramp_limit &&
          input_block >= burst_start[k])
        normal = 1'b0;
    end
    // A first burst that set off the wrong way began before the step seen
    // towards the offset
    if (first_start >= 0 && input_block - EyeFfeSpan < first_start + eye_burst + ramp_limit &&
        input_block >= first_start)
      normal = 1'b0;
    if (normal) begin
      normal_blocks++;
      normal_errors += eye_record_errors[i];
    end else begin
      offset_blocks++;
      offset_errors += eye_record_errors[i];
    end
  end
  runs = eye_mark_applied(pi_offset, slew, drift_codes_pi);
  eye_valid_rule(held, held_expected, mismatches, first_mismatch, 1'b1);
  check(runs == bursts && mismatches == 0, {name, "_valid"}, $sformatf(
        {"%0d runs of pi_code near the offset for %0d bursts. pcs_valid low in %0d of %0d ",
         "cycles, %0d held back by the rule, %0d blocks differ, %0d more at a run edge, ",
         "%0d falls"}, runs, bursts, valid_low, eye_record_valid.size(), held_expected,
        mismatches, eye_edge_forgiven, pcs_falls - falls_before));
  check(normal_blocks > 0 && normal_errors == 0, {name, "_normal_data"}, $sformatf(
        "%0d bit errors in %0d blocks decided at the normal phase", normal_errors, normal_blocks));
  check(offset_errors == 0, {name, "_offset_data"}, $sformatf(
        "%0d bit errors on valid blocks in %0d decided with an offset block in their span",
        offset_errors, offset_blocks));
  // One alignment after each gap in pcs_valid, always to the same offset
  check(hrx_sb_stat("alignments") - alignments_before == pcs_falls - falls_before &&
        hrx_sb_stat("unaligned") == unaligned_before && hrx_sb_stat("offset") == offset_before &&
        hrx_sb_stat("slips") == slips_before, {name, "_stream"}, $sformatf(
        "%0.0f new alignments, %0.0f unaligned blocks, offset %0.0f to %0.0f, %0.0f slips",
        hrx_sb_stat("alignments") - alignments_before, hrx_sb_stat("unaligned") - unaligned_before,
        offset_before, hrx_sb_stat("offset"), hrx_sb_stat("slips") - slips_before));
endtask

task automatic test_eye_lock_mask();
  bit locked;
  longint lock_symbols;
  logic [31:0] value;
  int window;
  int lock_limit;
  int err_mag;

  acquire(tx_mode, main_position, "eye_lock", locked, lock_symbols);
  if (!locked) return;
  run_data(400, "eye_lock_before");

  // The reset lock settings of this build, and the errors a window needs to fail
  window = int'(HRX_CFG_DEFAULT.seq.lock_window) + GainShift;
  lock_limit = int'(HRX_CFG_DEFAULT.seq.lock_limit);
  err_mag = int'(HRX_CFG_DEFAULT.seq.lock_err_mag);
  apb_read(AddrLockCtrl, value);
  check(value == {4'h0, LockMarginReset, 8'(err_mag), 4'h0, HRX_CFG_DEFAULT.seq.lock_fail,
                  HRX_CFG_DEFAULT.seq.lock_good, 4'(window)}, "eye_lock_ctrl", $sformatf(
        "LOCK_CTRL 0x%08h, window %0d, fail windows %0d, error magnitude %0d LSB", value, window,
        HRX_CFG_DEFAULT.seq.lock_fail, err_mag));
  apb_read(EyeAddrLockLimit, value);
  check(value == 32'(lock_limit), "eye_lock_limit", $sformatf("LOCK_LIMIT %0d", value));
  note($sformatf({"a window of %0d blocks (%0d symbols) fails with %0d large errors or more, ",
                  "and %0d failing windows in a row lose lock"}, 1 << window,
                 (1 << window) * SYMBOLS, lock_limit + 1, HRX_CFG_DEFAULT.seq.lock_fail));

  // Every gap is as long as its burst, so a burst of at most half a window
  // puts a whole burst in every window wherever the window falls
  eye_burst = EyeBurstLongest < (1 << window) / 2 ? EyeBurstLongest : (1 << window) / 2;
  eye_dwell = EyeBursts * eye_burst;
  note($sformatf("bursts of %0d blocks, dwell %0d blocks", eye_burst, eye_dwell));

  apb_write(AddrIrqEnable, 32'h1 << MonIrqEyeDone);
  eye_lock_scan("eye_lock_late", EyePiOffset, 0, window, lock_limit, err_mag, 1'b0);
  eye_lock_scan("eye_lock_early", -EyePiOffset, EyeLvlOffset, window, lock_limit, err_mag, 1'b0);

  // Both offsets far from the previous scan's, committed with the enable
  eye_lock_scan("eye_lock_one_commit", EyePiOffset, -EyeLvlOffset, window, lock_limit, err_mag,
                1'b1);

  // Long enough after the scans for a monitor that kept their errors to drop lock
  apb_write(MonAddrEyeCtrl, 32'h0);
  mon_commit();
  run_data((int'(HRX_CFG_DEFAULT.seq.lock_fail) + 1) << window, "eye_lock_after");
  apb_read(AddrIrqStatus, value);
  check(value[IrqLock] == 1'b0 && value[IrqLol] == 1'b0 && value[IrqLos] == 1'b0 &&
        value[IrqTimeout] == 1'b0, "eye_lock_after_irq", $sformatf(
        "IRQ_STATUS 0x%02h, lock, lol, los and timeout must stay clear", value[6:0]));
endtask

// Eye scans on a live lane, checked at the PCS port. A block decided near
// a scan's PI offset must leave with pcs_valid low, every other locked block
// with it high, and no symbol may be lost or repeated.
localparam int EyePcsDwell = 128;
localparam int EyePcsBurst = 16;

// One line per recorded cycle near a scan's offset: pi_code and its parts,
// eye_active, and pcs_valid and the rule of the block on the port
task automatic eye_pcs_trace(input string name);
  for (int i = 0; i < eye_record_offset.size(); i++) begin
    bit near;
    bit rule_low;
    near = 1'b0;
    for (int k = i - HRX_LANE_LAT - 4; k <= i + 4; k++)
      if (k >= 0 && k < eye_record_offset.size()) near |= eye_record_offset[k] != 0;
    if (!near) continue;
    rule_low = i >= HRX_LANE_LAT + EyeHoldBlocks + 2 && eye_rule_low(i);
    $display("EYE %s %0d cycle=%0d pi_code=%0d track=%0d offset=%0d active=%0d pcs_valid=%0d rule_low=%0d",
             name, i, eye_record_start + i, eye_record_code[i], eye_record_track[i],
             eye_record_offset[i], eye_record_active[i], eye_record_valid[i], rule_low);
  end
endtask

task automatic eye_pcs_scan(input string name, input int pi_offset);
  logic [31:0] value;
  longint start;
  real errors_before;
  real symbols_before;
  real unflagged_before;
  real slips_before;
  real unaligned_before;
  real offset_before;
  int magnitude;
  int slew;
  int bursts;
  int scan_cycles;
  int runs;
  int errors;
  int held;
  int held_expected;
  int mismatches;
  int first_mismatch;
  int reached;
  int off_rule;
  int first_off;

  magnitude = pi_offset < 0 ? -pi_offset : pi_offset;
  slew = int'(HRX_CFG_DEFAULT.cdr.slew);
  eye_schedule(EyePcsDwell, EyePcsBurst, scan_cycles, bursts);
  apb_write(MonAddrEyeCtrl, 32'h0);
  mon_commit();
  wait_cycles(64);
  apb_write(AddrIrqStatus, 32'h7F);
  errors_before = hrx_sb_stat("errors");
  symbols_before = hrx_sb_stat("symbol_errors");
  unflagged_before = hrx_sb_stat("unflagged");
  slips_before = hrx_sb_stat("slips");
  unaligned_before = hrx_sb_stat("unaligned");
  offset_before = hrx_sb_stat("offset");

  // Recorded from before the commit until the last burst's blocks and
  // their slew back have left the port
  eye_recording = 1'b1;
  fork
    eye_record();
    begin
      apb_write(MonAddrEyePiOffset, 32'(pi_offset) & 32'h7F);
      apb_write(MonAddrEyeLvlOffset, 32'h0);
      apb_write(MonAddrEyeCtrl, 32'(EyePcsDwell) << 16 | 32'(EyePcsBurst) << 8 | 32'h1);
      apb_write(AddrCommit, 32'h1);
      start = cycle;
      while (irq !== 1'b1 && cycle - start < 4 * (EyePcsDwell + EyePcsBurst) + 2000) @(negedge clk);
      wait_cycles(HRX_LANE_LAT + magnitude + 64);
      eye_recording = 1'b0;
    end
  join
  apb_read(AddrIrqStatus, value);
  check(value[MonIrqEyeDone], {name, "_done"}, $sformatf(
        "IRQ_STATUS 0x%08h %0d cycles after the commit", value, cycle - start));
  apb_write(AddrIrqStatus, 32'h1 << MonIrqEyeDone);

  if (eye_record_inside) begin
    eye_mark_recorded(pi_offset, slew, runs, reached, off_rule, first_off);
    check(runs == bursts && reached == bursts, {name, "_bursts"}, $sformatf(
          "%0d runs of a non-zero applied offset, %0d of them reach %0d, %0d bursts scheduled",
          runs, reached, pi_offset, bursts));
    check(off_rule == 0, {name, "_offset_rule"}, $sformatf(
          {"pi_code, tracking code and applied offset break the code generator's rule in %0d ",
           "of %0d cycles, the first %0d cycles after the commit"}, off_rule,
          eye_record_offset.size(), first_off < 0 ? -1 : eye_record_start + first_off - start));
    eye_valid_rule(held, held_expected, mismatches, first_mismatch);
    if (verbose > 0) eye_pcs_trace(name);
  end else begin
    check(1'b0, {name, "_bursts"}, "no applied offset to read in a netlist");
    check(1'b0, {name, "_offset_rule"}, "no applied offset to read in a netlist");
  end
  errors = 0;
  foreach (eye_record_errors[i]) errors += eye_record_errors[i];
  run_data(200, {name, "_after"});
  note($sformatf({"%s: %0.0f wrong symbols on blocks with pcs_valid high, %0.0f of them with ",
                  "pcs_lowconf clear"}, name, hrx_sb_stat("symbol_errors") - symbols_before,
                 hrx_sb_stat("unflagged") - unflagged_before));
  check(hrx_sb_stat("errors") == errors_before, {name, "_data"}, $sformatf(
        "%0.0f bit errors on blocks with pcs_valid high, %0d of them while the scan was recorded",
        hrx_sb_stat("errors") - errors_before, errors));
  if (eye_record_inside)
    check(runs > 0 && mismatches == 0, {name, "_valid"}, $sformatf(
          {"pcs_valid low in %0d blocks, %0d held back by the rule, %0d blocks differ, the ",
           "first %0d cycles after the commit"}, held, held_expected, mismatches,
          first_mismatch < 0 ? -1 : eye_record_start + first_mismatch - start));
  else
    check(1'b0, {name, "_valid"}, "no applied offset to read in a netlist");
  check(hrx_sb_stat("slips") == slips_before && hrx_sb_stat("offset") == offset_before &&
        hrx_sb_stat("unaligned") == unaligned_before, {name, "_stream"}, $sformatf(
        "%0.0f symbols lost or repeated, alignment offset %0.0f to %0.0f, %0.0f unaligned blocks",
        hrx_sb_stat("slips") - slips_before, offset_before, hrx_sb_stat("offset"),
        hrx_sb_stat("unaligned") - unaligned_before));
endtask

task automatic test_eye_pcs();
  bit locked;
  longint lock_symbols;
  int offsets[4] = '{40, -40, 24, -24};

  acquire(tx_mode, main_position, "eye_pcs", locked, lock_symbols);
  if (!locked) return;
  run_data(400, "eye_pcs_before");
  apb_write(AddrIrqEnable, 32'h1 << MonIrqEyeDone);
  foreach (offsets[k]) begin
    eye_pcs_scan($sformatf("eye_pcs_%s%0d", offsets[k] < 0 ? "m" : "p",
                           offsets[k] < 0 ? -offsets[k] : offsets[k]), offsets[k]);
  end
  apb_write(MonAddrEyeCtrl, 32'h0);
  mon_commit();
  run_data(400, "eye_pcs_end");
endtask

task automatic run_mon_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "mon_prbs_los": test_mon_prbs_los();
    "mon_hist_snr": test_mon_hist_snr();
    "mon_bringup": test_mon_bringup();
    "eye_lock_mask": test_eye_lock_mask();
    "eye_pcs": test_eye_pcs();
    default: found = 1'b0;
  endcase
endtask
