// Synchronous FIFO testbench

module tb_fifo;

  localparam string TEST = "fifo";
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int CYCLES = 20000;
  localparam int WIDTH = 12;
  localparam int ADDR_W = 3;
  localparam int DEPTH = 1 << ADDR_W;

  logic clk;
  logic rst_n;
  logic clear;
  logic wr_en;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  wire [WIDTH-1:0] rd_data;
  wire [ADDR_W:0] level;

  logic [WIDTH-1:0] model[$];
  int checks;
  int writes;
  int reads;
  int clears;
  int full_clocks;
  int unsigned seed;
  string name;

  gbf_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .wr_en  (wr_en),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_data(rd_data),
      .level  (level)
  );

  task automatic fail(input string message);
    $display("FAIL %s: %s", name, message);
    $fatal(1, "%s", message);
  endtask

  // Compare the level and the head with the model
  task automatic check_state();
    checks++;
    if (level !== ($bits(level))'(model.size()))
      fail($sformatf("level %0d, expected %0d", level, model.size()));
    if (model.size() != 0 && rd_data !== model[0])
      fail($sformatf("head %h, expected %h", rd_data, model[0]));
  endtask

  // Drive one clock of random traffic that respects the level
  task automatic traffic_clock(input int write_percent, input int read_percent,
                               input int clear_permille);
    @(negedge clk);
    clear   = $urandom_range(999, 0) < clear_permille;
    wr_en   = model.size() < DEPTH && $urandom_range(99, 0) < write_percent;
    wr_data = WIDTH'($urandom);
    rd_en   = model.size() != 0 && $urandom_range(99, 0) < read_percent;
    @(posedge clk);
    if (clear) begin
      model.delete();
      clears++;
    end else begin
      if (rd_en) begin
        void'(model.pop_front());
        reads++;
      end
      if (wr_en) begin
        model.push_back(wr_data);
        writes++;
      end
    end
    if (model.size() == DEPTH) full_clocks++;
    #1ps;
    check_state();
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
    rst_n   = 1'b0;
    clear   = 1'b0;
    wr_en   = 1'b0;
    wr_data = '0;
    rd_en   = 1'b0;
    repeat (3) @(posedge clk);
    #1ps;
    check_state();
    rst_n = 1'b1;

    // Fill, drain and mix with random clears
    for (int phase = 0; phase < 4; phase++) begin
      repeat (CYCLES / 16) traffic_clock(90, 20, 0);
      repeat (CYCLES / 16) traffic_clock(20, 90, 0);
      repeat (CYCLES / 8) traffic_clock(60, 60, 5);
      $display("[%s] phase %0d: %0d writes, %0d reads, %0d clears", name, phase, writes, reads,
               clears);

      // Reset between edges with words held
      @(negedge clk);
      wr_en = 1'b0;
      rd_en = 1'b0;
      clear = 1'b0;
      #700ps;
      rst_n = 1'b0;
      model.delete();
      #1ps;
      check_state();
      repeat (2) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
    end

    if (full_clocks == 0) fail("the FIFO was never full");
    if (clears == 0) fail("no clear was tried");
    $display("[%s] %0d checks, %0d clocks full", name, checks, full_clocks);
    $display("PASS %s", name);
    $finish;
  end

endmodule
