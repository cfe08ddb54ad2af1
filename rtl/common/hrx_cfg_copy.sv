// Epoch-tracked copy of one configuration field group.
// The copy loads on the edge that captures a block whose epoch differs from
// the copy's own, so the block and its configuration enter the stage together.
module hrx_cfg_copy #(
    parameter type CFG_T = logic,
    parameter CFG_T RESET_VALUE = '0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic block_epoch,
    input  CFG_T cfg_active,
    output CFG_T cfg_local,
    output logic cfg_epoch,
    output logic cfg_load
);

  assign cfg_load = block_epoch != cfg_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_local <= RESET_VALUE;
      cfg_epoch <= 1'b0;
    end else if (cfg_load) begin
      cfg_local <= cfg_active;
      cfg_epoch <= block_epoch;
    end
  end

endmodule
