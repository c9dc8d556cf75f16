// Window bank testbench

module tb_ram_win;

`ifdef GBF_ASAP7_MACROS
  localparam string TEST = "ram_win_macro";
`else
  localparam string TEST = "ram_win";
`endif
  localparam int WATCHDOG_CYCLES = 40000;

  logic clk;
  logic start;
  logic misuse_start;
  logic resume;
  wire [2:0] ready;
  wire [2:0] misuse_done;
  wire [2:0] done;
  int unsigned seed;
  string name;

  // One, two and four macros
  ram_win_harness #(
      .DEPTH(256),
      .TEST (TEST)
  ) u_depth_256 (
      .clk(clk),
      .start(start),
      .ready(ready[0]),
      .misuse_start(misuse_start),
      .misuse_done(misuse_done[0]),
      .resume(resume),
      .done(done[0])
  );

  ram_win_harness #(
      .DEPTH(512),
      .TEST (TEST)
  ) u_depth_512 (
      .clk(clk),
      .start(start),
      .ready(ready[1]),
      .misuse_start(misuse_start),
      .misuse_done(misuse_done[1]),
      .resume(resume),
      .done(done[1])
  );

  ram_win_harness #(
      .DEPTH(1024),
      .TEST (TEST)
  ) u_depth_1024 (
      .clk(clk),
      .start(start),
      .ready(ready[2]),
      .misuse_start(misuse_start),
      .misuse_done(misuse_done[2]),
      .resume(resume),
      .done(done[2])
  );

  initial begin
    clk = 1'b0;
    forever #1562ps clk = ~clk;
  end

  // Stop a hung test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog expired after %0d cycles", TEST, WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = TEST;
    $display("[%s] seed %0d", name, seed);
    start = 1'b0;
    misuse_start = 1'b0;
    resume = 1'b0;
    repeat (4) @(posedge clk);
    start = 1'b1;
    wait (&ready);

    // Misuse with the checker off
    // The simulator applies $assertoff to every assertion whatever its scope
    // argument, so all harnesses make their misuse at the same time.
    $display("[%s] odd words without partners, assertions off", TEST);
    $assertoff;
    misuse_start = 1'b1;
    wait (&misuse_done);
    @(posedge clk);
    $asserton;
    resume = 1'b1;
    wait (&done);
    $display("PASS %s", name);
    $finish;
  end

endmodule
