// Window bank harness

module ram_win_harness #(
    parameter int DEPTH = 512,
    parameter string TEST = "ram_win",
    parameter int CYCLES = 6000
) (
    input clk,
    input start,
    output logic done
);

  localparam int AW = $clog2(DEPTH);

  typedef struct {
    bit valid;
    bit known;
    int addr;
    logic [23:0] value;
  } read_t;

  logic rst_n;
  logic wr_en;
  logic [AW-1:0] wr_addr;
  logic [23:0] wr_data;
  logic rd_en;
  logic [AW-1:0] rd_addr;
  wire [23:0] rd_data;

  // Model of the words
  logic [23:0] word_model[DEPTH];
  bit known[DEPTH];
  int unpaired;
  read_t pipe[2];
  read_t visible;

  int reads;
  int writes;
  int checks;
  int lone_reads;
  int reset_writes;
  int next_sample;
  int wait_cycles;
  int last_even;
  int unsigned seed;

  gbf_ram_win #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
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

  // Apply the sampled write to the model
  function automatic void model_write(input int addr, input logic [23:0] data);
    word_model[addr] = data;
    known[addr] = 1'b1;
    unpaired = (addr % 2 == 0) ? addr : -1;
  endfunction

  // Check the output, apply the sampled operations, drive the next ones
  // Addresses are passed as int and cut to the address width.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic step(input bit next_wr_en, input int next_wr_addr, input bit next_rd_en,
                      input int next_rd_addr);
    read_t sampled;
    @(posedge clk);
    if (pipe[1].valid) visible = pipe[1];
    if (visible.known) begin
      checks++;
      if (rd_data !== visible.value)
        fail($sformatf(
             "D%0d: word %0d read as %h, expected %h", DEPTH, visible.addr, rd_data, visible.value
             ));
    end

    sampled.valid = rd_en && rst_n;
    sampled.known = known[rd_addr];
    sampled.value = word_model[rd_addr];
    sampled.addr  = int'(rd_addr);
    if (sampled.valid) begin
      reads++;
      if (int'(rd_addr) == unpaired) lone_reads++;
    end
    pipe[1] = pipe[0];
    pipe[0] = sampled;
    if (wr_en) begin
      model_write(int'(wr_addr), wr_data);
      writes++;
      if (!rst_n) reset_writes++;
    end

    wr_en   <= next_wr_en;
    wr_addr <= AW'(next_wr_addr);
    wr_data <= 24'($urandom);
    rd_en   <= next_rd_en;
    rd_addr <= AW'(next_rd_addr);
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Write in increasing order with gaps, skips and erased slots
  task automatic traffic(input int cycles, input int max_gap);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      automatic bit do_write = (wait_cycles == 0);
      automatic int write_addr = next_sample;
      automatic int read_addr;
      automatic int choice = $urandom_range(99);
      if (do_write) begin
        if (write_addr % 2 == 0) last_even = write_addr;
        next_sample = (write_addr + 1) % DEPTH;
        if (write_addr % 2 == 0 && $urandom_range(99) < 4) next_sample = (write_addr + 2) % DEPTH;
        if (write_addr % 2 == 1 && $urandom_range(99) < 3) next_sample = (write_addr + 17) % DEPTH;
        wait_cycles = $urandom_range(max_gap);
      end else begin
        wait_cycles--;
      end

      // Read around the words being written, never the row of this write
      if (choice < 30) read_addr = last_even;
      else if (choice < 50) read_addr = last_even + 1;
      else read_addr = $urandom_range(DEPTH - 1);
      if (do_write && read_addr / 2 == write_addr / 2) read_addr = (read_addr + 2) % DEPTH;
      step(do_write, write_addr, $urandom_range(99) < 80, read_addr);
    end
  endtask

  // Write and read anywhere, in any order
  task automatic scatter(input int cycles);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      automatic bit do_write = $urandom_range(99) < 50;
      automatic int write_addr = $urandom_range(DEPTH - 1);
      automatic int read_addr = $urandom_range(DEPTH - 1);
      if ($urandom_range(99) < 30) read_addr = write_addr ^ 1;
      if (do_write && read_addr / 2 == write_addr / 2) read_addr = (read_addr + 2) % DEPTH;
      step(do_write, write_addr, $urandom_range(99) < 80, read_addr);
    end
  endtask

  // Reset in mid-traffic, after an even word without its partner
  task automatic reset_pulse();
    automatic int even = (next_sample + 1) / 2 * 2 % DEPTH;
    step(1'b1, even, 1'b0, 0);
    step(1'b0, 0, 1'b1, even);
    step(1'b0, 0, 1'b0, 0);
    step(1'b0, 0, 1'b0, 0);
    repeat ($urandom_range(1000, 100)) #1ps;
    rst_n = 1'b0;
    pipe[0].valid = 1'b0;
    $display("[%s] D%0d: reset after the lone even word %0d", TEST, DEPTH, even);

    // Reads during reset give no result, and writes are still stored
    step(1'b1, even + 1, 1'b1, even);
    step(1'b1, (even + 2) % DEPTH, 1'b1, even);
    rst_n <= 1'b1;

    // Access in the first clock after reset
    step(1'b1, (even + 3) % DEPTH, 1'b1, even + 1);
    step(1'b0, 0, 1'b1, (even + 2) % DEPTH);
    step(1'b0, 0, 1'b1, (even + 3) % DEPTH);
    next_sample = (even + 4) % DEPTH;
    wait_cycles = 0;
  endtask

  // Drain the read pipeline and leave the ports idle
  task automatic idle();
    repeat (3) step(1'b0, 0, 1'b0, 0);
  endtask

  initial begin
    rst_n = 1'b0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    rd_en = 1'b0;
    rd_addr = '0;
    done = 1'b0;
    unpaired = -1;
    visible = '{default: 0};
    pipe[0] = '{default: 0};
    pipe[1] = '{default: 0};
    foreach (known[i]) known[i] = 1'b0;
    reads = 0;
    writes = 0;
    checks = 0;
    lone_reads = 0;
    reset_writes = 0;
    next_sample = 0;
    wait_cycles = 0;
    last_even = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed + DEPTH);
    wait (start);
    @(posedge clk);
    rst_n <= 1'b1;

    // Fill back to back, then window traffic and random order
    traffic(DEPTH + 8, 0);
    traffic(CYCLES / 2, 9);
    reset_pulse();
    traffic(CYCLES / 2, 3);
    scatter(CYCLES / 2);
    idle();

    if (lone_reads == 0) fail("no read of an even word before its odd partner");
    if (reset_writes != 1) fail($sformatf("%0d writes during reset, expected 1", reset_writes));
    $display("[%s] D%0d: %0d writes, %0d reads, %0d checks, %0d reads of an even word alone", TEST,
             DEPTH, writes, reads, checks, lone_reads);
    done = 1'b1;
  end

endmodule
