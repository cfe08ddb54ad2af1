// Top-level tests of the histogram clear after a lane reset in traffic and of
// an eye-scan dwell long enough to drift a whole UI, selected by +TEST=

localparam int ReviewHistCycles = 24000;
localparam int ReviewRefillCycles = 6000;
localparam int ReviewSweepCycles = 256;
localparam int ReviewLockSlack = 8;
localparam int ReviewEyeBurst = 128;
localparam int ReviewEyeDwell = 7000;
localparam int ReviewEyePiOffset = 20;
localparam int ReviewEyeLvlOffset = 24;
localparam real ReviewDriftPerBlock = 3.0e-4;
// Input blocks before an output block whose codes hold it back from the PCS,
// and the most blocks the PI code takes to slew back after a burst
localparam int ReviewHoldBack = (HRX_MLSE_WARMUP + HRX_FFE_TAPS - 1 + SYMBOLS - 1) / SYMBOLS;
localparam int ReviewSlewBack = 64;

longint review_bins[int];

// Runs of pcs_valid low while the gaps are watched, and the gaps after which
// the scoreboard found another shift than before
bit review_gaps_on;
longint review_run_first[$];
longint review_run_last[$];
int review_gap_moves;
int review_gaps_compared;
int review_low[4];
int review_high[4];

// Reads the bins around every level of the model at the collection phase,
// widening the range kept from earlier reads, and compares each level's
// share, mean and spread with the model
task automatic review_hist_read(input string name, input real phase, output real total);
  logic [31:0] value;
  real model_mean[4];
  real model_sigma[4];
  real count[4];
  real mean[4];
  real spread[4];
  real sum;
  real square;
  real limit;
  int low;
  int high;

  mon_model_taps();
  review_bins.delete();
  total = 0.0;
  for (int level = 0; level < 4; level++) begin
    model_mean[level] = hrx_tb_ffe_level_mean(level, phase);
    model_sigma[level] = hrx_tb_ffe_level_sigma(level, phase);
    low = $rtoi($floor(model_mean[level] - 8.0 * model_sigma[level])) - 8 + 128;
    high = $rtoi($ceil(model_mean[level] + 8.0 * model_sigma[level])) + 8 + 128;
    if (low < 0) low = 0;
    if (high > 255) high = 255;
    if (low < review_low[level]) review_low[level] = low;
    if (high > review_high[level]) review_high[level] = high;

    count[level] = 0.0;
    sum = 0.0;
    square = 0.0;
    for (int bin = review_low[level]; bin <= review_high[level]; bin++) begin
      apb_write(MonAddrHistAddr, 32'(level) << 8 | 32'(bin));
      apb_read(MonAddrHistData, value);
      review_bins[level<<8|bin] = longint'(value);
      count[level] += real'(value);
      sum += real'(value) * (bin - 128);
      square += real'(value) * (bin - 128) * (bin - 128);
    end
    mean[level] = count[level] > 0.0 ? sum / count[level] : 0.0;
    spread[level] = count[level] > 1.0 ?
        $sqrt((square - sum * mean[level]) / (count[level] - 1.0)) : 0.0;
    total += count[level];
  end

  for (int level = 0; level < 4; level++) begin
    limit = 0.5 + 4.0 * model_sigma[level] / $sqrt(count[level] > 1.0 ? count[level] : 1.0);
    check(count[level] > 0.2 * total && count[level] < 0.3 * total &&
          mean[level] - model_mean[level] <= limit && model_mean[level] - mean[level] <= limit,
          $sformatf("%s_level%0d_mean", name, level), $sformatf(
          "%0.0f samples in bins %0d to %0d, mean %0.2f LSB, model %0.2f LSB, limit %0.2f LSB",
          count[level], review_low[level], review_high[level], mean[level], model_mean[level],
          limit));
    limit = 0.3 + 0.1 * model_sigma[level] +
        3.0 * model_sigma[level] / $sqrt(2.0 * (count[level] > 1.0 ? count[level] : 1.0));
    check(spread[level] - model_sigma[level] <= limit &&
          model_sigma[level] - spread[level] <= limit,
          $sformatf("%s_level%0d_spread", name, level), $sformatf(
          "spread %0.3f LSB, model %0.3f LSB, limit %0.3f LSB",
          spread[level], model_sigma[level], limit));
  end
