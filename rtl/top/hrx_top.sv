// Hamina-RX lane top.
// We take one block of SYMBOLS ADC samples per clock through TI-ADC
// correction, the FFE and the detector, close the Mueller-Muller clock
// recovery loop onto pi_code and hand decoded blocks to the PCS at a fixed
// latency. Two resets split the lane from the register file's APB side.
module hrx_top
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int ADC_SLICES = 48,
    parameter int MLSE_BLOCK = 24,
    parameter int ACS_PER_STAGE = 1
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic test_mode,

    // ADC and analog controls
    input hrx_sample_t [SYMBOLS-1:0] adc_sample,
    input logic adc_valid,
    input logic sigdet_async,
    output hrx_pi_t pi_code,
    output logic adc_rate,
    output hrx_trim_code_t [ADC_SLICES-1:0] trim_offset,
    output hrx_trim_code_t [ADC_SLICES-1:0] trim_gain,
    output hrx_trim_code_t [ADC_SLICES-1:0] trim_skew,

    // PCS
    output logic [2*SYMBOLS-1:0] pcs_data,
    output logic [SYMBOLS-1:0] pcs_lowconf,
    output logic pcs_marker,
    output logic pcs_valid,

    // APB4 completer
    input logic [HRX_APB_AW-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [HRX_APB_DW-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [HRX_APB_DW-1:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq
);

  // Resets
  logic both_arst_n;
  logic lane_rst_n;
  logic lane_rst_req;
  logic apb_rst_n;
  logic apb_rst_req;

  // A reset pin alone is synchronized and asserted from a flop, so the
  // domain that keeps running never sees an asynchronous edge. Only when
  // both pins are low (power-up without a clock) do we clear at once.
  assign both_arst_n = rst_n | presetn;

  hrx_reset_sync u_lane_reset_sync (
      .clk(clk),
      .arst_n(both_arst_n),
      .req_rst_n(rst_n),
      .rst_req(lane_rst_req),
      .rst_n_out(lane_rst_n)
  );

  hrx_reset_sync u_apb_reset_sync (
      .clk(clk),
      .arst_n(both_arst_n),
      .req_rst_n(presetn),
      .rst_req(apb_rst_req),
      .rst_n_out(apb_rst_n)
  );

  // Configuration and status
  hrx_cfg_t csr_lane_cfg;
  logic csr_lane_epoch;
  logic csr_out_ts_arm;
  logic out_csr_epoch;
  hrx_seq_status_t seq_csr_status;
  hrx_cdr_status_t lf_csr_status;
  hrx_ts_status_t out_csr_ts;
  hrx_tap_t [HRX_FFE_TAPS-1:0] ffe_csr_taps;
  hrx_lvl_forms_t lvl_mlse_tbl;
  hrx_lvl_tbl_t lvl_csr_tbl;
  hrx_trim_t [ADC_SLICES-1:0] tiadc_csr_trim;
  hrx_seq_ctrl_t seq_lane_ctrl;
  logic seq_lane_reload;

  // Datapath
  hrx_side_t top_tiadc_side_s0;
  logic top_ffe_epoch_s0;
  logic out_tiadc_marker_s0;
  hrx_side_t tiadc_ffe_side_s1;
  hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1;
  hrx_side_t ffe_mlse_side_s2;
  hrx_side_t ffe_mlse_side_s3;
  hrx_y_t [SYMBOLS-1:0] ffe_mlse_y_s3;
  hrx_side_t mlse_pd_side_s4;
  hrx_dec_t [SYMBOLS-1:0] mlse_pd_dec_s4;
  hrx_y_t [SYMBOLS-1:0] mlse_lvl_y_s4;
  hrx_side_t mlse_out_side_s56;
  hrx_dec_t [SYMBOLS-1:0] mlse_out_dec_s56;
  hrx_pd_cs_t pd_lf_cs_s5;
  logic [7:0] lvl_seq_errors_s5;
  logic lvl_seq_valid_s5;
  hrx_level_count_t lvl_seq_levels_s5;
  logic lvl_seq_spacing_ok;
  logic [7:0] lvl_seq_near_s5;
  logic lf_lvl_sparse;
  logic lf_seq_eye_hold_s7;
  logic lf_out_eye_offset_s7;
  logic [SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5;

  // FFE tap adaptation
  hrx_tap_t [HRX_FFE_TAPS-1:0] adapt_ffe_bank;
  logic adapt_ffe_swap;

  // Monitor
  hrx_mon_pkg::hrx_mon_req_t csr_mon_req;
  hrx_mon_pkg::hrx_mon_rsp_t mon_csr_rsp;
  hrx_mon_pkg::hrx_mon_status_t mon_csr_status;

  // Block at the ADC port
  assign top_tiadc_side_s0 = '{
          valid: adc_valid,
          epoch: csr_lane_epoch,
          marker: out_tiadc_marker_s0,
          detect: csr_lane_cfg.lane.detect
      };

  // The FFE selects its tap word while the block is at s0
  assign top_ffe_epoch_s0 = top_tiadc_side_s0.epoch;

  hrx_csr #(
      .SYMBOLS(SYMBOLS),
      .ADC_SLICES(ADC_SLICES),
      .MLSE_BLOCK(MLSE_BLOCK),
      .ACS_PER_STAGE(ACS_PER_STAGE)
  ) u_csr (
      .clk(clk),
      .apb_rst_n(apb_rst_n),
      .apb_rst_req(apb_rst_req),
      .lane_rst_n(lane_rst_n),
      .lane_rst_req(lane_rst_req),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .csr_lane_cfg(csr_lane_cfg),
      .csr_lane_epoch(csr_lane_epoch),
      .csr_out_ts_arm(csr_out_ts_arm),
      .out_csr_epoch(out_csr_epoch),
      .seq_csr_status(seq_csr_status),
      .lf_csr_status(lf_csr_status),
      .out_csr_ts(out_csr_ts),
      .ffe_csr_taps(ffe_csr_taps),
      .lvl_csr_tbl(lvl_csr_tbl),
      .tiadc_csr_trim(tiadc_csr_trim),
      .csr_mon_req(csr_mon_req),
      .mon_csr_rsp(mon_csr_rsp),
      .mon_csr_status(mon_csr_status)
  );

  hrx_seq u_seq (
      .clk(clk),
      .rst_n(lane_rst_n),
      .sigdet_async(sigdet_async),
      .adc_valid(adc_valid),
      .csr_lane_cfg(csr_lane_cfg),
      .tiadc_seq_side_s1(tiadc_ffe_side_s1),
      .lvl_seq_errors_s5(lvl_seq_errors_s5),
      .lvl_seq_valid_s5(lvl_seq_valid_s5),
      .lvl_seq_levels_s5(lvl_seq_levels_s5),
      .lvl_seq_spacing_ok(lvl_seq_spacing_ok),
      .lvl_seq_near_s5(lvl_seq_near_s5),
      .lf_seq_eye_hold_s7(lf_seq_eye_hold_s7),
      .seq_lane_ctrl(seq_lane_ctrl),
      .seq_lane_reload(seq_lane_reload),
      .seq_csr_status(seq_csr_status)
  );

  hrx_tiadc #(
      .SYMBOLS(SYMBOLS),
      .ADC_SLICES(ADC_SLICES)
  ) u_tiadc (
      .clk(clk),
      .rst_n(lane_rst_n),
      .adc_sample(adc_sample),
      .top_tiadc_side_s0(top_tiadc_side_s0),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .lvl_tiadc_err_s5(lvl_adapt_err_s5),
      .tiadc_ffe_sample_s1(tiadc_ffe_sample_s1),
      .tiadc_ffe_side_s1(tiadc_ffe_side_s1),
      .trim_offset(trim_offset),
      .trim_gain(trim_gain),
      .trim_skew(trim_skew),
      .tiadc_csr_trim(tiadc_csr_trim)
  );

  hrx_ffe #(
      .SYMBOLS(SYMBOLS)
  ) u_ffe (
      .clk(clk),
      .rst_n(lane_rst_n),
      .tiadc_ffe_sample_s1(tiadc_ffe_sample_s1),
      .tiadc_ffe_side_s1(tiadc_ffe_side_s1),
      .top_ffe_epoch_s0(top_ffe_epoch_s0),
      .csr_lane_cfg(csr_lane_cfg),
      .adapt_ffe_bank(adapt_ffe_bank),
      .adapt_ffe_swap(adapt_ffe_swap),
      .seq_lane_reload(seq_lane_reload),
      .ffe_mlse_y_s3(ffe_mlse_y_s3),
      .ffe_mlse_side_s2(ffe_mlse_side_s2),
      .ffe_mlse_side_s3(ffe_mlse_side_s3),
      .ffe_csr_taps(ffe_csr_taps)
  );

  hrx_mlse #(
      .SYMBOLS(SYMBOLS),
      .MLSE_BLOCK(MLSE_BLOCK),
      .ACS_PER_STAGE(ACS_PER_STAGE)
  ) u_mlse (
      .clk(clk),
      .rst_n(lane_rst_n),
      .test_mode(test_mode),
      .ffe_mlse_y_s3(ffe_mlse_y_s3),
      .ffe_mlse_side_s3(ffe_mlse_side_s3),
      .ffe_mlse_side_s2(ffe_mlse_side_s2),
      .csr_lane_cfg(csr_lane_cfg),
      .lvl_mlse_tbl(lvl_mlse_tbl),
      .seq_lane_ctrl(seq_lane_ctrl),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .mlse_out_side_s56(mlse_out_side_s56),
      .mlse_out_dec_s56(mlse_out_dec_s56)
  );

  hrx_lvl #(
      .SYMBOLS(SYMBOLS)
  ) u_lvl (
      .clk(clk),
      .rst_n(lane_rst_n),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .lf_lvl_sparse(lf_lvl_sparse),
      .seq_lane_reload(seq_lane_reload),
      .lvl_mlse_tbl(lvl_mlse_tbl),
      .lvl_csr_tbl(lvl_csr_tbl),
      .lvl_seq_errors_s5(lvl_seq_errors_s5),
      .lvl_seq_valid_s5(lvl_seq_valid_s5),
      .lvl_seq_levels_s5(lvl_seq_levels_s5),
      .lvl_seq_spacing_ok(lvl_seq_spacing_ok),
      .lvl_seq_near_s5(lvl_seq_near_s5),
      .lvl_adapt_err_s5(lvl_adapt_err_s5)
  );

  hrx_pd #(
      .SYMBOLS(SYMBOLS)
  ) u_pd (
      .clk(clk),
      .rst_n(lane_rst_n),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .csr_lane_cfg(csr_lane_cfg),
      .pd_lf_cs_s5(pd_lf_cs_s5)
  );

  hrx_lf #(
      .SYMBOLS(SYMBOLS)
  ) u_lf (
      .clk(clk),
      .rst_n(lane_rst_n),
      .pd_lf_cs_s5(pd_lf_cs_s5),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .pi_code(pi_code),
      .lf_lvl_sparse(lf_lvl_sparse),
      .lf_seq_eye_hold_s7(lf_seq_eye_hold_s7),
      .lf_out_eye_offset_s7(lf_out_eye_offset_s7),
      .lf_csr_status(lf_csr_status)
  );

  hrx_adapt #(
      .SYMBOLS(SYMBOLS)
  ) u_adapt (
      .clk(clk),
      .rst_n(lane_rst_n),
      .tiadc_ffe_sample_s1(tiadc_ffe_sample_s1),
      .tiadc_ffe_side_s1(tiadc_ffe_side_s1),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .lvl_adapt_err_s5(lvl_adapt_err_s5),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .lf_lvl_sparse(lf_lvl_sparse),
      .seq_lane_reload(seq_lane_reload),
      .adapt_ffe_bank(adapt_ffe_bank),
      .adapt_ffe_swap(adapt_ffe_swap)
  );

  hrx_out #(
      .SYMBOLS(SYMBOLS)
  ) u_out (
      .clk(clk),
      .rst_n(lane_rst_n),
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

  hrx_mon #(
      .SYMBOLS(SYMBOLS)
  ) u_mon (
      .clk(clk),
      .rst_n(lane_rst_n),
      .csr_lane_cfg(csr_lane_cfg),
      .seq_lane_ctrl(seq_lane_ctrl),
      .seq_csr_status(seq_csr_status),
      .mlse_pd_side_s4(mlse_pd_side_s4),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .lvl_csr_tbl(lvl_csr_tbl),
      .lvl_adapt_err_s5(lvl_adapt_err_s5),
      .lvl_seq_errors_s5(lvl_seq_errors_s5),
      .lvl_seq_valid_s5(lvl_seq_valid_s5),
      .mlse_out_dec_s56(mlse_out_dec_s56),
      .pcs_data(pcs_data),
      .pcs_lowconf(pcs_lowconf),
      .pcs_valid(pcs_valid),
      .out_csr_epoch(out_csr_epoch),
      .csr_mon_req(csr_mon_req),
      .mon_csr_rsp(mon_csr_rsp),
      .mon_csr_status(mon_csr_status)
  );

endmodule
