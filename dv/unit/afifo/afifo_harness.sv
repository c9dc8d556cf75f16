// Asynchronous FIFO harness

module afifo_harness #(
    parameter int WIDTH = 8,
    parameter int ADDR_W = 4,
    parameter string TEST = "afifo",
    parameter int WORDS = 1500
) (
    input start,
    output logic done
);

  localparam int DEPTH = 1 << ADDR_W;

  logic wr_clk;
  logic rd_clk;
  logic wr_rst_n;
  logic rd_rst_n;
  logic wr_want;
  logic rd_want;
  logic [WIDTH-1:0] wr_data;
  wire wr_full;
  wire rd_empty;
  wire [ADDR_W:0] wr_level;
  wire [ADDR_W:0] rd_level;
  wire [WIDTH-1:0] rd_data;
  wire wr_en = wr_want && !wr_full;
  wire rd_en = rd_want && !rd_empty;

  // Half periods in ps, all even, so write edges fall on even times and
  // read edges, started at an odd offset, on odd times.
  int wr_half;
  int rd_half;
  bit clocks_on;
  int wr_percent;
  int rd_percent;
  bit wr_stop;

  // Model and measurements
  logic [WIDTH-1:0] model[$];
  int written;
  int read_count;
  int release_count;
  int write_release_seen;
  int read_release_seen;
  longint release_time;
  longint write_latency_max;
  longint read_latency_max;

  // Allow one more edge in each synchronizer of the release and the pointer
  // path when the synchronizer models may resolve late.
`ifdef GBF_CDC_LATE_EDGE
  localparam longint LATE_EDGES = 1;
`else
  localparam longint LATE_EDGES = 0;
