// Register file of the lane, with the APB4 completer, the shadow and active
// configuration banks, the commit and the interrupts.
// Software writes the shadows and then requests a commit. The active bank
// loads from the shadows on one edge, and the epoch toggles on the same edge,
// once no earlier commit is still on its way to the PCS port and neither
// domain is about to enter reset. The APB side and the lane side reset
// separately. The shadow bank and its decode sit in hrx_csr_shadow.
module hrx_csr
  import hrx_pkg::*;
  import hrx_mon_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int ADC_SLICES = 48,
    parameter int MLSE_BLOCK = 24,
    parameter int ACS_PER_STAGE = 1
) (
    input logic clk,
    input logic apb_rst_n,
    input logic apb_rst_req,
    input logic lane_rst_n,
    input logic lane_rst_req,

    // APB4 completer
    input  logic [HRX_APB_AW-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [HRX_APB_DW-1:0] pwdata,
    input  logic [           3:0] pstrb,
    // pprot is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [HRX_APB_DW-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // Lane configuration and status
    output hrx_cfg_t                           csr_lane_cfg,
    output logic                               csr_lane_epoch,
    output logic                               csr_out_ts_arm,
    input  logic                               out_csr_epoch,
    // The eye-done event is taken from the monitor instead.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hrx_seq_status_t                    seq_csr_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hrx_cdr_status_t                    lf_csr_status,
    input  hrx_ts_status_t                     out_csr_ts,
    input  hrx_tap_t        [HRX_FFE_TAPS-1:0] ffe_csr_taps,
    input  hrx_lvl_tbl_t                       lvl_csr_tbl,
    input  hrx_trim_t       [  ADC_SLICES-1:0] tiadc_csr_trim,

    // Monitor
    output hrx_mon_req_t    csr_mon_req,
    input  hrx_mon_rsp_t    mon_csr_rsp,
    input  hrx_mon_status_t mon_csr_status
);

  localparam int IRQ_BITS = 7;
  localparam logic [HRX_APB_DW-1:0] CSR_ID = 32'h4852_5801;

  // APB-side register addresses
  localparam logic [HRX_APB_AW-1:0] ADDR_ID = 12'h000;
  localparam logic [HRX_APB_AW-1:0] ADDR_BUILD = 12'h004;
  localparam logic [HRX_APB_AW-1:0] ADDR_COMMIT = 12'h008;
  localparam logic [HRX_APB_AW-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [HRX_APB_AW-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [HRX_APB_AW-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [HRX_APB_AW-1:0] ADDR_IRQ_SET = 12'h018;

  // Lane-side registers
  localparam logic [HRX_APB_AW-1:0] ADDR_TS_CAPTURE = 12'h200;
  localparam logic [HRX_APB_AW-1:0] ADDR_UI_COUNT_LO = 12'h204;
  localparam logic [HRX_APB_AW-1:0] ADDR_UI_COUNT_HI = 12'h208;
  localparam logic [HRX_APB_AW-1:0] ADDR_PI_PHASE = 12'h20C;
  localparam logic [HRX_APB_AW-1:0] ADDR_LATENCY_UI = 12'h210;
  localparam logic [HRX_APB_AW-1:0] ADDR_CDR_FREQ = 12'h220;
  localparam logic [HRX_APB_AW-1:0] ADDR_CDR_PPM = 12'h224;
  localparam logic [HRX_APB_AW-1:0] ADDR_PI_CODE = 12'h228;
  localparam logic [HRX_APB_AW-1:0] ADDR_FFE_TAP_LIVE = 12'h300;
  localparam logic [HRX_APB_AW-1:0] ADDR_LVL_TARGET_LIVE = 12'h380;
  localparam logic [HRX_APB_AW-1:0] ADDR_LVL_THR_LIVE = 12'h3C0;
  localparam logic [HRX_APB_AW-1:0] ADDR_TRIM_LIVE = 12'h400;

  // Monitor registers
  localparam logic [HRX_APB_AW-1:0] ADDR_CNT_CTRL = 12'h500;
  localparam logic [HRX_APB_AW-1:0] ADDR_PRBS_ERR_LO = 12'h504;
  localparam logic [HRX_APB_AW-1:0] ADDR_PRBS_ERR_HI = 12'h508;
  localparam logic [HRX_APB_AW-1:0] ADDR_PRBS_BITS_LO = 12'h50C;
  localparam logic [HRX_APB_AW-1:0] ADDR_PRBS_BITS_HI = 12'h510;
  localparam logic [HRX_APB_AW-1:0] ADDR_LOWCONF_COUNT = 12'h514;
  localparam logic [HRX_APB_AW-1:0] ADDR_SYMERR_COUNT = 12'h518;
  localparam logic [HRX_APB_AW-1:0] ADDR_PRBS_STATUS = 12'h51C;
  localparam logic [HRX_APB_AW-1:0] ADDR_SNR = 12'h520;
  localparam logic [HRX_APB_AW-1:0] ADDR_EYE_ERR = 12'h524;
  localparam logic [HRX_APB_AW-1:0] ADDR_EYE_COUNT = 12'h528;
  localparam logic [HRX_APB_AW-1:0] ADDR_HIST_CTRL = 12'h600;
  localparam logic [HRX_APB_AW-1:0] ADDR_HIST_ADDR = 12'h604;
  localparam logic [HRX_APB_AW-1:0] ADDR_HIST_DATA = 12'h608;

  localparam logic [HRX_APB_DW-1:0] BUILD_WORD = {
    4'd0, 4'(ACS_PER_STAGE), 8'(MLSE_BLOCK), 8'(ADC_SLICES), 8'(SYMBOLS)
  };

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_RESP,
    APB_DONE
  } apb_state_e;

  // APB state and response
  apb_state_e apb_state_q;
  logic apb_access;
  logic apb_accept;
  logic apb_complete;
  logic [HRX_APB_AW-1:0] apb_addr_q;
  logic [HRX_APB_DW-1:0] apb_wdata_q;
  logic [3:0] apb_strb_q;
  logic [HRX_APB_DW-1:0] apb_wmask;
  logic apb_write_q;
  logic apb_write_en;

  // Address decode
  logic decode_aligned;
  logic decode_shadow;
  logic decode_apb_reg;
  logic decode_lane_reg;
  logic decode_read_only;
  logic decode_reserved;
  logic decode_error;
  logic decode_hist_wait;
  logic decode_lane_writable;
  logic [HRX_APB_DW-1:0] decode_rdata;
  logic [HRX_APB_DW-1:0] decode_shadow_image;
  logic [HRX_APB_DW-1:0] decode_status;
  logic [HRX_APB_DW-1:0] decode_lane_rdata;

  // Shadow bank, interrupts and held commit
  hrx_cfg_t shadow_cfg_q;
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_status_d;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic [IRQ_BITS-1:0] irq_enable_d;
  logic [IRQ_BITS-1:0] irq_clear;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_events;
  logic commit_write;
  logic commit_pending_q;

  // Lane side
  logic lane_in_flight;
  logic lane_in_flight_q;
  logic lane_implicit_q;
  logic lane_commit_load;
  logic lane_commit_done;
  logic ts_capture_write;

  // Monitor requests and the waiting histogram read
  logic hist_read_q;
  logic hist_done;
  logic [HRX_HIST_ADDR_W-1:0] hist_addr_mask;

  // APB handshake
  // A transfer is taken in its first access cycle and answered with pready in
  // the next. The DONE state waits for penable to drop, so a master that holds
  // the access phase cannot have it answered twice.
  assign apb_access   = psel & penable;
  assign apb_accept   = (apb_state_q == APB_IDLE) & apb_access & ~apb_rst_req;
  assign apb_complete = (apb_state_q == APB_RESP) & apb_access;
  assign apb_write_en = apb_complete & apb_write_q;

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_state_q <= APB_IDLE;
    end else begin
      unique case (apb_state_q)
        APB_IDLE: begin
          if (apb_accept) begin
            apb_state_q <= decode_hist_wait ? APB_WAIT : APB_RESP;
          end
        end
        APB_WAIT: begin
          if (hist_done) begin
            apb_state_q <= APB_RESP;
          end
        end
        APB_RESP: begin
          apb_state_q <= apb_access ? APB_DONE : APB_IDLE;
        end
        APB_DONE: begin
          if (!apb_access) begin
            apb_state_q <= APB_IDLE;
          end
        end
        default: begin
          apb_state_q <= APB_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end else if (apb_accept && !decode_hist_wait) begin
      pready  <= 1'b1;
      pslverr <= decode_error;
      prdata  <= (pwrite || decode_error) ? '0 : decode_rdata;
    end else if (apb_state_q == APB_WAIT && hist_done) begin
      pready  <= 1'b1;
      pslverr <= lane_rst_req;
      prdata  <= lane_rst_req ? '0 : mon_csr_rsp.hist_data;
    end else if (pready) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end
  end

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_addr_q  <= '0;
      apb_wdata_q <= '0;
      apb_strb_q  <= '0;
      apb_write_q <= 1'b0;
    end else if (apb_accept) begin
      apb_addr_q  <= paddr;
      apb_wdata_q <= pwdata;
      apb_strb_q  <= pstrb;
      apb_write_q <= pwrite & ~decode_error;
    end
  end

  // Byte strobes of the held transfer
  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_apb_wmask
    assign apb_wmask[8*byte_index+:8] = {8{apb_strb_q[byte_index]}};
  end

  // Address decode
  assign decode_aligned = paddr[1:0] == 2'b00;

  hrx_csr_shadow #(
      .SYMBOLS(SYMBOLS)
  ) u_shadow (
      .clk(clk),
      .apb_rst_n(apb_rst_n),
      .paddr(paddr),
      .pwdata_low(pwdata[4:0]),
      .pstrb_low(pstrb[0]),
      .decode_aligned(decode_aligned),
      .decode_shadow(decode_shadow),
      .decode_reserved(decode_reserved),
      .decode_shadow_image(decode_shadow_image),
      .apb_write_en(apb_write_en),
      .apb_addr_q(apb_addr_q),
      .apb_wdata_q(apb_wdata_q),
      .apb_wmask(apb_wmask),
      .shadow_cfg_q(shadow_cfg_q)
  );

  // STATUS shows zero in the lane fields from the cycle the lane reset is
  // requested, the same window in which lane-side registers answer PSLVERR.
  assign decode_status = {
    19'd0,
    csr_lane_epoch & ~lane_rst_req,
    lane_rst_req ? 4'd0 : 4'(seq_csr_status.seq_state),
    out_csr_ts.valid & ~lane_rst_req,
    seq_csr_status.eye_active & ~lane_rst_req,
    lane_rst_req,
    seq_csr_status.timeout & ~lane_rst_req,
    commit_pending_q,
    lane_in_flight & ~lane_rst_req,
    seq_csr_status.sigdet & ~lane_rst_req,
    seq_csr_status.lock & ~lane_rst_req
  };

  always_comb begin
    decode_apb_reg = 1'b1;
    decode_read_only = 1'b0;
    decode_rdata = '0;
    unique case (paddr)
      ADDR_ID: begin
        decode_read_only = 1'b1;
        decode_rdata = CSR_ID;
      end
      ADDR_BUILD: begin
        decode_read_only = 1'b1;
        decode_rdata = BUILD_WORD;
      end
      ADDR_COMMIT, ADDR_IRQ_SET: decode_rdata = '0;
      ADDR_STATUS: begin
        decode_read_only = 1'b1;
        decode_rdata = decode_status;
      end
      ADDR_IRQ_STATUS: decode_rdata = HRX_APB_DW'(irq_status_q);
      ADDR_IRQ_ENABLE: decode_rdata = HRX_APB_DW'(irq_enable_q);
      default: begin
        decode_apb_reg = 1'b0;
        decode_rdata   = decode_shadow ? decode_shadow_image : decode_lane_rdata;
      end
    endcase
  end

  // Lane-side read values, every one of them read-only except TS_CAPTURE
  always_comb begin
    decode_lane_reg   = 1'b1;
    decode_lane_rdata = '0;
    unique case (paddr)
      ADDR_TS_CAPTURE: decode_lane_rdata = '0;
      ADDR_UI_COUNT_LO: decode_lane_rdata = out_csr_ts.ui_count[31:0];
      ADDR_UI_COUNT_HI: decode_lane_rdata = out_csr_ts.ui_count[63:32];
      ADDR_PI_PHASE: decode_lane_rdata = HRX_APB_DW'(out_csr_ts.pi_phase);
      ADDR_LATENCY_UI: decode_lane_rdata = HRX_APB_DW'(out_csr_ts.latency_ui);
      ADDR_CDR_FREQ: decode_lane_rdata = hrx_sext(HRX_APB_DW'(lf_csr_status.freq), HRX_FREQ_W);
      ADDR_CDR_PPM: decode_lane_rdata = hrx_sext(HRX_APB_DW'(lf_csr_status.ppm), HRX_PPM_W);
      ADDR_PI_CODE: decode_lane_rdata = {23'd0, lf_csr_status.sparse, 1'b0, lf_csr_status.pi_code};
      ADDR_CNT_CTRL: decode_lane_rdata = '0;
      ADDR_PRBS_ERR_LO: decode_lane_rdata = mon_csr_status.prbs_err[31:0];
      ADDR_PRBS_ERR_HI: decode_lane_rdata = mon_csr_status.prbs_err[63:32];
      ADDR_PRBS_BITS_LO: decode_lane_rdata = mon_csr_status.prbs_bits[31:0];
      ADDR_PRBS_BITS_HI: decode_lane_rdata = mon_csr_status.prbs_bits[63:32];
      ADDR_LOWCONF_COUNT: decode_lane_rdata = mon_csr_status.lowconf;
      ADDR_SYMERR_COUNT: decode_lane_rdata = mon_csr_status.symerr;
      ADDR_PRBS_STATUS: decode_lane_rdata = HRX_APB_DW'(mon_csr_status.prbs_lock);
      ADDR_SNR: decode_lane_rdata = hrx_sext(HRX_APB_DW'(mon_csr_status.snr), HRX_SNR_W);
      ADDR_EYE_ERR: decode_lane_rdata = mon_csr_status.eye_err;
      ADDR_EYE_COUNT: decode_lane_rdata = mon_csr_status.eye_count;
      ADDR_HIST_CTRL: decode_lane_rdata = HRX_APB_DW'(mon_csr_status.hist_clearing);
      ADDR_HIST_ADDR: decode_lane_rdata = HRX_APB_DW'(mon_csr_status.hist_addr);
      ADDR_HIST_DATA: decode_lane_rdata = '0;
      default: begin
        decode_lane_reg = 1'b0;
        if (paddr[11:7] == ADDR_FFE_TAP_LIVE[11:7] && int'(paddr[6:2]) < HRX_FFE_TAPS) begin
          decode_lane_reg   = 1'b1;
          decode_lane_rdata = hrx_sext(HRX_APB_DW'(ffe_csr_taps[paddr[6:2]]), HRX_TAP_W);
        end else if (paddr[11:6] == ADDR_LVL_TARGET_LIVE[11:6]) begin
          decode_lane_reg   = 1'b1;
          decode_lane_rdata = hrx_sext(HRX_APB_DW'(lvl_csr_tbl.target[paddr[5:2]]), HRX_TGT_W);
        end else if (paddr[11:6] == ADDR_LVL_THR_LIVE[11:6] && int'(paddr[5:2]) < HRX_THRESHOLDS) begin
          decode_lane_reg   = 1'b1;
          decode_lane_rdata = hrx_sext(HRX_APB_DW'(lvl_csr_tbl.thr[paddr[5:2]]), HRX_TGT_W);
        end else if (paddr[11:8] == ADDR_TRIM_LIVE[11:8] && int'(paddr[7:2]) < ADC_SLICES) begin
          decode_lane_reg = 1'b1;
          decode_lane_rdata[5:0] = tiadc_csr_trim[paddr[7:2]].offset;
          decode_lane_rdata[13:8] = tiadc_csr_trim[paddr[7:2]].gain;
          decode_lane_rdata[21:16] = tiadc_csr_trim[paddr[7:2]].skew;
        end
      end
    endcase
  end

  // A histogram read during the clear sweep answers PSLVERR at once and never
  // reaches the monitor.
  assign decode_lane_writable = paddr inside {ADDR_TS_CAPTURE, ADDR_CNT_CTRL, ADDR_HIST_CTRL,
                                              ADDR_HIST_ADDR};

  always_comb begin
    decode_error = 1'b0;
    if (!decode_aligned) begin
      decode_error = 1'b1;
    end else if (decode_apb_reg) begin
      decode_error = pwrite & decode_read_only;
    end else if (decode_shadow) begin
      decode_error = pwrite & decode_reserved;
    end else if (decode_lane_reg) begin
      decode_error = lane_rst_req | (pwrite & ~decode_lane_writable) |
          (~pwrite & (paddr == ADDR_HIST_DATA) & mon_csr_status.hist_clearing);
    end else begin
      decode_error = 1'b1;
    end
  end

  assign decode_hist_wait = ~pwrite & (paddr == ADDR_HIST_DATA) & ~decode_error;

  // Write effects, all on the edge that completes the transfer
  assign commit_write = apb_write_en && apb_addr_q == ADDR_COMMIT && apb_wmask[0] && apb_wdata_q[0];
  assign ts_capture_write = apb_write_en && apb_addr_q == ADDR_TS_CAPTURE && apb_wmask[0] &&
      apb_wdata_q[0];
  assign irq_clear = (apb_write_en && apb_addr_q == ADDR_IRQ_STATUS) ?
      apb_wdata_q[IRQ_BITS-1:0] & apb_wmask[IRQ_BITS-1:0] : '0;
  assign irq_set = (apb_write_en && apb_addr_q == ADDR_IRQ_SET) ?
      apb_wdata_q[IRQ_BITS-1:0] & apb_wmask[IRQ_BITS-1:0] : '0;
  assign irq_enable_d = (apb_write_en && apb_addr_q == ADDR_IRQ_ENABLE) ?
      (irq_enable_q & ~apb_wmask[IRQ_BITS-1:0]) |
      (apb_wdata_q[IRQ_BITS-1:0] & apb_wmask[IRQ_BITS-1:0]) : irq_enable_q;

  // Monitor requests
  // The histogram read leaves one cycle after the accept, from a flop. A lane
  // reset request ends the wait with PSLVERR, because the monitor drops the
  // read when it enters reset.
  assign hist_done = mon_csr_rsp.hist_valid | lane_rst_req;
  assign hist_addr_mask = apb_wmask[HRX_HIST_ADDR_W-1:0];

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      hist_read_q <= 1'b0;
    end else begin
      hist_read_q <= apb_accept & decode_hist_wait;
    end
  end

  always_comb begin
    csr_mon_req = '0;
    csr_mon_req.cnt_snapshot = apb_write_en && apb_addr_q == ADDR_CNT_CTRL && apb_wmask[0] &&
        apb_wdata_q[0];
    csr_mon_req.cnt_clear = apb_write_en && apb_addr_q == ADDR_CNT_CTRL && apb_wmask[1] &&
        apb_wdata_q[1];
    csr_mon_req.hist_clear = apb_write_en && apb_addr_q == ADDR_HIST_CTRL && apb_wmask[0] &&
        apb_wdata_q[0];
    csr_mon_req.hist_addr_write = apb_write_en && apb_addr_q == ADDR_HIST_ADDR;
    csr_mon_req.hist_addr = (mon_csr_status.hist_addr & ~hist_addr_mask) |
        (apb_wdata_q[HRX_HIST_ADDR_W-1:0] & hist_addr_mask);
    csr_mon_req.hist_read = hist_read_q;
  end

  // Held commit request
  // A COMMIT that completes on the edge of a load is not merged into it and
  // stays held, like a shadow write on that edge.
  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      commit_pending_q <= 1'b0;
    end else if (commit_write || lane_commit_load) begin
      commit_pending_q <= commit_write;
    end
  end

  // Commit and flight tracking
  // A commit is in flight while the block at the PCS port carries an older
  // epoch than the one at the ADC port. The lane reset leaves an implicit
  // request behind, which loads in the first cycle out of reset.
  assign lane_in_flight = csr_lane_epoch != out_csr_epoch;
  assign lane_commit_load = (commit_pending_q | lane_implicit_q) & ~lane_in_flight &
      ~apb_rst_req & ~lane_rst_req;
  assign lane_commit_done = lane_in_flight_q & ~lane_in_flight;

  always_ff @(posedge clk or negedge lane_rst_n) begin
    if (!lane_rst_n) begin
      csr_lane_cfg   <= hrx_cfg_default(SYMBOLS);
      csr_lane_epoch <= 1'b0;
    end else if (lane_commit_load) begin
      csr_lane_cfg   <= shadow_cfg_q;
      csr_lane_epoch <= ~csr_lane_epoch;
    end
  end

  always_ff @(posedge clk or negedge lane_rst_n) begin
    if (!lane_rst_n) begin
      lane_implicit_q <= 1'b1;
    end else if (lane_commit_load) begin
      lane_implicit_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge lane_rst_n) begin
    if (!lane_rst_n) begin
      lane_in_flight_q <= 1'b0;
    end else begin
      lane_in_flight_q <= lane_in_flight;
    end
  end

  // The arm pulse needs no gate on lane_rst_req. A TS_CAPTURE accepted while
  // the request is seen answers PSLVERR, and one that completes as the request
  // rises is cleared by the lane reset on the same edge.
  always_ff @(posedge clk or negedge lane_rst_n) begin
    if (!lane_rst_n) begin
      csr_out_ts_arm <= 1'b0;
    end else begin
      csr_out_ts_arm <= ts_capture_write;
    end
  end

  // Interrupts
  // Lane events are dropped while the lane reset is requested. An event beats
  // a write-one-to-clear of the same bit.
  // The eye-done event comes from the monitor, once EYE_ERR and EYE_COUNT
  // hold the scan's totals, and not from the sequencer.
  assign irq_events = {
    mon_csr_status.eye_done_event,
    out_csr_ts.done_event,
    lane_commit_done,
    seq_csr_status.timeout_event,
    seq_csr_status.los_event,
    seq_csr_status.lol_event,
    seq_csr_status.lock_event
  } & {IRQ_BITS{~lane_rst_req}};

  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set | irq_events;

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq <= |(irq_status_d & irq_enable_d);
    end
  end

endmodule
