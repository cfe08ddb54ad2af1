// Margin test of one early decision against the thresholds of its branch
module hrx_lvl_near
  import hrx_pkg::*;
(
    input  hrx_y_t                        sample,
    input  logic     [     HRX_SYM_W-1:0] prev,
    input  hrx_tgt_t [HRX_THRESHOLDS-1:0] thr,
    input  hrx_tgt_t [HRX_THRESHOLDS-1:0] margin,
    output logic                          is_near
);
  /*verilator no_inline_module*/

  localparam int BRANCH_THRESHOLDS = HRX_THRESHOLDS / (1 << HRX_SYM_W);

  logic signed [HRX_ERR_W-1:0] distance[BRANCH_THRESHOLDS];
  logic signed [HRX_ERR_W-1:0] bound[BRANCH_THRESHOLDS];
  logic [BRANCH_THRESHOLDS-1:0] hit;

  always_comb begin
    for (int j = 0; j < BRANCH_THRESHOLDS; j++) begin
      distance[j] = HRX_ERR_W'(hrx_tgt_t'({sample, {HRX_TGT_FRAC{1'b0}}})) -
          HRX_ERR_W'(thr[BRANCH_THRESHOLDS*int'(prev)+j]);
      bound[j] = HRX_ERR_W'(margin[BRANCH_THRESHOLDS*int'(prev)+j]);
      hit[j] = (distance[j] <= bound[j]) && (distance[j] >= -bound[j]);
    end
  end

  assign is_near = |hit;

endmodule
