// Reset crossing testbench

module tb_rst_cross;

  localparam string TEST = "rst_cross";
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int HALF_PS = 1562;
  localparam int PERIOD_PS = 2 * HALF_PS;
  localparam int ROUNDS = 300;

  logic clk;
  logic arst_n;
  logic srst_n;
  wire rst_n;
  wire tied_rst_n;
  int unsigned seed;
  string name;

  // Reference model
  // After an edge the output is high when arst_n has stayed high over that
  // edge and the one before, and srst_n was high at the edge before.
  int arst_edges;
  int tied_edges;
  bit srst_last;
  bit expected;
  bit tied_expected;
  longint edge_time;
  longint arst_fall_time;
  bit checking;

  // Measurements
  int srst_low_edges;
  int low_samples;
  int tied_low_samples;
  int checks;
  int pulses_seen;
  int pulses_missed;
  int sync_asserts;
  int releases;

  gbf_rst_cross u_dut (
      .clk   (clk),
      .arst_n(arst_n),
      .srst_n(srst_n),
      .rst_n (rst_n)
  );

  gbf_rst_cross u_tied (
      .clk   (clk),
      .arst_n(1'b1),
      .srst_n(srst_n),
      .rst_n (tied_rst_n)
  );

  task automatic fail(input string message);
    $display("FAIL %s: %s at %0t", name, message, $time);
    $fatal(1, "%s", message);
  endtask

  // Clock edges fall on times 2 mod 4 and the model checks after them on
  // 3 mod 4. Stimulus away from an edge changes on 1 mod 4, so it never meets
  // either.
  task automatic wait_slot(input int low, input int high);
    repeat ($urandom_range(high, low)) #1ps;
    while ($time % 4 != 1) #1ps;
  endtask

  task automatic wait_edges(input int count);
    repeat (count) @(posedge clk);
    #2ps;
  endtask

  initial begin
    clk = 1'b0;
    forever #(HALF_PS * 1ps) clk = ~clk;
  end

  // Stop a hung test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail($sformatf("watchdog expired after %0d cycles", WATCHDOG_CYCLES));
  end

  // Update the model on each edge and compare just after it
  // Stimulus on an edge is driven with nonblocking assignments, so the model
  // reads the values that the flops take.
  initial
    forever begin
      @(posedge clk);
      edge_time = $time;
      if (!arst_n) arst_edges = 0;
      else if (arst_edges < 2) arst_edges++;
      if (tied_edges < 2) tied_edges++;
      expected = arst_edges >= 2 && srst_last;
      tied_expected = srst_last;
      srst_last = srst_n;
      if (!srst_n) srst_low_edges++;
      #1ps;
      if (checking) begin
        if (rst_n !== expected)
          fail($sformatf("rst_n %b after an edge, expected %b", rst_n, expected));
        if (tied_edges >= 2 && tied_rst_n !== tied_expected)
          fail($sformatf("rst_n %b with arst_n tied, expected %b", tied_rst_n, tied_expected));
        if (!rst_n) low_samples++;
        if (!tied_rst_n) tied_low_samples++;
        checks++;
      end
    end

  initial
    forever begin
      @(negedge arst_n);
      arst_edges = 0;
      expected = 1'b0;
      arst_fall_time = $time;
    end

  // Outputs move only on an edge, or rst_n at once when arst_n falls
  initial
    forever begin
      @(rst_n);
      if (checking && $time != edge_time && !(!rst_n && $time == arst_fall_time))
        fail($sformatf("rst_n moved to %b between edges", rst_n));
      if (checking && !rst_n && !arst_n && $time != arst_fall_time)
        fail("rst_n fell after arst_n instead of with it");
    end

  initial
    forever begin
      @(tied_rst_n);
      if (checking && $time != edge_time)
        fail($sformatf("rst_n with arst_n tied moved to %b between edges", tied_rst_n));
    end

  // Assert arst_n between edges, the output follows at once
  task automatic assert_async();
    wait_slot(1, PERIOD_PS);
    arst_n = 1'b0;
    #2ps;
    if (rst_n !== 1'b0) fail("output still high after arst_n fell");
  endtask

  // Drop srst_n between edges or on an edge, and expect the output to follow
  // on the second edge and not on the first
  task automatic assert_sync(input bit on_edge);
    if (on_edge) begin
      @(posedge clk);
      srst_n <= 1'b0;
    end else begin
      wait_slot(1, PERIOD_PS);
      srst_n = 1'b0;
    end
    wait_edges(1);
    if ((arst_n && rst_n !== 1'b1) || tied_rst_n !== 1'b1)
      fail("output fell on the first edge after srst_n");
    wait_edges(1);
    if (rst_n !== 1'b0 || tied_rst_n !== 1'b0) fail("output high on the second edge after srst_n");
    sync_asserts++;
  endtask

  // Release one reset while the other is high, and expect the output to rise
  // on the second edge
  task automatic release_reset(input bit async, input bit on_edge);
    if (on_edge) begin
      @(posedge clk);
      if (async) arst_n <= 1'b1;
      else srst_n <= 1'b1;
    end else begin
      wait_slot(1, PERIOD_PS);
      if (async) arst_n = 1'b1;
      else srst_n = 1'b1;
    end
    wait_edges(1);
    if (rst_n !== 1'b0)
      fail($sformatf("released on the first edge after %s", async ? "arst_n" : "srst_n"));
    wait_edges(1);
    if (rst_n !== 1'b1)
      fail($sformatf("not released on the second edge after %s", async ? "arst_n" : "srst_n"));
    releases++;
  endtask

  // Pulse srst_n for one clock or less, which is seen as one low clock or not
  // at all
  task automatic short_pulse();
    automatic int steps;
    automatic int covered;
    automatic bit on_edge = $urandom_range(3) == 0;
    wait_edges($urandom_range(3, 2));
    low_samples = 0;
    tied_low_samples = 0;
    covered = srst_low_edges;
    if (on_edge) begin
      @(posedge clk);
      srst_n <= 1'b0;
      @(posedge clk);
      srst_n <= 1'b1;
    end else begin
      // Widths in steps of 4 ps keep the end on a stimulus slot
      steps = $urandom_range(1) != 0 ? $urandom_range(PERIOD_PS / 4, 1) : $urandom_range(20, 1);
      wait_slot(1, PERIOD_PS);
      srst_n = 1'b0;
      repeat (steps) #4ps;
      srst_n = 1'b1;
    end
    wait_edges(3);
    covered = srst_low_edges - covered;
    if (covered > 1) fail($sformatf("pulse of one clock or less covered %0d edges", covered));
    if (low_samples != covered || tied_low_samples != covered)
      fail(
          $sformatf(
          "pulse over %0d edges gave %0d and %0d low clocks", covered, low_samples, tied_low_samples
          ));
    if (covered == 1) pulses_seen++;
    else pulses_missed++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = TEST;
    process::self().srandom(seed);
    $display("[%s] seed %0d", name, seed);
    arst_edges = 0;
    tied_edges = 0;
    srst_last = 1'b0;
    expected = 1'b0;
    tied_expected = 1'b0;
    edge_time = -1;
    arst_fall_time = -1;
    checking = 1'b0;
    srst_low_edges = 0;
    low_samples = 0;
    tied_low_samples = 0;
    checks = 0;
    pulses_seen = 0;
    pulses_missed = 0;
    sync_asserts = 0;
    releases = 0;

    // Assert both resets after time zero so that the flops see an edge
    arst_n = 1'b1;
    srst_n = 1'b0;
    #1ps;
    arst_n = 1'b0;
    #2ps;
    if (rst_n !== 1'b0) fail("output high during the first reset");
    checking = 1'b1;
    wait_edges(3);
    wait_slot(1, PERIOD_PS);
    arst_n = 1'b1;
    wait_edges(3);
    if (rst_n !== 1'b0) fail("released with srst_n low");
    release_reset(1'b0, 1'b0);
    wait_edges(1);
    assert_async();
    wait_edges(2);
    release_reset(1'b1, 1'b0);

    for (int round = 0; round < ROUNDS; round++) begin
      automatic int kind = $urandom_range(5);
      case (kind)
        // srst_n alone
        0: begin
          assert_sync($urandom_range(1) != 0);
          wait_edges($urandom_range(4));
          release_reset(1'b0, $urandom_range(1) != 0);
        end
        // arst_n alone
        1: begin
          assert_async();
          wait_edges($urandom_range(4));
          release_reset(1'b1, $urandom_range(1) != 0);
        end
        // Both low, released in either order
        2: begin
          if ($urandom_range(1) != 0) begin
            assert_async();
            assert_sync(1'b0);
          end else begin
            assert_sync(1'b0);
            assert_async();
          end
          wait_edges($urandom_range(3));
          if ($urandom_range(1) != 0) begin
            wait_slot(1, PERIOD_PS);
            arst_n = 1'b1;
            wait_edges($urandom_range(3));
            release_reset(1'b0, $urandom_range(1) != 0);
          end else begin
            wait_slot(1, PERIOD_PS);
            srst_n = 1'b1;
            wait_edges($urandom_range(3));
            release_reset(1'b1, $urandom_range(1) != 0);
          end
        end
        // arst_n while srst_n is still on its way through
        3: begin
          wait_slot(1, PERIOD_PS);
          srst_n = 1'b0;
          assert_async();
          wait_edges($urandom_range(3));
          wait_slot(1, PERIOD_PS);
          srst_n = 1'b1;
          release_reset(1'b1, $urandom_range(1) != 0);
        end
        // arst_n low for less than a clock
        4: begin
          assert_async();
          repeat ($urandom_range(PERIOD_PS / 4 - 1, 1)) #4ps;
          arst_n = 1'b1;
          wait_edges(1);
          if (rst_n !== 1'b0) fail("released on the first edge after a short arst_n pulse");
          wait_edges(1);
          if (rst_n !== 1'b1) fail("not released on the second edge after a short arst_n pulse");
          releases++;
        end
        default: short_pulse();
      endcase
      if (round % 50 == 49)
        $display(
            "[%s] %0d rounds, %0d edges checked, %0d short pulses seen and %0d missed",
            name,
            round + 1,
            checks,
            pulses_seen,
            pulses_missed
        );
    end

    // Short pulses of srst_n
    repeat (200) short_pulse();
    if (pulses_seen == 0 || pulses_missed == 0)
      fail($sformatf(
           "short pulses: %0d seen and %0d missed, both must occur", pulses_seen, pulses_missed));

    $display("[%s] %0d edges checked, %0d srst_n assertions, %0d releases", name, checks,
             sync_asserts, releases);
    $display("[%s] %0d short srst_n pulses seen as one clock, %0d missed", name, pulses_seen,
             pulses_missed);
    $display("PASS %s", name);
    $finish;
  end

endmodule
