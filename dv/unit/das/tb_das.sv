// Delay-and-sum unit testbench
`timescale 1ns / 1ps
`include "gbf_build.vh"

// The reference arithmetic mixes int and longint freely, and the focal point
// class lives with the testbench that uses it.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */

module tb_das;

  localparam int ROWS = `GBF_ARRAY_ROWS;
  localparam int COLS = `GBF_ARRAY_COLS;
  localparam int N_CH = ROWS * COLS;
  localparam int LATENCY = 16 + ($clog2(N_CH) + 1) / 2;
  localparam int WIN_LATENCY = 2;
  localparam int CODE_W = 24;
  localparam int DATA_W = 18;
  localparam int RECORD_BOUND = 64;
  localparam int SHOWN_MAX = 127;
  localparam longint SUM_MAX = (64'sd1 <<< 27) - 1;
  localparam longint SUM_MIN = -(64'sd1 <<< 27);
  localparam longint GAIN_MAX = (64'sd1 <<< 24) - 1;
  localparam logic [3:0] TBL_APOD = 4'd0;
  localparam logic [7:0] REC_WIN_DBE = 8'h11;

  // Focal point with its stimulus and expected result. Its members are used
  // through handles, which the unused-signal lint does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  class focal_point;
    int nappe;
    int line;
    int evt;
    bit first;
    bit last;
    bit outwin[];
    bit outap[];
    bit erased[];
    int sample[];
    int flip_a[];
    int flip_b[];
    longint value;
    bit empty;
    int ninc;
    int sbe_used;
    int dbe_used;
    longint issue_cycle;

    function new();
      outwin = new[N_CH];
      outap  = new[N_CH];
      erased = new[N_CH];
      sample = new[N_CH];
      flip_a = new[N_CH];
      flip_b = new[N_CH];
      foreach (sample[e]) begin
        flip_a[e] = -1;
        flip_b[e] = -1;
      end
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct {
    int channel;
    int evt;
    int nappe;
    int banks;
    longint detect_cycle;
  } record_t;

  // Design ports
  logic clk;
  logic rst_n;
  logic tbl_ld_en;
  logic [3:0] tbl_ld_sel;
  logic [17:0] tbl_ld_addr;
  logic [31:0] tbl_ld_data;
  logic seq_evt_start;
  logic [N_CH-1:0] cfg_chmask;
  logic [N_CH-1:0] hlth_mask;
  logic rxd_rd_valid;
  logic [N_CH-1:0] rxd_rd_outwin;
  logic [N_CH-1:0] rxd_rd_outap;
  logic [8:0] rxd_fp_nappe;
  logic [6:0] rxd_fp_line;
  logic [7:0] rxd_fp_evt_id;
  logic rxd_fp_first;
  logic rxd_fp_last;
  logic [N_CH*CODE_W-1:0] win_rd_data;
  logic [N_CH-1:0] win_rd_erased;
  logic das_fp_valid;
  logic [27:0] das_fp_value;
  logic das_fp_empty;
  logic [10:0] das_fp_ninc;
  logic [8:0] das_fp_nappe;
  logic [6:0] das_fp_line;
  logic [7:0] das_fp_evt_id;
  logic das_fp_first;
  logic das_fp_last;
  logic das_rec_valid;
  logic das_rec_ready;
  logic [43:0] das_rec_data;
  logic [31:0] das_rec_merged;
  logic [31:0] das_win_sbe_count;
  logic [31:0] das_win_dbe_count;
  logic [31:0] das_empty_count;

  gbf_das u_das (
      .clk              (clk),
      .rst_n            (rst_n),
      .tbl_ld_en        (tbl_ld_en),
      .tbl_ld_sel       (tbl_ld_sel),
      .tbl_ld_addr      (tbl_ld_addr),
      .tbl_ld_data      (tbl_ld_data),
      .seq_evt_start    (seq_evt_start),
      .cfg_chmask       (cfg_chmask),
      .hlth_mask        (hlth_mask),
      .rxd_rd_valid     (rxd_rd_valid),
      .rxd_rd_outwin    (rxd_rd_outwin),
      .rxd_rd_outap     (rxd_rd_outap),
      .rxd_fp_nappe     (rxd_fp_nappe),
      .rxd_fp_line      (rxd_fp_line),
      .rxd_fp_evt_id    (rxd_fp_evt_id),
      .rxd_fp_first     (rxd_fp_first),
      .rxd_fp_last      (rxd_fp_last),
      .win_rd_data      (win_rd_data),
      .win_rd_erased    (win_rd_erased),
      .das_fp_valid     (das_fp_valid),
      .das_fp_value     (das_fp_value),
      .das_fp_empty     (das_fp_empty),
      .das_fp_ninc      (das_fp_ninc),
      .das_fp_nappe     (das_fp_nappe),
      .das_fp_line      (das_fp_line),
      .das_fp_evt_id    (das_fp_evt_id),
      .das_fp_first     (das_fp_first),
      .das_fp_last      (das_fp_last),
      .das_rec_valid    (das_rec_valid),
      .das_rec_ready    (das_rec_ready),
      .das_rec_data     (das_rec_data),
      .das_rec_merged   (das_rec_merged),
      .das_win_sbe_count(das_win_sbe_count),
      .das_win_dbe_count(das_win_dbe_count),
      .das_empty_count  (das_empty_count)
  );

  // Test state. Loops run to the variable channels rather than the constant,
  // which keeps them from being unrolled into a huge model.
  int channels;
  logic [DATA_W-1:0] check_mask[5];
  string test_name;
  string cases;
  int seed;
  int points;
  int errors;
  longint cycle;
  int apod[N_CH];
  longint w_tot;
  int evt_id;
  bit seen[N_CH];
  focal_point issue_queue[$];
  focal_point expect_queue[$];
  focal_point win_stage[WIN_LATENCY + 1];
  record_t record_queue[$];
  int records_expected;
  int records_seen;
  int records_total;
  longint sbe_total;
  longint dbe_total;
  longint empty_total;
  int ready_percent;
  longint checked;
  longint record_latency_max;
  int seen_empty;
  int seen_full;
  int seen_saturated;
  int seen_scaled;
  bit check_record_latency;
  bit record_offered;
  longint offer_cycle;
  bit group_open;
  int group_banks;
  int group_shown;
  longint merged_expected;
  int gap_percent;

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

  // Hamming position of data bit i, skipping the powers of two
  function automatic int code_position(int index);
    int position = 2;
    int count = -1;
    while (count < index) begin
      position++;
      if ((position & (position - 1)) != 0) count++;
    end
    return position;
  endfunction

  // Extended Hamming code: data in 17:0, check bits in 22:18, parity in 23
  function automatic logic [CODE_W-1:0] encode(logic [DATA_W-1:0] value);
    logic [CODE_W-1:0] code = '0;
    code[DATA_W-1:0] = value;
    for (int check = 0; check < 5; check++) begin
      code[DATA_W+check] = ^(code[DATA_W-1:0] & check_mask[check]);
    end
    code[CODE_W-1] = ^code[CODE_W-2:0];
    return code;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Reference renormalization, written from the specification
  function automatic longint renormalize(longint sum, longint w_inc, longint total,
                                         output bit empty);
    int exponent;
    longint mant;
    longint estimate;
    longint dev;
    longint inverse;
    longint t;
    longint gain;
    longint product;
    empty = 1'b0;
    if (w_inc == 0) begin
      empty = 1'b1;
      return 0;
    end
    if (w_inc == total) return sum;
    exponent = 0;
    while ((w_inc >> (exponent + 1)) != 0) exponent++;
    mant = (exponent >= 15) ? (w_inc >> (exponent - 15)) : (w_inc << (15 - exponent));

    // Refine the ROM seed by one Newton-Raphson step
    estimate = ((64'd1 << 20) + (mant >> 6)) / (2 * (mant >> 6));
    dev = mant * estimate - (64'sd1 <<< 25);
    inverse = 64 * estimate + (((64'sd1 <<< 18) - estimate * dev) >>> 19);

    t = total * inverse;
    gain = (t + (64'sd1 <<< (exponent + 3))) >>> (exponent + 4);
    if (gain > GAIN_MAX) gain = GAIN_MAX;
    product = (sum * gain + 2048) >>> 12;
    if (product > SUM_MAX) product = SUM_MAX;
    if (product < SUM_MIN) product = SUM_MIN;
    return product;
  endfunction

  // Work out the expected result and records of a focal point
  function automatic void predict(focal_point fp);
    longint sum = 0;
    longint w_inc = 0;
    int count = 0;
    int new_hits[$];
    fp.sbe_used = 0;
    fp.dbe_used = 0;
    for (int e = 0; e < channels; e++) begin
      bit otherwise = !fp.outwin[e] && !fp.outap[e] && !cfg_chmask[e] && !hlth_mask[e] &&
          !fp.erased[e];
      bit dbe = fp.flip_a[e] >= 0 && fp.flip_b[e] >= 0;
      bit sbe = fp.flip_a[e] >= 0 && fp.flip_b[e] < 0;
      if (otherwise && dbe) begin
        fp.dbe_used++;
        if (!seen[e]) new_hits.push_back(e);
      end
      if (otherwise && !dbe) begin
        sum += fp.sample[e];
        w_inc += apod[e];
        count++;
        if (sbe) fp.sbe_used++;
      end
    end
    fp.value = renormalize(sum, w_inc, w_tot, fp.empty);
    fp.ninc  = count;
    if (fp.empty) seen_empty++;
    else if (w_inc == w_tot) seen_full++;
    else if (fp.value == SUM_MAX || fp.value == SUM_MIN) seen_saturated++;
    else seen_scaled++;
    if (new_hits.size() > 0) begin
      record_t record;
      record.channel = new_hits[0];
      foreach (new_hits[i]) begin
        seen[new_hits[i]] = 1'b1;
        if (new_hits[i] < record.channel) record.channel = new_hits[i];
      end
      record.evt = fp.evt;
      record.nappe = fp.nappe;
      record.banks = new_hits.size();
      record.detect_cycle = fp.issue_cycle;
      record_queue.push_back(record);
      records_expected++;
    end
    sbe_total += fp.sbe_used;
    dbe_total += fp.dbe_used;
    if (fp.empty) empty_total++;
  endfunction

  // Drive one clock of stimulus at the falling edge
  task automatic drive_clock(bit issue_allowed);
    focal_point fp = null;
    if (issue_allowed && issue_queue.size() > 0 && !chance(gap_percent)) begin
      fp = issue_queue.pop_front();
      fp.issue_cycle = cycle;
      predict(fp);
      expect_queue.push_back(fp);
    end
    for (int stage = WIN_LATENCY; stage > 0; stage--) win_stage[stage] = win_stage[stage-1];
    win_stage[0] = fp;

    // Sideband and flags, with noise while idle
    rxd_rd_valid = fp != null;
    for (int e = 0; e < channels; e++) begin
      rxd_rd_outwin[e] = (fp != null) ? fp.outwin[e] : 1'($urandom_range(1));
      rxd_rd_outap[e]  = (fp != null) ? fp.outap[e] : 1'($urandom_range(1));
    end
    rxd_fp_nappe  = (fp != null) ? 9'(fp.nappe) : 9'($urandom);
    rxd_fp_line   = (fp != null) ? 7'(fp.line) : 7'($urandom);
    rxd_fp_evt_id = (fp != null) ? 8'(fp.evt) : 8'($urandom);
    rxd_fp_first  = (fp != null) ? fp.first : 1'($urandom_range(1));
    rxd_fp_last   = (fp != null) ? fp.last : 1'($urandom_range(1));

    // Window words two clocks later, noise while idle
    for (int e = 0; e < channels; e++) begin
      focal_point old = win_stage[WIN_LATENCY];
      logic [CODE_W-1:0] code;
      if (old != null) begin
        code = encode(old.sample[e]);
        if (old.flip_a[e] >= 0) code[old.flip_a[e]] ^= 1'b1;
        if (old.flip_b[e] >= 0) code[old.flip_b[e]] ^= 1'b1;
        win_rd_erased[e] = old.erased[e];
      end else begin
        code = CODE_W'($urandom);
        win_rd_erased[e] = 1'($urandom_range(1));
      end
      win_rd_data[e*CODE_W+:CODE_W] = code;
    end
  endtask

  // Check outputs and take records at the falling edge
  task automatic monitor_clock();
    if (das_fp_valid) begin
      if (expect_queue.size() == 0) begin
        fail("output with no focal point in flight");
      end else begin
        focal_point fp = expect_queue.pop_front();
        checked++;
        if (cycle != fp.issue_cycle + LATENCY)
          fail($sformatf("latency %0d, expected %0d", cycle - fp.issue_cycle, LATENCY));
        if ($signed(
                das_fp_value
            ) != fp.value || das_fp_empty != fp.empty || das_fp_ninc != 11'(fp.ninc))
          fail($sformatf(
               "nappe %0d line %0d: value %0d empty %0b ninc %0d, expected %0d %0b %0d",
               fp.nappe,
               fp.line,
               $signed(
                   das_fp_value
               ),
               das_fp_empty,
               das_fp_ninc,
               fp.value,
               fp.empty,
               fp.ninc
               ));
        if (das_fp_nappe != 9'(fp.nappe) || das_fp_line != 7'(fp.line) ||
            das_fp_evt_id != 8'(fp.evt) || das_fp_first != fp.first || das_fp_last != fp.last)
          fail($sformatf(
               "sideband %0d %0d %0d %0b %0b, expected %0d %0d %0d %0b %0b",
               das_fp_nappe,
               das_fp_line,
               das_fp_evt_id,
               das_fp_first,
               das_fp_last,
               fp.nappe,
               fp.line,
               fp.evt,
               fp.first,
               fp.last
               ));
      end
    end
    das_rec_ready = chance(ready_percent);

    // Note when each record is first offered
    if (das_rec_valid && !record_offered) begin
      record_offered = 1'b1;
      offer_cycle = cycle;
    end
    if (das_rec_valid && das_rec_ready) begin
      record_t got;
      int shown;
      record_offered = 1'b0;
      got.channel = int'(das_rec_data[35:24]);
      got.evt = int'(das_rec_data[23:16]);
      got.nappe = int'(das_rec_data[8:0]);
      shown = int'(das_rec_data[15:9]);
      records_seen++;
      records_total++;
      if (das_rec_data[43:36] != REC_WIN_DBE) fail("record of the wrong type");

      // Focal points before this record's own were merged into the last one
      while (record_queue.size() > 0 && !(record_queue[0].channel == got.channel &&
             (record_queue[0].evt & 255) == got.evt && record_queue[0].nappe == got.nappe)) begin
        group_banks += record_queue[0].banks;
        void'(record_queue.pop_front());
      end
      close_group();
      if (record_queue.size() == 0) begin
        fail($sformatf(
             "unexpected record channel %0d event %0d nappe %0d", got.channel, got.evt, got.nappe));
      end else begin
        record_t want = record_queue.pop_front();
        longint latency = offer_cycle - want.detect_cycle;
        if (check_record_latency) begin
          if (latency > record_latency_max) record_latency_max = latency;
          if (latency > RECORD_BOUND) fail($sformatf("record offered after %0d clocks", latency));
        end
        group_open  = 1'b1;
        group_banks = want.banks;
        group_shown = shown;
      end
    end
  endtask

  // Check the merged count of the last record once its group is complete
  function automatic void close_group();
    int others;
    if (!group_open) return;
    others = group_banks - 1;
    merged_expected += others;
    if (group_shown != ((others > SHOWN_MAX) ? SHOWN_MAX : others))
      fail($sformatf("record carries %0d merged banks, expected %0d", group_shown, others));
    group_open  = 1'b0;
    group_banks = 0;
  endfunction

  // Run the clock until every focal point has come out
  task automatic run_until_drained(int extra = 0);
    while (issue_queue.size() > 0 || expect_queue.size() > 0) begin
      @(negedge clk);
      monitor_clock();
      drive_clock(1'b1);
    end
    repeat (extra) begin
      @(negedge clk);
      monitor_clock();
      drive_clock(1'b0);
    end
  endtask

  task automatic issue_all();
    while (issue_queue.size() > 0) begin
      @(negedge clk);
      monitor_clock();
      drive_clock(1'b1);
    end
  endtask

  task automatic idle(int clocks);
    repeat (clocks) begin
      @(negedge clk);
      monitor_clock();
      drive_clock(1'b0);
    end
  endtask

  // Wait until the unit is quiet, then close the last record's group
  task automatic drain_records();
    int quiet = 0;
    int waited = 0;
    while (quiet < LATENCY + 16 && waited < 4 * N_CH + 200) begin
      idle(1);
      waited++;
      quiet = das_rec_valid ? 0 : quiet + 1;
    end
    while (record_queue.size() > 0 && group_open) begin
      group_banks += record_queue[0].banks;
      void'(record_queue.pop_front());
    end
    close_group();
    if (record_queue.size() > 0) fail($sformatf("%0d records never came", record_queue.size()));
    if (das_rec_merged != 32'(merged_expected))
      fail($sformatf("REC_MERGED_DAS %0d, expected %0d", das_rec_merged, merged_expected));
  endtask

  // Load the apodization table through the load port
  task automatic load_apod(int weights[N_CH]);
    @(negedge clk);
    for (int e = 0; e < channels; e++) begin
      tbl_ld_en   = 1'b1;
      tbl_ld_sel  = TBL_APOD;
      tbl_ld_addr = 18'(e);
      tbl_ld_data = {16'($urandom), 16'(weights[e])};
      @(negedge clk);
      tbl_ld_en = 1'b0;

      // Words of other tables and past the end must be ignored
      if (chance(10)) begin
        tbl_ld_en   = 1'b1;
        tbl_ld_sel  = 4'(random_range(1, 7));
        tbl_ld_addr = 18'(e);
        tbl_ld_data = $urandom;
        @(negedge clk);
        tbl_ld_en = 1'b0;
      end
    end
    tbl_ld_en   = 1'b1;
    tbl_ld_sel  = TBL_APOD;
    tbl_ld_addr = 18'(N_CH + random_range(0, 100));
    tbl_ld_data = $urandom;
    @(negedge clk);
    tbl_ld_en = 1'b0;
    w_tot = 0;
    for (int e = 0; e < channels; e++) begin
      apod[e] = weights[e];
      w_tot += weights[e];
    end
    idle(2 * LATENCY);
  endtask

  task automatic start_event();
    idle(LATENCY + 4);
    evt_id = (evt_id + 1) & 255;
    foreach (seen[e]) seen[e] = 1'b0;
    seq_evt_start = 1'b1;
    @(negedge clk);
    monitor_clock();
    drive_clock(1'b0);
    seq_evt_start = 1'b0;
    idle(2);
  endtask

  function automatic int random_sample();
    int pick = random_range(0, 99);
    if (pick < 40) return random_range(-(1 << 17), (1 << 17) - 1);
    if (pick < 75) return random_range(-2000, 2000);
    if (pick < 85) return (1 << 17) - 1 - random_range(0, 3);
    if (pick < 95) return -(1 << 17) + random_range(0, 3);
    return 0;
  endfunction

  // A focal point with random exclusions and errors
  function automatic focal_point random_fp(int nappe, int line, bit first, bit last,
                                           bit new_dbe_allowed);
    focal_point fp = new();
    int style = random_range(0, 99);
    int out_percent = (style < 10) ? 0 : (style < 20) ? 100 : random_range(0, 60);
    int dbe_banks = (new_dbe_allowed && chance(20)) ? random_range(1, 3) : 0;
    fp.nappe = nappe;
    fp.line  = line;
    fp.evt   = evt_id;
    fp.first = first;
    fp.last  = last;
    for (int e = 0; e < channels; e++) begin
      fp.sample[e] = random_sample();
      fp.outwin[e] = chance(out_percent / 2);
      fp.outap[e]  = chance(out_percent / 2);
      fp.erased[e] = (style >= 10) && chance(5);
      if (style >= 10 && chance(3)) fp.flip_a[e] = random_range(0, CODE_W - 1);
    end

    // Double-bit errors only on banks already recorded, unless allowed
    for (int e = 0; e < channels; e++) begin
      if (style >= 10 && chance(2) && (seen[e] || fp.outwin[e] || fp.erased[e])) begin
        fp.flip_a[e] = random_range(0, CODE_W - 1);
        fp.flip_b[e] = (fp.flip_a[e] + random_range(1, CODE_W - 1)) % CODE_W;
      end
    end
    for (int i = 0; i < dbe_banks; i++) begin
      int e = random_range(0, N_CH - 1);
      fp.flip_a[e] = random_range(0, CODE_W - 1);
      fp.flip_b[e] = (fp.flip_a[e] + random_range(1, CODE_W - 1)) % CODE_W;
    end
    return fp;
  endfunction

  function automatic void random_masks(int percent);
    for (int e = 0; e < channels; e++) begin
      cfg_chmask[e] = chance(percent);
      hlth_mask[e]  = chance(percent);
    end
  endfunction

  function automatic void random_weights(ref int weights[N_CH]);
    int style = random_range(0, 3);
    for (int e = 0; e < channels; e++) begin
      case (style)
        0: weights[e] = random_range(0, 65535);
        1: weights[e] = 65535;
        2: weights[e] = chance(20) ? 0 : random_range(1, 65535);
        default: weights[e] = random_range(0, 255);
      endcase
    end
  endfunction

  // Random sums with every exclusion, single and double errors
  task automatic case_random();
    int weights[N_CH];
    int events = (N_CH >= 1024) ? 2 : 6;
    int lines = (N_CH >= 1024) ? 3 : 8;
    int nappes = (points + events * lines - 1) / (events * lines);
    $display("case random: %0d events of %0d nappes x %0d lines", events, nappes, lines);
    for (int event_index = 0; event_index < events; event_index++) begin
      if (event_index == 0 || chance(50)) begin
        random_weights(weights);
        load_apod(weights);
      end
      random_masks(chance(50) ? 0 : 5);
      start_event();
      for (int n = 0; n < nappes; n++) begin
        for (int l = 0; l < lines; l++) begin
          // Allow new double-bit errors only when no record is outstanding, so
          // that batches never overlap
          bit allow = records_expected == records_seen;
          focal_point fp = random_fp(
              n, l, n == 0 && l == 0, n == nappes - 1 && l == lines - 1, allow
          );
          issue_queue.push_back(fp);
          issue_all();
        end
      end
      run_until_drained();
      drain_records();
      $display("  event %0d done, %0d focal points checked", evt_id, checked);
    end
  endtask

  // An equal echo on every element restores the full-aperture value
  task automatic case_renorm();
    int weights[N_CH];
    real worst = 0.0;
    int trials = (N_CH >= 1024) ? 4 : 40;
    $display("case renorm: equal echo under masks, erasures and corrected errors");
    random_weights(weights);
    for (int e = 0; e < channels; e++) weights[e] = random_range(16384, 65535);
    load_apod(weights);
    random_masks(0);
    start_event();
    for (int trial = 0; trial < trials; trial++) begin
      focal_point fp = new();
      int echo = random_range(1000, 8000);
      longint sum_all = 0;
      fp.nappe = trial;
      fp.evt   = evt_id;
      for (int e = 0; e < channels; e++) begin
        fp.sample[e] = int'((longint'(echo) * apod[e] + 2048) >>> 12);
        sum_all += fp.sample[e];
        if (trial > 0) begin
          fp.outap[e]   = chance(30);
          fp.erased[e]  = chance(5);
          cfg_chmask[e] = 1'b0;
          if (chance(5)) fp.flip_a[e] = random_range(0, CODE_W - 1);
        end
      end
      issue_queue.push_back(fp);
      run_until_drained();
      if (!fp.empty) begin
        real error_db = 20.0 * $log10(real'(fp.value) / real'(sum_all));
        if (error_db < 0) error_db = -error_db;
        if (error_db > worst) worst = error_db;
        if (error_db > 0.05) fail($sformatf("equal echo off by %f dB", error_db));
      end
    end
    $display("FIGURE das_renorm_equal_echo_error_db %f", worst);
  endtask

  // Hann apodization, F = 2 at 5 mm: about 100 central elements included
  task automatic case_hann();
    int weights[N_CH];
    real radius = (5.0 / (2.0 * 2.0)) / (1540.0 / 3.5e6 / 2.0 * 1000.0);
    real weight_inc = 0.0;
    real weight_all = 0.0;
    longint full;
    focal_point fp_full = new();
    focal_point fp_near = new();
    int echo = 1000;
    real by_weight_db;
    real by_count_db;
    longint by_count;
    longint sum_near = 0;
    $display("case hann: aperture radius %f pitches", radius);
    for (int e = 0; e < channels; e++) begin
      int  i = e % COLS;
      int  j = e / COLS;
      real hx = 0.5 - 0.5 * $cos(2.0 * 3.14159265358979 * (i + 0.5) / COLS);
      real hy = (ROWS > 1) ? 0.5 - 0.5 * $cos(2.0 * 3.14159265358979 * (j + 0.5) / ROWS) : 1.0;
      weights[e] = int'($floor(65535.0 * hx * hy + 0.5));
    end
    load_apod(weights);
    random_masks(0);
    start_event();
    fp_full.evt   = evt_id;
    fp_near.evt   = evt_id;
    fp_near.nappe = 1;
    for (int e = 0; e < channels; e++) begin
      real x = (e % COLS) - (COLS - 1) / 2.0;
      real y = (e / COLS) - (ROWS - 1) / 2.0;
      int  sample = int'((longint'(echo) * apod[e] + 2048) >>> 12);
      fp_full.sample[e] = sample;
      fp_near.sample[e] = sample;
      fp_near.outap[e]  = (x * x + y * y) > radius * radius;
      weight_all += apod[e] / 65535.0;
      if (!fp_near.outap[e]) weight_inc += apod[e] / 65535.0;
    end
    issue_queue.push_back(fp_full);
    issue_queue.push_back(fp_near);
    run_until_drained();
    full = fp_full.value;
    by_weight_db = 20.0 * $log10(real'(fp_near.value) / real'(full));
    for (int e = 0; e < channels; e++) if (!fp_near.outap[e]) sum_near += fp_near.sample[e];
    by_count = sum_near * N_CH / fp_near.ninc;
    by_count_db = 20.0 * $log10(real'(by_count) / real'(full));
    $display("FIGURE das_hann_included_elements %0d", fp_near.ninc);
    $display("FIGURE das_hann_mean_weight_all %f", weight_all / N_CH);
    $display("FIGURE das_hann_mean_weight_included %f", weight_inc / fp_near.ninc);
    $display("FIGURE das_hann_error_by_weight_db %f", by_weight_db);
    $display("FIGURE das_hann_error_by_count_db %f", by_count_db);
    if (by_weight_db > 0.05 || by_weight_db < -0.05)
      fail($sformatf("near field off by %f dB with weight renormalization", by_weight_db));
  endtask

  // W_inc = 0 by exclusion and by zero weights
  task automatic case_empty();
    int weights[N_CH];
    $display("case empty: nothing included, or only zero weights");
    for (int e = 0; e < channels; e++) weights[e] = (e % 4 == 0) ? 0 : random_range(1, 65535);
    load_apod(weights);
    random_masks(0);
    start_event();
    for (int trial = 0; trial < 6; trial++) begin
      focal_point fp = new();
      fp.nappe = trial;
      fp.evt   = evt_id;
      for (int e = 0; e < channels; e++) begin
        fp.sample[e] = random_sample();
        case (trial % 3)
          0: fp.outwin[e] = 1'b1;
          1: fp.outap[e] = (e % 4 != 0);
          default: fp.erased[e] = (e % 4 != 0);
        endcase
      end
      issue_queue.push_back(fp);
    end
    run_until_drained();
  endtask

  // Large sums with a large gain saturate both ways
  task automatic case_saturate();
    int weights[N_CH];
    $display("case saturate: gain clamp and 28-bit saturation");
    for (int e = 0; e < channels; e++) weights[e] = 65535;
    weights[0] = 1;
    weights[1] = 1;
    load_apod(weights);
    random_masks(0);
    start_event();
    for (int trial = 0; trial < 8; trial++) begin
      focal_point fp = new();
      fp.nappe = trial;
      fp.evt   = evt_id;
      for (int e = 0; e < channels; e++) begin
        fp.sample[e] = (trial % 2 == 0) ? (1 << 17) - 1 : -(1 << 17);
        fp.outap[e]  = (trial < 4) ? (e > 1) : (e >= N_CH / 2);
      end
      issue_queue.push_back(fp);
    end
    run_until_drained();
  endtask

  // Reset in mid-traffic, then a focal point in the first clock after it
  task automatic case_reset();
    int weights[N_CH];
    int hold = random_range(1, 4);
    $display("case reset: reset for %0d clocks with focal points and records in flight", hold);
    random_weights(weights);
    load_apod(weights);
    random_masks(5);
    start_event();
    for (int k = 0; k < 24; k++) begin
      focal_point fp = random_fp(k / 4, k % 4, k == 0, 1'b0, k == 0);
      issue_queue.push_back(fp);
    end
    repeat (12) begin
      @(negedge clk);
      monitor_clock();
      drive_clock(1'b1);
    end

    // Everything in flight is lost, and the statistics restart from zero
    rst_n = 1'b0;
    issue_queue.delete();
    expect_queue.delete();
    record_queue.delete();
    records_expected = 0;
    records_seen = 0;
    record_offered = 1'b0;
    group_open = 1'b0;
    group_banks = 0;
    merged_expected = 0;
    sbe_total = 0;
    dbe_total = 0;
    empty_total = 0;
    foreach (seen[e]) seen[e] = 1'b0;
    repeat (hold) begin
      drive_clock(1'b0);
      @(negedge clk);
      if (das_fp_valid || das_rec_valid) fail("output during reset");
    end
    rst_n = 1'b1;
    for (int k = 0; k < 16; k++) begin
      focal_point fp = random_fp(6 + k / 4, k % 4, 1'b0, k == 15, 1'b0);
      if (k == 0) begin
        int bank = random_range(0, N_CH - 1);
        cfg_chmask[bank] = 1'b0;
        hlth_mask[bank]  = 1'b0;
        fp.outwin[bank]  = 1'b0;
        fp.outap[bank]   = 1'b0;
        fp.erased[bank]  = 1'b0;
        fp.flip_a[bank]  = 4;
        fp.flip_b[bank]  = 9;
      end
      issue_queue.push_back(fp);
    end
    gap_percent = 0;
    drive_clock(1'b1);
    gap_percent = 20;
    run_until_drained();
    drain_records();
  endtask

  // Records: one per bank per event, batches, deferral and event start
  task automatic case_dbe();
    int weights[N_CH];
    focal_point fp;
    int bank_a = random_range(0, N_CH - 1);
    int bank_b = (bank_a + random_range(1, N_CH - 1)) % N_CH;
    int bank_c = (bank_b + random_range(1, N_CH - 2)) % N_CH;
    $display("case dbe: banks %0d, %0d and %0d", bank_a, bank_b, bank_c);
    if (bank_c == bank_a) bank_c = (bank_c + 1) % N_CH;
    if (bank_c == bank_b) bank_c = (bank_c + 1) % N_CH;
    random_weights(weights);
    load_apod(weights);
    random_masks(0);
    start_event();

    // A single bank, repeated: one record
    for (int n = 0; n < 4; n++) begin
      fp = random_fp(n, 0, n == 0, 1'b0, 1'b0);
      fp.outwin[bank_a] = 1'b0;
      fp.outap[bank_a] = 1'b0;
      fp.erased[bank_a] = 1'b0;
      fp.flip_a[bank_a] = n;
      fp.flip_b[bank_a] = n + 7;
      issue_queue.push_back(fp);
    end
    run_until_drained();
    drain_records();

    // An error on an excluded element writes nothing
    fp = random_fp(5, 0, 1'b0, 1'b0, 1'b0);
    fp.erased[bank_b] = 1'b1;
    fp.flip_a[bank_b] = 2;
    fp.flip_b[bank_b] = 20;
    issue_queue.push_back(fp);
    run_until_drained();

    // Two banks in one focal point, then banks that come while it waits
    $display("case dbe: banks that come while a record waits are merged into the next record");
    ready_percent = 0;
    fp = random_fp(6, 0, 1'b0, 1'b0, 1'b0);
    for (int k = 0; k < 2; k++) begin
      int e = (k == 0) ? bank_b : bank_c;
      fp.outwin[e] = 1'b0;
      fp.outap[e]  = 1'b0;
      fp.erased[e] = 1'b0;
      fp.flip_a[e] = 0;
      fp.flip_b[e] = 23;
    end
    issue_queue.push_back(fp);
    run_until_drained();
    idle(4);
    for (int k = 0; k < 3; k++) begin
      int bank_d = (bank_a + 1 + 2 * k) % N_CH;
      while (bank_d == bank_a || bank_d == bank_b || bank_d == bank_c) bank_d = (bank_d + 1) % N_CH;
      fp = random_fp(7 + k, 0, 1'b0, 1'b0, 1'b0);
      fp.outwin[bank_d] = 1'b0;
      fp.outap[bank_d]  = 1'b0;
      fp.erased[bank_d] = 1'b0;
      fp.flip_a[bank_d] = 5;
      fp.flip_b[bank_d] = 6;
      issue_queue.push_back(fp);
    end
    check_record_latency = 1'b0;
    run_until_drained();
    idle(8);
    ready_percent = 50;
    drain_records();
    check_record_latency = 1'b1;

    // Every bank fails in one focal point
    $display("case dbe: every bank fails in one focal point, the count saturates at %0d", SHOWN_MAX);
    start_event();
    fp = random_fp(2, 0, 1'b0, 1'b0, 1'b0);
    for (int e = 0; e < channels; e++) begin
      cfg_chmask[e] = 1'b0;
      hlth_mask[e]  = 1'b0;
      fp.outwin[e]  = 1'b0;
      fp.outap[e]   = 1'b0;
      fp.erased[e]  = 1'b0;
      fp.flip_a[e]  = 1;
      fp.flip_b[e]  = 3;
    end
    issue_queue.push_back(fp);
    run_until_drained();
    drain_records();

    // A new event records the same bank again
    start_event();
    fp = random_fp(0, 0, 1'b1, 1'b0, 1'b0);
    fp.outwin[bank_a] = 1'b0;
    fp.outap[bank_a] = 1'b0;
    fp.erased[bank_a] = 1'b0;
    fp.flip_a[bank_a] = 3;
    fp.flip_b[bank_a] = 4;
    issue_queue.push_back(fp);
    run_until_drained();
    drain_records();
  endtask

  // Main sequence
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "das";
    if (!$value$plusargs("case=%s", cases)) cases = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("points=%d", points)) points = 2000;
    void'($urandom(seed));
    channels = N_CH;
    for (int check = 0; check < 5; check++) begin
      check_mask[check] = '0;
      for (int i = 0; i < DATA_W; i++)
      check_mask[check][i] = ((code_position(i) >> check) & 1) != 0;
    end
    $display("tb_das: %0dx%0d (%0d channels), latency %0d, cases %s, seed %0d", ROWS, COLS, N_CH,
             LATENCY, cases, seed);
    errors = 0;
    cycle = 0;
    evt_id = 0;
    ready_percent = 60;
    gap_percent = 20;
    records_expected = 0;
    records_seen = 0;
    records_total = 0;
    sbe_total = 0;
    dbe_total = 0;
    empty_total = 0;
    checked = 0;
    record_latency_max = 0;
    seen_empty = 0;
    seen_full = 0;
    seen_saturated = 0;
    seen_scaled = 0;
    check_record_latency = 1'b1;
    record_offered = 1'b0;
    group_open = 1'b0;
    group_banks = 0;
    merged_expected = 0;
    for (int stage = 0; stage <= WIN_LATENCY; stage++) win_stage[stage] = null;
    rst_n = 1'b0;
    tbl_ld_en = 1'b0;
    tbl_ld_sel = '0;
    tbl_ld_addr = '0;
    tbl_ld_data = '0;
    seq_evt_start = 1'b0;
    cfg_chmask = '0;
    hlth_mask = '0;
    das_rec_ready = 1'b0;
    drive_clock(1'b0);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    idle(4);

    if (has_case("random")) case_random();
    if (has_case("renorm")) case_renorm();
    if (has_case("hann")) case_hann();
    if (has_case("empty")) case_empty();
    if (has_case("saturate")) case_saturate();
    if (has_case("dbe")) case_dbe();
    if (has_case("reset")) case_reset();
    idle(LATENCY + 8);
    drain_records();

    // Statistics since reset
    if (das_win_sbe_count != 32'(sbe_total))
      fail($sformatf("WIN_SBE_COUNT %0d, expected %0d", das_win_sbe_count, sbe_total));
    if (das_win_dbe_count != 32'(dbe_total))
      fail($sformatf("WIN_DBE_COUNT %0d, expected %0d", das_win_dbe_count, dbe_total));
    if (das_empty_count != 32'(empty_total))
      fail($sformatf("EMPTY_COUNT %0d, expected %0d", das_empty_count, empty_total));
    if (expect_queue.size() != 0) fail("focal points never came out");

    $display("focal points: %0d empty, %0d fully included, %0d saturated, %0d renormalized",
             seen_empty, seen_full, seen_saturated, seen_scaled);
    $display("window words: %0d corrected and %0d uncorrectable counted", sbe_total, dbe_total);
    if (seen_scaled == 0) fail("no focal point was renormalized");
    $display("FIGURE das_latency_clocks %0d", LATENCY);
    $display("FIGURE das_focal_points_checked %0d", checked);
    $display("FIGURE das_records %0d", records_total);
    $display("FIGURE das_record_latency_max_clocks %0d", record_latency_max);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1);
    end
  end

endmodule
