// Window unit testbench
`timescale 1ns / 1ps
`include "gbf_build.vh"

module tb_win;

`include "gbf_params.vh"
`include "gbf_formats.vh"
`include "gbf_faults.vh"

  // Loop counters and indices are integers of which only the low bits are used.
  /* verilator lint_off UNUSEDSIGNAL */
  // The per-clock engine updates its reference model in clock order with blocking assignments.
  /* verilator lint_off BLKSEQ */
  // The engine reads the reset that it drives, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  localparam integer P = GBF_PORTS;
  localparam integer NCH = GBF_N_CH;
  localparam integer D = GBF_D;
  localparam integer IW = GBF_D_W + 1;
  localparam integer LAT = GBF_WGT_LATENCY;
  localparam integer RD_LAT = GBF_WIN_RD_LATENCY;
  localparam integer RXD_LAT = GBF_RXD_LATENCY;
  localparam integer WORDS = GBF_FRAME_WORDS;
  localparam integer MAXS = 4096;
  localparam integer MAXSLOT = MAXS / 16;
  localparam integer COMMIT_LAT = LAT + 4;
  localparam integer OVER_LAT = 3;
  localparam integer RING = 32;
  localparam integer GOOD = 0;
  localparam integer PARTIAL = 1;
  localparam integer ERASED = 2;
  localparam integer LO_FIXED = 0;
  localparam integer LO_FOLLOW = 1;
  localparam integer LO_TXD = 2;
  localparam integer RD_NONE = 0;
  localparam integer RD_RANDOM = 1;
  localparam integer RD_TXD = 2;

  // Design under test
  reg               clk;
  reg               rst_n;
  reg               seq_evt_start;
  reg  [7:0]        seq_evt_id;
  reg  [13:0]       cfg_samples;
  reg  [P-1:0]      wgt_wr_valid;
  reg  [P-1:0]      wgt_wr_first;
  reg  [P*14-1:0]   wgt_wr_index;
  reg  [P*3-1:0]    wgt_wr_group;
  reg  [P*144-1:0]  wgt_wr_data;
  reg  [P-1:0]      lnk_slot_valid;
  reg  [P-1:0]      lnk_slot_erase;
  reg  [P*9-1:0]    lnk_slot_index;
  reg  [13:0]       txd_lo_pending;
  reg               rxd_rd_valid;
  reg  [NCH*IW-1:0] rxd_rd_index;
  wire [NCH*24-1:0] win_rd_data;
  wire [NCH-1:0]    win_rd_erased;
  wire [14:0]       win_commit;
  wire              win_overrun;
  wire              win_rec_valid;
  reg               win_rec_ready;
  wire [43:0]       win_rec_data;

  gbf_win dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_evt_start (seq_evt_start),
      .seq_evt_id    (seq_evt_id),
      .cfg_samples   (cfg_samples),
      .wgt_wr_valid  (wgt_wr_valid),
      .wgt_wr_first  (wgt_wr_first),
      .wgt_wr_index  (wgt_wr_index),
      .wgt_wr_group  (wgt_wr_group),
      .wgt_wr_data   (wgt_wr_data),
      .lnk_slot_valid(lnk_slot_valid),
      .lnk_slot_erase(lnk_slot_erase),
      .lnk_slot_index(lnk_slot_index),
      .txd_lo_pending(txd_lo_pending),
      .rxd_rd_valid  (rxd_rd_valid),
      .rxd_rd_index  (rxd_rd_index),
      .win_rd_data   (win_rd_data),
      .win_rd_erased (win_rd_erased),
      .win_commit    (win_commit),
      .win_overrun   (win_overrun),
      .win_rec_valid (win_rec_valid),
      .win_rec_ready (win_rec_ready),
      .win_rec_data  (win_rec_data)
  );

  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  string  test_name;
  string  scenario;
  integer seed;
  integer tclk;
  integer watchdog;

  // Print the clocks run, from which the mutant runner sets +watchdog
  final $display("watchdog count %0d of %0d", tclk, watchdog);

  integer reads_checked;
  integer erased_checked;
  integer edge_reads;

  task automatic fail(input string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  // SECDED code word, written from the code definition: data bit i sits at the i-th
  // Hamming position that is not a power of two, check bit k covers the positions with
  // bit k set, and the top bit is the parity of the other 23.
  function automatic [23:0] encode(input [17:0] data);
    integer    position;
    integer    i;
    integer    k;
    reg [4:0]  check;
    check = 5'd0;
    i = 0;
    for (position = 3; i < 18; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        for (k = 0; k < 5; k = k + 1) begin
          if (((position >> k) & 1) != 0) check[k] = check[k] ^ data[i];
        end
        i = i + 1;
      end
    end
    encode = {^{check, data}, check, data};
  endfunction

  function automatic [17:0] random_sample();
    case ($urandom_range(9, 0))
      0: random_sample = 18'h1FFFF;
      1: random_sample = 18'h20000;
      2: random_sample = 18'h00000;
      default: random_sample = 18'($urandom);
    endcase
  endfunction

  // Reference window: every written sample by absolute index, erased slots per port
  reg [17:0] mdl_data[0:NCH-1][0:MAXS-1];
  bit        mdl_ok[0:NCH-1][0:MAXS-1];
  bit        mdl_erased[0:P-1][0:MAXSLOT-1];
  bit        mdl_frozen[0:P-1];
  integer    evt_ptr[0:P-1];
  integer    evt_start_clock;
  integer    guard_until;
  bit        evt_active;
  bit        evt_over;
  integer    over_pulse_clock;
  integer    over_port;
  integer    over_slot;
  integer    over_index;
  integer    samples;
  integer    m_hist[0:RING-1];
  integer    lo_hist[0:RING-1];
  integer    lo_now;
  integer    prev_commit;

  // Port sources on the link timeline, with the weighting delay in front of the window
  bit         ring_valid[0:RING-1][0:P-1];
  bit         ring_first[0:RING-1][0:P-1];
  integer     ring_index[0:RING-1][0:P-1];
  integer     ring_group[0:RING-1][0:P-1];
  reg [143:0] ring_data[0:RING-1][0:P-1];
  bit         sring_valid[0:RING-1][0:P-1];
  bit         sring_erase[0:RING-1][0:P-1];
  integer     sring_slot[0:RING-1][0:P-1];
  bit         sring_new[0:RING-1][0:P-1];

  integer src_slot[0:P-1];
  integer src_word[0:P-1];
  integer src_kind[0:P-1];
  integer src_stop[0:P-1];
  integer src_wait[0:P-1];
  bit     src_started[0:P-1];
  bit     src_run[0:P-1];
  integer src_pause_word[0:P-1];
  integer src_pause_slot[0:P-1];
  integer src_allow_slot[0:P-1];
  integer src_force_slot[0:P-1];
  integer src_force_kind[0:P-1];
  integer src_skew[0:P-1];
  integer src_lag[0:P-1];
  integer src_gap;
  integer src_mode;
  integer src_t0;
  integer bad_pct;
  integer slot_q[P][$];
  bit     erase_q[P][$];
  integer max_written[0:P-1];
  integer min_margin;

  // Word driven straight into the window in the first clock after a reset
  bit         ovr_valid[0:P-1];
  integer     ovr_index[0:P-1];
  reg [143:0] ovr_data[0:P-1];

  // Read checks, kept by the clock of the read
  bit         rd_any[0:RING-1];
  bit         rd_chk[0:RING-1][0:NCH-1];
  bit         rd_chk_data[0:RING-1][0:NCH-1];
  bit         rd_exp_erased[0:RING-1][0:NCH-1];
  reg [23:0]  rd_exp_code[0:RING-1][0:NCH-1];
  integer     rd_abs[0:RING-1][0:NCH-1];
  bit         rd_edge[0:RING-1][0:NCH-1];

  // Scenario controls
  integer lo_mode;
  integer lo_fixed;
  integer lo_follow;
  integer rd_mode;
  integer rd_pct;
  bit     start_req;
  integer start_lo;
  bit     dir_req;
  integer dir_lo;
  integer dir_hi;
  integer keep_index;
  integer rec_ready_pct;
  integer next_evt_id;
  integer commit_seen;
  bit     engine_on;
  bit     xr_req;
  bit     xr_all;
  integer xr_ch;
  integer xr_index;
  reg [23:0] xr_code[0:NCH-1];
  integer rst_count;
  bit     rst_word;
  integer rst_release;

  // Issue model for the budget runs
  integer cfg_lines;
  integer cfg_step;
  integer cfg_span;
  integer cfg_lo0;
  integer cfg_nappes;
  integer txd_next;
  integer txd_fp;
  integer txd_done;
  bit     txd_stall;
  integer rdq_time[$];
  integer rdq_nappe[$];
  bit     rdq_last[$];

  function automatic integer lo_of(input integer n);
    lo_of = cfg_lo0 + ((n * cfg_step) >> 4);
  endfunction

  // Flip bits of a stored bank row through the behavioural RAM
  event      inject;
  integer    inject_ch;
  integer    inject_row;
  reg [47:0] inject_mask;

  genvar gp;
  genvar gc;
  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_inject
      for (gc = 0; gc < 8; gc = gc + 1) begin : g_bank
        always @(inject) begin
          if (inject_ch == gp * 64 + gc) begin
            dut.g_port[gp].u_port.g_bank[gc].u_bank.g_behavioural.mem[inject_row] ^= inject_mask;
          end
        end
      end
    end
  endgenerate

  // Clear the reference window for a new event
  task automatic model_reset();
    integer c;
    integer s;
    integer p;
    for (c = 0; c < NCH; c = c + 1) begin
      for (s = 0; s < MAXS; s = s + 1) mdl_ok[c][s] = 0;
    end
    for (p = 0; p < P; p = p + 1) begin
      for (s = 0; s < MAXSLOT; s = s + 1) mdl_erased[p][s] = 0;
      mdl_frozen[p] = 0;
      evt_ptr[p] = 0;
      max_written[p] = -1;
    end
    evt_over = 0;
    over_pulse_clock = -1;
  endtask

  task automatic source_reset();
    integer p;
    for (p = 0; p < P; p = p + 1) begin
      src_slot[p] = 0;
      src_word[p] = 0;
      src_started[p] = 0;
      src_wait[p] = 0;
      src_pause_word[p] = -1;
      src_pause_slot[p] = -1;
      src_allow_slot[p] = -1;
      src_force_slot[p] = -1;
      slot_q[p].delete();
      erase_q[p].delete();
    end
  endtask

  task automatic next_frame(input integer p);
    src_slot[p] = src_slot[p] + 1;
    src_word[p] = 0;
    src_started[p] = 0;
    if (src_mode == 0) begin
      src_wait[p] = (src_gap > 0) ? $urandom_range(src_gap, 0) : 0;
      if (src_lag[p] > 0) src_wait[p] = src_wait[p] + $urandom_range(src_lag[p], src_lag[p] / 2);
    end
  endtask

  // One clock of a port source
  task automatic source_step(input integer p, input integer h);
    integer j;
    integer k;
    integer s;
    integer r;
    reg [143:0] data;
    integer m;
    ring_valid[h][p] = 0;
    if (!src_run[p] || src_slot[p] >= samples / 16) return;
    if (src_wait[p] > 0) begin
      src_wait[p] = src_wait[p] - 1;
      return;
    end
    j = src_slot[p];
    if (!src_started[p]) begin
      if (src_mode == 1) begin
        if (tclk < src_t0 + 128 * j + src_skew[p]) return;
      end else if (16 * j + 15 >= lo_now + D && src_allow_slot[p] != j) begin
        return;
      end
      src_started[p] = 1;
      r = $urandom_range(99, 0);
      if (src_force_slot[p] == j) src_kind[p] = src_force_kind[p];
      else if (src_mode == 1 || r >= bad_pct) src_kind[p] = GOOD;
      else if (r < bad_pct / 2) src_kind[p] = PARTIAL;
      else src_kind[p] = ERASED;
      src_stop[p] = $urandom_range(WORDS - 1, 1);
    end
    if (src_kind[p] == ERASED) begin
      slot_q[p].push_back(j);
      erase_q[p].push_back(1);
      next_frame(p);
      return;
    end
    if (src_pause_slot[p] == j && src_word[p] == src_pause_word[p]) return;
    if (src_kind[p] == PARTIAL && src_word[p] == src_stop[p]) begin
      slot_q[p].push_back(j);
      erase_q[p].push_back(1);
      next_frame(p);
      return;
    end
    k = src_word[p];
    s = 16 * j + k / 8;
    for (m = 0; m < 8; m = m + 1) data[m*18+:18] = random_sample();
    ring_valid[h][p] = 1;
    ring_first[h][p] = (k == 0);
    ring_index[h][p] = s;
    ring_group[h][p] = k % 8;
    ring_data[h][p] = data;
    src_word[p] = k + 1;
    if (src_word[p] == WORDS) begin
      slot_q[p].push_back(j);
      erase_q[p].push_back(0);
      next_frame(p);
    end
  endtask

  // Emit at most one slot event per port per clock
  task automatic slot_step(input integer p, input integer h);
    sring_valid[h][p] = 0;
    if (slot_q[p].size() == 0) return;
    sring_valid[h][p] = 1;
    sring_slot[h][p] = slot_q[p].pop_front();
    sring_erase[h][p] = erase_q[p].pop_front();
    sring_new[h][p] = 1;
    lnk_slot_valid[p] = 1'b1;
    lnk_slot_erase[p] = sring_erase[h][p];
    lnk_slot_index[p*9+:9] = 9'(sring_slot[h][p]);
    if (evt_ptr[p] < samples) evt_ptr[p] = evt_ptr[p] + 16;
  endtask

  // Expect an overrun found at window input clock u
  task automatic expect_overrun(input integer p, input integer slot, input integer index, input integer u);
    if (!evt_over) begin
      evt_over = 1;
      over_pulse_clock = u + OVER_LAT;
      over_port = p;
      over_slot = slot;
      over_index = index;
      $display("[%0d] overrun expected on port %0d, index %0d, lo_pending %0d", tclk, p, index, lo_hist[u%RING]);
    end
  endtask

  // Apply what reaches the window input in this clock to the reference window
  task automatic model_land(input integer u, input integer h_word, input integer h_slot);
    integer p;
    integer m;
    integer s;
    integer limit;
    bit     over_now[0:P-1];
    bit     guarded;
    limit = lo_now + D;
    guarded = (u <= guard_until);
    for (p = 0; p < P; p = p + 1) over_now[p] = 0;
    for (p = 0; p < P; p = p + 1) begin
      if (ovr_valid[p] || (ring_valid[h_word][p] && !guarded)) begin
        s = ovr_valid[p] ? ovr_index[p] : ring_index[h_word][p];
        if (s >= limit) begin
          over_now[p] = 1;
          expect_overrun(p, s / 16, s, u);
        end else if (!mdl_frozen[p]) begin
          for (m = 0; m < 8; m = m + 1) begin
            if (ovr_valid[p]) begin
              mdl_data[64*p+m][s] = ovr_data[p][m*18+:18];
              mdl_ok[64*p+m][s] = 1;
            end else begin
              mdl_data[64*p+8*ring_group[h_word][p]+m][s] = ring_data[h_word][p][m*18+:18];
              mdl_ok[64*p+8*ring_group[h_word][p]+m][s] = 1;
            end
          end
          if (s > max_written[p]) max_written[p] = s;
        end
      end
      if (sring_valid[h_slot][p] && sring_new[h_slot][p]) begin
        if (sring_erase[h_slot][p] && 16 * sring_slot[h_slot][p] + 15 >= limit) begin
          over_now[p] = 1;
          expect_overrun(p, sring_slot[h_slot][p], 16 * sring_slot[h_slot][p], u);
        end else if (sring_erase[h_slot][p] && !mdl_frozen[p]) begin
          mdl_erased[p][sring_slot[h_slot][p]] = 1;
        end
      end
    end
    for (p = 0; p < P; p = p + 1) if (over_now[p]) mdl_frozen[p] = 1;
  endtask

  // Choose and record one element read
  task automatic plan_read(input integer h, input integer c, input integer s, input bit checked,
                           input bit edge_read);
    integer p;
    p = c / 64;
    rxd_rd_index[c*IW+:IW] = IW'(s % (2 * D));
    rd_chk[h][c] = checked;
    rd_abs[h][c] = s;
    rd_edge[h][c] = edge_read;
    if (checked) begin
      rd_exp_erased[h][c] = mdl_erased[p][s/16];
      rd_chk_data[h][c] = !mdl_erased[p][s/16];
      if (!mdl_erased[p][s/16] && !mdl_ok[c][s]) begin
        fail($sformatf("channel %0d index %0d read as committed (commit %0d) but never written", c, s,
                       win_commit));
      end
      rd_exp_code[h][c] = encode(mdl_data[c][s]);
    end
  endtask

  // Read a random spread of the committed window, with its edges
  task automatic random_reads(input integer h);
    integer c;
    integer s;
    integer lo;
    integer hi;
    integer r;
    lo = lo_now;
    hi = int'(win_commit);
    rxd_rd_valid = 1'b1;
    rd_any[h] = 1;
    for (c = 0; c < NCH; c = c + 1) begin
      r = $urandom_range(99, 0);
      if (hi > lo && r < 15) begin
        case ($urandom_range(3, 0))
          0: s = lo;
          1: s = (lo + 1 < hi) ? lo + 1 : lo;
          2: s = hi - 1;
          default: s = (hi - 2 >= lo) ? hi - 2 : hi - 1;
        endcase
        plan_read(h, c, s, 1, 1);
      end else if (hi > lo && r < 70) begin
        plan_read(h, c, $urandom_range(hi - 1, lo), 1, 0);
      end else begin
        plan_read(h, c, $urandom_range(2 * D - 1, 0), 0, 0);
      end
    end
  endtask

  // Read every element somewhere in [from, to]
  task automatic directed_reads(input integer h, input integer from, input integer to);
    integer c;
    integer s;
    rxd_rd_valid = 1'b1;
    rd_any[h] = 1;
    for (c = 0; c < NCH; c = c + 1) begin
      s = $urandom_range(to, from);
      if (s >= int'(win_commit) || s < lo_now) fail($sformatf("directed read of %0d outside the committed window", s));
      plan_read(h, c, s, 1, 0);
    end
  endtask

  // Read the elements of one nappe, as gbf_rxd would
  task automatic nappe_reads(input integer h, input integer n);
    integer c;
    integer s;
    rxd_rd_valid = 1'b1;
    rd_any[h] = 1;
    for (c = 0; c < NCH; c = c + 1) begin
      if ($urandom_range(9, 0) == 0) begin
        plan_read(h, c, $urandom_range(2 * D - 1, 0), 0, 0);
      end else begin
        s = lo_of(n) + $urandom_range(cfg_span - 1, 0);
        plan_read(h, c, s, s < samples, 0);
      end
    end
  endtask

  // Issue model: one focal point per clock, read RXD_LAT clocks after issue
  task automatic txd_step(output integer read_nappe);
    integer hi;
    read_nappe = -1;
    if (rdq_time.size() > 0 && rdq_time[0] == tclk) begin
      read_nappe = rdq_nappe[0];
      if (rdq_last[0]) txd_done = rdq_nappe[0] + 1;
      void'(rdq_time.pop_front());
      void'(rdq_nappe.pop_front());
      void'(rdq_last.pop_front());
    end
    lo_now = lo_of(txd_done);
    if (!txd_stall && txd_next < cfg_nappes) begin
      hi = lo_of(txd_next) + cfg_span - 1;
      if (int'(win_commit) > hi || int'(win_commit) == samples) begin
        rdq_time.push_back(tclk + RXD_LAT);
        rdq_nappe.push_back(txd_next);
        rdq_last.push_back(txd_fp == cfg_lines - 1);
        txd_fp = txd_fp + 1;
        if (txd_fp == cfg_lines) begin
          txd_fp = 0;
          txd_next = txd_next + 1;
        end
      end
    end
  endtask

  // Check what the window returned in this clock
  task automatic check_outputs();
    integer h;
    integer c;
    integer ub;
    integer commit;
    h = (tclk - RD_LAT) % RING;
    if (rd_any[h]) begin
      for (c = 0; c < NCH; c = c + 1) begin
        if (rd_chk[h][c]) begin
          if (win_rd_erased[c] !== rd_exp_erased[h][c]) begin
            fail($sformatf("channel %0d index %0d: erased %b, expected %b", c, rd_abs[h][c], win_rd_erased[c],
                           rd_exp_erased[h][c]));
          end
          if (rd_chk_data[h][c] && win_rd_data[c*24+:24] !== rd_exp_code[h][c]) begin
            fail($sformatf("channel %0d index %0d: code %h, expected %h", c, rd_abs[h][c], win_rd_data[c*24+:24],
                           rd_exp_code[h][c]));
          end
          reads_checked = reads_checked + 1;
          if (rd_exp_erased[h][c]) erased_checked = erased_checked + 1;
          if (rd_edge[h][c]) edge_reads = edge_reads + 1;
        end
      end
      rd_any[h] = 0;
    end

    // Overrun pulse only where the reference window found one
    if (win_overrun !== (tclk == over_pulse_clock)) begin
      fail($sformatf("win_overrun %b, expected %b", win_overrun, tclk == over_pulse_clock));
    end
    if (tclk == over_pulse_clock) begin
      if (!win_rec_valid) fail("overrun without a record");
      if (win_rec_data !== {GBF_FT_OVERRUN, 12'(over_port), seq_evt_id, 16'(over_slot)}) begin
        fail($sformatf("overrun record %h, expected port %0d slot %0d", win_rec_data, over_port, over_slot));
      end
      $display("[%0d] overrun record port %0d slot %0d event %0d", tclk, over_port, over_slot, seq_evt_id);
    end

    // Commit shows the slowest port's slot events a fixed latency later
    commit = int'(win_commit);
    if (evt_active && !evt_over && tclk > evt_start_clock) begin
      ub = (tclk - COMMIT_LAT <= evt_start_clock) ? 0 : m_hist[(tclk-COMMIT_LAT)%RING];
      if (commit != ub) begin
        fail($sformatf("commit %0d, expected %0d from the slot events %0d clocks ago", commit, ub, COMMIT_LAT));
      end
    end
    if (evt_active && tclk > evt_start_clock + 1 && commit < prev_commit) fail("commit fell within an event");
    prev_commit = commit;
  endtask

  // Drive one clock of stimulus
  task automatic drive_inputs();
    integer p;
    integer h;
    integer hw;
    integer m;
    integer rn;
    h = tclk % RING;
    hw = (tclk - LAT + RING) % RING;
    seq_evt_start = 1'b0;
    lnk_slot_valid = '0;
    lnk_slot_erase = '0;
    for (p = 0; p < P; p = p + 1) lnk_slot_index[p*9+:9] = 9'($urandom);
    rxd_rd_valid = 1'b0;
    if ((tclk % 64) == 0) begin
      for (m = 0; m < NCH; m = m + 1) rxd_rd_index[m*IW+:IW] = IW'($urandom);
    end

    // Slot events and words of the event in progress
    for (p = 0; p < P; p = p + 1) slot_step(p, h);
    for (p = 0; p < P; p = p + 1) source_step(p, h);

    // Start an event; what the link sent in this clock still belongs to the old one
    if (start_req) begin
      start_req = 0;
      seq_evt_start = 1'b1;
      seq_evt_id = 8'(next_evt_id);
      next_evt_id = next_evt_id + 1;
      evt_start_clock = tclk;
      guard_until = tclk + LAT;
      evt_active = 1;
      model_reset();
      source_reset();
      for (m = 0; m < RING; m = m + 1) begin
        for (p = 0; p < P; p = p + 1) sring_new[m][p] = 0;
      end
      lo_now = start_lo;
      lo_fixed = start_lo;
      commit_seen = 0;
      src_t0 = tclk + 1;
      txd_next = 0;
      txd_fp = 0;
      txd_done = 0;
      rdq_time.delete();
      rdq_nappe.delete();
      rdq_last.delete();
      $display("[%0d] event %0d starts, %0d samples, lo_pending %0d", tclk, seq_evt_id, samples, lo_now);
    end
    cfg_samples = 14'(samples);

    // Oldest pending nappe
    rn = -1;
    if (lo_mode == LO_TXD && !seq_evt_start) txd_step(rn);
    else if (lo_mode == LO_FOLLOW && !seq_evt_start && int'(win_commit) - lo_follow > lo_now) lo_now = int'(win_commit) - lo_follow;
    else if (lo_mode == LO_FIXED) lo_now = lo_fixed;
    txd_lo_pending = 14'(lo_now);
    lo_hist[h] = lo_now;

    // Words reaching the window input
    for (p = 0; p < P; p = p + 1) begin
      wgt_wr_valid[p] = ovr_valid[p] || ring_valid[hw][p];
      wgt_wr_first[p] = ovr_valid[p] ? ((ovr_index[p] % 16) == 0) : ring_first[hw][p];
      wgt_wr_index[p*14+:14] = 14'(ovr_valid[p] ? ovr_index[p] : ring_index[hw][p]);
      wgt_wr_group[p*3+:3] = 3'(ovr_valid[p] ? 0 : ring_group[hw][p]);
      wgt_wr_data[p*144+:144] = ovr_valid[p] ? ovr_data[p] : ring_data[hw][p];
    end
    if (rst_n) model_land(tclk, hw, hw);
    for (p = 0; p < P; p = p + 1) begin
      if (ring_valid[hw][p] || ovr_valid[p]) begin
        if (lo_now + D - (ovr_valid[p] ? ovr_index[p] : ring_index[hw][p]) < min_margin) begin
          min_margin = lo_now + D - (ovr_valid[p] ? ovr_index[p] : ring_index[hw][p]);
        end
      end
      ring_valid[hw][p] = 0;
      sring_valid[hw][p] = 0;
      ovr_valid[p] = 0;
    end

    // Reads
    if (xr_req) begin
      xr_req = 0;
      rxd_rd_valid = 1'b1;
      rd_any[h] = 1;
      for (m = 0; m < NCH; m = m + 1) begin
        rd_chk[h][m] = xr_all || (m == xr_ch);
        rd_chk_data[h][m] = 1;
        rd_exp_erased[h][m] = 0;
        rd_exp_code[h][m] = xr_code[m];
        rd_abs[h][m] = xr_index;
        rd_edge[h][m] = 0;
        if (xr_all || m == xr_ch) rxd_rd_index[m*IW+:IW] = IW'(xr_index % (2 * D));
      end
    end else if (seq_evt_start) begin
      // The commit seen in this clock still belongs to the old event
    end else if (dir_req) begin
      dir_req = 0;
      directed_reads(h, dir_lo, dir_hi);
    end else if (rd_mode == RD_TXD && rn >= 0) begin
      nappe_reads(h, rn);
    end else if (rd_mode == RD_RANDOM && $urandom_range(99, 0) < rd_pct) begin
      random_reads(h);
    end

    // Record port backpressure
    win_rec_ready = ($urandom_range(99, 0) < rec_ready_pct);

    m_hist[h] = samples;
    for (p = 0; p < P; p = p + 1) if (evt_ptr[p] < m_hist[h]) m_hist[h] = evt_ptr[p];
  endtask

  // Hold the window in reset, then release it with a write and a read in the first clock
  task automatic reset_clock();
    integer p;
    integer m;
    if (rst_n) begin
      rst_n = 1'b0;
      evt_active = 0;
      $display("[%0d] reset asserted", tclk);
      all_ports(0);
      source_reset();
      for (m = 0; m < RING; m = m + 1) begin
        rd_any[m] = 0;
        for (p = 0; p < P; p = p + 1) begin
          ring_valid[m][p] = 0;
          sring_valid[m][p] = 0;
        end
      end
    end
    rst_count = rst_count - 1;
    wgt_wr_valid = '0;
    lnk_slot_valid = '0;
    rxd_rd_valid = 1'b0;
    if (rst_count == 0) begin
      rst_n = 1'b1;
      rst_release = tclk;
      model_reset();
      evt_start_clock = tclk - 1;
      guard_until = -1;
      if (rst_word) begin
        for (p = 0; p < P; p = p + 1) begin
          ovr_valid[p] = 1;
          ovr_index[p] = 0;
          for (m = 0; m < 8; m = m + 1) ovr_data[p][m*18+:18] = random_sample();
          src_run[p] = 1;
          src_started[p] = 1;
          src_kind[p] = GOOD;
          src_word[p] = 1;
        end
      end
      $display("[%0d] reset released", tclk);
      drive_inputs();
    end
  endtask

  // Per-clock engine, one clock of checks and stimulus at every falling edge
  always @(negedge clk) begin
    if (engine_on) begin
      tclk = tclk + 1;
      if (tclk > watchdog) fail($sformatf("watchdog expired after %0d clocks", tclk));
      if (rst_n) check_outputs();
      if (rst_n && tclk == rst_release + 1 && (win_commit !== 15'd0 || win_overrun || win_rec_valid)) begin
        fail("state not cleared by reset");
      end
      commit_seen = int'(win_commit);
      if (rst_count > 0) reset_clock();
      else drive_inputs();
    end
  end

  task automatic tick();
    @(posedge clk);
  endtask

  task automatic ticks(input integer n);
    integer i;
    for (i = 0; i < n; i = i + 1) tick();
  endtask

  task automatic start_event(input integer event_samples, input integer lo);
    samples = event_samples;
    start_lo = lo;
    start_req = 1;
    tick();
  endtask

  function automatic bit sources_done();
    integer p;
    sources_done = 1;
    for (p = 0; p < P; p = p + 1) begin
      if (src_run[p] && (src_slot[p] < samples / 16 || slot_q[p].size() != 0)) sources_done = 0;
    end
  endfunction

  task automatic run_to_end(input integer limit);
    integer t0;
    t0 = tclk;
    while (!(sources_done() && commit_seen == samples)) begin
      tick();
      if (tclk - t0 > limit) fail($sformatf("event did not complete in %0d clocks, commit %0d", limit, win_commit));
    end
    ticks(20);
  endtask

  task automatic all_ports(input bit run);
    integer p;
    for (p = 0; p < P; p = p + 1) begin
      src_run[p] = run;
      src_skew[p] = 0;
      src_lag[p] = 0;
    end
  endtask

  task automatic wait_commit(input integer value, input integer limit);
    integer t0;
    t0 = tclk;
    while (commit_seen < value) begin
      tick();
      if (tclk - t0 > limit) fail($sformatf("commit stayed at %0d, waiting for %0d", win_commit, value));
    end
  endtask

  // Random traffic with erasures, partial frames and a lagging port
  task automatic scenario_random();
    integer ev;
    $display("[%0d] scenario random: erasures, partial frames, edge reads", tclk);
    for (ev = 0; ev < 2; ev = ev + 1) begin
      all_ports(1);
      src_lag[$urandom_range(P - 1, 0)] = 200;
      src_mode = 0;
      src_gap = 20;
      bad_pct = 12;
      lo_mode = LO_FOLLOW;
      lo_follow = $urandom_range(D - 48, 16);
      rd_mode = RD_RANDOM;
      rd_pct = 50;
      $display("[%0d] lo_pending trails commit by %0d", tclk, lo_follow);
      start_event(16 * $urandom_range(MAXSLOT, D / 16), 0);
      if (ev == 0) begin
        run_to_end(400000);
      end else begin
        // Restart in mid-traffic; the old words in flight must be dropped
        ticks($urandom_range(3000, 1000));
        $display("[%0d] event restarted in mid-traffic", tclk);
        start_event(16 * $urandom_range(MAXSLOT, D / 16), 0);
        run_to_end(400000);
      end
    end
  endtask

  // One port lags far behind, commit must follow it
  task automatic scenario_lag();
    integer slow;
    $display("[%0d] scenario lag: commit follows the slowest port", tclk);
    all_ports(1);
    slow = P - 1;
    src_lag[slow] = 400;
    src_mode = 0;
    src_gap = 0;
    bad_pct = 0;
    lo_mode = LO_FOLLOW;
    lo_follow = D / 2;
    rd_mode = RD_RANDOM;
    rd_pct = 30;
    start_event(16 * (D / 8), 0);
    ticks(2000);
    if (commit_seen > 16 * src_slot[slow]) fail("commit ahead of the lagging port");
    $display("[%0d] commit %0d, lagging port at slot %0d", tclk, commit_seen, src_slot[slow]);
    run_to_end(400000);
  endtask

  // Budget boundary: an accepted configuration at full rate, then a forced overrun
  task automatic budget_config();
    integer skew;
    cfg_lines = 128;
    cfg_step = 2 * (cfg_lines + 4);
    skew = 64;
    cfg_span = D - (cfg_step + 15) / 16 - 32 - (skew + 7) / 8 - 8;
    cfg_lo0 = 0;
    samples = (4 * D > MAXS) ? MAXS : 4 * D;
    cfg_nappes = ((samples - cfg_lo0) * 16 + cfg_step - 1) / cfg_step;
    all_ports(1);
    src_skew[0] = skew;
    src_mode = 1;
    bad_pct = 0;
    lo_mode = LO_TXD;
    rd_mode = RD_TXD;
    $display("[%0d] budget: L %0d, step %0d/16, span %0d, skew %0d, D %0d, %0d nappes, %0d samples", tclk,
             cfg_lines, cfg_step, cfg_span, skew, D, cfg_nappes, samples);
  endtask

  task automatic scenario_budget();
    integer t0;
    integer slot_limit;
    $display("[%0d] scenario budget: window budget boundary", tclk);
    budget_config();
    txd_stall = 0;
    min_margin = D;
    start_event(samples, cfg_lo0);
    t0 = tclk;
    while (txd_done < cfg_nappes) begin
      tick();
      if (tclk - t0 > 16 * samples) fail($sformatf("accepted configuration stalled at nappe %0d", txd_done));
    end
    if (evt_over) fail("overrun in an accepted configuration");
    $display("FIGURE win_budget_margin_d%0d %0d samples", D, min_margin);
    $display("[%0d] accepted configuration ran %0d nappes without overrun, smallest margin %0d samples", tclk,
             cfg_nappes, min_margin);
    ticks(20);

    // Same configuration with issue stalled, so the leading port runs into the window
    budget_config();
    start_event(samples, cfg_lo0);
    t0 = tclk;
    while (!evt_over) begin
      if (txd_next == cfg_nappes / 3) txd_stall = 1;
      tick();
      if (tclk - t0 > 16 * samples) fail("stalled issue never overran the window");
    end
    lo_mode = LO_FIXED;
    lo_fixed = lo_now;

    // The refused pair did not replace the samples still pending
    ticks(16);
    dir_lo = over_index - D;
    dir_hi = over_index - D + 1;
    dir_req = 1;
    ticks(4);
    slot_limit = 16 * (over_index / 16);
    if (commit_seen > slot_limit) fail($sformatf("commit %0d passed the overrun slot", commit_seen));
    $display("[%0d] refused sample %0d not written, commit held at %0d", tclk, over_index, commit_seen);

    // Issue moves on before the abort; the port that overran stays stopped
    lo_fixed = lo_fixed + 16;
    ticks(300);
    if (commit_seen > slot_limit) fail($sformatf("commit %0d passed the overrun slot", commit_seen));
    txd_stall = 0;

    // Abort and restart while the ports still stream
    src_mode = 0;
    src_gap = 0;
    lo_mode = LO_FOLLOW;
    lo_follow = D / 2;
    rd_mode = RD_RANDOM;
    rd_pct = 30;
    all_ports(1);
    start_event(16 * (D / 4), 0);
    run_to_end(200000);
  endtask

  // Erasure map keeps a slot apart from its successor 2D/16 slots on
  task automatic scenario_erasure_map();
    integer port;
    integer frame;
    integer c;
    $display("[%0d] scenario erasure map: slot 10 erased, frame %0d written, lo_pending 165", tclk, 10 + D / 16);
    port = P - 1;
    frame = 10 + D / 16;
    all_ports(1);
    src_mode = 0;
    src_gap = 0;
    bad_pct = 0;
    lo_mode = LO_FIXED;
    rd_mode = RD_NONE;
    start_event(16 * (frame + 8), 0);
    src_force_slot[port] = 10;
    src_force_kind[port] = PARTIAL;
    wait_commit(D, 20000);

    // Nappe with lo 165 pending; the port may start frame F only up to sample D + 164
    lo_fixed = 165;
    src_allow_slot[port] = frame;
    src_pause_slot[port] = frame;
    src_pause_word[port] = 8 * 5;
    while (!(src_slot[port] == frame && src_word[port] == 8 * 5)) tick();
    ticks(LAT + 4);
    wait_commit(176, 1000);
    if (!mdl_erased[port][10]) fail("slot 10 was not erased");

    // Every port-3 element in 165..175 must read as erased
    c = erased_checked;
    dir_lo = 165;
    dir_hi = 175;
    dir_req = 1;
    ticks(4);
    $display("[%0d] %0d erased reads of slot 10 while frame %0d is written", tclk, erased_checked - c, frame);
    if (erased_checked - c != 64) fail("slot 10 of the last port not read as erased");

    // Let the nappe go and finish the frame
    lo_fixed = 200;
    src_pause_slot[port] = -1;
    wait_commit(16 * frame + 16, 20000);
    c = erased_checked;
    dir_lo = 16 * frame;
    dir_hi = 16 * frame + 15;
    dir_req = 1;
    ticks(4);
    if (erased_checked != c) fail($sformatf("frame %0d read as erased", frame));
    lo_mode = LO_FOLLOW;
    lo_follow = D / 2;
    run_to_end(100000);
  endtask

  // Double-bit error on a bank word that is then overwritten
  task automatic scenario_dbe();
    integer c;
    integer s;
    integer b0;
    integer b1;
    integer i;
    $display("[%0d] scenario dbe: double-bit error on a word being overwritten", tclk);
    all_ports(1);
    src_mode = 0;
    src_gap = 0;
    bad_pct = 0;
    lo_mode = LO_FIXED;
    rd_mode = RD_NONE;
    start_event(16 * (D / 16 + 16), 0);
    wait_commit(D, 20000);
    for (i = 0; i < 2; i = i + 1) begin
      c = 64 * $urandom_range(P - 1, 0) + $urandom_range(7, 0);
      s = lo_fixed + 2 * $urandom_range(15, 0) + i;
      b0 = $urandom_range(23, 0);
      b1 = (b0 + 1 + $urandom_range(22, 0)) % 24;
      inject_ch = c;
      inject_row = (s % D) / 2;
      inject_mask = ((48'd1 << b0) | (48'd1 << b1)) << (24 * (s % 2));
      ->inject;
      #0.1;
      $display("[%0d] flipped bits %0d and %0d of channel %0d index %0d", tclk, b0, b1, c, s);

      // The corrupted word reads back with both bits flipped
      xr_all = 0;
      xr_ch = c;
      xr_index = s;
      xr_code[c] = encode(mdl_data[c][s]) ^ inject_mask[24*(s%2)+:24];
      xr_req = 1;
      ticks(RD_LAT + 2);

      // Overwrite it and read the new word clean
      lo_fixed = 16 * (s / 16 + 1);
      wait_commit(s + D + 1, 20000);
      dir_lo = s + D;
      dir_hi = s + D;
      dir_req = 1;
      ticks(4);
      $display("[%0d] index %0d overwrote the corrupted word and reads clean", tclk, s + D);
    end
    lo_mode = LO_FOLLOW;
    lo_follow = D / 2;
    run_to_end(100000);
  endtask

  // Reset in mid-traffic, then a write and a read in the first clock after it
  task automatic scenario_reset();
    integer c;
    integer keep;
    reg [23:0] kept[0:NCH-1];
    $display("[%0d] scenario reset: reset in mid-traffic", tclk);
    all_ports(1);
    src_mode = 0;
    src_gap = 5;
    bad_pct = 0;
    lo_mode = LO_FOLLOW;
    lo_follow = D / 2;
    rd_mode = RD_RANDOM;
    rd_pct = 50;
    start_event(16 * (D / 4 + 20), 0);
    wait_commit(D / 4, 40000);
    keep = D / 4 - 7;
    for (c = 0; c < NCH; c = c + 1) kept[c] = encode(mdl_data[c][keep]);
    ticks($urandom_range(200, 10));

    // Reset while words and reads are in flight, then write and read in the first clock after it
    for (c = 0; c < NCH; c = c + 1) xr_code[c] = kept[c];
    xr_all = 1;
    xr_index = keep;
    lo_fixed = 0;
    lo_mode = LO_FIXED;
    rd_mode = RD_NONE;
    src_mode = 0;
    rst_word = 1;
    xr_req = 1;
    rst_count = 4;
    while (rst_count > 0) tick();
    ticks(RD_LAT + 2);
    $display("[%0d] read in the first clock after reset returned the kept samples", tclk);

    // The word written in that clock is part of a complete frame
    evt_active = 1;
    wait_commit(16, 2000);
    dir_lo = 0;
    dir_hi = 15;
    dir_req = 1;
    ticks(4);
    $display("[%0d] frame started in the first clock after reset reads back", tclk);
    all_ports(0);
    ticks(200);

    // A normal event follows
    all_ports(1);
    lo_mode = LO_FOLLOW;
    rd_mode = RD_RANDOM;
    start_event(16 * (D / 8), 0);
    run_to_end(100000);
  endtask

  integer k;
  integer j;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "win";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[0] %s: %0d ports, D %0d, seed %0d, scenario %s", test_name, P, D, seed, scenario);
    tclk = 0;
    watchdog = 3000000;
    void'($value$plusargs("watchdog=%d", watchdog));
    reads_checked = 0;
    erased_checked = 0;
    edge_reads = 0;
    next_evt_id = 1;
    samples = 16 * (D / 16);
    evt_active = 0;
    evt_start_clock = 0;
    guard_until = -1;
    prev_commit = 0;
    start_req = 0;
    dir_req = 0;
    xr_req = 0;
    rst_count = 0;
    rst_word = 0;
    rst_release = -10;
    commit_seen = 0;
    engine_on = 0;
    rec_ready_pct = 50;
    lo_now = 0;
    lo_fixed = 0;
    lo_mode = LO_FIXED;
    rd_mode = RD_NONE;
    src_mode = 0;
    src_gap = 0;
    bad_pct = 0;
    txd_stall = 0;
    cfg_lines = 1;
    cfg_step = 16;
    cfg_span = 1;
    cfg_lo0 = 0;
    cfg_nappes = 1;
    min_margin = D;
    for (k = 0; k < RING; k = k + 1) begin
      rd_any[k] = 0;
      m_hist[k] = 0;
      lo_hist[k] = 0;
      for (j = 0; j < P; j = j + 1) begin
        ring_valid[k][j] = 0;
        sring_valid[k][j] = 0;
        sring_new[k][j] = 0;
      end
    end
    for (k = 0; k < P; k = k + 1) ovr_valid[k] = 0;
    all_ports(0);
    source_reset();
    model_reset();

    // Reset
    rst_n = 1'b0;
    seq_evt_start = 1'b0;
    seq_evt_id = 8'd0;
    cfg_samples = 14'd0;
    wgt_wr_valid = '0;
    wgt_wr_first = '0;
    wgt_wr_index = '0;
    wgt_wr_group = '0;
    wgt_wr_data = '0;
    lnk_slot_valid = '0;
    lnk_slot_erase = '0;
    lnk_slot_index = '0;
    txd_lo_pending = 14'd0;
    rxd_rd_valid = 1'b0;
    rxd_rd_index = '0;
    win_rec_ready = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    engine_on = 1;
    ticks(4);

    if (scenario == "all" || scenario == "budget") scenario_budget();
    if (scenario == "all" || scenario == "erasure_map") scenario_erasure_map();
    if (scenario == "all" || scenario == "dbe") scenario_dbe();
    if (scenario == "all" || scenario == "lag") scenario_lag();
    if (scenario == "all" || scenario == "random") scenario_random();
    if (scenario == "all" || scenario == "reset") scenario_reset();

    $display("[%0d] %0d element reads checked, %0d of them erased, %0d at the window edges", tclk,
             reads_checked, erased_checked, edge_reads);
    if (reads_checked == 0) fail("no reads checked");
    $display("PASS %s", test_name);
    $finish;
  end

  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on BLKSEQ */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
