// Saturating counter testbench

module tb_sat_count;

  localparam string TEST = "sat_count";
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int CYCLES = 20000;

  logic clk;
  logic rst_n;
  logic narrow_clear;
  logic [2:0] narrow_step;
  logic wide_step;
  wire [7:0] narrow_count;
  wire [11:0] wide_count;

  int narrow_model;
  int wide_model;
  int checks;
  int narrow_full;
  int wide_full;
  int unsigned seed;
  string name;

  // Eight bits by up to seven with a clear, twelve bits by one
  gbf_sat_count #(
      .WIDTH (8),
      .STEP_W(3)
  ) u_narrow (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(narrow_clear),
      .step (narrow_step),
      .count(narrow_count)
  );

  gbf_sat_count #(
      .WIDTH (12),
      .STEP_W(1)
  ) u_wide (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (wide_step),
      .count(wide_count)
  );

  task automatic fail(input string message);
    $display("FAIL %s: %s", name, message);
    $fatal(1, "%s", message);
  endtask

  task automatic check_counts();
    checks++;
    if (narrow_count !== 8'(narrow_model))
      fail($sformatf("8-bit count %0d, expected %0d", narrow_count, narrow_model));
    if (wide_count !== 12'(wide_model))
      fail($sformatf("12-bit count %0d, expected %0d", wide_count, wide_model));
  endtask

  // Drive one clock and update the models
  task automatic count_clock(input int clear_permille, input int step_percent);
    @(negedge clk);
    narrow_clear = $urandom_range(999, 0) < clear_permille;
    narrow_step  = $urandom_range(99, 0) < step_percent ? 3'($urandom) : 3'd0;
    wide_step    = $urandom_range(99, 0) < step_percent;
    @(posedge clk);
    if (narrow_clear) narrow_model = int'(narrow_step);
    else narrow_model = (narrow_model + int'(narrow_step) > 255) ? 255 : narrow_model + int'(narrow_step);
    wide_model = (wide_model + int'(wide_step) > 4095) ? 4095 : wide_model + int'(wide_step);
    if (narrow_model == 255) narrow_full++;
    if (wide_model == 4095) wide_full++;
    #1ps;
    check_counts();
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
    rst_n = 1'b0;
    narrow_clear = 1'b0;
    narrow_step = '0;
    wide_step = 1'b0;
    narrow_model = 0;
    wide_model = 0;
    repeat (3) @(posedge clk);
    #1ps;
    check_counts();
    rst_n = 1'b1;

    // Count to the top, hold there, and clear now and then
    repeat (CYCLES / 2) count_clock(0, 80);
    $display("[%s] %0d clocks at the 8-bit top, %0d at the 12-bit top", name, narrow_full,
             wide_full);
    repeat (CYCLES / 2) count_clock(20, 50);

    // Reset between edges, with the steps idle until the first driven clock
    @(negedge clk);
    narrow_clear = 1'b0;
    narrow_step = '0;
    wide_step = 1'b0;
    #700ps;
    rst_n = 1'b0;
    narrow_model = 0;
    wide_model = 0;
    #1ps;
    check_counts();
    @(negedge clk);
    rst_n = 1'b1;
    repeat (100) count_clock(10, 50);

    if (narrow_full == 0 || wide_full == 0) fail("a counter never reached its top");
    $display("[%s] %0d checks", name, checks);
    $display("PASS %s", name);
    $finish;
  end

endmodule
