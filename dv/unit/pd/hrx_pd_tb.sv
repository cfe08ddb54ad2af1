// Vector replay test of hrx_pd
module hrx_pd_tb;
  import hrx_pkg::*;
  import hrx_unit_pkg::*;

  parameter int SYMBOLS = 144;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 3;

  `include "dv/unit/common/hrx_unit_harness.svh"

  hrx_side_t mlse_pd_side_s4;
  hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4;
  hrx_cfg_t csr_lane_cfg;
  hrx_pd_cs_t pd_lf_cs_s5;

  hrx_pd #(
      .SYMBOLS(SYMBOLS)
  ) u_pd (
      .clk(clk),
      .rst_n(rst_n),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .csr_lane_cfg(csr_lane_cfg),
      .pd_lf_cs_s5(pd_lf_cs_s5)
  );

  task automatic drive_reset_values();
    mlse_pd_side_s4 = '0;
    mlse_pd_dec_s4 = '0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
  endtask

  // Ports by column name
  class pd_replay extends hrx_replay;
    virtual function int port_width(input string name);
      case (name)
        "rst_n": return 1;
        "mlse_pd_side_s4": return $bits(mlse_pd_side_s4);
        "mlse_pd_dec_s4": return $bits(mlse_pd_dec_s4);
        "csr_lane_cfg": return $bits(csr_lane_cfg);
        "pd_lf_cs_s5": return $bits(pd_lf_cs_s5);
        default: return -1;
      endcase
    endfunction

    virtual function bit port_is_output(input string name);
      return name == "pd_lf_cs_s5";
    endfunction

    virtual task drive_port(input string name, input hrx_replay_word_t value);
      case (name)
        "rst_n": rst_n = value[0];
        "mlse_pd_side_s4": mlse_pd_side_s4 = value[$bits(mlse_pd_side_s4)-1:0];
        "mlse_pd_dec_s4": mlse_pd_dec_s4 = value[$bits(mlse_pd_dec_s4)-1:0];
        "csr_lane_cfg": csr_lane_cfg = value[$bits(csr_lane_cfg)-1:0];
        default: $fatal(1, "no input port %s", name);
      endcase
    endtask

    virtual function hrx_replay_word_t sample_port(input string name);
      case (name)
        "pd_lf_cs_s5": return hrx_replay_word_t'(pd_lf_cs_s5);
        default: return 'x;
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
    string cases_dir;
    pd_replay replay;

    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases/pd";
    replay = new();
    replay.run_all(cases_dir, $sformatf("*_s%0d.vec", SYMBOLS));
    passed += replay.passed;
    failed += replay.failed;
    finish_run();
  end

endmodule
