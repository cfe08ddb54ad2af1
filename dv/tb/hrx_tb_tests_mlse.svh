// Top-level tests of the mlse area, selected by +TEST=

localparam int TargetsKey = 99;
localparam logic [31:0] AdaptCtrlDefault = 32'h0000_303B;
localparam logic [31:0] AdaptLevelsOff = 32'h0000_0028;
localparam logic [11:0] AddrLvlTarget = 12'h180;

// BER near 1e-4 on the long channel, from the reference model's detection
// figures (model_report.txt): at 19.0 dB dfe1 2.9e-4 and mlse 7.3e-5
localparam real ShortSnrDb = 19.0;
localparam real ShortRatio = 2.0;
localparam int ShortMinErrors = 10;
localparam longint ShortBits = 200000;
localparam real BerLevel = 1e-4;
localparam longint BerSymbols = 2000000;

int trellis_taps[24];
int trellis_targets[16];

// pam4_26g takes the design for its own symbol rate. TRELLIS_53G=1 keeps the
// 53.125 GBd design there, which moves the long channel's lock point to
// about +0.34 UI and is outside what the interface covers.
function automatic string trellis_file();
  string rate;
  int keep_fast;
  if (!$value$plusargs("TRELLIS_53G=%d", keep_fast)) keep_fast = 0;
  rate = tx_mode == int'(HRX_MODE_PAM4_26G) && keep_fast == 0 ? "_26g" : "";
  return {"dv/tests/cases/mlse/", channel_name, rate, "_trellis_taps.txt"};
endfunction

