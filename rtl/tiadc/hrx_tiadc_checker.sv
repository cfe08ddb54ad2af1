// Assertions for hrx_tiadc
module hrx_tiadc_checker
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int ADC_SLICES = 48,
    parameter int IntegW = 19,
    parameter int IntegFrac = 12,
    parameter int ResW = 11,
    parameter int OffsetErrW = 17,
    parameter int GainErrW = 20,
    parameter int SkewErrW = 21,
    parameter int CommonW = 33
) (
    input logic clk,
    input logic rst_n,
    input hrx_sample_t [SYMBOLS-1:0] adc_sample,
    input hrx_side_t top_tiadc_side_s0,
    input hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1,
    input hrx_side_t tiadc_ffe_side_s1,
    input hrx_trim_code_t [ADC_SLICES-1:0] trim_offset,
    input hrx_trim_code_t [ADC_SLICES-1:0] trim_gain,
    input hrx_trim_code_t [ADC_SLICES-1:0] trim_skew,
    input hrx_trim_t [ADC_SLICES-1:0] tiadc_csr_trim,
    input logic [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_tiadc_err_s5,
    input logic [HRX_FFE_POS_W-1:0] main_pos_s1,
    input logic [ADC_SLICES-1:0][IntegW-1:0] offset_integ,
    input logic [ADC_SLICES-1:0][IntegW-1:0] gain_integ,
    input logic [ADC_SLICES-1:0][IntegW-1:0] skew_integ,
    input logic [ADC_SLICES-1:0][ResW-1:0] offset_res,
    input logic [ADC_SLICES-1:0][ResW-1:0] gain_res,
    input logic [ADC_SLICES-1:0][OffsetErrW-1:0] offset_err_s8,
    input logic [CommonW-1:0] offset_common_s8,
    input logic [ADC_SLICES-1:0][GainErrW-1:0] gain_err_s4,
    input logic [ADC_SLICES-1:0][SkewErrW-1:0] skew_err_s4,
    input logic update_s8,
    input logic [2:0] update_enable_s4
);

  localparam int TrimMax = 2 ** (HRX_TRIM_W - 1) - 1;
  localparam int TrimMin = -(2 ** (HRX_TRIM_W - 1));

  function automatic int trim_of(input logic [IntegW-1:0] value);
    int whole;
    whole = int'(signed'(value)) >>> IntegFrac;
    if (whole > TrimMax) whole = TrimMax;
    if (whole < TrimMin) whole = TrimMin;
    return whole;
  endfunction

  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  // Correction recomputed from the residuals of the previous cycle
  hrx_sample_t [SYMBOLS-1:0] ref_sample_s0;
  hrx_sample_t [SYMBOLS-1:0] ref_sample_s1;

  always_comb begin
    for (int i = 0; i < SYMBOLS; i++) begin
      int x;
      int value;
      x = int'(signed'(adc_sample[i]));
      value = x * 4096 - x * int'(signed'(gain_res[i%ADC_SLICES]))
          - int'(signed'(offset_res[i%ADC_SLICES])) * 64 + 2048;
      value = value >>> 12;
      if (value > 63) value = 63;
      if (value < -64) value = -64;
      ref_sample_s0[i] = HRX_ADC_W'(value);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_sample_s1 <= '0;
    end else begin
      ref_sample_s1 <= ref_sample_s0;
    end
  end

  correction_matches :
  assert property (@(posedge clk) disable iff (!rst_n) tiadc_ffe_sample_s1 == ref_sample_s1);

  side_passes :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> tiadc_ffe_side_s1 == $past(
      top_tiadc_side_s0
  ));

  // Trims and residuals always follow the integrators
  logic [ADC_SLICES-1:0] trims_follow;
  logic [ADC_SLICES-1:0] residuals_follow;
  logic [ADC_SLICES-1:0] readback_follows;

  always_comb begin
    for (int s = 0; s < ADC_SLICES; s++) begin
      int offset_trim;
      int gain_trim;
      offset_trim = trim_of(offset_integ[s]);
      gain_trim = trim_of(gain_integ[s]);
      trims_follow[s] = int'(signed'(trim_offset[s])) == offset_trim
          && int'(signed'(trim_gain[s])) == gain_trim
          && int'(signed'(trim_skew[s])) == trim_of(skew_integ[s]);
      residuals_follow[s] =
          int'(signed'(offset_res[s])) ==
          ((int'(signed'(offset_integ[s])) - offset_trim * 4096) >>> 8)
          && int'(signed'(gain_res[s])) ==
          ((int'(signed'(gain_integ[s])) - gain_trim * 4096) >>> 8);
      readback_follows[s] = tiadc_csr_trim[s].offset == trim_offset[s]
          && tiadc_csr_trim[s].gain == trim_gain[s] && tiadc_csr_trim[s].skew == trim_skew[s];
    end
  end

  trims_are_integer_parts :
  assert property (@(posedge clk) disable iff (!rst_n) &trims_follow);

  residuals_are_remainders :
  assert property (@(posedge clk) disable iff (!rst_n) &residuals_follow);

  readback_is_live :
  assert property (@(posedge clk) disable iff (!rst_n) &readback_follows);

  trims_move_on_update :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !$past(
      update_s8
  ) |-> $stable(
      trim_offset
  ) && $stable(
      trim_gain
  ) && $stable(
      trim_skew
  ));

  // Integrators saturate and never wrap: each moves only in the direction of
  // its error, and not at all while frozen.
  logic [ADC_SLICES-1:0] offset_ok;
  logic [ADC_SLICES-1:0] gain_ok;
  logic [ADC_SLICES-1:0] skew_ok;
  logic [ADC_SLICES-1:0][IntegW-1:0] offset_before;
  logic [ADC_SLICES-1:0][IntegW-1:0] gain_before;
  logic [ADC_SLICES-1:0][IntegW-1:0] skew_before;
  logic [ADC_SLICES-1:0] offset_rising;
  logic [ADC_SLICES-1:0] gain_rising;
  logic [ADC_SLICES-1:0] skew_rising;
  logic [2:0] enable_before;
  logic update_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_before <= '0;
      gain_before   <= '0;
      skew_before   <= '0;
      offset_rising <= '0;
      gain_rising   <= '0;
      skew_rising   <= '0;
      enable_before <= '0;
      update_before <= 1'b0;
    end else begin
      offset_before <= offset_integ;
      gain_before   <= gain_integ;
      skew_before   <= skew_integ;
      for (int s = 0; s < ADC_SLICES; s++) begin
        offset_rising[s] <= longint'(signed'(offset_err_s8[s])) * 512
            + longint'(signed'(offset_common_s8)) >= 0;
        gain_rising[s]   <= !gain_err_s4[s][GainErrW-1];
        skew_rising[s]   <= !skew_err_s4[s][SkewErrW-1];
      end
      enable_before <= update_s8 ? update_enable_s4 : 3'b000;
      update_before <= update_s8;
    end
  end

  function automatic logic moved_right(input logic [IntegW-1:0] now, input logic [IntegW-1:0] old,
                                       input logic rising, input logic enabled);
    if (!enabled) return now == old;
    if (rising) return signed'(now) >= signed'(old);
    return signed'(now) <= signed'(old);
  endfunction

  always_comb begin
    for (int s = 0; s < ADC_SLICES; s++) begin
      offset_ok[s] =
          moved_right(offset_integ[s], offset_before[s], offset_rising[s], enable_before[0]);
      gain_ok[s] = moved_right(gain_integ[s], gain_before[s], gain_rising[s], enable_before[1]);
      skew_ok[s] = moved_right(skew_integ[s], skew_before[s], skew_rising[s], enable_before[2]);
    end
  end

  integrators_never_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> &offset_ok && &gain_ok && &skew_ok);

  integrators_hold_between_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && !update_before |->
      offset_integ == offset_before && gain_integ == gain_before && skew_integ == skew_before);

  // Offset error rebuilt from the errors of the same valid blocks, each
  // charged to the slice of its main-tap sample by a plain modulo, and the
  // common part from the sample total of those blocks
  localparam int ErrLag = 4;
  localparam longint MeanScale = (65536 + ADC_SLICES / 2) / ADC_SLICES;

  logic [ErrLag:1] valid_lag;
  logic [ErrLag:1][HRX_FFE_POS_W-1:0] main_lag;
  logic [3:0] ref_count;
  int ref_acc[ADC_SLICES];
  int ref_window[ADC_SLICES];
  int ref_block[ADC_SLICES];
  logic [ADC_SLICES-1:0] offset_err_matches;
  longint block_total;
  longint total_lag[1:ErrLag];
  longint ref_total_acc;
  longint ref_total_window;
  longint ref_common;

  always_comb begin
    block_total = 0;
    for (int i = 0; i < SYMBOLS; i++) block_total += longint'(signed'(tiadc_ffe_sample_s1[i]));
  end

  always_comb begin
    for (int s = 0; s < ADC_SLICES; s++) ref_block[s] = 0;
    for (int k = 0; k < SYMBOLS; k++) begin
      int slice;
      slice = (k - int'(main_lag[ErrLag]) % ADC_SLICES + ADC_SLICES) % ADC_SLICES;
      ref_block[slice] += int'(signed'(lvl_tiadc_err_s5[k]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_lag <= '0;
      main_lag <= '0;
      ref_count <= '0;
      ref_total_acc <= 0;
      ref_total_window <= 0;
      for (int l = 1; l <= ErrLag; l++) total_lag[l] <= 0;
      for (int s = 0; s < ADC_SLICES; s++) begin
        ref_acc[s] <= 0;
        ref_window[s] <= 0;
      end
    end else begin
      valid_lag <= {valid_lag[ErrLag-1:1], tiadc_ffe_side_s1.valid};
      main_lag <= {main_lag[ErrLag-1:1], main_pos_s1};
      total_lag[1] <= block_total;
      for (int l = 2; l <= ErrLag; l++) total_lag[l] <= total_lag[l-1];
      if (valid_lag[ErrLag]) begin
        ref_count <= ref_count + 1'b1;
        if (&ref_count) begin
          ref_total_acc <= 0;
          ref_total_window <= ref_total_acc + total_lag[ErrLag];
        end else begin
          ref_total_acc <= ref_total_acc + total_lag[ErrLag];
        end
        for (int s = 0; s < ADC_SLICES; s++) begin
          if (&ref_count) begin
            ref_acc[s] <= 0;
            ref_window[s] <= ref_acc[s] + ref_block[s];
          end else begin
            ref_acc[s] <= ref_acc[s] + ref_block[s];
          end
        end
      end
    end
  end

  always_comb begin
    longint error_total;
    error_total = 0;
    for (int s = 0; s < ADC_SLICES; s++) begin
      offset_err_matches[s] = int'(signed'(offset_err_s8[s])) == ref_window[s];
      error_total += longint'(ref_window[s]);
    end
    ref_common = ((ref_total_window * 256 - error_total * 32) * MeanScale) >>> 12;
  end

  offset_error_from_decisions :
  assert property (@(posedge clk) disable iff (!rst_n) update_s8 |-> &offset_err_matches);

  offset_common_from_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_s8 |-> longint'(signed'(offset_common_s8)) == ref_common);

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tiadc_ffe_sample_s1, tiadc_ffe_side_s1, trim_offset, trim_gain, trim_skew}
  ));

