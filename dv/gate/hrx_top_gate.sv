// The synthesized netlist behind the RTL top's name and parameters
// The build passes the netlist's own size as the HRX_GATE_* defines.
module hrx_top
  import hrx_pkg::*;
#(
    parameter int SYMBOLS = 16,
    parameter int ADC_SLICES = 16,
    parameter int MLSE_BLOCK = 8,
    parameter int ACS_PER_STAGE = 1
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic test_mode,
    input hrx_sample_t [SYMBOLS-1:0] adc_sample,
    input logic adc_valid,
    input logic sigdet_async,
    output hrx_pi_t pi_code,
    output logic adc_rate,
    output hrx_trim_code_t [ADC_SLICES-1:0] trim_offset,
    output hrx_trim_code_t [ADC_SLICES-1:0] trim_gain,
    output hrx_trim_code_t [ADC_SLICES-1:0] trim_skew,
    output logic [2*SYMBOLS-1:0] pcs_data,
    output logic [SYMBOLS-1:0] pcs_lowconf,
    output logic pcs_marker,
    output logic pcs_valid,
    input logic [HRX_APB_AW-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [HRX_APB_DW-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [HRX_APB_DW-1:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq
);

  // The netlist holds one build only
  initial begin
    if (SYMBOLS != `HRX_GATE_SYMBOLS || ADC_SLICES != `HRX_GATE_ADC_SLICES ||
        MLSE_BLOCK != `HRX_GATE_MLSE_BLOCK || ACS_PER_STAGE != `HRX_GATE_ACS_PER_STAGE) begin
      $fatal(1, "hrx_top_gate: netlist is the %0d/%0d/%0d/%0d build, got %0d/%0d/%0d/%0d",
             `HRX_GATE_SYMBOLS, `HRX_GATE_ADC_SLICES, `HRX_GATE_MLSE_BLOCK,
             `HRX_GATE_ACS_PER_STAGE, SYMBOLS, ADC_SLICES, MLSE_BLOCK, ACS_PER_STAGE);
    end
  end

  hrx_top_netlist u_netlist (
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

endmodule
