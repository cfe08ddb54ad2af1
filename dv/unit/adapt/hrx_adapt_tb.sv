// Vector replay test of hrx_adapt
module hrx_adapt_tb
  import hrx_pkg::*;
  import hrx_unit_pkg::*;
#(
    parameter int SYMBOLS = 144
);

  localparam int MAX_W = HRX_REPLAY_W;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int RESET_CYCLES = 3;

  `include "dv/unit/common/hrx_unit_harness.svh"

  typedef logic [MAX_W-1:0] wide_t;

  // Ports in column order, inputs first
  typedef enum int {
    COL_SAMPLE_S1,
    COL_SIDE_S1,
    COL_DEC_S4,
    COL_ERR_S5,
    COL_LANE_CFG,
    COL_SEQ_CTRL,
    COL_SPARSE,
    COL_RELOAD,
    COL_BANK,
    COL_SWAP,
    COL_COUNT
  } column_e;

  localparam int FIRST_OUTPUT = COL_BANK;

  string column_name[COL_COUNT] = '{
      "tiadc_ffe_sample_s1",
      "tiadc_ffe_side_s1",
      "mlse_pd_dec_s4",
      "lvl_adapt_err_s5",
      "csr_lane_cfg",
      "seq_lane_ctrl",
      "lf_lvl_sparse",
      "seq_lane_reload",
      "adapt_ffe_bank",
      "adapt_ffe_swap"
  };

  int column_width[COL_COUNT];

  hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1;
  hrx_side_t tiadc_ffe_side_s1;
  hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4;
  logic [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5;
  hrx_cfg_t csr_lane_cfg;
  hrx_seq_ctrl_t seq_lane_ctrl;
  logic lf_lvl_sparse;
  logic seq_lane_reload;
  hrx_tap_t [HRX_FFE_TAPS-1:0] adapt_ffe_bank;
  logic adapt_ffe_swap;

  hrx_adapt #(
      .SYMBOLS(SYMBOLS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tiadc_ffe_sample_s1(tiadc_ffe_sample_s1),
      .tiadc_ffe_side_s1(tiadc_ffe_side_s1),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .lvl_adapt_err_s5(lvl_adapt_err_s5),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .lf_lvl_sparse(lf_lvl_sparse),
      .seq_lane_reload(seq_lane_reload),
      .adapt_ffe_bank(adapt_ffe_bank),
      .adapt_ffe_swap(adapt_ffe_swap)
  );

  function automatic wide_t output_value(input int column);
    case (column)
      COL_BANK: return wide_t'(adapt_ffe_bank);
      COL_SWAP: return wide_t'(adapt_ffe_swap);
      default:  return '0;
    endcase
  endfunction

  task automatic drive_input(input int column, input wide_t value);
    case (column)
      COL_SAMPLE_S1: tiadc_ffe_sample_s1 = value[$bits(tiadc_ffe_sample_s1)-1:0];
      COL_SIDE_S1: tiadc_ffe_side_s1 = value[$bits(hrx_side_t)-1:0];
      COL_DEC_S4: mlse_pd_dec_s4 = value[$bits(mlse_pd_dec_s4)-1:0];
      COL_ERR_S5: lvl_adapt_err_s5 = value[$bits(lvl_adapt_err_s5)-1:0];
      COL_LANE_CFG: csr_lane_cfg = value[$bits(hrx_cfg_t)-1:0];
      COL_SEQ_CTRL: seq_lane_ctrl = value[$bits(hrx_seq_ctrl_t)-1:0];
      COL_SPARSE: lf_lvl_sparse = value[0];
      COL_RELOAD: seq_lane_reload = value[0];
      default: ;
    endcase
  endtask

  task automatic drive_reset_values();
    tiadc_ffe_sample_s1 = '0;
    tiadc_ffe_side_s1 = '0;
    mlse_pd_dec_s4 = '0;
    lvl_adapt_err_s5 = '0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
    seq_lane_ctrl = '0;
    lf_lvl_sparse = 1'b0;
    seq_lane_reload = 1'b0;
  endtask

  function automatic int column_of(input string name);
    for (int c = 0; c < COL_COUNT; c++) begin
      if (column_name[c] == name) return c;
    end
    return -1;
  endfunction

  class adapt_replay extends hrx_replay;
    function new();
      super.new();
      for (int c = 0; c < COL_COUNT; c++) required.push_back(column_name[c]);
    endfunction

    virtual function int port_width(input string name);
      int column;
      column = column_of(name);
      return (column < 0) ? -1 : column_width[column];
    endfunction

    virtual function bit port_is_output(input string name);
      return column_of(name) >= FIRST_OUTPUT;
    endfunction

    virtual task drive_port(input string name, input hrx_replay_word_t value);
      drive_input(column_of(name), value);
    endtask

    virtual function hrx_replay_word_t sample_port(input string name);
      return output_value(column_of(name));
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
    adapt_replay replay;
    int symbols_arg;

    column_width = '{
        $bits(tiadc_ffe_sample_s1),
        $bits(hrx_side_t),
        $bits(mlse_pd_dec_s4),
        $bits(lvl_adapt_err_s5),
        $bits(hrx_cfg_t),
        $bits(hrx_seq_ctrl_t),
        1,
        1,
        $bits(adapt_ffe_bank),
        1
    };

    if ($value$plusargs("symbols=%d", symbols_arg) && symbols_arg != SYMBOLS) begin
      abort($sformatf("built for %0d symbols, asked for %0d", SYMBOLS, symbols_arg));
    end
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases/adapt";

    replay = new();
    replay.run_all(cases_dir, $sformatf("*_s%0d.vec", SYMBOLS));
    passed += replay.passed;
    failed += replay.failed;

    finish_run();
  end

endmodule
