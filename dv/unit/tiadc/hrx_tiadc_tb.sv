// Replays the reference model's hrx_tiadc vectors and compares every output bit
module hrx_tiadc_tb;
  import hrx_pkg::*;
  import hrx_unit_pkg::*;

  parameter int SYMBOLS = 144;
  parameter int ADC_SLICES = SYMBOLS >= 48 ? 48 : SYMBOLS;

  localparam int WordW = 4096;
  localparam int WatchdogCycles = 200000;
  localparam int MaxReports = 20;

  typedef logic [WordW-1:0] word_t;

  logic clk;
  logic rst_n;
  hrx_sample_t [SYMBOLS-1:0] adc_sample;
  hrx_side_t top_tiadc_side_s0;
  hrx_cfg_t csr_lane_cfg;
  hrx_seq_ctrl_t seq_lane_ctrl;
  hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1;
  hrx_side_t tiadc_ffe_side_s1;
  hrx_trim_code_t [ADC_SLICES-1:0] trim_offset;
  hrx_trim_code_t [ADC_SLICES-1:0] trim_gain;
  hrx_trim_code_t [ADC_SLICES-1:0] trim_skew;
  hrx_trim_t [ADC_SLICES-1:0] tiadc_csr_trim;

  hrx_tiadc #(
      .SYMBOLS(SYMBOLS),
      .ADC_SLICES(ADC_SLICES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_sample(adc_sample),
      .top_tiadc_side_s0(top_tiadc_side_s0),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .tiadc_ffe_sample_s1(tiadc_ffe_sample_s1),
      .tiadc_ffe_side_s1(tiadc_ffe_side_s1),
      .trim_offset(trim_offset),
      .trim_gain(trim_gain),
      .trim_skew(trim_skew),
      .tiadc_csr_trim(tiadc_csr_trim)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int passed;
  int failed;
  int cycles;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog: no result after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

  // Port access by column name
  function automatic int port_width(input string name);
    case (name)
      "adc_sample": return $bits(adc_sample);
      "top_tiadc_side_s0": return $bits(top_tiadc_side_s0);
      "csr_lane_cfg": return $bits(csr_lane_cfg);
      "seq_lane_ctrl": return $bits(seq_lane_ctrl);
      "tiadc_ffe_sample_s1": return $bits(tiadc_ffe_sample_s1);
      "tiadc_ffe_side_s1": return $bits(tiadc_ffe_side_s1);
      "trim_offset": return $bits(trim_offset);
      "trim_gain": return $bits(trim_gain);
      "trim_skew": return $bits(trim_skew);
      "tiadc_csr_trim": return $bits(tiadc_csr_trim);
      default: return -1;
    endcase
  endfunction

  function automatic bit is_output(input string name);
    return name == "tiadc_ffe_sample_s1" || name == "tiadc_ffe_side_s1" ||
        name == "trim_offset" || name == "trim_gain" || name == "trim_skew" ||
        name == "tiadc_csr_trim";
  endfunction

  task automatic drive(input string name, input word_t value);
    case (name)
      "adc_sample": adc_sample = value[$bits(adc_sample)-1:0];
      "top_tiadc_side_s0": top_tiadc_side_s0 = value[$bits(top_tiadc_side_s0)-1:0];
      "csr_lane_cfg": csr_lane_cfg = value[$bits(csr_lane_cfg)-1:0];
      "seq_lane_ctrl": seq_lane_ctrl = value[$bits(seq_lane_ctrl)-1:0];
      default: ;
    endcase
  endtask

  function automatic word_t observe(input string name);
    case (name)
      "tiadc_ffe_sample_s1": return word_t'(tiadc_ffe_sample_s1);
      "tiadc_ffe_side_s1": return word_t'(tiadc_ffe_side_s1);
      "trim_offset": return word_t'(trim_offset);
      "trim_gain": return word_t'(trim_gain);
      "trim_skew": return word_t'(trim_skew);
      "tiadc_csr_trim": return word_t'(tiadc_csr_trim);
      default: return '0;
    endcase
  endfunction

  task automatic drive_idle();
    adc_sample = '0;
    top_tiadc_side_s0 = '0;
    csr_lane_cfg = HRX_CFG_DEFAULT;
    seq_lane_ctrl = '0;
  endtask

  task automatic run_file(input string path);
    int fd;
    string line;
    string tokens[$];
    string columns[$];
    int widths[$];
    int row;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("cannot open %s", path);
      failed++;
      return;
    end

    drive_idle();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    row   = 0;

    while ($fgets(
        line, fd
    ) > 0) begin
      hrx_split_tokens(line, tokens);
      if (tokens.size() == 0) continue;
      if (tokens[0] == "#") begin
        if (tokens.size() > 1 && tokens[1] == "columns:") begin
          columns.delete();
          for (int i = 2; i < tokens.size(); i++) begin
            columns.push_back(tokens[i]);
            if (port_width(tokens[i]) < 0) begin
              $display("%s: unknown column %s", path, tokens[i]);
              failed++;
            end
          end
        end else if (tokens.size() > 1 && tokens[1] == "widths:") begin
          widths.delete();
          for (int i = 2; i < tokens.size(); i++) widths.push_back(tokens[i].atoi());
        end
        continue;
      end
      if (tokens[0].getc(0) == "#") continue;

      if (tokens.size() != columns.size()) begin
        $display("%s row %0d: %0d tokens for %0d columns", path, row, tokens.size(),
                 columns.size());
        failed++;
        break;
      end

      if (row == 0) begin
        for (int i = 0; i < columns.size() && i < widths.size(); i++) begin
          if (widths[i] != port_width(columns[i])) begin
            $display("%s: column %s is %0d bits, port is %0d", path, columns[i], widths[i],
                     port_width(columns[i]));
            failed++;
          end
        end
      end

      for (int i = 0; i < columns.size(); i++) begin
        word_t value;
        if (is_output(columns[i]) || tokens[i] == "-") continue;
        void'($sscanf(tokens[i], "%h", value));
        drive(columns[i], value);
      end

      #1;
      for (int i = 0; i < columns.size(); i++) begin
        word_t expected;
        word_t seen;
        if (!is_output(columns[i]) || tokens[i] == "-") continue;
        void'($sscanf(tokens[i], "%h", expected));
        seen = observe(columns[i]);
        if (seen === expected) begin
          passed++;
        end else begin
          failed++;
          if (failed <= MaxReports) begin
            $display("%s row %0d %s: expected %0h", path, row, columns[i], expected);
            $display("%s row %0d %s: seen     %0h", path, row, columns[i], seen);
          end
        end
      end

      row++;
      cycles++;
      @(negedge clk);
    end
    $fclose(fd);
    $display("%s: %0d rows", path, row);
    if (row == 0) begin
      $display("%s: no rows", path);
      failed++;
    end
  endtask

  initial begin
    string dir;
    string list_path;
    string path;
    int list_fd;
    int files;

    passed = 0;
    failed = 0;
    cycles = 0;
    files  = 0;
    drive_idle();
    rst_n = 1'b0;

    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases/tiadc";
    list_path = "tiadc_cases.txt";
    void'($system($sformatf("ls -1 %s/*_s%0d.vec > %s 2>/dev/null", dir, SYMBOLS, list_path)));
    list_fd = $fopen(list_path, "r");
    if (list_fd != 0) begin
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
    end

    if (files == 0) begin
      $display("no vector files %s/*_s%0d.vec", dir, SYMBOLS);
      failed++;
    end
    $display("%0d files, %0d cycles", files, cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

endmodule
