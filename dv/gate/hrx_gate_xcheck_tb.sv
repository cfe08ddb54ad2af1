// Reset check of the synthesized top from unknown flop and latch values
`timescale 1ns / 1ps

module hrx_gate_xcheck_tb #(
    parameter int Symbols   = 16,
    parameter int AdcSlices = 16
);

  localparam int ClockHalf = 5;
  localparam int ResetCycles = 6;
  localparam int RunCycles = 400;

  // Checks start on this rising edge after both reset pins rise. The lane
  // leaves reset on edge 3, but with both pins low every reset flop was
  // cleared at once, so we expect the control outputs known from edge 1.
  localparam int CheckFrom = 1;

  logic clk;
  logic rst_n;
  logic presetn;
  logic test_mode;
  logic [7*Symbols-1:0] adc_sample;
  logic adc_valid;
  logic sigdet_async;
  wire [6:0] pi_code;
  wire adc_rate;
  wire [6*AdcSlices-1:0] trim_offset;
  wire [6*AdcSlices-1:0] trim_gain;
  wire [6*AdcSlices-1:0] trim_skew;
  wire [2*Symbols-1:0] pcs_data;
  wire [Symbols-1:0] pcs_lowconf;
  wire pcs_marker;
  wire pcs_valid;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  hrx_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .presetn(presetn),
      .test_mode(test_mode),
      .adc_sample(adc_sample),
      .adc_valid(adc_valid),
      .sigdet_async(sigdet_async),
      .pi_code(pi_code),
      .adc_rate(adc_rate),
      .trim_offset(trim_offset),
      .trim_gain(trim_gain),
      .trim_skew(trim_skew),
      .pcs_data(pcs_data),
      .pcs_lowconf(pcs_lowconf),
      .pcs_marker(pcs_marker),
      .pcs_valid(pcs_valid),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  initial clk = 1'b0;
  always #(ClockHalf) clk = ~clk;

  // Edge count from the release of both resets
  integer edge_count;
  logic released;
  initial begin
    edge_count = 0;
    released = 1'b0;
  end
  always @(posedge clk) if (released) edge_count <= edge_count + 1;

  // ADC blocks
  // Four PAM4 levels near +-16 and +-48 with a little noise, from a 31-bit
  // LFSR, so the loops see data that looks like a lane but stays known.
  logic [30:0] lfsr;
  integer symbol;
  logic [6:0] level;
  initial lfsr = 31'h2468_ACE1;
  always @(negedge clk) begin
    for (symbol = 0; symbol < Symbols; symbol = symbol + 1) begin
      lfsr = {lfsr[29:0], lfsr[30] ^ lfsr[27]};
      lfsr = {lfsr[29:0], lfsr[30] ^ lfsr[27]};
      lfsr = {lfsr[29:0], lfsr[30] ^ lfsr[27]};
      case (lfsr[1:0])
        2'd0: level = -7'sd48;
        2'd1: level = -7'sd16;
        2'd2: level = 7'sd16;
        default: level = 7'sd48;
      endcase
      adc_sample[7*symbol+:7] = level + {{5{lfsr[2]}}, lfsr[2], 1'b1};
    end
  end

  // Control outputs, every bit known
  integer x_samples;
  integer x_first_cycle;
  integer checked_cycles;
  integer data_faults;
  initial begin
    x_samples = 0;
    x_first_cycle = -1;
    checked_cycles = 0;
    data_faults = 0;
  end

  task automatic check_known(input string name, input integer value_x);
    if (value_x) begin
      x_samples = x_samples + 1;
      if (x_first_cycle < 0) x_first_cycle = edge_count;
      if (x_samples <= 20) $display("XCHECK cycle %0d: %s has an unknown bit", edge_count, name);
    end
  endtask

  always @(negedge clk) begin
    if (released && edge_count >= CheckFrom) begin
      checked_cycles = checked_cycles + 1;
      check_known("pi_code", ^pi_code === 1'bx);
      check_known("adc_rate", ^adc_rate === 1'bx);
      check_known("trim_offset", ^trim_offset === 1'bx);
      check_known("trim_gain", ^trim_gain === 1'bx);
      check_known("trim_skew", ^trim_skew === 1'bx);
      check_known("pcs_valid", ^pcs_valid === 1'bx);
      check_known("pcs_marker", ^pcs_marker === 1'bx);
      check_known("irq", ^irq === 1'bx);
      check_known("pready", ^pready === 1'bx);
      check_known("pslverr", ^pslverr === 1'bx);

      // PCS data is zero while pcs_valid is low
      if (pcs_valid === 1'b0 && ({pcs_data, pcs_lowconf} !== '0)) begin
        data_faults = data_faults + 1;
        if (data_faults <= 20)
          $display("XCHECK cycle %0d: pcs_data or pcs_lowconf not zero with pcs_valid low",
                   edge_count);
      end
    end
  end

  // APB transfers
  integer apb_errors;
  initial apb_errors = 0;

  task automatic apb_transfer(input logic write, input logic [11:0] address,
                              input logic [31:0] data, output logic [31:0] read_data,
                              output logic error);
    integer wait_cycles;
    @(negedge clk);
    paddr = address;
    pwrite = write;
    pwdata = data;
    pstrb = 4'hF;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 0;
    @(posedge clk);
    while (pready !== 1'b1 && wait_cycles < 16) begin
      wait_cycles = wait_cycles + 1;
      @(posedge clk);
    end
    read_data = prdata;
    error = pslverr;
    if (pready !== 1'b1) begin
      apb_errors = apb_errors + 1;
      $display("XCHECK cycle %0d: APB transfer to 0x%03h did not complete", edge_count, address);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_expect(input logic write, input logic [11:0] address,
                            input logic [31:0] data, input logic error_expected);
    logic [31:0] read_data;
    logic error;
    apb_transfer(write, address, data, read_data, error);
    if (error !== error_expected) begin
      apb_errors = apb_errors + 1;
      $display("XCHECK cycle %0d: APB %s 0x%03h gave pslverr %b, expected %b", edge_count,
               write ? "write" : "read", address, error, error_expected);
    end
    if (!write && address == 12'h000 && read_data !== 32'h4852_5801) begin
      apb_errors = apb_errors + 1;
      $display("XCHECK cycle %0d: ID reads 0x%08h", edge_count, read_data);
    end
  endtask

  // Reset from unknown state, then traffic
  integer cycle_index;
  initial begin
    rst_n = 1'b0;
    presetn = 1'b0;
    test_mode = 1'b0;
    adc_valid = 1'b1;
    sigdet_async = 1'b1;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    adc_sample = '0;

    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    presetn = 1'b1;
    released = 1'b1;

    // Let the lane leave reset before any lane-side access
    repeat (8) @(negedge clk);
    apb_expect(1'b0, 12'h000, 32'h0, 1'b0);
    apb_expect(1'b0, 12'h00C, 32'h0, 1'b0);
    apb_expect(1'b1, 12'h014, 32'h0000_007F, 1'b0);
    apb_expect(1'b1, 12'h018, 32'h0000_0001, 1'b0);
    apb_expect(1'b0, 12'h228, 32'h0, 1'b0);
    apb_expect(1'b0, 12'h0FC, 32'h0, 1'b1);
    apb_expect(1'b0, 12'h608, 32'h0, 1'b1);
    apb_expect(1'b1, 12'h008, 32'h0000_0001, 1'b0);
    if (irq !== 1'b1) begin
      apb_errors = apb_errors + 1;
      $display("XCHECK cycle %0d: irq is %b after IRQ_SET with the bit enabled", edge_count, irq);
    end

    while (edge_count < RunCycles) @(negedge clk);

    $display("RESULT xcheck cycles=%0d checked_from=%0d checked=%0d x_samples=%0d first_x=%0d data_faults=%0d apb_errors=%0d",
             edge_count, CheckFrom, checked_cycles, x_samples, x_first_cycle, data_faults,
             apb_errors);
    if (checked_cycles > 0 && x_samples == 0 && data_faults == 0 && apb_errors == 0)
      $display("PASS xcheck");
    else $display("FAIL xcheck");
    $finish;
  end

endmodule
