// Replays the reference model's hrx_tiadc vectors and compares every output bit
module hrx_tiadc_tb;
  import hrx_pkg::*;
  import hrx_unit_pkg::*;

  parameter int SYMBOLS = 144;
  parameter int ADC_SLICES = SYMBOLS >= 48 ? 48 : SYMBOLS;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 2;

  `include "dv/unit/common/hrx_unit_harness.svh"

  hrx_sample_t [SYMBOLS-1:0] adc_sample;
  hrx_side_t top_tiadc_side_s0;
  hrx_cfg_t csr_lane_cfg;
  hrx_seq_ctrl_t seq_lane_ctrl;
  logic [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_tiadc_err_s5;
  hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1;
  hrx_side_t tiadc_ffe_side_s1;
  hrx_trim_code_t [ADC_SLICES-1:0] trim_offset;
  hrx_trim_code_t [ADC_SLICES-1:0] trim_gain;
  hrx_trim_code_t [ADC_SLICES-1:0] trim_skew;
  hrx_trim_t [ADC_SLICES-1:0] tiadc_csr_trim;

  hrx_tiadc #(
      .SYMBOLS(SYMBOLS),
      .ADC_SLICES(ADC_SLICES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_sample(adc_sample),
      .top_tiadc_side_s0(top_tiadc_side_s0),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .lvl_tiadc_err_s5(lvl_tiadc_err_s5),
      .tiadc_ffe_sample_s1(tiadc_ffe_sample_s1),
      .tiadc_ffe_side_s1(tiadc_ffe_side_s1),
      .trim_offset(trim_offset),
      .trim_gain(trim_gain),
      .trim_skew(trim_skew),
      .tiadc_csr_trim(tiadc_csr_trim)
  );

  task automatic drive_reset_values();
    adc_sample = '0;
    top_tiadc_side_s0 = '0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
    seq_lane_ctrl = '0;
    lvl_tiadc_err_s5 = '0;
  endtask

  // Ports by column name
  class tiadc_replay extends hrx_replay;
    virtual function int port_width(input string name);
      case (name)
        "adc_sample": return $bits(adc_sample);
        "top_tiadc_side_s0": return $bits(top_tiadc_side_s0);
        "csr_lane_cfg": return $bits(csr_lane_cfg);
        "seq_lane_ctrl": return $bits(seq_lane_ctrl);
        "lvl_tiadc_err_s5": return $bits(lvl_tiadc_err_s5);
        "tiadc_ffe_sample_s1": return $bits(tiadc_ffe_sample_s1);
        "tiadc_ffe_side_s1": return $bits(tiadc_ffe_side_s1);
        "trim_offset": return $bits(trim_offset);
        "trim_gain": return $bits(trim_gain);
        "trim_skew": return $bits(trim_skew);
        "tiadc_csr_trim": return $bits(tiadc_csr_trim);
        default: return -1;
      endcase
    endfunction

    virtual function bit port_is_output(input string name);
      return name == "tiadc_ffe_sample_s1" || name == "tiadc_ffe_side_s1" ||
          name == "trim_offset" || name == "trim_gain" || name == "trim_skew" ||
          name == "tiadc_csr_trim";
    endfunction

    virtual task drive_port(input string name, input hrx_replay_word_t value);
      case (name)
        "adc_sample": adc_sample = value[$bits(adc_sample)-1:0];
        "top_tiadc_side_s0": top_tiadc_side_s0 = value[$bits(top_tiadc_side_s0)-1:0];
        "csr_lane_cfg": csr_lane_cfg = value[$bits(csr_lane_cfg)-1:0];
        "seq_lane_ctrl": seq_lane_ctrl = value[$bits(seq_lane_ctrl)-1:0];
        "lvl_tiadc_err_s5": lvl_tiadc_err_s5 = value[$bits(lvl_tiadc_err_s5)-1:0];
        default: ;
      endcase
    endtask

    virtual function hrx_replay_word_t sample_port(input string name);
      case (name)
        "tiadc_ffe_sample_s1": return hrx_replay_word_t'(tiadc_ffe_sample_s1);
        "tiadc_ffe_side_s1": return hrx_replay_word_t'(tiadc_ffe_side_s1);
        "trim_offset": return hrx_replay_word_t'(trim_offset);
        "trim_gain": return hrx_replay_word_t'(trim_gain);
        "trim_skew": return hrx_replay_word_t'(trim_skew);
        "tiadc_csr_trim": return hrx_replay_word_t'(tiadc_csr_trim);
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

  initial begin
    string dir;
    tiadc_replay replay;

    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases/tiadc";
    replay = new();
    replay.run_all(dir, $sformatf("*_s%0d.vec", SYMBOLS));
    passed += replay.passed;
    failed += replay.failed;

    finish_run();
  end

endmodule
