// Early loop-unrolled 1-tap DFE, one register stage from s3 to s4.
// Every symbol is sliced under all four hypotheses of the previous decision,
// which gives a one-hot map from previous to current decision per symbol. A
// Kogge-Stone prefix of composition cells composes these maps across the
// block, so each decision follows from the registered carry (the previous
// block's last decision) in log depth.
// The speculative error signs and low-confidence flags are then picked by the
// resolved previous decision. Every block is sliced with the dfe1 form of its
// own mode, whatever its detect field, so the loops see the same decisions in
// every detect setting and a commit never meets a table of the old mode.
module hrx_mlse_dfe
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  hrx_y_t         [SYMBOLS-1:0] ffe_mlse_y_s3,
    input  hrx_side_t                    ffe_mlse_side_s3,
    input  hrx_lvl_forms_t               lvl_mlse_tbl,
    input  hrx_mode_e                    csr_lane_mode,
    input  logic           [        7:0] mlse_margin_s3,
    output hrx_side_t                    mlse_pd_side_s4,
    output hrx_dec_t       [SYMBOLS-1:0] mlse_pd_dec_s4,
    output hrx_y_t         [SYMBOLS-1:0] mlse_lvl_y_s4
);

  localparam int HYPOTHESES = 1 << HRX_SYM_W;
  localparam int BOUND_W = HRX_TGT_W + 2;

  typedef logic [HYPOTHESES-1:0][HYPOTHESES-1:0] onehot_map_t;

  typedef logic [HRX_THRESHOLDS-1:0][BOUND_W-1:0] bound_t;

  // Table form of the block at s3
  hrx_mode_e mode_copy;
  hrx_mode_e mode_s3;
  logic mode_load;
  /* verilator lint_off UNUSEDSIGNAL */
  logic mode_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HRX_LVL_FORM_W-1:0] form_s3;
  hrx_lvl_tbl_t tbl_s3;

  // Low-confidence window around every threshold, shared by all symbols
  logic signed [BOUND_W-1:0] margin_scaled;
  bound_t [HRX_LVL_FORMS-1:0] form_bound_low;
  bound_t [HRX_LVL_FORMS-1:0] form_bound_high;
  bound_t bound_low;
  bound_t bound_high;

  // Speculative slicer outputs and the resolved chain
  onehot_map_t [SYMBOLS-1:0] dec_map;
  logic [SYMBOLS-1:0][HYPOTHESES-1:0] esign_map;
  logic [SYMBOLS-1:0][HYPOTHESES-1:0] lowconf_map;
  onehot_map_t [SYMBOLS-1:0] prefix_map;
  logic [SYMBOLS-1:0][HYPOTHESES-1:0] current_onehot;
  logic [SYMBOLS-1:0][HYPOTHESES-1:0] previous_onehot;
  logic [HYPOTHESES-1:0] carry_onehot;
  hrx_dec_t [SYMBOLS-1:0] dec_s3;
  logic [HRX_SYM_W-1:0] mlse_carry_sym;

  // The mode copy follows the same epochs as the unit's margin copy, and a
  // block that opens an epoch takes the live mode.
  hrx_cfg_copy #(
      .CFG_T(hrx_mode_e),
      .RESET_VALUE(HRX_CFG_DEFAULT.lane.mode)
  ) u_mode_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(ffe_mlse_side_s3.epoch),
      .cfg_active(csr_lane_mode),
      .cfg_local(mode_copy),
      .cfg_epoch(mode_epoch),
      .cfg_load(mode_load)
  );

  assign mode_s3 = mode_load ? csr_lane_mode : mode_copy;
  assign form_s3 = hrx_lvl_form(HRX_DETECT_DFE1, mode_s3);
  assign tbl_s3 = lvl_mlse_tbl[form_s3];

  // Bounds of all forms, so the form select runs beside the adds
  assign margin_scaled = BOUND_W'({mlse_margin_s3, {HRX_TGT_FRAC{1'b0}}});

  always_comb begin
    for (int form = 0; form < HRX_LVL_FORMS; form++) begin
      for (int i = 0; i < HRX_THRESHOLDS; i++) begin
        form_bound_low[form][i]  = BOUND_W'(lvl_mlse_tbl[form].thr[i] - margin_scaled);
        form_bound_high[form][i] = BOUND_W'(lvl_mlse_tbl[form].thr[i] + margin_scaled);
      end
    end
  end

  assign bound_low  = form_bound_low[form_s3];
  assign bound_high = form_bound_high[form_s3];

  for (genvar k = 0; k < SYMBOLS; k++) begin : g_symbol
    hrx_mlse_slicer #(
        .HYPOTHESES(HYPOTHESES),
        .BOUND_W(BOUND_W)
    ) u_slicer (
        .y(ffe_mlse_y_s3[k]),
        .tbl(tbl_s3),
        .bound_low(bound_low),
        .bound_high(bound_high),
        .dec_map(dec_map[k]),
        .esign_map(esign_map[k]),
        .lowconf_map(lowconf_map[k])
    );
  end

  // Decision prefix, composed across the block
  hrx_mlse_dfe_prefix #(
      .SYMBOLS(SYMBOLS),
      .HYPOTHESES(HYPOTHESES)
  ) u_prefix (
      .dec_map(dec_map),
      .prefix_map(prefix_map)
  );

  // Resolution from the carry
  assign carry_onehot = HYPOTHESES'(1) << mlse_carry_sym;

  always_comb begin
    for (int k = 0; k < SYMBOLS; k++) begin
      current_onehot[k] = '0;
      for (int q = 0; q < HYPOTHESES; q++) begin
        current_onehot[k] = current_onehot[k] | (carry_onehot[q] ? prefix_map[k][q] : '0);
      end
    end
    for (int k = 0; k < SYMBOLS; k++) begin
      previous_onehot[k] = (k == 0) ? carry_onehot : current_onehot[k-1];
      dec_s3[k].sym = '0;
      dec_s3[k].esign = 1'b0;
      dec_s3[k].lowconf = 1'b0;
      for (int q = 0; q < HYPOTHESES; q++) begin
        dec_s3[k].sym = dec_s3[k].sym | (current_onehot[k][q] ? HRX_SYM_W'(q) : '0);
        dec_s3[k].esign = dec_s3[k].esign | (previous_onehot[k][q] & esign_map[k][q]);
        dec_s3[k].lowconf = dec_s3[k].lowconf | (previous_onehot[k][q] & lowconf_map[k][q]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlse_pd_side_s4 <= '0;
      mlse_carry_sym  <= '0;
    end else begin
      mlse_pd_side_s4 <= ffe_mlse_side_s3;
      mlse_carry_sym  <= dec_s3[SYMBOLS-1].sym;
    end
  end

  // Decisions and samples are reloaded every cycle and qualified downstream
  // by the reset sideband, so they go without reset.
  always_ff @(posedge clk) begin
    mlse_pd_dec_s4 <= dec_s3;
    mlse_lvl_y_s4  <= ffe_mlse_y_s3;
  end

endmodule
