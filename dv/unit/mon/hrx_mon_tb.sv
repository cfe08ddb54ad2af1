// Vector replay test of hrx_mon
module hrx_mon_tb
  import hrx_pkg::*;
  import hrx_mon_pkg::*;
  import hrx_unit_pkg::*;
#(
    parameter int SYMBOLS = 144
);

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 3;

  `include "dv/unit/common/hrx_unit_harness.svh"

  typedef hrx_replay_word_t word_t;

  hrx_cfg_t csr_lane_cfg;
  hrx_seq_ctrl_t seq_lane_ctrl;
  hrx_seq_status_t seq_csr_status;
  hrx_side_t mlse_pd_side_s4;
  hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4;
  hrx_y_t [SYMBOLS-1:0] mlse_lvl_y_s4;
  hrx_lvl_tbl_t lvl_csr_tbl;
  logic [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5;
  logic [7:0] lvl_seq_errors_s5;
  logic lvl_seq_valid_s5;
  hrx_dec_t [SYMBOLS-1:0] mlse_out_dec_s56;
  logic [2*SYMBOLS-1:0] pcs_data;
  logic [SYMBOLS-1:0] pcs_lowconf;
  logic pcs_valid;
  logic out_csr_epoch;
  hrx_mon_req_t csr_mon_req;
  hrx_mon_rsp_t mon_csr_rsp;
  hrx_mon_status_t mon_csr_status;

  hrx_mon #(
      .SYMBOLS(SYMBOLS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .seq_csr_status(seq_csr_status),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .lvl_csr_tbl(lvl_csr_tbl),
      .lvl_adapt_err_s5(lvl_adapt_err_s5),
      .lvl_seq_errors_s5(lvl_seq_errors_s5),
      .lvl_seq_valid_s5(lvl_seq_valid_s5),
      .mlse_out_dec_s56(mlse_out_dec_s56),
      .pcs_data(pcs_data),
      .pcs_lowconf(pcs_lowconf),
      .pcs_valid(pcs_valid),
      .out_csr_epoch(out_csr_epoch),
      .csr_mon_req(csr_mon_req),
      .mon_csr_rsp(mon_csr_rsp),
      .mon_csr_status(mon_csr_status)
  );

  // Columns are the ports, with the three monitor structs split by field
  // so that the vectors do not depend on their packing order
  function automatic int width_of(input string name);
    case (name)
      "csr_lane_cfg": return $bits(hrx_cfg_t);
      "seq_lane_ctrl": return $bits(hrx_seq_ctrl_t);
      "seq_csr_status": return $bits(hrx_seq_status_t);
      "mlse_pd_side_s4": return $bits(hrx_side_t);
      "mlse_pd_dec_s4": return $bits(mlse_pd_dec_s4);
      "mlse_lvl_y_s4": return $bits(mlse_lvl_y_s4);
      "lvl_csr_tbl": return $bits(hrx_lvl_tbl_t);
      "lvl_adapt_err_s5": return $bits(lvl_adapt_err_s5);
      "lvl_seq_errors_s5": return 8;
      "lvl_seq_valid_s5": return 1;
      "mlse_out_dec_s56": return $bits(mlse_out_dec_s56);
      "pcs_data": return $bits(pcs_data);
      "pcs_lowconf": return $bits(pcs_lowconf);
      "pcs_valid": return 1;
      "out_csr_epoch": return 1;
      "csr_mon_req.cnt_snapshot": return 1;
      "csr_mon_req.cnt_clear": return 1;
      "csr_mon_req.hist_clear": return 1;
      "csr_mon_req.hist_addr_write": return 1;
      "csr_mon_req.hist_addr": return $bits(csr_mon_req.hist_addr);
      "csr_mon_req.hist_read": return 1;
      "mon_csr_rsp.hist_valid": return 1;
      "mon_csr_rsp.hist_data": return $bits(mon_csr_rsp.hist_data);
      "mon_csr_status.prbs_err": return $bits(mon_csr_status.prbs_err);
      "mon_csr_status.prbs_bits": return $bits(mon_csr_status.prbs_bits);
      "mon_csr_status.lowconf": return $bits(mon_csr_status.lowconf);
      "mon_csr_status.symerr": return $bits(mon_csr_status.symerr);
      "mon_csr_status.prbs_lock": return 1;
      "mon_csr_status.snr": return $bits(mon_csr_status.snr);
      "mon_csr_status.eye_err": return $bits(mon_csr_status.eye_err);
      "mon_csr_status.eye_count": return $bits(mon_csr_status.eye_count);
      "mon_csr_status.hist_clearing": return 1;
      "mon_csr_status.hist_addr": return $bits(mon_csr_status.hist_addr);
      "mon_csr_status.eye_done_event": return 1;
      default: return -1;
    endcase
  endfunction

  function automatic bit is_output(input string name);
    return name.substr(0, 7) == "mon_csr_";
  endfunction

  task automatic drive(input string name, input word_t value);
    case (name)
      "csr_lane_cfg": csr_lane_cfg = value[$bits(hrx_cfg_t)-1:0];
      "seq_lane_ctrl": seq_lane_ctrl = value[$bits(hrx_seq_ctrl_t)-1:0];
      "seq_csr_status": seq_csr_status = value[$bits(hrx_seq_status_t)-1:0];
      "mlse_pd_side_s4": mlse_pd_side_s4 = value[$bits(hrx_side_t)-1:0];
      "mlse_pd_dec_s4": mlse_pd_dec_s4 = value[$bits(mlse_pd_dec_s4)-1:0];
      "mlse_lvl_y_s4": mlse_lvl_y_s4 = value[$bits(mlse_lvl_y_s4)-1:0];
      "lvl_csr_tbl": lvl_csr_tbl = value[$bits(hrx_lvl_tbl_t)-1:0];
      "lvl_adapt_err_s5": lvl_adapt_err_s5 = value[$bits(lvl_adapt_err_s5)-1:0];
      "lvl_seq_errors_s5": lvl_seq_errors_s5 = value[7:0];
      "lvl_seq_valid_s5": lvl_seq_valid_s5 = value[0];
      "mlse_out_dec_s56": mlse_out_dec_s56 = value[$bits(mlse_out_dec_s56)-1:0];
      "pcs_data": pcs_data = value[$bits(pcs_data)-1:0];
      "pcs_lowconf": pcs_lowconf = value[$bits(pcs_lowconf)-1:0];
      "pcs_valid": pcs_valid = value[0];
      "out_csr_epoch": out_csr_epoch = value[0];
      "csr_mon_req.cnt_snapshot": csr_mon_req.cnt_snapshot = value[0];
      "csr_mon_req.cnt_clear": csr_mon_req.cnt_clear = value[0];
      "csr_mon_req.hist_clear": csr_mon_req.hist_clear = value[0];
      "csr_mon_req.hist_addr_write": csr_mon_req.hist_addr_write = value[0];
      "csr_mon_req.hist_addr": csr_mon_req.hist_addr = value[$bits(csr_mon_req.hist_addr)-1:0];
      "csr_mon_req.hist_read": csr_mon_req.hist_read = value[0];
      default: ;
    endcase
  endtask

  function automatic word_t sample (input string name);
    case (name)
      "mon_csr_rsp.hist_valid": return word_t'(mon_csr_rsp.hist_valid);
      "mon_csr_rsp.hist_data": return word_t'(mon_csr_rsp.hist_data);
      "mon_csr_status.prbs_err": return word_t'(mon_csr_status.prbs_err);
      "mon_csr_status.prbs_bits": return word_t'(mon_csr_status.prbs_bits);
      "mon_csr_status.lowconf": return word_t'(mon_csr_status.lowconf);
      "mon_csr_status.symerr": return word_t'(mon_csr_status.symerr);
      "mon_csr_status.prbs_lock": return word_t'(mon_csr_status.prbs_lock);
      "mon_csr_status.snr": return word_t'(mon_csr_status.snr);
      "mon_csr_status.eye_err": return word_t'(mon_csr_status.eye_err);
      "mon_csr_status.eye_count": return word_t'(mon_csr_status.eye_count);
      "mon_csr_status.hist_clearing": return word_t'(mon_csr_status.hist_clearing);
      "mon_csr_status.hist_addr": return word_t'(mon_csr_status.hist_addr);
      "mon_csr_status.eye_done_event": return word_t'(mon_csr_status.eye_done_event);
      default: return 'x;
    endcase
  endfunction

  task automatic drive_reset_values();
    csr_lane_cfg = HRX_CFG_DEFAULT;
    seq_lane_ctrl = '0;
    seq_csr_status = '0;
    mlse_pd_side_s4 = '0;
    mlse_pd_dec_s4 = '0;
    mlse_lvl_y_s4 = '0;
    lvl_csr_tbl = '0;
    lvl_adapt_err_s5 = '0;
    lvl_seq_errors_s5 = '0;
    lvl_seq_valid_s5 = 1'b0;
    mlse_out_dec_s56 = '0;
    pcs_data = '0;
    pcs_lowconf = '0;
    pcs_valid = 1'b0;
    out_csr_epoch = 1'b0;
    csr_mon_req = '0;
  endtask

  class mon_replay extends hrx_replay;
    function new();
      super.new();
      required = '{
          "csr_lane_cfg",
          "seq_lane_ctrl",
          "seq_csr_status",
          "mlse_pd_side_s4",
          "mlse_pd_dec_s4",
          "mlse_lvl_y_s4",
          "lvl_csr_tbl",
          "lvl_adapt_err_s5",
          "pcs_data",
          "pcs_valid",
          "out_csr_epoch",
          "mon_csr_rsp.hist_valid",
          "mon_csr_rsp.hist_data",
          "mon_csr_status.prbs_err",
          "mon_csr_status.snr",
          "mon_csr_status.eye_err",
          "mon_csr_status.eye_count"
      };
    endfunction

    virtual function int port_width(input string name);
      return width_of(name);
    endfunction

    virtual function bit port_is_output(input string name);
      return is_output(name);
    endfunction

    virtual task drive_port(input string name, input hrx_replay_word_t value);
      drive(name, value);
    endtask

    virtual function hrx_replay_word_t sample_port(input string name);
      return sample (name);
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
    mon_replay replay;
    int symbols_arg;

    if ($value$plusargs("symbols=%d", symbols_arg) && symbols_arg != SYMBOLS) begin
      abort($sformatf("built for %0d symbols, asked for %0d", SYMBOLS, symbols_arg));
    end
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases/mon";

    replay = new();
    replay.run_all(cases_dir, $sformatf("*_s%0d.vec", SYMBOLS));
    passed += replay.passed;
    failed += replay.failed;

    finish_run();
  end

endmodule
