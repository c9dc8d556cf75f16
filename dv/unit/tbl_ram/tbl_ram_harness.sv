// Table RAM harness

module tbl_ram_harness #(
    parameter int DATA_W = 16,
    parameter int DEPTH = 512,
    parameter string TEST = "tbl_ram",
    parameter int CYCLES = 6000
) (
    input clk,
    input start,
    output logic done
);

  function automatic int hamming_bits(input int data_w);
    int r = 0;
    while ((1 << r) < data_w + r + 1) r++;
    return r;
  endfunction

  localparam int AW = $clog2(DEPTH);
  localparam int R = hamming_bits(DATA_W);
  localparam int CODE_W = DATA_W + R + 1;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] flips;
    bit known;
  } word_t;

  logic rst_n;
  logic ld_en;
  logic [AW-1:0] ld_addr;
  logic [DATA_W-1:0] ld_data;
  logic rd_en;
  logic [AW-1:0] rd_addr;
  wire rd_valid;
  wire [DATA_W-1:0] rd_data;
  wire rd_sbe;
  wire rd_dbe;
  wire wb_done;

  // Model state
  word_t memory[DEPTH];
  int data_position[DATA_W];
  bit s1_valid;
  bit s1_fresh;
  bit s1_bypass;
  logic [DATA_W-1:0] s1_bypass_data;
  int s1_addr;
  word_t s1_word;
  bit result_valid;
  bit result_sbe;
  bit result_dbe;
  bit result_known;
  logic [DATA_W-1:0] result_data;
  bit pending;
  int pending_addr;
  logic [DATA_W-1:0] pending_data;
  bit done_expected;

  int loads;
  int reads;
  int injected_single;
  int injected_double;
  int corrected;
  int reported_double;
  int write_backs;
  int cancels;
  int unsigned seed;

  gbf_tbl_ram #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ld_en(ld_en),
      .ld_addr(ld_addr),
      .ld_data(ld_data),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_valid(rd_valid),
      .rd_data(rd_data),
      .rd_sbe(rd_sbe),
      .rd_dbe(rd_dbe),
      .wb_done(wb_done)
  );

  task automatic fail(input string message);
    $display("FAIL %s: %s", TEST, message);
    $fatal(1, "%s", message);
  endtask

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] word;
    for (int i = 0; i < DATA_W; i++) word[i] = 1'($urandom_range(1, 0));
    return word;
  endfunction

  // Reference encoder, written from the code definition
  function automatic logic [CODE_W-1:0] reference_code(input logic [DATA_W-1:0] value);
    logic [CODE_W-1:0] result;
    logic [R-1:0] check = '0;
    for (int j = 0; j < DATA_W; j++)
    for (int i = 0; i < R; i++) if (((data_position[j] >> i) & 1) != 0) check[i] ^= value[j];
    result = {1'b0, check, value};
    result[CODE_W-1] = ^result[CODE_W-2:0];
    return result;
  endfunction

  // Expected decode of a stored word
  function automatic void decode(input word_t word, output logic [DATA_W-1:0] data, output bit sbe,
                                 output bit dbe);
    int errors = $countones(word.flips);
    data = word.data;
    sbe  = (errors == 1);
    dbe  = (errors == 2);
    if (errors == 2) data = word.data ^ word.flips[DATA_W-1:0];
  endfunction

  // Flip bits of a stored word between clocks
  task automatic inject(input logic [AW-1:0] addr, input int errors);
    logic [CODE_W-1:0] flips = '0;
    int first = $urandom_range(CODE_W - 1);
    flips[first] = 1'b1;
    if (errors == 2) flips[(first+1+$urandom_range(CODE_W-2))%CODE_W] = 1'b1;
    @(negedge clk);
    u_dut.u_ram.g_behavioural.mem[addr] = u_dut.u_ram.g_behavioural.mem[addr] ^ flips;
    memory[addr].flips = memory[addr].flips ^ flips;
    if (errors == 1) injected_single++;
    else injected_double++;
  endtask

  // Compare the whole array with the model
  task automatic scan();
    @(negedge clk);
    for (int a = 0; a < DEPTH; a++)
      if (memory[a].known && u_dut.u_ram.g_behavioural.mem[a] !== (reference_code(
              memory[a].data
          ) ^ memory[a].flips))
        fail($sformatf(
             "W%0d: word %0d holds %h, expected %h",
             DATA_W,
             a,
             u_dut.u_ram.g_behavioural.mem[a],
             reference_code(
                 memory[a].data
             ) ^ memory[a].flips
             ));
  endtask

  // Reset the control state at once
  task automatic reset_model();
    s1_valid = 1'b0;
    s1_fresh = 1'b0;
    s1_bypass = 1'b0;
    result_valid = 1'b0;
    result_sbe = 1'b0;
    result_dbe = 1'b0;
    pending = 1'b0;
    done_expected = 1'b0;
  endtask

  // Check the outputs, run the model for the sampled inputs, drive the next
  // Addresses are passed as int and cut to the address width.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic step(input bit next_ld, input int next_ld_addr, input bit next_rd,
                      input int next_rd_addr);
    bit fire;
    bit capture;
    bit cancel;
    logic [DATA_W-1:0] decoded;
    bit sbe;
    bit dbe;
    word_t sampled;

    @(posedge clk);
    if (rd_valid !== result_valid || rd_sbe !== result_sbe || rd_dbe !== result_dbe ||
        wb_done !== done_expected)
      fail($sformatf(
           "W%0d: valid %0d sbe %0d dbe %0d wb_done %0d, expected %0d %0d %0d %0d",
           DATA_W,
           rd_valid,
           rd_sbe,
           rd_dbe,
           wb_done,
           result_valid,
           result_sbe,
           result_dbe,
           done_expected
           ));
    if (result_known && rd_data !== result_data)
      fail($sformatf("W%0d: read data %h, expected %h", DATA_W, rd_data, result_data));
    if (wb_done) write_backs++;

    if (rst_n) begin
      fire = pending && !ld_en && (!rd_en || int'(rd_addr) == pending_addr);
      sampled = memory[rd_addr];

      // Decode stage, a read of the held word returns the corrected word
      decode(s1_word, decoded, sbe, dbe);
      if (s1_bypass) begin
        decoded = s1_bypass_data;
        sbe = 1'b0;
        dbe = 1'b0;
      end
      capture = s1_fresh && sbe && !pending && !(ld_en && int'(ld_addr) == s1_addr);
      cancel  = pending && ld_en && int'(ld_addr) == pending_addr;
      if (cancel) cancels++;
      result_valid = s1_valid;
      if (s1_fresh) begin
        result_data  = decoded;
        result_sbe   = sbe;
        result_dbe   = dbe;
        result_known = s1_word.known || s1_bypass;
        if (sbe) corrected++;
        if (dbe) reported_double++;
      end
      done_expected = fire;

      // RAM access, the load first
      if (ld_en) begin
        memory[ld_addr] = '{data: ld_data, flips: '0, known: 1'b1};
        loads++;
      end else if (fire) begin
        memory[pending_addr] = '{data: pending_data, flips: '0, known: 1'b1};
      end
      if (capture) begin
        pending = 1'b1;
        pending_addr = s1_addr;
        pending_data = decoded;
      end else if (fire || cancel) begin
        pending = 1'b0;
      end

      // RAM stage
      s1_bypass = fire && rd_en;
      s1_bypass_data = pending_data;
      s1_valid = rd_en;
      s1_fresh = rd_en && !ld_en;
      s1_addr  = int'(rd_addr);
      s1_word  = sampled;
      if (rd_en) reads++;
    end else if (ld_en) begin
      // The array has no reset, so a load in reset is still written
      memory[ld_addr] = '{data: ld_data, flips: '0, known: 1'b1};
      loads++;
    end

    ld_en   <= next_ld;
    ld_addr <= AW'(next_ld_addr);
    ld_data <= random_data();
    rd_en   <= next_rd;
    rd_addr <= AW'(next_rd_addr);
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic idle(input int cycles);
    repeat (cycles) step(1'b0, 0, 1'b0, 0);
  endtask

  task automatic expect_write_backs(input int baseline, input int count, input string what);
    if (write_backs - baseline != count)
      fail(
          $sformatf(
          "W%0d: %s gave %0d write-backs, expected %0d", DATA_W, what, write_backs - baseline, count
          ));
  endtask

  // Directed cases
  task automatic directed();
    automatic int a = 5 % DEPTH;
    automatic int b = 9 % DEPTH;
    automatic int baseline;

    // Correction and write-back in the first idle clock
    baseline = write_backs;
    inject(AW'(a), 1);
    step(1'b0, 0, 1'b1, a);
    idle(4);
    expect_write_backs(baseline, 1, "single error");
    step(1'b0, 0, 1'b1, a);
    idle(3);
    scan();

    // Write-back waits while the port is busy
    baseline = write_backs;
    inject(AW'(a), 1);
    step(1'b0, 0, 1'b1, a);
    for (int i = 0; i < 20; i++) step(i % 3 == 0, b, i % 3 != 0, (a + i) % DEPTH);
    expect_write_backs(baseline, 0, "busy port");
    idle(3);
    expect_write_backs(baseline, 1, "busy port then idle");
    scan();

    // A load to the held address cancels the write-back
    baseline = write_backs;
    inject(AW'(a), 1);
    step(1'b0, 0, 1'b1, a);
    step(1'b0, 0, 1'b1, b);
    step(1'b0, 0, 1'b1, b);
    step(1'b1, a, 1'b0, 0);
    idle(4);
    expect_write_backs(baseline, 0, "load to the held address");
    step(1'b0, 0, 1'b1, a);
    idle(3);
    scan();

    // A load in the decode clock stops the capture
    baseline = write_backs;
    inject(AW'(a), 1);
    step(1'b0, 0, 1'b1, a);
    step(1'b1, a, 1'b0, 0);
    idle(4);
    expect_write_backs(baseline, 0, "load in the decode clock");

    // A port that reads in every clock writes back at the next read of the word
    baseline = write_backs;
    inject(AW'(a), 1);
    step(1'b0, 0, 1'b1, a);
    for (int i = 0; i < 6; i++) step(1'b0, 0, 1'b1, b);
    expect_write_backs(baseline, 0, "reads of another word");
    step(1'b0, 0, 1'b1, a);
    for (int i = 0; i < 3; i++) step(1'b0, 0, 1'b1, b);
    expect_write_backs(baseline, 1, "read of the held word");
    idle(3);
    scan();

    // Only one write-back pending
    baseline = write_backs;
    inject(AW'(a), 1);
    inject(AW'(b), 1);
    step(1'b0, 0, 1'b1, a);
    step(1'b0, 0, 1'b1, b);
    step(1'b0, 0, 1'b1, b);
    idle(4);
    expect_write_backs(baseline, 1, "two errors");
    step(1'b0, 0, 1'b1, b);
    idle(4);
    expect_write_backs(baseline, 2, "second error read again");
    scan();

    // Double errors are reported and kept
    baseline = write_backs;
    inject(AW'(b), 2);
    step(1'b0, 0, 1'b1, b);
    idle(4);
    expect_write_backs(baseline, 0, "double error");
    scan();
    step(1'b1, b, 1'b0, 0);

    // A load and a read in one clock
    step(1'b0, 0, 1'b1, a);
    step(1'b1, b, 1'b1, a);
    step(1'b0, 0, 1'b1, b);
    idle(3);
  endtask

  // Random traffic with error injection and a reset
  task automatic random_traffic(input int cycles, input int idle_percent);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      automatic int choice = $urandom_range(99);
      automatic int addr = $urandom_range(DEPTH - 1);
      if ($urandom_range(99) < 4) begin
        automatic logic [AW-1:0] target = AW'($urandom_range(DEPTH - 1));
        if (memory[target].flips == '0) inject(target, ($urandom_range(99) < 75) ? 1 : 2);
      end
      if (choice < idle_percent) step(1'b0, 0, 1'b0, 0);
      else if (choice < idle_percent + 10) step(1'b1, addr, 1'b0, 0);
      else if (choice < idle_percent + 14) step(1'b1, addr, 1'b1, addr);
      else step(1'b0, 0, 1'b1, addr);
    end
  endtask

  // Reset with a write-back pending, the error stays in the array
  task automatic reset_pulse();
    automatic int a = 3 % DEPTH;
    if (memory[a].flips == '0) inject(AW'(a), 1);
    step(1'b0, 0, 1'b1, a);
    for (int i = 0; i < 4; i++) step(1'b0, 0, 1'b1, (a + 1) % DEPTH);
    @(negedge clk);
    if (!pending) fail("no write-back pending at the reset");
    $display("[%s] W%0d: reset with a write-back pending", TEST, DATA_W);
    rst_n = 1'b0;
    reset_model();
    step(1'b0, 0, 1'b0, 0);
    step(1'b1, 2, 1'b1, 2);
    step(1'b0, 0, 1'b1, 1);
    idle(2);
    rst_n <= 1'b1;
    idle(2);
    scan();
  endtask

  initial begin
    automatic int position = 0;
    rst_n = 1'b0;
    ld_en = 1'b0;
    ld_addr = '0;
    ld_data = '0;
    rd_en = 1'b0;
    rd_addr = '0;
    done = 1'b0;
    result_known = 1'b0;
    result_data = '0;
    s1_addr = 0;
    s1_word = '{data: '0, flips: '0, known: 1'b0};
    pending_addr = 0;
    pending_data = '0;
    reset_model();
    foreach (memory[i]) memory[i] = '{data: '0, flips: '0, known: 1'b0};
    loads = 0;
    reads = 0;
    injected_single = 0;
    injected_double = 0;
    corrected = 0;
    reported_double = 0;
    write_backs = 0;
    cancels = 0;
    for (int j = 0; j < DATA_W; j++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      data_position[j] = position;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed + DATA_W * 4096 + DEPTH);
    wait (start);
    @(posedge clk);
    rst_n <= 1'b1;

    // Load every word and read it back
    for (int a = 0; a < DEPTH; a++) step(1'b1, a, a > 0, a - 1);
    for (int a = 0; a < DEPTH; a++) step(1'b0, 0, 1'b1, a);
    idle(3);
    scan();

    directed();
    random_traffic(CYCLES / 2, 30);
    random_traffic(200, 0);
    reset_pulse();

    // Access in the first clock after reset
    step(1'b0, 0, 1'b1, 1);
    random_traffic(CYCLES / 2, 10);
    idle(6);
    scan();

    if (corrected == 0 || reported_double == 0 || write_backs == 0 || cancels == 0)
      fail("a correction case was not reached");
    $display("[%s] W%0d D%0d: %0d loads, %0d reads, %0d single and %0d double errors injected",
             TEST, DATA_W, DEPTH, loads, reads, injected_single, injected_double);
    $display("[%s] W%0d D%0d: %0d corrected, %0d double, %0d write-backs, %0d cancelled", TEST,
             DATA_W, DEPTH, corrected, reported_double, write_backs, cancels);
    done = 1'b1;
  end

endmodule
