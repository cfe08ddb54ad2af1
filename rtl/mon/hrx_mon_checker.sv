// Assertions on the monitor's counters, qualification, PRBS lock, SNR
// window, histogram RAMs and read answers
module hrx_mon_checker
  import hrx_pkg::*;
  import hrx_mon_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input hrx_mon_req_t csr_mon_req,
    input hrx_mon_rsp_t mon_csr_rsp,
    input hrx_mon_status_t mon_csr_status,
    input logic [63:0] prbs_err_live,
    input logic [63:0] prbs_bits_live,
    input logic [31:0] lowconf_live,
    input logic [31:0] symerr_live,
    input logic [31:0] eye_error_acc,
    input logic [31:0] eye_symbol_acc,
    input logic eye_scan,
    input logic [3:0] ram_enable,
    input logic [3:0] ram_write,
    input logic sweep,
    input logic apb_read,
    input logic sample_read,
    input logic sample_write,
    input logic read_pending,
    input logic block_valid_s4,
    input logic lock,
    input logic eye_flag_s4,
    input logic take_s4,
    input logic signed [HRX_PI_W-1:0] pi_offset_s4,
    input logic prbs_block_ok,
    input hrx_prbs_e prbs_pattern,
    input logic prbs_locked,
    input logic [4:0] prbs_known,
    input logic snr_restart,
    input logic [47:0] snr_energy,
    input logic [15:0] snr_blocks
);

  logic [1:0] read_wait_q;
  logic read_open;
  logic [6:0] eye_since_q;
  logic signed [HRX_PI_W-1:0] eye_offset_q;
  logic eye_clear;
  int prbs_length;

  // Cycles since the eye flag was last set, with that cycle's offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eye_since_q <= '1;
      eye_offset_q <= '0;
    end else if (eye_flag_s4) begin
      eye_since_q <= 7'd1;
      eye_offset_q <= pi_offset_s4;
    end else if (eye_since_q != '1) begin
      eye_since_q <= eye_since_q + 1'b1;
    end
  end

  // Past the hold
  assign eye_clear = int'(eye_since_q) >=
      (eye_offset_q < 0 ? -int'(eye_offset_q) : int'(eye_offset_q)) + 9;

  always_comb begin
    unique case (prbs_pattern)
      HRX_PRBS_7:  prbs_length = 7;
      HRX_PRBS_15: prbs_length = 15;
      default:     prbs_length = 31;
    endcase
  end

  // Cycles since a histogram read was requested
  assign read_open = csr_mon_req.hist_read | read_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q <= '0;
    end else if (mon_csr_rsp.hist_valid || !read_open) begin
      read_wait_q <= '0;
    end else if (read_wait_q != 2'd3) begin
      read_wait_q <= read_wait_q + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  // Counters saturate and never wrap
  a_prbs_err_no_wrap :
  assert property (disable iff (!rst_n) !csr_mon_req.cnt_clear |=> prbs_err_live >= $past(
      prbs_err_live
  ));

  a_prbs_bits_no_wrap :
  assert property (disable iff (!rst_n) !csr_mon_req.cnt_clear |=> prbs_bits_live >= $past(
      prbs_bits_live
  ));

  a_lowconf_no_wrap :
  assert property (disable iff (!rst_n) !csr_mon_req.cnt_clear |=> lowconf_live >= $past(
      lowconf_live
  ));

  a_symerr_no_wrap :
  assert property (disable iff (!rst_n) !csr_mon_req.cnt_clear |=> symerr_live >= $past(
      symerr_live
  ));

  a_eye_errors_no_wrap :
  assert property (disable iff (!rst_n) eye_scan |=> eye_error_acc >= $past(eye_error_acc));

  a_eye_symbols_no_wrap :
  assert property (disable iff (!rst_n) eye_scan |=> eye_symbol_acc >= $past(eye_symbol_acc));

  a_snapshot_only_on_request :
  assert property (disable iff (!rst_n) $changed(
      {
        mon_csr_status.prbs_err,
        mon_csr_status.prbs_bits,
        mon_csr_status.lowconf,
        mon_csr_status.symerr
      }
  ) |-> $past(
      csr_mon_req.cnt_snapshot
  ));

  // Qualified blocks
  a_take_outside_eye_hold :
  assert property (disable iff (!rst_n)
      take_s4 == (block_valid_s4 && lock && !eye_flag_s4 && eye_clear));

  // PRBS lock only on known history
  a_prbs_lock_on_known_history :
  assert property (disable iff (!rst_n) $rose(prbs_locked) |-> int'($past(prbs_known)) >= $past(
      prbs_length
  ));

  a_prbs_gap_forgets_history :
  assert property (disable iff (!rst_n) !prbs_block_ok |=> prbs_known == '0 && !prbs_locked);

  // SNR window restarts without lock
  a_snr_restart_clears_window :
  assert property (disable iff (!rst_n) snr_restart |=> snr_energy == '0 && snr_blocks == '0);

  // Histogram RAMs
  a_ram_not_read_and_written :
  assert property (disable iff (!rst_n) !(|(ram_enable & ~ram_write) && |(ram_enable & ram_write)));

  a_ram_one_access_outside_sweep :
  assert property (disable iff (!rst_n) !sweep |-> $onehot0(ram_enable));

  a_sweep_only_writes :
  assert property (disable iff (!rst_n) sweep |-> !apb_read && !sample_read && !sample_write);

  a_sweep_writes_all :
  assert property (disable iff (!rst_n) sweep |-> &(ram_enable & ram_write));

  // Histogram reads
  a_read_answered_in_time :
  assert property (disable iff (!rst_n) read_wait_q <= 2'd2);

  a_answer_only_when_asked :
  assert property (disable iff (!rst_n) mon_csr_rsp.hist_valid |-> $past(apb_read));

  a_no_answer_after_sweep_cycle :
  assert property (disable iff (!rst_n) mon_csr_rsp.hist_valid |-> !$past(sweep));

  a_answer_zero_when_idle :
  assert property (disable iff (!rst_n) !mon_csr_rsp.hist_valid |-> mon_csr_rsp.hist_data == '0);

endmodule

bind hrx_mon hrx_mon_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .csr_mon_req(csr_mon_req),
    .mon_csr_rsp(mon_csr_rsp),
    .mon_csr_status(mon_csr_status),
    .prbs_err_live(prbs_err_live),
    .prbs_bits_live(prbs_bits_live),
    .lowconf_live(lowconf_live),
    .symerr_live(symerr_live),
    .eye_error_acc(u_eye.error_acc_q),
    .eye_symbol_acc(u_eye.symbol_acc_q),
    .eye_scan(u_eye.tag.scan),
    .ram_enable(u_hist.ram_enable),
    .ram_write(u_hist.ram_write),
    .sweep(u_hist.sweep_q),
    .apb_read(u_hist.apb_read),
    .sample_read(u_hist.sample_read),
    .sample_write(u_hist.sample_write),
    .read_pending(u_hist.read_pending_q),
    .block_valid_s4(mlse_pd_side_s4.valid),
    .lock(seq_lane_ctrl.lock),
    .eye_flag_s4(eye_view_s4.active),
    .take_s4(take_s4),
    .pi_offset_s4(cfg_s4.mon.pi_offset),
    .prbs_block_ok(u_prbs.block_ok),
    .prbs_pattern(u_prbs.mon_prbs_pattern_s60),
    .prbs_locked(u_prbs.prbs_cnt_locked),
    .prbs_known(u_prbs.hist_known_q),
    .snr_restart(u_snr.tag.restart),
    .snr_energy(u_snr.energy_q),
    .snr_blocks(u_snr.blocks_q)
);
