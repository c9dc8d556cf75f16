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
  wire [2:0] done;
  int unsigned seed;
  string name;

  // One, two and four macros
  ram_win_harness #(
      .DEPTH(256),
      .TEST (TEST)
  ) u_depth_256 (
      .clk  (clk),
      .start(start),
      .done (done[0])
  );

  ram_win_harness #(
      .DEPTH(512),
      .TEST (TEST)
  ) u_depth_512 (
      .clk  (clk),
      .start(start),
      .done (done[1])
  );

  ram_win_harness #(
      .DEPTH(1024),
      .TEST (TEST)
  ) u_depth_1024 (
      .clk  (clk),
      .start(start),
      .done (done[2])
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
    repeat (4) @(posedge clk);
    start = 1'b1;
    wait (&done);
    $display("PASS %s", name);
    $finish;
  end

endmodule
