// Reset controller for one domain.
// A request on req_rst_n is synchronized both ways and the domain's reset is
// then driven from a flop, so assertion and release are timed paths. rst_req
// rises one cycle before rst_n_out falls, which lets the other domain stop
// loading anything from this one first. arst_n clears at once and is meant
// for the case where every reset pin is low.
module hrx_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic arst_n,
    input  logic req_rst_n,
    output logic rst_req,
    output logic rst_n_out
);

  logic req_sync;
  logic rst_q;

  hrx_sync #(
      .STAGES(STAGES),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk(clk),
      .rst_n(arst_n),
      .async_in(req_rst_n),
      .sync_out(req_sync)
  );

  always_ff @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      rst_q <= 1'b0;
    end else begin
      rst_q <= req_sync;
    end
  end

  assign rst_req   = ~req_sync | ~rst_q;
  assign rst_n_out = rst_q;

endmodule
