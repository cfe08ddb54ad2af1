// Vector replay test of hrx_lf
module hrx_lf_tb;
  import hrx_pkg::*;
  import hrx_unit_pkg::*;

  parameter int SYMBOLS = 144;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 3;

  `include "dv/unit/common/hrx_unit_harness.svh"

  hrx_pd_cs_t pd_lf_cs_s5;
  hrx_cfg_t csr_lane_cfg;
  hrx_seq_ctrl_t seq_lane_ctrl;
  hrx_pi_t pi_code;
  logic lf_lvl_sparse;
  logic lf_seq_eye_hold_s7;
  hrx_cdr_status_t lf_csr_status;

  hrx_lf #(
      .SYMBOLS(SYMBOLS)
  ) u_lf (
      .clk(clk),
      .rst_n(rst_n),
      .pd_lf_cs_s5(pd_lf_cs_s5),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .pi_code(pi_code),
      .lf_lvl_sparse(lf_lvl_sparse),
      .lf_seq_eye_hold_s7(lf_seq_eye_hold_s7),
      .lf_csr_status(lf_csr_status)
  );

  task automatic drive_reset_values();
    pd_lf_cs_s5 = '0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
    seq_lane_ctrl = '0;
  endtask

  // Ports by column name
  class lf_replay extends hrx_replay;
    virtual function int port_width(input string name);
      case (name)
        "rst_n": return 1;
        "pd_lf_cs_s5": return $bits(pd_lf_cs_s5);
        "csr_lane_cfg": return $bits(csr_lane_cfg);
        "seq_lane_ctrl": return $bits(seq_lane_ctrl);
        "pi_code": return $bits(pi_code);
        "lf_lvl_sparse": return $bits(lf_lvl_sparse);
        "lf_seq_eye_hold_s7": return $bits(lf_seq_eye_hold_s7);
        "lf_csr_status": return $bits(lf_csr_status);
        default: return -1;
      endcase
    endfunction

    virtual function bit port_is_output(input string name);
      return name == "pi_code" || name == "lf_lvl_sparse" || name == "lf_seq_eye_hold_s7" ||
          name == "lf_csr_status";
    endfunction

    virtual task drive_port(input string name, input hrx_replay_word_t value);
      case (name)
        "rst_n": rst_n = value[0];
        "pd_lf_cs_s5": pd_lf_cs_s5 = value[$bits(pd_lf_cs_s5)-1:0];
        "csr_lane_cfg": csr_lane_cfg = value[$bits(csr_lane_cfg)-1:0];
        "seq_lane_ctrl": seq_lane_ctrl = value[$bits(seq_lane_ctrl)-1:0];
        default: $fatal(1, "no input port %s", name);
      endcase
    endtask

    virtual function hrx_replay_word_t sample_port(input string name);
      case (name)
        "pi_code": return hrx_replay_word_t'(pi_code);
        "lf_lvl_sparse": return hrx_replay_word_t'(lf_lvl_sparse);
        "lf_seq_eye_hold_s7": return hrx_replay_word_t'(lf_seq_eye_hold_s7);
        "lf_csr_status": return hrx_replay_word_t'(lf_csr_status);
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
    lf_replay replay;

    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases/lf";
    replay = new();
    replay.run_all(cases_dir, $sformatf("*_s%0d.vec", SYMBOLS));
    passed += replay.passed;
    failed += replay.failed;
    finish_run();
  end

endmodule
