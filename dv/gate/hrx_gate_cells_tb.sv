// Every flop and latch of the ASAP7 library on one random walk of its pins
// We run it once with the platform's cell models and once with the library
// built from Liberty, and the script compares the two logs line by line.
`timescale 1ns / 1ps

module hrx_gate_cells_tb;

  localparam int Steps = 20000;
  localparam int WarmUp = 16;

  logic clk;
  logic d;
  logic resetn;
  logic setn;
  logic scan_enable;
  logic scan_in;
  logic [22:0] outputs;

  // Flops with set and reset
  DFFASRHQNx1_ASAP7_75t_R u_dffasrhqnx1 (
      .CLK(clk), .D(d), .RESETN(resetn), .SETN(setn), .QN(outputs[0])
  );

  // Rising-edge flops
  DFFHQNx1_ASAP7_75t_R u_dffhqnx1 (.CLK(clk), .D(d), .QN(outputs[1]));
  DFFHQNx2_ASAP7_75t_R u_dffhqnx2 (.CLK(clk), .D(d), .QN(outputs[2]));
  DFFHQNx3_ASAP7_75t_R u_dffhqnx3 (.CLK(clk), .D(d), .QN(outputs[3]));
  DFFHQx4_ASAP7_75t_R u_dffhqx4 (.CLK(clk), .D(d), .Q(outputs[4]));

  // Falling-edge flops
  DFFLQNx1_ASAP7_75t_R u_dfflqnx1 (.CLK(clk), .D(d), .QN(outputs[5]));
  DFFLQNx2_ASAP7_75t_R u_dfflqnx2 (.CLK(clk), .D(d), .QN(outputs[6]));
  DFFLQNx3_ASAP7_75t_R u_dfflqnx3 (.CLK(clk), .D(d), .QN(outputs[7]));
  DFFLQx4_ASAP7_75t_R u_dfflqx4 (.CLK(clk), .D(d), .Q(outputs[8]));

  // Latches
  DHLx1_ASAP7_75t_R u_dhlx1 (.CLK(clk), .D(d), .Q(outputs[9]));
  DHLx2_ASAP7_75t_R u_dhlx2 (.CLK(clk), .D(d), .Q(outputs[10]));
  DHLx3_ASAP7_75t_R u_dhlx3 (.CLK(clk), .D(d), .Q(outputs[11]));
  DLLx1_ASAP7_75t_R u_dllx1 (.CLK(clk), .D(d), .Q(outputs[12]));
  DLLx2_ASAP7_75t_R u_dllx2 (.CLK(clk), .D(d), .Q(outputs[13]));
  DLLx3_ASAP7_75t_R u_dllx3 (.CLK(clk), .D(d), .Q(outputs[14]));

  // Scan flops
  SDFHx1_ASAP7_75t_R u_sdfhx1 (.CLK(clk), .D(d), .SE(scan_enable), .SI(scan_in), .QN(outputs[15]));
  SDFHx2_ASAP7_75t_R u_sdfhx2 (.CLK(clk), .D(d), .SE(scan_enable), .SI(scan_in), .QN(outputs[16]));
  SDFHx3_ASAP7_75t_R u_sdfhx3 (.CLK(clk), .D(d), .SE(scan_enable), .SI(scan_in), .QN(outputs[17]));
  SDFHx4_ASAP7_75t_R u_sdfhx4 (.CLK(clk), .D(d), .SE(scan_enable), .SI(scan_in), .QN(outputs[18]));
  SDFLx1_ASAP7_75t_R u_sdflx1 (.CLK(clk), .D(d), .SE(scan_enable), .SI(scan_in), .QN(outputs[19]));
  SDFLx2_ASAP7_75t_R u_sdflx2 (.CLK(clk), .D(d), .SE(scan_enable), .SI(scan_in), .QN(outputs[20]));
  SDFLx3_ASAP7_75t_R u_sdflx3 (.CLK(clk), .D(d), .SE(scan_enable), .SI(scan_in), .QN(outputs[21]));
  SDFLx4_ASAP7_75t_R u_sdflx4 (.CLK(clk), .D(d), .SE(scan_enable), .SI(scan_in), .QN(outputs[22]));

  // One pin changes per step, so no two edges race. The LFSR gives both
  // simulators the same walk.
  logic [15:0] lfsr;
  int both_low;

  initial begin
    lfsr = 16'hACE1;
    both_low = 0;
    {clk, d, resetn, setn, scan_enable, scan_in} = 6'b0_1_1_1_0_0;

    // Warm-up, so every cell holds a known value
    for (int step = 0; step < WarmUp; step++) begin
      #1 clk = ~clk;
      if (step == 7) d = 1'b0;
    end

    for (int step = 0; step < Steps; step++) begin
      lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      case (lfsr[2:0])
        3'd0, 3'd1: clk = ~clk;
        3'd2: d = ~d;
        3'd3: resetn = ~resetn;
        3'd4: setn = ~setn;
        3'd5: scan_enable = ~scan_enable;
        3'd6: scan_in = ~scan_in;
        default: d = lfsr[8];
      endcase
      #1;
      if (!resetn && !setn) both_low++;
      $display("CELLS %0d %b%b%b%b%b%b %b", step, clk, d, resetn, setn, scan_enable, scan_in,
               outputs);
    end
    $display("RESULT cells steps=%0d both_low=%0d", Steps, both_low);
    $finish;
  end

endmodule
