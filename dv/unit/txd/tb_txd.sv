// Issue and transmit delay testbench
`timescale 1ns / 1ps
`include "gbf_build.vh"

module tb_txd;

  // The checks compare port values with 64-bit model values, the monitor
  // keeps its bookkeeping in blocking assignments, and integer indices use
  // only their low bits.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam int WARM_CLOCKS = 40;
  localparam int WATCHDOG_CLOCKS = 4_000_000;

  // Clock and reset
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  // Load port and event inputs
  logic tbl_ld_en;
  logic [3:0] tbl_ld_sel;
  logic [17:0] tbl_ld_addr;
  logic [31:0] tbl_ld_data;
  logic seq_evt_start;
  logic seq_evt_abort;
  logic [7:0] seq_evt_id;
  logic [5:0] seq_evt_origin;
  logic [5:0] seq_evt_az0;
  logic [5:0] seq_evt_el0;
  logic [6:0] seq_evt_width;
  logic [6:0] seq_evt_height;

  // Working configuration
  logic [7:0] cfg_lines;
  logic [9:0] cfg_nappes;
  logic [13:0] cfg_samples;
  logic [12:0] cfg_step;
  logic [10:0] cfg_span;
  logic [15:0] cfg_r0;
  logic [11:0] cfg_dr;
  logic [15:0] cfg_pitch;

  // Flow control inputs
  logic [14:0] win_commit;
  logic rxd_row_ready;
  logic [10:0] cmp_room;

  // Outputs
  logic txd_fp_valid;
  logic [8:0] txd_fp_nappe;
  logic [6:0] txd_fp_line;
  logic [7:0] txd_fp_evt_id;
  logic txd_fp_first;
  logic txd_fp_last;
  logic [17:0] txd_fp_tx;
  logic [13:0] txd_fp_lo;
  logic [15:0] txd_fp_kt;
  logic [15:0] txd_fp_kp;
  logic [15:0] txd_fp_r;
  logic [8:0] txd_next_nappe;
  logic [13:0] txd_lo_pending;
  logic txd_reads_done;
  logic [31:0] txd_busy_cycles;
  logic [31:0] txd_budget_cycles;
  logic [15:0] txd_tbl_sbe;
  logic [15:0] txd_tbl_dbe;
  logic [15:0] txd_tbl_err_addr;

  `include "delay_model.svh"
  `include "delay_tables.svh"

