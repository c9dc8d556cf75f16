// Table RAM testbench

module tb_tbl_ram;

  localparam string TEST = "tbl_ram";
  localparam int WATCHDOG_CYCLES = 40000;

  logic clk;
  logic start;
  wire [1:0] done;
  int unsigned seed;
  string name;

  // Default table and an uneven depth
  tbl_ram_harness #(
      .DATA_W(16),
      .DEPTH (512),
      .TEST  (TEST)
  ) u_default (
      .clk  (clk),
      .start(start),
      .done (done[0])
  );

  tbl_ram_harness #(
      .DATA_W(18),
      .DEPTH (100),
      .TEST  (TEST)
  ) u_uneven (
      .clk  (clk),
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
