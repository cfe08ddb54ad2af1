// TI-ADC slice correction and background calibration.
// Every sample is corrected for its slice's gain and offset residual straight
// from the port and registered at s1. Beside the data path, per-slice sums of
// the s1 magnitudes and neighbour products drive the gain and skew
// integrators, and the decision errors of the same blocks, back from s5 and
// charged to the slice of their main-tap sample, drive the offset
// integrators, apart from their mean over the slices. The common offset comes
// from the mean of all s1 samples instead, which the branch targets cannot
// absorb. The integer parts of the integrators are the analog trims.
module hrx_tiadc
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int ADC_SLICES = 48
) (
    input logic clk,
    input logic rst_n,
    input hrx_sample_t [SYMBOLS-1:0] adc_sample,
    input hrx_side_t top_tiadc_side_s0,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_seq_ctrl_t seq_lane_ctrl,
    input logic [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_tiadc_err_s5,
    output hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1,
    output hrx_side_t tiadc_ffe_side_s1,
    output hrx_trim_code_t [ADC_SLICES-1:0] trim_offset,
    output hrx_trim_code_t [ADC_SLICES-1:0] trim_gain,
    output hrx_trim_code_t [ADC_SLICES-1:0] trim_skew,
    output hrx_trim_t [ADC_SLICES-1:0] tiadc_csr_trim
);

  // Integrator format: value / 2**IntegFrac counts trim steps
  localparam int IntegW = 19;
  localparam int IntegFrac = 12;
  localparam int ResW = 11;
  localparam int ResShift = 8;
  localparam int OffsetResFrac = 6;
  localparam int CorrFrac = IntegFrac;
  localparam int CorrW = HRX_ADC_W + CorrFrac + 2;

  // Statistics geometry
  localparam int PerSlice = SYMBOLS / ADC_SLICES;
  localparam int WindowW = 4;
  localparam int SliceW = $clog2(ADC_SLICES);
  localparam int SliceIndexW = SliceW > 0 ? SliceW : 1;
  localparam int BlockGrow = $clog2(PerSlice);
  localparam int ProductW = 2 * HRX_ADC_W;
  localparam int BlockMagW = HRX_ADC_W + BlockGrow;
  localparam int BlockCorrW = ProductW + BlockGrow;
  localparam int BlockErrW = HRX_ERR_W + BlockGrow;
  localparam int MagW = BlockMagW + WindowW;
  localparam int CorrSumW = BlockCorrW + WindowW;
  localparam int ErrSumW = BlockErrW + WindowW;
  localparam int MagTotalW = MagW + SliceW;
  localparam int OffsetErrW = ErrSumW;
  localparam int GainErrW = MagTotalW + 1;
  localparam int SkewErrW = CorrSumW + 1;
  localparam int BlockTotalW = HRX_ADC_W + $clog2(SYMBOLS);
  localparam int TotalW = BlockTotalW + WindowW;
  localparam int ErrTotalW = ErrSumW + SliceW;

  // Fixed step scaling ahead of the mu shift. A slice offset of one LSB
  // moves the decision error by eight quarter LSBs through a bare main tap.
  localparam int OffsetLift = IntegFrac - 7;
  localparam int MeanLift = IntegFrac - 4;
  localparam int GainLift = IntegFrac - 2 - SliceW;
  localparam int SkewLift = IntegFrac - 8;
  localparam int GainStepW = GainErrW + GainLift;
  localparam int SkewStepW = SkewErrW + SkewLift;

  // The mean over the slices is a multiply by round(2**16 / ADC_SLICES),
  // exact for a power of two. At 48 slices it is 0.02 % short, which leaves
  // a negligible part of the common error in the trims.
  localparam int MeanShift = 16;
  localparam int MeanFrac = 4;
  localparam int MeanScale = (2 ** MeanShift + ADC_SLICES / 2) / ADC_SLICES;
  localparam int MeanInW = (TotalW + MeanLift > ErrTotalW + OffsetLift ?
      TotalW + MeanLift : ErrTotalW + OffsetLift) + 1;
  localparam int MeanProductW = MeanInW + MeanShift + 2;
  localparam int CommonW = MeanInW + MeanFrac;
  localparam int OffsetFullW = (OffsetErrW + OffsetLift + MeanFrac > CommonW ?
      OffsetErrW + OffsetLift + MeanFrac : CommonW) + 1;

  localparam logic signed [IntegW-1:0] IntegMax = {1'b0, {(IntegW - 1) {1'b1}}};
  localparam logic signed [IntegW-1:0] IntegMin = {1'b1, {(IntegW - 1) {1'b0}}};
  localparam int TrimMax = 2 ** (HRX_TRIM_W - 1) - 1;
  localparam int TrimMin = -(2 ** (HRX_TRIM_W - 1));
  localparam logic signed [HRX_ADC_W-1:0] SampleMax = {1'b0, {(HRX_ADC_W - 1) {1'b1}}};
  localparam logic signed [HRX_ADC_W-1:0] SampleMin = {1'b1, {(HRX_ADC_W - 1) {1'b0}}};

  typedef logic signed [IntegW-1:0] integ_t;
  typedef logic signed [ResW-1:0] res_t;
  typedef logic signed [OffsetErrW-1:0] offset_err_t;
  typedef logic signed [GainErrW-1:0] gain_err_t;
  typedef logic signed [SkewErrW-1:0] skew_err_t;
  typedef logic signed [CommonW-1:0] common_t;

  typedef struct packed {
    logic offset_en;
    logic gain_en;
    logic skew_en;
    logic [3:0] mu_tiadc;
    logic [3:0] mu_skew;
    logic [HRX_FFE_POS_W-1:0] main_pos;
  } tiadc_cfg_t;

  localparam tiadc_cfg_t CfgDefault = '{
      offset_en: HRX_CFG_DEFAULT.adapt.tiadc_offset_en,
      gain_en: HRX_CFG_DEFAULT.adapt.tiadc_gain_en,
      skew_en: HRX_CFG_DEFAULT.adapt.tiadc_skew_en,
      mu_tiadc: HRX_CFG_DEFAULT.adapt.mu_tiadc,
      mu_skew: HRX_CFG_DEFAULT.adapt.mu_skew,
      main_pos: HRX_CFG_DEFAULT.ffe.main_pos
  };

  // A block on its way from s2 to the error stage s5
  typedef struct packed {
    logic valid;
    logic close;
    logic [SliceIndexW-1:0] main_slice;
  } err_tag_t;

  function automatic hrx_trim_code_t trim_of(input integ_t value);
    integ_t whole;
    whole = value >>> IntegFrac;
    if (whole > integ_t'(TrimMax)) return hrx_trim_code_t'(TrimMax);
    if (whole < integ_t'(TrimMin)) return hrx_trim_code_t'(TrimMin);
    return hrx_trim_code_t'(whole);
  endfunction

  function automatic res_t residual_of(input integ_t value);
    logic signed [IntegW:0] rest;
    rest = (IntegW + 1)'(value) - ((IntegW + 1)'(trim_of(value)) <<< IntegFrac);
    return res_t'(rest >>> ResShift);
  endfunction

  function automatic integ_t integrate(input integ_t value, input logic signed [31:0] step);
    logic signed [32:0] total;
    total = 33'(value) + 33'(step);
    if (total > 33'(IntegMax)) return IntegMax;
    if (total < 33'(IntegMin)) return IntegMin;
    return integ_t'(total);
  endfunction

  // Per-slice correction state
  res_t [ADC_SLICES-1:0] offset_res;
  res_t [ADC_SLICES-1:0] gain_res;

  // Correction, port to s1
  hrx_sample_t [SYMBOLS-1:0] sample_corr_s0;

  // The fraction bits of acc are dropped by the rounding shift
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int i = 0; i < SYMBOLS; i++) begin
      logic signed [CorrW-1:0] acc;
      logic signed [CorrW-CorrFrac-1:0] whole;
      logic signed [HRX_ADC_W+ResW-1:0] gain_term;
      gain_term = (HRX_ADC_W + ResW)'(signed'(adc_sample[i]))
          * (HRX_ADC_W + ResW)'(signed'(gain_res[i%ADC_SLICES]));
      acc = (CorrW'(signed'(adc_sample[i])) <<< CorrFrac) - CorrW'(gain_term)
          - (CorrW'(signed'(offset_res[i%ADC_SLICES])) <<< (CorrFrac - OffsetResFrac))
          + CorrW'(2 ** (CorrFrac - 1));
      whole = acc[CorrW-1:CorrFrac];
      if (whole > (CorrW - CorrFrac)'(SampleMax)) begin
        sample_corr_s0[i] = SampleMax;
      end else if (whole < (CorrW - CorrFrac)'(SampleMin)) begin
        sample_corr_s0[i] = SampleMin;
      end else begin
        sample_corr_s0[i] = hrx_sample_t'(whole);
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tiadc_ffe_sample_s1 <= '0;
      tiadc_ffe_side_s1   <= '0;
    end else begin
      tiadc_ffe_sample_s1 <= sample_corr_s0;
      tiadc_ffe_side_s1   <= top_tiadc_side_s0;
    end
  end

  // Configuration copy, keyed by the block entering the statistics
  tiadc_cfg_t csr_cfg_s1;
  tiadc_cfg_t cfg_local_s1;
  tiadc_cfg_t cfg_s1;
  logic cfg_load_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cfg_epoch_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign csr_cfg_s1 = '{
          offset_en: csr_lane_cfg.adapt.tiadc_offset_en,
          gain_en: csr_lane_cfg.adapt.tiadc_gain_en,
          skew_en: csr_lane_cfg.adapt.tiadc_skew_en,
          mu_tiadc: csr_lane_cfg.adapt.mu_tiadc,
          mu_skew: csr_lane_cfg.adapt.mu_skew,
          main_pos: csr_lane_cfg.ffe.main_pos
      };

  hrx_cfg_copy #(
      .CFG_T(tiadc_cfg_t),
      .RESET_VALUE(CfgDefault)
  ) u_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(tiadc_ffe_side_s1.epoch),
      .cfg_active(csr_cfg_s1),
      .cfg_local(cfg_local_s1),
      .cfg_epoch(cfg_epoch_s1),
      .cfg_load(cfg_load_s1)
  );

  assign cfg_s1 = cfg_load_s1 ? csr_cfg_s1 : cfg_local_s1;

  // Block sums of the s1 block
  hrx_sample_t sample_last_s1;
  logic [BlockMagW-1:0] block_mag_s1[ADC_SLICES];
  logic signed [BlockCorrW-1:0] block_corr_s1[ADC_SLICES];
  logic signed [BlockTotalW-1:0] block_total_s1;

  always_comb begin
    block_total_s1 = '0;
    for (int i = 0; i < SYMBOLS; i++) begin
      block_total_s1 += BlockTotalW'(signed'(tiadc_ffe_sample_s1[i]));
    end
  end

  always_comb begin
    for (int s = 0; s < ADC_SLICES; s++) begin
      block_mag_s1[s]  = '0;
      block_corr_s1[s] = '0;
      for (int r = 0; r < PerSlice; r++) begin
        hrx_sample_t here;
        hrx_sample_t previous;
        logic [HRX_ADC_W-1:0] magnitude;
        here = tiadc_ffe_sample_s1[r*ADC_SLICES+s];
        previous = (r * ADC_SLICES + s == 0) ? sample_last_s1
            : tiadc_ffe_sample_s1[(r*ADC_SLICES+s+SYMBOLS-1)%SYMBOLS];
        magnitude = here[HRX_ADC_W-1] ? HRX_ADC_W'(-here) : HRX_ADC_W'(here);
        block_mag_s1[s] += BlockMagW'(magnitude);
        block_corr_s1[s] += BlockCorrW'(ProductW'(signed'(previous)) * ProductW'(signed'(here)));
      end
    end
  end

  // s2: block sums and the controls that go with them
  logic [BlockMagW-1:0] block_mag_s2[ADC_SLICES];
  logic signed [BlockCorrW-1:0] block_corr_s2[ADC_SLICES];
  logic signed [BlockTotalW-1:0] block_total_s2;
  logic block_valid_s2;
  logic [2:0] block_enable_s2;
  logic [3:0] block_mu_s2;
  logic [3:0] block_mu_skew_s2;
  logic [SliceIndexW-1:0] block_main_slice_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_last_s1 <= '0;
      block_valid_s2 <= 1'b0;
      block_enable_s2 <= '0;
      block_mu_s2 <= '0;
      block_mu_skew_s2 <= '0;
      block_main_slice_s2 <= '0;
      block_total_s2 <= '0;
      for (int s = 0; s < ADC_SLICES; s++) begin
        block_mag_s2[s]  <= '0;
        block_corr_s2[s] <= '0;
      end
    end else begin
      sample_last_s1 <= tiadc_ffe_sample_s1[SYMBOLS-1];
      block_valid_s2 <= tiadc_ffe_side_s1.valid;
      block_enable_s2 <= {cfg_s1.skew_en, cfg_s1.gain_en, cfg_s1.offset_en}
          & {3{seq_lane_ctrl.tiadc_adapt}};
      block_mu_s2 <= cfg_s1.mu_tiadc;
      block_mu_skew_s2 <= cfg_s1.mu_skew;
      block_main_slice_s2 <= SliceIndexW'(int'(cfg_s1.main_pos) % ADC_SLICES);
      block_total_s2 <= block_total_s1;
      for (int s = 0; s < ADC_SLICES; s++) begin
        block_mag_s2[s]  <= block_mag_s1[s];
        block_corr_s2[s] <= block_corr_s1[s];
      end
    end
  end

  // s3: window accumulation
  logic [WindowW-1:0] window_count_s3;
  logic window_close_s2;
  logic window_step_s2;
  logic [MagW-1:0] acc_mag_s3[ADC_SLICES];
  logic signed [CorrSumW-1:0] acc_corr_s3[ADC_SLICES];
  logic [MagW-1:0] window_mag_s3[ADC_SLICES];
  logic signed [CorrSumW-1:0] window_corr_s3[ADC_SLICES];
  logic signed [TotalW-1:0] acc_total_s3;
  logic signed [TotalW-1:0] window_total_s3;
  logic window_close_s3;
  logic [2:0] window_enable_s3;
  logic [3:0] window_mu_s3;
  logic [3:0] window_mu_skew_s3;

  assign window_step_s2  = block_valid_s2;
  assign window_close_s2 = block_valid_s2 & (&window_count_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_s3 <= '0;
      acc_total_s3 <= '0;
      for (int s = 0; s < ADC_SLICES; s++) begin
        acc_mag_s3[s]  <= '0;
        acc_corr_s3[s] <= '0;
      end
    end else if (window_step_s2) begin
      window_count_s3 <= window_count_s3 + 1'b1;
      acc_total_s3 <= window_close_s2 ? '0 : acc_total_s3 + TotalW'(block_total_s2);
      for (int s = 0; s < ADC_SLICES; s++) begin
        if (window_close_s2) begin
          acc_mag_s3[s]  <= '0;
          acc_corr_s3[s] <= '0;
        end else begin
          acc_mag_s3[s]  <= acc_mag_s3[s] + MagW'(block_mag_s2[s]);
          acc_corr_s3[s] <= acc_corr_s3[s] + CorrSumW'(block_corr_s2[s]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_close_s3 <= 1'b0;
    end else begin
      window_close_s3 <= window_close_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_enable_s3 <= '0;
      window_mu_s3 <= '0;
      window_mu_skew_s3 <= '0;
      window_total_s3 <= '0;
      for (int s = 0; s < ADC_SLICES; s++) begin
        window_mag_s3[s]  <= '0;
        window_corr_s3[s] <= '0;
      end
    end else if (window_close_s2) begin
      window_enable_s3 <= block_enable_s2;
      window_mu_s3 <= block_mu_s2;
      window_mu_skew_s3 <= block_mu_skew_s2;
      window_total_s3 <= acc_total_s3 + TotalW'(block_total_s2);
      for (int s = 0; s < ADC_SLICES; s++) begin
        window_mag_s3[s]  <= acc_mag_s3[s] + MagW'(block_mag_s2[s]);
        window_corr_s3[s] <= acc_corr_s3[s] + CorrSumW'(block_corr_s2[s]);
      end
    end
  end

  // s4: gain and skew errors, held for the offset
  logic [MagTotalW-1:0] mag_total_s3;
  gain_err_t [ADC_SLICES-1:0] gain_err_s4;
  skew_err_t [ADC_SLICES-1:0] skew_err_s4;
  logic [2:0] update_enable_s4;
  logic [3:0] update_mu_s4;
  logic [3:0] update_mu_skew_s4;
  logic signed [TotalW-1:0] update_total_s4;

  always_comb begin
    mag_total_s3 = '0;
    for (int s = 0; s < ADC_SLICES; s++) begin
      mag_total_s3 += MagTotalW'(window_mag_s3[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_enable_s4 <= '0;
      update_mu_s4 <= '0;
      update_mu_skew_s4 <= '0;
      gain_err_s4 <= '0;
      skew_err_s4 <= '0;
      update_total_s4 <= '0;
    end else if (window_close_s3) begin
      update_enable_s4 <= window_enable_s3;
      update_mu_s4 <= window_mu_s3;
      update_mu_skew_s4 <= window_mu_skew_s3;
      update_total_s4 <= window_total_s3;
      for (int s = 0; s < ADC_SLICES; s++) begin
        gain_err_s4[s] <= GainErrW'(ADC_SLICES) * GainErrW'(window_mag_s3[s])
            - GainErrW'(mag_total_s3);
        skew_err_s4[s] <= SkewErrW'(window_corr_s3[(s+1)%ADC_SLICES])
            - SkewErrW'(window_corr_s3[s]);
      end
    end
  end

  // s3 to s5: tags of the blocks whose errors are on their way
  err_tag_t err_tag_s2;
  err_tag_t err_tag_s3;
  err_tag_t err_tag_s4;
  err_tag_t err_tag_s5;

  assign err_tag_s2 = '{
          valid: block_valid_s2,
          close: window_close_s2,
          main_slice: block_main_slice_s2
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_tag_s3 <= '0;
      err_tag_s4 <= '0;
      err_tag_s5 <= '0;
    end else begin
      err_tag_s3 <= err_tag_s2;
      err_tag_s4 <= err_tag_s3;
      err_tag_s5 <= err_tag_s4;
    end
  end

  // s5: error sums by position, then turned to the main-tap slice
  logic signed [BlockErrW-1:0] position_err_s5[ADC_SLICES];
  logic signed [BlockErrW-1:0] block_err_s5[ADC_SLICES];

  always_comb begin
    for (int q = 0; q < ADC_SLICES; q++) begin
      position_err_s5[q] = '0;
      for (int r = 0; r < PerSlice; r++) begin
        position_err_s5[q] += BlockErrW'(signed'(lvl_tiadc_err_s5[r*ADC_SLICES+q]));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < ADC_SLICES; s++) begin
      int position;
      position = s + int'(err_tag_s5.main_slice);
      if (position >= ADC_SLICES) position -= ADC_SLICES;
      block_err_s5[s] = position_err_s5[position];
    end
  end

  // s6: block error sums
  logic signed [BlockErrW-1:0] block_err_s6[ADC_SLICES];
  logic err_valid_s6;
  logic err_close_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_s6 <= 1'b0;
      err_close_s6 <= 1'b0;
      for (int s = 0; s < ADC_SLICES; s++) begin
        block_err_s6[s] <= '0;
      end
    end else begin
      err_valid_s6 <= err_tag_s5.valid;
      err_close_s6 <= err_tag_s5.close;
      for (int s = 0; s < ADC_SLICES; s++) begin
        block_err_s6[s] <= block_err_s5[s];
      end
    end
  end

  // s7: error window over the blocks of the s3 window
  logic signed [ErrSumW-1:0] acc_err_s7[ADC_SLICES];
  logic signed [ErrSumW-1:0] window_err_s7[ADC_SLICES];
  logic signed [ErrTotalW-1:0] block_err_total_s6;
  logic signed [ErrTotalW-1:0] acc_err_total_s7;
  logic signed [ErrTotalW-1:0] window_err_total_s7;
  logic err_close_s7;

  always_comb begin
    block_err_total_s6 = '0;
    for (int s = 0; s < ADC_SLICES; s++) begin
      block_err_total_s6 += ErrTotalW'(block_err_s6[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_err_total_s7 <= '0;
      for (int s = 0; s < ADC_SLICES; s++) begin
        acc_err_s7[s] <= '0;
      end
    end else if (err_valid_s6) begin
      acc_err_total_s7 <= err_close_s6 ? '0 : acc_err_total_s7 + block_err_total_s6;
      for (int s = 0; s < ADC_SLICES; s++) begin
        if (err_close_s6) begin
          acc_err_s7[s] <= '0;
        end else begin
          acc_err_s7[s] <= acc_err_s7[s] + ErrSumW'(block_err_s6[s]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_err_total_s7 <= '0;
      for (int s = 0; s < ADC_SLICES; s++) begin
        window_err_s7[s] <= '0;
      end
    end else if (err_close_s6) begin
      window_err_total_s7 <= acc_err_total_s7 + block_err_total_s6;
      for (int s = 0; s < ADC_SLICES; s++) begin
        window_err_s7[s] <= acc_err_s7[s] + ErrSumW'(block_err_s6[s]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_close_s7 <= 1'b0;
    end else begin
      err_close_s7 <= err_close_s6;
    end
  end

  // s8: offset errors, their common part and the update strobe
  offset_err_t [ADC_SLICES-1:0] offset_err_s8;
  common_t offset_common_s8;
  logic update_s8;
  common_t offset_common_s7;

  // The common part swaps the mean decision error for the mean sample, each
  // in its own step scaling. The branch targets absorb a common shift of the
  // decisions, so only the samples can pull a common ADC offset into the trims.
  always_comb begin
    logic signed [MeanInW-1:0] common_in;
    logic signed [MeanProductW-1:0] product;
    common_in = (MeanInW'(update_total_s4) <<< MeanLift)
        - (MeanInW'(window_err_total_s7) <<< OffsetLift);
    product = MeanProductW'(common_in) * MeanProductW'(MeanScale);
    offset_common_s7 = common_t'(product >>> (MeanShift - MeanFrac));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s8 <= 1'b0;
    end else begin
      update_s8 <= err_close_s7;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_err_s8 <= '0;
      offset_common_s8 <= '0;
    end else if (err_close_s7) begin
      offset_common_s8 <= offset_common_s7;
      for (int s = 0; s < ADC_SLICES; s++) begin
        offset_err_s8[s] <= window_err_s7[s];
      end
    end
  end

  // Integrators, trims and residuals
  integ_t [ADC_SLICES-1:0] offset_integ;
  integ_t [ADC_SLICES-1:0] gain_integ;
  integ_t [ADC_SLICES-1:0] skew_integ;
  integ_t [ADC_SLICES-1:0] offset_integ_next;
  integ_t [ADC_SLICES-1:0] gain_integ_next;
  integ_t [ADC_SLICES-1:0] skew_integ_next;

  always_comb begin
    for (int s = 0; s < ADC_SLICES; s++) begin
      logic signed [OffsetFullW-1:0] offset_full;
      logic signed [OffsetFullW-MeanFrac-1:0] offset_step;
      logic signed [  GainStepW-1:0] gain_step;
      logic signed [  SkewStepW-1:0] skew_step;
      offset_full = (OffsetFullW'(signed'(offset_err_s8[s])) <<< (OffsetLift + MeanFrac))
          + OffsetFullW'(offset_common_s8);
      offset_step = (OffsetFullW-MeanFrac)'(offset_full >>> (MeanFrac + int'(update_mu_s4)));
      gain_step = (GainStepW'(signed'(gain_err_s4[s])) <<< GainLift) >>> update_mu_s4;
      skew_step = (SkewStepW'(signed'(skew_err_s4[s])) <<< SkewLift) >>> update_mu_skew_s4;
      offset_integ_next[s] = update_enable_s4[0] ? integrate(offset_integ[s], 32'(offset_step)) :
          offset_integ[s];
      gain_integ_next[s] = update_enable_s4[1] ? integrate(gain_integ[s], 32'(gain_step)) :
          gain_integ[s];
      skew_integ_next[s] = update_enable_s4[2] ? integrate(skew_integ[s], 32'(skew_step)) :
          skew_integ[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_integ <= '0;
      gain_integ <= '0;
      skew_integ <= '0;
      offset_res <= '0;
      gain_res <= '0;
      trim_offset <= '0;
      trim_gain <= '0;
      trim_skew <= '0;
    end else if (update_s8) begin
      offset_integ <= offset_integ_next;
      gain_integ   <= gain_integ_next;
      skew_integ   <= skew_integ_next;
      for (int s = 0; s < ADC_SLICES; s++) begin
        offset_res[s]  <= residual_of(offset_integ_next[s]);
        gain_res[s]    <= residual_of(gain_integ_next[s]);
        trim_offset[s] <= trim_of(offset_integ_next[s]);
        trim_gain[s]   <= trim_of(gain_integ_next[s]);
        trim_skew[s]   <= trim_of(skew_integ_next[s]);
      end
    end
  end

  for (genvar s = 0; s < ADC_SLICES; s++) begin : g_readback
    assign tiadc_csr_trim[s] = '{skew: trim_skew[s], gain: trim_gain[s], offset: trim_offset[s]};
  end

endmodule
