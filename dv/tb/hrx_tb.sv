// Closed-loop testbench of the Hamina-RX lane
`timescale 1ns / 1ps

module hrx_tb
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int ADC_SLICES = 48,
    parameter int MLSE_BLOCK = 24,
    parameter int ACS_PER_STAGE = 1
);

  localparam int MaxSymbols = 144;
  localparam int SampleBits = 7 * MaxSymbols;
  localparam int ClockHalf = 5;

  // Register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrBuild = 12'h004;
  localparam logic [11:0] AddrCommit = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h00C;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrIrqSet = 12'h018;
  localparam logic [11:0] AddrMode = 12'h040;
  localparam logic [11:0] AddrDetect = 12'h044;
  localparam logic [11:0] AddrLaneCtrl = 12'h048;
  localparam logic [11:0] AddrFfeMain = 12'h04C;
  localparam logic [11:0] AddrFfePre1 = 12'h050;
  localparam logic [11:0] AddrCdrKp = 12'h054;
  localparam logic [11:0] AddrCdrKi = 12'h058;
  localparam logic [11:0] AddrAdaptCtrl = 12'h064;
  localparam logic [11:0] AddrSeqSd = 12'h06C;
  localparam logic [11:0] AddrSeqFreq = 12'h070;
  localparam logic [11:0] AddrSeqPhase = 12'h074;
  localparam logic [11:0] AddrSeqAdapt = 12'h078;
  localparam logic [11:0] AddrSeqWatchdog = 12'h07C;
  localparam logic [11:0] AddrLockCtrl = 12'h080;
  localparam logic [11:0] AddrLockLimit = 12'h084;
  localparam logic [31:0] LockCtrlMarginMask = 32'h0F00_0000;
  localparam logic [3:0] LockMarginReset = 4'd5;
  localparam int BlockScale = 144 / SYMBOLS;
  localparam int GainShift = $clog2(BlockScale + 1) - 1;
  localparam logic [11:0] AddrTsCtrl = 12'h088;
  localparam logic [11:0] AddrFfeTap = 12'h100;
  localparam logic [11:0] AddrTsCapture = 12'h200;
  localparam logic [11:0] AddrUiCountLo = 12'h204;
  localparam logic [11:0] AddrUiCountHi = 12'h208;
  localparam logic [11:0] AddrPiPhase = 12'h20C;
  localparam logic [11:0] AddrLatencyUi = 12'h210;
  localparam logic [11:0] AddrCdrFreq = 12'h220;
  localparam logic [11:0] AddrCdrPpm = 12'h224;
  localparam logic [11:0] AddrPiCode = 12'h228;
  localparam logic [11:0] AddrFfeTapLive = 12'h300;

  localparam int IrqLock = 0;
  localparam int IrqLol = 1;
  localparam int IrqLos = 2;
  localparam int IrqTimeout = 3;
  localparam int IrqCommitDone = 4;
  localparam int IrqTsDone = 5;

  // DPI-C model, scoreboard and measurements
  import "DPI-C" function void hrx_tb_init(
    int symbols,
    int slices,
    int seed
  );
  import "DPI-C" function int hrx_tb_load_channel(
    string path,
    int slow
  );
  import "DPI-C" function void hrx_tb_set(
    string name,
    real   value
  );
  import "DPI-C" function real hrx_tb_ppm();
  import "DPI-C" function real hrx_tb_snr_db();
  import "DPI-C" function real hrx_tb_slice_offset(int slice);
  import "DPI-C" function string hrx_tb_channel_name();
  import "DPI-C" function int hrx_tb_prepare_taps(
    string path,
    int mode,
    int main_position
  );
  import "DPI-C" function int hrx_tb_tap(int index);
  import "DPI-C" function void hrx_tb_segment(
    int mode,
    int gray,
    int precode,
    int prbs
  );
  import "DPI-C" function void hrx_tb_trim(
    int slice,
    int offset,
    int gain,
    int skew
  );
  import "DPI-C" function void hrx_tb_controls(
    longint cycle,
    int pi,
    int rate
  );
  import "DPI-C" function void hrx_tb_block(
    longint cycle,
    output bit [SampleBits-1:0] samples
  );
  import "DPI-C" function void hrx_sb_bank(
    int slot,
    int mode,
    int gray,
    int precode,
    int main_position
  );
  import "DPI-C" function void hrx_sb_restart_bank(
    int mode,
    int gray,
    int precode,
    int main_position
  );
  import "DPI-C" function void hrx_sb_unalign();
  import "DPI-C" function int hrx_sb_block(
    longint cycle,
    int valid,
    int marker,
    input bit [2*MaxSymbols-1:0] data,
    input bit [MaxSymbols-1:0] low
  );
  import "DPI-C" function real hrx_sb_stat(string name);
  import "DPI-C" function void hrx_sb_clear();
  import "DPI-C" function void hrx_sb_report();
  import "DPI-C" function void hrx_ph_block(longint cycle);
  import "DPI-C" function void hrx_ph_clear();
  import "DPI-C" function real hrx_tb_block_phase(longint cycle);
  import "DPI-C" function real hrx_ph_result(string name);
  import "DPI-C" function void hrx_ts_origin(longint cycle);
  import "DPI-C" function real hrx_ts_truth(
    longint cycle,
    int position
  );
  import "DPI-C" function int hrx_tb_block_pi(longint cycle);
  import "DPI-C" function int hrx_tb_block_rate(longint cycle);
  import "DPI-C" function void hrx_tb_ffe_tap(
    int index,
    int value
  );
  import "DPI-C" function real hrx_tb_ffe_level_mean(
    int level,
    real phase
  );
  import "DPI-C" function real hrx_tb_ffe_level_sigma(
    int level,
    real phase
  );
  import "DPI-C" function real hrx_tb_ffe_snr_db(real phase);
  import "DPI-C" function void hrx_tb_snr_phase_clear();
  import "DPI-C" function void hrx_tb_snr_phase_add(real phase);
  import "DPI-C" function real hrx_tb_ffe_snr_mix_db(int blocks);
  import "DPI-C" function real hrx_tb_snr_phase_rms(int blocks);
  import "DPI-C" function void hrx_tb_eye_threshold(
    int index,
    int value
  );
  import "DPI-C" function real hrx_tb_eye_fraction(
    int lvl_offset,
    real phase
  );
  import "DPI-C" function void hrx_tb_eye_target(
    int index,
    int value
  );
  import "DPI-C" function real hrx_tb_large_fraction(
    int  magnitude,
    real phase
  );
  import "DPI-C" function real hrx_tb_eye_chain_fraction(
    int  lvl_offset,
    real phase
  );
  import "DPI-C" function int hrx_tb_assert_errors();
  import "DPI-C" function void hrx_tb_exit(int code);

  // DUT ports
  logic clk;
  logic rst_n;
  logic presetn;
  logic test_mode;
  hrx_sample_t [SYMBOLS-1:0] adc_sample;
  logic adc_valid;
  logic sigdet_async;
  hrx_pi_t pi_code;
  logic adc_rate;
  hrx_trim_code_t [ADC_SLICES-1:0] trim_offset;
  hrx_trim_code_t [ADC_SLICES-1:0] trim_gain;
  hrx_trim_code_t [ADC_SLICES-1:0] trim_skew;
  logic [2*SYMBOLS-1:0] pcs_data;
  logic [SYMBOLS-1:0] pcs_lowconf;
  logic pcs_marker;
  logic pcs_valid;
  logic [HRX_APB_AW-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [HRX_APB_DW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [HRX_APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  hrx_top #(
      .SYMBOLS(SYMBOLS),
      .ADC_SLICES(ADC_SLICES),
      .MLSE_BLOCK(MLSE_BLOCK),
      .ACS_PER_STAGE(ACS_PER_STAGE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .presetn(presetn),
      .test_mode(test_mode),
      .adc_sample(adc_sample),
      .adc_valid(adc_valid),
      .sigdet_async(sigdet_async),
      .pi_code(pi_code),
      .adc_rate(adc_rate),
      .trim_offset(trim_offset),
      .trim_gain(trim_gain),
      .trim_skew(trim_skew),
      .pcs_data(pcs_data),
      .pcs_lowconf(pcs_lowconf),
      .pcs_marker(pcs_marker),
      .pcs_valid(pcs_valid),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // Noise of 0.25 LSB rms on the clean channel, whose signal power at the
  // cursor is 1331.2 LSB^2
  localparam real CleanSnrDb = 43.28;

  // Settings from plusargs
  string test_name;
  string channel_name;
  int seed;
  int tx_mode;
  int to_mode;
  int detect;
  int main_position;
  int main_tap_alone;
  real adc_offset;
  int precode;
  int gray;
  int prbs;
  int data_cycles;
  int relocks;
  int seeds;
  longint watchdog_cycles;
  real ppm;
  real snr_db;
  real sj_uipp;
  real sj_mhz;
  real rj_ui;
  int cdr_kp;
  int cdr_ki;
  int fast_timers;
  int verbose;
  int adapt_ctrl;

  // Testbench state
  longint cycle;
  int passed;
  int failed;
  bit scoreboard_on;
  bit phase_on;
  bit idle_check_on;
  longint origin_cycle;
  longint apb_done_cycle;
  longint commit_write_cycle;
  longint sigdet_cycle;
  longint pcs_rise_cycle;
  longint pcs_fall_cycle;
  longint irq_rise_cycle;
  longint marker_cycle;
  int marker_count;
  int pcs_falls;
  int block_errors;
  bit pcs_valid_last;
  bit irq_last;
  // Noise change ahead of the block of a given cycle
  longint noise_change_cycle = -1;
  real noise_change_db;

  // Clock and cycle count
  initial clk = 1'b0;
  always #(ClockHalf) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ADC model, scoreboard and monitors at the falling edge, where every DUT
  // output of the cycle is settled
  bit [  SampleBits-1:0] block_bits;
  bit [2*MaxSymbols-1:0] data_bits;
  bit [  MaxSymbols-1:0] low_bits;

  always @(negedge clk) begin
    for (int s = 0; s < ADC_SLICES; s++) begin
      hrx_tb_trim(s, int'(trim_offset[s]), int'(trim_gain[s]), int'(trim_skew[s]));
    end
    hrx_tb_controls(cycle, int'(pi_code), int'(adc_rate));
    if (cycle == noise_change_cycle) hrx_tb_set("snr_db", noise_change_db);
    hrx_tb_block(cycle, block_bits);
    for (int i = 0; i < SYMBOLS; i++) adc_sample[i] = block_bits[7*i+:7];
    if (cycle == origin_cycle) hrx_ts_origin(cycle);
    if (phase_on) hrx_ph_block(cycle);

    data_bits = '0;
    low_bits = '0;
    data_bits[2*SYMBOLS-1:0] = pcs_data;
    low_bits[SYMBOLS-1:0] = pcs_lowconf;
    if (scoreboard_on || (idle_check_on && !pcs_valid)) begin
      block_errors = hrx_sb_block(cycle, int'(pcs_valid & scoreboard_on), int'(pcs_marker),
                                  data_bits, low_bits);
    end
    if (pcs_valid && pcs_marker) begin
      marker_cycle = cycle;
      marker_count++;
    end
    if (pcs_valid && !pcs_valid_last) pcs_rise_cycle = cycle;
    if (!pcs_valid && pcs_valid_last) begin
      pcs_fall_cycle = cycle;
      pcs_falls++;
    end
    if (irq && !irq_last) irq_rise_cycle = cycle;
    pcs_valid_last = pcs_valid;
    irq_last = irq;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle == watchdog_cycles) begin
      $display("FAIL watchdog: test %s still running after %0d cycles", test_name, cycle);
      failed++;
      finish_test();
    end
  end

  // Results
  function automatic void check(input bit ok, input string name, input string detail);
    if (ok) begin
      passed++;
      $display("PASS %s: %s", name, detail);
    end else begin
      failed++;
      $display("FAIL %s: %s (cycle %0d)", name, detail, cycle);
    end
  endfunction

  function automatic void note(input string detail);
    $display("NOTE %s", detail);
  endfunction

  function automatic void finish_test();
    int assertion_errors;
    assertion_errors = hrx_tb_assert_errors();
    if (assertion_errors > 0) begin
      $display("FAIL assertions: %0d assertion failures reported", assertion_errors);
      failed += assertion_errors;
    end
    hrx_sb_report();
    if (passed == 0 && failed == 0) begin
      $display("FAIL empty: the test checked nothing");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    hrx_tb_exit(failed == 0 ? 0 : 1);
  endfunction

  // Test selection. Every test, and every file of tests with its own
  // dispatcher, waits in a process of its own until power-up is done.
  bit test_start = 1'b0;
  bit test_listed[string];
  int test_groups = 0;
  int test_groups_declined = 0;

`define HRX_TB_TEST(name) \
  initial begin \
    test_listed[`"name`"] = 1'b1; \
    wait (test_start); \
    if (test_name == `"name`") begin \
      test_``name(); \
      ppm_readout_final(); \
      finish_test(); \
    end \
  end

`define HRX_TB_GROUP(group) \
  initial begin \
    bit found; \
    test_groups++; \
    wait (test_start); \
    if (!test_listed.exists(test_name)) begin \
      run_``group``_test(test_name, found); \
      if (found) begin \
        ppm_readout_final(); \
        finish_test(); \
      end \
      test_groups_declined++; \
    end \
  end

  `include "hrx_tb_apb.svh"
  `include "hrx_tb_lane.svh"
  `include "hrx_tb_tests_mlse.svh"
  `include "hrx_tb_tests_adapt.svh"
  `include "hrx_tb_tests_mon.svh"
  `include "hrx_tb_tests_nrz.svh"
  `include "hrx_tb_tests_long.svh"
  `include "hrx_tb_tests_reach.svh"
  `include "hrx_tb_tests.svh"
  `include "hrx_tb_tests_review.svh"
  `include "hrx_tb_tests_soak.svh"
  `include "hrx_tb_tests_phase.svh"
  `include "hrx_tb_tests_relock.svh"
  `include "hrx_tb_tests_freq.svh"
  `include "hrx_tb_tests_zone.svh"
  `include "hrx_tb_tests_detect.svh"
  `include "hrx_tb_tests_lock.svh"
  `include "hrx_tb_tests_margin.svh"
  `include "hrx_tb_tests_loop.svh"
  `include "hrx_tb_tests_tiadc.svh"
  `include "hrx_tb_tests_lol.svh"

  // Plusargs and test selection
  function automatic int mode_code(input string name);
    if (name == "pam4_53g") return int'(HRX_MODE_PAM4_53G);
    if (name == "pam4_26g") return int'(HRX_MODE_PAM4_26G);
    if (name == "nrz_26g") return int'(HRX_MODE_NRZ_26G);
    $display("FAIL setup: unknown mode %s", name);
    return -1;
  endfunction

  function automatic int detect_code(input string name);
    if (name == "slicer") return int'(HRX_DETECT_SLICER);
    if (name == "dfe1") return int'(HRX_DETECT_DFE1);
    if (name == "mlse") return int'(HRX_DETECT_MLSE);
    $display("FAIL setup: unknown detector %s", name);
    return -1;
  endfunction

  initial begin
    string text;
    real   text_real;
    real   mismatch;
    real   skew_ui;
    test_mode = 1'b0;
    rst_n = 1'b1;
    presetn = 1'b1;
    adc_valid = 1'b0;
    sigdet_async = 1'b0;
    adc_sample = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cycle = 0;
    origin_cycle = -1;
    sigdet_cycle = -1;
    pcs_rise_cycle = -1;
    pcs_fall_cycle = -1;
    irq_rise_cycle = -1;
    marker_cycle = -1;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "top_acquire";
    // eye_pcs and tiadc_offset run on the clean channel at 0.25 LSB of noise
    if (!$value$plusargs("CHANNEL=%s", channel_name))
      channel_name = test_name == "eye_pcs" || test_name == "tiadc_offset" ? "clean" : "mid";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MODE=%s", text)) text = "pam4_53g";
    tx_mode = mode_code(text);
    if (!$value$plusargs("FROM=%s", text)) text = "";
    if (text != "") tx_mode = mode_code(text);
    if (!$value$plusargs("TO=%s", text)) text = "nrz_26g";
    to_mode = mode_code(text);
    if (!$value$plusargs("DETECT=%s", text)) text = "dfe1";
    detect = detect_code(text);
    if (!$value$plusargs("MAIN=%d", main_position)) main_position = 4;
    // MAIN_TAP with neither PRE1 nor FFE_TAPS writes FFE_MAIN alone
    if (!$value$plusargs("MAIN_TAP=%d", main_tap_alone) || $test$plusargs("PRE1=") ||
        $test$plusargs("FFE_TAPS="))
      main_tap_alone = -1;
    if (!$value$plusargs("PRECODE=%d", precode)) precode = 0;
    if (!$value$plusargs("GRAY=%d", gray)) gray = 1;
    if (!$value$plusargs("PRBS=%d", prbs)) prbs = 0;
    if (!$value$plusargs("DATA_CYCLES=%d", data_cycles)) data_cycles = 600;
    if (!$value$plusargs("RELOCKS=%d", relocks)) relocks = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) begin
      watchdog_cycles = test_name == "ts_relock" ? 60000 + 36000 * longint'(relocks + 1) : 60000;
      // Smaller builds run the same climb in UI over more, shorter blocks
      watchdog_cycles = watchdog_cycles * BlockScale;
    end
    if (!$value$plusargs("PPM=%f", ppm)) begin
      ppm = test_name == "top_acquire" || test_name == "top_sj" ? 200.0 : 100.0;
      // The start phase of false_zone holds only without an offset to move it
      if (test_name == "false_zone" || test_name == "eye_pcs") ppm = 0.0;
    end
    if (!$value$plusargs("SNR=%f", snr_db))
      snr_db = test_name == "eye_pcs" || test_name == "tiadc_offset" ? CleanSnrDb : 30.0;
    if (!$value$plusargs("SJ_UIPP=%f", sj_uipp)) sj_uipp = test_name == "top_sj" ? 0.2 : 0.0;
    if (!$value$plusargs("SJ_MHZ=%f", sj_mhz)) sj_mhz = 2.0;
    if (!$value$plusargs("RJ_UI=%f", rj_ui)) rj_ui = 0.0;
    if (!$value$plusargs("SKEW_UI=%f", skew_ui)) skew_ui = 0.0;
    if (!$value$plusargs("CDR_KP=%d", cdr_kp)) cdr_kp = -1;
    if (!$value$plusargs("CDR_KI=%d", cdr_ki)) cdr_ki = -1;
    if (!$value$plusargs("FAST_TIMERS=%d", fast_timers)) fast_timers = 0;
    if (!$value$plusargs("VERBOSE=%d", verbose)) verbose = 0;
    if (!$value$plusargs("ADAPT_CTRL=%h", adapt_ctrl)) adapt_ctrl = -1;
    if (tx_mode < 0 || to_mode < 0 || detect < 0) begin
      failed++;
      finish_test();
    end

    hrx_tb_init(SYMBOLS, ADC_SLICES, seed);
    // A missing channel file fails the test, so a run from the wrong folder
    // cannot pass on some other pulse
    if (hrx_tb_load_channel({"dv/tests/cases/channel/", channel_name, ".txt"}, 0) == 0) begin
      note($sformatf("channel file of %s not found (run from the repository root)", channel_name));
      failed++;
      finish_test();
    end else if (hrx_tb_load_channel(
            {"dv/tests/cases/channel/", channel_name, "_26g.txt"}, 1
        ) == 0) begin
      note($sformatf("channel %s has no 26.5625 GBd file, the slow pulse is derived", channel_name
           ));
    end
    hrx_tb_set("ppm", ppm);
    hrx_tb_set("snr_db", snr_db);
    hrx_tb_set("sj_uipp", sj_uipp);
    hrx_tb_set("sj_mhz", sj_mhz);
    hrx_tb_set("rj_ui", rj_ui);
    if (!$value$plusargs("MISMATCH=%f", mismatch)) mismatch = 1.0;
    // ADC_OFFSET (LSB) is common to every slice, on top of its own offset
    if (!$value$plusargs("ADC_OFFSET=%f", adc_offset))
      adc_offset = test_name == "tiadc_offset" ? -2.0 : 0.0;
    hrx_tb_set("offset_common", adc_offset);
    hrx_tb_set("offset_spread", 1.5 * mismatch);
    hrx_tb_set("gain_spread", 0.02 * mismatch);
    hrx_tb_set("skew_spread", skew_ui);
    hrx_tb_set("mismatch", 1.0);
    if ($value$plusargs("PI_SIGN=%f", text_real)) hrx_tb_set("pi_sign", text_real);
    hrx_tb_segment(tx_mode, gray, precode, prbs);
    // ADC_SNR gives the SNR at the ADC, quantization included, in place of SNR
    if ($value$plusargs("ADC_SNR=%f", text_real)) begin
      hrx_tb_set("adc_snr_db", text_real);
      snr_db = hrx_tb_snr_db();
    end
    note($sformatf(
         "test %s seed %0d channel %s mode %0d ppm %0.1f snr %0.2f dB symbols %0d",
         test_name,
         seed,
         hrx_tb_channel_name(),
         tx_mode,
         ppm,
         snr_db,
         SYMBOLS
         ));

    // Both pins fall before the first clock edge, as at power-up
    #1;
    rst_n   = 1'b0;
    presetn = 1'b0;
    run_test();
    finish_test();
  end

endmodule
