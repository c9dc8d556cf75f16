// One-port RAM harness

module ram_1p_harness #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter string TEST = "ram_1p",
    parameter int CYCLES = 4000
) (
    input clk,
    input start,
    output logic done
);

  localparam int AW = $clog2(DEPTH);

  logic en;
  logic we;
  logic [AW-1:0] addr;
  logic [WIDTH-1:0] wr_data;
  wire [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] model[DEPTH];
  bit known[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int reads;
  int writes;
  int checks;
  int hot_base;
  int last_addr;
  int unsigned seed;

  gbf_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  task automatic fail(input string message);
    $display("FAIL %s: %s", TEST, message);
    $fatal(1, "%s", message);
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) word[i] = 1'($urandom_range(1, 0));
    return word;
  endfunction

  // Pick an address, often near the last one to make collisions
  function automatic int pick_addr();
    int choice = $urandom_range(99);
    if (choice < 25) return last_addr;
    if (choice < 60) return (hot_base + $urandom_range(7)) % DEPTH;
    return $urandom_range(DEPTH - 1);
  endfunction

  // Check the output, apply the sampled operation to the model, drive the next
  task automatic step(input bit next_en, input bit next_we, input int next_addr,
                      input logic [WIDTH-1:0] next_data);
    @(posedge clk);
    if (expected_known) begin
      checks++;
      if (rd_data !== expected)
        fail($sformatf("W%0d D%0d: read data %h, expected %h", WIDTH, DEPTH, rd_data, expected));
    end
    if (en && we) begin
      model[addr] = wr_data;
      known[addr] = 1'b1;
      writes++;
    end
    if (en && !we) begin
      expected = model[addr];
      expected_known = known[addr];
      reads++;
    end
    en <= next_en;
    we <= next_we;
    addr <= AW'(next_addr);
    wr_data <= next_data;
    last_addr = next_addr;
  endtask

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wr_data = '0;
    done = 1'b0;
    expected_known = 1'b0;
    reads = 0;
    writes = 0;
    checks = 0;
    last_addr = 0;
    hot_base = 0;
    foreach (known[i]) known[i] = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed + WIDTH * 4096 + DEPTH);
    wait (start);

    // Fill every word, then read it back
    for (int a = 0; a < DEPTH; a++) step(1'b1, 1'b1, a, random_word());
    for (int a = 0; a < DEPTH; a++) step(1'b1, 1'b0, a, random_word());

    // Random traffic around a moving hot spot
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      automatic int kind = $urandom_range(99);
      if (cycle % 64 == 0) hot_base = $urandom_range(DEPTH - 1);
      if (kind < 15) step(1'b0, 1'($urandom_range(1, 0)), pick_addr(), random_word());
      else if (kind < 55) step(1'b1, 1'b1, pick_addr(), random_word());
      else step(1'b1, 1'b0, pick_addr(), random_word());
    end
    step(1'b0, 1'b0, 0, '0);
    step(1'b0, 1'b0, 0, '0);

    $display("[%s] W%0d D%0d: %0d writes, %0d reads, %0d checks", TEST, WIDTH, DEPTH, writes,
             reads, checks);
    done = 1'b1;
  end

endmodule
