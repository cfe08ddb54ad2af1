// Detector of the lane.
// The early 1-tap DFE decides every block at s4 for the clock recovery, the
// adaptation and the lock monitor, whatever the block's detect setting. The
// decisions and their sideband then ride a delay line of HRX_DET_LAT stages,
// so the final decisions leave at s56 with the same latency in every detect
// setting. Blocks set to slicer are sliced again at s4 with the level means
// and enter the line with those decisions. Blocks set to mlse are also
// decided by the Viterbi engines, which run behind their own clock gate, and
// take those decisions at the end of the line.
module hrx_mlse
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int MLSE_BLOCK = 24,
    parameter int ACS_PER_STAGE = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         test_mode,
    input  hrx_y_t         [SYMBOLS-1:0] ffe_mlse_y_s3,
    input  hrx_side_t                    ffe_mlse_side_s3,
    input  hrx_side_t                    ffe_mlse_side_s2,
    input  hrx_cfg_t                     csr_lane_cfg,
    input  hrx_lvl_forms_t               lvl_mlse_tbl,
    input  hrx_seq_ctrl_t                seq_lane_ctrl,
    output hrx_side_t                    mlse_pd_side_s4,
    output hrx_dec_t       [SYMBOLS-1:0] mlse_pd_dec_s4,
    output hrx_y_t         [SYMBOLS-1:0] mlse_lvl_y_s4,
    output hrx_side_t                    mlse_out_side_s56,
    output hrx_dec_t       [SYMBOLS-1:0] mlse_out_dec_s56
);

  if (SYMBOLS % MLSE_BLOCK != 0) begin : g_block_check
    $error("SYMBOLS must be a multiple of MLSE_BLOCK");
  end

  if (ACS_PER_STAGE != 1) begin : g_acs_check
    $error("only one add-compare-select step per register stage is supported");
  end

  localparam int ENGINES = SYMBOLS / MLSE_BLOCK;
  // The slicer forms share one set of thresholds across the hypotheses
  localparam int LEVEL_THRESHOLDS = HRX_THRESHOLDS / (1 << HRX_SYM_W);
  localparam int STEPS = HRX_MLSE_WARMUP + MLSE_BLOCK + HRX_MLSE_LOOKAHEAD;
  // Besides the steps, the window, decision and final-select registers
  localparam int ENGINE_PAD = HRX_DET_LAT - 3 - STEPS;

  if (ENGINE_PAD < 0) begin : g_latency_check
    $error("the Viterbi window does not fit in HRX_DET_LAT");
  end

  typedef struct packed {
    hrx_mode_e  mode;
    logic [7:0] lowconf_margin;
  } mlse_cfg_t;

  localparam mlse_cfg_t MLSE_CFG_DEFAULT = '{
      mode: HRX_CFG_DEFAULT.lane.mode,
      lowconf_margin: HRX_CFG_DEFAULT.lane.lowconf_margin
  };

  // Configuration copy
  mlse_cfg_t mlse_cfg_active;
  mlse_cfg_t mlse_cfg_s2;
  mlse_cfg_t mlse_cfg_s3;
  logic mlse_cfg_epoch;
  logic mlse_cfg_load;

  // Slicer decisions of the block at s4
  mlse_cfg_t mlse_cfg_s4;
  logic [HRX_LVL_FORM_W-1:0] mlse_slicer_form_s4;
  hrx_dec_t [SYMBOLS-1:0] mlse_slicer_dec_s4;
  hrx_dec_t [SYMBOLS-1:0] mlse_line_dec_s4;

  // Delay line from s5 to s56
  hrx_side_t mlse_side_delay[HRX_DET_LAT];
  hrx_dec_t [SYMBOLS-1:0] mlse_dec_delay[HRX_DET_LAT];
  hrx_dec_t [SYMBOLS-1:0] mlse_final_dec_s55;

  // Viterbi engines
  logic mlse_engine_clock_enable;
  logic mlse_engine_clk;
  hrx_tgt_t [HRX_TARGETS-1:0] mlse_engine_target_s4;
  hrx_mode_e mlse_engine_mode_s4;
  logic mlse_engine_nrz_s4;
  logic [7:0] mlse_engine_margin_s4;
  logic mlse_live_previous_s4;
  logic mlse_live_next_s4;
  hrx_y_t [ENGINES-1:0][STEPS-1:0] mlse_window_sample_early;
  logic [ENGINES-1:0][STEPS-1:0] mlse_window_live_early;
  hrx_tgt_t [STEPS-1:0][HRX_TARGETS-1:0] mlse_window_target_early;
  logic [STEPS-1:0] mlse_window_nrz;
  logic [STEPS-1:0] mlse_window_nrz_early;
  logic mlse_window_end_nrz;
  logic [7:0] mlse_window_end_margin;
  logic [SYMBOLS-1:0][HRX_SYM_W-1:0] mlse_engine_sym;
  logic [SYMBOLS-1:0] mlse_engine_lowconf;
  logic [SYMBOLS-1:0][HRX_SYM_W-1:0] mlse_engine_sym_s55;
  logic [SYMBOLS-1:0] mlse_engine_lowconf_s55;

  // Path metrics of every stage, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENGINES-1:0][STEPS-1:0][HRX_STATES-1:0][HRX_PM_W-1:0] mlse_engine_pm;
  /* verilator lint_on UNUSEDSIGNAL */

  logic unused_inputs;

  assign unused_inputs = ^{
      seq_lane_ctrl,
      mlse_cfg_epoch,
      ffe_mlse_side_s2.valid,
      ffe_mlse_side_s2.marker,
      ffe_mlse_side_s2.detect
  };

  assign mlse_cfg_active = '{
          mode: csr_lane_cfg.lane.mode,
          lowconf_margin: csr_lane_cfg.lane.lowconf_margin
      };

  // The copy follows the epoch of the block at s2, one stage ahead of the
  // early DFE, so that the DFE can register the block's form and margin next
  // to its slicers. After the edge the copy holds the configuration of the
  // block that has moved on to s3.
  hrx_cfg_copy #(
      .CFG_T(mlse_cfg_t),
      .RESET_VALUE(MLSE_CFG_DEFAULT)
  ) u_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(ffe_mlse_side_s2.epoch),
      .cfg_active(mlse_cfg_active),
      .cfg_local(mlse_cfg_s3),
      .cfg_epoch(mlse_cfg_epoch),
      .cfg_load(mlse_cfg_load)
  );

  assign mlse_cfg_s2 = mlse_cfg_load ? mlse_cfg_active : mlse_cfg_s3;

  hrx_mlse_dfe #(
      .SYMBOLS(SYMBOLS)
  ) u_dfe (
      .clk(clk),
      .rst_n(rst_n),
      .ffe_mlse_y_s3(ffe_mlse_y_s3),
      .ffe_mlse_side_s3(ffe_mlse_side_s3),
      .lvl_mlse_tbl(lvl_mlse_tbl),
      .mlse_mode_s2(mlse_cfg_s2.mode),
      .mlse_margin_s2(mlse_cfg_s2.lowconf_margin),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4)
  );

  // Slicer decisions at s4, from the level means of the block's mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlse_cfg_s4 <= MLSE_CFG_DEFAULT;
    end else begin
      mlse_cfg_s4 <= mlse_cfg_s3;
    end
  end

  assign mlse_slicer_form_s4 = hrx_lvl_form(HRX_DETECT_SLICER, mlse_cfg_s4.mode);

  always_comb begin
    logic signed [HRX_TGT_W+1:0] scaled;
    logic signed [HRX_TGT_W+1:0] distance;
    logic signed [HRX_TGT_W+1:0] bound;
    logic [HRX_SYM_W-1:0] level;
    logic close;

    bound = (HRX_TGT_W + 2)'({mlse_cfg_s4.lowconf_margin, {HRX_TGT_FRAC{1'b0}}});
    for (int k = 0; k < SYMBOLS; k++) begin
      scaled = (HRX_TGT_W + 2)'(signed'({mlse_lvl_y_s4[k], {HRX_TGT_FRAC{1'b0}}}));
      level  = '0;
      close  = 1'b0;
      for (int j = 0; j < LEVEL_THRESHOLDS; j++) begin
        distance = scaled - (HRX_TGT_W + 2)'(lvl_mlse_tbl[mlse_slicer_form_s4].thr[j]);
        if (distance >= 0) level = level + 1'b1;
        if (distance < bound && -distance < bound) close = 1'b1;
      end
      mlse_slicer_dec_s4[k].sym = level;
      mlse_slicer_dec_s4[k].esign = mlse_pd_dec_s4[k].esign;
      mlse_slicer_dec_s4[k].lowconf = close;
    end
  end

  assign mlse_line_dec_s4 = (mlse_pd_side_s4.detect == HRX_DETECT_SLICER) ? mlse_slicer_dec_s4 :
      mlse_pd_dec_s4;

  // Delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < HRX_DET_LAT; stage++) begin
        mlse_side_delay[stage] <= '0;
      end
    end else begin
      mlse_side_delay[0] <= mlse_pd_side_s4;
      for (int stage = 1; stage < HRX_DET_LAT; stage++) begin
        mlse_side_delay[stage] <= mlse_side_delay[stage-1];
      end
    end
  end

  // Decisions are qualified by the reset sideband beside them, so the 52
  // stages of decision registers go without reset.
  always_ff @(posedge clk) begin
    mlse_dec_delay[0] <= mlse_line_dec_s4;
    for (int stage = 1; stage < HRX_DET_LAT - 1; stage++) begin
      mlse_dec_delay[stage] <= mlse_dec_delay[stage-1];
    end
    mlse_dec_delay[HRX_DET_LAT-1] <= mlse_final_dec_s55;
  end

  // Engine clock gate, open while an mlse block is anywhere from s3 to s56
  always_comb begin
    mlse_engine_clock_enable = ffe_mlse_side_s3.detect == HRX_DETECT_MLSE ||
        mlse_pd_side_s4.detect == HRX_DETECT_MLSE;
    for (int stage = 0; stage < HRX_DET_LAT; stage++) begin
      mlse_engine_clock_enable = mlse_engine_clock_enable ||
          mlse_side_delay[stage].detect == HRX_DETECT_MLSE;
    end
  end

  hrx_clock_gate u_engine_clock_gate (
      .clk(clk),
      .enable(mlse_engine_clock_enable),
      .test_mode(test_mode),
      .gated_clk(mlse_engine_clk)
  );

  // Engine inputs of the block at s4, with the per-branch targets of the
  // table form that the block's mode gives an mlse block
  always_ff @(posedge mlse_engine_clk) begin
    mlse_engine_mode_s4   <= mlse_cfg_s3.mode;
    mlse_engine_margin_s4 <= mlse_cfg_s3.lowconf_margin;
  end

  assign mlse_engine_nrz_s4 = mlse_engine_mode_s4 == HRX_MODE_NRZ_26G;

  // A neighbour block is live only when valid and of the same epoch. The
  // block before the one at s4 is at s5, the first stage of the delay line.
  assign mlse_live_previous_s4 = mlse_side_delay[0].valid &&
      mlse_side_delay[0].epoch == mlse_pd_side_s4.epoch;
  assign mlse_live_next_s4 = ffe_mlse_side_s3.valid &&
      ffe_mlse_side_s3.epoch == mlse_pd_side_s4.epoch;
  assign mlse_engine_target_s4 = lvl_mlse_tbl[hrx_lvl_form(
      HRX_DETECT_MLSE, mlse_engine_mode_s4
  )].target;

  hrx_mlse_window #(
      .SYMBOLS(SYMBOLS),
      .MLSE_BLOCK(MLSE_BLOCK)
  ) u_window (
      .clk(mlse_engine_clk),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .ffe_mlse_y_s3(ffe_mlse_y_s3),
      .mlse_live_previous_s4(mlse_live_previous_s4),
      .mlse_live_next_s4(mlse_live_next_s4),
      .mlse_engine_target_s4(mlse_engine_target_s4),
      .mlse_engine_nrz_s4(mlse_engine_nrz_s4),
      .mlse_engine_margin_s4(mlse_engine_margin_s4),
      .window_sample_early(mlse_window_sample_early),
      .window_live_early(mlse_window_live_early),
      .window_target_early(mlse_window_target_early),
      .window_nrz(mlse_window_nrz),
      .window_nrz_early(mlse_window_nrz_early),
      .window_end_nrz(mlse_window_end_nrz),
      .window_end_margin(mlse_window_end_margin)
  );

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    hrx_mlse_engine #(
        .MLSE_BLOCK(MLSE_BLOCK)
    ) u_engine (
        .clk(mlse_engine_clk),
        .step_sample_early(mlse_window_sample_early[engine]),
        .step_target_early(mlse_window_target_early),
        .step_live_early(mlse_window_live_early[engine]),
        .step_nrz(mlse_window_nrz),
        .step_nrz_early(mlse_window_nrz_early),
        .end_nrz(mlse_window_end_nrz),
        .end_margin(mlse_window_end_margin),
        .engine_sym(mlse_engine_sym[engine*MLSE_BLOCK+:MLSE_BLOCK]),
        .engine_lowconf(mlse_engine_lowconf[engine*MLSE_BLOCK+:MLSE_BLOCK]),
        .engine_pm(mlse_engine_pm[engine])
    );
  end

  // The reduced build has shorter windows, padded here to the same latency
  if (ENGINE_PAD > 0) begin : g_engine_pad
    logic [SYMBOLS-1:0][HRX_SYM_W-1:0] sym_delay[ENGINE_PAD];
    logic [SYMBOLS-1:0] lowconf_delay[ENGINE_PAD];

    always_ff @(posedge mlse_engine_clk) begin
      sym_delay[0] <= mlse_engine_sym;
      lowconf_delay[0] <= mlse_engine_lowconf;
      for (int stage = 1; stage < ENGINE_PAD; stage++) begin
        sym_delay[stage] <= sym_delay[stage-1];
        lowconf_delay[stage] <= lowconf_delay[stage-1];
      end
    end

    assign mlse_engine_sym_s55 = sym_delay[ENGINE_PAD-1];
    assign mlse_engine_lowconf_s55 = lowconf_delay[ENGINE_PAD-1];
  end else begin : g_engine_direct
    assign mlse_engine_sym_s55 = mlse_engine_sym;
    assign mlse_engine_lowconf_s55 = mlse_engine_lowconf;
  end

  // Final decision select, registered into s56. mlse blocks keep the early
  // error sign.
  always_comb begin
    mlse_final_dec_s55 = mlse_dec_delay[HRX_DET_LAT-2];
    if (mlse_side_delay[HRX_DET_LAT-2].detect == HRX_DETECT_MLSE) begin
      for (int k = 0; k < SYMBOLS; k++) begin
        mlse_final_dec_s55[k].sym = mlse_engine_sym_s55[k];
        mlse_final_dec_s55[k].lowconf = mlse_engine_lowconf_s55[k];
      end
    end
  end

  assign mlse_out_side_s56 = mlse_side_delay[HRX_DET_LAT-1];
  assign mlse_out_dec_s56  = mlse_dec_delay[HRX_DET_LAT-1];

endmodule
