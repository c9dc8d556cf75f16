// Synchronizer testbench

module tb_sync2;

  localparam string TEST = "sync2";
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int SAMPLES = 3000;
  localparam int WIDE = 40;

  logic clk;
  logic rst_n;
  logic single_d;
  logic [4:0] gray_d;
  logic [WIDE-1:0] wide_d;
  wire single_q;
  wire [4:0] gray_q;
  wire [WIDE-1:0] wide_q;

  logic single_history[3];
  logic [4:0] gray_history[3];
  logic [WIDE-1:0] wide_history[3];
  int checks;
  int unsigned seed;
  string name;

  // Reset values of one, five and forty bits
  gbf_sync2 #(
      .WIDTH(1),
      .RESET_VALUE(1)
  ) u_single (
      .clk(clk),
      .rst_n(rst_n),
      .d(single_d),
      .q(single_q)
  );

  gbf_sync2 #(
      .WIDTH(5),
      .RESET_VALUE(5'h15)
  ) u_gray (
      .clk(clk),
      .rst_n(rst_n),
      .d(gray_d),
      .q(gray_q)
  );

  gbf_sync2 #(
      .WIDTH(WIDE),
      .RESET_VALUE({WIDE{1'b1}})
  ) u_wide (
      .clk(clk),
      .rst_n(rst_n),
      .d(wide_d),
      .q(wide_q)
  );

  task automatic fail(input string message);
    $display("FAIL %s: %s", name, message);
    $fatal(1, "%s", message);
  endtask

  // Expect the reset values now
  task automatic check_reset();
    if (single_q !== 1'b1 || gray_q !== 5'h15 || wide_q !== {WIDE{1'b1}})
      fail($sformatf("reset values %b %h %h", single_q, gray_q, wide_q));
    for (int i = 0; i < 3; i++) begin
      single_history[i] = 1'b1;
      gray_history[i]   = 5'h15;
      wide_history[i]   = {WIDE{1'b1}};
    end
  endtask

  // Check the value sampled two clocks earlier
  task automatic sample_clock();
    @(posedge clk);
    if (rst_n) begin
      checks++;
      if (single_q !== single_history[1] || gray_q !== gray_history[1] ||
          wide_q !== wide_history[1])
        fail($sformatf(
             "q %b %h %h, expected %b %h %h",
             single_q,
             gray_q,
             wide_q,
             single_history[1],
             gray_history[1],
             wide_history[1]
             ));
    end
    single_history[1] = single_history[0];
    gray_history[1]   = gray_history[0];
    wide_history[1]   = wide_history[0];
    single_history[0] = rst_n ? single_d : 1'b1;
    gray_history[0]   = rst_n ? gray_d : 5'h15;
    wide_history[0]   = rst_n ? wide_d : {WIDE{1'b1}};
  endtask

  initial begin
    clk = 1'b0;
    forever #1562ps clk = ~clk;
  end

  // Change the inputs at odd times, away from the clock edges
  initial begin
    automatic logic [4:0] count = '0;
    single_d = 1'b0;
    gray_d   = '0;
    wide_d   = '0;
    #1001ps;
    forever begin
      single_d = 1'($urandom_range(1, 0));
      count = count + 1;
      gray_d = count ^ (count >> 1);
      wide_d = {8'($urandom), $urandom};
      repeat ($urandom_range(30, 5)) #100ps;
    end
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
    checks = 0;
    rst_n  = 1'b0;
    @(posedge clk);
    #1ps;
    check_reset();
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    for (int phase = 0; phase < 3; phase++) begin
      repeat (SAMPLES / 3) sample_clock();

      // Reset between edges, then release on an edge
      repeat ($urandom_range(1400, 100)) #1ps;
      rst_n = 1'b0;
      #1ps;
      check_reset();
      $display("[%s] reset %0d held the reset values", name, phase);
      repeat (2) sample_clock();
      rst_n <= 1'b1;
    end
    repeat (8) sample_clock();

    $display("[%s] %0d samples checked", name, checks);
    $display("PASS %s", name);
    $finish;
  end

endmodule
