// Vector-file replay shared by the unit testbenches
package hrx_unit_pkg;

  localparam int HRX_REPLAY_W = 4096;

  typedef logic [HRX_REPLAY_W-1:0] hrx_replay_word_t;

  // Whitespace-separated tokens of one vector-file line
  function automatic void hrx_split_tokens(input string line, ref string tokens[$]);
    string token;
    tokens.delete();
    token = "";
    for (int i = 0; i < line.len(); i++) begin
      byte c;
      c = line.getc(i);
      if (c == " " || c == "\t" || c == "\n" || c == 8'd13) begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(c)};
      end
    end
    if (token.len() > 0) tokens.push_back(token);
  endfunction

  // Hex token to a value. A bad digit or a value wider than its port means
  // the columns are out of step, so the caller fails the file.
  function automatic bit hrx_parse_hex(input string token, input int width,
                                       output hrx_replay_word_t value);
    value = '0;
    if (token.len() == 0) return 1'b0;
    for (int i = 0; i < token.len(); i++) begin
      byte c;
      logic [3:0] digit;
      c = token.getc(i);
      if (c >= "0" && c <= "9") digit = 4'(c - 8'h30);
      else if (c >= "a" && c <= "f") digit = 4'(c - 8'h57);
      else if (c >= "A" && c <= "F") digit = 4'(c - 8'h37);
      else if (c == "_") continue;
      else return 1'b0;
      if (value[HRX_REPLAY_W-1-:4] != 4'h0) return 1'b0;
      value = {value[HRX_REPLAY_W-5:0], digit};
    end
    return (width >= HRX_REPLAY_W) || ((value >> width) == '0);
  endfunction

  function automatic string hrx_hex_of(input hrx_replay_word_t value, input int width);
    string text;
    text = "";
    for (int i = (width + 3) / 4 - 1; i >= 0; i--) text = {text, $sformatf("%h", value[4*i+:4])};
    return text;
  endfunction

  // A testbench extends this class with its ports by column name, its reset
  // and its clock step. Every line of a vector file is one cycle from reset
  // release. Inputs are driven, outputs compared 1 time unit later, then the
  // clock advances. A "-" token leaves the input alone or skips the compare.
  virtual class hrx_replay;
    int passed;
    int failed;
    int files;
    int cycles;
    int report_limit;
    string required[$];

    function new();
      passed = 0;
      failed = 0;
      files = 0;
      cycles = 0;
      report_limit = 20;
    endfunction

    pure virtual function int port_width(input string name);
    pure virtual function bit port_is_output(input string name);
    pure virtual task drive_port(input string name, input hrx_replay_word_t value);
    pure virtual function hrx_replay_word_t sample_port(input string name);
    pure virtual task start_file();
    pure virtual task advance_cycle();

    function void fail(input string message);
      failed++;
      if (failed <= report_limit) $display("FAIL %s", message);
    endfunction

    // Column header and widths line, in either order. The widths are
    // checked against the ports once both are known.
    function bit read_header(input string path, input int line_number, ref string tokens[$],
                             ref string columns[$], ref int widths[$]);
      int first;
      if (tokens[0] == "#columns:") first = 1;
      else if (tokens.size() > 1 && tokens[0] == "#" && tokens[1] == "columns:") first = 2;
      else first = 0;

      if (first > 0) begin
        columns.delete();
        for (int i = first; i < tokens.size(); i++) begin
          if (port_width(tokens[i]) < 0) begin
            fail($sformatf("%s:%0d: unknown column %s", path, line_number, tokens[i]));
            return 1'b0;
          end
          columns.push_back(tokens[i]);
        end
        foreach (required[r]) begin
          bit found;
          found = 1'b0;
          foreach (columns[i]) found |= columns[i] == required[r];
          if (!found) begin
            fail($sformatf("%s: column %s missing", path, required[r]));
            return 1'b0;
          end
        end
      end

      if (tokens.size() > 1 && tokens[0] == "#" && tokens[1] == "widths:") begin
        widths.delete();
        for (int i = 2; i < tokens.size(); i++) widths.push_back(tokens[i].atoi());
      end
      return 1'b1;
    endfunction

    function bit widths_match(input string path, ref string columns[$], ref int widths[$]);
      if (widths.size() == 0) return 1'b1;
      if (widths.size() != columns.size()) begin
        fail($sformatf("%s: %0d widths for %0d columns", path, widths.size(), columns.size()));
        return 1'b0;
      end
      foreach (columns[i]) begin
        if (widths[i] != port_width(columns[i])) begin
          fail($sformatf("%s: column %s is %0d bits, the port %0d", path, columns[i], widths[i],
                         port_width(columns[i])));
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    task run_file(input string path);
      int fd;
      int line_number;
      int rows;
      string line;
      string tokens[$];
      string columns[$];
      int widths[$];
      hrx_replay_word_t value;
      hrx_replay_word_t seen;
      bit bad_token;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open %s", path));
        return;
      end
      start_file();
      line_number = 0;
      rows = 0;

      while ($fgets(line, fd) > 0) begin
        line_number++;
        hrx_split_tokens(line, tokens);
        if (tokens.size() == 0) continue;
        if (tokens[0].getc(0) == "#") begin
          if (!read_header(path, line_number, tokens, columns, widths)) break;
          continue;
        end

        if (columns.size() == 0) begin
          fail($sformatf("%s:%0d: data before the columns line", path, line_number));
          break;
        end
        if (rows == 0 && !widths_match(path, columns, widths)) break;
        if (tokens.size() != columns.size()) begin
          fail($sformatf("%s:%0d: %0d tokens for %0d columns", path, line_number, tokens.size(),
                         columns.size()));
          break;
        end

        // Inputs of this cycle
        bad_token = 1'b0;
        foreach (columns[i]) begin
          if (port_is_output(columns[i]) || tokens[i] == "-") continue;
          if (hrx_parse_hex(tokens[i], port_width(columns[i]), value)) begin
            drive_port(columns[i], value);
          end else begin
            fail($sformatf("%s:%0d: bad token %s for %s", path, line_number, tokens[i],
                           columns[i]));
            bad_token = 1'b1;
          end
        end
        if (bad_token) break;
        #1;

        // Outputs of this cycle, before the edge
        foreach (columns[i]) begin
          if (!port_is_output(columns[i]) || tokens[i] == "-") continue;
          if (!hrx_parse_hex(tokens[i], port_width(columns[i]), value)) begin
            fail($sformatf("%s:%0d: bad token %s for %s", path, line_number, tokens[i],
                           columns[i]));
            continue;
          end
          seen = sample_port(columns[i]);
          if (seen === value) begin
            passed++;
          end else begin
            fail($sformatf("%s:%0d %s: expected %s got %s", path, line_number, columns[i],
                           hrx_hex_of(value, port_width(columns[i])),
                           hrx_hex_of(seen, port_width(columns[i]))));
          end
        end

        advance_cycle();
        rows++;
        cycles++;
      end
      $fclose(fd);
      $display("%s: %0d cycles", path, rows);
      if (rows == 0) fail($sformatf("%s holds no cycles", path));
    endtask

    // Every file of the directory that matches the pattern, in name order
    task run_all(input string dir, input string pattern);
      int list;
      string list_path;
      string path;
      list_path = "replay_files.list";
      void'($system($sformatf("ls -1 %s/%s > %s 2>/dev/null", dir, pattern, list_path)));
      list = $fopen(list_path, "r");
      if (list != 0) begin
        while ($fgets(path, list) > 0) begin
          string names[$];
          hrx_split_tokens(path, names);
          if (names.size() == 0) continue;
          run_file(names[0]);
          files++;
        end
        $fclose(list);
      end
      if (files == 0) fail($sformatf("no vector files %s/%s", dir, pattern));
      $display("%0d files, %0d cycles", files, cycles);
    endtask

  endclass

endpackage
