// Simulation model of the ASAP7 platform's 256 x 32 one-port RAM macro
// One read or write per cycle with no write mask. Read data is valid only in
// the cycle after a read, and we drive it unknown after a write or an idle
// cycle, so a netlist that relies on the output holding shows unknown values.
// An unknown enable or write pin spoils the output, and on a write also the
// addressed word, or the whole array when the address is unknown.
module fakeram7_256x32 (
    output reg [31:0] rd_out,
    input [7:0] addr_in,
    input we_in,
    input [31:0] wd_in,
    input clk,
    input ce_in
);

  reg [31:0] mem[0:255];
  integer word;

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 32'bx;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 32'bx;
      if (^addr_in === 1'bx) begin
        for (word = 0; word < 256; word = word + 1) begin
          mem[word] <= 32'bx;
        end
      end else if (ce_in === 1'b1 && we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
      end else begin
        mem[addr_in] <= 32'bx;
      end
    end
  end

endmodule
