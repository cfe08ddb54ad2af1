// Single-port RAM with one read or write per cycle and read data one cycle later.
// With HRX_RAM_MACRO defined, the 256 x 32 array is the PDK's one-port macro
// and every other shape stays a behavioural array. Read data is defined only
// in the cycle after a read, as the macro gives it, so the behavioural array
// drives unknown data after a write or an idle cycle rather than holding.
// The array has no reset, so its contents start unknown.
module hrx_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input logic clk,
    input logic enable,
    input logic write,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [WIDTH-1:0] write_data,
    output logic [WIDTH-1:0] read_data
);

`ifdef HRX_RAM_MACRO
  localparam int MacroDepth = 256;
  localparam int MacroWidth = 32;
  localparam bit UseMacro = (DEPTH == MacroDepth) && (WIDTH == MacroWidth);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    fakeram7_256x32 u_macro (
        .rd_out(read_data),
        .addr_in(addr),
        .we_in(write),
        .wd_in(write_data),
        .clk(clk),
        .ce_in(enable)
    );
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        mem[addr] <= write_data;
      end
    end

    // Unknown read data outside the cycle after a read
    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_data <= mem[addr];
      end else begin
        read_data <= 'x;
      end
    end
  end

endmodule
