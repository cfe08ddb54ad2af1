// Latch-based clock gate, held open in test mode
module hrx_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_mode,
    output logic gated_clk
);

  logic enable_latched;

  // Transparent while clk is low, so the enable is stable through the high phase
  always_latch begin
    if (!clk) begin
      enable_latched = enable | test_mode;
    end
  end

  assign gated_clk = clk & enable_latched;

endmodule
