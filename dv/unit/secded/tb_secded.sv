// SECDED testbench

module tb_secded;

  localparam string TEST = "secded";
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk;
  logic start;
  wire [2:0] done;
  int unsigned seed;
  string name;

  // Window words, table words and a wide word
  secded_harness #(
      .DATA_W(18),
      .TEST  (TEST),
      .WORDS (60)
  ) u_width_18 (
      .clk  (clk),
      .start(start),
      .done (done[0])
  );

  secded_harness #(
      .DATA_W(16),
      .TEST  (TEST),
      .WORDS (60)
  ) u_width_16 (
      .clk  (clk),
      .start(start),
      .done (done[1])
  );

  secded_harness #(
      .DATA_W(137),
      .TEST(TEST),
      .WORDS(24),
      .DOUBLE_SAMPLES(400)
  ) u_width_137 (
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
