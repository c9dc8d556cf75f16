// One-port RAM testbench

module tb_ram_1p;

`ifdef GBF_ASAP7_MACROS
  localparam string TEST = "ram_1p_macro";
`else
  localparam string TEST = "ram_1p";
`endif
  localparam int WATCHDOG_CYCLES = 40000;

  logic clk;
  logic start;
  wire [3:0] done;
  int unsigned seed;
  string name;

  // Exact macro, tiled macros, uneven depth and a flop array
  ram_1p_harness #(
      .WIDTH(32),
      .DEPTH(256),
      .TEST (TEST)
  ) u_exact (
      .clk  (clk),
      .start(start),
      .done (done[0])
  );

  ram_1p_harness #(
      .WIDTH(22),
      .DEPTH(1024),
      .TEST (TEST)
  ) u_tiled (
      .clk  (clk),
      .start(start),
      .done (done[1])
  );

  ram_1p_harness #(
      .WIDTH(40),
      .DEPTH(600),
      .TEST (TEST)
  ) u_uneven (
      .clk  (clk),
      .start(start),
      .done (done[2])
  );

  ram_1p_harness #(
      .WIDTH(16),
      .DEPTH(64),
      .TEST (TEST)
  ) u_flops (
      .clk  (clk),
      .start(start),
      .done (done[3])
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
