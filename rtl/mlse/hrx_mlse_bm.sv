// Branch metrics of one window position for the 16 branches
module hrx_mlse_bm
  import hrx_pkg::*;
(
    input  hrx_y_t                                             sample,
    input  hrx_tgt_t [          HRX_TARGETS-1:0]               target,
    input  logic                                               live,
    input  logic                                               nrz,
    output logic     [HRX_STATES*HRX_STATES-1:0][HRX_BM_W-1:0] bm
);

  localparam int DIFF_W = HRX_TGT_W + 1;
  localparam int DIST_W = DIFF_W;
  localparam int DIST_SAT_W = $clog2(HRX_BM_DIST_MAX + 1);
  localparam int SQUARE_W = 2 * DIST_SAT_W;

  logic signed [DIFF_W-1:0] scaled;

  assign scaled = DIFF_W'(signed'({sample, {HRX_TGT_FRAC{1'b0}}}));

  for (genvar branch = 0; branch < HRX_STATES * HRX_STATES; branch++) begin : g_branch
    logic signed [DIFF_W-1:0] difference;
    logic [DIFF_W-1:0] magnitude;
    logic [DIST_W-1:0] distance;
    logic [DIST_SAT_W-1:0] distance_sat;
    logic [SQUARE_W-1:0] square;

    assign difference = scaled - DIFF_W'(target[branch]);
    assign magnitude = difference[DIFF_W-1] ? DIFF_W'(-difference) : DIFF_W'(difference);
    // The NRZ levels are three PAM4 spacings apart, so a coarser scale keeps
    // samples between them below saturation
    assign distance = nrz ? DIST_W'(magnitude >> HRX_BM_DIST_SHIFT_NRZ) :
        DIST_W'(magnitude >> HRX_BM_DIST_SHIFT);
    assign distance_sat = (distance > DIST_W'(HRX_BM_DIST_MAX)) ?
        DIST_SAT_W'(HRX_BM_DIST_MAX) : distance[DIST_SAT_W-1:0];
    assign square = distance_sat * distance_sat;

    // Dead positions weigh nothing
    assign bm[branch] = live ? HRX_BM_W'(square >> HRX_BM_SQ_SHIFT) : '0;
  end

endmodule
