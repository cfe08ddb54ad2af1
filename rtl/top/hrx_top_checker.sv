// Cover points and cross-unit assertions of the whole lane, bound to the top
module hrx_top_checker
  import hrx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pcs_valid,
    input logic lf_eye_offset,
    input logic lane_in_flight,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_seq_ctrl_t seq_lane_ctrl,
    input hrx_seq_state_e seq_state,
    input logic seq_cfg_epoch,
    input logic lf_cfg_epoch,
    input logic ffe_bank_reload,
    input logic adapt_bank_reload,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] ffe_bank_active,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] adapt_ffe_bank
);

  // The first burst of a scan runs on the bank the sequencer holds, in the
  // loop filter as well
  logic scan_burst_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_burst_seen_q <= 1'b0;
    end else if (seq_state != HRX_SEQ_EYE) begin
      scan_burst_seen_q <= 1'b0;
    end else if (seq_lane_ctrl.eye_active) begin
      scan_burst_seen_q <= 1'b1;
    end
  end

  a_first_burst_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_ctrl.eye_active && !scan_burst_seen_q |-> lf_cfg_epoch == seq_cfg_epoch)
  else $error("top: first eye-scan burst before hrx_lf holds the bank");

  // A block on the PCS port was sampled under the code of 62 cycles before,
  // and it must not be valid if that code carried an eye-scan offset
  localparam int EYE_CODE_AGE = HRX_LANE_LAT + 2;

  logic [EYE_CODE_AGE:1] eye_offset_past;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_offset_past <= '0;
    end else begin
      eye_offset_past <= {eye_offset_past[EYE_CODE_AGE-1:1], lf_eye_offset};
    end
  end

  a_eye_offset_blocks_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
    eye_offset_past[EYE_CODE_AGE] |-> !pcs_valid)
  else $error("top: a block sampled at an eye-scan offset reached the PCS as valid data");

  // One bank: the FFE and hrx_adapt reload on the same edges, commits and
  // the sequencer's reload alike, and agree on every tap afterwards
  a_reload_together :
  assert property (@(posedge clk) disable iff (!rst_n) ffe_bank_reload == adapt_bank_reload)
  else $error("top: the FFE bank and the adaptation integrators reload apart");

  a_reload_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
    ffe_bank_reload |=> ffe_bank_active == adapt_ffe_bank)
  else $error("top: the FFE bank and the adaptation integrators differ after a reload");

  // Locked data out of a settled bank, whose mode and detector are the active ones
  logic settled;
  hrx_mode_e mode;
  hrx_detect_e detect;

  assign settled = pcs_valid && !lane_in_flight;
  assign mode = csr_lane_cfg.lane.mode;
  assign detect = csr_lane_cfg.lane.detect;

  // Cover points: each mode with each detector
  c_pam4_53g_slicer :
  cover property (@(posedge clk) disable iff (!rst_n)
    settled && mode == HRX_MODE_PAM4_53G && detect == HRX_DETECT_SLICER);

  c_pam4_53g_dfe1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    settled && mode == HRX_MODE_PAM4_53G && detect == HRX_DETECT_DFE1);

  c_pam4_53g_mlse :
  cover property (@(posedge clk) disable iff (!rst_n)
    settled && mode == HRX_MODE_PAM4_53G && detect == HRX_DETECT_MLSE);

  c_pam4_26g_slicer :
  cover property (@(posedge clk) disable iff (!rst_n)
    settled && mode == HRX_MODE_PAM4_26G && detect == HRX_DETECT_SLICER);

  c_pam4_26g_dfe1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    settled && mode == HRX_MODE_PAM4_26G && detect == HRX_DETECT_DFE1);

  c_pam4_26g_mlse :
  cover property (@(posedge clk) disable iff (!rst_n)
    settled && mode == HRX_MODE_PAM4_26G && detect == HRX_DETECT_MLSE);

  c_nrz_26g_slicer :
  cover property (@(posedge clk) disable iff (!rst_n)
    settled && mode == HRX_MODE_NRZ_26G && detect == HRX_DETECT_SLICER);

  c_nrz_26g_dfe1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    settled && mode == HRX_MODE_NRZ_26G && detect == HRX_DETECT_DFE1);

  c_nrz_26g_mlse :
  cover property (@(posedge clk) disable iff (!rst_n)
    settled && mode == HRX_MODE_NRZ_26G && detect == HRX_DETECT_MLSE);

endmodule

bind hrx_top hrx_top_checker u_checker (
    .clk(clk),
    .rst_n(lane_rst_n),
    .pcs_valid(pcs_valid),
    .lf_eye_offset(u_lf.pi_applied_s7 != '0),
    .lane_in_flight(u_csr.lane_in_flight),
    .csr_lane_cfg(csr_lane_cfg),
    .seq_lane_ctrl(seq_lane_ctrl),
    .seq_state(seq_csr_status.seq_state),
    .seq_cfg_epoch(u_seq.cfg_epoch),
    .lf_cfg_epoch(u_lf.cfg_epoch_s5),
    .ffe_bank_reload(u_ffe.bank_reload_any),
    .adapt_bank_reload(u_adapt.cfg_reload),
    .ffe_bank_active(u_ffe.bank_active),
    .adapt_ffe_bank(adapt_ffe_bank)
);
