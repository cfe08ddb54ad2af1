// Lock criteria against the decision margin: noise raised on a locked lane,
// and good locks at the bottom of the SNR range

// The raised noise is given before the quantizer, like SNR. On the mid
// channel with dfe1 each mode's value gives a bit error rate of about 1e-3
// at the PCS port, which in the PAM4 modes the error check lets through.
localparam real MarginNoiseSnrDb[3] = '{18.0, 17.0, 10.5};
localparam real MarginNoiseBerLow = 3e-4;
localparam real MarginNoiseBerHigh = 3e-3;
localparam real MarginNoiseMinBits = 10000.0;
localparam real MarginLowAdcSnrDb = 25.0;
localparam int MarginLowHoldWindows = 128;

// Loss-of-lock bound of the interface's operating conditions, in cycles from
// the first bad input block to the first block with pcs_valid low
function automatic longint margin_fall_bound(input logic [31:0] lock_ctrl);
  return 6 + (longint'(lock_ctrl[11:8]) + 1) * (longint'(1) << lock_ctrl[3:0]);
endfunction

// Waits for the next rise of irq, with IRQ_STATUS cleared first and the
// given sources enabled. event_cycle is -1 when none came before the deadline.
task automatic margin_wait_irq(input logic [31:0] sources, input longint deadline,
                               output longint event_cycle, output logic [31:0] events);
  apb_write(AddrIrqStatus, 32'h7F);
  apb_write(AddrIrqEnable, sources);
  event_cycle = -1;
  events = '0;
  while (cycle < deadline) begin
    @(negedge clk);
    if (irq === 1'b1) begin
      event_cycle = cycle;
      break;
    end
  end
  if (event_cycle >= 0) apb_read(AddrIrqStatus, events);
endtask

task automatic test_lock_margin_noise();
  bit locked;
  longint lock_symbols;
  longint lock_cycle;
  longint first_block;
  longint fall_bound;
  longint deadline;
  longint fall_cycle;
  longint timeout_cycle;
  longint relock;
  real noisy_snr;
  real errors_before;
  real bits_before;
  real errors;
  real bits;
  real ber;
  int falls_before;
  logic [31:0] lock_ctrl;
  logic [31:0] status;
  logic [31:0] events;
  // A choice between two string literals comes out padded to the longer one
  string rose_word = "rose under the noise";
  string low_word = "low";

  if (!$value$plusargs("NOISE_SNR=%f", noisy_snr)) noisy_snr = MarginNoiseSnrDb[tx_mode];
  acquire(tx_mode, main_position, "lock_margin_noise", locked, lock_symbols);
  if (!locked) return;
  run_data(data_cycles, "lock_margin_noise_before");
  apb_read(AddrLockCtrl, lock_ctrl);
  fall_bound = margin_fall_bound(lock_ctrl);
  apb_write(AddrIrqStatus, 32'h7F);

  // Raise the noise
  falls_before = pcs_falls;
  first_block = cycle + 1;
  noise_change_db = noisy_snr;
  noise_change_cycle = first_block;
  deadline = first_block + fall_bound;
  wait_cycles(HRX_LANE_LAT + 1);
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  while (cycle < deadline && pcs_valid === 1'b1) @(negedge clk);
  // The edge monitor counts the fall at the same negedge
  #1;
  errors = hrx_sb_stat("errors") - errors_before;
  bits = hrx_sb_stat("bits") - bits_before;
  ber = bits > 0.0 ? errors / bits : 0.0;
  fall_cycle = pcs_falls > falls_before ? pcs_fall_cycle : -1;
  $display("RESULT lock_margin_noise snr=%0.2f errors=%0.0f bits=%0.0f ber=%0.3e fall_cycles=%0d bound_cycles=%0d",
           noisy_snr, errors, bits, ber, fall_cycle >= 0 ? fall_cycle - first_block : -1,
           fall_bound);

  // The stimulus is checked from the scoreboard, over the valid blocks
  // sampled under the raised noise
  check(bits >= MarginNoiseMinBits && ber >= MarginNoiseBerLow && ber <= MarginNoiseBerHigh,
        "lock_margin_noise_stimulus", $sformatf(
        "%0.0f bit errors in %0.0f bits (%0.2e) at %0.2f dB, wanted %0.0e to %0.0e over at least %0.0f bits",
        errors, bits, ber, noisy_snr, MarginNoiseBerLow, MarginNoiseBerHigh, MarginNoiseMinBits));
  check(fall_cycle >= 0 && fall_cycle <= deadline, "lock_margin_noise_fall", $sformatf(
        "pcs_valid %s, bound %0d cycles after the first noisy block",
        fall_cycle >= 0 ? $sformatf("fell %0d cycles after the first noisy block",
                                    fall_cycle - first_block) : "still high",
        fall_bound));
  apb_read(AddrStatus, status);
  apb_read(AddrIrqStatus, events);
  check(!status[0] && events[IrqLol], "lock_margin_noise_status", $sformatf(
        "STATUS 0x%08h and IRQ_STATUS 0x%02h %0d cycles after the first noisy block", status,
        events[6:0], cycle - first_block));
  if (fall_cycle < 0) begin
    check(1'b0, "lock_margin_noise_no_relock", "not reached, the lane kept its lock");
    check(1'b0, "lock_margin_noise_relock", "not reached, the lane kept its lock");
    noise_change_db = snr_db;
    noise_change_cycle = cycle + 1;
    return;
  end

  // The climb that follows must not lock while the noise stays high. It
  // ends in a timeout once DETECT has used up its windows.
  margin_wait_irq(32'h1 << IrqLock | 32'h1 << IrqTimeout,
                  fall_cycle + relock_bound() + (longint'(1) << lock_ctrl[3:0]),
                  timeout_cycle, events);
  check(timeout_cycle >= 0 && events[IrqTimeout] && !events[IrqLock] && pcs_valid !== 1'b1 &&
        pcs_rise_cycle < fall_cycle, "lock_margin_noise_no_relock", $sformatf(
        "%s, IRQ_STATUS 0x%02h, pcs_valid %s",
        timeout_cycle >= 0 ? $sformatf("climb ended %0d cycles after the fall",
                                       timeout_cycle - fall_cycle) :
            "no lock or timeout within the climb",
        events[6:0], pcs_rise_cycle > fall_cycle ? rose_word : low_word));

  // Back to the starting noise at the timeout. The climb after it has begun
  // a few cycles earlier, which the relock bound absorbs.
  if (timeout_cycle < 0) timeout_cycle = cycle;
  noise_change_db = snr_db;
  noise_change_cycle = cycle + 1;
  margin_wait_irq(32'h1 << IrqLock, timeout_cycle + relock_bound() + 2 * HRX_LANE_LAT,
                  lock_cycle, events);
  apb_write(AddrIrqEnable, 32'h1 << IrqLock);
  for (int i = 0; i < 8 && lock_cycle >= 0 && pcs_valid !== 1'b1; i++) @(negedge clk);
  #1;
  relock = lock_cycle >= 0 && pcs_valid === 1'b1 ? pcs_rise_cycle - timeout_cycle : -1;
  check(relock >= 0 && relock <= relock_bound(), "lock_margin_noise_relock", $sformatf(
        "pcs_valid %s after the timeout, bound %0d cycles",
        relock >= 0 ? $sformatf("back %0d cycles", relock) : "not back", relock_bound()));
  if (relock < 0) return;
  apb_write(AddrIrqStatus, 32'h1 << IrqLock);
  check_ppm_readout("lock_margin_noise_relock");
  run_data(data_cycles, "lock_margin_noise_after");

  // In nrz_26g the raised noise fails windows on the error check as well,
  // so the lock can be held through it only in the PAM4 modes.
  if (tx_mode == int'(HRX_MODE_NRZ_26G)) return;

  // Margin check off, then the same noise
  apb_write(AddrLockCtrl, lock_ctrl & ~LockCtrlMarginMask);
  apb_write(AddrCommit, 32'h1);
  wait_cycles(HRX_LANE_LAT + 8);
  apb_read(AddrLockCtrl, status);
  check(status == (lock_ctrl & ~LockCtrlMarginMask), "lock_margin_noise_off_readback", $sformatf(
        "LOCK_CTRL 0x%08h after writing 0x%08h", status, lock_ctrl & ~LockCtrlMarginMask));
  apb_write(AddrIrqStatus, 32'h7F);
  falls_before = pcs_falls;
  first_block = cycle + 1;
  noise_change_db = noisy_snr;
  noise_change_cycle = first_block;
  wait_cycles(HRX_LANE_LAT + 1);
  errors_before = hrx_sb_stat("errors");
  bits_before = hrx_sb_stat("bits");
  wait_cycles(int'(4 * fall_bound));
  errors = hrx_sb_stat("errors") - errors_before;
  bits = hrx_sb_stat("bits") - bits_before;
  ber = bits > 0.0 ? errors / bits : 0.0;
  $display("RESULT lock_margin_noise_off snr=%0.2f errors=%0.0f bits=%0.0f ber=%0.3e hold_cycles=%0d",
           noisy_snr, errors, bits, ber, 4 * fall_bound);
  check(bits >= MarginNoiseMinBits && ber >= MarginNoiseBerLow && ber <= MarginNoiseBerHigh,
        "lock_margin_noise_off_stimulus", $sformatf(
        "%0.0f bit errors in %0.0f bits (%0.2e) at %0.2f dB, wanted %0.0e to %0.0e over at least %0.0f bits",
        errors, bits, ber, noisy_snr, MarginNoiseBerLow, MarginNoiseBerHigh, MarginNoiseMinBits));
  apb_read(AddrStatus, status);
  apb_read(AddrIrqStatus, events);
  check(pcs_falls == falls_before && pcs_valid === 1'b1 && status[0] && !events[IrqLol],
        "lock_margin_noise_off_kept", $sformatf(
        "pcs_valid fell %0d times, STATUS 0x%08h and IRQ_STATUS 0x%02h over %0d noisy cycles",
        pcs_falls - falls_before, status, events[6:0], 4 * fall_bound));

  // Starting noise and reset limit again
  noise_change_db = snr_db;
  noise_change_cycle = cycle + 1;
  apb_write(AddrLockCtrl, lock_ctrl);
  apb_write(AddrCommit, 32'h1);
  wait_cycles(HRX_LANE_LAT + 8);
  run_data(data_cycles, "lock_margin_noise_off_after");
endtask

// A good lock at 25 dB at the ADC must lock on its first climb and hold,
// which the margin check must not disturb
task automatic test_lock_margin_low_snr();
  bit locked;
  longint lock_symbols;
  longint hold_cycles;
  logic [31:0] lock_ctrl;
  logic [31:0] status;
  logic [31:0] events;
  real given;

  if (!$value$plusargs("SNR=%f", given) && !$value$plusargs("ADC_SNR=%f", given)) begin
    hrx_tb_set("adc_snr_db", MarginLowAdcSnrDb);
    snr_db = hrx_tb_snr_db();
  end
  note($sformatf("noise before the quantizer at %0.2f dB", snr_db));
  acquire(tx_mode, main_position, "lock_margin_low_snr", locked, lock_symbols);
  $display("RESULT lock_margin_low_snr lock_ui=%0d climbs=%0d snr=%0.2f mode=%s channel=%s",
           locked ? lock_symbols : -1, nrz_climbs, snr_db, mode_name(tx_mode), channel_name);
  if (!locked) return;
  check_first_climb("lock_margin_low_snr_first_climb", lock_symbols);
  apb_read(AddrLockCtrl, lock_ctrl);
  hold_cycles = longint'(MarginLowHoldWindows) << lock_ctrl[3:0];
  if ($test$plusargs("DATA_CYCLES=")) hold_cycles = data_cycles;
  apb_write(AddrIrqStatus, 32'h7F);
  run_data(int'(hold_cycles), "lock_margin_low_snr_hold");
  apb_read(AddrStatus, status);
  apb_read(AddrIrqStatus, events);
  check(status[0] && !events[IrqLol], "lock_margin_low_snr_kept", $sformatf(
        "STATUS 0x%08h and IRQ_STATUS 0x%02h after a hold of %0d cycles", status, events[6:0],
        hold_cycles));
endtask

`HRX_TB_TEST(lock_margin_noise)
`HRX_TB_TEST(lock_margin_low_snr)
