// Vector replay test of hrx_lvl
module hrx_lvl_tb
  import hrx_pkg::*;
  import hrx_unit_pkg::*;
#(
    parameter int SYMBOLS = 144
);

  localparam int MAX_W = 2048;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 3;

  `include "dv/unit/common/hrx_unit_harness.svh"

  typedef logic [MAX_W-1:0] wide_t;

  // Ports in column order, inputs first
  typedef enum int {
    COL_SIDE_S4,
    COL_DEC_S4,
    COL_Y_S4,
    COL_LANE_CFG,
    COL_SEQ_CTRL,
    COL_SPARSE,
    COL_RELOAD,
    COL_TBL,
    COL_CSR_TBL,
    COL_ERRORS_S5,
    COL_VALID_S5,
    COL_LEVELS_S5,
    COL_SPACING,
    COL_NEAR_S5,
    COL_ERR_S5,
    COL_COUNT
  } column_e;

  localparam int FIRST_OUTPUT = COL_TBL;

  string column_name[COL_COUNT] = '{
      "mlse_pd_side_s4",
      "mlse_pd_dec_s4",
      "mlse_lvl_y_s4",
      "csr_lane_cfg",
      "seq_lane_ctrl",
      "lf_lvl_sparse",
      "seq_lane_reload",
      "lvl_mlse_tbl",
      "lvl_csr_tbl",
      "lvl_seq_errors_s5",
      "lvl_seq_valid_s5",
      "lvl_seq_levels_s5",
      "lvl_seq_spacing_ok",
      "lvl_seq_near_s5",
      "lvl_adapt_err_s5"
  };

  int column_width[COL_COUNT];

  hrx_side_t mlse_pd_side_s4;
  hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4;
  hrx_y_t [SYMBOLS-1:0] mlse_lvl_y_s4;
  hrx_cfg_t csr_lane_cfg;
  hrx_seq_ctrl_t seq_lane_ctrl;
  logic lf_lvl_sparse;
  logic seq_lane_reload;
  hrx_lvl_forms_t lvl_mlse_tbl;
  hrx_lvl_tbl_t lvl_csr_tbl;
  logic [7:0] lvl_seq_errors_s5;
  logic lvl_seq_valid_s5;
  hrx_level_count_t lvl_seq_levels_s5;
  logic lvl_seq_spacing_ok;
  logic [7:0] lvl_seq_near_s5;
  logic [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5;

  hrx_lvl #(
      .SYMBOLS(SYMBOLS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .lf_lvl_sparse(lf_lvl_sparse),
      .seq_lane_reload(seq_lane_reload),
      .lvl_mlse_tbl(lvl_mlse_tbl),
      .lvl_csr_tbl(lvl_csr_tbl),
      .lvl_seq_errors_s5(lvl_seq_errors_s5),
      .lvl_seq_valid_s5(lvl_seq_valid_s5),
      .lvl_seq_levels_s5(lvl_seq_levels_s5),
      .lvl_seq_spacing_ok(lvl_seq_spacing_ok),
      .lvl_seq_near_s5(lvl_seq_near_s5),
      .lvl_adapt_err_s5(lvl_adapt_err_s5)
  );

  function automatic wide_t output_value(input int column);
    case (column)
      COL_TBL: return wide_t'(lvl_mlse_tbl);
      COL_CSR_TBL: return wide_t'(lvl_csr_tbl);
      COL_ERRORS_S5: return wide_t'(lvl_seq_errors_s5);
      COL_VALID_S5: return wide_t'(lvl_seq_valid_s5);
      COL_LEVELS_S5: return wide_t'(lvl_seq_levels_s5);
      COL_SPACING: return wide_t'(lvl_seq_spacing_ok);
      COL_NEAR_S5: return wide_t'(lvl_seq_near_s5);
      COL_ERR_S5: return wide_t'(lvl_adapt_err_s5);
      default: return '0;
    endcase
  endfunction

  task automatic drive_input(input int column, input wide_t value);
    case (column)
      COL_SIDE_S4: mlse_pd_side_s4 = value[$bits(hrx_side_t)-1:0];
      COL_DEC_S4: mlse_pd_dec_s4 = value[$bits(mlse_pd_dec_s4)-1:0];
      COL_Y_S4: mlse_lvl_y_s4 = value[$bits(mlse_lvl_y_s4)-1:0];
      COL_LANE_CFG: csr_lane_cfg = value[$bits(hrx_cfg_t)-1:0];
      COL_SEQ_CTRL: seq_lane_ctrl = value[$bits(hrx_seq_ctrl_t)-1:0];
      COL_SPARSE: lf_lvl_sparse = value[0];
      COL_RELOAD: seq_lane_reload = value[0];
      default: ;
    endcase
  endtask

  task automatic drive_reset_values();
    mlse_pd_side_s4 = '0;
    mlse_pd_dec_s4 = '0;
    mlse_lvl_y_s4 = '0;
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

  // Ports by column name
  class lvl_replay extends hrx_replay;
    function new();
      super.new();
      for (int c = 0; c < COL_COUNT; c++) begin
        required.push_back(column_name[c]);
      end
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
      drive_input(column_of(name), value[MAX_W-1:0]);
    endtask

    virtual function hrx_replay_word_t sample_port(input string name);
      return hrx_replay_word_t'(output_value(column_of(name)));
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
    lvl_replay replay;
    int symbols_arg;

    column_width = '{
        $bits(hrx_side_t),
        $bits(mlse_pd_dec_s4),
        $bits(mlse_lvl_y_s4),
        $bits(hrx_cfg_t),
        $bits(hrx_seq_ctrl_t),
        1,
        1,
        $bits(hrx_lvl_forms_t),
        $bits(hrx_lvl_tbl_t),
        8,
        1,
        $bits(hrx_level_count_t),
        1,
        8,
        $bits(lvl_adapt_err_s5)
    };

    if ($value$plusargs("symbols=%d", symbols_arg) && symbols_arg != SYMBOLS) begin
      abort($sformatf("built for %0d symbols, asked for %0d", SYMBOLS, symbols_arg));
    end
    if (!$value$plusargs("cases=%s", cases_dir)) begin
      cases_dir = "dv/tests/cases/lvl";
    end

    replay = new();
    replay.run_all(cases_dir, $sformatf("*_s%0d.vec", SYMBOLS));
    passed += replay.passed;
    failed += replay.failed;

    finish_run();
  end

endmodule
