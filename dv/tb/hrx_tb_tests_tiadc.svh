// TI-ADC trim tests, dispatched by run_tiadc_test

localparam logic [11:0] TiadcAddrTrimLive = 12'h400;

// Blocks after lock before the trims are read, from the filed case
localparam int TiadcSettleBlocks = SYMBOLS >= 144 ? 12000 : 40000;

// A slice's trim may leave half of its offset plus 1.5 codes. On the RTL of
// 097f4df, which misses only the common part, the trims left at most 0.49 of
// each slice's difference from the mean plus one code (MISMATCH=2, the
// blocks above, both sizes), because at mu_tiadc 10 the loop's time
// constant is longer than the run. The one code is the integer part's floor.
localparam real TiadcLeftFraction = 0.5;
localparam real TiadcSlackCodes = 1.5;

// Every slice's offset trim against 4 codes per LSB of its ADC offset
task automatic test_tiadc_offset();
  bit locked;
  longint lock_symbols;
  logic [31:0] value;
  int trim;
  real expected;
  real error;
  real limit;
  real errors[ADC_SLICES];
  real error_sum;
  real mean;
  real worst;
  real spread;
  int misses;

  acquire(tx_mode, main_position, "tiadc_offset", locked, lock_symbols);
  if (!locked) return;
  run_data(TiadcSettleBlocks, "tiadc_offset");

  error_sum = 0.0;
  worst = 0.0;
  misses = 0;
  for (int s = 0; s < ADC_SLICES; s++) begin
    apb_read(TiadcAddrTrimLive + 12'(4 * s), value);
    trim = int'($signed(value[5:0]));
    expected = 4.0 * hrx_tb_slice_offset(s);
    error = real'(trim) - expected;
    errors[s] = error;
    error_sum += error;
    if ((error < 0 ? -error : error) > worst) worst = error < 0 ? -error : error;
    limit = TiadcLeftFraction * (expected < 0 ? -expected : expected) + TiadcSlackCodes;
    if ((error < 0 ? -error : error) > limit) misses++;
    note($sformatf("slice %0d offset %0.3f LSB trim %0d expected %0.2f error %0.2f limit %0.2f codes",
                   s, hrx_tb_slice_offset(s), trim, expected, error, limit));
  end
  // The per-slice part, with the slices' mean error taken out
  mean = error_sum / ADC_SLICES;
  spread = 0.0;
  for (int s = 0; s < ADC_SLICES; s++) begin
    if ((errors[s] - mean < 0 ? mean - errors[s] : errors[s] - mean) > spread) begin
      spread = errors[s] - mean < 0 ? mean - errors[s] : errors[s] - mean;
    end
  end
  $display(
      "RESULT tiadc_offset common_lsb=%0.3f mean_error=%0.2f worst_error=%0.2f spread=%0.2f misses=%0d",
      adc_offset, mean, worst, spread, misses);
  check(misses == 0, "tiadc_offset_trims", $sformatf(
        "%0d of %0d offset trims leave more than %0.2f of their slice's offset plus %0.1f codes %0d blocks after lock, mean error %0.2f codes, worst %0.2f",
        misses, ADC_SLICES, TiadcLeftFraction, TiadcSlackCodes, TiadcSettleBlocks, mean, worst));
endtask

task automatic run_tiadc_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "tiadc_offset": test_tiadc_offset();
    default: found = 1'b0;
  endcase
endtask

`HRX_TB_GROUP(tiadc)
