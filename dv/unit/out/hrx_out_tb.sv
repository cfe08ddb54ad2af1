// Vector replay test of hrx_out
module hrx_out_tb
  import hrx_pkg::*;
  import hrx_unit_pkg::*;
#(
    parameter int SYMBOLS = 144
);

  localparam int MAX_W = 4096;
  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 3;

  typedef logic [MAX_W-1:0] wide_t;

  // Port order of the vector columns, inputs first
  typedef enum int {
    COL_ADC_VALID,
    COL_TS_ARM,
    COL_LANE_EPOCH,
    COL_LANE_CFG,
    COL_PI_CODE,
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

  logic clk;
  logic rst_n;
  logic adc_valid;
  logic csr_out_ts_arm;
  logic csr_lane_epoch;
  hrx_cfg_t csr_lane_cfg;
  hrx_pi_t pi_code;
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

  int cycle_count;
  int passed;
  int failed;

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

  // Watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) begin
      abort($sformatf("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES));
    end
  end

  // A vector file that cannot be read is a failure, reported with the totals
  task automatic abort(input string message);
    $display("FAIL %s", message);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1);
  endtask

  task automatic tick();
    #5 clk = 1'b1;
    #5 clk = 1'b0;
  endtask

  // Hex token to a wide value; returns 0 on a bad digit
  function automatic bit parse_hex(input string token, output wide_t value);
    value = '0;
    for (int i = 0; i < token.len(); i++) begin
      int c;
      logic [3:0] digit;
      c = int'(token.getc(i));
      if (c >= "0" && c <= "9") digit = 4'(c - "0");
      else if (c >= "a" && c <= "f") digit = 4'(c - "a" + 10);
      else if (c >= "A" && c <= "F") digit = 4'(c - "A" + 10);
      else if (c == "_") continue;
      else return 1'b0;
      value = {value[MAX_W-5:0], digit};
    end
    return 1'b1;
  endfunction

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
      COL_SEQ_CTRL: seq_lane_ctrl = value[$bits(hrx_seq_ctrl_t)-1:0];
      COL_SIDE_S56: mlse_out_side_s56 = value[$bits(hrx_side_t)-1:0];
      COL_DEC_S56: mlse_out_dec_s56 = value[$bits(mlse_out_dec_s56)-1:0];
      default: ;
    endcase
  endtask

  function automatic string hex_of(input wide_t value, input int width);
    string text;
    int digits;
    digits = (width + 3) / 4;
    text   = "";
    for (int i = digits - 1; i >= 0; i--) begin
      text = {text, $sformatf("%h", value[4*i+:4])};
    end
    return text;
  endfunction

  // Apply reset while holding the inputs at zero. Release it between edges,
  // so the next cycle is the first vector line.
  task automatic reset_dut();
    rst_n = 1'b0;
    adc_valid = 1'b0;
    csr_out_ts_arm = 1'b0;
    csr_lane_epoch = 1'b0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
    pi_code = '0;
    seq_lane_ctrl = '0;
    mlse_out_side_s56 = '0;
    mlse_out_dec_s56 = '0;
    repeat (RESET_CYCLES) tick();
    #2 rst_n = 1'b1;
  endtask

  task automatic run_file(input string path);
    int fd;
    int line_number;
    int cycle;
    int map[$];
    string line;
    string tokens[$];
    wide_t value;
    wide_t actual;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      abort($sformatf("cannot open %s", path));
    end

    reset_dut();
    line_number = 0;
    cycle = 0;
    map.delete();

    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      hrx_split_tokens(line, tokens);
      if (tokens.size() == 0) continue;

      // Comments and the column header
      if (tokens[0].substr(0, 0) == "#") begin
        if (tokens.size() > 1 && (tokens[0] == "#" && tokens[1] == "columns:" ||
                                  tokens[0] == "#columns:")) begin
          int first;
          bit seen  [COL_COUNT];
          first = (tokens[0] == "#") ? 2 : 1;
          for (int i = first; i < tokens.size(); i++) begin
            int found;
            found = -1;
            for (int c = 0; c < COL_COUNT; c++) begin
              if (tokens[i] == column_name[c]) found = c;
            end
            if (found < 0) begin
              abort($sformatf("%s:%0d: unknown column %s", path, line_number, tokens[i]));
            end
            map.push_back(found);
            seen[found] = 1'b1;
          end
          for (int c = 0; c < COL_COUNT; c++) begin
            if (!seen[c]) begin
              abort($sformatf("%s: column %s missing", path, column_name[c]));
            end
          end
        end
        continue;
      end

      if (map.size() == 0) begin
        abort($sformatf("%s:%0d: data before the columns line", path, line_number));
      end
      if (tokens.size() != map.size()) begin
        abort($sformatf(
              "%s:%0d: %0d tokens for %0d columns", path, line_number, tokens.size(), map.size()));
      end

      // Inputs of this cycle
      for (int i = 0; i < map.size(); i++) begin
        if (map[i] < FIRST_OUTPUT) begin
          if (!parse_hex(tokens[i], value)) begin
            abort($sformatf("%s:%0d: bad input token %s", path, line_number, tokens[i]));
          end
          drive_input(map[i], value);
        end
      end
      #1;

      // Outputs of this cycle, before the edge
      for (int i = 0; i < map.size(); i++) begin
        if (map[i] >= FIRST_OUTPUT && tokens[i] != "-") begin
          if (!parse_hex(tokens[i], value)) begin
            abort($sformatf("%s:%0d: bad output token %s", path, line_number, tokens[i]));
          end
          actual = output_value(map[i]);
          if (actual == value) begin
            passed++;
          end else begin
            failed++;
            if (failed <= MAX_ERRORS_SHOWN) begin
              $display("FAIL %s cycle %0d %s: expected %s got %s", path, cycle, column_name[map[i]],
                       hex_of(value, column_width[map[i]]), hex_of(actual, column_width[map[i]]));
            end
          end
        end
      end

      tick();
      cycle++;
    end
    $fclose(fd);
    $display("%s: %0d cycles", path, cycle);
    if (cycle == 0) begin
      failed++;
      $display("FAIL %s holds no cycles", path);
    end
  endtask

  initial begin
    string cases_dir;
    string list_path;
    string path;
    int list_fd;
    int files;

    column_width = '{
        1,
        1,
        1,
        $bits(hrx_cfg_t),
        HRX_PI_W,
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

    clk = 1'b0;
    cycle_count = 0;
    passed = 0;
    failed = 0;

    if (!$value$plusargs("cases=%s", cases_dir)) begin
      cases_dir = "dv/tests/cases/out";
    end

    // The vector files of this width, listed by the shell
    list_path = "hrx_out_cases.txt";
    void'($system(
        $sformatf("ls -1 %s/*_s%0d.vec > %s 2>/dev/null", cases_dir, SYMBOLS, list_path)
    ));
    list_fd = $fopen(list_path, "r");
    if (list_fd == 0) begin
      abort($sformatf("cannot list vectors in %s", cases_dir));
    end

    files = 0;
    while ($fgets(
        path, list_fd
    ) > 0) begin
      string tokens[$];
      hrx_split_tokens(path, tokens);
      if (tokens.size() == 0) continue;
      run_file(tokens[0]);
      files++;
    end
    $fclose(list_fd);

    if (files == 0) begin
      $display("no vectors *_s%0d.vec in %s", SYMBOLS, cases_dir);
      failed++;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