endmodule

bind hrx_tiadc hrx_tiadc_checker #(
    .SYMBOLS(SYMBOLS),
    .ADC_SLICES(ADC_SLICES),
    .IntegW(IntegW),
    .IntegFrac(IntegFrac),
    .ResW(ResW),
    .OffsetErrW(OffsetErrW),
    .GainErrW(GainErrW),
    .SkewErrW(SkewErrW),
    .CommonW(CommonW)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .adc_sample(adc_sample),
    .top_tiadc_side_s0(top_tiadc_side_s0),
    .tiadc_ffe_sample_s1(tiadc_ffe_sample_s1),
    .tiadc_ffe_side_s1(tiadc_ffe_side_s1),
    .trim_offset(trim_offset),
    .trim_gain(trim_gain),
    .trim_skew(trim_skew),
    .tiadc_csr_trim(tiadc_csr_trim),
    .lvl_tiadc_err_s5(lvl_tiadc_err_s5),
    .main_pos_s1(cfg_s1.main_pos),
    .offset_integ(offset_integ),
    .gain_integ(gain_integ),
    .skew_integ(skew_integ),
    .offset_res(offset_res),
    .gain_res(gain_res),
    .offset_err_s8(offset_err_s8),
    .offset_common_s8(offset_common_s8),
    .gain_err_s4(gain_err_s4),
    .skew_err_s4(skew_err_s4),
    .update_s8(update_s8),
    .update_enable_s4(update_enable_s4)
);
