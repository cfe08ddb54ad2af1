// Shared widths, encodings, structs and configuration of the Hamina-RX lane
package hrx_pkg;

  // Sample and symbol widths
  localparam int HRX_ADC_W = 7;
  localparam int HRX_TRIM_W = 6;
  localparam int HRX_SYM_W = 2;
  localparam int HRX_Y_W = 8;

  // FFE
  localparam int HRX_FFE_TAPS = 24;
  localparam int HRX_TAP_W = 9;
  localparam int HRX_FFE_POS_W = 5;
  localparam int HRX_FFE_SHIFT = 6;
  localparam int HRX_FFE_SUM_W = HRX_ADC_W + HRX_TAP_W + 5;

  // Targets and thresholds carry two fraction bits below the FFE output LSB
  localparam int HRX_TGT_W = 10;
  localparam int HRX_TGT_FRAC = 2;
  localparam int HRX_TARGETS = 16;
  localparam int HRX_THRESHOLDS = 12;
  localparam int HRX_ERR_W = HRX_TGT_W + 1;

  // Level check of the lock monitor. An inner spacing of the level means
  // must be at least 1/8 of the outer span, and every level in use must take
  // at least 1/16 (PAM4) or 1/8 (NRZ) of the early decisions of a window.
  localparam int HRX_LEVELS = 4;
  localparam int HRX_LEVEL_COUNT_W = 8;
  localparam int HRX_LOCK_SPACING_SHIFT = 3;
  localparam int HRX_LOCK_USE_SHIFT_PAM4 = 4;
  localparam int HRX_LOCK_USE_SHIFT_NRZ = 3;

  // Margin check of the lock monitor. A decision is near when its FFE output
  // lies within a quarter of the gap of a threshold of its branch. The share
  // of near decisions a window may hold is set by seq.lock_margin.
  localparam int HRX_LOCK_MARGIN_SHIFT = 2;

  // Viterbi engines: window steps around the decided symbols, branch-metric
  // quantization and modulo path metrics
  localparam int HRX_STATES = 4;
  localparam int HRX_MLSE_WARMUP = 12;
  localparam int HRX_MLSE_LOOKAHEAD = 12;
  localparam int HRX_BM_DIST_SHIFT = 0;
  localparam int HRX_BM_DIST_SHIFT_NRZ = 1;
  localparam int HRX_BM_DIST_MAX = 255;
  localparam int HRX_BM_SQ_SHIFT = 7;
  localparam int HRX_BM_W = 9;
  localparam int HRX_PM_W = HRX_BM_W + 2;
  localparam int HRX_LOWCONF_PM_SHIFT = 4;

  // Clock recovery
  localparam int HRX_PI_W = 7;
  localparam int HRX_PD_W = 13;
  localparam int HRX_PD_CNT_W = 9;
  localparam int HRX_FREQ_W = 24;
  localparam int HRX_PPM_W = 16;

  // Timestamps
  localparam int HRX_UI_W = 64;
  localparam int HRX_TS_DELAY_W = 3;

  // Fixed latencies in clock cycles. Stage s0 is the block on adc_sample,
  // early decisions leave the detector at s4 and final decisions at
  // s4 + HRX_DET_LAT, and pcs_* carry the block at s0 + HRX_LANE_LAT.
  localparam int HRX_STAGE_EARLY = 4;
  localparam int HRX_DET_LAT = 52;
  localparam int HRX_LANE_LAT = 60;

  // Register-file geometry
  localparam int HRX_APB_AW = 12;
  localparam int HRX_APB_DW = 32;

  // Mode and detector encodings
  typedef enum logic [1:0] {
    HRX_MODE_PAM4_53G = 2'd0,
    HRX_MODE_PAM4_26G = 2'd1,
    HRX_MODE_NRZ_26G  = 2'd2
  } hrx_mode_e;

  typedef enum logic [1:0] {
    HRX_DETECT_SLICER = 2'd0,
    HRX_DETECT_DFE1   = 2'd1,
    HRX_DETECT_MLSE   = 2'd2
  } hrx_detect_e;

  typedef enum logic [1:0] {
    HRX_GEAR_FREQ  = 2'd0,
    HRX_GEAR_PHASE = 2'd1,
    HRX_GEAR_TRACK = 2'd2
  } hrx_gear_e;

  typedef enum logic [1:0] {
    HRX_PRBS_OFF = 2'd0,
    HRX_PRBS_7   = 2'd1,
    HRX_PRBS_15  = 2'd2,
    HRX_PRBS_31  = 2'd3
  } hrx_prbs_e;

  // Sequencer states, as read in STATUS.seq_state
  typedef enum logic [3:0] {
    HRX_SEQ_RESET     = 4'd0,
    HRX_SEQ_WAIT_SD   = 4'd1,
    HRX_SEQ_FREQ      = 4'd2,
    HRX_SEQ_PHASE     = 4'd3,
    HRX_SEQ_ADAPT_LVL = 4'd4,
    HRX_SEQ_ADAPT_FFE = 4'd5,
    HRX_SEQ_ADAPT_TGT = 4'd6,
    HRX_SEQ_DETECT    = 4'd7,
    HRX_SEQ_LOCKED    = 4'd8,
    HRX_SEQ_EYE       = 4'd9,
    HRX_SEQ_TIMEOUT   = 4'd10
  } hrx_seq_state_e;

  // Element types
  typedef logic signed [HRX_ADC_W-1:0] hrx_sample_t;
  typedef logic signed [HRX_Y_W-1:0] hrx_y_t;
  typedef logic signed [HRX_TAP_W-1:0] hrx_tap_t;
  typedef logic signed [HRX_TGT_W-1:0] hrx_tgt_t;
  typedef logic signed [HRX_TRIM_W-1:0] hrx_trim_code_t;
  typedef logic [HRX_PI_W-1:0] hrx_pi_t;
  typedef logic [HRX_LEVELS-1:0][HRX_LEVEL_COUNT_W-1:0] hrx_level_count_t;

  // Per-block sideband, carried beside every block from s0 to the PCS port
  typedef struct packed {
    logic valid;
    logic epoch;
    logic marker;
    hrx_detect_e detect;
  } hrx_side_t;

  // Per-symbol early decision
  typedef struct packed {
    logic [HRX_SYM_W-1:0] sym;
    logic esign;
    logic lowconf;
  } hrx_dec_t;

  // Per-slice analog trims
  typedef struct packed {
    hrx_trim_code_t skew;
    hrx_trim_code_t gain;
    hrx_trim_code_t offset;
  } hrx_trim_t;

  // Branch targets t(a, p) at index 4*a + p, and per-hypothesis thresholds
  // thr(p, j) at index 3*p + j between levels j and j + 1
  typedef struct packed {
    hrx_tgt_t [HRX_TARGETS-1:0] target;
    hrx_tgt_t [HRX_THRESHOLDS-1:0] thr;
  } hrx_lvl_tbl_t;

  // Phase-detector sum in carry-save form
  typedef struct packed {
    hrx_side_t side;
    logic [HRX_PD_W-1:0] term_sum;
    logic [HRX_PD_W-1:0] term_carry;
    logic [HRX_PD_CNT_W-1:0] count_sum;
    logic [HRX_PD_CNT_W-1:0] count_carry;
  } hrx_pd_cs_t;

  // Block at s5 and the loop's view of it, from hrx_lf to its frequency detector
  typedef struct packed {
    logic signed [HRX_PD_W-1:0] error;
    logic [HRX_PD_CNT_W-1:0] count;
    logic block_hold;
    logic loop_hold;
    logic gear_freq;
    logic gear_phase;
    logic nrz;
    logic slow;
  } hrx_lf_fd_t;

  // Sequencer commands to the datapath
  typedef struct packed {
    hrx_gear_e cdr_gear;
    logic cdr_hold;
    logic cdr_freq_hold;
    logic cdr_freq_clear;
    logic tiadc_adapt;
    logic lvl_adapt;
    logic ffe_adapt;
    logic tgt_adapt;
    logic detect_en;
    logic lock;
    logic eye_active;
    logic ffe_coarse;
  } hrx_seq_ctrl_t;

  // Configuration, one sub-struct per consumer
  typedef struct packed {
    hrx_mode_e mode;
    hrx_detect_e detect;
    logic precode;
    logic gray;
    logic [7:0] lowconf_margin;
  } hrx_cfg_lane_t;

  typedef struct packed {
    logic [HRX_FFE_POS_W-1:0] main_pos;
    hrx_tap_t main_tap;
    hrx_tap_t pre1_tap;
    hrx_tap_t [HRX_FFE_TAPS-1:0] tap;
  } hrx_cfg_ffe_t;

  typedef struct packed {
    logic [4:0]  kp;
    logic [4:0]  ki;
    logic [3:0]  acq_gear;
    logic [3:0]  slew;
    logic [7:0]  min_trans;
    logic [15:0] pd_mask;
  } hrx_cfg_cdr_t;

  typedef struct packed {
    logic tiadc_offset_en;
    logic tiadc_gain_en;
    logic tiadc_skew_en;
    logic lvl_en;
    logic ffe_en;
    logic tgt_en;
    logic ffe_sign_sign;
    logic [3:0] decim;
    logic [3:0] mu_tiadc;
    logic [3:0] mu_lvl;
    logic [3:0] mu_ffe;
    logic [3:0] mu_tgt;
    logic [3:0] mu_skew;
    logic [3:0] leak;
    hrx_tgt_t [HRX_TARGETS-1:0] target;
  } hrx_cfg_adapt_t;

  typedef struct packed {
    logic [15:0] sd_debounce;
    logic [19:0] t_freq;
    logic [19:0] t_phase;
    logic [19:0] t_adapt;
    logic [23:0] watchdog;
    logic [3:0]  lock_window;
    logic [3:0]  lock_good;
    logic [3:0]  lock_fail;
    logic [15:0] lock_limit;
    logic [7:0]  lock_err_mag;
    logic [3:0]  lock_margin;
  } hrx_cfg_seq_t;

  typedef struct packed {logic [HRX_TS_DELAY_W-1:0] ts_pi_delay;} hrx_cfg_ts_t;

  typedef struct packed {
    logic eye_en;
    logic signed [HRX_PI_W-1:0] pi_offset;
    logic signed [HRX_Y_W-1:0] lvl_offset;
    logic [15:0] dwell;
    logic [7:0] burst;
    hrx_prbs_e prbs;
    logic prbs_raw;
    logic [3:0] snr_window;
  } hrx_cfg_mon_t;

  typedef struct packed {
    hrx_cfg_lane_t lane;
    hrx_cfg_ffe_t ffe;
    hrx_cfg_cdr_t cdr;
    hrx_cfg_adapt_t adapt;
    hrx_cfg_seq_t seq;
    hrx_cfg_ts_t ts;
    hrx_cfg_mon_t mon;
  } hrx_cfg_t;

  // Lane status and events towards the register file
  typedef struct packed {
    logic lock;
    logic sigdet;
    logic timeout;
    logic eye_active;
    hrx_seq_state_e seq_state;
    logic lock_event;
    logic lol_event;
    logic los_event;
    logic timeout_event;
    logic eye_done_event;
  } hrx_seq_status_t;

  typedef struct packed {
    hrx_pi_t pi_code;
    logic signed [HRX_FREQ_W-1:0] freq;
    logic signed [HRX_PPM_W-1:0] ppm;
    logic sparse;
  } hrx_cdr_status_t;

  typedef struct packed {
    logic valid;
    logic [HRX_UI_W-1:0] ui_count;
    hrx_pi_t pi_phase;
    logic [15:0] latency_ui;
    logic done_event;
  } hrx_ts_status_t;

  // Reset values of the configuration, which are also the shadow defaults
  localparam hrx_tgt_t HRX_TGT_LVL0 = -10'sd384;
  localparam hrx_tgt_t HRX_TGT_LVL1 = -10'sd128;
  localparam hrx_tgt_t HRX_TGT_LVL2 = 10'sd128;
  localparam hrx_tgt_t HRX_TGT_LVL3 = 10'sd384;

  localparam hrx_cfg_t HRX_CFG_DEFAULT = '{
      lane: '{
          mode: HRX_MODE_PAM4_53G,
          detect: HRX_DETECT_DFE1,
          precode: 1'b0,
          gray: 1'b1,
          lowconf_margin: 8'd8
      },
      ffe: '{main_pos: 5'd4, main_tap: 9'sd128, pre1_tap: 9'sd0, tap: '0},
      cdr: '{
          kp: 5'd8,
          ki: 5'd16,
          acq_gear: 4'd2,
          slew: 4'd8,
          min_trans: 8'd8,
          pd_mask: 16'h7BDE
      },
      adapt: '{
          tiadc_offset_en: 1'b1,
          tiadc_gain_en: 1'b1,
          tiadc_skew_en: 1'b0,
          lvl_en: 1'b1,
          ffe_en: 1'b1,
          tgt_en: 1'b1,
          ffe_sign_sign: 1'b0,
          decim: 4'd3,
          mu_tiadc: 4'd10,
          mu_lvl: 4'd8,
          mu_ffe: 4'd10,
          mu_tgt: 4'd9,
          mu_skew: 4'd12,
          leak: 4'd0,
          target: '{
              HRX_TGT_LVL3,
              HRX_TGT_LVL3,
              HRX_TGT_LVL3,
              HRX_TGT_LVL3,
              HRX_TGT_LVL2,
              HRX_TGT_LVL2,
              HRX_TGT_LVL2,
              HRX_TGT_LVL2,
              HRX_TGT_LVL1,
              HRX_TGT_LVL1,
              HRX_TGT_LVL1,
              HRX_TGT_LVL1,
              HRX_TGT_LVL0,
              HRX_TGT_LVL0,
              HRX_TGT_LVL0,
              HRX_TGT_LVL0
          }
      },
      seq: '{
          sd_debounce: 16'd16,
          t_freq: 20'd1024,
          t_phase: 20'd512,
          t_adapt: 20'd256,
          watchdog: 24'd16384,
          lock_window: 4'd6,
          lock_good: 4'd2,
          lock_fail: 4'd3,
          lock_limit: 16'd960,
          lock_err_mag: 8'd18,
          lock_margin: 4'd5
      },
      ts: '{ts_pi_delay: 3'd2},
      mon: '{
          eye_en: 1'b0,
          pi_offset: 7'sd0,
          lvl_offset: 8'sd0,
          dwell: 16'd1024,
          burst: 8'd16,
          prbs: HRX_PRBS_OFF,
          prbs_raw: 1'b0,
          snr_window: 4'd8
      }
  };

  // A commit that changes the mode or the main position restarts the
  // start-up sequence and reloads adapted state from the registers.
  // Whole structs are passed so callers need not pick fields, and most bits go unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic hrx_cfg_restarts(input hrx_cfg_t old_cfg, input hrx_cfg_t new_cfg);
    return (old_cfg.lane.mode != new_cfg.lane.mode) ||
        (old_cfg.ffe.main_pos != new_cfg.ffe.main_pos);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Free taps that a bank reload loads. With FFE adaptation on and no free
  // FFE_TAP entry programmed, the post-cursor taps start at -1/2, 1/8 and -1/8
  // of the main tap (the first one at -1/8 at 26.5625 GBd), which opens the
  // early DFE's eye on long reaches.
  typedef hrx_tap_t [HRX_FFE_TAPS-1:0] hrx_ffe_taps_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hrx_ffe_taps_t hrx_ffe_start_taps(input hrx_cfg_t cfg);
    hrx_ffe_taps_t taps;
    logic programmed;
    logic signed [HRX_TAP_W:0] half;
    logic signed [HRX_TAP_W:0] eighth;
    int first;
    programmed = 1'b0;
    for (int j = 0; j < HRX_FFE_TAPS; j++) begin
      if (j != int'(cfg.ffe.main_pos) && j + 1 != int'(cfg.ffe.main_pos) &&
          cfg.ffe.tap[j] != '0) begin
        programmed = 1'b1;
      end
    end
    if (!cfg.adapt.ffe_en || programmed || int'(cfg.ffe.main_pos) > HRX_FFE_TAPS - 2) begin
      return cfg.ffe.tap;
    end
    half = {cfg.ffe.main_tap[HRX_TAP_W-1], cfg.ffe.main_tap};
    eighth = half >>> 3;
    half = half >>> 1;
    first = int'(cfg.ffe.main_pos) + 1;
    taps = '0;
    if (cfg.lane.mode != HRX_MODE_PAM4_53G) begin
      taps[first] = hrx_tap_t'(-eighth);
      return taps;
    end
    taps[first] = hrx_tap_t'(-half);
    if (first + 1 < HRX_FFE_TAPS) taps[first+1] = hrx_tap_t'(eighth);
    if (first + 2 < HRX_FFE_TAPS) taps[first+2] = hrx_tap_t'(-eighth);
    return taps;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PAM4 level index to signed level value (-3, -1, +1, +3)
  function automatic logic signed [2:0] hrx_level(input logic [HRX_SYM_W-1:0] sym);
    return 3'(signed'({1'b0, sym, 1'b0}) - 4'sd3);
  endfunction

  // Table forms of hrx_lvl side by side, indexed by {detect is slicer, mode
  // is nrz_26g}. Forms 0 and 1 carry the per-branch targets.
  localparam int HRX_LVL_FORM_W = 2;
  localparam int HRX_LVL_FORMS = 1 << HRX_LVL_FORM_W;

  typedef hrx_lvl_tbl_t [HRX_LVL_FORMS-1:0] hrx_lvl_forms_t;

  function automatic logic [HRX_LVL_FORM_W-1:0] hrx_lvl_form(input hrx_detect_e detect,
                                                            input hrx_mode_e mode);
    return {detect == HRX_DETECT_SLICER, mode == HRX_MODE_NRZ_26G};
  endfunction

  // Sign extension of a register field of the given width to the APB word
  function automatic logic [HRX_APB_DW-1:0] hrx_sext(input logic [HRX_APB_DW-1:0] value,
                                                     input int width);
    logic [HRX_APB_DW-1:0] result;
    for (int b = 0; b < HRX_APB_DW; b++) begin
      result[b] = (b < width) ? value[b] : value[width-1];
    end
    return result;
  endfunction

  // Reset configuration of a build. The lock-monitor window grows by
  // floor(log2(144 / symbols)) so that a window holds about as many symbols
  // as 2^6 blocks of 144 (2^9 blocks of 16), and min_trans shrinks by the
  // same shift to keep about the same share of the block (1 at 16 symbols).
  function automatic hrx_cfg_t hrx_cfg_default(input int symbols);
    hrx_cfg_t cfg;
    cfg = HRX_CFG_DEFAULT;
    if (symbols > 0 && symbols < 144) begin
      cfg.seq.lock_window = 4'(int'(HRX_CFG_DEFAULT.seq.lock_window) + $clog2(144 / symbols + 1) - 1);
      cfg.cdr.min_trans = HRX_CFG_DEFAULT.cdr.min_trans >> ($clog2(144 / symbols + 1) - 1);
    end
    return cfg;
  endfunction

endpackage