// Detection tests run on the long channel unless CHANNEL is given
task automatic use_long_channel();
  if ($test$plusargs("CHANNEL=")) return;
  if (!load_long_channel()) begin
    check(1'b0, "setup", "long channel files not found (run from the repository root)");
  end
endtask

// Trellis taps and the targets they settle on, from the model's file
function automatic bit load_trellis();
  if (hrx_tb_prepare_taps(trellis_file(), tx_mode, TargetsKey) == 0) return 1'b0;
  for (int i = 0; i < 16; i++) trellis_targets[i] = hrx_tb_tap(i);
  if (hrx_tb_prepare_taps(trellis_file(), tx_mode, main_position) == 0) return 1'b0;
  for (int j = 0; j < 24; j++) trellis_taps[j] = hrx_tb_tap(j);
  return 1'b1;
endfunction

// Bring-up for a partial-response FFE. The targets go in with level
// adaptation off, because only then does a commit without a restart reload
// them, and we commit once more in that state in case ADAPT_CTRL was given.
// A last commit brings the trellis taps and adaptation back on.
task automatic trellis_bring_up(input int detector, output bit ok);
  logic [31:0] adapt;
  ok = load_trellis();
  check(ok, "trellis_setup", {"taps and targets from ", trellis_file()});
  if (!ok) return;
  adapt = adapt_ctrl >= 0 ? 32'(adapt_ctrl) : AdaptCtrlDefault;

  for (int i = 0; i < 16; i++) begin
    apb_write(AddrLvlTarget + 12'(4 * i), 32'(trellis_targets[i]) & 32'h3FF);
  end
  apb_write(AddrAdaptCtrl, adapt & ~AdaptLevelsOff);
  bring_up(tx_mode, detector, main_position, precode);
  if (adapt_ctrl >= 0) apb_write(AddrAdaptCtrl, adapt & ~AdaptLevelsOff);
  apb_write(AddrCommit, 32'h1);

  for (int j = 0; j < 24; j++) begin
    if (j != main_position && j != main_position - 1) begin
      apb_write(AddrFfeTap + 12'(4 * j), 32'(trellis_taps[j]) & 32'h1FF);
    end
  end
  apb_write(AddrFfeMain, {7'h0, 9'(trellis_taps[main_position]), 11'h0, 5'(main_position)});
  apb_write(AddrFfePre1,
            main_position > 0 ? (32'(trellis_taps[main_position-1]) & 32'h1FF) : 32'h0);
  apb_write(AddrAdaptCtrl, adapt);
  apb_write(AddrCommit, 32'h1);
  for (int j = 0; j < 24; j++) programmed_taps[j] = trellis_taps[j];
  wait_cycles(3 * HRX_LANE_LAT);
endtask

task automatic trellis_acquire(input int detector, input string name, output bit locked);
  longint lock_cycle;
  trellis_bring_up(detector, locked);
  if (!locked) return;
  scoreboard_on = 1'b1;
  signal_on();
  wait_lock(int'(watchdog_cycles), locked, lock_cycle);
  check(locked, {name, "_lock"}, $sformatf(
        "lock after %0d cycles from signal detect on %s at %0.1f dB, data phase %0.3f UI",
        lock_cycle - sigdet_cycle,
        channel_name,
        snr_db,
        hrx_tb_block_phase(
            cycle - 1
        )
        ));
endtask

function automatic string detect_name(input int detector);
  case (detector)
    int'(HRX_DETECT_SLICER): return "slicer";
    int'(HRX_DETECT_DFE1): return "dfe1";
    int'(HRX_DETECT_MLSE): return "mlse";
    default: return "unknown";
  endcase
endfunction

// DETECT by commit, returning once the new epoch fills the PCS port
task automatic commit_detect_setting(input int detector);
  apb_write(AddrDetect, 32'(detector));
  apb_write(AddrCommit, 32'h1);
  wait_cycles(HRX_LANE_LAT + 8);
  rx_detect = detector;
endtask

// The margin check off for a BER measurement. The reset limit drops a lock
// once more than about 3.5e-5 of the PAM4 decisions are wrong, and these
// tests hold the lane at 1e-4 and above, so they clear LOCK_CTRL.margin
// before raising the noise.
task automatic margin_check_off();
  logic [31:0] lock_ctrl;
  apb_read(AddrLockCtrl, lock_ctrl);
  apb_write(AddrLockCtrl, lock_ctrl & ~LockCtrlMarginMask);
  apb_write(AddrCommit, 32'h1);
  wait_cycles(HRX_LANE_LAT + 8);
endtask

// Bit errors and bits over a stretch of blocks at the PCS port
task automatic count_errors(input longint blocks, output real errors, output real bits,
                            output int falls);
  real errors_before;
  real bits_before;
  int  falls_before;
  errors_before = hrx_sb_stat("errors");
  bits_before   = hrx_sb_stat("bits");
  falls_before  = pcs_falls;
  wait_cycles(int'(blocks));
  errors = hrx_sb_stat("errors") - errors_before;
  bits   = hrx_sb_stat("bits") - bits_before;
  falls  = pcs_falls - falls_before;
endtask

// Measures one detector at one SNR, after the loops and targets settle
task automatic ber_point(input int detector, input real snr, input longint bits_wanted,
                         output real errors, output real bits);
  int falls;
  hrx_tb_set("snr_db", snr);
  if (rx_detect != detector) commit_detect_setting(detector);
  wait_cycles(200 * BlockScale);
  count_errors((bits_wanted + 2 * SYMBOLS - 1) / (2 * SYMBOLS), errors, bits, falls);
  $display("RESULT ber_point detect=%s snr=%0.2f errors=%0.0f bits=%0.0f ber=%0.3e", detect_name(
           detector), snr, errors, bits, bits > 0 ? errors / bits : 0.0);
  check(falls == 0 && bits >= real'(bits_wanted) * 0.99, $sformatf(
        "ber_%s_%0.1f_valid", detect_name(detector), snr), $sformatf(
        "%0.0f bits checked, pcs_valid fell %0d times", bits, falls));
endtask

// dfe1 against mlse at one SNR near BER 1e-4, alternating in rounds so that
// both see the same adapted lane
task automatic test_detect_short();
  bit  locked;
  real snr;
  real errors;
  real bits;
  real total_errors[2];
  real total_bits  [2];
  use_long_channel();
  trellis_acquire(int'(HRX_DETECT_DFE1), "detect_short", locked);
  if (!locked) return;
  run_data(100, "detect_short_before");
  margin_check_off();
  if (!$value$plusargs("SNR=%f", snr)) snr = ShortSnrDb;
  total_errors = '{0.0, 0.0};
  total_bits   = '{0.0, 0.0};
  for (int round = 0; round < 2; round++) begin
    ber_point(int'(HRX_DETECT_DFE1), snr, ShortBits / 2, errors, bits);
    total_errors[0] += errors;
    total_bits[0] += bits;
    ber_point(int'(HRX_DETECT_MLSE), snr, ShortBits / 2, errors, bits);
    total_errors[1] += errors;
    total_bits[1] += bits;
  end
  $display("RESULT detect_short snr=%0.2f dfe1_errors=%0.0f mlse_errors=%0.0f bits=%0.0f", snr,
           total_errors[0], total_errors[1], total_bits[1]);
  check(total_errors[0] >= ShortMinErrors, "detect_short_dfe1_errors", $sformatf(
        "dfe1 made %0.0f bit errors in %0.0f bits, at least %0d needed to compare",
        total_errors[0],
        total_bits[0],
        ShortMinErrors
        ));
  check(total_errors[1] * ShortRatio < total_errors[0], "detect_short_mlse_better", $sformatf(
        "mlse %0.0f against dfe1 %0.0f bit errors, mlse must make fewer than 1/%0.1f of them",
        total_errors[1],
        total_errors[0],
        ShortRatio
        ));
  hrx_tb_set("snr_db", snr_db);
  commit_detect_setting(int'(HRX_DETECT_DFE1));
  wait_cycles(200 * BlockScale);
  run_data(200, "detect_short_after");
endtask

// SNR of one detector at BER 1e-4: 0.5 dB steps from a start point until
// two points bracket the level, then log-linear interpolation
task automatic ber_sweep(input int detector, input real start, output real at_level);
  real snr_point[$];
  real ber_value[$];
  real snr;
  real step;
  real errors;
  real bits;
  at_level = -1.0;
  snr = start;
  step = 0.5;
  for (int k = 0; k < 8; k++) begin
    ber_point(detector, snr, 2 * BerSymbols, errors, bits);
    snr_point.push_back(snr);
    ber_value.push_back(bits > 0 ? errors / bits : 1.0);
    if (k == 0) step = ber_value[0] >= BerLevel ? 0.5 : -0.5;
    if (k > 0 && ((ber_value[k-1] >= BerLevel) != (ber_value[k] >= BerLevel))) begin
      real high_snr;
      real low_snr;
      real high_ber;
      real low_ber;
      high_ber = ber_value[k-1] >= BerLevel ? ber_value[k-1] : ber_value[k];
      low_ber  = ber_value[k-1] >= BerLevel ? ber_value[k] : ber_value[k-1];
      high_snr = ber_value[k-1] >= BerLevel ? snr_point[k-1] : snr_point[k];
      low_snr  = ber_value[k-1] >= BerLevel ? snr_point[k] : snr_point[k-1];
      // A point with no error bounds the BER by one error
      if (low_ber <= 0.0) low_ber = 1.0 / (2.0 * BerSymbols);
      at_level = high_snr +
          (low_snr - high_snr) * ($ln(high_ber) - $ln(BerLevel)) / ($ln(high_ber) - $ln(low_ber));
      break;
    end
    snr += step;
  end
  if (at_level < 0) begin
    check(1'b0, $sformatf("detect_ber_%s_bracket", detect_name(detector)), $sformatf(
          "no two points bracket BER %0.0e from %0.1f dB", BerLevel, start));
  end else begin
    note($sformatf("%s reaches BER %0.0e at %0.2f dB", detect_name(detector), BerLevel, at_level));
  end
endtask

task automatic test_detect_ber();
  bit  locked;
  real start_dfe1;
  real start_mlse;
  real at_dfe1;
  real at_mlse;
  use_long_channel();
  if (!$value$plusargs("BER_START_DFE1=%f", start_dfe1)) start_dfe1 = 19.5;
  if (!$value$plusargs("BER_START_MLSE=%f", start_mlse)) start_mlse = 18.5;
  trellis_acquire(int'(HRX_DETECT_MLSE), "detect_ber", locked);
  if (!locked) return;
  run_data(100, "detect_ber_before");
  margin_check_off();
  ber_sweep(int'(HRX_DETECT_MLSE), start_mlse, at_mlse);
  ber_sweep(int'(HRX_DETECT_DFE1), start_dfe1, at_dfe1);
  if (at_mlse < 0 || at_dfe1 < 0) return;
  $display("RESULT detect_ber dfe1_snr=%0.2f mlse_snr=%0.2f gain_db=%0.2f symbols_per_point=%0d",
           at_dfe1, at_mlse, at_dfe1 - at_mlse, BerSymbols);
  check(at_dfe1 - at_mlse >= 1.0, "detect_ber_gain", $sformatf(
        "mlse reaches BER 1e-4 %0.2f dB below dfe1, at least 1.0 dB required", at_dfe1 - at_mlse));
endtask

// Held outer levels drive the trellis FFE output to full scale, and
// alternating extremes give the extreme branch targets. The held runs are
// kept to 10,000 symbols with random data between them, because without
// transitions the sampling phase drifts with the residual frequency error.
localparam int HeldSymbols = 10000;
localparam int AlternatingSymbols = 20000;
localparam int GapSymbols = 5000;
localparam int FullScaleBlocks = 10000;

task automatic test_mlse_fullscale();
  bit  locked;
  int  blocks;
  int  rounds;
  real errors;
  real bits;
  int  falls;
  real errors_before;
  real bits_before;
  int  falls_before;
  use_long_channel();
  trellis_acquire(int'(HRX_DETECT_MLSE), "mlse_fullscale", locked);
  if (!locked) return;
  run_data(100, "mlse_fullscale_before");
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  falls_before = pcs_falls;
  blocks = 0;
  rounds = 0;
  while (blocks < FullScaleBlocks) begin
    hrx_tb_set("hold_level", real'(HeldSymbols * 4 + 3));
    wait_cycles((HeldSymbols + GapSymbols) / SYMBOLS);
    hrx_tb_set("hold_level", real'(HeldSymbols * 4));
    wait_cycles((HeldSymbols + GapSymbols) / SYMBOLS);
    for (int i = 0; i < AlternatingSymbols; i++) hrx_tb_set("hold_level", real'(4 + 3 * (i % 2)));
    wait_cycles((AlternatingSymbols + GapSymbols) / SYMBOLS);
    blocks += (2 * HeldSymbols + AlternatingSymbols) / SYMBOLS;
    rounds++;
  end
  // The last pattern reaches the PCS port HRX_LANE_LAT cycles later
  wait_cycles(HRX_LANE_LAT + 4);
  errors = hrx_sb_stat("errors") - errors_before;
  bits   = hrx_sb_stat("bits") - bits_before;
  falls  = pcs_falls - falls_before;
  $display("RESULT mlse_fullscale rounds=%0d fullscale_blocks=%0d errors=%0.0f bits=%0.0f", rounds,
           blocks, errors, bits);
  check(errors == 0 && falls == 0 && bits > 0, "mlse_fullscale_data", $sformatf(
        "%0.0f bit errors in %0.0f bits over %0d blocks of held rails and alternating extremes, pcs_valid fell %0d times",
        errors,
        bits,
        blocks,
        falls
        ));
  run_data(300, "mlse_fullscale_after");
endtask

// DETECT dfe1 -> mlse -> dfe1 -> mlse -> dfe1 under traffic
task automatic test_detect_switch();
  bit locked;
  real offset;
  real alignments;
  real errors;
  real bits;
  int falls;
  int order[4];
  use_long_channel();
  trellis_acquire(int'(HRX_DETECT_DFE1), "detect_switch", locked);
  if (!locked) return;
  run_data(200, "detect_switch_before");
  offset = hrx_sb_stat("offset");
  alignments = hrx_sb_stat("alignments");
  order = '{
      int'(HRX_DETECT_MLSE),
      int'(HRX_DETECT_DFE1),
      int'(HRX_DETECT_MLSE),
      int'(HRX_DETECT_DFE1)
  };
  foreach (order[k]) begin
    string label;
    real errors_before;
    real bits_before;
    int falls_before;
    label = $sformatf("detect_switch_%0d_%s", k, detect_name(order[k]));
    errors_before = hrx_sb_stat("errors");
    bits_before = hrx_sb_stat("bits");
    falls_before = pcs_falls;
    // Counting starts before the commit, so the edge blocks are inside it
    commit_detect_setting(order[k]);
    wait_cycles(300);
    errors = hrx_sb_stat("errors") - errors_before;
    bits   = hrx_sb_stat("bits") - bits_before;
    falls  = pcs_falls - falls_before;
    check(errors == 0 && falls == 0 && bits > 0, label, $sformatf(
          "%0.0f bit errors in %0.0f bits across the epoch edge, pcs_valid fell %0d times",
          errors,
          bits,
          falls
          ));
    check(hrx_sb_stat("offset") == offset && hrx_sb_stat("alignments") == alignments, {
          label, "_alignment"}, $sformatf(
          "scoreboard offset %0.0f (was %0.0f), %0.0f alignments (was %0.0f)",
          hrx_sb_stat(
              "offset"
          ),
          offset,
          hrx_sb_stat(
              "alignments"
          ),
          alignments
          ));
  end
endtask

task automatic run_mlse_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "detect_short": test_detect_short();
    "detect_ber": test_detect_ber();
    "mlse_fullscale": test_mlse_fullscale();
    "detect_switch": test_detect_switch();
    default: found = 1'b0;
  endcase
endtask
