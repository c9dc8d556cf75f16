// Weighting unit testbench
`timescale 1ns / 1ps
`include "gbf_build.vh"

module tb_wgt;

  // Loop counters and indices are integers of which only the low bits are used.
  /* verilator lint_off UNUSEDSIGNAL */

`include "gbf_params.vh"
`include "gbf_formats.vh"

  localparam integer P = GBF_PORTS;
  localparam integer NCH = GBF_N_CH;
  localparam integer LAT = GBF_WGT_LATENCY;
  localparam integer ERR_LAT = 4;
  localparam integer TGC_WORDS = 512;
  localparam integer HIST = 64;

  reg clk;
  reg rst_n;

  reg              tbl_ld_en;
  reg  [3:0]       tbl_ld_sel;
  reg  [17:0]      tbl_ld_addr;
  reg  [31:0]      tbl_ld_data;
  reg  [P-1:0]     lnk_wr_valid;
  reg  [P-1:0]     lnk_wr_first;
  reg  [P*14-1:0]  lnk_wr_index;
  reg  [P*3-1:0]   lnk_wr_group;
  reg  [P*112-1:0] lnk_wr_data;
  wire [P-1:0]     wgt_wr_valid;
  wire [P-1:0]     wgt_wr_first;
  wire [P*14-1:0]  wgt_wr_index;
  wire [P*3-1:0]   wgt_wr_group;
  wire [P*144-1:0] wgt_wr_data;
  wire [15:0]      wgt_tbl_sbe;
  wire [7:0]       wgt_tbl_sbe_count;
  wire [15:0]      wgt_tbl_dbe;
  wire [15:0]      wgt_tbl_err_addr;

  gbf_wgt dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbl_ld_en       (tbl_ld_en),
      .tbl_ld_sel      (tbl_ld_sel),
      .tbl_ld_addr     (tbl_ld_addr),
      .tbl_ld_data     (tbl_ld_data),
      .lnk_wr_valid    (lnk_wr_valid),
      .lnk_wr_first    (lnk_wr_first),
      .lnk_wr_index    (lnk_wr_index),
      .lnk_wr_group    (lnk_wr_group),
      .lnk_wr_data     (lnk_wr_data),
      .wgt_wr_valid    (wgt_wr_valid),
      .wgt_wr_first    (wgt_wr_first),
      .wgt_wr_index    (wgt_wr_index),
      .wgt_wr_group    (wgt_wr_group),
      .wgt_wr_data     (wgt_wr_data),
      .wgt_tbl_sbe     (wgt_tbl_sbe),
      .wgt_tbl_sbe_count(wgt_tbl_sbe_count),
      .wgt_tbl_dbe     (wgt_tbl_dbe),
      .wgt_tbl_err_addr(wgt_tbl_err_addr)
  );

  // Clock and watchdog
  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  string  test_name;
  integer seed;
  integer frames;
  integer cycle;
  integer watchdog;
  integer words_checked;
  integer sbe_seen;
  integer dbe_seen;
  integer sat_high;
  integer sat_low;

  task automatic fail(input string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) fail($sformatf("watchdog expired after %0d clocks", cycle));
  end

  // Print the clocks run, from which the mutant runner sets +watchdog
  final $display("watchdog count %0d of %0d", cycle, watchdog);

  // Tables as loaded, and the words currently corrupted in each copy
  reg [15:0] apod[0:NCH-1];
  reg [15:0] tgc[0:TGC_WORDS-1];
  integer    apod_bad[0:NCH-1];
  integer    tgc_bad[0:P-1][0:TGC_WORDS-1];
  bit        apod_wb_armed[0:NCH-1];
  bit        tgc_wb_armed[0:P-1][0:TGC_WORDS-1];
  integer    apod_first_read[0:NCH-1];
  integer    tgc_first_read[0:P-1][0:TGC_WORDS-1];
  bit        jumps;

  // Reference weighting
  function automatic [17:0] weigh(input [13:0] x, input [15:0] a, input [15:0] g);
    longint t1;
    longint w;
    begin
      t1 = ($signed({{50{x[13]}}, x}) * longint'(a) + 2048) >>> 12;
      w = (t1 * longint'(g) + 2048) >>> 12;
      if (w > 131071) w = 131071;
      if (w < -131072) w = -131072;
      weigh = w[17:0];
    end
  endfunction

  function automatic integer as_int(input [17:0] w);
    as_int = {{14{w[17]}}, w};
  endfunction

  // Stimulus history, one entry per clock
  reg [P-1:0]     hist_valid[0:HIST-1];
  reg [P-1:0]     hist_first[0:HIST-1];
  reg [P*14-1:0]  hist_index[0:HIST-1];
  reg [P*3-1:0]   hist_group[0:HIST-1];
  reg [P*144-1:0] hist_expect[0:HIST-1];
  reg [P*8-1:0]   hist_care[0:HIST-1];
  reg [15:0]      hist_sbe[0:HIST-1];
  integer         hist_sbe_count[0:HIST-1];
  integer         sbe_words;
  integer         sbe_count_max;
  reg [15:0]      hist_dbe[0:HIST-1];
  reg [15:0]      hist_addr[0:HIST-1];

  // Drive one table word through the load port
  task automatic load_word(input [3:0] sel, input integer addr, input [31:0] data);
    @(negedge clk);
    tbl_ld_en = 1'b1;
    tbl_ld_sel = sel;
    tbl_ld_addr = addr[17:0];
    tbl_ld_data = data;
    @(negedge clk);
    tbl_ld_en = 1'b0;
  endtask

  // Pick a weight with its corners
  function automatic [15:0] pick16(input integer kind);
    case (kind % 8)
      0: pick16 = 16'hFFFF;
      1: pick16 = 16'h0000;
      2: pick16 = 16'h1000;
      3: pick16 = 16'h0800;
      default: pick16 = 16'($urandom);
    endcase
  endfunction

  task automatic load_tables();
    integer e;
    integer t;
    reg [15:0] filler;
    $display("[%0d] loading %0d apodization and %0d gain words", cycle, NCH, TGC_WORDS);
    for (e = 0; e < NCH; e = e + 1) begin
      apod[e] = pick16(int'($urandom_range(1000, 0)));
      apod_bad[e] = 0;
      apod_wb_armed[e] = 0;
      filler = 16'($urandom);
      load_word(GBF_TBL_APOD, e, {filler, apod[e]});
    end
    for (t = 0; t < TGC_WORDS; t = t + 1) begin
      tgc[t] = pick16(int'($urandom_range(1000, 0)));
      load_word(GBF_TBL_TGC, t, {16'hA5A5, tgc[t]});
    end
    for (e = 0; e < P; e = e + 1) begin
      for (t = 0; t < TGC_WORDS; t = t + 1) begin
        tgc_bad[e][t] = 0;
        tgc_wb_armed[e][t] = 0;
      end
    end
  endtask

  // Flip bits in the stored copies through the behavioural RAM arrays
  event      inject;
  integer    inject_port;
  integer    inject_lane;
  integer    inject_addr;
  reg [21:0] inject_mask;

  genvar gp;
  genvar gl;
  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_inject
      for (gl = 0; gl < 8; gl = gl + 1) begin : g_lane
        always @(inject) begin
          if (inject_port == gp && inject_lane == gl) begin
            dut.g_port[gp].u_port.g_apod[gl].u_apod.u_ram.g_behavioural.mem[inject_addr] ^= inject_mask;
          end
        end
      end
      always @(inject) begin
        if (inject_port == gp && inject_lane == 8) begin
          dut.g_port[gp].u_port.u_tgc.u_ram.g_behavioural.mem[inject_addr] ^= inject_mask;
        end
      end
    end
  endgenerate

  function automatic [21:0] flip_mask(input integer bits);
    integer b0;
    integer b1;
    b0 = $urandom_range(21, 0);
    b1 = (b0 + 1 + $urandom_range(20, 0)) % 22;
    flip_mask = 22'd1 << b0;
    if (bits > 1) flip_mask = flip_mask | (22'd1 << b1);
  endfunction

  task automatic flip_apod(input integer e, input integer bits);
    inject_port = e / 64;
    inject_lane = e % 8;
    inject_addr = (e / 8) % 8;
    inject_mask = flip_mask(bits);
    ->inject;
    #0.1;
    apod_bad[e] = bits;
    apod_wb_armed[e] = 0;
    $display("[%0d] flipped %0d bits of apodization word %0d", cycle, bits, e);
  endtask

  task automatic flip_tgc(input integer port, input integer t, input integer bits);
    inject_port = port;
    inject_lane = 8;
    inject_addr = t;
    inject_mask = flip_mask(bits);
    ->inject;
    #0.1;
    tgc_bad[port][t] = bits;
    tgc_wb_armed[port][t] = 0;
    $display("[%0d] flipped %0d bits of gain word %0d in the copy of port %0d", cycle, bits, t, port);
  endtask

  // Per-port frame generator state
  integer slot_of[0:P-1];
  integer word_of[0:P-1];
  integer gap_of[0:P-1];
  integer frames_done;

  // Pick a sample with its corners
  function automatic [13:0] pick14(input integer kind);
    case (kind % 10)
      0: pick14 = 14'h1FFF;
      1: pick14 = 14'h2000;
      2: pick14 = 14'h3FFF;
      3: pick14 = 14'h0001;
      default: pick14 = 14'($urandom);
    endcase
  endfunction

  // Predict one clock of stimulus and its results, then drive it
  task automatic drive_clock(input bit stream, input integer gap_max);
    integer       p;
    integer       m;
    integer       e;
    integer       s;
    integer       slot;
    integer       h;
    reg [13:0]    x;
    reg [15:0]    g;
    reg [P-1:0]   apod_sbe_port;
    reg [P-1:0]   apod_dbe_port;
    reg [P-1:0]   tgc_sbe_port;
    reg [P-1:0]   tgc_dbe_port;
    reg [15:0]    apod_addr_port[0:P-1];
    reg [15:0]    tgc_addr_port[0:P-1];
    reg [15:0]    sel_apod;
    reg [15:0]    sel_tgc;
    integer       q;

    h = cycle % HIST;
    hist_sbe_count[h] = 0;
    hist_valid[h] = '0;
    hist_first[h] = '0;
    hist_care[h] = '0;
    apod_sbe_port = '0;
    apod_dbe_port = '0;
    tgc_sbe_port = '0;
    tgc_dbe_port = '0;
    lnk_wr_valid = '0;
    lnk_wr_first = '0;

    for (p = 0; p < P; p = p + 1) begin
      apod_addr_port[p] = 16'd0;
      tgc_addr_port[p] = 16'd0;
      if (stream && gap_of[p] > 0) begin
        gap_of[p] = gap_of[p] - 1;
      end else if (stream) begin
        slot = slot_of[p];
        s = 16 * slot + word_of[p] / 8;
        lnk_wr_valid[p] = 1'b1;
        lnk_wr_first[p] = (word_of[p] == 0);
        lnk_wr_index[p*14+:14] = s[13:0];
        lnk_wr_group[p*3+:3] = word_of[p][2:0];
        g = tgc[slot];

        // Gain copy read and write-back at the first word
        if (word_of[p] == 0 && tgc_bad[p][slot] != 0) begin
          if (tgc_bad[p][slot] == 1) begin
            tgc_sbe_port[p] = 1'b1;
            if (!tgc_wb_armed[p][slot] && !tgc_pending(p)) begin
              tgc_wb_armed[p][slot] = 1;
              tgc_first_read[p][slot] = cycle;
            end
          end else begin
            tgc_dbe_port[p] = 1'b1;
          end
          tgc_addr_port[p] = slot[15:0];
        end

        for (m = 0; m < 8; m = m + 1) begin
          e = 64 * p + 8 * (word_of[p] % 8) + m;
          x = pick14(int'($urandom_range(1000, 0)));
          lnk_wr_data[p*112+m*14+:14] = x;
          hist_expect[h][p*144+m*18+:18] = weigh(x, apod[e], g);
          if (hist_expect[h][p*144+m*18+:18] == 18'h1FFFF) sat_high = sat_high + 1;
          if (hist_expect[h][p*144+m*18+:18] == 18'h20000) sat_low = sat_low + 1;
          hist_care[h][p*8+m] = (apod_bad[e] < 2) && (tgc_bad[p][slot] < 2);

          // A read of the word waiting for write-back writes it back and reads clean
          if (apod_bad[e] == 1 && apod_wb_armed[e] && cycle - apod_first_read[e] >= 2) begin
            apod_bad[e] = 0;
            apod_wb_armed[e] = 0;
          end
          if (apod_bad[e] == 1) begin
            apod_sbe_port[p] = 1'b1;
            hist_sbe_count[h] = hist_sbe_count[h] + 1;
            if (!apod_wb_armed[e]) begin
              apod_wb_armed[e] = 1;
              apod_first_read[e] = cycle;
            end
            if (!apod_dbe_port[p] && apod_addr_port[p] == 16'd0) apod_addr_port[p] = e[15:0];
          end else if (apod_bad[e] == 2) begin
            if (!apod_dbe_port[p]) apod_addr_port[p] = e[15:0];
            apod_dbe_port[p] = 1'b1;
          end
        end

        // Advance within the frame, or pick the next frame
        word_of[p] = word_of[p] + 1;
        if (word_of[p] == GBF_FRAME_WORDS) begin
          word_of[p] = 0;
          frames_done = frames_done + 1;
          if (jumps && $urandom_range(3, 0) == 0) slot_of[p] = $urandom_range(TGC_WORDS - 1, 0);
          else slot_of[p] = (slot_of[p] + 1) % TGC_WORDS;
          gap_of[p] = (gap_max > 0) ? $urandom_range(gap_max, 0) : 0;
        end else if (gap_max > 0 && $urandom_range(15, 0) == 0) begin
          gap_of[p] = 1;
        end
      end else begin
        lnk_wr_index[p*14+:14] = 14'($urandom);
        lnk_wr_group[p*3+:3] = 3'($urandom);
        lnk_wr_data[p*112+:112] = 112'({4{$urandom}});
      end
    end

    // Write-backs happen in the first idle clock of the copy after the read
    for (p = 0; p < P; p = p + 1) begin
      if (!lnk_wr_valid[p]) begin
        for (m = 0; m < 64; m = m + 1) begin
          e = 64 * p + m;
          if (apod_wb_armed[e] && apod_bad[e] == 1 && cycle - apod_first_read[e] >= 2) begin
            apod_bad[e] = 0;
            apod_wb_armed[e] = 0;
          end
        end
      end
      if (!(lnk_wr_valid[p] && lnk_wr_first[p])) begin
        for (q = 0; q < TGC_WORDS; q = q + 1) begin
          if (tgc_wb_armed[p][q] && tgc_bad[p][q] == 1 && cycle - tgc_first_read[p][q] >= 2) begin
            tgc_bad[p][q] = 0;
            tgc_wb_armed[p][q] = 0;
          end
        end
      end
    end

    // Expected error report, double-bit and lowest port first
    sel_apod = 16'd0;
    sel_tgc = 16'd0;
    for (q = P - 1; q >= 0; q = q - 1) begin
      if (apod_sbe_port[q] && apod_dbe_port == '0) sel_apod = apod_addr_port[q];
      if (tgc_sbe_port[q] && tgc_dbe_port == '0) sel_tgc = tgc_addr_port[q];
    end
    for (q = P - 1; q >= 0; q = q - 1) begin
      if (apod_dbe_port[q]) sel_apod = apod_addr_port[q];
      if (tgc_dbe_port[q]) sel_tgc = tgc_addr_port[q];
    end
    hist_sbe[h] = '0;
    hist_dbe[h] = '0;
    hist_sbe[h][GBF_TBL_APOD] = |apod_sbe_port;
    hist_sbe[h][GBF_TBL_TGC] = |tgc_sbe_port;
    for (q = 0; q < P; q = q + 1) hist_sbe_count[h] = hist_sbe_count[h] + integer'(tgc_sbe_port[q]);
    hist_dbe[h][GBF_TBL_APOD] = |apod_dbe_port;
    hist_dbe[h][GBF_TBL_TGC] = |tgc_dbe_port;
    if (|apod_dbe_port) hist_addr[h] = sel_apod;
    else if (|tgc_dbe_port) hist_addr[h] = sel_tgc;
    else if (|apod_sbe_port) hist_addr[h] = sel_apod;
    else if (|tgc_sbe_port) hist_addr[h] = sel_tgc;
    else hist_addr[h] = 16'd0;

    hist_valid[h] = lnk_wr_valid;
    hist_first[h] = lnk_wr_first;
    hist_index[h] = lnk_wr_index;
    hist_group[h] = lnk_wr_group;
  endtask

  // A gain copy holds one write-back at a time
  function automatic bit tgc_pending(input integer p);
    integer t;
    tgc_pending = 0;
    for (t = 0; t < TGC_WORDS; t = t + 1) if (tgc_wb_armed[p][t]) tgc_pending = 1;
  endfunction

  // Compare the outputs of this clock with the stimulus of LAT and ERR_LAT clocks ago
  task automatic check_clock();
    integer h;
    integer he;
    integer p;
    integer m;
    h = (cycle - LAT) % HIST;
    he = (cycle - ERR_LAT) % HIST;
    if (cycle >= LAT) begin
      if (wgt_wr_valid !== hist_valid[h]) fail($sformatf("valid %b, expected %b", wgt_wr_valid, hist_valid[h]));
      for (p = 0; p < P; p = p + 1) begin
        if (hist_valid[h][p]) begin
          if (wgt_wr_first[p] !== hist_first[h][p]) fail($sformatf("port %0d first flag wrong", p));
          if (wgt_wr_index[p*14+:14] !== hist_index[h][p*14+:14]) fail($sformatf("port %0d index wrong", p));
          if (wgt_wr_group[p*3+:3] !== hist_group[h][p*3+:3]) fail($sformatf("port %0d group wrong", p));
          for (m = 0; m < 8; m = m + 1) begin
            if (hist_care[h][p*8+m] && wgt_wr_data[p*144+m*18+:18] !== hist_expect[h][p*144+m*18+:18]) begin
              fail($sformatf("port %0d lane %0d index %0d: got %0d, expected %0d", p, m,
                             hist_index[h][p*14+:14], as_int(wgt_wr_data[p*144+m*18+:18]),
                             as_int(hist_expect[h][p*144+m*18+:18])));
            end
          end
          words_checked = words_checked + 1;
        end
      end
    end
    if (cycle >= ERR_LAT) begin
      if (wgt_tbl_sbe !== hist_sbe[he] || wgt_tbl_dbe !== hist_dbe[he] || wgt_tbl_err_addr !== hist_addr[he]) begin
        fail($sformatf("error report sbe %h dbe %h addr %0d, expected sbe %h dbe %h addr %0d", wgt_tbl_sbe,
                       wgt_tbl_dbe, wgt_tbl_err_addr, hist_sbe[he], hist_dbe[he], hist_addr[he]));
      end
      if (wgt_tbl_sbe_count !== 8'(hist_sbe_count[he]))
        fail($sformatf("corrected words %0d in one clock, expected %0d", wgt_tbl_sbe_count,
                       hist_sbe_count[he]));
      sbe_words = sbe_words + integer'(wgt_tbl_sbe_count);
      if (integer'(wgt_tbl_sbe_count) > sbe_count_max) sbe_count_max = integer'(wgt_tbl_sbe_count);
      if (wgt_tbl_sbe != 16'd0) sbe_seen = sbe_seen + 1;
      if (wgt_tbl_dbe != 16'd0) dbe_seen = dbe_seen + 1;
    end
  endtask

  // Run the stream for a number of clocks
  task automatic run_clocks(input integer clocks, input bit stream, input integer gap_max);
    integer n;
    for (n = 0; n < clocks; n = n + 1) begin
      @(negedge clk);
      check_clock();
      drive_clock(stream, gap_max);
    end
  endtask

  // Let the pipeline drain with no words
  task automatic idle(input integer clocks);
    run_clocks(clocks, 1'b0, 0);
  endtask

  task automatic restart_frames();
    integer p;
    for (p = 0; p < P; p = p + 1) begin
      slot_of[p] = $urandom_range(TGC_WORDS - 1, 0);
      word_of[p] = 0;
      gap_of[p] = 0;
    end
  endtask

  // Check that the stored copy matches the loaded value again
  task automatic expect_restored_apod(input integer e);
    if (apod_bad[e] != 0) fail($sformatf("apodization word %0d not written back", e));
  endtask

  integer k;
  integer e0;
  integer e1;
  integer t0;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "wgt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 200;
    void'($urandom(seed));
    watchdog = 2000000;
    void'($value$plusargs("watchdog=%d", watchdog));
    cycle = 0;
    words_checked = 0;
    sbe_seen = 0;
    sbe_words = 0;
    sbe_count_max = 0;
    dbe_seen = 0;
    sat_high = 0;
    sat_low = 0;
    frames_done = 0;
    $display("[0] %s: %0d ports, seed %0d, %0d frames", test_name, P, seed, frames);
    jumps = 1;
    for (k = 0; k < HIST; k = k + 1) begin
      hist_valid[k] = '0;
      hist_sbe_count[k] = 0;
      hist_sbe[k] = '0;
      hist_dbe[k] = '0;
      hist_addr[k] = '0;
    end

    // Reset
    rst_n = 1'b0;
    tbl_ld_en = 1'b0;
    tbl_ld_sel = 4'd0;
    tbl_ld_addr = 18'd0;
    tbl_ld_data = 32'd0;
    lnk_wr_valid = '0;
    lnk_wr_first = '0;
    lnk_wr_index = '0;
    lnk_wr_group = '0;
    lnk_wr_data = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    load_tables();
    restart_frames();
    idle(HIST);

    // Random traffic with gaps, then back to back
    $display("[%0d] random frames with gaps", cycle);
    while (frames_done < frames / 2) run_clocks(1, 1'b1, 40);
    $display("[%0d] back-to-back frames", cycle);
    while (frames_done < frames) run_clocks(1, 1'b1, 0);
    idle(HIST);

    // Single-bit apodization error, written back at its next read while frames stream
    $display("[%0d] single-bit apodization error while frames stream back to back", cycle);
    e0 = $urandom_range(NCH - 1, 0);
    flip_apod(e0, 1);
    restart_frames();
    run_clocks(2 * GBF_FRAME_WORDS, 1'b1, 0);
    expect_restored_apod(e0);
    idle(HIST);
    if (sbe_seen == 0) fail("no single-bit error reported");

    // Corrected words of several ports and lanes in one clock, each counted
    $display("[%0d] single-bit errors in two lanes of every port in one clock", cycle);
    t0 = $urandom_range(7, 0);
    for (k = 0; k < P; k = k + 1) begin
      flip_apod(64 * k + 8 * t0, 1);
      flip_apod(64 * k + 8 * t0 + 5, 1);
    end
    restart_frames();
    run_clocks(2 * GBF_FRAME_WORDS, 1'b1, 0);
    idle(HIST);
    for (k = 0; k < P; k = k + 1) begin
      expect_restored_apod(64 * k + 8 * t0);
      expect_restored_apod(64 * k + 8 * t0 + 5);
    end
    $display("[%0d] at most %0d corrected words counted in one clock", cycle, sbe_count_max);
    if (sbe_count_max != 2 * P)
      fail($sformatf("at most %0d corrected words in one clock, expected %0d", sbe_count_max, 2 * P));

    // Double-bit apodization error, reported on every read until reloaded
    e1 = $urandom_range(NCH - 1, 0);
    flip_apod(e1, 2);
    restart_frames();
    run_clocks(GBF_FRAME_WORDS, 1'b1, 0);
    idle(HIST);
    if (dbe_seen == 0) fail("no double-bit error reported");
    $display("[%0d] reloading apodization word %0d", cycle, e1);
    load_word(GBF_TBL_APOD, e1, {16'd0, apod[e1]});
    apod_bad[e1] = 0;
    idle(HIST);

    // Gain errors in one port's copy
    jumps = 0;
    t0 = $urandom_range(TGC_WORDS - 2, 0);
    flip_tgc(P - 1, t0, 1);
    flip_tgc(0, t0 + 1, 2);
    for (k = 0; k < P; k = k + 1) begin
      slot_of[k] = t0;
      word_of[k] = 0;
      gap_of[k] = 0;
    end
    run_clocks(2 * GBF_FRAME_WORDS, 1'b1, 0);
    idle(HIST);
    if (tgc_bad[P-1][t0] != 0) fail("gain word not written back");
    load_word(GBF_TBL_TGC, t0 + 1, {16'd0, tgc[t0+1]});
    tgc_bad[0][t0+1] = 0;
    for (k = 1; k < P; k = k + 1) tgc_bad[k][t0+1] = 0;
    idle(HIST);

    jumps = 1;

    // Errors in two ports at once, the lower port is reported
    if (P > 1) begin
      flip_apod(64 + 3, 1);
      flip_apod(3, 1);
      restart_frames();
      for (k = 0; k < P; k = k + 1) slot_of[k] = 7;
      run_clocks(GBF_FRAME_WORDS, 1'b1, 0);
      idle(HIST);
    end

    // Reset in mid-traffic, then a word in the first clock after it
    $display("[%0d] reset in mid-traffic", cycle);
    restart_frames();
    run_clocks(50, 1'b1, 0);
    @(negedge clk);
    rst_n = 1'b0;
    lnk_wr_valid = '0;
    repeat (3) @(negedge clk);
    for (k = 0; k < HIST; k = k + 1) begin
      hist_valid[k] = '0;
      hist_sbe_count[k] = 0;
      hist_sbe[k] = '0;
      hist_dbe[k] = '0;
      hist_addr[k] = '0;
    end
    rst_n = 1'b1;
    restart_frames();
    drive_clock(1'b1, 0);
    run_clocks(3 * GBF_FRAME_WORDS, 1'b1, 0);
    idle(HIST);

    $display("[%0d] %0d words checked, %0d single-bit and %0d double-bit reports", cycle, words_checked,
             sbe_seen, dbe_seen);
    $display("[%0d] %0d samples saturated high and %0d low", cycle, sat_high, sat_low);
    if (sat_high == 0 || sat_low == 0) fail("saturation corners not reached");
    $display("PASS %s", test_name);
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
