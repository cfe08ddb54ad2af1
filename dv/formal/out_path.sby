# Output path and timestamps of hrx_out at SYMBOLS = 16, every input free, unbounded by k-induction of depth 8 (run from the repository root)
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL hrx_pkg.sv hrx_cfg_copy.sv hrx_out_ts.sv hrx_out.sv out_path_top.sv --top out_path_top
prep -top out_path_top
async2sync

[files]
rtl/common/hrx_pkg.sv
rtl/common/hrx_cfg_copy.sv
rtl/out/hrx_out_ts.sv
rtl/out/hrx_out.sv

[file out_path_top.sv]
// Formal harness: a reference decode beside hrx_out, compared at s60
module out_path_top
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic csr_out_ts_arm,
    input logic csr_lane_epoch,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_pi_t pi_code,
    input logic lf_out_eye_offset_s7,
    input hrx_seq_ctrl_t seq_lane_ctrl,
    input hrx_side_t mlse_out_side_s56,
    input hrx_dec_t [SYMBOLS-1:0] mlse_out_dec_s56
);

  localparam int PATH_LAT = 4;
  localparam int CAPTURE_LAT = 3;

  typedef logic [2*SYMBOLS-1:0] bits_t;

  logic out_tiadc_marker_s0;
  logic adc_rate;
  bits_t pcs_data;
  logic [SYMBOLS-1:0] pcs_lowconf;
  logic pcs_marker;
  logic pcs_valid;
  logic out_csr_epoch;
  hrx_ts_status_t out_csr_ts;

  hrx_out #(
      .SYMBOLS(SYMBOLS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .csr_out_ts_arm(csr_out_ts_arm),
      .csr_lane_epoch(csr_lane_epoch),
      .csr_lane_cfg(csr_lane_cfg),
      .pi_code(pi_code),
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
      .out_csr_ts(out_csr_ts)
  );

  // Reset in the first cycle
  logic formal_init = 1'b1;

  always_ff @(posedge clk) begin
    formal_init <= 1'b0;
  end

  always_comb begin
    if (formal_init) assume (!rst_n);
  end

  // Reference configuration and precode history of the block at s56
  logic ref_cfg_epoch;
  hrx_cfg_lane_t ref_cfg_local;
  hrx_cfg_lane_t ref_cfg_s56;
  logic [HRX_SYM_W-1:0] ref_history;
  bits_t ref_bits_s56;
  logic [SYMBOLS-1:0] ref_lowconf_s56;

  assign ref_cfg_s56 = (mlse_out_side_s56.epoch != ref_cfg_epoch) ?
      csr_lane_cfg.lane : ref_cfg_local;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_cfg_epoch <= 1'b0;
      ref_cfg_local <= HRX_CFG_DEFAULT.lane;
      ref_history <= '0;
    end else begin
      ref_cfg_epoch <= mlse_out_side_s56.epoch;
      ref_cfg_local <= ref_cfg_s56;
      ref_history <= mlse_out_side_s56.valid ? mlse_out_dec_s56[SYMBOLS-1].sym : '0;
    end
  end

  // Each symbol on its own: level from the symbol and its predecessor
  always_comb begin
    logic [HRX_SYM_W-1:0] previous;
    logic [HRX_SYM_W:0] sum;
    logic [HRX_SYM_W-1:0] level;
    ref_bits_s56 = '0;
    for (int n = 0; n < SYMBOLS; n++) begin
      previous = (n == 0) ? ref_history : mlse_out_dec_s56[(n+SYMBOLS-1)%SYMBOLS].sym;
      sum = {1'b0, mlse_out_dec_s56[n].sym} + {1'b0, previous};
      level = ref_cfg_s56.precode ? sum[HRX_SYM_W-1:0] : mlse_out_dec_s56[n].sym;
      ref_lowconf_s56[n] = mlse_out_dec_s56[n].lowconf;
      if (ref_cfg_s56.mode == HRX_MODE_NRZ_26G) begin
        ref_bits_s56[n] = mlse_out_dec_s56[n].sym >= 2'd2;
      end else begin
        ref_bits_s56[2*n] = level >= 2'd2;
        ref_bits_s56[2*n+1] = ref_cfg_s56.gray ? (level == 2'd1 || level == 2'd2) : level[0];
      end
    end
  end

  // Delay lines of the expected block
  bits_t [PATH_LAT:1] ref_bits;
  logic [PATH_LAT:1][SYMBOLS-1:0] ref_lowconf;
  logic [PATH_LAT:1] ref_valid;
  logic [PATH_LAT:1] ref_marker;
  logic [PATH_LAT:1] ref_epoch;
  logic ref_lock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_bits <= '0;
      ref_lowconf <= '0;
      ref_valid <= '0;
      ref_marker <= '0;
      ref_epoch <= '0;
      ref_lock <= 1'b0;
    end else begin
      ref_bits <= {ref_bits[PATH_LAT-1:1], ref_bits_s56};
      ref_lowconf <= {ref_lowconf[PATH_LAT-1:1], ref_lowconf_s56};
      ref_valid <= {ref_valid[PATH_LAT-1:1], mlse_out_side_s56.valid};
      ref_marker <= {ref_marker[PATH_LAT-1:1], mlse_out_side_s56.marker};
      ref_epoch <= {ref_epoch[PATH_LAT-1:1], mlse_out_side_s56.epoch};
      ref_lock <= seq_lane_ctrl.lock;
    end
  end

  // Eye mark: input block b leaves in cycle b + 60 and is held back when the
  // offset flag was high in any cycle from b - T - 2 to b - 1
  localparam int EYE_TRAIL = (HRX_MLSE_WARMUP + HRX_FFE_TAPS - 1 + SYMBOLS - 1) / SYMBOLS;
  localparam int EYE_CODES = EYE_TRAIL + 2;
  localparam int EYE_MARK_LAST = HRX_LANE_LAT - 2;
  localparam int EYE_FAR = HRX_LANE_LAT + EYE_CODES;

  logic [EYE_FAR:1] ref_eye_past;
  logic ref_eye_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_eye_past <= '0;
    end else begin
      ref_eye_past <= {ref_eye_past[EYE_FAR-1:1], lf_out_eye_offset_s7};
    end
  end

  assign ref_eye_held = |ref_eye_past[EYE_FAR:HRX_LANE_LAT+1];

  // Reference rate, phase in effect and UI counter of the block at s0
  localparam int HISTORY = 7;

  logic ref_rate;
  hrx_pi_t [HISTORY:1] ref_pi_history;
  logic [HISTORY:1] ref_rate_history;
  hrx_pi_t ref_code;
  logic ref_slow;
  logic ref_started;
  hrx_pi_t ref_code_prev;
  logic ref_slow_prev;
  hrx_pi_t ref_code_diff;
  logic [HRX_UI_W-1:0] ref_ui;
  logic [HRX_UI_W-1:0] ref_ui_prev;
  logic [HRX_UI_W-1:0] ref_ui_d2;
  logic [HRX_UI_W-1:0] ref_k;
  logic [HRX_UI_W-1:0] ref_position;
  logic ref_armed;
  logic ref_marker_s0;

  assign ref_code = (csr_lane_cfg.ts.ts_pi_delay == 0) ? pi_code :
      ref_pi_history[csr_lane_cfg.ts.ts_pi_delay];
  assign ref_slow = (csr_lane_cfg.ts.ts_pi_delay == 0) ? ref_rate :
      ref_rate_history[csr_lane_cfg.ts.ts_pi_delay];
  assign ref_k = ref_slow ? 64'd2 : 64'd1;
  assign ref_code_diff = ref_code - ref_code_prev;

  always_comb begin
    ref_ui = '0;
    if (ref_started) begin
      ref_ui = ref_ui_prev + (ref_slow_prev ? 64'(2 * SYMBOLS) : 64'(SYMBOLS));
      if (ref_code_diff < 7'd64 && ref_code < ref_code_prev) ref_ui = ref_ui + ref_k;
      if (ref_code_diff >= 7'd64 && ref_code > ref_code_prev) ref_ui = ref_ui - ref_k;
    end
  end

  assign ref_position = (csr_lane_cfg.ffe.main_pos == 0) ? 64'd0 :
      64'(SYMBOLS) - 64'(csr_lane_cfg.ffe.main_pos);
  assign ref_marker_s0 = ref_armed && adc_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rate <= 1'b0;
      ref_pi_history <= '0;
      ref_rate_history <= '0;
      ref_started <= 1'b0;
      ref_code_prev <= '0;
      ref_slow_prev <= 1'b0;
      ref_ui_prev <= '0;
      ref_ui_d2 <= '0;
      ref_armed <= 1'b0;
    end else begin
      ref_rate <= csr_lane_cfg.lane.mode != HRX_MODE_PAM4_53G;
      ref_pi_history <= {ref_pi_history[HISTORY-1:1], pi_code};
      ref_rate_history <= {ref_rate_history[HISTORY-1:1], ref_rate};
      ref_started <= 1'b1;
      ref_code_prev <= ref_code;
      ref_slow_prev <= ref_slow;
      ref_ui_prev <= ref_ui;
      ref_ui_d2 <= ref_ui_prev;
      ref_armed <= csr_out_ts_arm || (ref_armed && !adc_valid);
    end
  end

  // Reference report, shown three cycles after the marker
  hrx_ts_status_t [CAPTURE_LAT-1:1] ref_capture;
  hrx_ts_status_t ref_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_capture <= '0;
      ref_report <= '0;
    end else begin
      ref_capture <= {ref_capture[CAPTURE_LAT-2:1], hrx_ts_status_t'{
          valid: ref_marker_s0,
          ui_count: ref_ui + ref_k * ref_position,
          pi_phase: ref_code,
          latency_ui: 16'(ref_k * 64'(HRX_LANE_LAT * SYMBOLS + csr_lane_cfg.ffe.main_pos)),
          done_event: ref_marker_s0
      }};
      ref_report.done_event <= ref_capture[CAPTURE_LAT-1].done_event;
      ref_report.valid <= ref_capture[CAPTURE_LAT-1].valid || (ref_report.valid && !csr_out_ts_arm);
      if (ref_capture[CAPTURE_LAT-1].valid) begin
        ref_report.ui_count <= ref_capture[CAPTURE_LAT-1].ui_count;
        ref_report.pi_phase <= ref_capture[CAPTURE_LAT-1].pi_phase;
        ref_report.latency_ui <= ref_capture[CAPTURE_LAT-1].latency_ui;
      end
    end
  end

  // A report is shown only while no later capture is armed or in flight
  logic ref_pending;

  assign ref_pending = ref_armed || ref_capture[1].valid || ref_capture[CAPTURE_LAT-1].valid;

  // Every symbol leaves at s60 in its own place, decoded, and nothing else.
  // The checks on u_dut internals tie long-lived state to the reference so
  // that induction does not start from states that reset never reaches.
  always_comb begin
    if (rst_n) begin
      assert (pcs_valid == (ref_valid[PATH_LAT] && ref_lock && !ref_eye_held));
      assert (pcs_data == (pcs_valid ? ref_bits[PATH_LAT] : '0));
      assert (pcs_lowconf == (pcs_valid ? ref_lowconf[PATH_LAT] : '0));
      assert (pcs_marker == (pcs_valid && ref_marker[PATH_LAT]));
      assert (out_csr_epoch == ref_epoch[PATH_LAT]);
      assert (adc_rate == ref_rate);
      assert (out_tiadc_marker_s0 == ref_marker_s0);
      assert (!out_tiadc_marker_s0 || adc_valid);
      assert (out_csr_ts == hrx_ts_status_t'{
          valid: ref_report.valid && !ref_pending,
          ui_count: ref_report.ui_count,
          pi_phase: ref_report.pi_phase,
          latency_ui: ref_report.latency_ui,
          done_event: ref_report.done_event && !ref_pending
      });
      assert (!out_csr_ts.done_event || out_csr_ts.valid);
      assert (u_dut.out_cfg_epoch == ref_cfg_epoch);
      assert (u_dut.out_cfg_s57 == ref_cfg_local);
      assert (u_dut.u_ts.ts_ui_s2 == ref_ui_d2);
      assert (ref_ui_prev == (u_dut.u_ts.ts_run_s2 ?
          u_dut.u_ts.ts_ui_s2 + 64'(u_dut.u_ts.ts_step_s2) : u_dut.u_ts.ts_ui_s2));
      assert (u_dut.u_ts.ts_run_s1 == ref_started);
      assert (u_dut.u_ts.ts_code_s1 == ref_code_prev);
      assert (u_dut.u_ts.ts_rate_s1 == ref_slow_prev);
      assert (u_dut.u_ts.ts_armed_q == ref_armed);
      assert (u_dut.out_eye_history_s0 == ref_eye_past[EYE_CODES:1]);
      for (int k = 1; k <= EYE_MARK_LAST; k++) begin
        assert (u_dut.out_eye_mark_delay[k] == |ref_eye_past[k+EYE_CODES-:EYE_CODES]);
      end
    end
  end

endmodule