gbf_txd u_txd (
      .clk              (clk),
      .rst_n            (rst_n),
      .tbl_ld_en        (tbl_ld_en),
      .tbl_ld_sel       (tbl_ld_sel),
      .tbl_ld_addr      (tbl_ld_addr),
      .tbl_ld_data      (tbl_ld_data),
      .seq_evt_start    (seq_evt_start),
      .seq_evt_abort    (seq_evt_abort),
      .seq_evt_id       (seq_evt_id),
      .seq_evt_origin   (seq_evt_origin),
      .seq_evt_az0      (seq_evt_az0),
      .seq_evt_el0      (seq_evt_el0),
      .seq_evt_width    (seq_evt_width),
      .seq_evt_height   (seq_evt_height),
      .cfg_lines        (cfg_lines),
      .cfg_nappes       (cfg_nappes),
      .cfg_samples      (cfg_samples),
      .cfg_step         (cfg_step),
      .cfg_span         (cfg_span),
      .cfg_r0           (cfg_r0),
      .cfg_dr           (cfg_dr),
      .cfg_pitch        (cfg_pitch),
      .win_commit       (win_commit),
      .rxd_row_ready    (rxd_row_ready),
      .cmp_room         (cmp_room),
      .txd_fp_valid     (txd_fp_valid),
      .txd_fp_nappe     (txd_fp_nappe),
      .txd_fp_line      (txd_fp_line),
      .txd_fp_evt_id    (txd_fp_evt_id),
      .txd_fp_first     (txd_fp_first),
      .txd_fp_last      (txd_fp_last),
      .txd_fp_tx        (txd_fp_tx),
      .txd_fp_lo        (txd_fp_lo),
      .txd_fp_kt        (txd_fp_kt),
      .txd_fp_kp        (txd_fp_kp),
      .txd_fp_r         (txd_fp_r),
      .txd_next_nappe   (txd_next_nappe),
      .txd_lo_pending   (txd_lo_pending),
      .txd_reads_done   (txd_reads_done),
      .txd_busy_cycles  (txd_busy_cycles),
      .txd_budget_cycles(txd_budget_cycles),
      .txd_tbl_sbe      (txd_tbl_sbe),
      .txd_tbl_dbe      (txd_tbl_dbe),
      .txd_tbl_err_addr (txd_tbl_err_addr)
  );

  string test_name;
  int unsigned seed;
  int cycle;
  int watchdog = WATCHDOG_CLOCKS;

  // Stop with a verdict
  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "FAIL %s", test_name);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) fail("watchdog expired");
  end

  initial void'($value$plusargs("watchdog=%d", watchdog));

  // Print the clocks run, from which the mutant runner sets +watchdog
  final $display("watchdog count %0d of %0d", cycle, watchdog);

  // Expected points of the current event, in issue order
  int exp_total;
  int exp_nappe[$];
  int exp_line[$];
  longint exp_tx[$];
  longint exp_kt[$];
  longint exp_kp[$];
  longint exp_lo[$];
  longint exp_r[$];

  // Plan the event from the tables the host loaded
  task automatic plan_event(int origin, int az0, int el0, int width, int height, int nappes);
    int lines;
    int az;
    int el;
    longint r;
    longint tx;
    longint kt;
    longint kp;
    lines = width * height;
    exp_nappe.delete();
    exp_line.delete();
    exp_tx.delete();
    exp_kt.delete();
    exp_kp.delete();
    exp_lo.delete();
    exp_r.delete();
    for (int n = 0; n < nappes; n++) begin
      r = cfg_r0 + longint'(n) * cfg_dr;
      for (int l = 0; l < lines; l++) begin
        az = (az0 + l % width) % 64;
        el = (el0 + l / width) % 64;
        model_transmit(org_x[origin], org_y[origin], org_z[origin], org_st[origin], az_sin[az],
                       az_cos[az], el_sin[el], el_cos[el], r, cfg_pitch, tx, kt, kp);
        exp_nappe.push_back(n);
        exp_line.push_back(l);
        exp_tx.push_back(tx);
        exp_kt.push_back(kt);
        exp_kp.push_back(kp);
        exp_lo.push_back(org_lo0[origin] + ((longint'(n) * cfg_step) >>> 4));
        exp_r.push_back(r);
      end
    end
    exp_total = nappes * lines;
  endtask

  // Flow control models
  // Commit: 0 holds at zero, 1 opens every nappe, 2 advances in random frames.
  // Row: 0 always ready, 1 ready after a random delay per nappe.
  // Room: 0 always enough, 1 random shortages.
  int commit_mode;
  int row_mode;
  int room_mode;
  bit planning;
  bit monitor_on;
  bit tb_reset;
  int evt_start_cycle;
  bit evt_started;
  logic [8:0] row_nappe;
  bit row_valid;
  int row_wait;
  int room_hold;

  assign rxd_row_ready = (row_mode == 0) || (row_valid && row_nappe == txd_next_nappe);

  always @(posedge clk) begin
    if (seq_evt_start) begin
      row_valid <= 1'b0;
      row_wait  <= urange(0, 6);
    end else if (row_mode == 0) begin
      row_valid <= 1'b1;
      row_nappe <= txd_next_nappe;
    end else if (!(row_valid && row_nappe == txd_next_nappe)) begin
      if (row_wait == 0) begin
        row_valid <= 1'b1;
        row_nappe <= txd_next_nappe;
        row_wait  <= urange(0, 12);
      end else begin
        row_valid <= 1'b0;
        row_wait  <= row_wait - 1;
      end
    end
  end

  always @(posedge clk) begin
    if (commit_mode == 0 || !evt_started || planning || cycle < evt_start_cycle + WARM_CLOCKS) begin
      win_commit <= '0;
    end else if (commit_mode == 1) begin
      win_commit <= {1'b0, cfg_samples};
    end else if (win_commit < {1'b0, cfg_samples} && urange(0, 9) < 3) begin
      win_commit <= win_commit + 15'd16;
    end
  end

  always @(posedge clk) begin
    if (room_mode == 0) begin
      cmp_room <= 11'd1024;
    end else if (room_hold > 0) begin
      room_hold <= room_hold - 1;
    end else if (urange(0, 99) < 5) begin
      cmp_room  <= 11'(urange(0, 4 * cfg_lines + 63));
      room_hold <= urange(1, 20);
    end else begin
      cmp_room <= 11'(urange(4 * cfg_lines + 64, 1024));
    end
  end

  // Monitor state
  int issued;
  bit aborted;
  int abort_cycle;
  int last_issue_cycle;
  int issue_cycle[$];
  longint issue_lo[$];
  longint exp_busy;
  longint exp_budget;
  int reads_done_seen;
  bit past_gate_open;
  bit past_budget;
  bit past_running;
  bit past_row_ready;
  bit past_abort;
  bit past_start;
  logic [8:0] past_next_nappe;
  logic [14:0] past_commit;
  logic [10:0] past_room;
  int gate_checks;

  // Lowest lo of the next nappe and of every point still before its read
  function automatic longint expected_pending(int now);
    longint value;
    int next_index;
    next_index = (issued < exp_total) ? issued : exp_total - 1;
    value = exp_lo[next_index];
    for (int k = 0; k < issue_cycle.size(); k++) begin
      if (issue_cycle[k] >= now - GBF_RXD_LATENCY && issue_lo[k] < value) value = issue_lo[k];
    end
    return value > 16383 ? 16383 : value;
  endfunction

  // Check every clock against the model
  always @(posedge clk) begin
    bit committed;
    bit running;
    bit reads_done_due;
    int next_index;
    longint limit;
    if (tb_reset) begin
      issued = 0;
      aborted = 1'b1;
      evt_started = 1'b0;
      last_issue_cycle = -100;
      issue_cycle.delete();
      issue_lo.delete();
      past_running <= 1'b0;
      past_budget <= 1'b0;
      past_gate_open <= 1'b0;
    end else if (monitor_on) begin
      // Issued point
      if (txd_fp_valid) begin
        if (!past_running) fail($sformatf("point issued outside an event at cycle %0d", cycle));
        if (issued >= exp_total) fail("more points issued than planned");
        if (past_abort || past_start) fail("point issued in the clock of an abort or start");
        limit = exp_lo[issued] + cfg_span;
        if (!(past_commit >= limit || past_commit == cfg_samples))
          fail($sformatf(
               "point %0d issued with commit %0d below lo + SPAN %0d", issued, past_commit, limit));
        if (!past_row_ready || past_next_nappe != txd_fp_nappe)
          fail($sformatf("point %0d issued without its row ready", issued));
        if (past_room < 4 * cfg_lines + 64)
          fail($sformatf("point %0d issued with room %0d", issued, past_room));
        if (txd_fp_nappe != exp_nappe[issued] || txd_fp_line != exp_line[issued])
          fail($sformatf(
               "point %0d is nappe %0d line %0d, expected %0d %0d",
               issued,
               txd_fp_nappe,
               txd_fp_line,
               exp_nappe[issued],
               exp_line[issued]
               ));
        if (txd_fp_first != (issued == 0) || txd_fp_last != (issued == exp_total - 1))
          fail($sformatf("point %0d has first %0b last %0b", issued, txd_fp_first, txd_fp_last));
        if (txd_fp_evt_id != seq_evt_id) fail("wrong event ID");
        if (model_signed(txd_fp_tx, 18) != exp_tx[issued])
          fail($sformatf(
               "point %0d (nappe %0d line %0d) tx %0d, expected %0d",
               issued,
               exp_nappe[issued],
               exp_line[issued],
               model_signed(
                   txd_fp_tx, 18
               ),
               exp_tx[issued]
               ));
        if (model_signed(
                txd_fp_kt, 16
            ) != exp_kt[issued] || model_signed(
                txd_fp_kp, 16
            ) != exp_kp[issued])
          fail($sformatf(
               "point %0d kt %0d kp %0d, expected %0d %0d",
               issued,
               model_signed(
                   txd_fp_kt, 16
               ),
               model_signed(
                   txd_fp_kp, 16
               ),
               exp_kt[issued],
               exp_kp[issued]
               ));
        if (txd_fp_lo != exp_lo[issued] || txd_fp_r != 16'(exp_r[issued]))
          fail($sformatf(
               "point %0d lo %0d r %0d, expected %0d %0d",
               issued,
               txd_fp_lo,
               txd_fp_r,
               exp_lo[issued],
               exp_r[issued]
               ));
        issue_cycle.push_back(cycle);
        issue_lo.push_back(exp_lo[issued]);
        if (issued == exp_total - 1) last_issue_cycle = cycle;
        issued = issued + 1;
      end

      // Issue whenever the gate was open, once the queue is warm
      if (past_gate_open && !txd_fp_valid)
        fail($sformatf("gate open at cycle %0d but nothing issued (point %0d)", cycle - 1, issued));
      if (past_gate_open) gate_checks++;

      // Busy and budgeted cycles
      if (past_budget) exp_budget++;
      if (past_budget && txd_fp_valid) exp_busy++;

      // Read tracking
      while (issue_cycle.size() > 0 && issue_cycle[0] < cycle - 2 * GBF_RXD_LATENCY) begin
        void'(issue_cycle.pop_front());
        void'(issue_lo.pop_front());
      end
      if (evt_started && !planning && cycle >= evt_start_cycle + WARM_CLOCKS &&
          txd_lo_pending != expected_pending(
              cycle
          ))
        fail($sformatf(
             "lo_pending %0d at cycle %0d, expected %0d",
             txd_lo_pending,
             cycle,
             expected_pending(
                 cycle
             )
             ));
      reads_done_due = last_issue_cycle == cycle - GBF_RXD_LATENCY - 1 &&
          !(abort_cycle >= last_issue_cycle && abort_cycle < cycle);
      if (txd_reads_done != reads_done_due)
        fail($sformatf(
             "reads_done %0b at cycle %0d, expected %0b", txd_reads_done, cycle, reads_done_due));
      if (txd_reads_done) reads_done_seen++;

      // Sample this clock for the next one
      next_index = issued;
      running = evt_started && !planning && !aborted && issued < exp_total;
      committed = 1'b0;
      if (running) begin
        limit = exp_lo[next_index] + cfg_span;
        committed = win_commit >= limit || win_commit == cfg_samples;
      end
      past_running <= running;
      past_budget <= running && committed;
      past_gate_open <= running && committed && cycle >= evt_start_cycle + WARM_CLOCKS &&
          rxd_row_ready && cmp_room >= 4 * cfg_lines + 64 && !seq_evt_abort && !seq_evt_start;
      past_row_ready <= rxd_row_ready;
      past_next_nappe <= txd_next_nappe;
      past_commit <= win_commit;
      past_room <= cmp_room;
      past_abort <= seq_evt_abort;
      past_start <= seq_evt_start;
      if (txd_tbl_sbe != 16'd0 || txd_tbl_dbe != 16'd0 || txd_tbl_err_addr != 16'd0)
        fail($sformatf(
             "table error reported without an injected error: sbe %h dbe %h addr %h",
             txd_tbl_sbe,
             txd_tbl_dbe,
             txd_tbl_err_addr
             ));
      if (seq_evt_abort) begin
        aborted = 1'b1;
        abort_cycle = cycle;
      end
      if (seq_evt_start) begin
        issued = 0;
        aborted = 1'b0;
        exp_busy = 0;
        exp_budget = 0;
        evt_started = 1'b1;
        evt_start_cycle = cycle;
        issue_cycle.delete();
        issue_lo.delete();
      end
    end
  end

  // Wait for a number of clocks
  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  // Run one event; abort_at < 0 lets it complete
  int next_event_id;

  bit reset_first;

  task automatic run_event(int origin, int az0, int el0, int width, int height, int nappes,
                           int abort_at);
    int lines;
    int reads_before;
    longint last_lo;
    reads_before = reads_done_seen;
    lines = width * height;
    planning = 1'b1;
    cfg_lines  <= 8'(lines);
    cfg_nappes <= 10'(nappes);
    clocks(2);
    plan_event(origin, az0, el0, width, height, nappes);
    last_lo = exp_lo[exp_total-1];
    if (cfg_samples < last_lo) fail("planned event has lo past SAMPLES");
    $display("event %0d: origin %0d, %0d lines (%0dx%0d from %0d,%0d), %0d nappes%s",
             next_event_id, origin, lines, width, height, az0, el0, nappes,
             abort_at >= 0 ? $sformatf(", abort after %0d points", abort_at) : "");
    seq_evt_id <= 8'(next_event_id);
    seq_evt_origin <= 6'(origin);
    seq_evt_az0 <= 6'(az0);
    seq_evt_el0 <= 6'(el0);
    seq_evt_width <= 7'(width);
    seq_evt_height <= 7'(height);
    if (reset_first) begin
      rst_n <= 1'b1;
      tb_reset = 1'b0;
    end
    seq_evt_start <= 1'b1;
    clocks(1);
    seq_evt_start <= 1'b0;
    clocks(1);
    planning = 1'b0;
    next_event_id++;
    if (abort_at >= 0) begin
      while (issued < abort_at) clocks(1);
      seq_evt_abort <= 1'b1;
      clocks(1);
      seq_evt_abort <= 1'b0;
      clocks(3 * GBF_RXD_LATENCY);
    end else begin
      while (reads_done_seen == reads_before) clocks(1);
      clocks(4);
    end
    clocks(3);
    if (txd_busy_cycles != exp_busy || txd_budget_cycles != exp_budget)
      fail($sformatf(
           "counts busy %0d budget %0d, expected %0d %0d",
           txd_busy_cycles,
           txd_budget_cycles,
           exp_busy,
           exp_budget
           ));
    $display("  %0d points issued, busy %0d of %0d budgeted cycles, %0d open-gate clocks checked",
             issued, txd_busy_cycles, txd_budget_cycles, gate_checks);
  endtask

  // Draw a realistic nappe grid for 2 to 15 cm
  task automatic draw_depth(int nappes);
    real r0_mm;
    real r1_mm;
    real dr;
    r0_mm = 20.0 + urange(0, 90);
    r1_mm = r0_mm + urange(5, 150 - int'(r0_mm));
    dr = (r1_mm - r0_mm) / SAMPLE_MM / (nappes > 1 ? nappes - 1 : 1);
    cfg_r0 <= 16'(q4(r0_mm / SAMPLE_MM));
    cfg_dr <= 12'(q4(dr > 255.0 ? 255.0 : dr));
    cfg_step <= 13'(2 * q4(dr > 255.0 ? 255.0 : dr));
    cfg_span <= 11'd330;
    cfg_pitch <= 16'(int'(PITCH_SAMPLES * 4096.0));
    cfg_samples <= 14'd8192;
  endtask

  // Draw arbitrary radii and pitch within the range checks
  task automatic draw_arbitrary(int nappes);
    int r0;
    int dr_max;
    r0 = urange(0, 65535);
    dr_max = (65535 - r0) / (nappes > 1 ? nappes - 1 : 1);
    cfg_r0 <= 16'(r0);
    cfg_dr <= 12'(urange(0, dr_max > 4095 ? 4095 : dr_max));
    cfg_pitch <= 16'($urandom);
    cfg_step <= 13'(urange(0, 64));
    cfg_span <= 11'(urange(1, 1024));
    cfg_samples <= 14'd8192;
  endtask

  // Pick a line group inside the 64 x 64 grid
  task automatic draw_group(output int az0, output int el0, output int width, output int height,
                            input int max_lines);
    width = urange(1, 16);
    height = urange(1, max_lines / width > 8 ? 8 : (max_lines / width < 1 ? 1 : max_lines / width));
    az0 = urange(0, 64 - width);
    el0 = urange(0, 64 - height);
  endtask

  // Transmit delays for every kind of origin, gates open
  task automatic test_transmit();
    int az0;
    int el0;
    int width;
    int height;
    int nappes;
    int origin;
    commit_mode = 1;
    row_mode = 0;
    room_mode = 0;
    make_sector_tables();
    make_origin_set();
    load_geometry_tables();
    for (int k = 0; k < 12; k++) begin
      nappes = urange(2, 40);
      draw_depth(nappes);
      draw_group(az0, el0, width, height, 32);
      case (k % 4)
        0: origin = 0;
        1: origin = urange(1, 16);
        2: origin = urange(17, 41);
        default: origin = urange(42, 63);
      endcase
      if (origin >= 42) draw_arbitrary(nappes);
      clocks(1);
      run_event(origin, az0, el0, width, height, nappes, -1);
    end
    $display("arbitrary line tables");
    make_random_line_tables();
    load_geometry_tables();
    for (int k = 0; k < 6; k++) begin
      nappes = urange(2, 30);
      draw_arbitrary(nappes);
      draw_group(az0, el0, width, height, 32);
      clocks(1);
      run_event(urange(0, 63), az0, el0, width, height, nappes, -1);
    end
  endtask

  // Gate, abort, read tracking and counts under random flow control
  task automatic test_gate();
    int az0;
    int el0;
    int width;
    int height;
    int nappes;
    commit_mode = 2;
    row_mode = 1;
    room_mode = 1;
    make_sector_tables();
    make_origin_set();
    load_geometry_tables();
    for (int k = 0; k < 10; k++) begin
      nappes = urange(3, 30);
      draw_depth(nappes);
      draw_group(az0, el0, width, height, (k % 3 == 0) ? 4 : 24);
      clocks(1);
      run_event(urange(0, 41), az0, el0, width, height, nappes, (k % 4 == 1) ? urange(
                1, nappes * width * height - 1) : -1);
    end
    $display("abort before the first point, then a full event");
    nappes = 6;
    draw_depth(nappes);
    draw_group(az0, el0, width, height, 8);
    clocks(1);
    run_event(0, az0, el0, width, height, nappes, 0);
    run_event(17, az0, el0, width, height, nappes, -1);
    $display("one line per group, every clock a new nappe");
    commit_mode = 1;
    row_mode = 0;
    room_mode = 0;
    draw_depth(60);
    clocks(1);
    run_event(3, 10, 20, 1, 1, 60, -1);
  endtask

  // A core reset in mid-event, then an event started in the first clock
  // after the reset ends
  task automatic test_reset();
    int az0;
    int el0;
    int width;
    int height;
    commit_mode = 2;
    row_mode = 1;
    room_mode = 1;
    make_sector_tables();
    make_origin_set();
    load_geometry_tables();
    for (int k = 0; k < 3; k++) begin
      draw_depth(20);
      draw_group(az0, el0, width, height, 12);
      clocks(1);
      fork
        run_event(urange(0, 41), az0, el0, width, height, 20, 1 << 30);
        begin
          while (issued < 2 * width * height + k) clocks(1);
          clocks(k);
        end
      join_any
      disable fork;
      $display("  reset after %0d points", issued);
      rst_n <= 1'b0;
      tb_reset = 1'b1;
      seq_evt_start <= 1'b0;
      clocks(3);
      reset_first = 1'b1;
      run_event(urange(0, 41), az0, el0, width, height, 20, -1);
      reset_first = 1'b0;
    end
  endtask

  initial begin
    tbl_ld_en = 1'b0;
    tbl_ld_sel = '0;
    tbl_ld_addr = '0;
    tbl_ld_data = '0;
    seq_evt_start = 1'b0;
    seq_evt_abort = 1'b0;
    seq_evt_id = '0;
    seq_evt_origin = '0;
    seq_evt_az0 = '0;
    seq_evt_el0 = '0;
    seq_evt_width = 7'd1;
    seq_evt_height = 7'd1;
    cfg_lines = 8'd1;
    cfg_nappes = 10'd1;
    cfg_samples = 14'd16;
    cfg_step = '0;
    cfg_span = 11'd1;
    cfg_r0 = '0;
    cfg_dr = '0;
    cfg_pitch = '0;
    commit_mode = 0;
    row_mode = 0;
    room_mode = 0;
    reset_first = 1'b0;
    planning = 1'b1;
    monitor_on = 1'b0;
    tb_reset = 1'b0;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "txd_transmit";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("%s: seed %0d", test_name, seed);
    clocks(3);
    rst_n <= 1'b1;
    clocks(3);
    monitor_on = 1'b1;
    case (test_name)
      "txd_transmit": test_transmit();
      "txd_gate": test_gate();
      "txd_reset": test_reset();
      default: fail("unknown test");
    endcase
    clocks(10);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
