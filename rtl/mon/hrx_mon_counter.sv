// Saturating live counter with a snapshot register.
// The increment goes into the low bits, and each byte of the high bits steps
// by one on a carry made from the registered all-ones flags of the bytes
// below it, so no carry ripples through the whole count in one cycle.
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

  localparam int HIGH_W = WIDTH - INC_W;
  localparam int BYTE_W = 8;
  localparam int BYTES = (HIGH_W + BYTE_W - 1) / BYTE_W;

  if (HIGH_W < 1) begin : g_width_check
    $error("the counter must be wider than its increment");
  end

  logic [  INC_W:0] low_total;
  logic [BYTES-1:0] byte_carry;
  logic [BYTES-1:0] byte_full_q;
  logic [BYTES-1:0] byte_full_next;
  logic             saturate;
  logic             live_en;
  logic [WIDTH-1:0] live_sum;
  logic [WIDTH-1:0] live_next;

  // A clear keeps this edge's increment, so a clear with a snapshot loses no block.
  assign low_total = {1'b0, clear ? INC_W'(0) : live[INC_W-1:0]} + {1'b0, increment};

  // Byte carries, and the carry out of the top byte saturates
  always_comb begin
    logic carry;
    carry = low_total[INC_W];
    for (int j = 0; j < BYTES; j++) begin
      byte_carry[j] = carry;
      carry = carry && byte_full_q[j];
    end
    saturate = carry;
  end

  assign live_sum[INC_W-1:0] = low_total[INC_W-1:0];

  for (genvar j = 0; j < BYTES; j++) begin : g_byte
    localparam int LSB = INC_W + j * BYTE_W;
    localparam int BITS = (WIDTH - LSB < BYTE_W) ? WIDTH - LSB : BYTE_W;

    assign live_sum[LSB+:BITS] = clear ? '0 : live[LSB+:BITS] + BITS'(byte_carry[j]);
    assign byte_full_next[j]   = live_en ? &live_next[LSB+:BITS] : &live[LSB+:BITS];
  end

  assign live_en   = clear || increment != '0;
  assign live_next = saturate ? '1 : live_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else if (live_en) begin
      live <= live_next;
    end
  end

  // The flags load every cycle rather than with the count, so they agree with
  // the count after one cycle from any state and an induction proof holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_full_q <= '0;
    end else begin
      byte_full_q <= byte_full_next;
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
