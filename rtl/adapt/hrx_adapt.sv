// FFE tap adaptation by LMS or sign-sign LMS.
// Every 32 cycles we take one block: its FFE input samples at s1 and, four
// cycles later, the errors of a decimated set of its symbols at s5. One
// narrow product per lane and one adder tree then walk the 24 tap positions,
// one per cycle, into saturating integrators, and a round that saw no hold
// or commit ends with a swap request for the staged bank of the FFE. The
// integrators reload their start taps on the same edges as the FFE's bank.
module hrx_adapt
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input logic clk,
    input logic rst_n,
    input hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1,
    // Only valid and epoch of the s1 block are used
    /* verilator lint_off UNUSEDSIGNAL */
    input hrx_side_t tiadc_ffe_side_s1,
    input hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_seq_ctrl_t seq_lane_ctrl,
    input logic lf_lvl_sparse,
    input logic seq_lane_reload,
    output hrx_tap_t [HRX_FFE_TAPS-1:0] adapt_ffe_bank,
    output logic adapt_ffe_swap
);

  localparam int SPACING = 8;
  localparam int SPACING_W = $clog2(SPACING);
  localparam int LANES = SYMBOLS / SPACING;
  localparam int HISTORY = HRX_FFE_TAPS - 1;
  localparam int STREAM = SYMBOLS + HISTORY;

  localparam int PHASE_W = 5;
  localparam int ROUND_W = 15;
  localparam logic [PHASE_W-1:0] PHASE_SAMPLE = 0;
  localparam logic [PHASE_W-1:0] PHASE_OCCUPANCY = 3;
  localparam logic [PHASE_W-1:0] PHASE_ERROR = 4;
  localparam logic [PHASE_W-1:0] PHASE_TERM = 5;
  localparam logic [PHASE_W-1:0] PHASE_UPDATE = 7;
  localparam logic [PHASE_W-1:0] PHASE_TERM_LAST = PHASE_W'(int'(PHASE_TERM) + HRX_FFE_TAPS - 1);
  localparam logic [PHASE_W-1:0] PHASE_UPDATE_LAST = PHASE_W'(int'(PHASE_UPDATE) + HRX_FFE_TAPS - 1);
  localparam logic [PHASE_W-1:0] PHASE_LAST = '1;

  localparam int INT_FRAC = 16;
  localparam int INT_W = HRX_TAP_W + INT_FRAC;
  localparam int TERM_W = HRX_ERR_W + HRX_ADC_W;
  localparam int GRAD_W = TERM_W + $clog2(LANES + 1);
  localparam int GRAD_SHIFT = 9;
  localparam int SIGN_TERM = 512;
  localparam int LEAK_BASE = 20;
  localparam int MU_COARSE = 4;
  localparam int SUM_W = GRAD_W + GRAD_SHIFT + 3;

  if (SYMBOLS % SPACING != 0) begin : g_spacing_check
    $error("SYMBOLS must be a multiple of the lane spacing");
  end

  typedef logic signed [INT_W-1:0] adapt_int_t;
  typedef logic signed [TERM_W-1:0] adapt_term_t;
  typedef logic signed [GRAD_W-1:0] adapt_grad_t;
  typedef logic signed [SUM_W-1:0] adapt_sum_t;
  typedef logic signed [HRX_ERR_W-1:0] adapt_err_t;
  typedef hrx_tap_t [HRX_FFE_TAPS-1:0] adapt_taps_t;

  localparam adapt_sum_t INT_MAX = adapt_sum_t'({1'b0, {(INT_W - 1) {1'b1}}});
  localparam adapt_sum_t INT_MIN = -INT_MAX - 1;

  typedef struct packed {
    hrx_mode_e mode;
    logic [HRX_FFE_POS_W-1:0] main_pos;
    adapt_taps_t tap;
    logic ffe_en;
    logic ffe_sign_sign;
    logic [3:0] decim;
    logic [3:0] mu_ffe;
    logic [3:0] leak;
  } adapt_cfg_t;

  localparam adapt_cfg_t CFG_RESET = '{
      mode: HRX_CFG_DEFAULT.lane.mode,
      main_pos: HRX_CFG_DEFAULT.ffe.main_pos,
      tap: hrx_ffe_start_taps(HRX_CFG_DEFAULT),
      ffe_en: HRX_CFG_DEFAULT.adapt.ffe_en,
      ffe_sign_sign: HRX_CFG_DEFAULT.adapt.ffe_sign_sign,
      decim: HRX_CFG_DEFAULT.adapt.decim,
      mu_ffe: HRX_CFG_DEFAULT.adapt.mu_ffe,
      leak: HRX_CFG_DEFAULT.adapt.leak
  };

  function automatic adapt_int_t int_from_tap(input hrx_tap_t tap);
    return {tap, {INT_FRAC{1'b0}}};
  endfunction

  function automatic logic signed [1:0] sign_of(input logic signed [HRX_ERR_W-1:0] value);
    if (value > 0) return 2'sd1;
    if (value < 0) return -2'sd1;
    return 2'sd0;
  endfunction

  // Configuration copy, keyed like the FFE's own
  adapt_cfg_t cfg_incoming;
  adapt_cfg_t cfg_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cfg_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cfg_load;
  logic cfg_reload;
  adapt_taps_t start_taps;

  assign cfg_incoming = '{
          mode: csr_lane_cfg.lane.mode,
          main_pos: csr_lane_cfg.ffe.main_pos,
          tap: hrx_ffe_start_taps(csr_lane_cfg),
          ffe_en: csr_lane_cfg.adapt.ffe_en,
          ffe_sign_sign: csr_lane_cfg.adapt.ffe_sign_sign,
          decim: csr_lane_cfg.adapt.decim,
          mu_ffe: csr_lane_cfg.adapt.mu_ffe,
          leak: csr_lane_cfg.adapt.leak
      };

  hrx_cfg_copy #(
      .CFG_T(adapt_cfg_t),
      .RESET_VALUE(CFG_RESET)
  ) u_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(tiadc_ffe_side_s1.epoch),
      .cfg_active(cfg_incoming),
      .cfg_local(cfg_q),
      .cfg_epoch(cfg_epoch),
      .cfg_load(cfg_load)
  );

  // The FFE reloads its bank with the start taps on exactly these cycles, so
  // we do the same to keep the integrators and the bank in step.
  assign cfg_reload = seq_lane_reload || (cfg_load && (cfg_q.mode != cfg_incoming.mode ||
      cfg_q.main_pos != cfg_incoming.main_pos || !cfg_incoming.ffe_en ||
      cfg_q.tap != cfg_incoming.tap));
  assign start_taps = cfg_load ? cfg_incoming.tap : cfg_q.tap;

  // Round phase and number
  logic [PHASE_W-1:0] phase_q;
  logic [ROUND_W-1:0] round_q;
  logic round_end;

  assign round_end = phase_q == PHASE_LAST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= '0;
    end else if (round_end) begin
      round_q <= round_q + 1'b1;
    end
  end

  // Sample history and snapshot
  hrx_sample_t [HISTORY-1:0] history_q;
  hrx_sample_t [STREAM-1:0] stream_s1;
  hrx_sample_t [STREAM-1:0] snapshot_q;
  logic snapshot_capture;
  logic snapshot_shift;
  logic snapshot_en;

  assign stream_s1 = {tiadc_ffe_sample_s1, history_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q <= stream_s1[STREAM-1:SYMBOLS];
    end
  end

  // Each slot shifts the snapshot one sample older, so a lane reads a
  // fixed position and sees z[k - j] in slot j.
  assign snapshot_capture = phase_q == PHASE_SAMPLE;
  assign snapshot_shift = phase_q >= PHASE_TERM && phase_q <= PHASE_TERM_LAST;
  assign snapshot_en = snapshot_capture || snapshot_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (snapshot_en) begin
      if (snapshot_capture) begin
        snapshot_q <= stream_s1;
      end else begin
        snapshot_q <= {snapshot_q[STREAM-2:0], hrx_sample_t'(0)};
      end
    end
  end

  // Hold, occupancy and the live flag
  logic hold;
  logic [3:0] level_seen;
  logic occupied;
  logic live_q;
  logic live_next;

  assign hold = !seq_lane_ctrl.ffe_adapt || seq_lane_ctrl.eye_active || lf_lvl_sparse ||
      !cfg_q.ffe_en || seq_lane_reload;

  always_comb begin
    level_seen = '0;
    for (int k = 0; k < SYMBOLS; k++) begin
      level_seen[mlse_pd_dec_s4[k].sym] = 1'b1;
    end
  end

  assign occupied = (cfg_q.mode == HRX_MODE_NRZ_26G) ? (level_seen[0] && level_seen[3]) :
      (&level_seen);

  always_comb begin
    unique case (phase_q)
      PHASE_SAMPLE: live_next = tiadc_ffe_side_s1.valid && !hold;
      PHASE_OCCUPANCY: live_next = live_q && !hold && !cfg_load && occupied;
      PHASE_LAST: live_next = 1'b0;
      default: live_next = live_q && !hold && !cfg_load;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= live_next;
    end
  end

  // Lane errors and decimation mask
  logic [SPACING_W-1:0] lane_offset;
  logic [3:0] decim_used;
  logic [ROUND_W-SPACING_W-1:0] lane_mask;
  logic error_capture;
  adapt_err_t [LANES-1:0] lane_err_q;
  logic [LANES-1:0] lane_used_q;
  logic coarse_q;

  assign lane_offset = round_q[SPACING_W-1:0];
  assign decim_used = (cfg_q.decim < 4'(SPACING_W)) ? 4'(SPACING_W) : cfg_q.decim;
  assign lane_mask = (ROUND_W - SPACING_W)'((1 << (decim_used - 4'(SPACING_W))) - 1);
  assign error_capture = phase_q == PHASE_ERROR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_err_q  <= '0;
      lane_used_q <= '0;
      coarse_q    <= 1'b0;
    end else if (error_capture) begin
      for (int i = 0; i < LANES; i++) begin
        lane_err_q[i] <= lvl_adapt_err_s5[SPACING*i+int'(lane_offset)];
        lane_used_q[i] <= ((
            (ROUND_W - SPACING_W)'(i) ^ round_q[ROUND_W-1:SPACING_W]) & lane_mask) == '0;
      end
      coarse_q <= seq_lane_ctrl.ffe_coarse;
    end
  end

  // Terms, one narrow product per lane
  adapt_term_t [LANES-1:0] term_q;
  adapt_term_t [LANES-1:0] term_next;
  logic term_en;

  assign term_en = snapshot_shift;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      hrx_sample_t sample;
      sample = snapshot_q[HISTORY+SPACING*i+int'(lane_offset)];
      if (!lane_used_q[i]) begin
        term_next[i] = '0;
      end else if (cfg_q.ffe_sign_sign) begin
        term_next[i] =
            adapt_term_t'(sign_of(lane_err_q[i]) * sign_of(HRX_ERR_W'(sample)) * SIGN_TERM);
      end else begin
        term_next[i] = adapt_term_t'(lane_err_q[i]) * adapt_term_t'(sample);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_q <= '0;
    end else if (term_en) begin
      term_q <= term_next;
    end
  end

  // Gradient of one tap
  adapt_grad_t grad_q;
  adapt_grad_t grad_next;

  always_comb begin
    grad_next = '0;
    for (int i = 0; i < LANES; i++) begin
      grad_next = grad_next + adapt_grad_t'(term_q[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_q <= '0;
    end else begin
      grad_q <= grad_next;
    end
  end

  // Integrator update
  adapt_int_t [HRX_FFE_TAPS-1:0] integrator_q;
  logic [PHASE_W-1:0] update_tap;
  logic update_slot;
  logic update_main;
  logic update_en;
  logic [3:0] step_shift;
  adapt_int_t integrator_old;
  adapt_sum_t step_raw;
  adapt_sum_t step;
  adapt_sum_t leak_step;
  adapt_sum_t integrator_sum;
  adapt_int_t integrator_new;

  assign update_tap = phase_q - PHASE_UPDATE;
  assign update_slot = phase_q >= PHASE_UPDATE && phase_q <= PHASE_UPDATE_LAST;
  assign update_main = update_tap == cfg_q.main_pos ||
      (cfg_q.main_pos != '0 && update_tap == cfg_q.main_pos - 1'b1);
  assign update_en = update_slot && live_q && !update_main;

  always_comb begin
    if (!coarse_q) begin
      step_shift = cfg_q.mu_ffe;
    end else if (cfg_q.mu_ffe >= 4'(MU_COARSE)) begin
      step_shift = cfg_q.mu_ffe - 4'(MU_COARSE);
    end else begin
      step_shift = '0;
    end
  end

  assign integrator_old = update_slot ? integrator_q[update_tap] : '0;
  assign step_raw = -(adapt_sum_t'(grad_q) <<< GRAD_SHIFT);

  always_comb begin
    if (step_shift == '0) begin
      step = step_raw;
    end else begin
      step = (step_raw + (adapt_sum_t'(1) <<< (step_shift - 1'b1))) >>> step_shift;
    end
    if (cfg_q.leak == '0) begin
      leak_step = '0;
    end else begin
      leak_step = adapt_sum_t'(integrator_old) >>> (5'(LEAK_BASE) - 5'(cfg_q.leak));
    end
    integrator_sum = adapt_sum_t'(integrator_old) + step - leak_step;
    if (integrator_sum > INT_MAX) begin
      integrator_new = INT_MAX[INT_W-1:0];
    end else if (integrator_sum < INT_MIN) begin
      integrator_new = INT_MIN[INT_W-1:0];
    end else begin
      integrator_new = integrator_sum[INT_W-1:0];
    end
  end

  for (genvar j = 0; j < HRX_FFE_TAPS; j++) begin : g_integrator
    logic integrator_en;

    assign integrator_en = cfg_reload || (update_en && int'(update_tap) == j);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        integrator_q[j] <= int_from_tap(CFG_RESET.tap[j]);
      end else if (integrator_en) begin
        integrator_q[j] <= cfg_reload ? int_from_tap(start_taps[j]) : integrator_new;
      end
    end

    assign adapt_ffe_bank[j] = integrator_q[j][INT_W-1:INT_FRAC];
  end

  // Swap request in phase 31 of a live round
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_ffe_swap <= 1'b0;
    end else begin
      adapt_ffe_swap <= (phase_q == PHASE_LAST - 1'b1) && live_next;
    end
  end

endmodule
