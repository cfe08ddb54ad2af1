// Cover points of the whole lane, bound to the top
module hrx_top_checker
  import hrx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pcs_valid,
    input logic lane_in_flight,
    input hrx_cfg_t csr_lane_cfg
);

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
    .lane_in_flight(u_csr.lane_in_flight),
    .csr_lane_cfg(csr_lane_cfg)
);
