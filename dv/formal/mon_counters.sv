// Formal harness: monitor counters, snapshots, eye accumulators and histogram counts
module hrx_mon_counters
  import hrx_pkg::*;
  import hrx_mon_pkg::*;
#(
    parameter int SYMBOLS = 4
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input hrx_cfg_t                                       csr_lane_cfg,
    input hrx_seq_ctrl_t                                  seq_lane_ctrl,
    input hrx_seq_status_t                                seq_csr_status,
    input hrx_side_t                                      mlse_pd_side_s4,
    input hrx_dec_t        [  SYMBOLS-1:0]                mlse_pd_dec_s4,
    input hrx_y_t          [  SYMBOLS-1:0]                mlse_lvl_y_s4,
    input hrx_lvl_tbl_t                                   lvl_csr_tbl,
    input logic            [  SYMBOLS-1:0][HRX_ERR_W-1:0] lvl_adapt_err_s5,
    input logic            [          7:0]                lvl_seq_errors_s5,
    input logic                                           lvl_seq_valid_s5,
    input hrx_dec_t        [  SYMBOLS-1:0]                mlse_out_dec_s56,
    input logic            [2*SYMBOLS-1:0]                pcs_data,
    input logic            [  SYMBOLS-1:0]                pcs_lowconf,
    input logic                                           pcs_valid,
    input logic                                           out_csr_epoch,
    input hrx_mon_req_t                                   csr_mon_req
);

  localparam int LEVELS = 1 << HRX_SYM_W;
  localparam int EYE_DELAY = 7;
  localparam int EYE_ADD_DELAY = 3;
  localparam int LOWCONF_DELAY = 2;
  localparam int BLOCK_BITS = 2 * SYMBOLS;

  hrx_mon_rsp_t mon_csr_rsp;
  hrx_mon_status_t mon_csr_status;

  hrx_mon #(
      .SYMBOLS(SYMBOLS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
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

  // Reset in the first cycle
  logic formal_init = 1'b1;

  always_ff @(posedge clk) formal_init <= 1'b0;

  always_comb begin
    if (formal_init) assume (!rst_n);
  end

  // APB runs one transfer at a time, so neither HIST_ADDR nor another
  // HIST_DATA request comes from a HIST_DATA request to its answer
  logic read_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= 1'b0;
    end else if (mon_csr_rsp.hist_valid) begin
      read_open_q <= 1'b0;
    end else if (csr_mon_req.hist_read) begin
      read_open_q <= 1'b1;
    end
  end

  always_comb begin
    if (csr_mon_req.hist_read || read_open_q) assume (!csr_mon_req.hist_addr_write);
    if (read_open_q) assume (!csr_mon_req.hist_read);
    if (rst_n && (u_dut.u_hist.read_pending_q || mon_csr_rsp.hist_valid)) assert (read_open_q);
  end

  // Block amounts at the ports
  logic [15:0] lowconf_amount;
  logic [15:0] symerr_amount;

  always_comb begin
    lowconf_amount = '0;
    for (int k = 0; k < SYMBOLS; k++) lowconf_amount = lowconf_amount + 16'(pcs_lowconf[k]);
  end

  assign symerr_amount = lvl_seq_valid_s5 ? 16'(lvl_seq_errors_s5) : '0;

  // Eye tags of the block at s4
  typedef struct packed {
    logic count;
    logic scan;
    logic done;
  } eye_tag_t;

  typedef struct packed {
    logic active;
    logic scan;
    logic done;
  } eye_view_t;

  eye_view_t [EYE_DELAY-1:0] eye_view_q;
  eye_tag_t eye_tag_s4;

  assign eye_tag_s4 = '{
          count: mlse_pd_side_s4.valid && eye_view_q[EYE_DELAY-1].active,
          scan: eye_view_q[EYE_DELAY-1].scan,
          done: eye_view_q[EYE_DELAY-1].done
      };

  // Previous cycle, and the delay lines that bring each block to the edge
  // that adds it
  logic real_q;
  hrx_mon_req_t request_q;
  logic [63:0] prbs_err_q;
  logic [63:0] prbs_bits_q;
  logic [31:0] lowconf_q;
  logic [31:0] symerr_q;
  hrx_mon_status_t status_q;
  logic [15:0] prbs_err_amount_q;
  logic [15:0] prbs_bits_amount_q;
  logic [LOWCONF_DELAY:0][15:0] lowconf_amount_q;
  logic [15:0] symerr_amount_q;
  eye_tag_t [EYE_ADD_DELAY:0] eye_tag_q;
  logic [31:0] eye_error_acc_q;
  logic [31:0] eye_symbol_acc_q;
  logic [15:0] eye_error_amount_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      real_q <= 1'b0;
      request_q <= '0;
      prbs_err_q <= '0;
      prbs_bits_q <= '0;
      lowconf_q <= '0;
      symerr_q <= '0;
      status_q <= '0;
      prbs_err_amount_q <= '0;
      prbs_bits_amount_q <= '0;
      lowconf_amount_q <= '0;
      symerr_amount_q <= '0;
      eye_view_q <= '0;
      eye_tag_q <= '0;
      eye_error_acc_q <= '0;
      eye_symbol_acc_q <= '0;
      eye_error_amount_q <= '0;
    end else begin
      real_q <= 1'b1;
      request_q <= csr_mon_req;
      prbs_err_q <= u_dut.prbs_err_live;
      prbs_bits_q <= u_dut.prbs_bits_live;
      lowconf_q <= u_dut.lowconf_live;
      symerr_q <= u_dut.symerr_live;
      status_q <= mon_csr_status;
      prbs_err_amount_q <= 16'(u_dut.prbs_errors);
      prbs_bits_amount_q <= 16'(u_dut.prbs_bits);
      lowconf_amount_q <= {lowconf_amount_q[LOWCONF_DELAY-1:0], lowconf_amount};
      symerr_amount_q <= symerr_amount;
      eye_view_q <= {
        eye_view_q[EYE_DELAY-2:0],
        eye_view_t
'{seq_lane_ctrl.eye_active, seq_csr_status.seq_state == HRX_SEQ_EYE, seq_csr_status.eye_done_event}
      };
      eye_tag_q <= {eye_tag_q[EYE_ADD_DELAY-1:0], eye_tag_s4};
      eye_error_acc_q <= u_dut.u_eye.error_acc_q;
      eye_symbol_acc_q <= u_dut.u_eye.symbol_acc_q;
      eye_error_amount_q <= 16'(u_dut.u_eye.block_errors);
    end
  end

  // Live counters add the block amount, start from it on a clear and stop at
  // all ones, and every snapshot takes the live value of its request cycle
  always_comb begin
    if (rst_n && real_q) begin
      assert (u_dut.prbs_err_live == add_64(
          request_q.cnt_clear ? '0 : prbs_err_q, prbs_err_amount_q
      ));
      assert (u_dut.prbs_bits_live == add_64(
          request_q.cnt_clear ? '0 : prbs_bits_q, prbs_bits_amount_q
      ));
      assert (u_dut.lowconf_live == add_32(
          request_q.cnt_clear ? '0 : lowconf_q, lowconf_amount_q[LOWCONF_DELAY]
      ));
      assert (u_dut.symerr_live == add_32(request_q.cnt_clear ? '0 : symerr_q, symerr_amount_q));

      assert (mon_csr_status.prbs_err == (request_q.cnt_snapshot ? prbs_err_q : status_q.prbs_err));
      assert (mon_csr_status.prbs_bits ==
              (request_q.cnt_snapshot ? prbs_bits_q : status_q.prbs_bits));
      assert (mon_csr_status.lowconf == (request_q.cnt_snapshot ? lowconf_q : status_q.lowconf));
      assert (mon_csr_status.symerr == (request_q.cnt_snapshot ? symerr_q : status_q.symerr));
    end
  end

  // Block amounts within one block
  always_comb begin
    if (rst_n) begin
      assert (u_dut.prbs_errors <= u_dut.prbs_bits);
      assert (int'(u_dut.prbs_bits) <= BLOCK_BITS);
      assert (int'(u_dut.u_eye.block_errors) <= SYMBOLS);
    end
  end

  // Eye accumulators restart outside a scan, add a counted block and stop at
  // all ones, and EYE_ERR and EYE_COUNT take them with the done event
  always_comb begin
    if (rst_n && real_q) begin
      if (!eye_tag_q[EYE_ADD_DELAY].scan) begin
        assert (u_dut.u_eye.error_acc_q == '0 && u_dut.u_eye.symbol_acc_q == '0);
      end else if (eye_tag_q[EYE_ADD_DELAY].count) begin
        assert (u_dut.u_eye.error_acc_q == add_32(eye_error_acc_q, eye_error_amount_q));
        assert (u_dut.u_eye.symbol_acc_q == add_32(eye_symbol_acc_q, 16'(SYMBOLS)));
      end else begin
        assert (u_dut.u_eye.error_acc_q == eye_error_acc_q);
        assert (u_dut.u_eye.symbol_acc_q == eye_symbol_acc_q);
      end

      if (eye_tag_q[EYE_ADD_DELAY].done) begin
        assert (mon_csr_status.eye_err == eye_error_acc_q);
        assert (mon_csr_status.eye_count == eye_symbol_acc_q);
      end else begin
        assert (mon_csr_status.eye_err == status_q.eye_err);
        assert (mon_csr_status.eye_count == status_q.eye_count);
      end
    end
    if (rst_n) begin
      assert (mon_csr_status.eye_done_event == eye_tag_q[EYE_ADD_DELAY-1].done);
    end
  end

  // Clear sweep: bin n of all four RAMs in its n-th cycle, from the cycle
  // after reset or after a HIST_CTRL clear
  logic sweep_run_q;
  logic [HRX_HIST_BIN_W-1:0] sweep_bin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_run_q <= 1'b1;
      sweep_bin_q <= '0;
    end else if (csr_mon_req.hist_clear) begin
      sweep_run_q <= 1'b1;
      sweep_bin_q <= '0;
    end else if (sweep_run_q) begin
      sweep_run_q <= sweep_bin_q != '1;
      sweep_bin_q <= sweep_bin_q + 1'b1;
    end
  end

  // Histogram RAM ports of the previous cycle
  logic [LEVELS-1:0] ram_enable_q;
  logic [LEVELS-1:0] ram_write_q;
  logic [LEVELS-1:0][HRX_HIST_BIN_W-1:0] ram_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_enable_q <= '0;
      ram_write_q  <= '0;
      ram_addr_q   <= '0;
    end else begin
      ram_enable_q <= u_dut.u_hist.ram_enable;
      ram_write_q  <= u_dut.u_hist.ram_write;
      ram_addr_q   <= u_dut.u_hist.ram_addr;
    end
  end

  // The sweep writes zero. Any other write stores the count that the same
  // RAM read from the same bin in the cycle before, plus one and stopped at
  // all ones.
  always_comb begin
    if (rst_n) begin
      assert (mon_csr_status.hist_clearing == sweep_run_q);
      for (int level = 0; level < LEVELS; level++) begin
        if (sweep_run_q) begin
          assert (u_dut.u_hist.ram_enable[level] && u_dut.u_hist.ram_write[level]);
          assert (u_dut.u_hist.ram_addr[level] == sweep_bin_q);
          assert (u_dut.u_hist.ram_write_data[level] == '0);
        end else if (u_dut.u_hist.ram_enable[level] && u_dut.u_hist.ram_write[level]) begin
          assert (real_q && ram_enable_q[level] && !ram_write_q[level]);
          assert (u_dut.u_hist.ram_addr[level] == ram_addr_q[level]);
          assert (u_dut.u_hist.ram_write_data[level] == add_32(
              u_dut.u_hist.ram_read_data[level], 16'd1
          ));
        end
      end
    end
  end

  // One watched bin, at a free level and bin that never change. The RAM
  // array has no reset, so the watch starts when the sweep writes the bin.
  logic [HRX_SYM_W-1:0] watch_level;
  logic [HRX_HIST_BIN_W-1:0] watch_bin;
  logic [HRX_HIST_COUNT_W-1:0] watch_stored;
  logic watch_write;
  logic watch_known_q;
  logic [HRX_HIST_COUNT_W-1:0] watch_count_q;
  logic watch_known_read_q;
  logic [HRX_HIST_COUNT_W-1:0] watch_count_read_q;
  logic [HRX_HIST_ADDR_W-1:0] hist_addr_q;

  always_ff @(posedge clk) begin
    watch_level <= watch_level;
    watch_bin   <= watch_bin;
  end

  always_comb begin
    unique case (watch_level)
      2'd0: watch_stored = u_dut.u_hist.g_ram[0].u_ram.g_array.mem[watch_bin];
      2'd1: watch_stored = u_dut.u_hist.g_ram[1].u_ram.g_array.mem[watch_bin];
      2'd2: watch_stored = u_dut.u_hist.g_ram[2].u_ram.g_array.mem[watch_bin];
      default: watch_stored = u_dut.u_hist.g_ram[3].u_ram.g_array.mem[watch_bin];
    endcase
  end

  assign watch_write = u_dut.u_hist.ram_enable[watch_level] &&
      u_dut.u_hist.ram_write[watch_level] && u_dut.u_hist.ram_addr[watch_level] == watch_bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_known_q <= 1'b0;
      watch_count_q <= '0;
      watch_known_read_q <= 1'b0;
      watch_count_read_q <= '0;
      hist_addr_q <= '0;
    end else begin
      if (watch_write && sweep_run_q) watch_known_q <= 1'b1;
      if (watch_write) watch_count_q <= u_dut.u_hist.ram_write_data[watch_level];
      watch_known_read_q <= watch_known_q;
      watch_count_read_q <= watch_count_q;
      hist_addr_q <= mon_csr_status.hist_addr;
    end
  end

  // The watched count moves only by the sweep or by one, stops at all ones,
  // and a HIST_DATA read of it answers the count of its read slot. Until the
  // sweep has passed the bin, no sample reaches it.
  always_comb begin
    if (rst_n) begin
      if (watch_known_q) begin
        assert (watch_stored == watch_count_q);
      end else begin
        assert (sweep_run_q && sweep_bin_q <= watch_bin);
      end
      if (watch_write && !sweep_run_q) begin
        assert (watch_known_q);
        assert (u_dut.u_hist.ram_write_data[watch_level] == add_32(watch_count_q, 16'd1));
      end
      if (real_q && mon_csr_rsp.hist_valid && watch_known_read_q &&
          hist_addr_q == {watch_level, watch_bin}) begin
        assert (mon_csr_rsp.hist_data == watch_count_read_q);
      end
    end
  end

endmodule
