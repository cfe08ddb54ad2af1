// Lane monitor: histograms, SNR, PRBS checker, error counters and eye scan.
// The s4 and s5 parts see the early decisions and errors, the PRBS checker
// and the low-confidence count see the PCS port, and each side keeps its own
// configuration copy keyed by the epoch of its block. Eye-scan controls from
// the sequencer are delayed seven cycles so they meet the blocks sampled at
// the offset phase, and the histograms and the SNR stay off for a while after
// each burst because the PI code slews back from the offset.
module hrx_mon
  import hrx_pkg::*;
  import hrx_mon_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  hrx_cfg_t                                       csr_lane_cfg,
    input  hrx_seq_ctrl_t                                  seq_lane_ctrl,
    // Only the state, the eye-done event and the block's valid are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrx_seq_status_t                                seq_csr_status,
    input  hrx_side_t                                      mlse_pd_side_s4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hrx_dec_t        [  SYMBOLS-1:0]                mlse_pd_dec_s4,
    input  hrx_y_t          [  SYMBOLS-1:0]                mlse_lvl_y_s4,
    input  hrx_lvl_tbl_t                                   lvl_csr_tbl,
    input  logic            [  SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5,
    input  logic            [          7:0]                lvl_seq_errors_s5,
    input  logic                                           lvl_seq_valid_s5,
    input  hrx_dec_t        [  SYMBOLS-1:0]                mlse_out_dec_s56,
    input  logic            [2*SYMBOLS-1:0]                pcs_data,
    input  logic            [  SYMBOLS-1:0]                pcs_lowconf,
    input  logic                                           pcs_valid,
    input  logic                                           out_csr_epoch,
    input  hrx_mon_req_t                                   csr_mon_req,
    output hrx_mon_rsp_t                                   mon_csr_rsp,
    output hrx_mon_status_t                                mon_csr_status
);

  localparam int EYE_DELAY = 7;
  localparam int EYE_TAIL = 8;
  localparam int EYE_HOLD_W = 7;
  localparam int BLOCK_COUNT_W = $clog2(2 * SYMBOLS + 1);
  localparam int LOWCONF_W = $clog2(SYMBOLS + 1);

  typedef struct packed {
    hrx_cfg_mon_t mon;
    hrx_mode_e mode;
  } mon_cfg_t;

  typedef struct packed {
    logic active;
    logic scan;
    logic done;
  } mon_eye_view_t;

  localparam mon_cfg_t MON_CFG_DEFAULT = '{
      mon: HRX_CFG_DEFAULT.mon,
      mode: HRX_CFG_DEFAULT.lane.mode
  };

  mon_cfg_t cfg_incoming;
  mon_cfg_t cfg_s4_copy;
  mon_cfg_t cfg_port_copy;
  logic cfg_s4_load;
  logic cfg_port_load;
  logic prbs_restart_s60;
  // The s4 side takes no mode from here.
  /* verilator lint_off UNUSEDSIGNAL */
  mon_cfg_t cfg_s4;
  mon_cfg_t cfg_port;
  logic cfg_s4_epoch;
  logic cfg_port_epoch;
  /* verilator lint_on UNUSEDSIGNAL */

  mon_eye_view_t [EYE_DELAY-1:0] eye_view_q;
  mon_eye_view_t eye_view_s4;
  logic [EYE_HOLD_W-1:0] eye_return_s4;
  logic [EYE_HOLD_W-1:0] eye_hold_s4;
  logic [EYE_HOLD_W-1:0] eye_hold_next_s4;
  logic eye_hold_en_s4;
  logic take_s4;
  logic take_s5;
  logic restart_s5;

  logic prbs_locked;
  logic [BLOCK_COUNT_W-1:0] prbs_errors;
  logic [BLOCK_COUNT_W-1:0] prbs_bits;
  logic [LOWCONF_W-1:0] lowconf_block;
  logic [SYMBOLS-1:0][0:0] lowconf_flags;
  logic [7:0] symerr_block;

  // The live counters are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] prbs_err_live;
  logic [63:0] prbs_bits_live;
  logic [31:0] lowconf_live;
  logic [31:0] symerr_live;
  /* verilator lint_on UNUSEDSIGNAL */

  // Configuration copies
  assign cfg_incoming = '{mon: csr_lane_cfg.mon, mode: csr_lane_cfg.lane.mode};

  hrx_cfg_copy #(
      .CFG_T(mon_cfg_t),
      .RESET_VALUE(MON_CFG_DEFAULT)
  ) u_cfg_s4 (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(mlse_pd_side_s4.epoch),
      .cfg_active(cfg_incoming),
      .cfg_local(cfg_s4_copy),
      .cfg_epoch(cfg_s4_epoch),
      .cfg_load(cfg_s4_load)
  );

  hrx_cfg_copy #(
      .CFG_T(mon_cfg_t),
      .RESET_VALUE(MON_CFG_DEFAULT)
  ) u_cfg_port (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(out_csr_epoch),
      .cfg_active(cfg_incoming),
      .cfg_local(cfg_port_copy),
      .cfg_epoch(cfg_port_epoch),
      .cfg_load(cfg_port_load)
  );

  assign cfg_s4 = cfg_s4_load ? cfg_incoming : cfg_s4_copy;
  assign cfg_port = cfg_port_load ? cfg_incoming : cfg_port_copy;
  assign prbs_restart_s60 = cfg_port_load && (cfg_incoming.mon.prbs != cfg_port_copy.mon.prbs ||
      cfg_incoming.mon.prbs_raw != cfg_port_copy.mon.prbs_raw ||
      cfg_incoming.mode != cfg_port_copy.mode);

  // Sequencer view at s4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_view_q <= '0;
    end else begin
      eye_view_q <= {
        eye_view_q[EYE_DELAY-2:0],
        mon_eye_view_t
'{seq_lane_ctrl.eye_active, seq_csr_status.seq_state == HRX_SEQ_EYE, seq_csr_status.eye_done_event}
      };
    end
  end

  assign eye_view_s4 = eye_view_q[EYE_DELAY-1];

  // Hold after a burst
  // The blocks sampled while the code slews back still reach s4 after the
  // delayed flag has fallen. hrx_lf serves tracking first but always moves
  // the offset by at least one code a cycle, so we allow one cycle per code
  // rather than |pi_offset| / slew, which falls short at high ppm.
  assign eye_return_s4 = cfg_s4.mon.pi_offset < 0 ? EYE_HOLD_W'(-int'(cfg_s4.mon.pi_offset)) :
      EYE_HOLD_W'(cfg_s4.mon.pi_offset);
  assign eye_hold_next_s4 = eye_view_s4.active ? eye_return_s4 + EYE_HOLD_W'(EYE_TAIL) :
      eye_hold_s4 - 1'b1;
  assign eye_hold_en_s4 = eye_view_s4.active || eye_hold_s4 != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_hold_s4 <= '0;
    end else if (eye_hold_en_s4) begin
      eye_hold_s4 <= eye_hold_next_s4;
    end
  end

  // Qualified blocks
  assign take_s4 = mlse_pd_side_s4.valid && seq_lane_ctrl.lock && !eye_view_s4.active &&
      eye_hold_s4 == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s5 <= 1'b0;
      restart_s5 <= 1'b0;
    end else begin
      take_s5 <= take_s4;
      restart_s5 <= !seq_lane_ctrl.lock;
    end
  end

  // Histograms
  hrx_mon_hist #(
      .SYMBOLS(SYMBOLS)
  ) u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .mon_hist_take_s4(take_s4),
      .csr_hist_clear(csr_mon_req.hist_clear),
      .csr_hist_addr_write(csr_mon_req.hist_addr_write),
      .csr_hist_addr(csr_mon_req.hist_addr),
      .csr_hist_read(csr_mon_req.hist_read),
      .hist_csr_valid(mon_csr_rsp.hist_valid),
      .hist_csr_data(mon_csr_rsp.hist_data),
      .hist_csr_clearing(mon_csr_status.hist_clearing),
      .hist_csr_addr(mon_csr_status.hist_addr)
  );

  // SNR
  hrx_mon_snr #(
      .SYMBOLS(SYMBOLS)
  ) u_snr (
      .clk(clk),
      .rst_n(rst_n),
      .lvl_adapt_err_s5(lvl_adapt_err_s5),
      .mon_snr_take_s5(take_s5 && lvl_seq_valid_s5),
      .mon_snr_restart_s5(restart_s5),
      .mon_snr_window_s5(cfg_s4_copy.mon.snr_window),
      .mon_snr_nrz_s5(cfg_s4_copy.mode == HRX_MODE_NRZ_26G),
      .lvl_csr_tbl(lvl_csr_tbl),
      .snr_csr_value(mon_csr_status.snr)
  );

  // PRBS checker
  hrx_mon_prbs #(
      .SYMBOLS(SYMBOLS)
  ) u_prbs (
      .clk(clk),
      .rst_n(rst_n),
      .mlse_out_dec_s56(mlse_out_dec_s56),
      .pcs_data(pcs_data),
      .pcs_valid(pcs_valid),
      .mon_prbs_pattern_s60(cfg_port.mon.prbs),
      .mon_prbs_raw_s60(cfg_port.mon.prbs_raw),
      .mon_prbs_nrz_s60(cfg_port.mode == HRX_MODE_NRZ_26G),
      .mon_prbs_restart_s60(prbs_restart_s60),
      .prbs_cnt_locked(prbs_locked),
      .prbs_cnt_errors(prbs_errors),
      .prbs_cnt_bits(prbs_bits)
  );

  // Eye scan
  hrx_mon_eye #(
      .SYMBOLS(SYMBOLS)
  ) u_eye (
      .clk(clk),
      .rst_n(rst_n),
      .mlse_pd_dec_s4(mlse_pd_dec_s4),
      .mlse_lvl_y_s4(mlse_lvl_y_s4),
      .lvl_csr_tbl(lvl_csr_tbl),
      .mon_eye_offset_s4(cfg_s4.mon.lvl_offset),
      .mon_eye_count_s4(mlse_pd_side_s4.valid && eye_view_s4.active),
      .mon_eye_scan_s4(eye_view_s4.scan),
      .mon_eye_done_s4(eye_view_s4.done),
      .eye_csr_errors(mon_csr_status.eye_err),
      .eye_csr_symbols(mon_csr_status.eye_count),
      .eye_csr_done(mon_csr_status.eye_done_event)
  );

  // Error counters
  assign lowconf_flags = pcs_lowconf;
  assign symerr_block  = lvl_seq_valid_s5 ? lvl_seq_errors_s5 : '0;

  hrx_mon_sum_tree #(
      .COUNT(SYMBOLS),
      .IN_W (1),
      .OUT_W(LOWCONF_W)
  ) u_lowconf_tree (
      .clk  (clk),
      .rst_n(rst_n),
      .value(lowconf_flags),
      .sum  (lowconf_block)
  );

  hrx_mon_counter #(
      .WIDTH(64),
      .INC_W(BLOCK_COUNT_W)
  ) u_prbs_err (
      .clk(clk),
      .rst_n(rst_n),
      .increment(prbs_errors),
      .snapshot(csr_mon_req.cnt_snapshot),
      .clear(csr_mon_req.cnt_clear),
      .live(prbs_err_live),
      .held(mon_csr_status.prbs_err)
  );

  hrx_mon_counter #(
      .WIDTH(64),
      .INC_W(BLOCK_COUNT_W)
  ) u_prbs_bits (
      .clk(clk),
      .rst_n(rst_n),
      .increment(prbs_bits),
      .snapshot(csr_mon_req.cnt_snapshot),
      .clear(csr_mon_req.cnt_clear),
      .live(prbs_bits_live),
      .held(mon_csr_status.prbs_bits)
  );

  hrx_mon_counter #(
      .WIDTH(32),
      .INC_W(LOWCONF_W)
  ) u_lowconf (
      .clk(clk),
      .rst_n(rst_n),
      .increment(lowconf_block),
      .snapshot(csr_mon_req.cnt_snapshot),
      .clear(csr_mon_req.cnt_clear),
      .live(lowconf_live),
      .held(mon_csr_status.lowconf)
  );

  hrx_mon_counter #(
      .WIDTH(32),
      .INC_W(8)
  ) u_symerr (
      .clk(clk),
      .rst_n(rst_n),
      .increment(symerr_block),
      .snapshot(csr_mon_req.cnt_snapshot),
      .clear(csr_mon_req.cnt_clear),
      .live(symerr_live),
      .held(mon_csr_status.symerr)
  );

  assign mon_csr_status.prbs_lock = prbs_locked;

endmodule
