// Memory writer testbench helpers

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Stop at the first failure, after the testbench prints its own state
  task automatic fail(string reason);
    if (!failed) begin
      failed = 1;
      show_state();
      $display("FAIL %s: %s", test_name, reason);
      $fatal(1, "FAIL %s: %s", test_name, reason);
    end
  endtask

  // Clock and watchdog
  int watchdog = WATCHDOG;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) fail($sformatf("watchdog at cycle %0d", cycle));
  end

  initial void'($value$plusargs("watchdog=%d", watchdog));

  // Print the clocks run, from which the mutant runner sets +watchdog
  final $display("watchdog count %0d of %0d", cycle, watchdog);
