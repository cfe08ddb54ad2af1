// Sliding-block Viterbi engine, one trellis step per register stage.
// A new window enters every cycle and walks down the N step stages with its
// path metrics and survivors. After the last step the best state's survivor
// gives the block's decisions, and a symbol is flagged low-confidence when a
// state within the margin of the best one has a different survivor there.
module hrx_mlse_engine
  import hrx_pkg::*;
#(
    parameter int MLSE_BLOCK = 24,
    localparam int STEPS = HRX_MLSE_WARMUP + MLSE_BLOCK + HRX_MLSE_LOOKAHEAD
) (
    input  logic                                                     clk,
    input  hrx_y_t   [     STEPS-1:0]                                step_sample_early,
    input  hrx_tgt_t [     STEPS-1:0][HRX_TARGETS-1:0]               step_target_early,
    input  logic     [     STEPS-1:0]                                step_live_early,
    input  logic     [     STEPS-1:0]                                step_nrz_early,
    input  logic     [     STEPS-1:0]                                step_nrz,
    input  logic                                                     end_nrz,
    input  logic     [           7:0]                                end_margin,
    output logic     [MLSE_BLOCK-1:0][  HRX_SYM_W-1:0]               engine_sym,
    output logic     [MLSE_BLOCK-1:0]                                engine_lowconf,
    output logic     [     STEPS-1:0][ HRX_STATES-1:0][HRX_PM_W-1:0] engine_pm
);

  localparam int MARGIN_W = 8 + HRX_LOWCONF_PM_SHIFT;
  localparam int EXCESS_W = (MARGIN_W > HRX_PM_W) ? MARGIN_W : HRX_PM_W;

  typedef logic [HRX_STATES-1:0][MLSE_BLOCK-1:0][HRX_SYM_W-1:0] survivor_t;

  survivor_t step_survivor[STEPS];

  // Step chain, every window starts from equal metrics and empty survivors
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    logic [HRX_STATES-1:0][HRX_PM_W-1:0] pm_in;
    survivor_t survivor_in;

    if (step == 0) begin : g_first
      assign pm_in = '0;
      assign survivor_in = '0;
    end else begin : g_next
      assign pm_in = engine_pm[step-1];
      assign survivor_in = step_survivor[step-1];
    end

    hrx_mlse_step #(
        .MLSE_BLOCK(MLSE_BLOCK),
        .STEP(step)
    ) u_step (
        .clk(clk),
        .pm_in(pm_in),
        .survivor_in(survivor_in),
        .sample_early(step_sample_early[step]),
        .target_early(step_target_early[step]),
        .live_early(step_live_early[step]),
        .nrz_early(step_nrz_early[step]),
        .nrz(step_nrz[step]),
        .pm_out(engine_pm[step]),
        .survivor_out(step_survivor[step])
    );
  end

  // Best state
  logic [HRX_STATES-1:0][HRX_PM_W-1:0] final_pm;
  survivor_t final_survivor;
  logic [HRX_SYM_W-1:0] best_state;
  logic [HRX_PM_W-1:0] best_pm;
  logic [MARGIN_W-1:0] margin_pm;
  logic [HRX_STATES-1:0] state_near;
  logic [MLSE_BLOCK-1:0][HRX_SYM_W-1:0] sym_next;
  logic [MLSE_BLOCK-1:0] lowconf_next;

  assign final_pm = engine_pm[STEPS-1];
  assign final_survivor = step_survivor[STEPS-1];

  hrx_mlse_argmin u_best (
      .value  (final_pm),
      .nrz    (end_nrz),
      .index  (best_state),
      .minimum(best_pm)
  );

  // States within the margin of the best one, only 0 and 3 in nrz_26g
  assign margin_pm = {end_margin, {HRX_LOWCONF_PM_SHIFT{1'b0}}};

  always_comb begin
    for (int state = 0; state < HRX_STATES; state++) begin
      logic [HRX_PM_W-1:0] excess;
      excess = final_pm[state] - best_pm;
      state_near[state] = (EXCESS_W'(excess) < EXCESS_W'(margin_pm)) &&
          !(end_nrz && (state == 1 || state == 2));
    end
  end

  // Decisions and low-confidence flags
  always_comb begin
    for (int n = 0; n < MLSE_BLOCK; n++) begin
      sym_next[n] = final_survivor[best_state][n];
      lowconf_next[n] = 1'b0;
      for (int state = 0; state < HRX_STATES; state++) begin
        if (state_near[state] && final_survivor[state][n] != sym_next[n]) begin
          lowconf_next[n] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    engine_sym <= sym_next;
    engine_lowconf <= lowconf_next;
  end

endmodule
