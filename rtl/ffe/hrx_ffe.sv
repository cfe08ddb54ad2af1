// 24-tap FFE, one hrx_ffe_slice per output symbol.
// Each slice sees the 24 newest samples up to its own position, taken from the
// block at s1 and a 23-sample history of earlier blocks, so output symbol n is
// the equalized value of sample n - m without an extra cycle. The main tap and
// first precursor come from our epoch-tracked configuration copy and the other
// taps from a two-copy coefficient bank that swaps only between blocks.
module hrx_ffe
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input logic clk,
    input logic rst_n,
    input hrx_sample_t [SYMBOLS-1:0] tiadc_ffe_sample_s1,
    input hrx_side_t tiadc_ffe_side_s1,
    input hrx_cfg_t csr_lane_cfg,
    input hrx_tap_t [HRX_FFE_TAPS-1:0] adapt_ffe_bank,
    input logic adapt_ffe_swap,
    output hrx_y_t [SYMBOLS-1:0] ffe_mlse_y_s3,
    output hrx_side_t ffe_mlse_side_s3,
    output hrx_tap_t [HRX_FFE_TAPS-1:0] ffe_csr_taps
);

  localparam int History = HRX_FFE_TAPS - 1;

  typedef hrx_tap_t [HRX_FFE_TAPS-1:0] taps_t;

  typedef struct packed {
    logic [HRX_FFE_POS_W-1:0] main_pos;
    hrx_tap_t main_tap;
    hrx_tap_t pre1_tap;
  } ffe_ctl_t;

  localparam ffe_ctl_t CtlDefault = '{
      main_pos: HRX_CFG_DEFAULT.ffe.main_pos,
      main_tap: HRX_CFG_DEFAULT.ffe.main_tap,
      pre1_tap: HRX_CFG_DEFAULT.ffe.pre1_tap
  };

  function automatic taps_t place_taps(input taps_t bank, input ffe_ctl_t ctl);
    taps_t taps;
    for (int j = 0; j < HRX_FFE_TAPS; j++) begin
      if (HRX_FFE_POS_W'(j) == ctl.main_pos) begin
        taps[j] = ctl.main_tap;
      end else if (HRX_FFE_POS_W'(j + 1) == ctl.main_pos) begin
        taps[j] = ctl.pre1_tap;
      end else begin
        taps[j] = bank[j];
      end
    end
    return taps;
  endfunction

  // Configuration copy
  ffe_ctl_t csr_ctl;
  ffe_ctl_t ctl_local;
  ffe_ctl_t ctl_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  logic ctl_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ctl_load;

  assign csr_ctl = '{
          main_pos: csr_lane_cfg.ffe.main_pos,
          main_tap: csr_lane_cfg.ffe.main_tap,
          pre1_tap: csr_lane_cfg.ffe.pre1_tap
      };

  hrx_cfg_copy #(
      .CFG_T(ffe_ctl_t),
      .RESET_VALUE(CtlDefault)
  ) u_cfg_copy (
      .clk(clk),
      .rst_n(rst_n),
      .block_epoch(tiadc_ffe_side_s1.epoch),
      .cfg_active(csr_ctl),
      .cfg_local(ctl_local),
      .cfg_epoch(ctl_epoch),
      .cfg_load(ctl_load)
  );

  // A block that opens a new epoch must already be filtered with it, so we
  // take the live configuration in that cycle rather than wait for the copy.
  assign ctl_s1 = ctl_load ? csr_ctl : ctl_local;

  // Coefficient bank
  taps_t bank_active;
  taps_t bank_staged;
  logic  bank_pending;
  logic  bank_active_en;
  logic  bank_staged_en;
  taps_t bank_active_next;
  taps_t bank_staged_next;

  assign bank_active_en   = ctl_load | bank_pending;
  assign bank_staged_en   = ctl_load | adapt_ffe_swap;
  assign bank_active_next = ctl_load ? csr_lane_cfg.ffe.tap : bank_staged;
  assign bank_staged_next = ctl_load ? csr_lane_cfg.ffe.tap : adapt_ffe_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active <= HRX_CFG_DEFAULT.ffe.tap;
    end else if (bank_active_en) begin
      bank_active <= bank_active_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_staged <= HRX_CFG_DEFAULT.ffe.tap;
    end else if (bank_staged_en) begin
      bank_staged <= bank_staged_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_pending <= 1'b0;
    end else begin
      bank_pending <= adapt_ffe_swap & ~ctl_load;
    end
  end

  // Taps for the block at s1
  taps_t taps_s1;

  assign taps_s1 = place_taps(ctl_load ? csr_lane_cfg.ffe.tap : bank_active, ctl_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_csr_taps <= place_taps(HRX_CFG_DEFAULT.ffe.tap, CtlDefault);
    end else begin
      ffe_csr_taps <= taps_s1;
    end
  end

  // Sample history
  hrx_sample_t [History-1:0] history;
  hrx_sample_t [SYMBOLS+History-1:0] stream_s1;

  assign stream_s1 = {tiadc_ffe_sample_s1, history};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else begin
      history <= stream_s1[SYMBOLS+History-1:SYMBOLS];
    end
  end

  // Output slices
  for (genvar n = 0; n < SYMBOLS; n++) begin : g_slice
    hrx_sample_t [HRX_FFE_TAPS-1:0] window_s1;

    for (genvar j = 0; j < HRX_FFE_TAPS; j++) begin : g_tap
      assign window_s1[j] = stream_s1[n+History-j];
    end

    hrx_ffe_slice u_slice (
        .clk(clk),
        .rst_n(rst_n),
        .ffe_slice_window_s1(window_s1),
        .ffe_slice_tap_s1(taps_s1),
        .slice_ffe_y_s3(ffe_mlse_y_s3[n])
    );
  end

  // Sideband, with the marker following symbol 0
  logic marker_prev;
  hrx_side_t side_s2;
  hrx_side_t side_next_s1;

  always_comb begin
    side_next_s1 = tiadc_ffe_side_s1;
    if (ctl_s1.main_pos != '0) begin
      side_next_s1.marker = marker_prev;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_prev <= 1'b0;
      side_s2 <= '0;
      ffe_mlse_side_s3 <= '0;
    end else begin
      marker_prev <= tiadc_ffe_side_s1.marker;
      side_s2 <= side_next_s1;
      ffe_mlse_side_s3 <= side_s2;
    end
  end

endmodule
