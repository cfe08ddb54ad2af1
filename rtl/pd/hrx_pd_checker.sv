// Bound assertions of the phase detector
module hrx_pd_checker
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 144
) (
    input logic clk,
    input logic rst_n,
    input hrx_side_t mlse_pd_side_s4,
    input logic [15:0] pd_mask_s4,
    input hrx_pd_cs_t pd_lf_cs_s5
);

  localparam int TERM_MAX = 6;

  logic signed [HRX_PD_W-1:0] total;
  logic [HRX_PD_CNT_W-1:0] count;
  logic [HRX_PD_W-1:0] total_size;
  logic total_fits;
  logic side_follows;
  hrx_side_t past_side;
  logic past_valid;

  assign total = pd_lf_cs_s5.term_sum + pd_lf_cs_s5.term_carry;
  assign count = pd_lf_cs_s5.count_sum + pd_lf_cs_s5.count_carry;
  assign total_size = total < 0 ? -total : total;
  assign total_fits = !total[0] && total_size <= HRX_PD_W'(TERM_MAX * count);
  assign side_follows = !past_valid || pd_lf_cs_s5.side == past_side;

  // Last cycle's sideband
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
      past_side  <= '0;
    end else begin
      past_valid <= 1'b1;
      past_side  <= mlse_pd_side_s4;
    end
  end

  // Sideband moves with the block
  a_side_follows :
  assert property (@(posedge clk) disable iff (!rst_n) side_follows)
  else $error("pd: sideband did not follow its block");

  // Invalid blocks carry nothing
  a_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pd_lf_cs_s5.side.valid |-> total == '0 && count == '0)
  else $error("pd: invalid block with terms, total %0d count %0d", total, count);

  // Empty mask keeps nothing
  a_mask_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pd_mask_s4 == '0 |=> count == '0)
  else $error("pd: count %0d with an empty mask", count);

  // Sum and count bounds
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= HRX_PD_CNT_W'(SYMBOLS))
  else $error("pd: count %0d over %0d symbols", count, SYMBOLS);

  a_total_bound :
  assert property (@(posedge clk) disable iff (!rst_n) total_fits)
  else $error("pd: total %0d does not fit %0d kept terms", total, count);

endmodule

bind hrx_pd hrx_pd_checker #(
    .SYMBOLS(SYMBOLS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mlse_pd_side_s4(mlse_pd_side_s4),
    .pd_mask_s4(pd_mask_s4),
    .pd_lf_cs_s5(pd_lf_cs_s5)
);
