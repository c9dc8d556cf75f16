// Receive delay testbench
`timescale 1ns / 1ps
`include "gbf_build.vh"

module tb_rxd;

  // The checks compare port values with 64-bit model values, the monitor
  // keeps its bookkeeping in blocking assignments, and integer indices use
  // only their low bits.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam int IW = GBF_D_W + 1;
  localparam int NCH = GBF_N_CH;
  localparam int WARM_CLOCKS = 40;
  localparam int WATCHDOG_CLOCKS = 4_000_000;
  localparam int FETCH_CLOCKS = GBF_QUAD / 16;

  // Clock and reset
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  // Inputs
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
  logic [7:0] cfg_lines;
  logic [9:0] cfg_nappes;
  logic [13:0] cfg_samples;
  logic [12:0] cfg_step;
  logic [10:0] cfg_span;
  logic [15:0] cfg_r0;
  logic [11:0] cfg_dr;
  logic [15:0] cfg_pitch;
  logic [7:0] cfg_fnum;
  logic [14:0] win_commit;
  logic [10:0] cmp_room;

  // Issue side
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

  // Receive side
  logic rxd_row_ready;
  logic rxd_rd_valid;
  logic [NCH*IW-1:0] rxd_rd_index;
  logic [NCH-1:0] rxd_rd_outwin;
  logic [NCH-1:0] rxd_rd_outap;
  logic [8:0] rxd_fp_nappe;
  logic [6:0] rxd_fp_line;
  logic [7:0] rxd_fp_evt_id;
  logic rxd_fp_first;
  logic rxd_fp_last;
  logic [15:0] rxd_tbl_sbe;
  logic [7:0] rxd_tbl_sbe_count;
  logic [15:0] rxd_tbl_dbe;
  logic [15:0] rxd_tbl_err_addr;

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

  gbf_rxd u_rxd (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbl_ld_en       (tbl_ld_en),
      .tbl_ld_sel      (tbl_ld_sel),
      .tbl_ld_addr     (tbl_ld_addr),
      .tbl_ld_data     (tbl_ld_data),
      .seq_evt_start   (seq_evt_start),
      .seq_evt_abort   (seq_evt_abort),
      .cfg_nappes      (cfg_nappes),
      .cfg_span        (cfg_span),
      .cfg_samples     (cfg_samples),
      .cfg_pitch       (cfg_pitch),
      .cfg_fnum        (cfg_fnum),
      .txd_fp_valid    (txd_fp_valid),
      .txd_fp_nappe    (txd_fp_nappe),
      .txd_fp_line     (txd_fp_line),
      .txd_fp_evt_id   (txd_fp_evt_id),
      .txd_fp_first    (txd_fp_first),
      .txd_fp_last     (txd_fp_last),
      .txd_fp_tx       (txd_fp_tx),
      .txd_fp_lo       (txd_fp_lo),
      .txd_fp_kt       (txd_fp_kt),
      .txd_fp_kp       (txd_fp_kp),
      .txd_fp_r        (txd_fp_r),
      .txd_next_nappe  (txd_next_nappe),
      .rxd_row_ready   (rxd_row_ready),
      .rxd_rd_valid    (rxd_rd_valid),
      .rxd_rd_index    (rxd_rd_index),
      .rxd_rd_outwin   (rxd_rd_outwin),
      .rxd_rd_outap    (rxd_rd_outap),
      .rxd_fp_nappe    (rxd_fp_nappe),
      .rxd_fp_line     (rxd_fp_line),
      .rxd_fp_evt_id   (rxd_fp_evt_id),
      .rxd_fp_first    (rxd_fp_first),
      .rxd_fp_last     (rxd_fp_last),
      .rxd_tbl_sbe     (rxd_tbl_sbe),
      .rxd_tbl_sbe_count(rxd_tbl_sbe_count),
      .rxd_tbl_dbe     (rxd_tbl_dbe),
      .rxd_tbl_err_addr(rxd_tbl_err_addr)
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

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit starts_with(string text, string prefix);
    return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // Reference table, REF[n][q] = round(16 |R_n D_q|)
  int ref_table[0:GBF_MAX_NAPPES-1][0:GBF_QUAD-1];

  task automatic make_ref(int nappes, real pitch);
    real r;
    real x;
    real y;
    int  qi;
    int  qj;
    int  value;
    for (int n = 0; n < nappes; n++) begin
      r = (cfg_r0 + real'(n) * cfg_dr) / 16.0;
      for (int q = 0; q < GBF_QUAD; q++) begin
        qi = q % GBF_QCOLS;
        qj = q / GBF_QCOLS;
        x = pitch * (2 * qi + 1) / 2.0;
        y = (GBF_ROWS > 1) ? pitch * (2 * qj + 1) / 2.0 : 0.0;
        value = int'($floor(16.0 * $sqrt(r * r + x * x + y * y) + 0.5));
        ref_table[n][q] = value > 65535 ? 65535 : value;
      end
    end
  endtask

  task automatic load_ref(int nappes);
    for (int n = 0; n < nappes; n++) begin
      for (int q = 0; q < GBF_QUAD; q++) load_word(GBF_TBL_REF, n * GBF_QUAD + q, ref_table[n][q]);
    end
    load_end();
  endtask

  // Planned points of the event
  int exp_total;
  int exp_lines;
  int exp_nappes;
  int exp_origin;
  int exp_nappe[$];
  int exp_line[$];
  longint exp_tx[$];
  longint exp_kt[$];
  longint exp_kp[$];
  longint exp_lo[$];
  longint exp_r[$];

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
    exp_total  = nappes * lines;
    exp_lines  = lines;
    exp_nappes = nappes;
    exp_origin = origin;
  endtask

  // Index range of a nappe over every line and element, lo taken as zero
  task automatic nappe_range(int nappe, output longint low, output longint high);
    longint index;
    bit outwin;
    int k;
    low  = 64'sh7fffffffffffffff;
    high = -64'sh7fffffffffffffff;
    for (int l = 0; l < exp_lines; l++) begin
      k = nappe * exp_lines + l;
      for (int e = 0; e < NCH; e += 1) begin
        int qi;
        int qj;
        model_quadrant(e % GBF_COLS, e / GBF_COLS, GBF_COLS, GBF_ROWS, qi, qj);
        model_receive(exp_tx[k], 0, exp_kt[k], exp_kp[k], ref_table[nappe][qj*GBF_QCOLS+qi],
                      e % GBF_COLS, e / GBF_COLS, GBF_COLS, GBF_ROWS, 1 << 20, 1 << 20, index,
                      outwin);
        if (index < low) low = index;
        if (index > high) high = index;
      end
    end
  endtask

  // Flow control
  // Commit: 0 holds, 1 random frames, 2 random frames up to a hold point, then
  // everything at once, 3 everything from the start of the event.
  int commit_mode;
  int commit_percent;
  int commit_hold;
  bit commit_release;
  int room_mode;
  bit planning;
  bit monitor_on;
  bit tb_reset;
  int evt_start_cycle;
  bit evt_started;
  int room_hold;

  always @(posedge clk) begin
    if (commit_mode == 3) begin
      win_commit <= {1'b0, cfg_samples};
    end else if (commit_mode == 0 || !evt_started || planning || cycle < evt_start_cycle + WARM_CLOCKS) begin
      win_commit <= '0;
    end else if (commit_mode == 2 && commit_release) begin
      win_commit <= {1'b0, cfg_samples};
    end else if (commit_mode == 2 && win_commit + 15'd16 > commit_hold) begin
      win_commit <= win_commit;
    end else if (win_commit < {1'b0, cfg_samples} && urange(0, 99) < commit_percent) begin
      win_commit <= win_commit + 15'd16;
    end
  end

  always @(posedge clk) begin
    if (room_mode == 0) begin
      cmp_room <= 11'd1024;
    end else if (room_hold > 0) begin
      room_hold <= room_hold - 1;
    end else if (urange(0, 99) < 3) begin
      cmp_room  <= 11'(urange(0, 4 * cfg_lines + 63));
      room_hold <= urange(1, 12);
    end else begin
      cmp_room <= 11'(urange(4 * cfg_lines + 64, 1024));
    end
  end

  // Monitor
  int issued;
  bit aborted;
  int inflight_cycle[$];
  int inflight_point[$];
  int results;
  longint out_low;
  longint out_high;
  longint out_samples;
  longint out_aperture;
  longint elements_checked;
  int stall_count;
  int stall_window;
  int stall_oldest;
  int stall_middle;
  int stall_newest;
  int stall_max;
  int stall_limit;
  bit past_candidate;
  bit past_first_of_nappe;
  bit past_room_ok;
  bit past_issue;
  int back_to_back;
  int reads_done_seen;
  int sbe_seen;
  int sbe_words;
  int dbe_seen;
  int last_err_addr;
  bit expect_table_error;

  // Compare one read with the model
  task automatic check_result(int k);
    longint index;
    longint rel;
    bit outwin;
    bit in_aperture;
    int qi;
    int qj;
    int col;
    int row;
    int n;
    n = exp_nappe[k];
    if (rxd_fp_nappe != n || rxd_fp_line != exp_line[k] || rxd_fp_evt_id != seq_evt_id ||
        rxd_fp_first != (k == 0) || rxd_fp_last != (k == exp_total - 1))
      fail($sformatf(
           "read %0d has sideband %0d/%0d, expected %0d/%0d",
           k,
           rxd_fp_nappe,
           rxd_fp_line,
           n,
           exp_line[k]
           ));
    for (int e = 0; e < NCH; e++) begin
      col = e % GBF_COLS;
      row = e / GBF_COLS;
      model_quadrant(col, row, GBF_COLS, GBF_ROWS, qi, qj);
      model_receive(exp_tx[k], exp_lo[k], exp_kt[k], exp_kp[k], ref_table[n][qj*GBF_QCOLS+qi], col,
                    row, GBF_COLS, GBF_ROWS, cfg_span, cfg_samples, index, outwin);
      in_aperture = model_inside(exp_r[k], cfg_fnum, cfg_pitch, qi, qj, GBF_ROWS);
      if (rxd_rd_index[e*IW+:IW] != IW'(index) || rxd_rd_outwin[e] != outwin ||
          rxd_rd_outap[e] != !in_aperture)
        fail($sformatf(
             "nappe %0d line %0d element %0d: index %0d outwin %0b outap %0b, expected %0d %0b %0b (idx %0d)",
             n,
             exp_line[k],
             e,
             rxd_rd_index[e*IW+:IW],
             rxd_rd_outwin[e],
             rxd_rd_outap[e],
             index & ((64'd1 << IW) - 1),
             outwin,
             !in_aperture,
             index
             ));
      rel = index - exp_lo[k];
      if (rel < 0) out_low++;
      else if (rel >= cfg_span) out_high++;
      else if (index >= cfg_samples) out_samples++;
      if (!in_aperture) out_aperture++;
      elements_checked++;
    end
  endtask

  always @(posedge clk) begin
    bit committed;
    bit room_ok;
    int next_nappe;
    if (tb_reset) begin
      issued = 0;
      aborted = 1'b1;
      evt_started = 1'b0;
      inflight_cycle.delete();
      inflight_point.delete();
      stall_count = 0;
      past_candidate <= 1'b0;
    end else if (monitor_on) begin
      // Points entering from the issue gate
      if (txd_fp_valid) begin
        if (issued >= exp_total) fail("more points issued than planned");
        if (txd_fp_nappe != exp_nappe[issued] || txd_fp_line != exp_line[issued] || model_signed(
                txd_fp_tx, 18
            ) != exp_tx[issued] || model_signed(
                txd_fp_kt, 16
            ) != exp_kt[issued] || model_signed(
                txd_fp_kp, 16
            ) != exp_kp[issued] || txd_fp_lo != exp_lo[issued] || txd_fp_r != 16'(exp_r[issued]))
          fail($sformatf(
               "issued point %0d (nappe %0d line %0d) differs from the model",
               issued,
               exp_nappe[issued],
               exp_line[issued]
               ));
        inflight_cycle.push_back(cycle);
        inflight_point.push_back(issued);
        issued = issued + 1;
      end

      // Reads, exactly GBF_RXD_LATENCY clocks later
      if (inflight_cycle.size() > 0 && inflight_cycle[0] + GBF_RXD_LATENCY < cycle)
        fail($sformatf("no read for point %0d", inflight_point[0]));
      if (rxd_rd_valid) begin
        if (inflight_cycle.size() == 0) fail("read without an issued point");
        if (inflight_cycle[0] + GBF_RXD_LATENCY != cycle)
          fail($sformatf(
               "read of point %0d after %0d clocks", inflight_point[0], cycle - inflight_cycle[0]));
        void'(inflight_cycle.pop_front());
        check_result(inflight_point.pop_front());
        results++;
      end

      // Row stalls: clocks in which the next nappe was committed and had room
      if (past_candidate && !txd_fp_valid) begin
        if (past_first_of_nappe) stall_count++;
        else if (past_room_ok) fail($sformatf("issue stalled inside nappe at point %0d", issued));
      end
      if (txd_fp_valid && issued > 0 && (issued - 1) % exp_lines == 0) begin
        if (stall_count > stall_max) stall_max = stall_count;
        if (past_issue && issued > 1) back_to_back++;
        if (exp_lines >= 3 && stall_count > stall_limit)
          fail($sformatf(
               "nappe %0d waited %0d clocks for its row, limit %0d",
               exp_nappe[issued-1],
               stall_count,
               stall_limit
               ));
        stall_window = stall_window - stall_oldest + stall_count;
        stall_oldest = stall_middle;
        stall_middle = stall_newest;
        stall_newest = stall_count;
        if (stall_window > 3 * stall_limit)
          fail($sformatf(
               "nappes up to %0d waited %0d clocks in three, limit %0d",
               exp_nappe[issued-1],
               stall_window,
               3 * stall_limit
               ));
        stall_count = 0;
      end

      // Table errors only where injected
      if (rxd_tbl_sbe != 16'd0 || rxd_tbl_dbe != 16'd0 || txd_tbl_sbe != 16'd0 ||
          txd_tbl_dbe != 16'd0) begin
        if (!expect_table_error)
          fail($sformatf(
               "table error without an injected error: rxd %h %h txd %h %h at %0d %0d",
               rxd_tbl_sbe,
               rxd_tbl_dbe,
               txd_tbl_sbe,
               txd_tbl_dbe,
               rxd_tbl_err_addr,
               txd_tbl_err_addr
               ));
        if (rxd_tbl_sbe[GBF_TBL_REF]) sbe_seen++;
        sbe_words += int'(rxd_tbl_sbe_count);
        if (rxd_tbl_dbe[GBF_TBL_REF]) dbe_seen++;
        last_err_addr = rxd_tbl_err_addr;
      end
      if (txd_reads_done) reads_done_seen++;

      // Sample this clock
      committed = 1'b0;
      room_ok   = cmp_room >= 4 * cfg_lines + 64;
      if (evt_started && !planning && !aborted && issued < exp_total) begin
        committed = win_commit >= exp_lo[issued] + cfg_span || win_commit == cfg_samples;
      end
      next_nappe = (issued < exp_total) ? exp_nappe[issued] : 0;
      past_candidate <= committed && room_ok && next_nappe > 0 && !seq_evt_abort &&
          cycle >= evt_start_cycle + WARM_CLOCKS;
      past_first_of_nappe <= issued % exp_lines == 0;
      past_room_ok <= room_ok;
      past_issue <= txd_fp_valid;
      if (seq_evt_abort) aborted = 1'b1;
      if (seq_evt_start) begin
        issued = 0;
        aborted = 1'b0;
        evt_started = 1'b1;
        evt_start_cycle = cycle;
        stall_count = 0;
        stall_window = 0;
        stall_oldest = 0;
        stall_middle = 0;
        stall_newest = 0;
      end
    end
  end

  // Set up the configuration and run one event
  int next_event_id;
  int commit_hold_points;
  longint placed_lo0;
  longint placed_step;

  // Plan the event and set its fields, ready for the start pulse
  task automatic prepare_event(int origin, int az0, int el0, int width, int height);
    planning = 1'b1;
    cfg_lines <= 8'(width * height);
    clocks(2);
    plan_event(origin, az0, el0, width, height, cfg_nappes);
    stall_limit = 4 + ((FETCH_CLOCKS > exp_lines) ? FETCH_CLOCKS - exp_lines : 0);
    seq_evt_id <= 8'(next_event_id);
    seq_evt_origin <= 6'(origin);
    seq_evt_az0 <= 6'(az0);
    seq_evt_el0 <= 6'(el0);
    seq_evt_width <= 7'(width);
    seq_evt_height <= 7'(height);
  endtask

  // Pulse the start, already driven for the next clock when now is set
  task automatic start_event(bit now);
    if (!now) seq_evt_start <= 1'b1;
    clocks(1);
    seq_evt_start <= 1'b0;
    clocks(1);
    planning = 1'b0;
    next_event_id++;
  endtask

  task automatic run_event(int origin, int az0, int el0, int width, int height, int abort_at);
    prepare_event(origin, az0, el0, width, height);
    start_event(1'b0);
    finish_event(abort_at);
  endtask

  // Wait for the end of the event, or abort it after a number of points
  task automatic finish_event(int abort_at);
    int reads_before;
    int results_before;
    reads_before   = reads_done_seen;
    results_before = results - issued;
    if (abort_at >= 0) begin
      while (issued < abort_at) clocks(1);
      seq_evt_abort <= 1'b1;
      clocks(1);
      seq_evt_abort <= 1'b0;
      clocks(2 * GBF_RXD_LATENCY);
    end else begin
      while (reads_done_seen == reads_before) begin
        if (commit_mode == 2 && !commit_release && issued >= commit_hold_points) begin
          clocks(60);
          commit_release = 1'b1;
        end
        clocks(1);
      end
      clocks(4);
      if (results - results_before != exp_total)
        fail($sformatf("%0d reads for %0d points", results - results_before, exp_total));
    end
    if (inflight_cycle.size() != 0) fail("reads missing at the end of the event");
    planning = 1'b1;
    $display("  %0d points, %0d elements checked so far, worst row wait %0d clocks", issued,
             elements_checked, stall_max);
  endtask

  // Geometry of an event: depth from r0_mm to r1_mm over the nappes
  task automatic set_depth(real r0_mm, real r1_mm, int nappes, int span);
    real dr;
    dr = (r1_mm - r0_mm) / SAMPLE_MM / (nappes > 1 ? nappes - 1 : 1);
    if (dr > 255.0) dr = 255.0;
    cfg_nappes <= 10'(nappes);
    cfg_r0 <= 16'(q4(r0_mm / SAMPLE_MM));
    cfg_dr <= 12'(q4(dr));
    cfg_step <= 13'(2 * q4(dr));
    cfg_span <= 11'(span);
    cfg_pitch <= 16'(int'(PITCH_SAMPLES * 4096.0 + 0.5));
    cfg_samples <= 14'd8192;
    clocks(1);
  endtask

  // Place the window on the nappes: lo_0 and STEP from the index spread of
  // the first and last nappe, SAMPLES past the last one. A span of 0 takes
  // half the first nappe's spread and centres it, so the window cuts both
  // ends. With samples_mid, SAMPLES falls inside the last nappe's spread.
  task automatic place_window(int origin, int az0, int el0, int width, int height, int margin,
                              int span, bit samples_mid);
    longint low0;
    longint high0;
    longint low1;
    longint high1;
    longint step;
    longint lo0;
    longint last_lo;
    longint samples;
    plan_event(origin, az0, el0, width, height, cfg_nappes);
    nappe_range(0, low0, high0);
    nappe_range(cfg_nappes - 1, low1, high1);
    if (span == 0) begin
      span = int'((high0 - low0) / 2);
      if (span < 4) span = 4;
      margin = -int'((high0 - low0) / 4);
    end
    lo0 = low0 - margin;
    if (lo0 < 0) lo0 = 0;
    step = (cfg_nappes > 1) ? ((low1 - low0) * 16) / (cfg_nappes - 1) : 0;
    if (step < 0) step = 0;
    if (step > 8191) step = 8191;
    org_lo0[origin] = int'(lo0);
    placed_lo0 = lo0;
    placed_step = step;
    load_word(GBF_TBL_ORIGIN, 4 * origin + 3, (org_st[origin] & 32'h3ffff) | (int'(lo0) << 18));
    load_end();
    cfg_step <= 13'(step);
    cfg_span <= 11'(span);
    last_lo = lo0 + (((cfg_nappes - 1) * step) >>> 4);
    if (samples_mid) samples = ((low1 + high1) / 32) * 16;
    else samples = ((last_lo + span + 15) / 16) * 16;
    if (samples > 8192) samples = 8192;
    if (samples < 16) samples = 16;
    cfg_samples <= 14'(samples);
    clocks(1);
    $display(
        "event %0d: origin %0d, %0dx%0d lines from %0d,%0d, %0d nappes r0 %0d dr %0d, lo0 %0d step %0d span %0d samples %0d fnum %0d",
        next_event_id, origin, width, height, az0, el0, cfg_nappes, cfg_r0, cfg_dr, lo0, step,
        span, samples, cfg_fnum);
  endtask

  // Full configuration of one event from the geometry, then run it
  task automatic geometry_event(int origin, int az0, int el0, int width, int height, int nappes,
                                real r0_mm, real r1_mm, int span, int margin, int fnum,
                                bit samples_mid, int abort_at);
    set_depth(r0_mm, r1_mm, nappes, span);
    cfg_fnum <= 8'(fnum);
    clocks(1);
    make_ref(nappes, PITCH_SAMPLES);
    load_ref(nappes);
    cfg_lines <= 8'(width * height);
    clocks(1);
    place_window(origin, az0, el0, width, height, margin, span, samples_mid);
    run_event(origin, az0, el0, width, height, abort_at);
  endtask

  // Random lines and nappes over the sector, 2 to 15 cm
  task automatic test_random();
    int  az0;
    int  el0;
    int  width;
    int  height;
    int  nappes;
    real r0_mm;
    commit_mode = 1;
    room_mode   = 1;
    for (int k = 0; k < 8; k++) begin
      nappes = urange(6, 30);
      width = urange(1, 8);
      height = urange(1, 3);
      az0 = urange(0, 64 - width);
      el0 = urange(0, 64 - height);
      r0_mm = 20.0 + ((k % 3 == 1) ? urange(0, 5) : urange(0, 100));
      commit_percent = urange(5, 100);
      geometry_event(urange(0, 41), az0, el0, width, height, nappes, r0_mm, r0_mm + urange(
                     5, 150 - int'(r0_mm)), (k % 2 == 0) ? 0 : urange(200, 400), urange(0, 40),
                     (k % 3 == 0) ? 0 : ((k % 3 == 1) ? urange(200, 255) : urange(16, 64)), k == 3,
                     (k == 5) ? urange(1, nappes * width * height - 1) : -1);
    end
    if (out_low + out_high + out_samples == 0) fail("no element fell out of the window");
    if (out_aperture == 0) fail("no element fell outside the aperture");
  endtask

  // Wide steering in the near field with a tight span
  task automatic test_nearfield();
    commit_mode = 1;
    commit_percent = 30;
    room_mode = 0;
    geometry_event(0, 0, 0, 4, 2, 12, 8.0, 25.0, 0, 0, 0, 0, -1);
    geometry_event(0, 60, 62, 4, 2, 12, 8.0, 25.0, 0, 0, 0, 0, -1);
    geometry_event(urange(1, 16), 0, 60, 4, 4, 10, 5.0, 20.0, 0, 0, 24, 0, -1);
    $display("out of window: %0d below lo, %0d at or past SPAN, %0d past SAMPLES", out_low,
             out_high, out_samples);
    if (out_low == 0 || out_high == 0)
      fail("near-field case did not leave the window on both sides");
  endtask

  // Sixteen lines, the last nappes committed together
  task automatic test_lines16();
    commit_mode = 2;
    commit_percent = 40;
    room_mode = 0;
    commit_release = 1'b0;
    cfg_nappes <= 10'd48;
    clocks(1);
    set_depth(40.0, 120.0, 48, 330);
    cfg_fnum <= 8'd32;
    make_ref(48, PITCH_SAMPLES);
    load_ref(48);
    cfg_lines <= 8'd16;
    clocks(1);
    place_window(0, 24, 28, 4, 4, 20, 330, 0);
    commit_hold = int'(placed_lo0 + ((24 * placed_step) >>> 4) + cfg_span - 1);
    commit_hold_points = 24 * 16;
    run_event(0, 24, 28, 4, 4, -1);
    $display("%0d nappes began in the clock after the previous nappe's last point", back_to_back);
    if (back_to_back < 23) fail("the last nappes did not issue back to back");
    $display("FIGURE rxd_row_wait_max %0d limit 4", stall_max);
  endtask

  // A point near the deepest nappe at wide steering, past the last sample
  task automatic test_deep();
    commit_mode = 1;
    commit_percent = 50;
    room_mode = 0;
    geometry_event(0, 0, 30, 2, 2, 24, 120.0, 150.0, 330, 20, 32, 1, -1);
    geometry_event(urange(17, 41), 60, 2, 4, 1, 24, 110.0, 150.0, 330, 20, 0, 1, -1);
    $display("out of window: %0d below lo, %0d at or past SPAN, %0d past SAMPLES", out_low,
             out_high, out_samples);
    if (out_samples == 0) fail("no index past the last sample");
  endtask

  // Table errors in a reference lane
  task automatic test_table_error();
    int word;
    int lane;
    int row_word;
    commit_mode = 1;
    commit_percent = 50;
    room_mode = 0;
    set_depth(30.0, 60.0, 8, 330);
    cfg_fnum <= 8'd0;
    make_ref(8, PITCH_SAMPLES);
    load_ref(8);
    cfg_lines <= 8'd2;
    clocks(1);
    place_window(0, 30, 30, 2, 1, 20, 330, 0);
    word = 3 * GBF_QUAD + 5;
    row_word = word / 16;
    expect_table_error = 1'b1;
    u_rxd.u_ref.g_lane[5].u_lane.u_ram.g_behavioural.mem[row_word][7] =
        !u_rxd.u_ref.g_lane[5].u_lane.u_ram.g_behavioural.mem[row_word][7];
    u_rxd.u_ref.g_lane[9].u_lane.u_ram.g_behavioural.mem[row_word][3] =
        !u_rxd.u_ref.g_lane[9].u_lane.u_ram.g_behavioural.mem[row_word][3];
    sbe_words = 0;
    run_event(0, 30, 30, 2, 1, -1);
    if (sbe_seen != 1 || last_err_addr != word)
      fail($sformatf(
           "single-bit error seen %0d times at %0d, expected once at %0d",
           sbe_seen,
           last_err_addr,
           word
           ));
    if (sbe_words != 2) fail($sformatf("%0d corrected words counted, expected 2", sbe_words));
    $display("two lanes corrected in one clock, %0d words counted", sbe_words);
    $display("single-bit error corrected and reported at word %0d", word);
    commit_mode = 0;
    word = GBF_QUAD + 5;
    row_word = word / 16;
    u_rxd.u_ref.g_lane[5].u_lane.u_ram.g_behavioural.mem[row_word][1] =
        !u_rxd.u_ref.g_lane[5].u_lane.u_ram.g_behavioural.mem[row_word][1];
    u_rxd.u_ref.g_lane[5].u_lane.u_ram.g_behavioural.mem[row_word][9] =
        !u_rxd.u_ref.g_lane[5].u_lane.u_ram.g_behavioural.mem[row_word][9];
    seq_evt_start <= 1'b1;
    clocks(1);
    seq_evt_start <= 1'b0;
    while (dbe_seen == 0 && cycle < WATCHDOG_CLOCKS) clocks(1);
    if (last_err_addr != word)
      fail($sformatf("double-bit error reported at %0d, expected %0d", last_err_addr, word));
    $display("double-bit error reported at word %0d", word);
    seq_evt_abort <= 1'b1;
    clocks(1);
    seq_evt_abort <= 1'b0;
    clocks(20);
  endtask

  // A core reset in mid-event, and a new event in the first clock after it
  task automatic test_reset();
    commit_mode = 1;
    commit_percent = 60;
    room_mode = 0;
    set_depth(30.0, 90.0, 16, 330);
    cfg_fnum <= 8'd40;
    make_ref(16, PITCH_SAMPLES);
    load_ref(16);
    cfg_lines <= 8'd8;
    clocks(1);
    place_window(0, 10, 20, 4, 2, 20, 330, 0);
    prepare_event(0, 10, 20, 4, 2);
    start_event(1'b0);
    while (issued < exp_total / 2) clocks(1);
    clocks(3);
    $display("reset after %0d points, with points in flight and rows in the fetch", issued);
    rst_n <= 1'b0;
    tb_reset = 1'b1;
    clocks(4);
    prepare_event(0, 10, 20, 4, 2);
    rst_n <= 1'b1;
    seq_evt_start <= 1'b1;
    tb_reset = 1'b0;
    start_event(1'b1);
    finish_event(-1);
    $display("event started in the first clock after the reset completed");
  endtask

  // Pitch changed twice, at every offset into the element walk
  // Each event starts in the clock that restores the pitch and has every sample
  // committed, so its first points read the aperture as soon as rows are ready.
  task automatic test_pitch();
    int pitch;
    int other;
    int changed;
    int qi;
    int qj;
    real extent;
    commit_mode = 3;
    room_mode = 0;
    set_depth(30.0, 45.0, 4, 330);

    // Put the edge of the aperture halfway out to the farthest element
    extent = PITCH_SAMPLES / 2.0 * $sqrt((2.0 * GBF_QCOLS - 1) ** 2 +
                                         ((GBF_ROWS > 1) ? (2.0 * GBF_QROWS - 1) ** 2 : 0.0));
    cfg_fnum <= 8'(int'(cfg_r0 / extent));
    make_ref(4, PITCH_SAMPLES);
    load_ref(4);
    cfg_lines <= 8'd2;
    clocks(1);
    place_window(0, 30, 30, 2, 1, 20, 330, 0);
    pitch = cfg_pitch;
    other = pitch / 2;

    // Check that constants left from the other pitch would change the mask
    changed = 0;
    for (int q = 0; q < GBF_QUAD; q++) begin
      qi = q % GBF_QCOLS;
      qj = q / GBF_QCOLS;
      if (model_inside(cfg_r0, cfg_fnum, pitch, qi, qj, GBF_ROWS) !=
          model_inside(cfg_r0, cfg_fnum, other, qi, qj, GBF_ROWS))
        changed++;
    end
    $display("pitch %0d and %0d differ in the aperture of %0d of %0d elements at the first nappe",
             pitch, other, changed, GBF_QUAD);
    if (changed == 0) fail("the two pitches give the same aperture");

    // Sweep the offset of the second change over the walk and past its end
    for (int offset = 1; offset <= GBF_QUAD + 8; offset++) begin
      clocks(GBF_QUAD + 16);
      prepare_event(0, 30, 30, 2, 1);
      cfg_pitch <= 16'(other);
      clocks(offset);
      cfg_pitch <= 16'(pitch);
      start_event(1'b0);
      finish_event(-1);
      $display("pitch restored %0d clocks after the first change", offset);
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
    cfg_fnum = '0;
    commit_mode = 0;
    commit_percent = 0;
    commit_hold = 0;
    commit_hold_points = 1 << 30;
    commit_release = 1'b0;
    room_mode = 0;
    planning = 1'b1;
    monitor_on = 1'b0;
    tb_reset = 1'b0;
    expect_table_error = 1'b0;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rxd_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("%s: seed %0d, %0dx%0d elements, D = %0d", test_name, seed, GBF_ROWS, GBF_COLS, GBF_D);
    clocks(3);
    rst_n <= 1'b1;
    clocks(3);
    monitor_on = 1'b1;
    make_sector_tables();
    make_origin_set();
    load_geometry_tables();
    if (starts_with(test_name, "rxd_random")) test_random();
    else if (starts_with(test_name, "rxd_nearfield")) test_nearfield();
    else if (starts_with(test_name, "rxd_l16")) test_lines16();
    else if (starts_with(test_name, "rxd_deep")) test_deep();
    else if (starts_with(test_name, "rxd_tbl_error")) test_table_error();
    else if (starts_with(test_name, "rxd_reset")) test_reset();
    else if (starts_with(test_name, "rxd_pitch")) test_pitch();
    else fail("unknown test");
    clocks(10);
    $display(
        "%0d elements compared, %0d below lo, %0d past SPAN, %0d past SAMPLES, %0d outside the aperture",
        elements_checked, out_low, out_high, out_samples, out_aperture);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
