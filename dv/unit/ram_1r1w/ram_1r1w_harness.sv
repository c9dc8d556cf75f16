// Two-port RAM harness

module ram_1r1w_harness #(
    parameter int WIDTH = 24,
    parameter int DEPTH = 512,
    parameter string TEST = "ram_1r1w",
    parameter int CYCLES = 4000
) (
    input clk,
    input start,
    output logic done
);

  localparam int AW = $clog2(DEPTH);

  logic wr_en;
  logic [AW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [AW-1:0] rd_addr;
  wire [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] model[DEPTH];
  bit known[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int reads;
  int writes;
  int collisions;
  int checks;
  int hot_base;
  logic [AW-1:0] last_wr_addr;
  int unsigned seed;

  gbf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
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

  function automatic int hot_addr();
    return (hot_base + $urandom_range(7)) % DEPTH;
  endfunction

  // Check the output, apply the sampled operations to the model, drive the next
  task automatic step(input bit next_wr_en, input logic [AW-1:0] next_wr_addr, input bit next_rd_en,
                      input logic [AW-1:0] next_rd_addr);
    @(posedge clk);
    if (expected_known) begin
      checks++;
      if (rd_data !== expected)
        fail($sformatf("W%0d D%0d: read data %h, expected %h", WIDTH, DEPTH, rd_data, expected));
    end

    // The read sees the old word on a same-address collision
    if (rd_en) begin
      expected = model[rd_addr];
      expected_known = known[rd_addr];
      reads++;
      if (wr_en && wr_addr == rd_addr) begin
        collisions++;
`ifdef GBF_ASAP7_MACROS
        expected_known = 1'b0;
`endif
      end
    end
    if (wr_en) begin
      model[wr_addr] = wr_data;
      known[wr_addr] = 1'b1;
      writes++;
    end

    wr_en   <= next_wr_en;
    wr_addr <= next_wr_addr;
    wr_data <= random_word();
    rd_en   <= next_rd_en;
    rd_addr <= next_rd_addr;
    last_wr_addr = next_wr_addr;
  endtask

  initial begin
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    rd_en = 1'b0;
    rd_addr = '0;
    done = 1'b0;
    expected_known = 1'b0;
    reads = 0;
    writes = 0;
    collisions = 0;
    checks = 0;
    hot_base = 0;
    last_wr_addr = '0;
    foreach (known[i]) known[i] = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed + WIDTH * 4096 + DEPTH);
    wait (start);

    // Fill every word while reading the one written before
    for (int a = 0; a < DEPTH; a++) step(1'b1, AW'(a), a > 0, AW'((a + DEPTH - 1) % DEPTH));
    step(1'b0, '0, 1'b1, AW'(DEPTH - 1));

    // Random traffic with same-address and back-to-back collisions
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      automatic int kind = $urandom_range(99);
      automatic logic [AW-1:0] write_addr;
      automatic logic [AW-1:0] read_addr;
      if (cycle % 64 == 0) hot_base = $urandom_range(DEPTH - 1);
      write_addr = AW'(($urandom_range(1, 0) != 0) ? hot_addr() : $urandom_range(DEPTH - 1));
      if (kind < 25) read_addr = write_addr;
      else if (kind < 45) read_addr = last_wr_addr;
      else if (kind < 75) read_addr = AW'(hot_addr());
      else read_addr = AW'($urandom_range(DEPTH - 1));
      step($urandom_range(99) < 60, write_addr, $urandom_range(99) < 70, read_addr);
    end
    step(1'b0, '0, 1'b0, '0);
    step(1'b0, '0, 1'b0, '0);

    $display("[%s] W%0d D%0d: %0d writes, %0d reads, %0d collisions, %0d checks", TEST, WIDTH,
             DEPTH, writes, reads, collisions, checks);
    done = 1'b1;
  end

endmodule
