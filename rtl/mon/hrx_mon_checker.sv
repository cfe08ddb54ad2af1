// Assertions on the monitor's counters, eye accumulators, qualification,
// PRBS lock, SNR window, histogram RAMs and read answers
module hrx_mon_checker
  import hrx_pkg::*;
  import hrx_mon_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input logic clk,
    input logic rst_n,
    input logic seq_eye_active,
    input logic seq_eye_state,
    input logic seq_eye_done,
    input logic [SYMBOLS-1:0] pcs_lowconf,
    input logic [7:0] lvl_seq_errors_s5,
    input logic lvl_seq_valid_s5,
    input logic [$clog2(2*SYMBOLS+1)-1:0] prbs_errors,
    input logic [$clog2(2*SYMBOLS+1)-1:0] prbs_bits,
    input logic [$clog2(SYMBOLS+1)-1:0] eye_block_errors,
    input logic [3:0][HRX_HIST_BIN_W-1:0] ram_addr,
    input logic [3:0][HRX_HIST_COUNT_W-1:0] ram_write_data,
    input logic [3:0][HRX_HIST_COUNT_W-1:0] ram_read_data,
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
    input logic signed [HRX_Y_W-1:0] lvl_offset_s4,
    input logic sample_live,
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
      eye_since_q  <= '1;
      eye_offset_q <= '0;
    end else if (eye_flag_s4) begin
      eye_since_q  <= 7'd1;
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

  // Saturating sums, as the counters and accumulators form them
  function automatic logic [63:0] add_64(input logic [63:0] base, input logic [15:0] amount);
    logic [64:0] total;
    total = {1'b0, base} + 65'(amount);
    return total[64] ? '1 : total[63:0];
  endfunction

  function automatic logic [31:0] add_32(input logic [31:0] base, input logic [15:0] amount);
    logic [32:0] total;
    total = {1'b0, base} + 33'(amount);
    return total[32] ? '1 : total[31:0];
  endfunction

  // Block amounts at the ports, delayed to the edge that adds them
  localparam int LOWCONF_DELAY = 2;
  localparam int EYE_DELAY = 7;
  localparam int EYE_ADD_DELAY = 3;

  typedef struct packed {
    logic active;
    logic scan;
    logic done;
  } eye_view_t;

  typedef struct packed {
    logic count;
    logic scan;
    logic done;
  } eye_tag_t;

  logic [15:0] lowconf_amount;
  logic [LOWCONF_DELAY-1:0][15:0] lowconf_amount_q;
  eye_view_t [EYE_DELAY-1:0] eye_view_q;
  eye_tag_t eye_tag_s4;
  eye_tag_t [EYE_ADD_DELAY-1:0] eye_tag_q;
  eye_tag_t eye_tag_add;

  always_comb begin
    lowconf_amount = '0;
    for (int k = 0; k < SYMBOLS; k++) lowconf_amount = lowconf_amount + 16'(pcs_lowconf[k]);
  end

  assign eye_tag_s4 = '{
          count: block_valid_s4 && eye_view_q[EYE_DELAY-1].active,
          scan: eye_view_q[EYE_DELAY-1].scan,
          done: eye_view_q[EYE_DELAY-1].done
      };
  assign eye_tag_add = eye_tag_q[EYE_ADD_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lowconf_amount_q <= '0;
      eye_view_q <= '0;
      eye_tag_q <= '0;
    end else begin
      lowconf_amount_q <= {lowconf_amount_q[LOWCONF_DELAY-2:0], lowconf_amount};
      eye_view_q <= {
        eye_view_q[EYE_DELAY-2:0], eye_view_t'{seq_eye_active, seq_eye_state, seq_eye_done}
      };
      eye_tag_q <= {eye_tag_q[EYE_ADD_DELAY-2:0], eye_tag_s4};
    end
  end

  // Values after this edge
  logic [63:0] prbs_err_next;
  logic [63:0] prbs_bits_next;
  logic [31:0] lowconf_next;
  logic [31:0] symerr_next;
  logic [31:0] eye_error_next;
  logic [31:0] eye_symbol_next;

  assign prbs_err_next = add_64(csr_mon_req.cnt_clear ? '0 : prbs_err_live, 16'(prbs_errors));
  assign prbs_bits_next = add_64(csr_mon_req.cnt_clear ? '0 : prbs_bits_live, 16'(prbs_bits));
  assign lowconf_next = add_32(
      csr_mon_req.cnt_clear ? '0 : lowconf_live, lowconf_amount_q[LOWCONF_DELAY-1]
  );
  assign symerr_next = add_32(
      csr_mon_req.cnt_clear ? '0 : symerr_live, lvl_seq_valid_s5 ? 16'(lvl_seq_errors_s5) : '0
  );
  assign eye_error_next = add_32(eye_error_acc, 16'(eye_block_errors));
  assign eye_symbol_next = add_32(eye_symbol_acc, 16'(SYMBOLS));

  // Counters add their block, restart from it on a clear and stop at all ones
  a_prbs_err_saturates :
  assert property (disable iff (!rst_n) 1'b1 |=> prbs_err_live == $past(prbs_err_next));

  a_prbs_bits_saturates :
  assert property (disable iff (!rst_n) 1'b1 |=> prbs_bits_live == $past(prbs_bits_next));

  a_lowconf_saturates :
  assert property (disable iff (!rst_n) 1'b1 |=> lowconf_live == $past(lowconf_next));

  a_symerr_saturates :
  assert property (disable iff (!rst_n) 1'b1 |=> symerr_live == $past(symerr_next));

  a_prbs_block_bounded :
  assert property (disable iff (!rst_n) prbs_errors <= prbs_bits && int'(prbs_bits) <= 2 * SYMBOLS);

  // Snapshots take the live values of the request cycle
  a_snapshot_takes_live :
  assert property (disable iff (!rst_n) csr_mon_req.cnt_snapshot |=> {
      mon_csr_status.prbs_err,
      mon_csr_status.prbs_bits,
      mon_csr_status.lowconf,
      mon_csr_status.symerr
  } == $past(
      {prbs_err_live, prbs_bits_live, lowconf_live, symerr_live}
  ));

  // Eye accumulators restart outside a scan, add counted blocks and stop at
  // all ones, and EYE_ERR and EYE_COUNT take them with the done event
  a_eye_restart_outside_scan :
  assert property (disable iff (!rst_n)
      !eye_tag_add.scan |=> eye_error_acc == '0 && eye_symbol_acc == '0);

  a_eye_counts_saturate :
  assert property (disable iff (!rst_n) eye_tag_add.scan && eye_tag_add.count |=>
      eye_error_acc == $past(
      eye_error_next
  ) && eye_symbol_acc == $past(
      eye_symbol_next
  ));

  a_eye_counts_hold :
  assert property (disable iff (!rst_n) eye_tag_add.scan && !eye_tag_add.count |=> $stable(
      eye_error_acc
  ) && $stable(
      eye_symbol_acc
  ));

  a_eye_block_bounded :
  assert property (disable iff (!rst_n) int'(eye_block_errors) <= SYMBOLS);

  a_eye_registers_take_totals :
  assert property (disable iff (!rst_n) eye_tag_add.done |=> mon_csr_status.eye_err == $past(
      eye_error_acc
  ) && mon_csr_status.eye_count == $past(
      eye_symbol_acc
  ));

  a_eye_registers_hold :
  assert property (disable iff (!rst_n) !eye_tag_add.done |=> $stable(
      mon_csr_status.eye_err
  ) && $stable(
      mon_csr_status.eye_count
  ));

  a_eye_done_event :
  assert property (disable iff (!rst_n) mon_csr_status.eye_done_event == eye_tag_add.done);

  // Qualified blocks
  a_take_outside_eye_hold :
  assert property (disable iff (!rst_n)
      take_s4 == (block_valid_s4 && lock && !eye_flag_s4 && eye_clear));

  // PRBS lock only on known history
  a_prbs_lock_on_known_history :
  assert property (disable iff (!rst_n) $rose(
      prbs_locked
  ) |-> int'($past(
      prbs_known
  )) >= $past(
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

  // Histogram counts: the sweep writes zero, and any other write stores the
  // count read from the same bin one cycle before, plus one and stopped at
  // all ones
  for (genvar level = 0; level < 4; level++) begin : g_ram
    a_sweep_writes_zero :
    assert property (disable iff (!rst_n) sweep |-> ram_write_data[level] == '0);

    a_count_saturates :
    assert property (disable iff (!rst_n) ram_enable[level] && ram_write[level] && !sweep |-> $past(
        ram_enable[level] && !ram_write[level]
    ) && ram_addr[level] == $past(
        ram_addr[level]
    ) && ram_write_data[level] == add_32(
        ram_read_data[level], 16'd1
    ));
  end

  // Histogram reads
  a_read_answered_in_time :
  assert property (disable iff (!rst_n) read_wait_q <= 2'd2);

  a_answer_only_when_asked :
  assert property (disable iff (!rst_n) mon_csr_rsp.hist_valid |-> $past(apb_read));

  a_no_answer_after_sweep_cycle :
  assert property (disable iff (!rst_n) mon_csr_rsp.hist_valid |-> !$past(sweep));

  a_answer_zero_when_idle :
  assert property (disable iff (!rst_n) !mon_csr_rsp.hist_valid |-> mon_csr_rsp.hist_data == '0);

  // Cover points: eye-scan bursts at both signs of each offset
  c_eye_pi_offset_negative :
  cover property (@(posedge clk) disable iff (!rst_n) eye_flag_s4 && pi_offset_s4 < 0);

  c_eye_pi_offset_positive :
  cover property (@(posedge clk) disable iff (!rst_n) eye_flag_s4 && pi_offset_s4 > 0);

  c_eye_lvl_offset_negative :
  cover property (@(posedge clk) disable iff (!rst_n) eye_flag_s4 && lvl_offset_s4 < 0);

  c_eye_lvl_offset_positive :
  cover property (@(posedge clk) disable iff (!rst_n) eye_flag_s4 && lvl_offset_s4 > 0);

  // Cover points: a histogram sample meets an APB read on its RAM slot, and
  // meets the clear sweep
  c_hist_sample_meets_read :
  cover property (@(posedge clk) disable iff (!rst_n) apb_read && sample_live);

  c_hist_sample_meets_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) sweep && sample_live);

endmodule

bind hrx_mon hrx_mon_checker #(
    .SYMBOLS(SYMBOLS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_eye_active(seq_lane_ctrl.eye_active),
    .seq_eye_state(seq_csr_status.seq_state == HRX_SEQ_EYE),
    .seq_eye_done(seq_csr_status.eye_done_event),
    .pcs_lowconf(pcs_lowconf),
    .lvl_seq_errors_s5(lvl_seq_errors_s5),
    .lvl_seq_valid_s5(lvl_seq_valid_s5),
    .prbs_errors(prbs_errors),
    .prbs_bits(prbs_bits),
    .eye_block_errors(u_eye.block_errors),
    .ram_addr(u_hist.ram_addr),
    .ram_write_data(u_hist.ram_write_data),
    .ram_read_data(u_hist.ram_read_data),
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
    .lvl_offset_s4(cfg_s4.mon.lvl_offset),
    .sample_live(u_hist.sample_s5.live),
    .prbs_block_ok(u_prbs.block_ok),
    .prbs_pattern(u_prbs.mon_prbs_pattern_s60),
    .prbs_locked(u_prbs.prbs_cnt_locked),
    .prbs_known(u_prbs.hist_known_q),
    .snr_restart(u_snr.tag.restart),
    .snr_energy(u_snr.energy_q),
    .snr_blocks(u_snr.blocks_q)
);
