// Reset synchronizer testbench

module tb_rst_sync;

  localparam string TEST = "rst_sync";
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int PULSES = 200;

  logic clk;
  logic arst_n;
  wire rst_n;
  int releases;
  int unsigned seed;
  string name;

  gbf_rst_sync u_dut (
      .clk(clk),
      .arst_n(arst_n),
      .rst_n(rst_n)
  );

  task automatic fail(input string message);
    $display("FAIL %s: %s", name, message);
    $fatal(1, "%s", message);
  endtask

  // Wait an odd number of ps so that no event meets a clock edge
  task automatic wait_odd(input int low, input int high);
    repeat ($urandom_range(high, low) | 1) #1ps;
  endtask

  // Assert between edges, the output follows at once
  task automatic assert_reset();
    arst_n = 1'b0;
    #1ps;
    if (rst_n !== 1'b0) fail($sformatf("output still high at %0t", $time));
  endtask

  // The output rises on the second clock edge after the release
  task automatic expect_release();
    @(posedge clk);
    #1ps;
    if (rst_n !== 1'b0) fail($sformatf("released on the first edge at %0t", $time));
    @(posedge clk);
    #1ps;
    if (rst_n !== 1'b1) fail($sformatf("not released on the second edge at %0t", $time));
    releases++;
  endtask

  initial begin
    clk = 1'b0;
    forever #1562ps clk = ~clk;
  end

  // Stop a hung test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail($sformatf("watchdog expired after %0d cycles", WATCHDOG_CYCLES));
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = TEST;
    process::self().srandom(seed);
    $display("[%s] seed %0d", name, seed);
    releases = 0;
    arst_n   = 1'b0;
    repeat (2) @(posedge clk);
    #1ps;
    if (rst_n !== 1'b0) fail("output high during the first reset");

    for (int pulse = 0; pulse < PULSES; pulse++) begin
      automatic int kind = $urandom_range(3);

      // Release between edges, or on an edge as a synchronous source would
      if (kind == 0) begin
        @(posedge clk);
        arst_n <= 1'b1;
      end else begin
        wait_odd(1, 3000);
        arst_n = 1'b1;
      end
      if (kind == 3) begin
        // Assert again before the release completes
        @(posedge clk);
        wait_odd(1, 1500);
        assert_reset();
        wait_odd(1, 2000);
        arst_n = 1'b1;
      end
      expect_release();

      // Stay out of reset, then assert, sometimes for less than a clock
      repeat ($urandom_range(6)) @(posedge clk);
      #1ps;
      if (rst_n !== 1'b1) fail($sformatf("output dropped without a reset at %0t", $time));
      wait_odd(1, 3000);
      assert_reset();
      if ($urandom_range(1, 0) != 0) wait_odd(1, 400);
      else repeat ($urandom_range(4, 1)) @(posedge clk);
      if (pulse % 50 == 49) $display("[%s] %0d pulses", name, pulse + 1);
    end

    $display("[%s] %0d releases checked", name, releases);
    $display("PASS %s", name);
    $finish;
  end

endmodule