`endif
  int full_cycles;
  int empty_cycles;
  int discarded;
  int unsigned seed;

  // Edge and reset times for the own-edge checks
  bit flush_pending;
  bit flush_armed;
  bit closed_seen;
  int rd_reset_edges;
  int wr_reset_edges;
  longint wr_edge_time;
  longint rd_edge_time;
  longint wr_reset_time;
  longint rd_reset_time;
  int wr_closes;
  int rd_closes;

  gbf_afifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .wr_clk(wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_en(wr_en),
      .wr_data(wr_data),
      .wr_full(wr_full),
      .wr_level(wr_level),
      .rd_clk(rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_en(rd_en),
      .rd_data(rd_data),
      .rd_empty(rd_empty),
      .rd_level(rd_level)
  );

  task automatic fail(input string message);
    $display("FAIL %s: W%0d A%0d at %0t: %s", TEST, WIDTH, ADDR_W, $time, message);
    $fatal(1, "%s", message);
  endtask

  // Clocks
  // The half periods are variables set before the clocks start and never zero.
  /* verilator lint_off ZERODLY */
  initial begin
    wr_clk = 1'b0;
    wait (clocks_on);
    #100ps;
    forever #(wr_half * 1ps) if (wr_clk || !wr_stop) wr_clk = ~wr_clk;
  end

  initial begin
    rd_clk = 1'b0;
    wait (clocks_on);
    #777ps;
    forever #(rd_half * 1ps) rd_clk = ~rd_clk;
  end
  /* verilator lint_on ZERODLY */

  // Write side model and producer
  // Checks start once every flop has seen a clock edge in reset.
  initial
    forever begin
      @(posedge wr_clk);
      wr_edge_time   = $time;
      rd_reset_edges = rd_rst_n ? 0 : rd_reset_edges + 1;
      if (start) begin
        if (!wr_rst_n && !wr_full) fail("wr_full low during a write-side reset");
        if (rd_reset_edges > 3 && !wr_full) fail("wr_full low three clocks into a read-side reset");
        if (!flush_pending && int'(wr_level) < model.size())
          fail($sformatf("wr_level %0d below the occupancy %0d", wr_level, model.size()));
        if (!flush_pending && int'(wr_level) > DEPTH)
          fail($sformatf("wr_level %0d above the depth", wr_level));
        if (int'(wr_level) == DEPTH && !wr_full) fail("wr_full low at full level");
        if (wr_full) full_cycles++;
      end
      if (flush_armed && wr_full) closed_seen = 1'b1;
      if (wr_en) begin
        // Words left from before a reset are gone once the write side reopens
        if (flush_pending && flush_armed && closed_seen) begin
          discarded += model.size();
          model.delete();
          flush_pending = 1'b0;
          flush_armed   = 1'b0;
          closed_seen   = 1'b0;
        end
        model.push_back(wr_data);
        written++;
        if (write_release_seen != release_count) begin
          write_release_seen = release_count;
          if ($time - release_time > write_latency_max) write_latency_max = $time - release_time;
          if ($time - release_time > 4 * rd_half + 6 * wr_half + LATE_EDGES * (2 * rd_half + 2 * wr_half))
            fail($sformatf("first write %0t after the reset ended", $time - release_time));
        end
      end
      wr_want <= $urandom_range(99) < wr_percent;
      if (wr_en) wr_data <= wr_data + 1'b1;
    end

  // Read side model and consumer
  initial
    forever begin
      @(posedge rd_clk);
      rd_edge_time   = $time;
      wr_reset_edges = wr_rst_n ? 0 : wr_reset_edges + 1;
      if (start) begin
        if (!rd_rst_n && !rd_empty) fail("rd_empty low during a read-side reset");
        if (wr_reset_edges > 3 && !rd_empty)
          fail("rd_empty low three clocks into a write-side reset");
        if (rd_empty != (rd_level == 0))
          fail($sformatf("rd_empty %0d with rd_level %0d", rd_empty, rd_level));
        if (int'(rd_level) > model.size())
          fail($sformatf("rd_level %0d above the occupancy %0d", rd_level, model.size()));
        if (rd_empty) empty_cycles++;
      end
      if (rd_en) begin
        if (model.size() == 0)
          fail($sformatf("word %h read, none written since the reset", rd_data));
        else if (rd_data !== model[0]) fail($sformatf("read %h, expected %h", rd_data, model[0]));
        void'(model.pop_front());
        read_count++;
        if (read_release_seen != release_count) begin
          read_release_seen = release_count;
          if ($time - release_time > read_latency_max) read_latency_max = $time - release_time;
          if ($time - release_time > 12 * rd_half + 6 * wr_half + LATE_EDGES * (4 * rd_half + 2 * wr_half))
            fail($sformatf("first read %0t after the reset ended", $time - release_time));
        end
      end
      rd_want <= $urandom_range(99) < rd_percent;
    end

  // A reset of either side empties the FIFO
  // Reads may still take the oldest words until the reset reaches the read
  // side, and writes may still be taken until it reaches the write side,
  // which with wr_clk stopped is after the clock restarts. The model forgets
  // them at the first write after the reset ends and the write side has
  // been seen closed. The
  // model also starts empty at start, when both sides have been in reset for
  // several clocks, so words taken at the first edge from start values are
  // forgotten.
  initial begin
    wait (start);
    model.delete();
    forever begin
      @(negedge wr_rst_n or negedge rd_rst_n);
      flush_pending = 1'b1;
    end
  end

  initial
    forever begin
      @(negedge wr_rst_n);
      wr_reset_time = $time;
    end

  initial
    forever begin
      @(negedge rd_rst_n);
      rd_reset_time = $time;
    end

  // Each side sees its flags move only on an edge of its own clock, or at
  // once on its own reset
  initial
    forever begin
      @(rd_empty or rd_level);
      if (start && $time != rd_edge_time && $time != rd_reset_time)
        fail($sformatf("rd_empty %0d or rd_level %0d moved between rd_clk edges", rd_empty, rd_level
             ));
      if (start && rd_empty && $time == rd_edge_time && (!wr_rst_n || !rd_rst_n)) rd_closes++;
    end

  initial
    forever begin
      @(wr_full or wr_level);
      if (start && $time != wr_edge_time && $time != wr_reset_time)
        fail($sformatf("wr_full %0d or wr_level %0d moved between wr_clk edges", wr_full, wr_level
             ));
      if (start && wr_full && $time == wr_edge_time && (!wr_rst_n || !rd_rst_n)) wr_closes++;
    end

  // The head word moves only on a read edge while the FIFO is not empty
  initial
    forever begin
      @(rd_data);
      if (start && $time != rd_edge_time) begin
        #1ps;
        if (!rd_empty) fail($sformatf("rd_data moved to %h between rd_clk edges", rd_data));
      end
    end

  function automatic string side_name(input bit write_side);
    return write_side ? "write" : "read";
  endfunction

  // Own port closed at once
  task automatic expect_closed(input bit write_side);
    #2ps;
    if (write_side ? !wr_full : !rd_empty)
      fail($sformatf("%s side reset: port still open", side_name(write_side)));
  endtask

  // Hold a reset for some clocks of its own side, and long enough for the
  // other side to follow
  task automatic hold_reset(input bit write_side);
    if (write_side) repeat ($urandom_range(8, 1)) @(posedge wr_clk);
    else repeat ($urandom_range(8, 1)) @(posedge rd_clk);
    repeat (4) @(posedge rd_clk);
    repeat (4) @(posedge wr_clk);
  endtask

  // Reset one side alone, with both ports busy, at a time unrelated to
  // either clock, and access at once after it
  task automatic reset_side(input bit write_side);
    automatic int offset;
    wr_percent = 100;
    rd_percent = write_side ? 10 : 100;
    repeat ($urandom_range(40, 10)) @(posedge rd_clk);
    rd_percent = 100;
    @(negedge wr_clk);
    offset = $urandom_range(2 * rd_half, 1) | 1;
    /* verilator lint_off ZERODLY */
    #(offset * 1ps);
    /* verilator lint_on ZERODLY */
    $display("[%s] W%0d A%0d: %s side reset with %0d words queued", TEST, WIDTH, ADDR_W, side_name(
             write_side), model.size());
    if (write_side) wr_rst_n = 1'b0;
    else rd_rst_n = 1'b0;
    expect_closed(write_side);
    hold_reset(write_side);
    if (write_side) begin
      @(posedge wr_clk);
      wr_rst_n <= 1'b1;
    end else begin
      @(posedge rd_clk);
      rd_rst_n <= 1'b1;
    end
    flush_armed  = 1'b1;
    release_time = $time;
    release_count++;
    repeat (40) @(posedge rd_clk);
  endtask

  // Stop the write clock during a reset of either side. The read side must
  // stay empty until the write clock runs again, and the words queued before
  // the reset must never be read.
  task automatic reset_stopped(input bit write_side);
    wr_percent = 100;
    rd_percent = 10;
    repeat ($urandom_range(40, 10)) @(posedge rd_clk);
    rd_percent = 100;
    wr_percent = 0;
    @(negedge wr_clk);
    wr_stop = 1'b1;
    repeat (2) @(posedge rd_clk);
    $display("[%s] W%0d A%0d: %s side reset with wr_clk stopped and %0d words queued", TEST, WIDTH,
             ADDR_W, side_name(write_side), model.size());
    if (write_side) wr_rst_n = 1'b0;
    else rd_rst_n = 1'b0;
    repeat ($urandom_range(12, 6)) @(posedge rd_clk);
    if (write_side) wr_rst_n = 1'b1;
    else rd_rst_n <= 1'b1;
    flush_armed = 1'b1;
    repeat (30) begin
      @(posedge rd_clk);
      #1ps;
      if (!rd_empty) fail("rd_empty low after a reset with wr_clk stopped");
    end
    wr_percent = 100;
    @(negedge rd_clk);
    wr_stop = 1'b0;
    repeat (60) @(posedge rd_clk);
    if (flush_pending) fail("no write after a reset with wr_clk stopped");
  endtask

  // Traffic at one clock pair with resets of each side in mid-traffic
  task automatic run_phase(input int wr_half_ps, input int rd_half_ps);
    automatic int target = read_count + WORDS;
    automatic int stage = 0;
    automatic int profile;

    // Change the clocks under reset
    @(negedge wr_clk);
    wr_rst_n = 1'b0;
    @(negedge rd_clk);
    rd_rst_n = 1'b0;
    wr_half = wr_half_ps;
    rd_half = rd_half_ps;
    wr_percent = 100;
    rd_percent = 100;
    repeat (4) @(posedge wr_clk);
    repeat (4) @(posedge rd_clk);
    @(posedge rd_clk);
    rd_rst_n <= 1'b1;
    @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    flush_armed  = 1'b1;
    release_time = $time;
    release_count++;
    $display("[%s] W%0d A%0d: write clock %0d ps, read clock %0d ps", TEST, WIDTH, ADDR_W,
             2 * wr_half, 2 * rd_half);
    repeat (40) @(posedge rd_clk);

    while (read_count < target) begin
      profile = $urandom_range(4);
      case (profile)
        0: begin
          wr_percent = 95;
          rd_percent = 20;
        end
        1: begin
          wr_percent = 20;
          rd_percent = 95;
        end
        2: begin
          wr_percent = 60;
          rd_percent = 60;
        end
        3: begin
          wr_percent = 100;
          rd_percent = 100;
        end
        default: begin
          wr_percent = $urandom_range(100, 10);
          rd_percent = $urandom_range(100, 10);
        end
      endcase
      repeat ($urandom_range(200, 20)) @(posedge rd_clk);
      if (stage == 0 && read_count > target - 2 * WORDS / 3) begin
        reset_side(1'b1);
        stage = 1;
      end else if (stage == 1 && read_count > target - WORDS / 2) begin
        reset_side(1'b0);
        stage = 2;
      end else if (stage == 2 && read_count > target - WORDS / 3) begin
        reset_stopped(1'b1);
        stage = 3;
      end else if (stage == 3 && read_count > target - WORDS / 6) begin
        reset_stopped(1'b0);
        stage = 4;
      end
    end

    // Drain and check that both levels return to zero
    wr_percent = 0;
    rd_percent = 100;
    repeat (DEPTH + 8) @(posedge rd_clk);
    repeat (8) @(posedge wr_clk);
    if (model.size() != 0 || !rd_empty || wr_full || wr_level != 0 || rd_level != 0)
      fail($sformatf(
           "not empty after drain: %0d left, levels %0d %0d", model.size(), wr_level, rd_level));
  endtask

  initial begin
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    done = 1'b0;
    clocks_on = 1'b0;
    wr_half = 1470;
    rd_half = 1562;
    wr_percent = 0;
    rd_percent = 0;
    written = 0;
    read_count = 0;
    release_count = 0;
    write_release_seen = 0;
    read_release_seen = 0;
    release_time = 0;
    write_latency_max = 0;
    read_latency_max = 0;
    full_cycles = 0;
    empty_cycles = 0;
    discarded = 0;
    wr_stop = 1'b0;
    flush_pending = 1'b0;
    flush_armed = 1'b0;
    closed_seen = 1'b0;
    rd_reset_edges = 0;
    wr_reset_edges = 0;
    wr_edge_time = -1;
    rd_edge_time = -1;
    wr_reset_time = -1;
    rd_reset_time = -1;
    wr_closes = 0;
    rd_closes = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed + WIDTH * 64 + ADDR_W);

    // Assert both resets after time zero so that the flops see an edge
    #2ps;
    wr_rst_n  = 1'b0;
    rd_rst_n  = 1'b0;
    clocks_on = 1'b1;
    wait (start);

    // 340 and 320 MHz, 340 and 100 MHz, 100 and 340 MHz
    run_phase(1470, 1562);
    run_phase(1470, 5000);
    run_phase(5000, 1470);

    if (discarded == 0) fail("no reset met a word in the FIFO");
    if (wr_closes == 0 || rd_closes == 0) fail("no port closed on an edge during a reset");
    $display("[%s] W%0d A%0d: %0d written, %0d read, %0d discarded, %0d full and %0d empty clocks",
             TEST, WIDTH, ADDR_W, written, read_count, discarded, full_cycles, empty_cycles);
    $display("[%s] W%0d A%0d: ports closed on their own edges %0d times (write) and %0d (read)",
             TEST, WIDTH, ADDR_W, wr_closes, rd_closes);
    $display("[%s] W%0d A%0d: first write %0d ps and first read %0d ps after a reset at most",
             TEST, WIDTH, ADDR_W, write_latency_max, read_latency_max);
    done = 1'b1;
  end

endmodule
