// Helpers shared by the unit testbenches that replay vector files
package hrx_unit_pkg;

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

endpackage
