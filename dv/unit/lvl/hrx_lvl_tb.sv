// Vector replay test of hrx_lvl
module hrx_lvl_tb
  import hrx_pkg::*;
  import hrx_unit_pkg::*;
#(
    parameter int SYMBOLS = 144
);

  localparam int MAX_W = 2048;
  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 3;

  typedef logic [MAX_W-1:0] wide_t;

  // Ports in column order, inputs first
  typedef enum int {
    COL_SIDE_S4,
    COL_DEC_S4,
    COL_Y_S4,
    COL_LANE_CFG,
    COL_SEQ_CTRL,
    COL_SPARSE,
    COL_TBL,
    COL_ERRORS_S5,
    COL_VALID_S5,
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
      "lvl_mlse_tbl",
      "lvl_seq_errors_s5",
      "lvl_seq_valid_s5"
  };

  int column_width[COL_COUNT];

  logic clk;
  logic rst_n;
  hrx_side_t mlse_pd_side_s4;
  hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4;
  hrx_y_t [SYMBOLS-1:0] mlse_lvl_y_s4;
  hrx_cfg_t csr_lane_cfg;
  hrx_seq_ctrl_t seq_lane_ctrl;
  logic lf_lvl_sparse;
  hrx_lvl_tbl_t lvl_mlse_tbl;
  logic [7:0] lvl_seq_errors_s5;
  logic lvl_seq_valid_s5;

  int cycle_count;
  int passed;
  int failed;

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
      .lvl_mlse_tbl(lvl_mlse_tbl),
      .lvl_seq_errors_s5(lvl_seq_errors_s5),
      .lvl_seq_valid_s5(lvl_seq_valid_s5)
  );

  // Watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) begin
      abort($sformatf("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES));
    end
  end

  // A file that cannot be used counts as a failure and ends the run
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

  // Hex token to a value of the given width. A bad digit or a value wider
  // than its port means the columns are out of step, so both fail.
  function automatic bit parse_hex(input string token, input int width, output wide_t value);
    value = '0;
    for (int i = 0; i < token.len(); i++) begin
      byte c;
      logic [3:0] digit;
      c = token.getc(i);
      if (c >= "0" && c <= "9") digit = 4'(c - 8'h30);
      else if (c >= "a" && c <= "f") digit = 4'(c - 8'h57);
      else if (c >= "A" && c <= "F") digit = 4'(c - 8'h37);
      else if (c == "_") continue;
      else return 1'b0;
      if (value[MAX_W-1-:4] != 4'h0) return 1'b0;
      value = {value[MAX_W-5:0], digit};
    end
    return (width >= MAX_W) || ((value >> width) == '0);
  endfunction

  function automatic wide_t output_value(input int column);
    case (column)
      COL_TBL: return wide_t'(lvl_mlse_tbl);
      COL_ERRORS_S5: return wide_t'(lvl_seq_errors_s5);
      COL_VALID_S5: return wide_t'(lvl_seq_valid_s5);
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
      default: ;
    endcase
  endtask

  function automatic string hex_of(input wide_t value, input int width);
    string text;
    text = "";
    for (int i = (width + 3) / 4 - 1; i >= 0; i--) begin
      text = {text, $sformatf("%h", value[4*i+:4])};
    end
    return text;
  endfunction

  // Reset with the inputs at their reset-time values, released between
  // edges so that the next cycle is the first vector line
  task automatic reset_dut();
    rst_n = 1'b0;
    mlse_pd_side_s4 = '0;
    mlse_pd_dec_s4 = '0;
    mlse_lvl_y_s4 = '0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
    seq_lane_ctrl = '0;
    lf_lvl_sparse = 1'b0;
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
          if (!parse_hex(tokens[i], column_width[map[i]], value)) begin
            abort($sformatf("%s:%0d: bad input token %s", path, line_number, tokens[i]));
          end
          drive_input(map[i], value);
        end
      end
      #1;

      // Outputs of this cycle, before the edge
      for (int i = 0; i < map.size(); i++) begin
        if (map[i] >= FIRST_OUTPUT && tokens[i] != "-") begin
          if (!parse_hex(tokens[i], column_width[map[i]], value)) begin
            abort($sformatf("%s:%0d: bad output token %s", path, line_number, tokens[i]));
          end
          actual = output_value(map[i]);
          if (actual === value) begin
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
    int symbols_arg;

    column_width = '{
        $bits(hrx_side_t),
        $bits(mlse_pd_dec_s4),
        $bits(mlse_lvl_y_s4),
        $bits(hrx_cfg_t),
        $bits(hrx_seq_ctrl_t),
        1,
        $bits(hrx_lvl_tbl_t),
        8,
        1
    };

    clk = 1'b0;
    cycle_count = 0;
    passed = 0;
    failed = 0;

    if ($value$plusargs("symbols=%d", symbols_arg) && symbols_arg != SYMBOLS) begin
      abort($sformatf("built for %0d symbols, asked for %0d", SYMBOLS, symbols_arg));
    end
    if (!$value$plusargs("cases=%s", cases_dir)) begin
      cases_dir = "dv/tests/cases/lvl";
    end

    // The vector files of this width, listed by the shell
    list_path = "hrx_lvl_cases.txt";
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
      $display("FAIL no vectors *_s%0d.vec in %s", SYMBOLS, cases_dir);
      failed++;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
