// Single-port RAM with one read or write per cycle and read data one cycle later.
// Layout maps the array onto the PDK's one-port macro. The behavioural array
// here has no reset, so its contents start unknown.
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

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        mem[addr] <= write_data;
      end else begin
        read_data <= mem[addr];
      end
    end
  end

endmodule
