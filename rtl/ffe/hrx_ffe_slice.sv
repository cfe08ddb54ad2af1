// One FFE output symbol.
// The 24 products of a 7-bit sample and a 9-bit tap and the rounding constant
// go into one tree of 3:2 compressors, and the carry-save pair is registered
// at s2. Stage s3 adds the pair, drops six fraction bits and saturates.
module hrx_ffe_slice
  import hrx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input hrx_sample_t [HRX_FFE_TAPS-1:0] ffe_slice_window_s1,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] ffe_slice_tap_s1,
    output hrx_y_t slice_ffe_y_s3
);

  localparam int SumW = HRX_FFE_SUM_W;
  localparam int ProductW = HRX_ADC_W + HRX_TAP_W;
  localparam int Rows = HRX_FFE_TAPS + 1;
  localparam int QuotientW = SumW - HRX_FFE_SHIFT;
  localparam logic signed [QuotientW-1:0] YMax = QuotientW'(2 ** (HRX_Y_W - 1) - 1);
  localparam logic signed [QuotientW-1:0] YMin = QuotientW'(-(2 ** (HRX_Y_W - 1)));

  typedef logic [SumW-1:0] sum_t;

  function automatic int level_rows(input int level);
    int rows;
    rows = Rows;
    for (int l = 0; l < level; l++) rows = rows / 3 * 2 + rows % 3;
    return rows;
  endfunction

  function automatic int tree_levels();
    int levels;
    levels = 0;
    while (level_rows(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int Levels = tree_levels();

  // Narrow products, sign-extended into the sum width
  sum_t tree_in[Rows];

  always_comb begin
    for (int j = 0; j < HRX_FFE_TAPS; j++) begin
      logic signed [ProductW-1:0] sample;
      logic signed [ProductW-1:0] tap;
      sample = ProductW'(signed'(ffe_slice_window_s1[j]));
      tap = ProductW'(signed'(ffe_slice_tap_s1[j]));
      tree_in[j] = SumW'(sample * tap);
    end
    tree_in[Rows-1] = sum_t'(1) << (HRX_FFE_SHIFT - 1);
  end

  // Carry-save tree
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int InRows = level_rows(level);
    sum_t row[InRows];

    if (level == 0) begin : g_leaves
      assign row = tree_in;
    end else begin : g_compress
      localparam int PrevRows = level_rows(level - 1);
      localparam int Groups = PrevRows / 3;

      for (genvar g = 0; g < Groups; g++) begin : g_csa
        sum_t a;
        sum_t b;
        sum_t c;
        assign a = g_level[level-1].row[3*g];
        assign b = g_level[level-1].row[3*g+1];
        assign c = g_level[level-1].row[3*g+2];
        assign row[2*g] = a ^ b ^ c;
        assign row[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar r = 0; r < PrevRows % 3; r++) begin : g_pass
        assign row[2*Groups+r] = g_level[level-1].row[3*Groups+r];
      end
    end
  end

  // s2 carry-save pair
  sum_t sum_s2;
  sum_t carry_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_s2   <= '0;
      carry_s2 <= '0;
    end else begin
      sum_s2   <= g_level[Levels].row[0];
      carry_s2 <= g_level[Levels].row[1];
    end
  end

  // Final add, scale and saturate
  // The fraction bits of the total are dropped by the scaling
  /* verilator lint_off UNUSEDSIGNAL */
  sum_t total_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [QuotientW-1:0] quotient_s2;
  hrx_y_t y_s2;

  assign total_s2 = sum_s2 + carry_s2;
  assign quotient_s2 = total_s2[SumW-1:HRX_FFE_SHIFT];

  always_comb begin
    if (quotient_s2 > YMax) begin
      y_s2 = HRX_Y_W'(YMax);
    end else if (quotient_s2 < YMin) begin
      y_s2 = HRX_Y_W'(YMin);
    end else begin
      y_s2 = quotient_s2[HRX_Y_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_ffe_y_s3 <= '0;
    end else begin
      slice_ffe_y_s3 <= y_s2;
    end
  end

endmodule
