// Formal harness: every block runs from the ADC port to the PCS port under one bank
module hrx_csr_one_bank
  import hrx_pkg::*;
#(
    parameter int LANE_LAT = HRX_LANE_LAT
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic [HRX_APB_AW-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [HRX_APB_DW-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input hrx_seq_status_t seq_csr_status,
    input hrx_cdr_status_t lf_csr_status,
    input hrx_ts_status_t out_csr_ts,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] ffe_csr_taps,
    input hrx_lvl_tbl_t lvl_csr_tbl,
    input hrx_trim_t [3:0] tiadc_csr_trim,
    input hrx_mon_pkg::hrx_mon_rsp_t mon_csr_rsp,
    input hrx_mon_pkg::hrx_mon_status_t mon_csr_status
);

  localparam int CFG_BITS = $bits(hrx_cfg_t);
  localparam int INDEX_W = $clog2(CFG_BITS);
  localparam logic [CFG_BITS-1:0] DEFAULT_BITS = hrx_cfg_default(16);

  logic both_arst_n;
  logic lane_rst_n;
  logic lane_rst_req;
  logic apb_rst_n;
  logic apb_rst_req;
  logic [HRX_APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  hrx_cfg_t csr_lane_cfg;
  logic csr_lane_epoch;
  logic csr_out_ts_arm;
  logic out_csr_epoch;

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

  // The monitor's answers are free inputs
  hrx_mon_pkg::hrx_mon_req_t csr_mon_req;

  hrx_csr #(
      .SYMBOLS(16),
      .ADC_SLICES(4),
      .MLSE_BLOCK(8),
      .ACS_PER_STAGE(1)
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

  // Start from power-up with both pins low
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n && !presetn);
  end

  // One configuration bit, chosen freely and then fixed, stands for all of them
  logic [INDEX_W-1:0] watch_index;
  logic [CFG_BITS-1:0] active_bits;
  logic watch_active;
  logic watch_default;

  always_ff @(posedge clk) watch_index <= watch_index;

  always_comb begin
    assume (watch_index < CFG_BITS);
  end

  assign active_bits   = csr_lane_cfg;
  assign watch_active  = active_bits[watch_index];
  assign watch_default = DEFAULT_BITS[watch_index];

  // Lane model. Every stage has its own copy of the watched bit, loaded when
  // a block of a new epoch enters the stage, and every block carries the value
  // its first stage applied.
  logic [LANE_LAT-1:0] block_epoch;
  logic [LANE_LAT-1:0] block_tag;
  logic [LANE_LAT-1:0] copy_value;
  logic [LANE_LAT-1:0] copy_epoch;
  logic [LANE_LAT-1:0] entering_epoch;

  assign entering_epoch = {block_epoch[LANE_LAT-2:0], csr_lane_epoch};
  assign out_csr_epoch  = block_epoch[LANE_LAT-1];

  always_ff @(posedge clk) begin
    if (!lane_rst_n) begin
      block_epoch <= '0;
      block_tag   <= {LANE_LAT{watch_default}};
      copy_value  <= {LANE_LAT{watch_default}};
      copy_epoch  <= '0;
    end else begin
      block_epoch <= entering_epoch;
      block_tag <= {
        block_tag[LANE_LAT-2:0], (entering_epoch[0] != copy_epoch[0]) ? watch_active : copy_value[0]
      };
      for (int k = 0; k < LANE_LAT; k++) begin
        if (entering_epoch[k] != copy_epoch[k]) begin
          copy_value[k] <= watch_active;
          copy_epoch[k] <= entering_epoch[k];
        end
      end
    end
  end

  // Properties
  logic [CFG_BITS-1:0] active_bits_q;
  logic in_flight_q;
  logic lane_up_q;

  always_ff @(posedge clk) begin
    active_bits_q <= active_bits;
    in_flight_q <= csr_lane_epoch != out_csr_epoch;
    lane_up_q <= lane_rst_n;
  end

  // The first assertion is the property. The others describe the lane model
  // (one epoch edge at most in the lane, blocks of the current epoch tagged
  // with the current bank, older blocks with one common bank) and make the
  // proof inductive at a small depth.
  always_comb begin
    if (started && lane_rst_n) begin
      for (int k = 0; k < LANE_LAT; k++) begin
        assert (copy_value[k] == block_tag[k]);
        assert (copy_epoch[k] == block_epoch[k]);
        if (block_epoch[k] == csr_lane_epoch) assert (block_tag[k] == watch_active);
        if (block_epoch[k] != csr_lane_epoch) assert (block_tag[k] == block_tag[LANE_LAT-1]);
      end
      assert ($countones(entering_epoch ^ block_epoch) <= 1);
    end
    if (started && lane_rst_n && lane_up_q && in_flight_q) begin
      assert (active_bits == active_bits_q);
    end
  end

endmodule
