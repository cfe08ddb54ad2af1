// Vector replay test of hrx_mlse
module hrx_mlse_tb
  import hrx_pkg::*;
  import hrx_unit_pkg::*;
#(
    parameter int SYMBOLS = 144
);

  localparam int MLSE_BLOCK = (SYMBOLS % 24 == 0) ? 24 : 8;
  localparam int MAX_W = 2048;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 3;

  `include "dv/unit/common/hrx_unit_harness.svh"

  typedef logic [MAX_W-1:0] wide_t;

  // Ports in column order, inputs first
  typedef enum int {
    COL_TEST_MODE,
    COL_Y_S3,
    COL_SIDE_S3,
    COL_SIDE_S2,
    COL_LANE_CFG,
    COL_TBL,
    COL_SEQ_CTRL,
    COL_SIDE_S4,
    COL_DEC_S4,
    COL_Y_S4,
    COL_SIDE_S56,
    COL_DEC_S56,
    COL_COUNT
  } column_e;

  localparam int FIRST_OUTPUT = COL_SIDE_S4;

  string column_name[COL_COUNT] = '{
      "test_mode",
      "ffe_mlse_y_s3",
      "ffe_mlse_side_s3",
      "ffe_mlse_side_s2",
      "csr_lane_cfg",
      "lvl_mlse_tbl",
      "seq_lane_ctrl",
      "mlse_pd_side_s4",
      "mlse_pd_dec_s4",
      "mlse_lvl_y_s4",
      "mlse_out_side_s56",
      "mlse_out_dec_s56"
  };

  int column_width[COL_COUNT];

  logic test_mode;
  hrx_y_t [SYMBOLS-1:0] ffe_mlse_y_s3;
  hrx_side_t ffe_mlse_side_s3;
  hrx_side_t ffe_mlse_side_s2;
  hrx_cfg_t csr_lane_cfg;
  hrx_lvl_forms_t lvl_mlse_tbl;
  hrx_seq_ctrl_t seq_lane_ctrl;
  hrx_side_t mlse_pd_side_s4;
  hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4;
  hrx_y_t [SYMBOLS-1:0] mlse_lvl_y_s4;
  hrx_side_t mlse_out_side_s56;
  hrx_dec_t [SYMBOLS-1:0] mlse_out_dec_s56;
  bit release_pending = 1'b0;

  hrx_mlse #(
      .SYMBOLS(SYMBOLS),
      .MLSE_BLOCK(MLSE_BLOCK),
      .ACS_PER_STAGE(1)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode(test_mode),
      .ffe_mlse_y_s3(ffe_mlse_y_s3),
      .ffe_mlse_side_s3(ffe_mlse_side_s3),
      .ffe_mlse_side_s2(ffe_mlse_side_s2),
      .csr_lane_cfg(csr_lane_cfg),
      .lvl_mlse_tbl(lvl_mlse_tbl),
      .seq_lane_ctrl(seq_lane_ctrl),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .mlse_out_side_s56(mlse_out_side_s56),
      .mlse_out_dec_s56(mlse_out_dec_s56)
  );

  function automatic wide_t output_value(input int column);
    case (column)
      COL_SIDE_S4: return wide_t'(mlse_pd_side_s4);
      COL_DEC_S4: return wide_t'(mlse_pd_dec_s4);
      COL_Y_S4: return wide_t'(mlse_lvl_y_s4);
      COL_SIDE_S56: return wide_t'(mlse_out_side_s56);
      COL_DEC_S56: return wide_t'(mlse_out_dec_s56);
      default: return '0;
    endcase
  endfunction

  task automatic drive_input(input int column, input wide_t value);
    case (column)
      COL_TEST_MODE: test_mode = value[0];
      COL_Y_S3: ffe_mlse_y_s3 = value[$bits(ffe_mlse_y_s3)-1:0];
      COL_SIDE_S3: begin
        if (release_pending) release_after_side(value[$bits(hrx_side_t)-1:0]);
        ffe_mlse_side_s3 = value[$bits(hrx_side_t)-1:0];
      end
      COL_SIDE_S2: ffe_mlse_side_s2 = value[$bits(hrx_side_t)-1:0];
      COL_LANE_CFG: csr_lane_cfg = value[$bits(hrx_cfg_t)-1:0];
      COL_TBL: lvl_mlse_tbl = value[$bits(hrx_lvl_forms_t)-1:0];
      COL_SEQ_CTRL: seq_lane_ctrl = value[$bits(hrx_seq_ctrl_t)-1:0];
      default: ;
    endcase
  endtask

  // The block at s3 in the first cycle out of reset was at s2 in the last
  // reset cycle, where the DFE groups take its form. So a file's reset ends
  // with one more edge that sees the first line's sideband at s2.
  task automatic reset_before_file();
    rst_n = 1'b0;
    drive_reset_values();
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    release_pending = 1'b1;
  endtask

  task automatic release_after_side(input hrx_side_t first_side);
    ffe_mlse_side_s2 = first_side;
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    release_pending = 1'b0;
  endtask

  task automatic drive_reset_values();
    test_mode = 1'b0;
    ffe_mlse_y_s3 = '0;
    ffe_mlse_side_s3 = '0;
    ffe_mlse_side_s2 = '0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
    lvl_mlse_tbl = '0;
    seq_lane_ctrl = '0;
  endtask

  function automatic int column_of(input string name);
    for (int c = 0; c < COL_COUNT; c++) begin
      if (column_name[c] == name) return c;
    end
    return -1;
  endfunction

  // Ports by column name
  class mlse_replay extends hrx_replay;
    function new();
      super.new();
      for (int c = 0; c < COL_COUNT; c++) begin
        if (c != COL_TEST_MODE) required.push_back(column_name[c]);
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
      reset_before_file();
    endtask

    virtual task advance_cycle();
      tick();
    endtask
  endclass

  initial begin
    string cases_dir;
    mlse_replay replay;
    int symbols_arg;

    column_width = '{
        1,
        $bits(ffe_mlse_y_s3),
        $bits(hrx_side_t),
        $bits(hrx_side_t),
        $bits(hrx_cfg_t),
        $bits(hrx_lvl_forms_t),
        $bits(hrx_seq_ctrl_t),
        $bits(hrx_side_t),
        $bits(mlse_pd_dec_s4),
        $bits(mlse_lvl_y_s4),
        $bits(hrx_side_t),
        $bits(mlse_out_dec_s56)
    };

    if ($value$plusargs("symbols=%d", symbols_arg) && symbols_arg != SYMBOLS) begin
      abort($sformatf("built for %0d symbols, asked for %0d", SYMBOLS, symbols_arg));
    end
    if (!$value$plusargs("cases=%s", cases_dir)) begin
      cases_dir = "dv/tests/cases/mlse";
    end

    replay = new();
    replay.run_all(cases_dir, $sformatf("*_s%0d.vec", SYMBOLS));
    passed += replay.passed;
    failed += replay.failed;

    finish_run();
  end

endmodule
