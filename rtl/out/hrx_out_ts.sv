// UI counter and timestamp capture at the ADC port.
// We delay pi_code and adc_rate by TS_PI_DELAY to get the phase and rate in
// effect for the block at s0, count 53.125 GBd UIs per block including PI
// wraps, and record the count and phase of the marked symbol two stages later.
module hrx_out_ts
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                adc_valid,
    input  logic                                csr_out_ts_arm,
    input  hrx_mode_e                           csr_ts_mode,
    input  logic           [HRX_TS_DELAY_W-1:0] csr_ts_pi_delay,
    input  logic           [ HRX_FFE_POS_W-1:0] csr_ts_main_pos,
    input  hrx_pi_t                             pi_code,
    output logic                                out_tiadc_marker_s0,
    output logic                                adc_rate,
    output hrx_ts_status_t                      out_csr_ts
);

  localparam int HISTORY = (1 << HRX_TS_DELAY_W) - 1;
  localparam int STEP_W = $clog2(2 * SYMBOLS + 3) + 1;
  localparam int LATENCY_W = 16;
  localparam int OFFSET_W = STEP_W + 1;

  typedef logic signed [OFFSET_W-1:0] ts_offset_t;

  // Delay lines of the port values
  hrx_pi_t [HISTORY:0] ts_pi_history_s0;
  logic [HISTORY:0] ts_rate_history_s0;
  hrx_pi_t [HISTORY:1] ts_pi_history_q;
  logic [HISTORY:1] ts_rate_history_q;

  // Values in effect for the block at s0
  logic [HRX_TS_DELAY_W-1:0] ts_delay_s0;
  hrx_pi_t ts_code_s0;
  logic ts_rate_s0;
  hrx_pi_t ts_code_diff_s0;
  logic ts_wrap_fwd_s0;
  logic ts_wrap_back_s0;
  logic [HRX_FFE_POS_W-1:0] ts_main_pos_s0;
  ts_offset_t ts_offset_s0;
  logic [LATENCY_W-1:0] ts_latency_s0;

  logic ts_armed_q;

  // Stage s1
  logic ts_run_s1;
  hrx_pi_t ts_code_s1;
  logic ts_rate_s1;
  logic ts_wrap_fwd_s1;
  logic ts_wrap_back_s1;
  logic ts_mark_s1;
  ts_offset_t ts_offset_s1;
  logic [LATENCY_W-1:0] ts_latency_s1;

  // Stage s2
  logic ts_run_s2;
  logic ts_rate_s2;
  logic [HRX_UI_W-1:0] ts_ui_s2;
  logic [STEP_W-1:0] ts_step_s2;
  logic ts_mark_s2;
  hrx_pi_t ts_code_s2;
  ts_offset_t ts_offset_s2;
  logic [LATENCY_W-1:0] ts_latency_s2;

  logic [HRX_UI_W-1:0] ts_capture_ui_s2;

  // Report registers
  logic ts_valid_q;
  logic ts_done_q;
  logic [HRX_UI_W-1:0] ts_ui_count_q;
  hrx_pi_t ts_pi_phase_q;
  logic [LATENCY_W-1:0] ts_latency_ui_q;

  // Symbol rate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_rate <= 1'b0;
    end else begin
      adc_rate <= csr_ts_mode != HRX_MODE_PAM4_53G;
    end
  end

  // Delay lines, zero before the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_pi_history_q   <= '0;
      ts_rate_history_q <= '0;
    end else begin
      ts_pi_history_q   <= ts_pi_history_s0[HISTORY-1:0];
      ts_rate_history_q <= ts_rate_history_s0[HISTORY-1:0];
    end
  end

  assign ts_pi_history_s0 = {ts_pi_history_q, pi_code};
  assign ts_rate_history_s0 = {ts_rate_history_q, adc_rate};

  // Code and rate in effect
  assign ts_delay_s0 = csr_ts_pi_delay;
  assign ts_code_s0 = ts_pi_history_s0[ts_delay_s0];
  assign ts_rate_s0 = ts_rate_history_s0[ts_delay_s0];

  // Wrap against the code of the previous block, by the sign of the
  // modulo-128 difference. The first block after reset is the start point.
  assign ts_code_diff_s0 = ts_code_s0 - ts_code_s1;
  assign ts_wrap_fwd_s0 = ts_run_s1 && !ts_code_diff_s0[HRX_PI_W-1] && (ts_code_s0 < ts_code_s1);
  assign ts_wrap_back_s0 = ts_run_s1 && ts_code_diff_s0[HRX_PI_W-1] && (ts_code_s0 > ts_code_s1);

  // Arm and marker
  logic ts_pending_s1;

  assign out_tiadc_marker_s0 = ts_armed_q && adc_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_armed_q <= 1'b0;
    end else begin
      ts_armed_q <= csr_out_ts_arm || (ts_armed_q && !adc_valid);
    end
  end

  // Marked symbol position and latency of the marked block
  assign ts_main_pos_s0 = csr_ts_main_pos;

  always_comb begin
    ts_offset_s0 = '0;
    if (ts_main_pos_s0 != '0) begin
      ts_offset_s0 = ts_offset_t'(SYMBOLS) - ts_offset_t'(ts_main_pos_s0);
    end
    if (ts_rate_s0) begin
      ts_offset_s0 = ts_offset_s0 <<< 1;
    end
  end

  assign ts_latency_s0 = LATENCY_W'(HRX_LANE_LAT * SYMBOLS) + LATENCY_W'(ts_main_pos_s0);

  // Stage s1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_run_s1 <= 1'b0;
      ts_code_s1 <= '0;
      ts_rate_s1 <= 1'b0;
      ts_wrap_fwd_s1 <= 1'b0;
      ts_wrap_back_s1 <= 1'b0;
      ts_mark_s1 <= 1'b0;
    end else begin
      ts_run_s1 <= 1'b1;
      ts_code_s1 <= ts_code_s0;
      ts_rate_s1 <= ts_rate_s0;
      ts_wrap_fwd_s1 <= ts_wrap_fwd_s0;
      ts_wrap_back_s1 <= ts_wrap_back_s0;
      ts_mark_s1 <= out_tiadc_marker_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_offset_s1  <= '0;
      ts_latency_s1 <= '0;
    end else if (out_tiadc_marker_s0) begin
      ts_offset_s1  <= ts_offset_s0;
      ts_latency_s1 <= ts_rate_s0 ? ts_latency_s0 << 1 : ts_latency_s0;
    end
  end

  // Count step from block t-1 to block t: t-1 spans its own rate, and a wrap
  // of block t counts in the UI of block t.
  always_comb begin
    ts_step_s2 = ts_rate_s2 ? STEP_W'(2 * SYMBOLS) : STEP_W'(SYMBOLS);
    if (ts_wrap_fwd_s1) begin
      ts_step_s2 = ts_step_s2 + (ts_rate_s1 ? STEP_W'(2) : STEP_W'(1));
    end else if (ts_wrap_back_s1) begin
      ts_step_s2 = ts_step_s2 - (ts_rate_s1 ? STEP_W'(2) : STEP_W'(1));
    end
  end

  // Stage s2, which holds the count of the block that s1 held a cycle ago
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_run_s2  <= 1'b0;
      ts_rate_s2 <= 1'b0;
      ts_mark_s2 <= 1'b0;
    end else begin
      ts_run_s2  <= ts_run_s1;
      ts_rate_s2 <= ts_rate_s1;
      ts_mark_s2 <= ts_mark_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_ui_s2 <= '0;
    end else if (ts_run_s2) begin
      ts_ui_s2 <= ts_ui_s2 + HRX_UI_W'(ts_step_s2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_code_s2 <= '0;
      ts_offset_s2 <= '0;
      ts_latency_s2 <= '0;
    end else if (ts_mark_s1) begin
      ts_code_s2 <= ts_code_s1;
      ts_offset_s2 <= ts_offset_s1;
      ts_latency_s2 <= ts_latency_s1;
    end
  end

  // Report
  assign ts_capture_ui_s2 = ts_ui_s2 + HRX_UI_W'(signed'(ts_offset_s2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_valid_q <= 1'b0;
      ts_done_q  <= 1'b0;
    end else begin
      ts_valid_q <= ts_mark_s2 || (ts_valid_q && !csr_out_ts_arm);
      ts_done_q  <= ts_mark_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_ui_count_q   <= '0;
      ts_pi_phase_q   <= '0;
      ts_latency_ui_q <= '0;
    end else if (ts_mark_s2) begin
      ts_ui_count_q   <= ts_capture_ui_s2;
      ts_pi_phase_q   <= ts_code_s2;
      ts_latency_ui_q <= ts_latency_s2;
    end
  end

  // A report stands only for the latest TS_CAPTURE. While a later capture is
  // armed or on its way, valid and the done event stay low, so software
  // polling ts_valid never reads the values of a capture it has replaced.
  assign ts_pending_s1 = ts_armed_q || ts_mark_s1 || ts_mark_s2;

  assign out_csr_ts = '{
          valid: ts_valid_q && !ts_pending_s1,
          ui_count: ts_ui_count_q,
          pi_phase: ts_pi_phase_q,
          latency_ui: ts_latency_ui_q,
          done_event: ts_done_q && !ts_pending_s1
      };

endmodule
