// Levels, branch targets and the early DFE's table.
// At s5 we take the error of every early decision against its branch target
// and count the large ones for the lock monitor. The error signs of each
// branch are summed into s6, and from there a sign-error LMS moves 16 wide,
// saturating integrators, row by row for the levels and one by one for the
// branch targets. The table register holds all four forms of the table side
// by side (per-branch targets or level means, and thresholds halfway between
// levels or at the outer midpoint), so every block at s3 picks its own form.
// The error of one symbol and the sign sum of one branch are modules of their
// own, so synthesis maps each once and links the slices and the 17 trees as
// blocks. A commit that asks for it and the sequencer's reload put the
// integrators back on the targets of the registers. For the lock monitor's
// level check we also count the decisions of each level at s5 and flag level
// means whose spacing no working lock would give, and for its margin check we
// count the decisions that lie close to a threshold of their branch.
module hrx_lvl
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  hrx_side_t                                     mlse_pd_side_s4,
    input  hrx_dec_t         [SYMBOLS-1:0]                mlse_pd_dec_s4,
    input  hrx_y_t           [SYMBOLS-1:0]                mlse_lvl_y_s4,
    input  hrx_cfg_t                                      csr_lane_cfg,
    input  hrx_seq_ctrl_t                                 seq_lane_ctrl,
    input  logic                                          lf_lvl_sparse,
    input  logic                                          seq_lane_reload,
    output hrx_lvl_forms_t                                lvl_mlse_tbl,
    output hrx_lvl_tbl_t                                  lvl_csr_tbl,
    output logic             [        7:0]                lvl_seq_errors_s5,
    output logic                                          lvl_seq_valid_s5,
    output hrx_level_count_t                              lvl_seq_levels_s5,
    output logic                                          lvl_seq_spacing_ok,
    output logic             [        7:0]                lvl_seq_near_s5,
    output logic             [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5
);

  localparam int HYPOTHESES = 1 << HRX_SYM_W;
  localparam int LEVEL_THRESHOLDS = HRX_THRESHOLDS / HYPOTHESES;
  localparam int INT_FRAC = 12;
  localparam int INT_W = HRX_TGT_W + INT_FRAC;
  localparam int MU_BASE = 16;
  localparam int COUNT_W = $clog2(SYMBOLS + 1) + 1;
  localparam int ROW_W = COUNT_W + 2;
  localparam int STEP_W = ROW_W + MU_BASE;
  localparam int SUM_W = ((STEP_W > INT_W) ? STEP_W : INT_W) + 2;
  localparam int LOCK_COUNT_W = 8;

  if (SYMBOLS > 255) begin : g_count_check
    $error("the large-error count of a block must fit in 8 bits");
  end

  typedef logic signed [INT_W-1:0] lvl_int_t;
  typedef lvl_int_t [HRX_TARGETS-1:0] lvl_int_array_t;
  typedef logic signed [HRX_ERR_W-1:0] lvl_err_t;
  typedef logic signed [SUM_W-1:0] lvl_sum_t;
  typedef logic signed [COUNT_W-1:0] lvl_count_t;
  typedef logic signed [ROW_W-1:0] lvl_row_t;

  localparam lvl_int_t INT_MAX = {1'b0, {(INT_W - 1) {1'b1}}};
  localparam lvl_int_t INT_MIN = {1'b1, {(INT_W - 1) {1'b0}}};

  function automatic lvl_int_array_t lvl_int_from_targets(input hrx_tgt_t [HRX_TARGETS-1:0] target);
    lvl_int_array_t integrator;
    for (int i = 0; i < HRX_TARGETS; i++) begin
      integrator[i] = {target[i], {INT_FRAC{1'b0}}};
    end
    return integrator;
  endfunction

  // Table form: level means in slicer mode, outer midpoints in NRZ
  function automatic hrx_lvl_tbl_t lvl_table(input lvl_int_array_t integrator,
                                             input hrx_mode_e mode, input hrx_detect_e detect);
    hrx_lvl_tbl_t tbl;
    hrx_tgt_t [HRX_TARGETS-1:0] upper;
    logic signed [HRX_TGT_W+1:0] row_sum;
    logic signed [HRX_TGT_W:0] pair_sum;
    int low;
    int high;

    for (int i = 0; i < HRX_TARGETS; i++) begin
      upper[i] = integrator[i][INT_W-1:INT_FRAC];
    end

    for (int a = 0; a < HYPOTHESES; a++) begin
      row_sum = '0;
      for (int p = 0; p < HYPOTHESES; p++) begin
        row_sum = row_sum + (HRX_TGT_W + 2)'(upper[HYPOTHESES*a+p]);
      end
      for (int p = 0; p < HYPOTHESES; p++) begin
        if (detect == HRX_DETECT_SLICER) begin
          tbl.target[HYPOTHESES*a+p] = row_sum[HRX_TGT_W+1:2];
        end else begin
          tbl.target[HYPOTHESES*a+p] = upper[HYPOTHESES*a+p];
        end
      end
    end

    for (int p = 0; p < HYPOTHESES; p++) begin
      for (int j = 0; j < LEVEL_THRESHOLDS; j++) begin
        if (mode == HRX_MODE_NRZ_26G) begin
          low  = p;
          high = HYPOTHESES * (HYPOTHESES - 1) + p;
        end else begin
          low  = HYPOTHESES * j + p;
          high = HYPOTHESES * (j + 1) + p;
        end
        pair_sum = (HRX_TGT_W + 1)'(tbl.target[low]) + (HRX_TGT_W + 1)'(tbl.target[high]);
        tbl.thr[LEVEL_THRESHOLDS*p+j] = HRX_TGT_W'(pair_sum >>> 1);
      end
    end
    return tbl;
  endfunction

  localparam lvl_int_array_t INT_RESET = lvl_int_from_targets(HRX_CFG_DEFAULT.adapt.target);

  function automatic hrx_lvl_forms_t lvl_forms(input lvl_int_array_t integrator);
    hrx_lvl_forms_t forms;
    for (int form = 0; form < HRX_LVL_FORMS; form++) begin
      forms[form] = lvl_table(
          integrator,
          form[0] ? HRX_MODE_NRZ_26G : HRX_MODE_PAM4_53G,
          form[1] ? HRX_DETECT_SLICER : HRX_DETECT_DFE1
      );
    end
    return forms;
  endfunction

  localparam hrx_lvl_forms_t TBL_RESET = lvl_forms(INT_RESET);

  // The slicer form of PAM4 holds the level means
  localparam logic [HRX_LVL_FORM_W-1:0] MEAN_FORM = hrx_lvl_form(
      HRX_DETECT_SLICER, HRX_MODE_PAM4_53G
  );
  localparam int SPAN_W = HRX_TGT_W + 1 + HRX_LOCK_SPACING_SHIFT;

  typedef logic signed [SPAN_W-1:0] lvl_span_t;
  typedef hrx_tgt_t [HRX_LEVELS-1:0] lvl_mean_t;

  // Every p of a level holds the same mean, so one of the four is enough
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lvl_mean_t lvl_means(input hrx_lvl_tbl_t tbl);
    lvl_mean_t mean;
    for (int a = 0; a < HRX_LEVELS; a++) begin
      mean[a] = tbl.target[HYPOTHESES*a];
    end
    return mean;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic lvl_spacing_ok(input lvl_mean_t mean, input hrx_mode_e mode);
    lvl_span_t span;
    lvl_span_t gap;
    logic ok;
    span = SPAN_W'(mean[HRX_LEVELS-1]) - SPAN_W'(mean[0]);
    ok   = span > 0;
    if (mode != HRX_MODE_NRZ_26G) begin
      for (int a = 0; a < HRX_LEVELS - 1; a++) begin
        gap = SPAN_W'(mean[a+1]) - SPAN_W'(mean[a]);
        ok  = ok && ((gap <<< HRX_LOCK_SPACING_SHIFT) >= span);
      end
    end
    return ok;
  endfunction

  // Margins of the thresholds, a fixed share of the gap between the two
  // targets that each threshold splits, for the per-branch form of each mode
  typedef hrx_tgt_t [HRX_THRESHOLDS-1:0] lvl_margin_t;
  typedef lvl_margin_t [1:0] lvl_margins_t;

  function automatic lvl_margins_t lvl_margins(input lvl_int_array_t integrator);
    lvl_margins_t margin;
    logic signed [HRX_TGT_W:0] gap;
    int low;
    int high;
    for (int nrz = 0; nrz < 2; nrz++) begin
      for (int p = 0; p < HYPOTHESES; p++) begin
        for (int j = 0; j < LEVEL_THRESHOLDS; j++) begin
          if (nrz != 0) begin
            low  = p;
            high = HYPOTHESES * (HYPOTHESES - 1) + p;
          end else begin
            low  = HYPOTHESES * j + p;
            high = HYPOTHESES * (j + 1) + p;
          end
          gap = (HRX_TGT_W + 1)'($signed(integrator[high][INT_W-1:INT_FRAC])) -
              (HRX_TGT_W + 1)'($signed(integrator[low][INT_W-1:INT_FRAC]));
          margin[nrz][LEVEL_THRESHOLDS*p+j] = HRX_TGT_W'(gap >>> HRX_LOCK_MARGIN_SHIFT);
        end
      end
    end
    return margin;
  endfunction

  localparam lvl_margins_t MARGIN_RESET = lvl_margins(INT_RESET);

  localparam logic SPACING_RESET = lvl_spacing_ok(
      lvl_means(TBL_RESET[MEAN_FORM]), HRX_CFG_DEFAULT.lane.mode
  );
  localparam logic [HRX_LVL_FORM_W-1:0] FORM_RESET = hrx_lvl_form(
      HRX_DETECT_DFE1, HRX_CFG_DEFAULT.lane.mode
  );

  // Configuration copy
  hrx_cfg_t lvl_cfg_copy;
  logic [7:0] lvl_err_mag_cfg_s4;
  logic lvl_cfg_epoch;
  logic lvl_cfg_load;

  // Errors of the block at s4
  hrx_tgt_t [HRX_TARGETS-1:0] lvl_target_s4;
  logic [SYMBOLS-1:0][HRX_SYM_W-1:0] lvl_prev_s4;
  lvl_err_t [SYMBOLS-1:0] lvl_err_s4;
  logic [SYMBOLS-1:0][1:0] lvl_large_s4;
  logic [SYMBOLS-1:0][1:0] lvl_sign_s4;
  lvl_count_t lvl_large_count_s4;
  logic [HRX_SYM_W-1:0] lvl_last_sym;

  // Decisions near a threshold in the block at s4
  lvl_margins_t lvl_margin;
  logic lvl_nrz_s4;
  hrx_tgt_t [HRX_THRESHOLDS-1:0] lvl_thr_s4;
  hrx_tgt_t [HRX_THRESHOLDS-1:0] lvl_margin_s4;
  logic [SYMBOLS-1:0][1:0] lvl_near_s4;
  lvl_count_t lvl_near_count_s4;

  // Decisions per level of the block at s4
  logic [HRX_LEVELS-1:0][SYMBOLS-1:0][1:0] lvl_level_term_s4;
  lvl_count_t [HRX_LEVELS-1:0] lvl_level_count_s4;

  // Register view of the block at s5
  logic [HRX_LVL_FORM_W-1:0] lvl_csr_form;

  // Stage s5
  logic [SYMBOLS-1:0][HRX_SYM_W-1:0] lvl_sym_s5;
  logic [HRX_SYM_W-1:0] lvl_prev_s5;
  logic [SYMBOLS-1:0][1:0] lvl_sign_s5;
  logic [SYMBOLS-1:0][HRX_TARGETS-1:0] lvl_branch_s5;

  // Sign sums of the block at s5
  logic [HRX_TARGETS-1:0][SYMBOLS-1:0][1:0] lvl_branch_sign_s5;
  lvl_count_t [HRX_TARGETS-1:0] lvl_branch_sum_s5;
  lvl_row_t [HYPOTHESES-1:0] lvl_row_sum_s5;
  lvl_sum_t [HYPOTHESES-1:0] lvl_row_step_s5;
  lvl_sum_t [HRX_TARGETS-1:0] lvl_branch_step_s5;
  logic lvl_level_on_s5;
  logic lvl_branch_ready_s5;
  logic lvl_branch_on_s5;
  logic lvl_reload_s5;
  logic [LOCK_COUNT_W-1:0] lvl_lock_count;

  // Stage s6
  lvl_sum_t [HYPOTHESES-1:0] lvl_row_step_s6;
  lvl_sum_t [HRX_TARGETS-1:0] lvl_branch_step_s6;
  logic lvl_update_s6;

  // Integrators
  lvl_int_array_t lvl_integrator;
  lvl_int_array_t lvl_integrator_next;
  logic lvl_update;
  logic lvl_reload;

  // Fields this unit does not need, and the sign bit of the count
  logic unused_inputs;

  assign unused_inputs = ^{
          mlse_pd_side_s4.marker,
          mlse_pd_side_s4.detect,
          mlse_pd_dec_s4,
          csr_lane_cfg,
          seq_lane_ctrl,
          lvl_cfg_copy,
          lvl_cfg_epoch,
          lvl_large_count_s4,
          lvl_level_count_s4,
          lvl_near_count_s4
      };

  hrx_cfg_copy #(
      .CFG_T(hrx_cfg_t),
      .RESET_VALUE(HRX_CFG_DEFAULT)
  ) u_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(mlse_pd_side_s4.epoch),
      .cfg_active(csr_lane_cfg),
      .cfg_local(lvl_cfg_copy),
      .cfg_epoch(lvl_cfg_epoch),
      .cfg_load(lvl_cfg_load)
  );

  // The first block of an epoch at s4 brings its own configuration
  assign lvl_err_mag_cfg_s4 = lvl_cfg_load ? csr_lane_cfg.seq.lock_err_mag :
      lvl_cfg_copy.seq.lock_err_mag;

  // The early decisions come from the per-branch targets in every detect
  // setting, so the errors do too. The mode changes only the thresholds.
  assign lvl_target_s4 = lvl_mlse_tbl[hrx_lvl_form(HRX_DETECT_DFE1, HRX_MODE_PAM4_53G)].target;

  always_comb begin
    for (int k = 0; k < SYMBOLS; k++) begin
      lvl_prev_s4[k] = (k == 0) ? lvl_last_sym : mlse_pd_dec_s4[k-1].sym;
    end
  end

  // One error slice per symbol
  for (genvar k = 0; k < SYMBOLS; k++) begin : g_symbol
    hrx_lvl_error u_error (
        .sample (mlse_lvl_y_s4[k]),
        .sym    (mlse_pd_dec_s4[k].sym),
        .prev   (lvl_prev_s4[k]),
        .target (lvl_target_s4),
        .err_mag(lvl_err_mag_cfg_s4),
        .err    (lvl_err_s4[k]),
        .exceeds(lvl_large_s4[k][0]),
        .sign   (lvl_sign_s4[k])
    );

    assign lvl_large_s4[k][1] = 1'b0;
  end

  // The large errors go in as +1 terms, so the count uses the same tree as
  // the branch sums.
  hrx_lvl_sign_sum #(
      .SYMBOLS(SYMBOLS)
  ) u_large_count (
      .term(lvl_large_s4),
      .sum (lvl_large_count_s4)
  );

  // Near decisions, in the per-branch form of the block's own mode
  assign lvl_nrz_s4 = (lvl_cfg_load ? csr_lane_cfg.lane.mode : lvl_cfg_copy.lane.mode) ==
      HRX_MODE_NRZ_26G;
  assign lvl_thr_s4 = lvl_mlse_tbl[hrx_lvl_form(HRX_DETECT_DFE1,
                                               lvl_nrz_s4 ? HRX_MODE_NRZ_26G : HRX_MODE_PAM4_53G)].thr;
  assign lvl_margin_s4 = lvl_margin[lvl_nrz_s4];

  for (genvar k = 0; k < SYMBOLS; k++) begin : g_near
    hrx_lvl_near u_near (
        .sample (mlse_lvl_y_s4[k]),
        .prev   (lvl_prev_s4[k]),
        .thr    (lvl_thr_s4),
        .margin (lvl_margin_s4),
        .is_near(lvl_near_s4[k][0])
    );

    assign lvl_near_s4[k][1] = 1'b0;
  end

  hrx_lvl_sign_sum #(
      .SYMBOLS(SYMBOLS)
  ) u_near_count (
      .term(lvl_near_s4),
      .sum (lvl_near_count_s4)
  );

  // Level use, again as +1 terms
  always_comb begin
    for (int a = 0; a < HRX_LEVELS; a++) begin
      for (int k = 0; k < SYMBOLS; k++) begin
        lvl_level_term_s4[a][k] = {1'b0, mlse_pd_dec_s4[k].sym == HRX_SYM_W'(a)};
      end
    end
  end

  for (genvar a = 0; a < HRX_LEVELS; a++) begin : g_level
    hrx_lvl_sign_sum #(
        .SYMBOLS(SYMBOLS)
    ) u_level_count (
        .term(lvl_level_term_s4[a]),
        .sum (lvl_level_count_s4[a])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_last_sym <= '0;
      lvl_sym_s5 <= '0;
      lvl_prev_s5 <= '0;
      lvl_sign_s5 <= '0;
      lvl_seq_errors_s5 <= '0;
      lvl_seq_valid_s5 <= 1'b0;
      lvl_seq_levels_s5 <= '0;
      lvl_seq_near_s5 <= '0;
      lvl_adapt_err_s5 <= '0;
    end else begin
      lvl_last_sym <= mlse_pd_dec_s4[SYMBOLS-1].sym;
      for (int k = 0; k < SYMBOLS; k++) begin
        lvl_sym_s5[k] <= mlse_pd_dec_s4[k].sym;
      end
      lvl_prev_s5 <= lvl_last_sym;
      lvl_sign_s5 <= lvl_sign_s4;
      lvl_seq_errors_s5 <= 8'(lvl_large_count_s4);
      lvl_seq_valid_s5 <= mlse_pd_side_s4.valid;
      for (int a = 0; a < HRX_LEVELS; a++) begin
        lvl_seq_levels_s5[a] <= HRX_LEVEL_COUNT_W'(lvl_level_count_s4[a]);
      end
      lvl_seq_near_s5 <= 8'(lvl_near_count_s4);
      lvl_adapt_err_s5 <= lvl_err_s4;
    end
  end

  // Error signs summed per branch
  always_comb begin
    for (int k = 0; k < SYMBOLS; k++) begin
      lvl_branch_s5[k] = '0;
      lvl_branch_s5[k][{lvl_sym_s5[k], (k==0)?lvl_prev_s5 : lvl_sym_s5[k-1]}] = 1'b1;
      for (int b = 0; b < HRX_TARGETS; b++) begin
        lvl_branch_sign_s5[b][k] = lvl_branch_s5[k][b] ? lvl_sign_s5[k] : 2'b00;
      end
    end
  end

  for (genvar b = 0; b < HRX_TARGETS; b++) begin : g_branch
    hrx_lvl_sign_sum #(
        .SYMBOLS(SYMBOLS)
    ) u_sign_sum (
        .term(lvl_branch_sign_s5[b]),
        .sum (lvl_branch_sum_s5[b])
    );
  end

  // Enables and freezes of the block at s5
  assign lvl_level_on_s5 = lvl_seq_valid_s5 && seq_lane_ctrl.lvl_adapt &&
      lvl_cfg_copy.adapt.lvl_en && !lf_lvl_sparse && !seq_lane_ctrl.eye_active;
  assign lvl_branch_ready_s5 = lvl_seq_valid_s5 && seq_lane_ctrl.tgt_adapt &&
      lvl_cfg_copy.adapt.tgt_en && !lf_lvl_sparse && !seq_lane_ctrl.eye_active;
  assign lvl_branch_on_s5 = lvl_branch_ready_s5 && (!seq_lane_ctrl.lock || lvl_lock_count == '0);

  // Branch rate in lock
  // Once locked, only one ready block in 256 moves the branches. At the
  // climb's rate the targets follow the phase lag of a frequency ramp within
  // tens of blocks and cancel the post-cursor term of the timing detector.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_lock_count <= '0;
    end else if (!seq_lane_ctrl.lock) begin
      lvl_lock_count <= '0;
    end else if (lvl_branch_ready_s5) begin
      lvl_lock_count <= lvl_lock_count + 1'b1;
    end
  end

  // A restarting commit, or any commit with adaptation off, marks its first
  // block for a reload of the targets when that block reaches s5.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_reload_s5 <= 1'b0;
    end else begin
      lvl_reload_s5 <= lvl_cfg_load && (hrx_cfg_restarts(lvl_cfg_copy, csr_lane_cfg) ||
                                        !(csr_lane_cfg.adapt.lvl_en || csr_lane_cfg.adapt.tgt_en));
    end
  end

  // Steps of the block at s5, zero where its adaptation is off
  always_comb begin
    for (int a = 0; a < HYPOTHESES; a++) begin
      lvl_row_sum_s5[a] = '0;
      for (int p = 0; p < HYPOTHESES; p++) begin
        lvl_row_sum_s5[a] = lvl_row_sum_s5[a] + ROW_W'(lvl_branch_sum_s5[HYPOTHESES*a+p]);
      end
      lvl_row_step_s5[a] = '0;
      if (lvl_level_on_s5) begin
        lvl_row_step_s5[a] = SUM_W'(lvl_row_sum_s5[a]) <<<
            (MU_BASE - int'(lvl_cfg_copy.adapt.mu_lvl));
      end
    end
    for (int b = 0; b < HRX_TARGETS; b++) begin
      lvl_branch_step_s5[b] = '0;
      if (lvl_branch_on_s5) begin
        lvl_branch_step_s5[b] = SUM_W'(lvl_branch_sum_s5[b]) <<<
            (MU_BASE - int'(lvl_cfg_copy.adapt.mu_tgt));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_row_step_s6 <= '0;
      lvl_branch_step_s6 <= '0;
      lvl_update_s6 <= 1'b0;
    end else begin
      lvl_row_step_s6 <= lvl_row_step_s5;
      lvl_branch_step_s6 <= lvl_branch_step_s5;
      lvl_update_s6 <= lvl_level_on_s5 || lvl_branch_on_s5;
    end
  end

  // Sign-error LMS update with saturation, one three-input add per target
  always_comb begin
    lvl_sum_t total;
    for (int b = 0; b < HRX_TARGETS; b++) begin
      total = SUM_W'(lvl_integrator[b]) + lvl_row_step_s6[b/HYPOTHESES] + lvl_branch_step_s6[b];
      if (total > SUM_W'(INT_MAX)) begin
        lvl_integrator_next[b] = INT_MAX;
      end else if (total < SUM_W'(INT_MIN)) begin
        lvl_integrator_next[b] = INT_MIN;
      end else begin
        lvl_integrator_next[b] = INT_W'(total);
      end
    end
  end

  assign lvl_update = lvl_update_s6;
  assign lvl_reload = lvl_reload_s5 || seq_lane_reload;

  // A commit's reload takes the targets of the first block of the new epoch,
  // which is at s5 and therefore in the copy, and the sequencer's takes the
  // copy as it stands. Either replaces the update of the block at s6.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_integrator <= INT_RESET;
    end else if (lvl_reload) begin
      lvl_integrator <= lvl_int_from_targets(lvl_cfg_copy.adapt.target);
    end else if (lvl_update) begin
      lvl_integrator <= lvl_integrator_next;
    end
  end

  // Table register, every form, and the margins of its per-branch forms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_mlse_tbl <= TBL_RESET;
      lvl_margin <= MARGIN_RESET;
    end else begin
      lvl_mlse_tbl <= lvl_forms(lvl_integrator);
      lvl_margin <= lvl_margins(lvl_integrator);
    end
  end

  // Register view, the per-branch form of the mode of the block that was at s5
  // when the table loaded. It shows the targets that the early decisions use,
  // so software that copies it into LVL_TARGET keeps them in every detect
  // setting.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_csr_form <= FORM_RESET;
    end else begin
      lvl_csr_form <= hrx_lvl_form(HRX_DETECT_DFE1, lvl_cfg_copy.lane.mode);
    end
  end

  assign lvl_csr_tbl = lvl_mlse_tbl[lvl_csr_form];

  // Spacing of the level means in the table register, judged by the mode of
  // the block at s5
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_seq_spacing_ok <= SPACING_RESET;
    end else begin
      lvl_seq_spacing_ok <=
          lvl_spacing_ok(lvl_means(lvl_mlse_tbl[MEAN_FORM]), lvl_cfg_copy.lane.mode);
    end
  end

endmodule
