// Vector replay test of hrx_pd
module hrx_pd_tb;
  import hrx_pkg::*;
  import hrx_unit_pkg::*;

  parameter int SYMBOLS = 144;

  localparam int VALUE_W = 4096;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int REPORT_LIMIT = 20;

  logic clk;
  logic rst_n;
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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int cycles;
  int passed;
  int failed;

  // Watchdog
  initial begin
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
  end

  // Port access by column name
  function automatic int port_width(input string name);
    case (name)
      "rst_n": return 1;
      "mlse_pd_side_s4": return $bits(mlse_pd_side_s4);
      "mlse_pd_dec_s4": return $bits(mlse_pd_dec_s4);
      "csr_lane_cfg": return $bits(csr_lane_cfg);
      "pd_lf_cs_s5": return $bits(pd_lf_cs_s5);
      default: return -1;
    endcase
  endfunction

  function automatic bit port_is_output(input string name);
    return name == "pd_lf_cs_s5";
  endfunction

  task automatic drive_port(input string name, input logic [VALUE_W-1:0] value);
    case (name)
      "rst_n": rst_n = value[0];
      "mlse_pd_side_s4": mlse_pd_side_s4 = value[$bits(mlse_pd_side_s4)-1:0];
      "mlse_pd_dec_s4": mlse_pd_dec_s4 = value[$bits(mlse_pd_dec_s4)-1:0];
      "csr_lane_cfg": csr_lane_cfg = value[$bits(csr_lane_cfg)-1:0];
      default: $fatal(1, "no input port %s", name);
    endcase
  endtask

  function automatic logic [VALUE_W-1:0] sample_port(input string name);
    case (name)
      "pd_lf_cs_s5": return VALUE_W'(pd_lf_cs_s5);
      default: return 'x;
    endcase
  endfunction

  task automatic apply_reset();
    rst_n = 1'b0;
    mlse_pd_side_s4 = '0;
    mlse_pd_dec_s4 = '0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One vector file, one line per cycle from reset release
  task automatic run_file(input string path);
    int file;
    int line_number;
    int file_failed;
    string line;
    string tokens[$];
    string columns[$];
    int widths[$];
    logic [VALUE_W-1:0] value;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    apply_reset();
    line_number = 0;
    file_failed = 0;

    while ($fgets(
        line, file
    ) > 0) begin
      line_number++;
      hrx_split_tokens(line, tokens);
      if (tokens.size() == 0) continue;

      if (tokens[0] == "#") begin
        if (tokens.size() > 1 && tokens[1] == "columns:") begin
          columns.delete();
          for (int i = 2; i < tokens.size(); i++) begin
            if (port_width(tokens[i]) < 0) $fatal(1, "%s: unknown column %s", path, tokens[i]);
            columns.push_back(tokens[i]);
          end
        end else if (tokens.size() > 1 && tokens[1] == "widths:") begin
          widths.delete();
          for (int i = 2; i < tokens.size(); i++) widths.push_back(tokens[i].atoi());
        end
        continue;
      end

      if (columns.size() == 0)
        $fatal(1, "%s:%0d: cycle before the columns line", path, line_number);
      if (tokens.size() != columns.size()) begin
        $fatal(1, "%s:%0d: %0d tokens for %0d columns", path, line_number, tokens.size(),
               columns.size());
      end
      foreach (widths[i]) begin
        if (i < columns.size() && widths[i] != port_width(columns[i])) begin
          $fatal(1, "%s: column %s is %0d bits, the port %0d", path, columns[i], widths[i],
                 port_width(columns[i]));
        end
      end

      // Inputs of this cycle
      foreach (columns[i]) begin
        if (!port_is_output(columns[i]) && tokens[i] != "-") begin
          value = '0;
          void'($sscanf(tokens[i], "%h", value));
          drive_port(columns[i], value);
        end
      end

      // Outputs of this cycle, then the edge
      #1;
      foreach (columns[i]) begin
        if (port_is_output(columns[i]) && tokens[i] != "-") begin
          value = '0;
          void'($sscanf(tokens[i], "%h", value));
          if (sample_port(columns[i]) === value) begin
            passed++;
          end else begin
            failed++;
            file_failed++;
            if (file_failed <= REPORT_LIMIT) begin
              $display("FAIL %s:%0d %s expected %0h got %0h", path, line_number, columns[i], value,
                       sample_port(columns[i]));
            end
          end
        end
      end
      @(negedge clk);
    end
    $fclose(file);
    $display("%s: %0d failures", path, file_failed);
  endtask

  initial begin
    string cases_dir;
    string list_path;
    string path;
    int list;
    int files;

    passed = 0;
    failed = 0;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases/pd";
    list_path = $sformatf("hrx_pd_tb_s%0d.list", SYMBOLS);
    void'($system($sformatf("ls %s/*_s%0d.vec > %s 2>/dev/null", cases_dir, SYMBOLS, list_path)));

    list = $fopen(list_path, "r");
    if (list == 0) $fatal(1, "cannot read the case list %s", list_path);
    files = 0;
    while ($fgets(
        path, list
    ) > 0) begin
      string names[$];
      hrx_split_tokens(path, names);
      if (names.size() == 0) continue;
      run_file(names[0]);
      files++;
    end
    $fclose(list);

    if (files == 0) $fatal(1, "no vector files *_s%0d.vec in %s", SYMBOLS, cases_dir);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

endmodule
