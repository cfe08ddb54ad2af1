// Assertions on the early DFE, the delay line and the Viterbi engines
module hrx_mlse_checker
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int MLSE_BLOCK = 24,
    localparam int ENGINES = SYMBOLS / MLSE_BLOCK,
    localparam int STEPS = HRX_MLSE_WARMUP + MLSE_BLOCK + HRX_MLSE_LOOKAHEAD
) (
    input logic clk,
    input logic rst_n,
    input hrx_y_t [SYMBOLS-1:0] ffe_mlse_y_s3,
    input hrx_side_t ffe_mlse_side_s3,
    input hrx_side_t ffe_mlse_side_s2,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_lvl_forms_t lvl_mlse_tbl,
    input logic [7:0] mlse_margin_s3,
    input hrx_mode_e mlse_mode_s3,
    input hrx_side_t mlse_pd_side_s4,
    input hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4,
    input hrx_y_t [SYMBOLS-1:0] mlse_lvl_y_s4,
    input hrx_side_t mlse_out_side_s56,
    input hrx_dec_t [SYMBOLS-1:0] mlse_out_dec_s56,
    input logic mlse_engine_clock_enable,
    input logic [ENGINES-1:0][STEPS-1:0] mlse_window_live_early,
    input logic [ENGINES-1:0][STEPS-1:0][HRX_STATES-1:0][HRX_PM_W-1:0] mlse_engine_pm
);

  localparam int HYPOTHESES = 1 << HRX_SYM_W;
  localparam int LEVEL_THRESHOLDS = HRX_THRESHOLDS / HYPOTHESES;
  localparam int AGE_MAX = HRX_DET_LAT + 1;
  localparam int SPREAD_MAX = (HRX_BM_DIST_MAX * HRX_BM_DIST_MAX) >> HRX_BM_SQ_SHIFT;
  // Three quarters of the bound counts as near it for the cover point
  localparam int SPREAD_NEAR = SPREAD_MAX - SPREAD_MAX / 4;

  // Cycles since reset release, saturating past the delay line
  int unsigned age;
  hrx_dec_t [SYMBOLS-1:0] serial_dec_s3;
  hrx_dec_t [SYMBOLS-1:0] serial_dec_s4;
  hrx_lvl_tbl_t tbl_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= 0;
    end else if (age < AGE_MAX) begin
      age <= age + 1;
    end
  end

  // The early path slices with the dfe1 form of the block's mode in every
  // detect setting
  assign tbl_s3 = lvl_mlse_tbl[hrx_lvl_form(HRX_DETECT_DFE1, mlse_mode_s3)];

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
        distance = scaled - (HRX_TGT_W + 2)'(tbl_s3.thr[LEVEL_THRESHOLDS*int'(previous)+j]);
        if (distance >= 0) level = level + 1'b1;
        if (distance < window && -distance < window) close = 1'b1;
      end
      serial_dec_s3[k].sym = level;
      serial_dec_s3[k].esign =
          scaled < (HRX_TGT_W + 2)'(tbl_s3.target[HYPOTHESES*int'(level)+int'(previous)]);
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

  // A block keeps one margin, and a new epoch brings the active value of its
  // cycle at s2
  mlse_margin_same_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 1 && ffe_mlse_side_s3.epoch == $past(
      ffe_mlse_side_s3.epoch
  ) |-> $stable(
      mlse_margin_s3
  ));

  mlse_margin_new_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 1 && ffe_mlse_side_s3.epoch != $past(
      ffe_mlse_side_s3.epoch
  ) |-> mlse_margin_s3 == $past(
      csr_lane_cfg.lane.lowconf_margin
  ));

  // The early DFE takes the form of a block from its sideband at s2
  mlse_side_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 1 |-> ffe_mlse_side_s3 == $past(
      ffe_mlse_side_s2
  ))
  else $error("the block at s3 is not the one that ffe_mlse_side_s2 gave");

  // Slicer blocks enter the line with the level-mean slicer of their mode at
  // s4, the early error sign kept
  hrx_mode_e mode_s4;
  logic [7:0] margin_s4;
  hrx_dec_t [SYMBOLS-1:0] line_dec_s4;

  always_ff @(posedge clk) begin
    mode_s4   <= mlse_mode_s3;
    margin_s4 <= mlse_margin_s3;
  end

  always_comb begin
    hrx_lvl_tbl_t tbl;
    logic signed [HRX_TGT_W+1:0] scaled;
    logic signed [HRX_TGT_W+1:0] distance;
    logic signed [HRX_TGT_W+1:0] window;
    logic [HRX_SYM_W-1:0] level;
    logic close;

    tbl = lvl_mlse_tbl[hrx_lvl_form(HRX_DETECT_SLICER, mode_s4)];
    window = (HRX_TGT_W + 2)'({margin_s4, {HRX_TGT_FRAC{1'b0}}});
    line_dec_s4 = mlse_pd_dec_s4;
    if (mlse_pd_side_s4.detect == HRX_DETECT_SLICER) begin
      for (int k = 0; k < SYMBOLS; k++) begin
        scaled = (HRX_TGT_W + 2)'(signed'({mlse_lvl_y_s4[k], {HRX_TGT_FRAC{1'b0}}}));
        level  = '0;
        close  = 1'b0;
        for (int j = 0; j < LEVEL_THRESHOLDS; j++) begin
          distance = scaled - (HRX_TGT_W + 2)'(tbl.thr[j]);
          if (distance >= 0) level = level + 1'b1;
          if (distance < window && -distance < window) close = 1'b1;
        end
        line_dec_s4[k].sym = level;
        line_dec_s4[k].lowconf = close;
      end
    end
  end

  // The delay line is 52 deep, and a $past of that depth is the plainest
  // statement of it, whatever it costs in simulation. mlse blocks keep only
  // the early error sign.
  /* verilator lint_off TICKCOUNT */
  mlse_delay_side :
  assert property (@(posedge clk) disable iff (!rst_n)
      age >= HRX_DET_LAT |-> mlse_out_side_s56 == $past(
      mlse_pd_side_s4, HRX_DET_LAT
  ));

  mlse_delay_dec :
  assert property (@(posedge clk) disable iff (!rst_n)
      age >= HRX_DET_LAT + 1 && mlse_out_side_s56.detect != HRX_DETECT_MLSE |->
      mlse_out_dec_s56 == $past(
      line_dec_s4, HRX_DET_LAT
  ));

  logic [SYMBOLS-1:0] out_esign_s56;
  logic [SYMBOLS-1:0] pd_esign_s4;

  always_comb begin
    for (int k = 0; k < SYMBOLS; k++) begin
      out_esign_s56[k] = mlse_out_dec_s56[k].esign;
      pd_esign_s4[k]   = mlse_pd_dec_s4[k].esign;
    end
  end

  mlse_delay_esign :
  assert property (@(posedge clk) disable iff (!rst_n)
      age >= HRX_DET_LAT + 1 |-> out_esign_s56 == $past(
      pd_esign_s4, HRX_DET_LAT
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

  // Sideband history of the checker's own, element k at stage s(4 + k)
  hrx_side_t side_history[HRX_DET_LAT+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k <= HRX_DET_LAT; k++) side_history[k] <= '0;
    end else begin
      side_history[0] <= ffe_mlse_side_s3;
      for (int k = 1; k <= HRX_DET_LAT; k++) side_history[k] <= side_history[k-1];
    end
  end

  // Gate open exactly while an mlse block is between s3 and s56
  logic mlse_in_flight;

  always_comb begin
    mlse_in_flight = ffe_mlse_side_s3.detect == HRX_DETECT_MLSE;
    for (int k = 0; k <= HRX_DET_LAT; k++) begin
      mlse_in_flight = mlse_in_flight || side_history[k].detect == HRX_DETECT_MLSE;
    end
  end

  mlse_gate_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) mlse_engine_clock_enable == mlse_in_flight)
  else $error("engine clock gate does not follow the mlse blocks in flight");

  // The live flags of step j are read one stage early, with the block at
  // s(4 + j), and its neighbours sit one stage on either side
  logic window_epoch_error;

  always_comb begin
    window_epoch_error = 1'b0;
    for (int step = 0; step < STEPS; step++) begin
      hrx_side_t own;
      hrx_side_t previous;
      hrx_side_t next;
      own = side_history[step];
      previous = side_history[step+1];
      next = (step == 0) ? ffe_mlse_side_s3 : side_history[step-1];
      for (int engine = 0; engine < ENGINES; engine++) begin
        int   position;
        logic expected;
        position = engine * MLSE_BLOCK - HRX_MLSE_WARMUP + step;
        if (position < 0) begin
          expected = previous.valid && previous.epoch == own.epoch;
        end else if (position >= SYMBOLS) begin
          expected = next.valid && next.epoch == own.epoch;
        end else begin
          expected = 1'b1;
        end
        if (own.detect == HRX_DETECT_MLSE && mlse_window_live_early[engine][step] != expected) begin
          window_epoch_error = 1'b1;
        end
      end
    end
  end

  mlse_window_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) !window_epoch_error)
  else $error("a window position is live across an epoch edge or a gap");

  // After step j the metrics belong to the block at s(6 + j). Every metric
  // must lie within the largest branch metric of the smallest, so that the modulo compare is exact.
  logic spread_error;
  logic spread_near_bound;

  always_comb begin
    spread_error = 1'b0;
    spread_near_bound = 1'b0;
    for (int step = 0; step < STEPS; step++) begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        logic anchored;
        logic near;
        anchored = 1'b0;
        near = 1'b0;
        for (int anchor = 0; anchor < HRX_STATES; anchor++) begin
          logic inside_spread;
          logic reaches;
          inside_spread = 1'b1;
          reaches = 1'b0;
          for (int state = 0; state < HRX_STATES; state++) begin
            if (HRX_PM_W'(mlse_engine_pm[engine][step][state] -
                          mlse_engine_pm[engine][step][anchor]) > HRX_PM_W'(SPREAD_MAX)) begin
              inside_spread = 1'b0;
            end
            if (HRX_PM_W'(mlse_engine_pm[engine][step][state] -
                          mlse_engine_pm[engine][step][anchor]) >= HRX_PM_W'(SPREAD_NEAR)) begin
              reaches = 1'b1;
            end
          end
          anchored = anchored || inside_spread;
          near = near || (inside_spread && reaches);
        end
        if (side_history[step+2].detect == HRX_DETECT_MLSE && !anchored) spread_error = 1'b1;
        if (side_history[step+2].detect == HRX_DETECT_MLSE && near) spread_near_bound = 1'b1;
      end
    end
  end

  mlse_pm_spread :
  assert property (@(posedge clk) disable iff (!rst_n) !spread_error)
  else $error("path metric spread above the largest branch metric");

  // Cover point: path-metric spread near its bound
  c_pm_spread_near_bound :
  cover property (@(posedge clk) disable iff (!rst_n) spread_near_bound);

endmodule

bind hrx_mlse hrx_mlse_checker #(
    .SYMBOLS(SYMBOLS),
    .MLSE_BLOCK(MLSE_BLOCK)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ffe_mlse_y_s3(ffe_mlse_y_s3),
    .ffe_mlse_side_s3(ffe_mlse_side_s3),
    .ffe_mlse_side_s2(ffe_mlse_side_s2),
    .csr_lane_cfg(csr_lane_cfg),
    .lvl_mlse_tbl(lvl_mlse_tbl),
    .mlse_margin_s3(mlse_cfg_s3.lowconf_margin),
    .mlse_mode_s3(mlse_cfg_s3.mode),
    .mlse_pd_side_s4(mlse_pd_side_s4),
    .mlse_pd_dec_s4(mlse_pd_dec_s4),
    .mlse_lvl_y_s4(mlse_lvl_y_s4),
    .mlse_out_side_s56(mlse_out_side_s56),
    .mlse_out_dec_s56(mlse_out_dec_s56),
    .mlse_engine_clock_enable(mlse_engine_clock_enable),
    .mlse_window_live_early(mlse_window_live_early),
    .mlse_engine_pm(mlse_engine_pm)
);
