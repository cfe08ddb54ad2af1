// Early loop-unrolled 1-tap DFE, one register stage from s3 to s4.
// Every symbol is sliced under all four hypotheses of the previous decision,
// which gives a one-hot map from previous to current decision per symbol.
// Groups of GROUP symbols compose their maps in a local Kogge-Stone prefix,
// and we compose the groups here, so each decision follows from the
// registered carry (the previous block's last decision) in log depth.
// The speculative error signs and low-confidence flags are then picked by the
// resolved previous decision. Every block is sliced with the dfe1 form of its
// own mode, whatever its detect field, so the loops see the same decisions in
// every detect setting. Each group registers the table form and margin of the
// block one cycle early, from the block at s2.
module hrx_mlse_dfe
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int GROUP   = 16
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  hrx_y_t         [SYMBOLS-1:0] ffe_mlse_y_s3,
    input  hrx_side_t                    ffe_mlse_side_s3,
    input  hrx_lvl_forms_t               lvl_mlse_tbl,
    input  hrx_mode_e                    mlse_mode_s2,
    input  logic           [        7:0] mlse_margin_s2,
    output hrx_side_t                    mlse_pd_side_s4,
    output hrx_dec_t       [SYMBOLS-1:0] mlse_pd_dec_s4,
    output hrx_y_t         [SYMBOLS-1:0] mlse_lvl_y_s4
);

  if (SYMBOLS % GROUP != 0) begin : g_group_check
    $error("SYMBOLS must be a multiple of GROUP");
  end

  localparam int GROUPS = SYMBOLS / GROUP;
  localparam int HYPOTHESES = 1 << HRX_SYM_W;

  typedef logic [HYPOTHESES-1:0][HYPOTHESES-1:0] onehot_map_t;

  // Table form of the block at s2
  logic [HRX_LVL_FORM_W-1:0] form_s2;

  // Group outputs and the prefix across groups
  onehot_map_t [SYMBOLS-1:0] local_map;
  logic [SYMBOLS-1:0][HYPOTHESES-1:0] esign_map;
  logic [SYMBOLS-1:0][HYPOTHESES-1:0] lowconf_map;
  logic [GROUPS-1:0][HYPOTHESES-1:0] group_carry_onehot;

  // Resolution from the carry
  logic [SYMBOLS-1:0][HYPOTHESES-1:0] current_onehot;
  logic [SYMBOLS-1:0][HYPOTHESES-1:0] previous_onehot;
  logic [HYPOTHESES-1:0] carry_onehot;
  hrx_dec_t [SYMBOLS-1:0] dec_s3;
  logic [HRX_SYM_W-1:0] mlse_carry_sym;

  assign form_s2 = hrx_lvl_form(HRX_DETECT_DFE1, mlse_mode_s2);

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    hrx_mlse_dfe_group #(
        .GROUP(GROUP),
        .HYPOTHESES(HYPOTHESES)
    ) u_group (
        .clk(clk),
        .rst_n(rst_n),
        .y(ffe_mlse_y_s3[g*GROUP+:GROUP]),
        .tbl_forms(lvl_mlse_tbl),
        .form_s2(form_s2),
        .margin_s2(mlse_margin_s2),
        .prefix_map(local_map[g*GROUP+:GROUP]),
        .esign_map(esign_map[g*GROUP+:GROUP]),
        .lowconf_map(lowconf_map[g*GROUP+:GROUP])
    );
  end

  assign carry_onehot = HYPOTHESES'(1) << mlse_carry_sym;

  // Prefix across the groups. Group g starts from the composed maps of the
  // groups before it, applied to the carry. The last group's map is not
  // needed.
  if (GROUPS > 1) begin : g_across
    onehot_map_t [GROUPS-2:0] group_map;
    onehot_map_t [GROUPS-2:0] span_map;

    for (genvar g = 0; g < GROUPS - 1; g++) begin : g_group_map
      assign group_map[g] = local_map[g*GROUP+GROUP-1];
    end

    hrx_mlse_dfe_prefix #(
        .SYMBOLS(GROUPS - 1),
        .HYPOTHESES(HYPOTHESES)
    ) u_prefix (
        .dec_map(group_map),
        .prefix_map(span_map)
    );

    always_comb begin
      group_carry_onehot[0] = carry_onehot;
      for (int g = 1; g < GROUPS; g++) begin
        group_carry_onehot[g] = '0;
        for (int q = 0; q < HYPOTHESES; q++) begin
          group_carry_onehot[g] = group_carry_onehot[g] | (carry_onehot[q] ? span_map[g-1][q] : '0);
        end
      end
    end
  end else begin : g_single
    assign group_carry_onehot[0] = carry_onehot;
  end

  // Resolution of every symbol from the carry into its group
  always_comb begin
    for (int k = 0; k < SYMBOLS; k++) begin
      current_onehot[k] = '0;
      for (int q = 0; q < HYPOTHESES; q++) begin
        current_onehot[k] = current_onehot[k] |
            (group_carry_onehot[k/GROUP][q] ? local_map[k][q] : '0);
      end
    end
    for (int k = 0; k < SYMBOLS; k++) begin
      previous_onehot[k] = (k % GROUP == 0) ? group_carry_onehot[k/GROUP] : current_onehot[k-1];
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
