// Clock, watchdog, reset and result steps shared by the unit testbenches
// The module declares WATCHDOG_CYCLES and RESET_CYCLES before the include and
// its own drive_reset_values() task.

  logic clk;
  logic rst_n;
  int passed = 0;
  int failed = 0;
  int watchdog_count = 0;
  string test_name = "";

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    watchdog_count++;
    if (watchdog_count > WATCHDOG_CYCLES) begin
      abort($sformatf("watchdog: no finish after %0d cycles%s", WATCHDOG_CYCLES,
                      test_name == "" ? "" : {" in ", test_name}));
    end
  end

  // A run that cannot go on counts one failure and ends with the totals
  task automatic abort(input string message);
    $display("FAIL %s", message);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1);
  endtask

  // Inputs are driven on the falling edge, half a cycle ahead of the flops
  task automatic tick();
    @(negedge clk);
  endtask

  // Release on a falling edge, so the next cycle is the first one out of reset
  task automatic reset_dut();
    rst_n = 1'b0;
    drive_reset_values();
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic finish_run();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  endtask
