// Assertions on the early DFE and the delay line
module hrx_mlse_checker
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input logic                       clk,
    input logic                       rst_n,
    input hrx_y_t       [SYMBOLS-1:0] ffe_mlse_y_s3,
    input hrx_side_t                  ffe_mlse_side_s3,
    input hrx_cfg_t                   csr_lane_cfg,
    input hrx_lvl_tbl_t               lvl_mlse_tbl,
    input logic         [        7:0] mlse_margin_s3,
    input hrx_side_t                  mlse_pd_side_s4,
    input hrx_dec_t     [SYMBOLS-1:0] mlse_pd_dec_s4,
    input hrx_y_t       [SYMBOLS-1:0] mlse_lvl_y_s4,
    input hrx_side_t                  mlse_out_side_s56,
    input hrx_dec_t     [SYMBOLS-1:0] mlse_out_dec_s56
);

  localparam int HYPOTHESES = 1 << HRX_SYM_W;
  localparam int LEVEL_THRESHOLDS = HRX_THRESHOLDS / HYPOTHESES;
  localparam int AGE_MAX = HRX_DET_LAT + 1;

  // Cycles since reset release, saturating past the delay line
  int unsigned age;
  hrx_dec_t [SYMBOLS-1:0] serial_dec_s3;
  hrx_dec_t [SYMBOLS-1:0] serial_dec_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= 0;
    end else if (age < AGE_MAX) begin
      age <= age + 1;
    end
  end

  // The recurrence evaluated one symbol after the other, with the previous
  // block's last decision taken from the unit's own output
  always_comb begin
    logic [HRX_SYM_W-1:0] previous;
    logic signed [HRX_TGT_W+1:0] scaled;
    logic signed [HRX_TGT_W+1:0] distance;
    logic signed [HRX_TGT_W+1:0] window;
    logic [HRX_SYM_W-1:0] level;
    logic close;

    previous = (age == 0) ? '0 : mlse_pd_dec_s4[SYMBOLS-1].sym;
    window   = (HRX_TGT_W + 2)'({mlse_margin_s3, {HRX_TGT_FRAC{1'b0}}});
    for (int k = 0; k < SYMBOLS; k++) begin
      scaled = (HRX_TGT_W + 2)'(signed'({ffe_mlse_y_s3[k], {HRX_TGT_FRAC{1'b0}}}));
      level  = '0;
      close  = 1'b0;
      for (int j = 0; j < LEVEL_THRESHOLDS; j++) begin
        distance = scaled - (HRX_TGT_W + 2)'(lvl_mlse_tbl.thr[LEVEL_THRESHOLDS*int'(previous)+j]);
        if (distance >= 0) level = level + 1'b1;
        if (distance < window && -distance < window) close = 1'b1;
      end
      serial_dec_s3[k].sym = level;
      serial_dec_s3[k].esign =
          scaled < (HRX_TGT_W + 2)'(lvl_mlse_tbl.target[HYPOTHESES*int'(level)+int'(previous)]);
      serial_dec_s3[k].lowconf = close;
      previous = level;
    end
  end

  always_ff @(posedge clk) begin
    serial_dec_s4 <= serial_dec_s3;
  end

  mlse_chain :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 1 |-> mlse_pd_dec_s4 == serial_dec_s4)
  else $error("early decisions differ from the serial chain");

  mlse_side_s4 :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 1 |-> mlse_pd_side_s4 == $past(
      ffe_mlse_side_s3
  ));

  mlse_y_s4 :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 1 |-> mlse_lvl_y_s4 == $past(
      ffe_mlse_y_s3
  ));

  // A block keeps one margin, and a new epoch brings the active value
  mlse_margin_same_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 1 && ffe_mlse_side_s3.epoch == $past(
      ffe_mlse_side_s3.epoch
  ) |-> $stable(
      mlse_margin_s3
  ));

  mlse_margin_new_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 1 && ffe_mlse_side_s3.epoch != $past(
      ffe_mlse_side_s3.epoch
  ) |-> mlse_margin_s3 == csr_lane_cfg.lane.lowconf_margin);

  // The delay line is 52 deep, and a $past of that depth is the plainest
  // statement of it, whatever it costs in simulation.
  /* verilator lint_off TICKCOUNT */
  mlse_delay_side :
  assert property (@(posedge clk) disable iff (!rst_n)
      age >= HRX_DET_LAT |-> mlse_out_side_s56 == $past(
      mlse_pd_side_s4, HRX_DET_LAT
  ));

  mlse_delay_dec :
  assert property (@(posedge clk) disable iff (!rst_n)
      age >= HRX_DET_LAT + 1 |-> mlse_out_dec_s56 == $past(
      mlse_pd_dec_s4, HRX_DET_LAT
  ));
  /* verilator lint_on TICKCOUNT */

  mlse_side_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      mlse_pd_side_s4
  ) && !$isunknown(
      mlse_out_side_s56
  ));

  mlse_dec_s4_known :
  assert property (@(posedge clk) disable iff (!rst_n) mlse_pd_side_s4.valid |-> !$isunknown(
      mlse_pd_dec_s4
  ));

  mlse_dec_s56_known :
  assert property (@(posedge clk) disable iff (!rst_n) mlse_out_side_s56.valid |-> !$isunknown(
      mlse_out_dec_s56
  ));

endmodule

bind hrx_mlse hrx_mlse_checker #(
    .SYMBOLS(SYMBOLS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ffe_mlse_y_s3(ffe_mlse_y_s3),
    .ffe_mlse_side_s3(ffe_mlse_side_s3),
    .csr_lane_cfg(csr_lane_cfg),
    .lvl_mlse_tbl(lvl_mlse_tbl),
    .mlse_margin_s3(mlse_margin_s3),
    .mlse_pd_side_s4(mlse_pd_side_s4),
    .mlse_pd_dec_s4(mlse_pd_dec_s4),
    .mlse_lvl_y_s4(mlse_lvl_y_s4),
    .mlse_out_side_s56(mlse_out_side_s56),
    .mlse_out_dec_s56(mlse_out_dec_s56)
);
