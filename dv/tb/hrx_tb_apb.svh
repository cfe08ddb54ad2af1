// APB4 requester tasks of the top-level testbench

int apb_waits;
int apb_wait_limit = 64;
// irq in the first access cycle, and every full-word write that completed
// without PSLVERR
logic apb_irq_first;
logic [31:0] apb_written[int];
// Cycle of the last COMMIT write that completed
longint apb_commit_cycle = -1;

// One transfer. With at_edge set the caller is already at a falling edge and
// the setup phase starts in this cycle.
task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata, output bit error,
                            input bit at_edge = 1'b0);
  int waits;
  if (!at_edge) @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  pwdata = write ? data : 32'h0;
  pstrb = write ? strobe : 4'h0;
  pprot = 3'b000;

  @(negedge clk);
  penable = 1'b1;
  waits   = 0;
  forever begin
    #(ClockHalf / 2.0);
    if (waits == 0) apb_irq_first = irq;
    if (pready === 1'b1) break;
    @(negedge clk);
    waits++;
    if (waits > apb_wait_limit) begin
      check(1'b0, "apb", $sformatf("no pready within %0d cycles at 0x%03h", waits, addr));
      break;
    end
  end
  rdata = prdata;
  error = pslverr === 1'b1;
  apb_waits = waits;
  apb_done_cycle = cycle;
  if (write && !error && strobe == 4'hF) apb_written[int'(addr)] = data;
  if (write && !error && addr == AddrCommit) apb_commit_cycle = cycle;

  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
  logic [31:0] ignore;
  bit error;
  apb_transfer(1'b1, addr, data, 4'hF, ignore, error);
  if (error) check(1'b0, "apb", $sformatf("write 0x%08h to 0x%03h returned PSLVERR", data, addr));
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
  bit error;
  apb_transfer(1'b0, addr, 32'h0, 4'h0, data, error);
  if (error) check(1'b0, "apb", $sformatf("read of 0x%03h returned PSLVERR", addr));
endtask

task automatic apb_read_ui_count(output longint count);
  logic [31:0] low;
  logic [31:0] high;
  apb_read(AddrUiCountLo, low);
  apb_read(AddrUiCountHi, high);
  count = longint'({high, low});
endtask
