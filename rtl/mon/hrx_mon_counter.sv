// Saturating live counter with a snapshot register
module hrx_mon_counter #(
    parameter int WIDTH = 32,
    parameter int INC_W = 16
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [INC_W-1:0] increment,
    input  logic             snapshot,
    input  logic             clear,
    output logic [WIDTH-1:0] live,
    output logic [WIDTH-1:0] held
);

  logic [WIDTH-1:0] base;
  logic [  WIDTH:0] total;

  // A clear keeps this edge's increment, so a clear with a snapshot loses no block.
  assign base  = clear ? '0 : live;
  assign total = {1'b0, base} + (WIDTH + 1)'(increment);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else if (clear || increment != '0) begin
      live <= total[WIDTH] ? '1 : total[WIDTH-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else if (snapshot) begin
      held <= live;
    end
  end

endmodule
