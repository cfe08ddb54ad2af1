// Bound assertions of the frequency detector
module hrx_lf_fd_checker
  import hrx_pkg::*;
#(
    parameter logic signed [HRX_FREQ_W-1:0] FD_FREQ_BOUND = {1'b0, {(HRX_FREQ_W - 1) {1'b1}}},
    parameter int RUN_W = 6,
    parameter int PERIOD_W = 8,
    parameter bit FULL_BLOCK = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic signed [HRX_FREQ_W-1:0] freq_s6,
    input logic gear_freq,
    input logic gear_phase,
    input logic slow_mode,
    input logic nrz_mode,
    input logic signed [HRX_FREQ_W-1:0] fd_step_next,
    input logic fd_change,
    input logic [RUN_W-1:0] fd_gap,
    input logic [RUN_W-1:0] fd_span,
    input logic [RUN_W-1:0] fd_last_gap,
    input logic [PERIOD_W-1:0] fd_period,
    input logic [PERIOD_W-1:0] fd_side_run,
    input logic [PERIOD_W-1:0] fd_away
);

  localparam int WIDE_W = HRX_FREQ_W + 2;

  logic signed [WIDE_W-1:0] freq_wide;

  assign freq_wide = WIDE_W'(freq_s6);

  // PAM4 steps follow a slip. The gap must be shorter than the lobe before
  // it, and at 26.5625 GBd, or in pam4_53g at 144 symbols, it may instead be
  // shorter than the gap before the last change.
  a_fast_slip :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slow_mode && fd_step_next != '0 |->
      fd_change && (fd_gap < fd_span || (FULL_BLOCK && fd_gap < fd_last_gap)))
  else $error("lf: pam4_53g frequency step without a slip");

  // pam4_53g steps in FREQ, and in PHASE too at 144 symbols
  a_fast_step_gear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slow_mode && fd_step_next != '0 |-> gear_freq || (FULL_BLOCK && gear_phase))
  else $error("lf: pam4_53g frequency step outside its gears");

  a_slow_slip :
  assert property (@(posedge clk) disable iff (!rst_n)
      gear_freq && slow_mode && !nrz_mode && fd_step_next != '0 |->
      fd_change && (fd_gap < fd_span || fd_gap < fd_last_gap))
  else $error("lf: pam4_26g frequency step without a slip");

  // An NRZ step follows a turn from a side of at least an eighth of the
  // period, or a lobe back after a quarter of the period away
  a_nrz_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      gear_freq && nrz_mode && fd_step_next != '0 |->
      {fd_side_run, 3'b000} >= (PERIOD_W + 3)'(fd_period) ||
      (fd_away != '0 && {fd_away, 2'b00} >= (PERIOD_W + 2)'(fd_period)))
  else $error("lf: NRZ frequency step without an entry into the timed lobe");

  // A detector step never carries freq outwards past the bound
  logic signed [WIDE_W-1:0] fd_step_target;

  assign fd_step_target = freq_wide + WIDE_W'(fd_step_next);

  a_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      fd_step_next != '0 |-> (fd_step_next < 0 || fd_step_target <= WIDE_W'(FD_FREQ_BOUND)) &&
      (fd_step_next > 0 || fd_step_target >= -WIDE_W'(FD_FREQ_BOUND)))
  else $error("lf: frequency step past the bound");

endmodule

bind hrx_lf_fd hrx_lf_fd_checker #(
    .FD_FREQ_BOUND(FD_FREQ_BOUND),
    .RUN_W(FD_RUN_W),
    .PERIOD_W(FD_PERIOD_W),
    .FULL_BLOCK(FD_FULL_BLOCK)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .freq_s6(freq_s6),
    .gear_freq(gear_freq_s5),
    .gear_phase(gear_phase_s5),
    .slow_mode(slow_mode_s5),
    .nrz_mode(fd_nrz_s5),
    .fd_step_next(fd_step_next_s5),
    .fd_change(fd_change_s5),
    .fd_gap(fd_gap_s6),
    .fd_span(fd_span_s6),
    .fd_last_gap(fd_last_gap_s6),
    .fd_period(fd_period_s6),
    .fd_side_run(fd_side_run_s6),
    .fd_away(fd_away_s6)
);
