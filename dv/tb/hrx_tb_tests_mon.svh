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

// Waits, returning the circular mean of the model's data phase
task automatic mon_wait_phase(input int count, output real phase);
  real sum_cos;
  real sum_sin;
  sum_cos = 0.0;
  sum_sin = 0.0;
  repeat (count) begin
    @(negedge clk);
    sum_cos += $cos(2.0 * 3.14159265358979 * hrx_tb_block_phase(cycle - 1));
    sum_sin += $sin(2.0 * 3.14159265358979 * hrx_tb_block_phase(cycle - 1));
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

  model_snr = hrx_tb_ffe_snr_db(phase);
  check(snr - model_snr <= 0.5 && model_snr - snr <= 0.5, {name, "_snr"}, $sformatf(
        "SNR %0.2f dB, model %0.2f dB at data phase %0.3f UI", snr, model_snr, phase));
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
  // A scan at PI offset zero leaves the PCS data untouched
  check(hrx_sb_stat("errors") == errors_before, "mon_bringup_vertical_clean", $sformatf(
        "%0.0f bit errors during the scans at PI offset zero", hrx_sb_stat("errors") - errors_before));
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
  // Bursts at a PI offset decide their blocks off centre, so bit errors are
  // allowed there, but no symbol may be lost or gained
  check(hrx_sb_stat("alignments") == alignments_before &&
        hrx_sb_stat("unaligned") == unaligned_before && hrx_sb_stat("offset") == offset_before &&
        pcs_falls == falls_before, "mon_bringup_stream", $sformatf(
        "%0.0f errors, %0.0f alignments, %0.0f unaligned blocks, offset %0.0f to %0.0f, %0d valid falls",
        hrx_sb_stat("errors") - errors_before, hrx_sb_stat("alignments") - alignments_before,
        hrx_sb_stat("unaligned") - unaligned_before, offset_before, hrx_sb_stat("offset"),
        pcs_falls - falls_before));
endtask

task automatic run_mon_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "mon_prbs_los": test_mon_prbs_los();
    "mon_hist_snr": test_mon_hist_snr();
    "mon_bringup": test_mon_bringup();
    default: found = 1'b0;
  endcase
endtask
