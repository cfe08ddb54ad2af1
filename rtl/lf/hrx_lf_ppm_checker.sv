// Bound assertions of the CDR_PPM readout window
module hrx_lf_ppm_checker
  import hrx_pkg::*;
#(
    parameter int PPM_WINDOW_SHIFT = 10
) (
    input logic clk,
    input logic rst_n,
    input logic lock,
    input logic signed [HRX_FREQ_W-1:0] freq_s6,
    input logic signed [HRX_FREQ_W-1:0] ppm_mean_s7,
    input logic ppm_averaged_s7
);

  logic past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // Readout window, counted apart from the design. Every full window of
  // locked cycles but the first after lock rises loads the floored mean of
  // freq, and nothing else moves it.
  localparam int WINDOW = 1 << PPM_WINDOW_SHIFT;

  longint window_sum;
  int window_count;
  logic window_done;
  logic window_settled;
  logic window_loaded;
  logic signed [HRX_FREQ_W-1:0] window_mean;

  assign window_done = lock && window_count == WINDOW - 1;

  logic signed [HRX_FREQ_W-1:0] past_ppm_mean;
  logic past_ppm_averaged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_ppm_mean <= '0;
      past_ppm_averaged <= 1'b0;
      window_sum <= 0;
      window_count <= 0;
      window_loaded <= 1'b0;
      window_settled <= 1'b0;
      window_mean <= '0;
    end else begin
      past_ppm_mean <= ppm_mean_s7;
      past_ppm_averaged <= ppm_averaged_s7;
      window_loaded <= window_done && window_settled;
      if (!lock) window_settled <= 1'b0;
      else if (window_done) window_settled <= 1'b1;
      if (!lock || window_done) begin
        window_sum   <= 0;
        window_count <= 0;
      end else begin
        window_sum   <= window_sum + longint'(freq_s6);
        window_count <= window_count + 1;
      end
      if (window_done && window_settled)
        window_mean <= HRX_FREQ_W'((window_sum + longint'(freq_s6)) >>> PPM_WINDOW_SHIFT);
    end
  end

  a_ppm_mean :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_loaded |-> ppm_averaged_s7 && ppm_mean_s7 == window_mean)
  else $error("lf: readout mean %0d against %0d over the window", ppm_mean_s7, window_mean);

  logic ppm_moved;

  assign ppm_moved = ppm_mean_s7 != past_ppm_mean || ppm_averaged_s7 != past_ppm_averaged;

  a_ppm_held :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && !window_loaded |-> !ppm_moved)
  else $error("lf: readout mean moved between window ends");

  c_ppm_window_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) window_count > 0 && !lock);

  c_ppm_window_settling :
  cover property (@(posedge clk) disable iff (!rst_n) window_done && !window_settled);

endmodule

bind hrx_lf_ppm hrx_lf_ppm_checker #(
    .PPM_WINDOW_SHIFT(PPM_WINDOW_SHIFT)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lock(lock_s6),
    .freq_s6(lf_ppm_freq_s6),
    .ppm_mean_s7(ppm_mean_s7),
    .ppm_averaged_s7(ppm_averaged_s7)
);
