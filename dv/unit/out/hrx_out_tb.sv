// Vector replay test of hrx_out
module hrx_out_tb
  import hrx_pkg::*;
  import hrx_unit_pkg::*;
#(
    parameter int SYMBOLS = 144
);

  localparam int MAX_W = 4096;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 3;

  `include "dv/unit/common/hrx_unit_harness.svh"

  typedef logic [MAX_W-1:0] wide_t;

  // Port order of the vector columns, inputs first
  typedef enum int {
    COL_ADC_VALID,
    COL_TS_ARM,
    COL_LANE_EPOCH,
    COL_LANE_CFG,
    COL_PI_CODE,
    COL_EYE_OFFSET,
    COL_SEQ_CTRL,
    COL_SIDE_S56,
    COL_DEC_S56,
    COL_MARKER_S0,
    COL_ADC_RATE,
    COL_PCS_DATA,
    COL_PCS_LOWCONF,
    COL_PCS_MARKER,
    COL_PCS_VALID,
    COL_CSR_EPOCH,
    COL_CSR_TS,
    COL_COUNT
  } column_e;

  localparam int FIRST_OUTPUT = COL_MARKER_S0;

  string column_name[COL_COUNT] = '{
      "adc_valid",
      "csr_out_ts_arm",
      "csr_lane_epoch",
      "csr_lane_cfg",
      "pi_code",
      "lf_out_eye_offset_s7",
      "seq_lane_ctrl",
      "mlse_out_side_s56",
      "mlse_out_dec_s56",
      "out_tiadc_marker_s0",
      "adc_rate",
      "pcs_data",
      "pcs_lowconf",
      "pcs_marker",
      "pcs_valid",
      "out_csr_epoch",
      "out_csr_ts"
  };

  int column_width[COL_COUNT];

  logic adc_valid;
  logic csr_out_ts_arm;
  logic csr_lane_epoch;
  hrx_cfg_t csr_lane_cfg;
  hrx_pi_t pi_code;
  logic lf_out_eye_offset_s7;
  hrx_seq_ctrl_t seq_lane_ctrl;
  hrx_side_t mlse_out_side_s56;
  hrx_dec_t [SYMBOLS-1:0] mlse_out_dec_s56;
  logic out_tiadc_marker_s0;
  logic adc_rate;
  logic [2*SYMBOLS-1:0] pcs_data;
  logic [SYMBOLS-1:0] pcs_lowconf;
  logic pcs_marker;
  logic pcs_valid;
  logic out_csr_epoch;
  hrx_ts_status_t out_csr_ts;

  hrx_out #(
      .SYMBOLS(SYMBOLS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .csr_out_ts_arm(csr_out_ts_arm),
      .csr_lane_epoch(csr_lane_epoch),
      .csr_lane_cfg(csr_lane_cfg),
      .pi_code(pi_code),
      .lf_out_eye_offset_s7(lf_out_eye_offset_s7),
      .seq_lane_ctrl(seq_lane_ctrl),
      .mlse_out_side_s56(mlse_out_side_s56),
      .mlse_out_dec_s56(mlse_out_dec_s56),
      .out_tiadc_marker_s0(out_tiadc_marker_s0),
      .adc_rate(adc_rate),
      .pcs_data(pcs_data),
      .pcs_lowconf(pcs_lowconf),
      .pcs_marker(pcs_marker),
      .pcs_valid(pcs_valid),
      .out_csr_epoch(out_csr_epoch),
      .out_csr_ts(out_csr_ts)
  );

  function automatic wide_t output_value(input int column);
    case (column)
      COL_MARKER_S0: return wide_t'(out_tiadc_marker_s0);
      COL_ADC_RATE: return wide_t'(adc_rate);
      COL_PCS_DATA: return wide_t'(pcs_data);
      COL_PCS_LOWCONF: return wide_t'(pcs_lowconf);
      COL_PCS_MARKER: return wide_t'(pcs_marker);
      COL_PCS_VALID: return wide_t'(pcs_valid);
      COL_CSR_EPOCH: return wide_t'(out_csr_epoch);
      COL_CSR_TS: return wide_t'(out_csr_ts);
      default: return '0;
    endcase
  endfunction

  task automatic drive_input(input int column, input wide_t value);
    case (column)
      COL_ADC_VALID: adc_valid = value[0];
      COL_TS_ARM: csr_out_ts_arm = value[0];
      COL_LANE_EPOCH: csr_lane_epoch = value[0];
      COL_LANE_CFG: csr_lane_cfg = value[$bits(hrx_cfg_t)-1:0];
      COL_PI_CODE: pi_code = value[HRX_PI_W-1:0];
      COL_EYE_OFFSET: lf_out_eye_offset_s7 = value[0];
      COL_SEQ_CTRL: seq_lane_ctrl = value[$bits(hrx_seq_ctrl_t)-1:0];
      COL_SIDE_S56: mlse_out_side_s56 = value[$bits(hrx_side_t)-1:0];
      COL_DEC_S56: mlse_out_dec_s56 = value[$bits(mlse_out_dec_s56)-1:0];
      default: ;
    endcase
  endtask

  task automatic drive_reset_values();
    adc_valid = 1'b0;
    csr_out_ts_arm = 1'b0;
    csr_lane_epoch = 1'b0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
    pi_code = '0;
    lf_out_eye_offset_s7 = 1'b0;
    seq_lane_ctrl = '0;
    mlse_out_side_s56 = '0;
    mlse_out_dec_s56 = '0;
  endtask

  function automatic int column_of(input string name);
    for (int c = 0; c < COL_COUNT; c++) begin
      if (column_name[c] == name) return c;
    end
    return -1;
  endfunction

  // Ports by column name
  class out_replay extends hrx_replay;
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
    out_replay replay;

    column_width = '{
        1,
        1,
        1,
        $bits(hrx_cfg_t),
        HRX_PI_W,
        1,
        $bits(hrx_seq_ctrl_t),
        $bits(hrx_side_t),
        $bits(mlse_out_dec_s56),
        1,
        1,
        2 * SYMBOLS,
        SYMBOLS,
        1,
        1,
        1,
        $bits(hrx_ts_status_t)
    };

    if (!$value$plusargs("cases=%s", cases_dir)) begin
      cases_dir = "dv/tests/cases/out";
    end

    replay = new();
    replay.run_all(cases_dir, $sformatf("*_s%0d.vec", SYMBOLS));
    passed += replay.passed;
    failed += replay.failed;

    finish_run();
  end

endmodule
