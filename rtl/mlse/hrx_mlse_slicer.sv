// Four speculative slicers of one symbol, one per previous-decision hypothesis
module hrx_mlse_slicer
  import hrx_pkg::*;
#(
    parameter int HYPOTHESES = 4,
    parameter int BOUND_W = HRX_TGT_W + 2
) (
    input hrx_y_t y,
    input hrx_lvl_tbl_t tbl,
    input logic [HRX_THRESHOLDS-1:0][BOUND_W-1:0] bound_low,
    input logic [HRX_THRESHOLDS-1:0][BOUND_W-1:0] bound_high,
    output logic [HYPOTHESES-1:0][HYPOTHESES-1:0] dec_map,
    output logic [HYPOTHESES-1:0] esign_map,
    output logic [HYPOTHESES-1:0] lowconf_map
);
  /*verilator no_inline_module*/

  localparam int LEVEL_THRESHOLDS = HRX_THRESHOLDS / HYPOTHESES;

  hrx_tgt_t y_scaled;
  logic signed [BOUND_W-1:0] y_wide;
  logic [HYPOTHESES-1:0][LEVEL_THRESHOLDS-1:0] above;
  logic [HYPOTHESES-1:0][LEVEL_THRESHOLDS-1:0] near;
  logic [HYPOTHESES-1:0][HRX_SYM_W-1:0] sym_map;

  assign y_scaled = {y, {HRX_TGT_FRAC{1'b0}}};
  assign y_wide   = BOUND_W'(y_scaled);

  always_comb begin
    for (int p = 0; p < HYPOTHESES; p++) begin
      for (int j = 0; j < LEVEL_THRESHOLDS; j++) begin
        above[p][j] = y_scaled >= tbl.thr[LEVEL_THRESHOLDS*p+j];
        near[p][j] = (y_wide > $signed(bound_low[LEVEL_THRESHOLDS*p+j])) &&
            (y_wide < $signed(bound_high[LEVEL_THRESHOLDS*p+j]));
      end
    end
  end

  // Level index, error sign and low confidence per hypothesis
  always_comb begin
    for (int p = 0; p < HYPOTHESES; p++) begin
      sym_map[p] = '0;
      for (int j = 0; j < LEVEL_THRESHOLDS; j++) begin
        sym_map[p] = sym_map[p] + HRX_SYM_W'(above[p][j]);
      end
      esign_map[p]   = y_scaled < tbl.target[HYPOTHESES*sym_map[p]+p];
      lowconf_map[p] = |near[p];
    end
  end

  // One-hot decision per hypothesis, the form the prefix composes
  always_comb begin
    for (int p = 0; p < HYPOTHESES; p++) begin
      dec_map[p] = HYPOTHESES'(1) << sym_map[p];
    end
  end

endmodule
