// Detector of the lane.
// The early 1-tap DFE decides every block at s4 for the clock recovery, the
// adaptation and the lock monitor. The early decisions and their sideband then
// ride a delay line of HRX_DET_LAT stages, so the final decisions leave at s56
// with the same latency in every detect setting. The final decision is picked
// per block by its detect field at the end of the line.
module hrx_mlse
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int MLSE_BLOCK = 24,
    parameter int ACS_PER_STAGE = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        test_mode,
    input  hrx_y_t        [SYMBOLS-1:0] ffe_mlse_y_s3,
    input  hrx_side_t                   ffe_mlse_side_s3,
    input  hrx_cfg_t                    csr_lane_cfg,
    input  hrx_lvl_tbl_t                lvl_mlse_tbl,
    input  hrx_seq_ctrl_t               seq_lane_ctrl,
    output hrx_side_t                   mlse_pd_side_s4,
    output hrx_dec_t      [SYMBOLS-1:0] mlse_pd_dec_s4,
    output hrx_y_t        [SYMBOLS-1:0] mlse_lvl_y_s4,
    output hrx_side_t                   mlse_out_side_s56,
    output hrx_dec_t      [SYMBOLS-1:0] mlse_out_dec_s56
);

  if (SYMBOLS % MLSE_BLOCK != 0) begin : g_block_check
    $error("SYMBOLS must be a multiple of MLSE_BLOCK");
  end

  if (ACS_PER_STAGE != 1) begin : g_acs_check
    $error("only one add-compare-select step per register stage is supported");
  end

  // Configuration copy
  logic [7:0] mlse_margin_copy;
  logic [7:0] mlse_margin_s3;
  logic mlse_cfg_epoch;
  logic mlse_cfg_load;

  // Delay line from s5 to s56
  hrx_side_t mlse_side_delay[HRX_DET_LAT];
  hrx_dec_t [SYMBOLS-1:0] mlse_dec_delay[HRX_DET_LAT];

  // The engines' clock gate and enables will use these
  logic unused_inputs;

  assign unused_inputs = ^{test_mode, seq_lane_ctrl, csr_lane_cfg, mlse_cfg_epoch};

  hrx_cfg_copy #(
      .CFG_T(logic [7:0]),
      .RESET_VALUE(HRX_CFG_DEFAULT.lane.lowconf_margin)
  ) u_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(ffe_mlse_side_s3.epoch),
      .cfg_active(csr_lane_cfg.lane.lowconf_margin),
      .cfg_local(mlse_margin_copy),
      .cfg_epoch(mlse_cfg_epoch),
      .cfg_load(mlse_cfg_load)
  );

  // The first block of an epoch brings its own margin, so it must not wait
  // for the copy, which loads on the same edge.
  assign mlse_margin_s3 = mlse_cfg_load ? csr_lane_cfg.lane.lowconf_margin : mlse_margin_copy;

  hrx_mlse_dfe #(
      .SYMBOLS(SYMBOLS)
  ) u_dfe (
      .clk(clk),
      .rst_n(rst_n),
      .ffe_mlse_y_s3(ffe_mlse_y_s3),
      .ffe_mlse_side_s3(ffe_mlse_side_s3),
      .lvl_mlse_tbl(lvl_mlse_tbl),
      .mlse_margin_s3(mlse_margin_s3),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4)
  );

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
    mlse_dec_delay[0] <= mlse_pd_dec_s4;
    for (int stage = 1; stage < HRX_DET_LAT; stage++) begin
      mlse_dec_delay[stage] <= mlse_dec_delay[stage-1];
    end
  end

  // Final decision select. Blocks set to mlse take the delayed early
  // decisions until the Viterbi engines are built.
  assign mlse_out_side_s56 = mlse_side_delay[HRX_DET_LAT-1];

  always_comb begin
    case (mlse_out_side_s56.detect)
      HRX_DETECT_MLSE: mlse_out_dec_s56 = mlse_dec_delay[HRX_DET_LAT-1];
      default: mlse_out_dec_s56 = mlse_dec_delay[HRX_DET_LAT-1];
    endcase
  end

endmodule
