// Two-stage registered sum of unsigned per-symbol values, groups of 16 first
module hrx_mon_sum_tree #(
    parameter int COUNT = 144,
    parameter int IN_W  = 1,
    parameter int OUT_W = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [COUNT-1:0][IN_W-1:0] value,
    output logic [OUT_W-1:0]           sum
);

  localparam int GROUP = 16;
  localparam int GROUPS = (COUNT + GROUP - 1) / GROUP;
  localparam int GROUP_W = IN_W + $clog2(GROUP + 1);

  logic [GROUPS-1:0][GROUP_W-1:0] group_sum;
  logic [GROUPS-1:0][GROUP_W-1:0] group_sum_q;
  logic [OUT_W-1:0] total;

  // Group sums
  always_comb begin
    group_sum = '0;
    for (int i = 0; i < COUNT; i++) begin
      group_sum[i/GROUP] = group_sum[i/GROUP] + GROUP_W'(value[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_sum_q <= '0;
    end else begin
      group_sum_q <= group_sum;
    end
  end

  // Block sum
  always_comb begin
    total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total = total + OUT_W'(group_sum_q[g]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum <= '0;
    end else begin
      sum <= total;
    end
  end

endmodule