endtask

// One lane-side read with its access phase starting in the given cycle, or as
// soon after it as the bus is free. Returns the cycle of the clear sweep in
// which the register file accepted it.
task automatic review_read_at(input longint accept, input logic [11:0] addr,
                              output logic [31:0] data, output bit error,
                              output longint sweep_cycle);
  while (cycle < accept - 1) @(negedge clk);
  apb_transfer(1'b0, addr, 32'h0, 4'h0, data, error, 1'b1);
  sweep_cycle = apb_done_cycle - apb_waits - origin_cycle;
endtask

task automatic test_hist_after_reset();
  bit locked;
  bit error;
  logic [31:0] value;
  longint lock_symbols;
  longint lock_cycle;
  longint lock_seen;
  longint start;
  longint when;
  longint first_when;
  longint last_when;
  longint bound;
  longint old_bins[int];
  int sweep_offsets[$];
  real phase;
  real total;
  real old_total;
  int heavy;
  int data_reads;
  int data_wrong;
  int ctrl_reads;
  int ctrl_wrong;
  int nonzero;
  string data_text;
  string ctrl_text;
  string zero_text;
  string irq_text;

  acquire(tx_mode, main_position, "hist_after_reset", locked, lock_symbols);
  if (!locked) return;
  run_data(400, "hist_after_reset_settle");

  // Fill under traffic and compare with the model
  apb_write(MonAddrHistCtrl, 32'h1);
  do apb_read(MonAddrHistCtrl, value); while (value[0]);
  start = cycle;
  mon_wait_phase(ReviewHistCycles, phase);
  for (int level = 0; level < 4; level++) begin
    review_low[level]  = 255;
    review_high[level] = 0;
  end
  review_hist_read("hist_after_reset_before", phase, old_total);
  check(old_total >= 0.98 * ReviewHistCycles / 2.0 && old_total <= (cycle - start) / 2.0 + 4.0,
        "hist_after_reset_before_total", $sformatf(
        "%0.0f samples in %0d bins, %0d cycles collecting, %0d in all", old_total,
        review_bins.size(), ReviewHistCycles, cycle - start));
  old_bins = review_bins;
  heavy = 0;
  foreach (old_bins[key]) if (!old_bins.exists(heavy) || old_bins[key] > old_bins[heavy]) heavy = key;
  note($sformatf("fullest bin before the reset: level %0d bin %0d with %0d samples", heavy >> 8,
                 heavy & 255, old_bins[heavy]));

  // Lane reset with the signal and traffic running
  apb_write(AddrIrqStatus, 32'h1 << IrqLock);
  @(negedge clk);
  rst_n = 1'b0;
  wait_cycles(8);
  rst_n = 1'b1;
  origin_cycle = cycle + 3;
  hrx_sb_unalign();
  irq_rise_cycle = -1;

  // Reads of HIST_DATA in every eighth sweep cycle and the last, with
  // HIST_ADDR on the fullest bin and HIST_CTRL reads in between. The first
  // read is set up in the cycle that begins on the second edge after the
  // release, which is already a normal lane-side access.
  data_reads = 0;
  data_wrong = 0;
  ctrl_reads = 0;
  ctrl_wrong = 0;
  data_text = "";
  ctrl_text = "";
  first_when = -1;
  last_when = -1;
  for (int offset = 0; offset < ReviewSweepCycles; offset += 8) sweep_offsets.push_back(offset);
  sweep_offsets.push_back(ReviewSweepCycles - 1);
  foreach (sweep_offsets[i]) begin
    review_read_at(origin_cycle + sweep_offsets[i], MonAddrHistData, value, error, when);
    if (first_when < 0) first_when = when;
    last_when = when;
    if (when >= 0 && when < ReviewSweepCycles) begin
      data_reads++;
      if (!error || value != 0 || apb_waits != 1) begin
        data_wrong++;
        if (data_text == "") data_text = $sformatf(
            ", first wrong in sweep cycle %0d: PSLVERR %0d, data %0d, %0d wait states",
            when, error, value, apb_waits);
      end
    end

    if (i == 0) begin
      while (cycle < origin_cycle + 3) @(negedge clk);
      apb_transfer(1'b1, MonAddrHistAddr, 32'(heavy), 4'hF, value, error, 1'b1);
      check(!error, "hist_after_reset_sweep_addr", $sformatf(
            "HIST_ADDR write in sweep cycle %0d, PSLVERR %0d",
            apb_done_cycle - apb_waits - origin_cycle, error));
    end else if (i + 2 < sweep_offsets.size()) begin
      review_read_at(origin_cycle + sweep_offsets[i] + 4, MonAddrHistCtrl, value, error, when);
      if (when >= 0 && when < ReviewSweepCycles) begin
        ctrl_reads++;
        if (error || value != 32'h1) begin
          ctrl_wrong++;
          if (ctrl_text == "") ctrl_text = $sformatf(
              ", first wrong in sweep cycle %0d: PSLVERR %0d, HIST_CTRL 0x%08h", when, error,
              value);
        end
      end
    end
  end
  check(data_wrong == 0 && first_when == 0 && last_when == ReviewSweepCycles - 1,
        "hist_after_reset_sweep_pslverr", $sformatf(
        "%0d HIST_DATA reads accepted in sweep cycles %0d to %0d, %0d without PSLVERR, zero data and one wait state%s",
        data_reads, first_when, last_when, data_wrong, data_text));
  check(ctrl_wrong == 0 && ctrl_reads > 0, "hist_after_reset_sweep_clearing", $sformatf(
        "%0d HIST_CTRL reads during the sweep, %0d not reading 1%s", ctrl_reads, ctrl_wrong,
        ctrl_text));

  review_read_at(origin_cycle + ReviewSweepCycles + 2, MonAddrHistCtrl, value, error, when);
  check(!error && value == 32'h0, "hist_after_reset_sweep_done", $sformatf(
        "HIST_CTRL 0x%08h, PSLVERR %0d, in cycle %0d after the sweep began", value, error, when));
  review_read_at(origin_cycle + ReviewSweepCycles + 6, MonAddrHistData, value, error, when);
  check(!error && value == 0 && apb_waits >= 3 && apb_waits <= 4, "hist_after_reset_first_read",
        $sformatf(
        "fullest bin in cycle %0d after the sweep began: %0d, PSLVERR %0d, %0d wait states",
        when, value, error, apb_waits));

  // The sweep ran while the lane climbed. Signal detect now goes low until
  // every bin has been read, because at 144 symbols a clean climb ends
  // before the reads do and later bins would hold samples from the new lock.
  apb_read(AddrStatus, value);
  check(!value[0] && value[11:8] == 4'(HRX_SEQ_FREQ), "hist_after_reset_sweep_climb", $sformatf(
        "STATUS 0x%08h %0d cycles after the release, with signal detect high", value,
        cycle - origin_cycle));
  sigdet_async = 1'b0;

  // Nothing is qualified until the lane locks again, so every bin is empty
  nonzero = 0;
  zero_text = "";
  foreach (old_bins[key]) begin
    apb_write(MonAddrHistAddr, 32'(key));
    apb_read(MonAddrHistData, value);
    if (value != 0) begin
      nonzero++;
      if (zero_text == "") zero_text = $sformatf(
          ", first level %0d bin %0d with %0d (%0d before the reset)", key >> 8, key & 255, value,
          old_bins[key]);
    end
  end
  check(nonzero == 0, "hist_after_reset_cleared", $sformatf(
        "%0d of %0d bins read not empty after the sweep%s", nonzero, old_bins.size(), zero_text));
  apb_read(AddrStatus, value);
  check(!value[0] && value[11:8] == 4'(HRX_SEQ_WAIT_SD), "hist_after_reset_climbing", $sformatf(
        "STATUS 0x%08h after reading the bins %0d cycles after the release, with signal detect low",
        value, cycle - origin_cycle));
  apb_read(AddrIrqStatus, value);
  if (irq_rise_cycle < 0) irq_text = "low since the reset";
  else irq_text = $sformatf("rose %0d cycles after the release", irq_rise_cycle - origin_cycle);
  check(!value[IrqLock] && irq_rise_cycle < 0, "hist_after_reset_no_lock_yet", $sformatf(
        "IRQ_STATUS 0x%08h after reading the bins, irq %0s", value, irq_text));

  // Signal detect returns. The lock cycle is the one in which irq rose, not
  // the one in which wait_lock next looked.
  sigdet_async = 1'b1;
  sigdet_cycle = cycle;
  wait_lock(int'(watchdog_cycles), locked, lock_seen);
  lock_cycle = irq_rise_cycle;
  check(locked && lock_cycle >= 0, "hist_after_reset_relock", $sformatf(
        "relocked %0d cycles after signal detect returned", lock_cycle - sigdet_cycle));
  if (!locked || lock_cycle < 0) return;
  run_data(200, "hist_after_reset_after");
  mon_wait_phase(ReviewRefillCycles, phase);
  start = cycle;
  review_hist_read("hist_after_reset_after", phase, total);
  bound = (cycle - lock_cycle) / 2 + ReviewLockSlack;
  check(total <= real'(bound) && total >= 0.98 * (start - lock_cycle) / 2.0,
        "hist_after_reset_after_total", $sformatf(
        "%0.0f samples in %0d bins, at most %0d and at least %0.0f since the lock, %0.0f in the bins read before the reset",
        total, review_bins.size(), bound, 0.98 * (start - lock_cycle) / 2.0, old_total));
endtask

// Every run of pcs_valid low, and the scoreboard's shift across it. The
// scoreboard aligns again after each gap, and must find the shift it had
// before, or a symbol was lost or repeated across the gap.
task automatic review_eye_gaps();
  bit open;
  bit valid_last;
  real base;
  real alignments;
  open = 1'b0;
  valid_last = pcs_valid === 1'b1;
  review_run_first.delete();
  review_run_last.delete();
  review_gap_moves = 0;
  review_gaps_compared = 0;
  while (review_gaps_on) begin
    @(negedge clk);
    #1;
    if (open && hrx_sb_stat("alignments") != alignments) begin
      review_gaps_compared++;
      if (hrx_sb_stat("base") != base) review_gap_moves++;
      open = 1'b0;
    end
    if (pcs_valid !== 1'b1) begin
      if (valid_last) begin
        review_run_first.push_back(cycle);
        review_run_last.push_back(cycle);
        if (!open) begin
          open = 1'b1;
          base = hrx_sb_stat("base");
          alignments = hrx_sb_stat("alignments");
        end
      end else if (review_run_last.size() > 0) begin
        review_run_last[review_run_last.size()-1] = cycle;
      end
    end
    valid_last = pcs_valid === 1'b1;
  end
endtask

// As the scan starts, the transmitter ramps at the fastest rate of the
// operating conditions by ReviewDriftPerBlock UI per block away from the
// frequency the loop holds. Held for the whole dwell, that error would move the
// phase by more than a UI, while a burst of 128 blocks sees a few hundredths.
task automatic test_eye_long_dwell();
  bit locked;
  logic [31:0] value;
  longint lock_symbols;
  longint start;
  longint dwell;
  longint blocks_to_ui;
  longint blocks;
  real error_ppm;
  real ramp_per_block;
  real direction;
  real planned;
  real offset;
  real held_ppm;
  real tx_ppm;
  real drift;
  real drift_scan;
  real errors_before;
  real slips_before;
  real unaligned_before;
  longint commit_cycle;
  longint done_cycle;
  int bursts;
  int scan_cycles;
  int short_runs;
  int long_runs;
  int late_runs;
  int run_least;
  int run_most;
  string runs_text;

  acquire(tx_mode, main_position, "eye_long_dwell", locked, lock_symbols);
  if (!locked) return;
  run_data(400, "eye_long_dwell_before");

  // Open-loop drift of the planned ramp against the frequency the loop holds
  // now. CDR_PPM is positive for a slower transmitter, the model's offset for
  // a faster one.
  apb_read(AddrCdrPpm, value);
  held_ppm = -real'($signed(value)) / 16.0;
  error_ppm = ReviewDriftPerBlock * 1.0e6 / SYMBOLS;
  ramp_per_block = RampPpmPerUs * SYMBOLS * ui_per_symbol(tx_mode) / 53125.0;
  // The ramp adds to the error already held, unless that leaves 200 ppm
  direction = ppm >= held_ppm ? 1.0 : -1.0;
  if (ppm + direction * error_ppm > 200.0 || ppm + direction * error_ppm < -200.0) begin
    direction = -direction;
  end
  planned = 0.0;
  blocks_to_ui = -1;
  dwell = ReviewEyeDwell;
  for (longint n = 1; n <= 65535 && (n <= dwell || blocks_to_ui < 0); n++) begin
    offset = ramp_per_block * n < error_ppm ? ramp_per_block * n : error_ppm;
    planned += (ppm + direction * offset - held_ppm) * SYMBOLS * 1.0e-6;
    if (blocks_to_ui < 0 && (planned < 0.0 ? -planned : planned) > 1.0) begin
      blocks_to_ui = n;
      if (n + n / 4 > dwell) dwell = n + n / 4;
    end
  end
  if (blocks_to_ui < 0 || dwell > 65535) begin
    check(1'b0, "eye_long_dwell_plan", $sformatf(
          "the ramp of %0.2f ppm against %0.2f ppm held drifts %0.3f UI in %0d blocks, less than one UI within a dwell of at most 65535 blocks",
          direction * error_ppm, held_ppm, planned, dwell));
    return;
  end
  note($sformatf(
       "the transmitter ramps by %0.2f ppm from %0.1f ppm at %0.1f ppm/us (%0.5f ppm per block) with %0.2f ppm held. A loop held from the start would drift one UI in %0d blocks and %0.3f UI in the dwell of %0d blocks.",
       direction * error_ppm, ppm, RampPpmPerUs, ramp_per_block, held_ppm, blocks_to_ui, planned,
       dwell));

  apb_write(AddrIrqStatus, 32'h7F);
  apb_write(AddrIrqEnable, 32'h1 << MonIrqEyeDone);
  apb_write(MonAddrEyePiOffset, 32'(ReviewEyePiOffset) & 32'h7F);
  apb_write(MonAddrEyeLvlOffset, 32'(ReviewEyeLvlOffset) & 32'hFF);
  apb_write(MonAddrEyeCtrl, 32'(dwell) << 16 | 32'(ReviewEyeBurst) << 8 | 32'h1);
  errors_before = hrx_sb_stat("errors");
  slips_before = hrx_sb_stat("slips");
  unaligned_before = hrx_sb_stat("unaligned");
  review_gaps_on = 1'b1;
  fork
    review_eye_gaps();
  join_none
  apb_write(AddrCommit, 32'h1);
  commit_cycle = apb_done_cycle;

  // Ramp until the scan is done, adding up what a loop held since the commit
  // would have drifted
  start = cycle;
  drift = 0.0;
  drift_scan = 0.0;
  blocks = 0;
  while (irq !== 1'b1 && cycle - start < 2 * (dwell + ReviewEyeBurst) + 2000) begin
    @(negedge clk);
    blocks++;
    offset = ramp_per_block * blocks < error_ppm ? ramp_per_block * blocks : error_ppm;
    tx_ppm = ppm + direction * offset;
    hrx_tb_set("ppm_live", tx_ppm);
    if (blocks <= dwell) drift += (tx_ppm - held_ppm) * SYMBOLS * 1.0e-6;
    drift_scan += (tx_ppm - held_ppm) * SYMBOLS * 1.0e-6;
  end

  done_cycle = cycle;
  apb_read(AddrIrqStatus, value);
  check(value[MonIrqEyeDone], "eye_long_dwell_done", $sformatf(
        "IRQ_STATUS 0x%08h after %0d cycles", value, cycle - start));
  apb_write(AddrIrqStatus, 32'h1 << MonIrqEyeDone);
  apb_read(MonAddrEyeCount, value);
  check(longint'(value) == dwell * SYMBOLS, "eye_long_dwell_count", $sformatf(
        "EYE_COUNT %0d, dwell %0d blocks of %0d symbols", value, dwell, SYMBOLS));
  note($sformatf(
       "held at %0.2f ppm against the transmitter's %0.2f to %0.2f ppm, the loop would have drifted %0.3f UI over the dwell and %0.3f UI over the scan's %0d blocks",
       held_ppm, ppm, tx_ppm, drift, drift_scan, blocks));
  apb_read(AddrStatus, value);
  check(value[0] && value[11:8] == 4'(HRX_SEQ_LOCKED), "eye_long_dwell_locked", $sformatf(
        "STATUS 0x%08h after the scan", value));
  note($sformatf("%0.0f bit errors during the scan at PI offset %0d",
                 hrx_sb_stat("errors") - errors_before, ReviewEyePiOffset));

  // The lock monitor sees every window again, so a slip during the scan would
  // bring errors and a fall of pcs_valid within LockFailWindows + 1 windows
  apb_write(MonAddrEyeCtrl, 32'h0);
  mon_commit();
  run_data((LockFailWindows + 1) << lock_window_default(), "eye_long_dwell_after");
  review_gaps_on = 1'b0;
  @(negedge clk);
  #2;
  check(hrx_sb_stat("slips") == slips_before && hrx_sb_stat("unaligned") == unaligned_before &&
        review_gap_moves == 0 && review_gaps_compared == review_run_first.size(),
        "eye_long_dwell_stream", $sformatf(
        "%0.0f slipped symbols, %0.0f unaligned blocks, %0d of %0d gaps compared moved the stream",
        hrx_sb_stat("slips") - slips_before, hrx_sb_stat("unaligned") - unaligned_before,
        review_gap_moves, review_gaps_compared));

  // Each burst holds back one run of blocks, from the first one sampled at the
  // offset until its slew back and the hold span after it: at least the burst
  // and the hold span, and at most ReviewSlewBack blocks more. The runs come
  // between the COMMIT and the scan's end, and pcs_valid is high otherwise.
  eye_schedule(int'(dwell), ReviewEyeBurst, scan_cycles, bursts);
  short_runs = 0;
  long_runs = 0;
  late_runs = 0;
  runs_text = "";
  foreach (review_run_first[r]) begin
    int length;
    int burst_blocks;
    // The last burst takes what is left of the dwell
    burst_blocks = r == bursts - 1 ? int'(dwell) - (bursts - 1) * ReviewEyeBurst : ReviewEyeBurst;
    run_least = burst_blocks + ReviewHoldBack + 1;
    run_most = burst_blocks + ReviewSlewBack + ReviewHoldBack;
    length = int'(review_run_last[r] - review_run_first[r] + 1);
    if ((length < run_least || length > run_most) && runs_text == "")
      runs_text = $sformatf(", run %0d from cycle %0d lasted %0d cycles", r, review_run_first[r],
                            length);
    if (length < run_least) short_runs++;
    if (length > run_most) long_runs++;
    if (review_run_first[r] < commit_cycle + HRX_LANE_LAT ||
        review_run_last[r] > done_cycle + HRX_LANE_LAT)
      late_runs++;
  end
  check(review_run_first.size() == bursts && short_runs == 0 && long_runs == 0 && late_runs == 0 &&
        pcs_valid === 1'b1, "eye_long_dwell_valid", $sformatf(
        {"%0d runs of pcs_valid low for %0d bursts, %0d shorter than their burst and the hold ",
         "span, %0d longer than that and the slew back, %0d outside the scan, pcs_valid %b at ",
         "the end%s"}, review_run_first.size(), bursts, short_runs, long_runs, late_runs,
        pcs_valid, runs_text));
  apb_read(AddrStatus, value);
  check(value[0] && value[11:8] == 4'(HRX_SEQ_LOCKED), "eye_long_dwell_still_locked", $sformatf(
        "STATUS 0x%08h after %0d cycles of data", value,
        (LockFailWindows + 1) << lock_window_default()));
  $display("RESULT eye_long_dwell dwell_blocks=%0d blocks_to_one_ui=%0d open_loop_drift_ui=%0.3f scan_drift_ui=%0.3f held_error_ppm=%0.2f",
           dwell, blocks_to_ui, drift, drift_scan, tx_ppm - held_ppm);
endtask

`HRX_TB_TEST(hist_after_reset)
`HRX_TB_TEST(eye_long_dwell)
