// Assertions on the register file's APB handshake, commit and interrupts
module hrx_csr_checker
  import hrx_pkg::*;
(
    input logic clk,
    input logic apb_rst_n,
    input logic apb_rst_req,
    input logic lane_rst_n,
    input logic lane_rst_req,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic [HRX_APB_DW-1:0] prdata,
    input logic irq,
    input logic [6:0] irq_status_q,
    input logic [6:0] irq_enable_q,
    input logic apb_write_en,
    input hrx_cfg_t shadow_cfg_q,
    input logic commit_pending_q,
    input hrx_cfg_t csr_lane_cfg,
    input logic csr_lane_epoch,
    input logic csr_out_ts_arm,
    input logic lane_in_flight,
    input logic lane_commit_load,
    input logic apb_accept,
    input logic [HRX_APB_AW-1:0] paddr,
    input logic pwrite,
    input logic apb_waiting,
    input logic hist_clearing,
    input logic hist_done,
    input logic [6:0] irq_events,
    input logic decode_aligned,
    input logic decode_apb_reg,
    input logic decode_read_only,
    input logic decode_shadow,
    input logic decode_reserved,
    input logic decode_lane_reg,
    input logic decode_lane_writable
);

  localparam logic [HRX_APB_AW-1:0] ADDR_TS_CAPTURE = 12'h200;
  localparam logic [HRX_APB_AW-1:0] ADDR_HIST_DATA = 12'h608;
  localparam int HIST_WAIT_MAX = 4;

  logic apb_access;
  logic apb_completed_q;
  logic [2:0] hist_wait_q;
  logic sweep_read_q;

  assign apb_access = psel & penable;

  // Access phase that has already been answered
  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_completed_q <= 1'b0;
    end else if (pready && apb_access) begin
      apb_completed_q <= 1'b1;
    end else if (!apb_access) begin
      apb_completed_q <= 1'b0;
    end
  end

  // Extra wait states of a histogram read, and reads taken during the sweep
  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      hist_wait_q <= '0;
    end else if (!apb_waiting) begin
      hist_wait_q <= '0;
    end else if (hist_wait_q != 3'd7) begin
      hist_wait_q <= hist_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      sweep_read_q <= 1'b0;
    end else if (apb_accept) begin
      sweep_read_q <= !pwrite && paddr == ADDR_HIST_DATA && hist_clearing;
    end else if (pready) begin
      sweep_read_q <= 1'b0;
    end
  end

  default clocking @(posedge clk);
  endclocking

  // APB response
  a_pslverr_with_pready :
  assert property (disable iff (!apb_rst_n) pslverr |-> pready);

  a_prdata_with_pready :
  assert property (disable iff (!apb_rst_n) !pready |-> prdata == '0);

  a_pready_one_cycle :
  assert property (disable iff (!apb_rst_n) pready |=> !pready);

  a_pready_after_wait :
  assert property (disable iff (!apb_rst_n) pready |-> $past(apb_access && !pready));

  a_one_response_per_access :
  assert property (disable iff (!apb_rst_n) pready |-> !apb_completed_q);

  a_no_accept_in_reset_request :
  assert property (disable iff (!apb_rst_n) $rose(pready) |-> !$past(apb_rst_req));

  a_hist_wait_bounded :
  assert property (disable iff (!apb_rst_n) hist_wait_q <= 3'(HIST_WAIT_MAX));

  a_no_wait_during_sweep :
  assert property (disable iff (!apb_rst_n) sweep_read_q |-> !apb_waiting);

  a_sweep_read_errors :
  assert property (disable iff (!apb_rst_n) pready && sweep_read_q |-> pslverr && prdata == '0);

  // Commit
  a_no_load_in_flight :
  assert property (lane_commit_load |-> !lane_in_flight);

  a_no_load_in_reset_request :
  assert property (lane_commit_load |-> !apb_rst_req && !lane_rst_req);

  a_epoch_toggles_on_load :
  assert property (disable iff (!lane_rst_n) $changed(csr_lane_epoch) |-> $past(lane_commit_load));

  a_cfg_stable_between_loads :
  assert property (disable iff (!lane_rst_n) $changed(csr_lane_cfg) |-> $past(lane_commit_load));

  a_cfg_stable_in_flight :
  assert property (disable iff (!lane_rst_n) lane_in_flight |=> $stable(csr_lane_cfg));

  a_epoch_stable_in_flight :
  assert property (disable iff (!lane_rst_n) lane_in_flight |=> $stable(csr_lane_epoch));

  a_load_takes_shadows :
  assert property (disable iff (!lane_rst_n) lane_commit_load |=> csr_lane_cfg == $past(
      shadow_cfg_q
  ));

  a_pending_held :
  assert property (disable iff (!apb_rst_n) commit_pending_q && !lane_commit_load |=> commit_pending_q);

  a_shadow_changes_on_write :
  assert property (disable iff (!apb_rst_n) $changed(shadow_cfg_q) |-> $past(apb_write_en));

  // Timestamp arm and interrupt
  a_ts_arm_pulse :
  assert property (disable iff (!lane_rst_n) csr_out_ts_arm |=> !csr_out_ts_arm);

  a_ts_arm_outside_lane_reset :
  assert property (disable iff (!lane_rst_n) csr_out_ts_arm |-> !$past(lane_rst_req));

  a_irq_level :
  assert property (disable iff (!apb_rst_n) irq == |(irq_status_q & irq_enable_q));

  // Cover points: every interrupt source
  c_irq_lock :
  cover property (disable iff (!apb_rst_n) irq_events[0]);

  c_irq_lol :
  cover property (disable iff (!apb_rst_n) irq_events[1]);

  c_irq_los :
  cover property (disable iff (!apb_rst_n) irq_events[2]);

  c_irq_timeout :
  cover property (disable iff (!apb_rst_n) irq_events[3]);

  c_irq_commit_done :
  cover property (disable iff (!apb_rst_n) irq_events[4]);

  c_irq_ts_done :
  cover property (disable iff (!apb_rst_n) irq_events[5]);

  c_irq_eye_done :
  cover property (disable iff (!apb_rst_n) irq_events[6]);

  // Cover points: every cause of PSLVERR, in the decode's order of priority
  logic lane_access;

  assign lane_access = apb_accept && decode_aligned && !decode_apb_reg && !decode_shadow &&
      decode_lane_reg;

  c_err_misaligned :
  cover property (disable iff (!apb_rst_n) apb_accept && !decode_aligned);

  c_err_unmapped :
  cover property (disable iff (!apb_rst_n)
    apb_accept && decode_aligned && !decode_apb_reg && !decode_shadow && !decode_lane_reg);

  c_err_read_only :
  cover property (disable iff (!apb_rst_n)
    apb_accept && decode_aligned && decode_apb_reg && pwrite && decode_read_only);

  c_err_reserved :
  cover property (disable iff (!apb_rst_n)
    apb_accept && decode_aligned && !decode_apb_reg && decode_shadow && pwrite && decode_reserved);

  c_err_lane_reset :
  cover property (disable iff (!apb_rst_n) lane_access && lane_rst_req && paddr != ADDR_TS_CAPTURE);

  c_err_ts_capture_reset :
  cover property (disable iff (!apb_rst_n)
    lane_access && lane_rst_req && pwrite && paddr == ADDR_TS_CAPTURE);

  c_err_lane_read_only :
  cover property (disable iff (!apb_rst_n)
    lane_access && !lane_rst_req && pwrite && !decode_lane_writable);

  c_err_hist_sweep :
  cover property (disable iff (!apb_rst_n)
    lane_access && !lane_rst_req && !pwrite && paddr == ADDR_HIST_DATA && hist_clearing);

  c_err_hist_wait_reset :
  cover property (disable iff (!apb_rst_n) apb_waiting && hist_done && lane_rst_req);

  // Cover points: the first access after each reset ends. The APB one is
  // held from before the release, and the lane ones meet the edge of the
  // lane's reset window from both sides.
  c_apb_first_access :
  cover property (@(posedge clk) apb_rst_n && apb_accept && $past(apb_rst_req));

  c_lane_last_error_access :
  cover property (disable iff (!apb_rst_n) lane_access && lane_rst_req ##1 !lane_rst_req);

  c_lane_first_access :
  cover property (disable iff (!apb_rst_n) lane_access && !lane_rst_req && $past(lane_rst_req));

endmodule

bind hrx_csr hrx_csr_checker u_checker (
    .clk(clk),
    .apb_rst_n(apb_rst_n),
    .apb_rst_req(apb_rst_req),
    .lane_rst_n(lane_rst_n),
    .lane_rst_req(lane_rst_req),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata),
    .irq(irq),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .apb_write_en(apb_write_en),
    .shadow_cfg_q(shadow_cfg_q),
    .commit_pending_q(commit_pending_q),
    .csr_lane_cfg(csr_lane_cfg),
    .csr_lane_epoch(csr_lane_epoch),
    .csr_out_ts_arm(csr_out_ts_arm),
    .lane_in_flight(lane_in_flight),
    .lane_commit_load(lane_commit_load),
    .apb_accept(apb_accept),
    .paddr(paddr),
    .pwrite(pwrite),
    .apb_waiting(apb_state_q == APB_WAIT),
    .hist_clearing(mon_csr_status.hist_clearing),
    .hist_done(hist_done),
    .irq_events(irq_events),
    .decode_aligned(decode_aligned),
    .decode_apb_reg(decode_apb_reg),
    .decode_read_only(decode_read_only),
    .decode_shadow(decode_shadow),
    .decode_reserved(decode_reserved),
    .decode_lane_reg(decode_lane_reg),
    .decode_lane_writable(decode_lane_writable)
);
