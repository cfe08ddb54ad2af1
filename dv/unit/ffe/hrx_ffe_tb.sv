// Replays the reference model's hrx_ffe vectors and compares every output bit
module hrx_ffe_tb;
  import hrx_pkg::*;
  import hrx_unit_pkg::*;

  parameter int SYMBOLS = 144;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 2;
  localparam int MaxReports = 20;

  `include "dv/unit/common/hrx_unit_harness.svh"

hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1;
  hrx_side_t tiadc_ffe_side_s1;
  logic top_ffe_epoch_s0;
  hrx_cfg_t csr_lane_cfg;
  hrx_tap_t [HRX_FFE_TAPS-1:0] adapt_ffe_bank;
  logic adapt_ffe_swap;
  logic seq_lane_reload;
  hrx_y_t [SYMBOLS-1:0] ffe_mlse_y_s3;
  hrx_side_t ffe_mlse_side_s2;
  hrx_side_t ffe_mlse_side_s3;
  hrx_tap_t [HRX_FFE_TAPS-1:0] ffe_csr_taps;

  hrx_ffe #(
      .SYMBOLS(SYMBOLS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tiadc_ffe_sample_s1(tiadc_ffe_sample_s1),
      .tiadc_ffe_side_s1(tiadc_ffe_side_s1),
      .top_ffe_epoch_s0(top_ffe_epoch_s0),
      .csr_lane_cfg(csr_lane_cfg),
      .adapt_ffe_bank(adapt_ffe_bank),
      .adapt_ffe_swap(adapt_ffe_swap),
      .seq_lane_reload(seq_lane_reload),
      .ffe_mlse_y_s3(ffe_mlse_y_s3),
      .ffe_mlse_side_s2(ffe_mlse_side_s2),
      .ffe_mlse_side_s3(ffe_mlse_side_s3),
      .ffe_csr_taps(ffe_csr_taps)
  );

  // A lone slice for the exhaustive product sweep
  hrx_sample_t [HRX_FFE_TAPS-1:0] sweep_window;
  hrx_tap_t [HRX_FFE_TAPS-1:0] sweep_taps;
  hrx_y_t sweep_y;

  hrx_ffe_slice u_sweep_slice (
      .clk(clk),
      .rst_n(rst_n),
      .ffe_slice_window_s1(sweep_window),
      .ffe_slice_tap_s1(sweep_taps),
      .slice_ffe_y_s3(sweep_y)
  );

  task automatic drive_reset_values();
    tiadc_ffe_sample_s1 = '0;
    tiadc_ffe_side_s1 = '0;
    top_ffe_epoch_s0 = 1'b0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
    adapt_ffe_bank = '0;
    adapt_ffe_swap = 1'b0;
    seq_lane_reload = 1'b0;
  endtask

  // Ports by column name
  class ffe_replay extends hrx_replay;
    virtual function int port_width(input string name);
      case (name)
        "tiadc_ffe_sample_s1": return $bits(tiadc_ffe_sample_s1);
        "tiadc_ffe_side_s1": return $bits(tiadc_ffe_side_s1);
        "top_ffe_epoch_s0": return $bits(top_ffe_epoch_s0);
        "csr_lane_cfg": return $bits(csr_lane_cfg);
        "adapt_ffe_bank": return $bits(adapt_ffe_bank);
        "adapt_ffe_swap": return $bits(adapt_ffe_swap);
        "seq_lane_reload": return $bits(seq_lane_reload);
        "ffe_mlse_y_s3": return $bits(ffe_mlse_y_s3);
        "ffe_mlse_side_s2": return $bits(ffe_mlse_side_s2);
        "ffe_mlse_side_s3": return $bits(ffe_mlse_side_s3);
        "ffe_csr_taps": return $bits(ffe_csr_taps);
        default: return -1;
      endcase
    endfunction

    virtual function bit port_is_output(input string name);
      return name == "ffe_mlse_y_s3" || name == "ffe_mlse_side_s2" ||
          name == "ffe_mlse_side_s3" || name == "ffe_csr_taps";
    endfunction

    virtual task drive_port(input string name, input hrx_replay_word_t value);
      case (name)
        "tiadc_ffe_sample_s1": tiadc_ffe_sample_s1 = value[$bits(tiadc_ffe_sample_s1)-1:0];
        "tiadc_ffe_side_s1": tiadc_ffe_side_s1 = value[$bits(tiadc_ffe_side_s1)-1:0];
        "top_ffe_epoch_s0": top_ffe_epoch_s0 = value[0];
        "csr_lane_cfg": csr_lane_cfg = value[$bits(csr_lane_cfg)-1:0];
        "adapt_ffe_bank": adapt_ffe_bank = value[$bits(adapt_ffe_bank)-1:0];
        "adapt_ffe_swap": adapt_ffe_swap = value[0];
        "seq_lane_reload": seq_lane_reload = value[0];
        default: ;
      endcase
    endtask

    virtual function hrx_replay_word_t sample_port(input string name);
      case (name)
        "ffe_mlse_y_s3": return hrx_replay_word_t'(ffe_mlse_y_s3);
        "ffe_mlse_side_s2": return hrx_replay_word_t'(ffe_mlse_side_s2);
        "ffe_mlse_side_s3": return hrx_replay_word_t'(ffe_mlse_side_s3);
        "ffe_csr_taps": return hrx_replay_word_t'(ffe_csr_taps);
        default: return '0;
      endcase
    endfunction

    virtual task start_file();
      reset_dut();
    endtask

    virtual task advance_cycle();
      tick();
    endtask
  endclass

  // Every sample and tap pair passes through the slice once, followed by
  // random windows heavy in full-scale values. The expected value is a plain
  // sum.
  localparam int SweepPairs = 1 << (HRX_ADC_W + HRX_TAP_W);
  localparam int SweepCycles = SweepPairs / HRX_FFE_TAPS + 1;
  localparam int RandomCycles = 2000;

  task automatic sweep_slice();
    int expected[$];
    int cycle;
    sweep_window = '0;
    sweep_taps   = '0;
    reset_dut();
    for (cycle = 0; cycle < SweepCycles + RandomCycles + 2; cycle++) begin
      int total;
      total = 32;
      for (int j = 0; j < HRX_FFE_TAPS; j++) begin
        int pair;
        int sample;
        int tap;
        if (cycle < SweepCycles) begin
          pair = (cycle * HRX_FFE_TAPS + j) % SweepPairs;
          sample = pair % (1 << HRX_ADC_W) - (1 << (HRX_ADC_W - 1));
          tap = pair / (1 << HRX_ADC_W) - (1 << (HRX_TAP_W - 1));
        end else begin
          sample = ($urandom % 4 == 0) ? -64 : int'($urandom % 128) - 64;
          tap = ($urandom % 3 == 0) ? ((cycle % 2 == 0) ? -256 : 255) : int'($urandom % 512) - 256;
        end
        sweep_window[j] = hrx_sample_t'(sample);
        sweep_taps[j]   = hrx_tap_t'(tap);
        total += sample * tap;
      end
      total = total >>> HRX_FFE_SHIFT;
      if (total > 127) total = 127;
      if (total < -128) total = -128;
      expected.push_back(total);

      #1;
      if (cycle >= 2) begin
        int want;
        want = expected.pop_front();
        if (int'(sweep_y) == want) begin
          passed++;
        end else begin
          failed++;
          if (failed <= MaxReports) begin
            $display("slice sweep cycle %0d: expected %0d, seen %0d", cycle, want, sweep_y);
          end
        end
      end
      tick();
    end
    $display("slice sweep: %0d cycles", cycle);
  endtask

  initial begin
    string dir;
    ffe_replay replay;

    sweep_slice();

    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases/ffe";
    replay = new();
    replay.run_all(dir, $sformatf("*_s%0d.vec", SYMBOLS));
    passed += replay.passed;
    failed += replay.failed;

    finish_run();
  end

endmodule
