// Envelope unit testbench
`timescale 1ns / 1ps

// The reference arithmetic mixes int and longint freely
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_env;

  localparam int TAPS = 8;
  localparam int LEAD = 4;
  localparam int LATENCY = 14;
  localparam longint X_MAX = (64'sd1 <<< 17) - 1;
  localparam longint X_MIN = -(64'sd1 <<< 17);
  localparam longint IQ_MAX = (64'sd1 <<< 19) - 1;
  localparam longint IQ_MIN = -(64'sd1 <<< 19);

  typedef struct {
    int evt;
    int nappe;
    int line;
    int voxel;
    bit last;
  } voxel_t;

  // Design ports
  logic clk;
  logic rst_n;
  logic [7:0] cfg_lines;
  logic [9:0] cfg_nappes;
  logic [3:0] cfg_env_shift;
  logic [127:0] cfg_fir_i;
  logic [127:0] cfg_fir_q;
  logic [15:0] cfg_log_gain;
  logic [31:0] cfg_log_offset;
  logic seq_evt_abort;
  logic [7:0] seq_evt_id;
  logic das_fp_valid;
  logic [27:0] das_fp_value;
  logic das_fp_empty;
  logic [8:0] das_fp_nappe;
  logic [6:0] das_fp_line;
  logic [7:0] das_fp_evt_id;
  logic das_fp_first;
  logic das_fp_last;
  logic env_vox_valid;
  logic [7:0] env_vox_data;
  logic [8:0] env_vox_nappe;
  logic [6:0] env_vox_line;
  logic [7:0] env_vox_evt_id;
  logic env_vox_last;

  gbf_env u_env (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_lines     (cfg_lines),
      .cfg_nappes    (cfg_nappes),
      .cfg_env_shift (cfg_env_shift),
      .cfg_fir_i     (cfg_fir_i),
      .cfg_fir_q     (cfg_fir_q),
      .cfg_log_gain  (cfg_log_gain),
      .cfg_log_offset(cfg_log_offset),
      .seq_evt_abort (seq_evt_abort),
      .seq_evt_id    (seq_evt_id),
      .das_fp_valid  (das_fp_valid),
      .das_fp_value  (das_fp_value),
      .das_fp_empty  (das_fp_empty),
      .das_fp_nappe  (das_fp_nappe),
      .das_fp_line   (das_fp_line),
      .das_fp_evt_id (das_fp_evt_id),
      .das_fp_first  (das_fp_first),
      .das_fp_last   (das_fp_last),
      .env_vox_valid (env_vox_valid),
      .env_vox_data  (env_vox_data),
      .env_vox_nappe (env_vox_nappe),
      .env_vox_line  (env_vox_line),
      .env_vox_evt_id(env_vox_evt_id),
      .env_vox_last  (env_vox_last)
  );

  // Test state
  string test_name;
  string cases;
  int seed;
  int errors;
  longint cycle;
  int evt_id;
  int lines;
  int nappes;
  int gap_percent;
  bit fine_values;
  int taps_i[TAPS];
  int taps_q[TAPS];
  voxel_t expect_queue[$];
  bit aborted[256];
  longint voxels_checked;
  longint voxels_dropped;
  int clamped_low;
  int clamped_high;
  int saturated_iq;
  int log2_rom[64];
  longint last_input_cycle;
  longint last_voxel_cycle;
  longint flush_clocks_max;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  longint watchdog;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2_000_000;
    wait (cycle > watchdog);
    $display("FAIL %s: watchdog expired after %0d cycles", test_name, watchdog);
    $fatal(1);
  end

  // Print the clocks run, from which the mutant runner sets +watchdog
  final $display("watchdog count %0d of %0d", cycle, watchdog);

  // Return 1 when the colon-separated case list names a case
  function automatic bit has_case(string name);
    string padded = {":", cases, ":"};
    string key = {":", name, ":"};
    for (int i = 0; i + key.len() <= padded.len(); i++) begin
      if (padded.substr(i, i + key.len() - 1) == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Reference arithmetic, written from the specification
  function automatic longint scale_input(longint value, int shift);
    longint x = (shift == 0) ? value : (value + (64'sd1 <<< (shift - 1))) >>> shift;
    if (x > X_MAX) x = X_MAX;
    if (x < X_MIN) x = X_MIN;
    return x;
  endfunction

  function automatic longint round_iq(longint sum);
    longint v = (sum + (64'sd1 <<< 14)) >>> 15;
    if (v > IQ_MAX || v < IQ_MIN) saturated_iq++;
    if (v > IQ_MAX) v = IQ_MAX;
    if (v < IQ_MIN) v = IQ_MIN;
    return v;
  endfunction

  function automatic int compress(longint power);
    int exponent;
    logic [5:0] fraction;
    longint l2;
    longint total;
    if (power == 0) begin
      l2 = 0;
    end else begin
      exponent = 0;
      while ((power >> (exponent + 1)) != 0) exponent++;
      fraction = (exponent >= 6) ? 6'(power >> (exponent - 6)) : 6'(power << (6 - exponent));
      l2 = 64 * exponent + log2_rom[fraction];
    end
    total = (l2 * longint'(cfg_log_gain) + longint'($signed(cfg_log_offset)) + 32768) >>> 16;
    if (total < 0) begin
      clamped_low++;
      return 0;
    end
    if (total > 255) begin
      clamped_high++;
      return 255;
    end
    return int'(total);
  endfunction

  // Expected voxels of one event, in [n][l] order
  function automatic void predict_event(longint values[], int evt);
    longint x[];
    x = new[values.size()];
    foreach (values[k]) x[k] = scale_input(values[k], cfg_env_shift);
    for (int n = 0; n < nappes; n++) begin
      for (int l = 0; l < lines; l++) begin
        longint sum_i = 0;
        longint sum_q = 0;
        voxel_t voxel;
        longint is;
        longint qs;
        for (int k = 0; k < TAPS; k++) begin
          int m = n + LEAD - k;
          longint sample = (m >= 0 && m < nappes) ? x[m*lines+l] : 0;
          sum_i += taps_i[k] * sample;
          sum_q += taps_q[k] * sample;
        end
        is = round_iq(sum_i);
        qs = round_iq(sum_q);
        voxel.evt = evt;
        voxel.nappe = n;
        voxel.line = l;
        voxel.voxel = compress(is * is + qs * qs);
        voxel.last = (n == nappes - 1) && (l == lines - 1);
        expect_queue.push_back(voxel);
      end
    end
  endfunction

  // Compare voxels as they leave
  task automatic monitor_clock();
    if (env_vox_valid) begin
      last_voxel_cycle = cycle;
      if (aborted[env_vox_evt_id]) begin
        fail($sformatf("voxel of aborted event %0d", env_vox_evt_id));
      end else if (expect_queue.size() == 0) begin
        fail($sformatf(
             "unexpected voxel (%0d, %0d) of event %0d", env_vox_nappe, env_vox_line, env_vox_evt_id
             ));
      end else begin
        voxel_t want = expect_queue.pop_front();
        voxels_checked++;
        if (env_vox_evt_id != 8'(want.evt) || env_vox_nappe != 9'(want.nappe) ||
            env_vox_line != 7'(want.line) || env_vox_data != 8'(want.voxel) ||
            env_vox_last != want.last)
          fail($sformatf(
               "voxel %0d (%0d, %0d) of event %0d last %0b, expected %0d (%0d, %0d) of %0d last %0b",
               env_vox_data,
               env_vox_nappe,
               env_vox_line,
               env_vox_evt_id,
               env_vox_last,
               want.voxel,
               want.nappe,
               want.line,
               want.evt & 255,
               want.last
               ));
      end
    end
  endtask

  task automatic idle(int clocks);
    repeat (clocks) begin
      @(negedge clk);
      das_fp_valid  = 1'b0;
      das_fp_value  = 28'($urandom);
      das_fp_empty  = 1'($urandom_range(1));
      das_fp_nappe  = 9'($urandom);
      das_fp_line   = 7'($urandom);
      das_fp_evt_id = 8'($urandom);
      das_fp_first  = 1'($urandom_range(1));
      das_fp_last   = 1'($urandom_range(1));
      seq_evt_abort = 1'b0;
      #0.5 monitor_clock();
    end
  endtask

  // Wait for the flush of the last event
  task automatic wait_flush();
    int waited = 0;
    while (expect_queue.size() > 0 && waited < 4 * lines + LATENCY + 40) begin
      idle(1);
      waited++;
    end
    if (expect_queue.size() > 0) fail($sformatf("%0d voxels never came", expect_queue.size()));
    else if (last_voxel_cycle - last_input_cycle > flush_clocks_max)
      flush_clocks_max = last_voxel_cycle - last_input_cycle;
    idle(random_range(1, 6));
  endtask

  function automatic longint random_value();
    int pick = random_range(0, 99);
    if (fine_values) return longint'(random_range(-(1 << 16), (1 << 16)));
    if (pick < 30) return longint'(random_range(-(1 << 20), (1 << 20)));
    if (pick < 55) return longint'($signed(28'($urandom)));
    if (pick < 75) return longint'(random_range(-3000, 3000));
    if (pick < 85) return (64'sd1 <<< 27) - 1 - random_range(0, 2);
    if (pick < 95) return -(64'sd1 <<< 27) + random_range(0, 2);
    return 0;
  endfunction

  // New filter, shift, gain and offset
  task automatic random_config(int style);
    for (int k = 0; k < TAPS; k++) begin
      case (style)
        0, 4: begin
          taps_i[k] = random_range(-32768, 32767);
          taps_q[k] = random_range(-32768, 32767);
        end
        1: begin
          taps_i[k] = (k == LEAD) ? 32767 : 0;
          taps_q[k] = 0;
        end
        3: begin
          taps_i[k] = 32767;
          taps_q[k] = -32768;
        end
        default: begin
          real phase = 3.14159265358979 / 2.0 * (k - LEAD);
          real window = 0.54 - 0.46 * $cos(2.0 * 3.14159265358979 * (k + 0.5) / TAPS);
          taps_i[k] = int'($floor(16000.0 * window * $cos(phase) + 0.5));
          taps_q[k] = int'($floor(16000.0 * window * $sin(phase) + 0.5));
        end
      endcase
      cfg_fir_i[k*16+:16] = 16'(taps_i[k]);
      cfg_fir_q[k*16+:16] = 16'(taps_q[k]);
    end
    cfg_env_shift  = (style == 3) ? 4'd0 : 4'(random_range(0, 10));

    // Mostly a gain and offset that spread the log over the byte range
    cfg_log_gain   = 16'(random_range(2000, 9000));
    cfg_log_offset = 32'(random_range(-150 * 65536, 40 * 65536));
    if (chance(15)) cfg_log_gain = 16'($urandom);
    if (chance(15)) cfg_log_offset = $urandom;

    // Small inputs and a steep gain, so that one unit of I or Q shows
    fine_values = style == 4;
    if (fine_values) begin
      cfg_env_shift  = 4'(random_range(8, 10));
      cfg_log_gain   = 16'(random_range(12000, 20000));
      cfg_log_offset = 32'(-150 * 65536 - random_range(0, 40 * 65536));
    end
  endtask

  // Send one event, with an optional abort after a number of focal points.
  // Outputs are compared after the inputs of the clock are set, because the
  // abort drops a voxel in its own clock.
  task automatic run_event(int abort_at, bit at_once = 1'b0);
    longint values[];
    bit empty[];
    int total = lines * nappes;
    int sent = 0;
    int after_abort = random_range(0, 12);
    bit aborting = 0;
    evt_id = (evt_id + 1) & 255;
    aborted[evt_id] = 1'b0;
    seq_evt_id = 8'(evt_id);
    cfg_lines = 8'(lines);
    cfg_nappes = 10'(nappes);
    values = new[total];
    empty = new[total];
    foreach (values[k]) begin
      empty[k]  = chance(5);
      values[k] = empty[k] ? 0 : random_value();
    end
    if (!at_once) idle(2);
    predict_event(values, evt_id);
    for (int k = 0; k < total; k++) begin
      if (!(at_once && k == 0)) while (chance(gap_percent)) idle(1);
      @(negedge clk);
      seq_evt_abort = 1'b0;
      if (abort_at >= 0 && sent == abort_at) begin
        seq_evt_abort = 1'b1;
        aborting = 1'b1;
      end
      das_fp_valid  = 1'b1;
      das_fp_empty  = empty[k];
      das_fp_value  = 28'(values[k]);
      das_fp_nappe  = 9'(k / lines);
      das_fp_line   = 7'(k % lines);
      das_fp_evt_id = 8'(evt_id);
      das_fp_first  = k == 0;
      das_fp_last   = k == total - 1;
      #0.5 monitor_clock();
      if (seq_evt_abort) drop_event();
      last_input_cycle = cycle;
      sent++;
      if (aborting && sent > abort_at + after_abort) break;
    end

    // Abort after the last focal point went in
    if (abort_at >= 0 && !aborting) begin
      @(negedge clk);
      das_fp_valid  = 1'b0;
      seq_evt_abort = 1'b1;
      #0.5 monitor_clock();
      drop_event();
    end
    idle(1);
  endtask

  // Voxels already out were checked, the rest of the event must never come
  function automatic void drop_event();
    aborted[evt_id] = 1'b1;
    voxels_dropped += expect_queue.size();
    expect_queue.delete();
  endfunction

  task automatic run_completed(int lines_value, int nappes_value);
    lines  = lines_value;
    nappes = nappes_value;
    run_event(-1);
    wait_flush();
  endtask

  // Random data against the formula
  task automatic case_arith();
    int shapes[6] = '{1, 2, 3, 5, 8, 16};
    $display("case arith: random filters, shifts, gains and offsets");
    for (int trial = 0; trial < 40; trial++) begin
      random_config(trial % 5);
      gap_percent = (trial % 4 == 0) ? 0 : random_range(0, 50);
      run_completed(shapes[random_range(0, 5)], random_range(1, 12));
    end
    $display("  %0d voxels checked", voxels_checked);
  endtask

  // Line counts with the flush
  task automatic case_lines(int lines_value, int nappes_value);
    $display("case lines: L = %0d, N = %0d", lines_value, nappes_value);
    random_config(2);
    cfg_env_shift = 4'd6;
    cfg_log_gain = 16'd6000;
    cfg_log_offset = -32'sd200000;
    gap_percent = 0;
    run_completed(lines_value, nappes_value);
    gap_percent = 30;
    run_completed(lines_value, nappes_value);
    $display("  %0d voxels checked", voxels_checked);
  endtask

  // Aborts in mid-event, then clean events
  task automatic case_abort();
    $display("case abort: aborted events leave nothing behind");
    for (int trial = 0; trial < 12; trial++) begin
      random_config(trial % 3);
      gap_percent = random_range(0, 40);
      lines = (trial % 2 == 0) ? 16 : random_range(1, 20);
      nappes = random_range(2, 10);
      case (trial % 4)
        0: run_event(random_range(0, lines * nappes / 2));
        1: run_event(lines * nappes - 1 - random_range(0, 2));
        2: run_event(random_range(0, 3));
        default: run_event(lines * nappes + 5);
      endcase
      idle(LATENCY + 20);
      run_completed(random_range(1, 16), random_range(1, 8));
    end
    $display("  %0d voxels checked", voxels_checked);
  endtask

  // Reset in mid-event, then an event from the first clock after it
  task automatic case_reset();
    int hold = random_range(1, 4);
    $display("case reset: reset for %0d clocks in mid-event", hold);
    random_config(2);
    gap_percent = 10;
    lines = 6;
    nappes = 8;
    fork
      run_event(-1);
      begin
        repeat (random_range(20, 40)) @(posedge clk);
        #0.2 rst_n = 1'b0;
      end
    join_any
    wait (!rst_n);
    disable fork;

    // Nothing in flight may come out, and the flush is forgotten
    expect_queue.delete();
    das_fp_valid = 1'b0;
    repeat (hold) begin
      @(negedge clk);
      if (env_vox_valid) fail("voxel during reset");
    end
    @(posedge clk);
    #0.2 rst_n = 1'b1;
    lines  = random_range(1, 16);
    nappes = random_range(2, 8);
    run_event(-1, 1'b1);
    wait_flush();
    run_completed(16, 6);
    $display("  %0d voxels checked", voxels_checked);
  endtask

  // Main sequence
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "env";
    if (!$value$plusargs("case=%s", cases)) cases = "arith";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_env: cases %s, seed %0d", cases, seed);
    for (int f = 0; f < 64; f++)
    log2_rom[f] = int'($floor(64.0 * $ln(1.0 + (2.0 * f + 1.0) / 128.0) / $ln(2.0) + 0.5));
    errors = 0;
    cycle = 0;
    evt_id = random_range(0, 255);
    voxels_checked = 0;
    voxels_dropped = 0;
    clamped_low = 0;
    clamped_high = 0;
    saturated_iq = 0;
    flush_clocks_max = 0;
    last_input_cycle = 0;
    last_voxel_cycle = 0;
    foreach (aborted[k]) aborted[k] = 1'b0;
    rst_n = 1'b0;
    seq_evt_abort = 1'b0;
    seq_evt_id = '0;
    cfg_lines = 8'd1;
    cfg_nappes = 10'd1;
    fine_values = 1'b0;
    random_config(0);
    das_fp_valid = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    idle(4);

    if (has_case("arith")) case_arith();
    if (has_case("l1")) begin
      case_lines(1, 20);
      case_lines(2, 9);
      case_lines(3, 5);
    end
    if (has_case("l16")) case_lines(16, 24);
    if (has_case("l128")) case_lines(128, 10);
    if (has_case("abort")) case_abort();
    if (has_case("reset")) case_reset();
    idle(LATENCY + 8);
    if (expect_queue.size() != 0) fail($sformatf("%0d voxels never came", expect_queue.size()));

    $display("voxels clamped: %0d at 0, %0d at 255; I or Q saturated %0d times", clamped_low,
             clamped_high, saturated_iq);
    $display("FIGURE env_latency_clocks %0d", LATENCY);
    $display("FIGURE env_voxels_checked %0d", voxels_checked);
    $display("FIGURE env_flush_clocks_max %0d", flush_clocks_max);
    $display("FIGURE env_voxels_dropped_by_abort %0d", voxels_dropped);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1);
    end
  end

endmodule
