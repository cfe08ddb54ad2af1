// Output path and timestamps of the lane.
// Final decisions enter at s56 and leave on the PCS port at s60 in every mode
// and detect setting. We undo the 1/(1+D) precoding across block edges, map
// levels to Gray or binary bits or NRZ bits, and gate the block with its valid
// and the live lock. A block decided near an eye-scan PI offset carries a mark
// from s0 and leaves invalid. The UI counter and timestamp capture sit in
// hrx_out_ts.
module hrx_out
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           adc_valid,
    input  logic                           csr_out_ts_arm,
    input  logic                           csr_lane_epoch,
    input  hrx_cfg_t                       csr_lane_cfg,
    input  hrx_pi_t                        pi_code,
    input  logic                           lf_out_eye_offset_s7,
    input  hrx_seq_ctrl_t                  seq_lane_ctrl,
    input  hrx_side_t                      mlse_out_side_s56,
    input  hrx_dec_t       [  SYMBOLS-1:0] mlse_out_dec_s56,
    output logic                           out_tiadc_marker_s0,
    output logic                           adc_rate,
    output logic           [2*SYMBOLS-1:0] pcs_data,
    output logic           [  SYMBOLS-1:0] pcs_lowconf,
    output logic                           pcs_marker,
    output logic                           pcs_valid,
    output logic                           out_csr_epoch,
    output hrx_ts_status_t                 out_csr_ts
);

  // A code governs the block at s0 two cycles later. The detector's
  // look-ahead reads the next block, and the FFE history and the engine
  // warm-up reach EYE_TRAIL blocks back, so the mark of a block covers the
  // codes of EYE_TRAIL + 2 blocks.
  localparam int EYE_TRAIL = (HRX_MLSE_WARMUP + HRX_FFE_TAPS - 1 + SYMBOLS - 1) / SYMBOLS;
  localparam int EYE_CODES = EYE_TRAIL + 2;
  localparam int EYE_MARK_LAST = HRX_STAGE_EARLY + HRX_DET_LAT + 2;

  typedef logic [SYMBOLS-1:0][HRX_SYM_W-1:0] out_syms_t;

  // Block identity carried through s57..s59
  typedef struct packed {
    logic valid;
    logic epoch;
    logic marker;
  } out_side_t;

  // Configuration copy
  hrx_cfg_lane_t out_cfg_s57;
  logic out_cfg_epoch;
  logic out_cfg_load_s56;

  // Stage s57
  out_side_t out_side_s57;
  out_syms_t out_sym_s57;
  logic [SYMBOLS-1:0] out_lowconf_s57;
  logic [HRX_SYM_W-1:0] out_history_s57;
  out_syms_t out_prev_s57;
  logic [2*SYMBOLS-1:0] out_bits_s57;

  // Stages s58 and s59
  out_side_t out_side_s58;
  logic [2*SYMBOLS-1:0] out_bits_s58;
  logic [SYMBOLS-1:0] out_lowconf_s58;
  out_side_t out_side_s59;
  logic [2*SYMBOLS-1:0] out_bits_s59;
  logic [SYMBOLS-1:0] out_lowconf_s59;

  logic out_pcs_valid_s59;

  // Eye mark, s0 to s58
  logic [EYE_CODES-1:0] out_eye_history_s0;
  logic out_eye_mark_s0;
  logic [EYE_MARK_LAST:1] out_eye_mark_delay;
  logic out_eye_mark_s58;

  // Fields of the shared structs that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{
          csr_lane_epoch,
          mlse_out_side_s56.detect,
          out_cfg_epoch,
          out_cfg_load_s56,
          out_cfg_s57.detect,
          out_cfg_s57.lowconf_margin
      };

  hrx_cfg_copy #(
      .CFG_T(hrx_cfg_lane_t),
      .RESET_VALUE(HRX_CFG_DEFAULT.lane)
  ) u_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(mlse_out_side_s56.epoch),
      .cfg_active(csr_lane_cfg.lane),
      .cfg_local(out_cfg_s57),
      .cfg_epoch(out_cfg_epoch),
      .cfg_load(out_cfg_load_s56)
  );

  // Eye mark of the block at s0
  assign out_eye_mark_s0 = |out_eye_history_s0;
  assign out_eye_mark_s58 = out_eye_mark_delay[EYE_MARK_LAST];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_eye_history_s0 <= '0;
      out_eye_mark_delay <= '0;
    end else begin
      out_eye_history_s0 <= {out_eye_history_s0[EYE_CODES-2:0], lf_out_eye_offset_s7};
      out_eye_mark_delay <= {out_eye_mark_delay[EYE_MARK_LAST-1:1], out_eye_mark_s0};
    end
  end

  // Stage s57 input registers. Symbols and flags need no reset because s60
  // gates them with the valid bit, which is reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_side_s57 <= '0;
    end else begin
      out_side_s57 <= '{
          valid: mlse_out_side_s56.valid,
          epoch: mlse_out_side_s56.epoch,
          marker: mlse_out_side_s56.marker
      };
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < SYMBOLS; n++) begin
      out_sym_s57[n] <= mlse_out_dec_s56[n].sym;
      out_lowconf_s57[n] <= mlse_out_dec_s56[n].lowconf;
    end
  end

  // Precode history, the last raw symbol of the previous valid block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_history_s57 <= '0;
    end else if (out_side_s57.valid) begin
      out_history_s57 <= out_sym_s57[SYMBOLS-1];
    end else begin
      out_history_s57 <= '0;
    end
  end

  if (SYMBOLS > 1) begin : g_prev
    assign out_prev_s57 = {out_sym_s57[SYMBOLS-2:0], out_history_s57};
  end else begin : g_prev_single
    assign out_prev_s57 = out_history_s57;
  end

  // Precode inversion and bit mapping
  always_comb begin
    logic [HRX_SYM_W-1:0] level;

    level = '0;
    out_bits_s57 = '0;
    for (int n = 0; n < SYMBOLS; n++) begin
      if (out_cfg_s57.mode == HRX_MODE_NRZ_26G) begin
        out_bits_s57[n] = out_sym_s57[n][1];
      end else begin
        level = out_sym_s57[n];
        if (out_cfg_s57.precode) begin
          level = out_sym_s57[n] + out_prev_s57[n];
        end
        out_bits_s57[2*n]   = level[1];
        out_bits_s57[2*n+1] = out_cfg_s57.gray ? level[1] ^ level[0] : level[0];
      end
    end
  end

  // Stages s58 and s59. A marked block enters s59 invalid, after the precode
  // history has taken its last symbol.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_side_s58 <= '0;
      out_side_s59 <= '0;
    end else begin
      out_side_s58 <= out_side_s57;
      out_side_s59 <= '{
          valid: out_side_s58.valid && !out_eye_mark_s58,
          epoch: out_side_s58.epoch,
          marker: out_side_s58.marker
      };
    end
  end

  always_ff @(posedge clk) begin
    out_bits_s58 <= out_bits_s57;
    out_lowconf_s58 <= out_lowconf_s57;
    out_bits_s59 <= out_bits_s58;
    out_lowconf_s59 <= out_lowconf_s58;
  end

  // Stage s60, gated with the lock of this cycle
  assign out_pcs_valid_s59 = out_side_s59.valid && seq_lane_ctrl.lock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcs_valid <= 1'b0;
      pcs_marker <= 1'b0;
      pcs_data <= '0;
      pcs_lowconf <= '0;
      out_csr_epoch <= 1'b0;
    end else begin
      pcs_valid <= out_pcs_valid_s59;
      pcs_marker <= out_pcs_valid_s59 && out_side_s59.marker;
      pcs_data <= out_pcs_valid_s59 ? out_bits_s59 : '0;
      pcs_lowconf <= out_pcs_valid_s59 ? out_lowconf_s59 : '0;
      out_csr_epoch <= out_side_s59.epoch;
    end
  end

  hrx_out_ts #(
      .SYMBOLS(SYMBOLS)
  ) u_ts (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .csr_out_ts_arm(csr_out_ts_arm),
      .csr_ts_mode(csr_lane_cfg.lane.mode),
      .csr_ts_pi_delay(csr_lane_cfg.ts.ts_pi_delay),
      .csr_ts_main_pos(csr_lane_cfg.ffe.main_pos),
      .pi_code(pi_code),
      .out_tiadc_marker_s0(out_tiadc_marker_s0),
      .adc_rate(adc_rate),
      .out_csr_ts(out_csr_ts)
  );

endmodule
