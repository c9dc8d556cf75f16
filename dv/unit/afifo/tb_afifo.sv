// Asynchronous FIFO testbench

module tb_afifo;

  localparam string TEST = "afifo";
  localparam int WATCHDOG_CYCLES = 100000;

  logic clk;
  logic start;
  wire [1:0] done;
  int unsigned seed;
  string name;

  // Default size and a four-word FIFO that is full most of the time
  afifo_harness #(
      .WIDTH (8),
      .ADDR_W(4),
      .TEST  (TEST)
  ) u_default (
      .start(start),
      .done (done[0])
  );

  afifo_harness #(
      .WIDTH (16),
      .ADDR_W(2),
      .TEST  (TEST)
  ) u_small (
      .start(start),
      .done (done[1])
  );

  initial begin
    clk = 1'b0;
    forever #1562ps clk = ~clk;
  end

  // Stop a hung test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog expired after %0d cycles", name, WATCHDOG_CYCLES);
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
