// CDR_PPM readout of the loop filter.
// We average freq over windows of locked blocks, dropping the first window
// after lock rises and any window that lock leaves, and scale the mean to
// sixteenths of a ppm with saturation. The readout is registered at s8.
module hrx_lf_ppm
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         seq_ppm_lock_s6,
    input  logic signed [HRX_FREQ_W-1:0] lf_ppm_freq_s6,
    output logic signed [ HRX_PPM_W-1:0] ppm_lf_readout_s8
);

  // Block shift B, as in the frequency detector
  localparam int BLOCK_SHIFT = $clog2(144 / SYMBOLS + 1) - 1;

  // One code per block is 1e6 / (128 * SYMBOLS) ppm. The readout counts
  // sixteenths of a ppm, so it is freq * 2e6 / SYMBOLS / 2^24.
  localparam int PPM_SHIFT = 24;
  localparam int PPM_SCALE = (2000000 + SYMBOLS / 2) / SYMBOLS;
  localparam int PPM_SCALE_W = $clog2(PPM_SCALE + 1) + 1;
  localparam int PPM_PRODUCT_W = (HRX_FREQ_W + PPM_SCALE_W > PPM_SHIFT + HRX_PPM_W) ?
      HRX_FREQ_W + PPM_SCALE_W : PPM_SHIFT + HRX_PPM_W + 1;
  localparam logic signed [HRX_PPM_W-1:0] PPM_MAX = {1'b0, {(HRX_PPM_W - 1) {1'b1}}};
  localparam logic signed [HRX_PPM_W-1:0] PPM_MIN = {1'b1, {(HRX_PPM_W - 1) {1'b0}}};
  // The readout averages freq over a window of 2^(10 + B) locked blocks, about
  // 140,000 UI in either build, which holds the 0.2 UIpp of jitter in the
  // operating conditions to about 1.5 ppm
  localparam int PPM_WINDOW_SHIFT = 10 + BLOCK_SHIFT;
  localparam int PPM_SUM_W = HRX_FREQ_W + PPM_WINDOW_SHIFT;

  // Readout window
  logic lock_s6;
  logic [PPM_WINDOW_SHIFT-1:0] ppm_count_s7;
  logic [PPM_WINDOW_SHIFT-1:0] ppm_count_next_s6;
  logic signed [PPM_SUM_W-1:0] ppm_sum_s7;
  logic signed [PPM_SUM_W-1:0] ppm_sum_next_s6;
  logic signed [PPM_SUM_W-1:0] ppm_total_s6;
  logic signed [HRX_FREQ_W-1:0] ppm_mean_s7;
  logic ppm_window_end_s6;
  logic ppm_mean_en_s6;
  logic ppm_averaged_s7;
  logic ppm_settled_s7;
  logic ppm_settled_en_s6;

  assign lock_s6 = seq_ppm_lock_s6;
  assign ppm_total_s6 = ppm_sum_s7 + PPM_SUM_W'(lf_ppm_freq_s6);
  assign ppm_window_end_s6 = lock_s6 && ppm_count_s7 == {PPM_WINDOW_SHIFT{1'b1}};

  // The first window after lock rises is dropped, because the lock point
  // and the integrator are still settling then. In nrz_26g at 16 symbols its
  // mean was up to 2.1 ppm off where the next one was within 0.44 ppm.
  assign ppm_settled_en_s6 = !lock_s6 || ppm_window_end_s6;
  assign ppm_mean_en_s6 = ppm_window_end_s6 && ppm_settled_s7;

  // A window that lock leaves is dropped
  assign ppm_count_next_s6 = lock_s6 ? ppm_count_s7 + 1'b1 : '0;
  assign ppm_sum_next_s6 = (lock_s6 && !ppm_window_end_s6) ? ppm_total_s6 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ppm_count_s7 <= '0;
      ppm_sum_s7   <= '0;
    end else begin
      ppm_count_s7 <= ppm_count_next_s6;
      ppm_sum_s7   <= ppm_sum_next_s6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ppm_settled_s7 <= 1'b0;
    end else if (ppm_settled_en_s6) begin
      ppm_settled_s7 <= lock_s6;
    end
  end

  // The mean is floored, a bias below one LSB of freq
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ppm_mean_s7 <= '0;
      ppm_averaged_s7 <= 1'b0;
    end else if (ppm_mean_en_s6) begin
      ppm_mean_s7 <= HRX_FREQ_W'(ppm_total_s6 >>> PPM_WINDOW_SHIFT);
      ppm_averaged_s7 <= 1'b1;
    end
  end

  // Status
  // Until the first mean after reset the readout follows freq itself.
  // The fraction below the readout LSB is dropped after rounding.
  logic signed [HRX_FREQ_W-1:0] ppm_source_s7;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PPM_PRODUCT_W-1:0] ppm_product_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [PPM_PRODUCT_W-PPM_SHIFT-1:0] ppm_rounded_s7;
  logic signed [HRX_PPM_W-1:0] ppm_next_s7;
  logic signed [HRX_PPM_W-1:0] ppm_s8;

  assign ppm_source_s7 = ppm_averaged_s7 ? ppm_mean_s7 : lf_ppm_freq_s6;
  assign ppm_product_s7 = PPM_PRODUCT_W'(ppm_source_s7) * PPM_PRODUCT_W'(PPM_SCALE) +
      PPM_PRODUCT_W'(1 << (PPM_SHIFT - 1));
  assign ppm_rounded_s7 = ppm_product_s7[PPM_PRODUCT_W-1:PPM_SHIFT];

  always_comb begin
    if (ppm_rounded_s7 > (PPM_PRODUCT_W - PPM_SHIFT)'(PPM_MAX)) begin
      ppm_next_s7 = PPM_MAX;
    end else if (ppm_rounded_s7 < (PPM_PRODUCT_W - PPM_SHIFT)'(PPM_MIN)) begin
      ppm_next_s7 = PPM_MIN;
    end else begin
      ppm_next_s7 = HRX_PPM_W'(ppm_rounded_s7);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ppm_s8 <= '0;
    end else begin
      ppm_s8 <= ppm_next_s7;
    end
  end

  assign ppm_lf_readout_s8 = ppm_s8;

endmodule
