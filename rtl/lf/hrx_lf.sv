// Clock-recovery loop filter and PI code generator.
// The filter stage finishes the detector's carry-save sum and feeds it through
// a proportional path and a saturating frequency integrator into a phase
// accumulator. In the FREQ gear a rotational frequency detector watches the
// detector's lobes and steps the integrator on each slip, by their order in
// PAM4 (with a kick out of the dead zone) and by the slip rate in NRZ. The
// code stage moves pi_code towards the accumulator's integer part plus the
// eye-scan offset, at most the programmed slew per cycle and always the short
// way round modulo 128.
module hrx_lf
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input logic clk,
    input logic rst_n,
    input hrx_pd_cs_t pd_lf_cs_s5,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_seq_ctrl_t seq_lane_ctrl,
    output hrx_pi_t pi_code,
    output logic lf_lvl_sparse,
    output hrx_cdr_status_t lf_csr_status
);

  localparam int PHASE_FRAC = 20;
  localparam int PHASE_W = HRX_PI_W + PHASE_FRAC;
  localparam int STEP_W = HRX_PD_W + PHASE_FRAC;
  localparam int FREQ_SUM_W = STEP_W + 2;
  localparam int SHIFT_W = 5;
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(PHASE_FRAC);
  localparam logic signed [HRX_FREQ_W-1:0] FREQ_MAX = {1'b0, {(HRX_FREQ_W - 1) {1'b1}}};
  localparam logic signed [HRX_FREQ_W-1:0] FREQ_MIN = {1'b1, {(HRX_FREQ_W - 1) {1'b0}}};
  localparam int SPARSE_HANG_W = 4;
  localparam logic [SPARSE_HANG_W-1:0] SPARSE_HANG = SPARSE_HANG_W'(8);

  // Frequency detector
  localparam int PAIR_W = HRX_PD_W + 1;
  localparam int PAIR_COUNT_W = HRX_PD_CNT_W + 1;
  localparam int FD_RUN_W = 4;
  localparam logic [FD_RUN_W-1:0] FD_RUN_MAX = {FD_RUN_W{1'b1}};
  localparam int FD_QUIET_W = 6;
  localparam logic [FD_QUIET_W-1:0] FD_QUIET_LAST = {FD_QUIET_W{1'b1}};
  localparam int FD_PERIOD_W = 8;
  localparam logic [FD_PERIOD_W-1:0] FD_PERIOD_MAX = {FD_PERIOD_W{1'b1}};
  // A step is about 27 ppm at any block size: half a code per block at 144
  // symbols, a sixteenth at 16
  localparam int FD_BLOCK_SHIFT = $clog2(144 / SYMBOLS + 1) - 1;
  localparam int FD_STEP_SHIFT = PHASE_FRAC - 1 - FD_BLOCK_SHIFT;
  localparam int FD_KICK_SHIFT = PHASE_W - 2;

  typedef enum logic [1:0] {
    FD_NONE  = 2'd0,
    FD_EARLY = 2'd1,
    FD_LATE  = 2'd2
  } fd_lobe_e;

  // One code per block is 1e6 / (128 * SYMBOLS) ppm. The readout counts
  // sixteenths of a ppm, so it is freq * 2e6 / SYMBOLS / 2^24.
  localparam int PPM_SHIFT = 24;
  localparam int PPM_SCALE = (2000000 + SYMBOLS / 2) / SYMBOLS;
  localparam int PPM_SCALE_W = $clog2(PPM_SCALE + 1) + 1;
  localparam int PPM_PRODUCT_W = (HRX_FREQ_W + PPM_SCALE_W > PPM_SHIFT + HRX_PPM_W) ?
      HRX_FREQ_W + PPM_SCALE_W : PPM_SHIFT + HRX_PPM_W + 1;
  localparam logic signed [HRX_PPM_W-1:0] PPM_MAX = {1'b0, {(HRX_PPM_W - 1) {1'b1}}};
  localparam logic signed [HRX_PPM_W-1:0] PPM_MIN = {1'b1, {(HRX_PPM_W - 1) {1'b0}}};

  typedef struct packed {
    hrx_mode_e mode;
    hrx_cfg_cdr_t cdr;
    logic signed [HRX_PI_W-1:0] pi_offset;
  } lf_cfg_t;

  localparam lf_cfg_t LF_CFG_DEFAULT = '{
      mode: HRX_CFG_DEFAULT.lane.mode,
      cdr: HRX_CFG_DEFAULT.cdr,
      pi_offset: HRX_CFG_DEFAULT.mon.pi_offset
  };

  // Configuration copy
  lf_cfg_t cfg_active;
  lf_cfg_t cfg_s6;
  logic cfg_load;

  // The copy's epoch is only needed inside the wrapper
  /* verilator lint_off UNUSEDSIGNAL */
  logic cfg_epoch;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg_active = '{
          mode: csr_lane_cfg.lane.mode,
          cdr: csr_lane_cfg.cdr,
          pi_offset: csr_lane_cfg.mon.pi_offset
      };

  hrx_cfg_copy #(
      .CFG_T(lf_cfg_t),
      .RESET_VALUE(LF_CFG_DEFAULT)
  ) u_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(pd_lf_cs_s5.side.epoch),
      .cfg_active(cfg_active),
      .cfg_local(cfg_s6),
      .cfg_epoch(cfg_epoch),
      .cfg_load(cfg_load)
  );

  // Shift amounts and the sparse test are worked out for both banks and
  // picked late, to keep the epoch compare off the path into the shifter.
  function automatic logic [2*SHIFT_W-1:0] gear_shifts(input logic [4:0] kp, input logic [4:0] ki,
                                                       input logic [3:0] acq_gear,
                                                       input hrx_gear_e gear);
    logic [SHIFT_W-1:0] ki_raise;
    logic [SHIFT_W-1:0] ki_raised;
    logic [SHIFT_W-1:0] kp_left;
    logic [SHIFT_W-1:0] ki_left;

    case (gear)
      HRX_GEAR_FREQ: ki_raise = SHIFT_W'(acq_gear);
      HRX_GEAR_PHASE: ki_raise = SHIFT_W'(acq_gear >> 1);
      default: ki_raise = '0;
    endcase

    ki_raised = (ki > ki_raise) ? ki - ki_raise : '0;
    kp_left   = (kp > SHIFT_MAX) ? '0 : SHIFT_MAX - kp;
    ki_left   = (ki_raised > SHIFT_MAX) ? '0 : SHIFT_MAX - ki_raised;
    return {kp_left, ki_left};
  endfunction

  // Final detector addition and sparse test
  logic signed [HRX_PD_W-1:0] pd_total_s5;
  logic [HRX_PD_CNT_W-1:0] pd_count_s5;
  logic sparse_active;
  logic sparse_local;
  logic block_sparse_s5;

  assign pd_total_s5 = pd_lf_cs_s5.term_sum + pd_lf_cs_s5.term_carry;
  assign pd_count_s5 = pd_lf_cs_s5.count_sum + pd_lf_cs_s5.count_carry;
  assign sparse_active = pd_count_s5 < HRX_PD_CNT_W'(cfg_active.cdr.min_trans);
  assign sparse_local = pd_count_s5 < HRX_PD_CNT_W'(cfg_s6.cdr.min_trans);
  assign block_sparse_s5 = !pd_lf_cs_s5.side.valid || (cfg_load ? sparse_active : sparse_local);

  // Gear shifts
  logic [2*SHIFT_W-1:0] shifts_active;
  logic [2*SHIFT_W-1:0] shifts_local;
  logic [  SHIFT_W-1:0] kp_left;
  logic [  SHIFT_W-1:0] ki_left;

  assign shifts_active = gear_shifts(
      cfg_active.cdr.kp, cfg_active.cdr.ki, cfg_active.cdr.acq_gear, seq_lane_ctrl.cdr_gear
  );
  assign shifts_local = gear_shifts(
      cfg_s6.cdr.kp, cfg_s6.cdr.ki, cfg_s6.cdr.acq_gear, seq_lane_ctrl.cdr_gear
  );
  assign {kp_left, ki_left} = cfg_load ? shifts_active : shifts_local;

  // Proportional and integral steps
  logic p_hold_s5;
  logic freq_hold_s5;
  logic [PHASE_W-1:0] p_shifted_s5;
  logic [PHASE_W-1:0] p_step_s5;
  logic signed [STEP_W-1:0] i_step_s5;

  assign p_hold_s5 = seq_lane_ctrl.cdr_hold || block_sparse_s5;
  assign freq_hold_s5 = p_hold_s5 || seq_lane_ctrl.cdr_freq_hold;

  // Only the bits the phase keeps modulo 2^27 are formed
  assign p_shifted_s5 = PHASE_W'(STEP_W'(pd_total_s5) <<< kp_left);
  assign p_step_s5 = p_hold_s5 ? '0 : p_shifted_s5;
  assign i_step_s5 = STEP_W'(pd_total_s5) <<< ki_left;

  // Frequency detector: lobe class of the last two blocks
  logic gear_freq;
  logic signed [HRX_PD_W-1:0] fd_error_s5;
  logic [HRX_PD_CNT_W-1:0] fd_count_s5;
  logic signed [HRX_PD_W-1:0] fd_error;
  logic [HRX_PD_CNT_W-1:0] fd_count;
  logic signed [PAIR_W-1:0] fd_pair;
  logic signed [PAIR_W:0] fd_pair_count;
  fd_lobe_e fd_class;

  assign gear_freq = seq_lane_ctrl.cdr_gear == HRX_GEAR_FREQ;

  // The NRZ S-curve has no dead zone to tell the lock crossing from the wrap,
  // so NRZ steers by the slip rate instead and never kicks.
  logic fd_enable;
  logic fd_nrz;
  hrx_mode_e block_mode_s5;

  assign block_mode_s5 = cfg_load ? cfg_active.mode : cfg_s6.mode;
  assign fd_nrz = block_mode_s5 == HRX_MODE_NRZ_26G;
  assign fd_enable = gear_freq && !fd_nrz;
  assign fd_error_s5 = p_hold_s5 ? '0 : pd_total_s5;
  assign fd_count_s5 = p_hold_s5 ? '0 : pd_count_s5;
  assign fd_pair = PAIR_W'(fd_error_s5) + PAIR_W'(fd_error);
  assign fd_pair_count = (PAIR_W + 1)'(PAIR_COUNT_W'(fd_count_s5) + PAIR_COUNT_W'(fd_count));

  always_comb begin
    if ((PAIR_W + 1)'(fd_pair) > fd_pair_count) begin
      fd_class = FD_EARLY;
    end else if ((PAIR_W + 1)'(fd_pair) < -fd_pair_count) begin
      fd_class = FD_LATE;
    end else begin
      fd_class = FD_NONE;
    end
  end

  // Slip test: a change of lobe within the span of the lobe before it
  fd_lobe_e fd_lobe;
  logic [FD_RUN_W-1:0] fd_span;
  logic [FD_RUN_W-1:0] fd_gap;
  logic [FD_RUN_W-1:0] fd_span_next;
  logic [FD_RUN_W-1:0] fd_gap_next;
  logic [FD_RUN_W:0] fd_span_sum;
  logic fd_lobe_seen;
  logic fd_change;
  logic fd_slip;

  assign fd_lobe_seen = fd_class != FD_NONE;
  assign fd_change = fd_lobe_seen && fd_lobe != FD_NONE && fd_class != fd_lobe;
  assign fd_slip = fd_change && fd_gap < fd_span;
  assign fd_span_sum = (FD_RUN_W + 1)'(fd_span) + (FD_RUN_W + 1)'(fd_gap) + 1'b1;

  always_comb begin
    fd_span_next = fd_span;
    fd_gap_next  = (fd_gap == FD_RUN_MAX) ? fd_gap : fd_gap + 1'b1;
    if (fd_lobe_seen) begin
      fd_gap_next = '0;
      if (fd_class != fd_lobe) begin
        fd_span_next = FD_RUN_W'(1);
      end else if (fd_span_sum > (FD_RUN_W + 1)'(FD_RUN_MAX)) begin
        fd_span_next = FD_RUN_MAX;
      end else begin
        fd_span_next = FD_RUN_W'(fd_span_sum);
      end
    end
  end

  // Frequency step and phase kick. Both are registered and act one cycle
  // later, which keeps the lobe test off the paths into freq and phase.
  logic signed [1:0] fd_step;
  logic signed [1:0] fd_step_next;
  logic fd_kick;
  logic fd_kick_next;
  logic [FD_QUIET_W-1:0] fd_quiet;
  logic [FD_QUIET_W-1:0] fd_quiet_next;

  // NRZ slip period: one step per slipped UI, reversed when the slips come
  // faster than the UI before
  logic fd_rise;
  logic [FD_PERIOD_W-1:0] fd_period;
  logic [FD_PERIOD_W-1:0] fd_period_next;
  logic [FD_PERIOD_W-1:0] fd_last_period;
  logic fd_down;
  logic fd_down_next;

  assign fd_rise = fd_change && fd_class == FD_EARLY;
  assign fd_down_next = fd_down ^ (fd_rise && fd_period < fd_last_period);
  assign fd_period_next = fd_rise ? '0 : (fd_period == FD_PERIOD_MAX) ? fd_period :
      fd_period + 1'b1;

  always_comb begin
    if (fd_enable && fd_slip) begin
      fd_step_next = (fd_class == FD_EARLY) ? 2'sd1 : -2'sd1;
    end else if (gear_freq && fd_nrz && fd_rise) begin
      fd_step_next = fd_down_next ? -2'sd1 : 2'sd1;
    end else begin
      fd_step_next = 2'sd0;
    end
  end

  assign fd_kick_next = fd_enable && !seq_lane_ctrl.cdr_hold && !fd_lobe_seen &&
      fd_quiet == FD_QUIET_LAST;
  assign fd_quiet_next = (fd_lobe_seen || seq_lane_ctrl.cdr_hold || !gear_freq) ? '0 :
      fd_quiet + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_error <= '0;
      fd_count <= '0;
      fd_lobe <= FD_NONE;
      fd_span <= '0;
      fd_gap <= FD_RUN_MAX;
      fd_quiet <= '0;
      fd_step <= '0;
      fd_kick <= 1'b0;
      fd_period <= '0;
      fd_last_period <= '0;
      fd_down <= 1'b0;
    end else begin
      fd_error <= fd_error_s5;
      fd_count <= fd_count_s5;
      if (fd_lobe_seen) begin
        fd_lobe <= fd_class;
      end
      fd_span <= fd_span_next;
      fd_gap <= fd_gap_next;
      fd_quiet <= fd_quiet_next;
      fd_step <= fd_step_next;
      fd_kick <= fd_kick_next;
      fd_period <= fd_period_next;
      fd_down <= fd_down_next;
      if (fd_rise) begin
        fd_last_period <= fd_period;
      end
    end
  end

  logic signed [STEP_W-1:0] f_step_s5;
  logic [PHASE_W-1:0] k_step_s5;

  assign f_step_s5 = gear_freq ? STEP_W'(fd_step) <<< FD_STEP_SHIFT : '0;
  assign k_step_s5 = (gear_freq && fd_kick && !seq_lane_ctrl.cdr_hold) ?
      PHASE_W'(1) << FD_KICK_SHIFT : '0;

  // Phase accumulator and frequency integrator
  logic [PHASE_W-1:0] phase_s6;
  logic [PHASE_W-1:0] phase_next;
  logic signed [HRX_FREQ_W-1:0] freq_s6;
  logic signed [HRX_FREQ_W-1:0] freq_next;
  logic [PHASE_W-1:0] phase_base;
  logic signed [FREQ_SUM_W-1:0] freq_sum;

  assign phase_base = phase_s6 + PHASE_W'(freq_s6) + k_step_s5;
  assign phase_next = phase_base + p_step_s5;
  assign freq_sum   = FREQ_SUM_W'(freq_s6) + FREQ_SUM_W'(f_step_s5) + FREQ_SUM_W'(i_step_s5);

  always_comb begin
    if (freq_hold_s5) begin
      freq_next = freq_s6;
    end else if (freq_sum > FREQ_SUM_W'(FREQ_MAX)) begin
      freq_next = FREQ_MAX;
    end else if (freq_sum < FREQ_SUM_W'(FREQ_MIN)) begin
      freq_next = FREQ_MIN;
    end else begin
      freq_next = HRX_FREQ_W'(freq_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_s6 <= '0;
      freq_s6  <= '0;
    end else begin
      phase_s6 <= phase_next;
      freq_s6  <= freq_next;
    end
  end

  // Sparse hang-over
  logic [SPARSE_HANG_W-1:0] sparse_hang;
  logic [SPARSE_HANG_W-1:0] sparse_hang_next;

  assign sparse_hang_next = block_sparse_s5 ? SPARSE_HANG :
      (sparse_hang != '0) ? sparse_hang - 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sparse_hang   <= '0;
      lf_lvl_sparse <= 1'b0;
    end else begin
      sparse_hang   <= sparse_hang_next;
      lf_lvl_sparse <= sparse_hang_next != '0;
    end
  end

  // Code generator
  hrx_pi_t pi_offset_s6;
  hrx_pi_t pi_target_s6;
  logic signed [HRX_PI_W-1:0] pi_diff_s6;
  logic signed [HRX_PI_W-1:0] pi_slew_s6;
  logic signed [HRX_PI_W-1:0] pi_step_s6;

  assign pi_offset_s6 = seq_lane_ctrl.eye_active ? cfg_s6.pi_offset : '0;
  assign pi_target_s6 = phase_s6[PHASE_W-1-:HRX_PI_W] + pi_offset_s6;
  assign pi_diff_s6   = pi_target_s6 - pi_code;
  assign pi_slew_s6   = HRX_PI_W'(cfg_s6.cdr.slew);

  always_comb begin
    if (pi_diff_s6 > pi_slew_s6) begin
      pi_step_s6 = pi_slew_s6;
    end else if (pi_diff_s6 < -pi_slew_s6) begin
      pi_step_s6 = -pi_slew_s6;
    end else begin
      pi_step_s6 = pi_diff_s6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi_code <= '0;
    end else begin
      pi_code <= pi_code + pi_step_s6;
    end
  end

  // Status
  // The fraction below the readout LSB is dropped after rounding
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PPM_PRODUCT_W-1:0] ppm_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [PPM_PRODUCT_W-PPM_SHIFT-1:0] ppm_rounded;
  logic signed [HRX_PPM_W-1:0] ppm_next;
  logic signed [HRX_PPM_W-1:0] ppm;

  assign ppm_product = PPM_PRODUCT_W'(freq_s6) * PPM_PRODUCT_W'(PPM_SCALE) +
      PPM_PRODUCT_W'(1 << (PPM_SHIFT - 1));
  assign ppm_rounded = ppm_product[PPM_PRODUCT_W-1:PPM_SHIFT];

  always_comb begin
    if (ppm_rounded > (PPM_PRODUCT_W - PPM_SHIFT)'(PPM_MAX)) begin
      ppm_next = PPM_MAX;
    end else if (ppm_rounded < (PPM_PRODUCT_W - PPM_SHIFT)'(PPM_MIN)) begin
      ppm_next = PPM_MIN;
    end else begin
      ppm_next = HRX_PPM_W'(ppm_rounded);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ppm <= '0;
    end else begin
      ppm <= ppm_next;
    end
  end

  assign lf_csr_status = '{pi_code: pi_code, freq: freq_s6, ppm: ppm, sparse: lf_lvl_sparse};

`ifdef FORMAL
  // Yosys takes the slew property only as an immediate assertion, so we keep
  // last cycle's code and slew here and compare in every cycle out of reset.
  logic formal_past_valid;
  hrx_pi_t formal_past_code;
  logic [$bits(cfg_s6.cdr.slew)-1:0] formal_past_slew;
  logic signed [HRX_PI_W-1:0] formal_move;
  logic [HRX_PI_W:0] formal_move_size;

  initial formal_past_valid = 1'b0;

  always_ff @(posedge clk) begin
    formal_past_valid <= rst_n;
    formal_past_code  <= pi_code;
    formal_past_slew  <= cfg_s6.cdr.slew;
  end

  assign formal_move = pi_code - formal_past_code;
  assign formal_move_size = formal_move < 0 ? -(HRX_PI_W + 1)'(formal_move) : (HRX_PI_W + 1)'(formal_move);

  always_comb begin
    if (formal_past_valid && rst_n) begin
      assert (formal_move_size <= (HRX_PI_W + 1)'(formal_past_slew));
    end
  end
`endif

endmodule
