// One group of GROUP symbols of the early DFE, laid out as one macro.
// The table form and the margin of the block are registered here one cycle
// ahead, from the block at s2, so the group picks its table from the four
// forms of lvl_mlse_tbl without a select net across the whole DFE. The group
// slices its symbols under all four hypotheses and composes their maps in a
// local prefix, and the DFE composes the groups and resolves from the carry.
module hrx_mlse_dfe_group
  import hrx_pkg::*;
#(
    parameter int GROUP = 16,
    parameter int HYPOTHESES = 4,
    parameter int BOUND_W = HRX_TGT_W + 2
) (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  hrx_y_t         [         GROUP-1:0]                                 y,
    input  hrx_lvl_forms_t                                                      tbl_forms,
    input  logic           [HRX_LVL_FORM_W-1:0]                                 form_s2,
    input  logic           [               7:0]                                 margin_s2,
    output logic           [         GROUP-1:0][HYPOTHESES-1:0][HYPOTHESES-1:0] prefix_map,
    output logic           [         GROUP-1:0][HYPOTHESES-1:0]                 esign_map,
    output logic           [         GROUP-1:0][HYPOTHESES-1:0]                 lowconf_map
);
  /*verilator no_inline_module*/

  typedef logic [HRX_THRESHOLDS-1:0][BOUND_W-1:0] bound_t;

  localparam logic [HRX_LVL_FORMS-1:0] FORM_RESET = HRX_LVL_FORMS'(1) << hrx_lvl_form(
      HRX_DETECT_DFE1, HRX_CFG_DEFAULT.lane.mode
  );
  localparam logic [7:0] MARGIN_RESET = HRX_CFG_DEFAULT.lane.lowconf_margin;

  logic [HRX_LVL_FORMS-1:0] form_onehot_s3;
  logic [7:0] margin_s3;
  hrx_lvl_tbl_t tbl_s3;
  logic signed [BOUND_W-1:0] margin_scaled;
  bound_t bound_low;
  bound_t bound_high;
  logic [GROUP-1:0][HYPOTHESES-1:0][HYPOTHESES-1:0] dec_map;

  // Form and margin of the block at s3. The reset values are what the
  // configuration copy shows at s2 while it is held in reset, so the block
  // at s3 in the first cycle after reset meets its own form, and every later
  // block loads its own on the edge that brings it to s3.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form_onehot_s3 <= FORM_RESET;
      margin_s3 <= MARGIN_RESET;
    end else begin
      form_onehot_s3 <= HRX_LVL_FORMS'(1) << form_s2;
      margin_s3 <= margin_s2;
    end
  end

  // Table and bounds of the block at s3
  always_comb begin
    tbl_s3 = '0;
    for (int form = 0; form < HRX_LVL_FORMS; form++) begin
      tbl_s3 = tbl_s3 | (form_onehot_s3[form] ? tbl_forms[form] : '0);
    end
  end

  assign margin_scaled = BOUND_W'({margin_s3, {HRX_TGT_FRAC{1'b0}}});

  always_comb begin
    for (int i = 0; i < HRX_THRESHOLDS; i++) begin
      bound_low[i]  = BOUND_W'(tbl_s3.thr[i] - margin_scaled);
      bound_high[i] = BOUND_W'(tbl_s3.thr[i] + margin_scaled);
    end
  end

  for (genvar k = 0; k < GROUP; k++) begin : g_symbol
    hrx_mlse_slicer #(
        .HYPOTHESES(HYPOTHESES),
        .BOUND_W(BOUND_W)
    ) u_slicer (
        .y(y[k]),
        .tbl(tbl_s3),
        .bound_low(bound_low),
        .bound_high(bound_high),
        .dec_map(dec_map[k]),
        .esign_map(esign_map[k]),
        .lowconf_map(lowconf_map[k])
    );
  end

  hrx_mlse_dfe_prefix #(
      .SYMBOLS(GROUP),
      .HYPOTHESES(HYPOTHESES)
  ) u_prefix (
      .dec_map(dec_map),
      .prefix_map(prefix_map)
  );

endmodule
