// Assertions on the output path and the timestamp logic of hrx_out
module hrx_out_checker
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           adc_valid,
    input logic                           csr_out_ts_arm,
    input hrx_cfg_t                       csr_lane_cfg,
    input logic                           lf_out_eye_offset_s7,
    input hrx_seq_ctrl_t                  seq_lane_ctrl,
    input hrx_side_t                      mlse_out_side_s56,
    input hrx_dec_t       [  SYMBOLS-1:0] mlse_out_dec_s56,
    input logic                           out_tiadc_marker_s0,
    input logic                           adc_rate,
    input logic           [2*SYMBOLS-1:0] pcs_data,
    input logic           [  SYMBOLS-1:0] pcs_lowconf,
    input logic                           pcs_marker,
    input logic                           pcs_valid,
    input logic                           out_csr_epoch,
    input hrx_ts_status_t                 out_csr_ts,
    input logic                           ts_run_s2,
    input logic           [ HRX_UI_W-1:0] ts_ui_s2,
    input logic                           ts_rate_s0,
    input logic                           ts_mark_s2,
    input logic                           ts_done
);

  localparam int PATH_LAT = HRX_LANE_LAT - HRX_STAGE_EARLY - HRX_DET_LAT;
  localparam int CAPTURE_LAT = 3;
  localparam int WARM_W = 3;

  // Input block b is held back when a code of cycles b - T - 2 to b - 1 had
  // an offset, and it leaves in cycle b + 60
  localparam int EYE_TRAIL = (HRX_MLSE_WARMUP + HRX_FFE_TAPS - 1 + SYMBOLS - 1) / SYMBOLS;
  localparam int EYE_NEAR = HRX_LANE_LAT + 1;
  localparam int EYE_FAR = HRX_LANE_LAT + EYE_TRAIL + 2;

  typedef logic [2*SYMBOLS-1:0] bits_t;

  // Cycles since reset release, saturating
  logic [WARM_W-1:0] check_age;
  logic check_warm;

  // Reference decode of the block at s56
  logic check_cfg_epoch;
  hrx_cfg_lane_t check_cfg_local;
  hrx_cfg_lane_t check_cfg_s56;
  logic [HRX_SYM_W-1:0] check_history;
  bits_t check_bits_s56;
  logic [SYMBOLS-1:0] check_lowconf_s56;

  // Latency of a block marked at s0
  logic [15:0] check_latency_s0;

  // Offset flag of the last EYE_FAR cycles, bit k from k cycles ago
  logic [EYE_FAR:1] check_eye_past;
  logic check_eye_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_age <= '0;
    end else if (!check_warm) begin
      check_age <= check_age + 1'b1;
    end
  end

  assign check_warm = check_age >= WARM_W'(PATH_LAT);

  // Gray table indexed by level, MSB first
  function automatic logic [1:0] gray_bits(input logic [HRX_SYM_W-1:0] level);
    case (level)
      2'd0: return 2'b00;
      2'd1: return 2'b01;
      2'd2: return 2'b11;
      default: return 2'b10;
    endcase
  endfunction

  function automatic bits_t decode(input hrx_cfg_lane_t lane, input hrx_dec_t [SYMBOLS-1:0] dec,
                                   input logic [HRX_SYM_W-1:0] history);
    bits_t bits;
    logic [HRX_SYM_W-1:0] previous;
    logic [HRX_SYM_W-1:0] level;
    logic [1:0] pair;
    logic [HRX_SYM_W:0] sum;
    bits = '0;
    previous = history;
    for (int n = 0; n < SYMBOLS; n++) begin
      sum   = {1'b0, dec[n].sym} + {1'b0, previous};
      level = lane.precode ? sum[HRX_SYM_W-1:0] : dec[n].sym;
      pair  = lane.gray ? gray_bits(level) : level;
      if (lane.mode == HRX_MODE_NRZ_26G) begin
        bits[n] = dec[n].sym == 2'd3 || dec[n].sym == 2'd2;
      end else begin
        bits[2*n]   = pair[1];
        bits[2*n+1] = pair[0];
      end
      previous = dec[n].sym;
    end
    return bits;
  endfunction

  assign check_cfg_s56 = (mlse_out_side_s56.epoch != check_cfg_epoch) ?
      csr_lane_cfg.lane : check_cfg_local;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_cfg_epoch <= 1'b0;
      check_cfg_local <= HRX_CFG_DEFAULT.lane;
      check_history   <= '0;
    end else begin
      check_cfg_epoch <= mlse_out_side_s56.epoch;
      check_cfg_local <= check_cfg_s56;
      check_history   <= mlse_out_side_s56.valid ? mlse_out_dec_s56[SYMBOLS-1].sym : '0;
    end
  end

  assign check_bits_s56 = decode(check_cfg_s56, mlse_out_dec_s56, check_history);

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) begin
      check_lowconf_s56[n] = mlse_out_dec_s56[n].lowconf;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_eye_past <= '0;
    end else begin
      check_eye_past <= {check_eye_past[EYE_FAR-1:1], lf_out_eye_offset_s7};
    end
  end

  assign check_eye_held = |check_eye_past[EYE_FAR:EYE_NEAR];

  assign check_latency_s0 = 16'((ts_rate_s0 ? 2 : 1) *
      (HRX_LANE_LAT * SYMBOLS + int'(csr_lane_cfg.ffe.main_pos)));

  // Fixed latency, every symbol in its own place
  assert property (@(posedge clk) disable iff (!rst_n) check_warm |-> out_csr_epoch == $past(
      mlse_out_side_s56.epoch, PATH_LAT
  ));

  assert property (@(posedge clk) disable iff (!rst_n) check_warm |-> pcs_valid == ($past(
      mlse_out_side_s56.valid, PATH_LAT
  ) && $past(
      seq_lane_ctrl.lock
  ) && !check_eye_held));

  assert property (@(posedge clk) disable iff (!rst_n)
      check_warm |-> pcs_data == (pcs_valid ? $past(
      check_bits_s56, PATH_LAT
  ) : '0));

  assert property (@(posedge clk) disable iff (!rst_n)
      check_warm |-> pcs_lowconf == (pcs_valid ? $past(
      check_lowconf_s56, PATH_LAT
  ) : '0));

  assert property (@(posedge clk) disable iff (!rst_n)
      check_warm |-> pcs_marker == (pcs_valid && $past(
      mlse_out_side_s56.marker, PATH_LAT
  )));

  // Nothing leaves without valid
  assert property (@(posedge clk) disable iff (!rst_n)
      !pcs_valid |-> pcs_data == '0 && pcs_lowconf == '0 && !pcs_marker);

  assert property (@(posedge clk) disable iff (!rst_n) !check_warm |-> !pcs_valid);

  // NRZ leaves the upper half clear
  assert property (@(posedge clk) disable iff (!rst_n) check_warm && $past(
      check_cfg_s56.mode == HRX_MODE_NRZ_26G, PATH_LAT
  ) |-> pcs_data[2*SYMBOLS-1:SYMBOLS] == '0);

  // Marker only with a valid ADC block, one capture per marker
  assert property (@(posedge clk) disable iff (!rst_n) out_tiadc_marker_s0 |-> adc_valid);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_tiadc_marker_s0 && !csr_out_ts_arm |=> !out_tiadc_marker_s0);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_tiadc_marker_s0 |-> ##CAPTURE_LAT ts_done);

  // The port shows a report only when it is the latest one
  assert property (@(posedge clk) disable iff (!rst_n) out_csr_ts.done_event |-> ts_done);

  assert property (@(posedge clk) disable iff (!rst_n) csr_out_ts_arm |=> !out_csr_ts.done_event);

  assert property (@(posedge clk) disable iff (!rst_n) out_csr_ts.done_event |-> out_csr_ts.valid);

  assert property (@(posedge clk) disable iff (!rst_n)
      csr_out_ts_arm && !ts_mark_s2 |=> !out_csr_ts.valid);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_csr_ts.done_event |-> out_csr_ts.latency_ui == $past(
      check_latency_s0, CAPTURE_LAT
  ));

  // The counter steps by a block of either rate and at most one wrap
  assert property (@(posedge clk) disable iff (!rst_n) ts_run_s2 |=> ts_ui_s2 - $past(
      ts_ui_s2
  ) inside {HRX_UI_W'(SYMBOLS - 2), HRX_UI_W'(SYMBOLS - 1), HRX_UI_W'(SYMBOLS),
            HRX_UI_W'(SYMBOLS + 1), HRX_UI_W'(SYMBOLS + 2), HRX_UI_W'(2 * SYMBOLS - 2),
            HRX_UI_W'(2 * SYMBOLS - 1), HRX_UI_W'(2 * SYMBOLS), HRX_UI_W'(2 * SYMBOLS + 1),
            HRX_UI_W'(2 * SYMBOLS + 2)});

  assert property (@(posedge clk) disable iff (!rst_n) !ts_run_s2 |=> ts_ui_s2 == '0);

  // The rate select follows the mode
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> adc_rate == ($past(
      csr_lane_cfg.lane.mode
  ) != HRX_MODE_PAM4_53G));

endmodule

bind hrx_out hrx_out_checker #(
    .SYMBOLS(SYMBOLS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .adc_valid(adc_valid),
    .csr_out_ts_arm(csr_out_ts_arm),
    .csr_lane_cfg(csr_lane_cfg),
    .lf_out_eye_offset_s7(lf_out_eye_offset_s7),
    .seq_lane_ctrl(seq_lane_ctrl),
    .mlse_out_side_s56(mlse_out_side_s56),
    .mlse_out_dec_s56(mlse_out_dec_s56),
    .out_tiadc_marker_s0(out_tiadc_marker_s0),
    .adc_rate(adc_rate),
    .pcs_data(pcs_data),
    .pcs_lowconf(pcs_lowconf),
    .pcs_marker(pcs_marker),
    .pcs_valid(pcs_valid),
    .out_csr_epoch(out_csr_epoch),
    .out_csr_ts(out_csr_ts),
    .ts_run_s2(u_ts.ts_run_s2),
    .ts_ui_s2(u_ts.ts_ui_s2),
    .ts_rate_s0(u_ts.ts_rate_s0),
    .ts_mark_s2(u_ts.ts_mark_s2),
    .ts_done(u_ts.ts_done_q)
);
