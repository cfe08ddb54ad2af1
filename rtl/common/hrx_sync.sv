// Two-flop synchronizer for one asynchronous level
module hrx_sync #(
    parameter int STAGES = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic async_in,
    output logic sync_out
);

  logic [STAGES-1:0] sync_chain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_chain_q <= {STAGES{RESET_VALUE}};
    end else begin
      sync_chain_q <= {sync_chain_q[STAGES-2:0], async_in};
    end
  end

  assign sync_out = sync_chain_q[STAGES-1];

endmodule
