// Smallest of four modulo path-metric values, lowest index on ties
module hrx_mlse_argmin
  import hrx_pkg::*;
(
    input  logic [HRX_STATES-1:0][HRX_PM_W-1:0] value,
    input  logic                                nrz,
    output logic [ HRX_SYM_W-1:0]               index,
    output logic [  HRX_PM_W-1:0]               minimum
);

  // Modulo order: a is below b when bit 7 of (a - b) mod 256 is set
  function automatic logic below(input logic [HRX_PM_W-1:0] a, input logic [HRX_PM_W-1:0] b);
    logic [HRX_PM_W-1:0] difference;
    difference = a - b;
    return difference[HRX_PM_W-1];
  endfunction

  logic below_1_0;
  logic below_3_2;
  logic below_2_0;
  logic below_3_0;
  logic below_2_1;
  logic below_3_1;
  logic low_pick;
  logic high_pick;
  logic high_wins;

  // All six pair compares in parallel, so the final round is a select
  assign below_1_0 = below(value[1], value[0]);
  assign below_3_2 = below(value[3], value[2]);
  assign below_2_0 = below(value[2], value[0]);
  assign below_3_0 = below(value[3], value[0]);
  assign below_2_1 = below(value[2], value[1]);
  assign below_3_1 = below(value[3], value[1]);

  // First round, states 1 and 2 sit out in nrz_26g
  assign low_pick  = below_1_0 & ~nrz;
  assign high_pick = below_3_2 | nrz;

  // Final round
  always_comb begin
    case ({
      high_pick, low_pick
    })
      2'b00:   high_wins = below_2_0;
      2'b01:   high_wins = below_2_1;
      2'b10:   high_wins = below_3_0;
      default: high_wins = below_3_1;
    endcase
  end

  assign index   = high_wins ? {1'b1, high_pick} : {1'b0, low_pick};
  assign minimum = value[index];

endmodule
