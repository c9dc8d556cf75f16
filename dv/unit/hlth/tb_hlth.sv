// Channel health unit testbench
`timescale 1ns / 1ps
`include "gbf_build.vh"

// The reference arithmetic mixes int and longint freely.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_hlth;

  localparam int ROWS = `GBF_ARRAY_ROWS;
  localparam int COLS = `GBF_ARRAY_COLS;
  localparam int N_CH = ROWS * COLS;
  localparam int P = N_CH / 64;
  localparam int MAX_SLOTS = 80;
  localparam int PAIRS = (P + 1) / 2;
  localparam int CHECK_BOUND = 16 + 3 + 8 * PAIRS;
  localparam int RECORD_BOUND = 64;
  localparam logic [7:0] REC_HLTH = 8'h50;

  // Register offsets
  localparam logic [11:0] R_CTRL = 12'h080;
  localparam logic [11:0] R_CLEAR = 12'h084;
  localparam logic [11:0] R_STATUS = 12'h088;
  localparam logic [11:0] R_LOST = 12'h08C;
  localparam logic [11:0] R_SEL = 12'h090;
  localparam logic [11:0] R_SUM = 12'h094;
  localparam logic [11:0] R_ENERGY = 12'h098;
  localparam logic [11:0] R_SAT = 12'h09C;
  localparam logic [11:0] R_STUCK = 12'h0A0;
  localparam logic [11:0] R_EVENT = 12'h0A4;
  localparam logic [11:0] R_HMASK = 12'h280;
  localparam logic [11:0] STAT_REGS[4] = '{R_SUM, R_ENERGY, R_SAT, R_STUCK};

  // Slot outcomes
  localparam int GOOD = 0;
  localparam int BAD = 1;
  localparam int MISS = 2;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  // The record monitor reads the reset to ignore handshakes, not as a flop.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  longint cycle;
  string test_name;
  int errors = 0;
  int unsigned seed;

  initial forever #1.5625 clk = ~clk;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  longint watchdog;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 3_000_000;
    wait (cycle > watchdog);
    $display("FAIL %s: watchdog expired after %0d cycles", test_name, watchdog);
    $fatal(1);
  end

  // Print the clocks run, from which the mutant runner sets +watchdog
  final $display("watchdog count %0d of %0d", cycle, watchdog);

  // Design under test
  logic seq_evt_start;
  logic seq_evt_active;
  logic seq_evt_abort;
  logic [7:0] seq_evt_id;
  logic [96:0] cfg_hlth;
  logic [P-1:0] lnk_wr_valid;
  logic [P*14-1:0] lnk_wr_index;
  logic [P*3-1:0] lnk_wr_group;
  logic [P*112-1:0] lnk_wr_data;
  logic [P-1:0] lnk_slot_valid;
  logic [P-1:0] lnk_slot_erase;
  logic [P*9-1:0] lnk_slot_index;
  logic hlth_wr;
  logic [11:0] hlth_wr_addr;
  logic [31:0] hlth_wr_data;
  logic [31:0] hlth_wr_mask;
  logic [11:0] hlth_rd_addr;
  logic [31:0] hlth_rd_value;
  logic hlth_rec_valid;
  logic hlth_rec_ready;
  logic [43:0] hlth_rec_data;
  logic [4:0] hlth_rec_lost;
  logic [N_CH-1:0] hlth_mask;

  gbf_hlth u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_evt_start (seq_evt_start),
      .seq_evt_active(seq_evt_active),
      .seq_evt_abort (seq_evt_abort),
      .seq_evt_id    (seq_evt_id),
      .cfg_hlth      (cfg_hlth),
      .lnk_wr_valid  (lnk_wr_valid),
      .lnk_wr_index  (lnk_wr_index),
      .lnk_wr_group  (lnk_wr_group),
      .lnk_wr_data   (lnk_wr_data),
      .lnk_slot_valid(lnk_slot_valid),
      .lnk_slot_erase(lnk_slot_erase),
      .lnk_slot_index(lnk_slot_index),
      .hlth_wr       (hlth_wr),
      .hlth_wr_addr  (hlth_wr_addr),
      .hlth_wr_data  (hlth_wr_data),
      .hlth_wr_mask  (hlth_wr_mask),
      .hlth_rd_addr  (hlth_rd_addr),
      .hlth_rd_value (hlth_rd_value),
      .hlth_rec_valid(hlth_rec_valid),
      .hlth_rec_ready(hlth_rec_ready),
      .hlth_rec_data (hlth_rec_data),
      .hlth_rec_lost (hlth_rec_lost),
      .hlth_mask     (hlth_mask)
  );

  // Thresholds of the model
  int k_reg;
  int start_reg;
  int mean_max;
  int energy_min;
  int energy_max;
  int sat_max;
  int stuck_check;
  bit enable;

  function automatic logic [96:0] pack_cfg();
    return {
      14'(stuck_check),
      14'(sat_max),
      19'(energy_max),
      19'(energy_min),
      18'(mean_max),
      9'(start_reg >> 4),
      4'(k_reg)
    };
  endfunction

  function automatic int window_k();
    if (k_reg < 4) return 4;
    if (k_reg > 13) return 13;
    return k_reg;
  endfunction

  // Loop bounds live in variables so that the simulator does not unroll
  // the nested sample loops into a huge model.
  int frame_length = 16;
  int port_channels = 64;

  // Event plan: samples and slot outcomes per port
  int slots;
  int samples[P][MAX_SLOTS][16][64];
  int fate[P][MAX_SLOTS];
  int erase_burst[P];
  bit group_major[P];
  int gap_percent;
  bit complete;
  int start_clear = -1;

  // Model state
  bit [N_CH-1:0] m_mask;
  bit [N_CH-1:0] m_pending;
  longint m_sum[N_CH];
  longint m_energy[N_CH];
  int m_sat[N_CH];
  int m_zero[N_CH];
  int m_one[N_CH];
  bit m_clean[P];
  int m_fail_count;
  int m_lost;
  int m_dropped;
  byte unsigned m_evt;
  int port_dropped;

  typedef struct {
    int channel;
    int reasons;
    int evt;
  } record_t;

  record_t expected_records[$];
  record_t seen_records[$];
  longint seen_cycles[$];
  longint done_cycle;
  longint latency_max;
  int ready_percent;

  function automatic int top8(int x);
    return x >>> 6;
  endfunction

  // Compute the statistics of the window and the expected failures
  task automatic model_event();
    int first = start_reg >> 4;
    int count = 1 << (window_k() - 4);
    int shift = window_k() - 4;
    m_fail_count = 0;
    for (int p = 0; p < P; p++) begin
      int erased_below = 0;
      bit clean = complete;
      for (int s = 0; s < first && s < slots; s++) if (fate[p][s] != GOOD) erased_below++;
      if (erased_below >= 64) clean = 1'b0;
      for (int s = first; s < first + count; s++) begin
        if (s >= slots || fate[p][s] != GOOD) clean = 1'b0;
      end
      m_clean[p] = clean;
      for (int c = 0; c < port_channels; c++) begin
        int e = 64 * p + c;
        m_sum[e] = 0;
        m_energy[e] = 0;
        m_sat[e] = 0;
        m_zero[e] = 14'h3FFF;
        m_one[e] = 14'h3FFF;
        for (int s = first; s < first + count && s < slots; s++) begin
          if (fate[p][s] != GOOD) continue;
          for (int i = 0; i < frame_length; i++) begin
            int x = samples[p][s][i][c];
            m_sum[e] += x;
            m_energy[e] += top8(x) * top8(x);
            if (x == 8191 || x == -8192) m_sat[e]++;
            m_zero[e] &= ~x & 14'h3FFF;
            m_one[e] &= x & 14'h3FFF;
          end
        end
        if (clean && enable) begin
          int reasons = 0;
          longint magnitude = m_sum[e] < 0 ? -m_sum[e] : m_sum[e];
          if (magnitude > (longint'(mean_max) << shift)) reasons |= 1;
          if (m_energy[e] < (longint'(energy_min) << shift)) reasons |= 2;
          if (m_energy[e] > (longint'(energy_max) << shift)) reasons |= 4;
          if (m_sat[e] > sat_max) reasons |= 8;
          if ((m_zero[e] & stuck_check) != 0) reasons |= 16;
          if ((m_one[e] & stuck_check) != 0) reasons |= 32;
          if (reasons != 0) begin
            record_t r;
            r.channel = e;
            r.reasons = reasons;
            r.evt = m_evt;
            expected_records.push_back(r);
            m_pending[e] = 1'b1;
            m_fail_count++;
          end
        end
      end
    end
  endtask

  // Fail with a message
  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cycle, text);
  endtask

  // Register access, one write in one clock, reads settle combinationally
  task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    hlth_wr = 1'b1;
    hlth_wr_addr = addr;
    hlth_wr_data = data & mask;
    hlth_wr_mask = mask;
    @(negedge clk);
    hlth_wr = 1'b0;
    hlth_wr_addr = 12'($urandom);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    hlth_rd_addr = addr;
    #0.1;
    data = hlth_rd_value;
  endtask

  // Apply a clear to the model as the design does
  task automatic clear_channel(int e);
    reg_write(R_HMASK + 4 * (e / 32), 32'd1 << (e % 32));
    m_mask[e] = 1'b0;
    m_pending[e] = 1'b0;
  endtask

  task automatic clear_all();
    reg_write(R_CLEAR, 32'd1);
    m_mask = '0;
    m_pending = '0;
  endtask

  // Record monitor
  always @(posedge clk) begin
    if (rst_n && hlth_rec_valid && hlth_rec_ready) begin
      record_t r;
      r.channel = hlth_rec_data[35:24];
      r.reasons = hlth_rec_data[15:0];
      r.evt = hlth_rec_data[23:16];
      if (hlth_rec_data[43:36] != REC_HLTH) fail($sformatf("record type %02h", hlth_rec_data[43:36]));
      if (hlth_rec_data[15:6] != 0) fail("record detail has bits above the reasons");
      seen_records.push_back(r);
      seen_cycles.push_back(cycle);
    end
  end

  // Serve records at random, and at least every seventh clock as the
  // register unit's round robin does
  int ready_wait;

  initial ready_wait = 0;

  always @(negedge clk) begin
    hlth_rec_ready <= ($urandom_range(99) < ready_percent) || ready_wait >= 6;
    ready_wait <= hlth_rec_ready ? 0 : ready_wait + 1;
  end

  // Link side of one port: frames, then verdicts in slot order
  int verdict_slot[P][$];
  bit verdict_erase[P][$];
  bit ports_done[P];

  task automatic write_word(int p, int s, int i, int g);
    logic [111:0] word;
    for (int m = 0; m < 8; m++) word[14*m+:14] = 14'(samples[p][s][i][8*g+m]);
    lnk_wr_valid[p] = 1'b1;
    lnk_wr_index[14*p+:14] = 14'(16 * s + i);
    lnk_wr_group[3*p+:3] = 3'(g);
    lnk_wr_data[112*p+:112] = word;
    @(negedge clk);
    lnk_wr_valid[p] = 1'b0;
    lnk_wr_data[112*p+:112] = {4{28'($urandom)}};
    while ($urandom_range(99) < gap_percent) @(negedge clk);
  endtask

  task automatic drive_port(int p);
    for (int s = 0; s < slots; s++) begin
      repeat ($urandom_range(2)) @(negedge clk);
      if (fate[p][s] == MISS) begin
        repeat ($urandom_range(20)) @(negedge clk);
      end else if (group_major[p]) begin
        // Offset 0 of every group first, then the rest group by group
        for (int g = 0; g < 8; g++) write_word(p, s, 0, g);
        for (int g = 0; g < 8; g++) for (int i = 1; i < frame_length; i++) write_word(p, s, i, g);
      end else begin
        for (int k = 0; k < 128; k++) write_word(p, s, k / 8, k % 8);
      end
      verdict_slot[p].push_back(s);
      verdict_erase[p].push_back(fate[p][s] != GOOD);
    end
    ports_done[p] = 1'b1;
  endtask

  // Emit one verdict per clock, holding back a burst of erasures when asked
  task automatic emit_port(int p);
    int held = erase_burst[p];
    forever begin
      @(negedge clk);
      lnk_slot_valid[p] = 1'b0;
      if (!seq_evt_active) break;
      if (verdict_slot[p].size() == 0) continue;
      if (held > 0 && verdict_erase[p][0] && verdict_slot[p].size() < held + 1 && !ports_done[p])
        continue;
      held = 0;
      lnk_slot_valid[p] = 1'b1;
      lnk_slot_index[9*p+:9] = 9'(verdict_slot[p].pop_front());
      lnk_slot_erase[p] = verdict_erase[p].pop_front();
    end
    lnk_slot_valid[p] = 1'b0;
  endtask

  // Run one event of the plan, and check the mask, records and registers
  task automatic run_event(bit check_after = 1'b1);
    cfg_hlth = pack_cfg();
    @(negedge clk);
    m_evt = m_evt + 8'd1;
    seq_evt_id = m_evt;
    seq_evt_start = 1'b1;
    seq_evt_active = 1'b1;
    m_mask |= m_pending;
    m_pending = '0;
    if (start_clear >= 0) begin
      hlth_wr = 1'b1;
      hlth_wr_addr = R_HMASK + 4 * (start_clear / 32);
      hlth_wr_data = 32'd1 << (start_clear % 32);
      hlth_wr_mask = '1;
      m_mask[start_clear] = 1'b0;
      start_clear = -1;
    end
    @(negedge clk);
    hlth_wr = 1'b0;
    seq_evt_start = 1'b0;
    for (int p = 0; p < P; p++) begin
      ports_done[p] = 1'b0;
      verdict_slot[p].delete();
      verdict_erase[p].delete();
    end
    fork
      begin
        for (int p = 0; p < P; p++) begin
          fork
            automatic int q = p;
            drive_port(q);
          join_none
        end
        wait fork;
      end
      begin
        for (int p = 0; p < P; p++) begin
          fork
            automatic int q = p;
            emit_port(q);
          join_none
        end
        begin
          bit all_done;
          do begin
            @(negedge clk);
            all_done = 1'b1;
            for (int p = 0; p < P; p++) begin
              if (!ports_done[p] || verdict_slot[p].size() != 0) all_done = 1'b0;
            end
          end while (!all_done);
          repeat (1 + $urandom_range(6)) @(negedge clk);
          seq_evt_active = 1'b0;
          seq_evt_abort  = !complete;
          done_cycle = cycle;
          @(negedge clk);
          seq_evt_abort = 1'b0;
        end
        wait fork;
      end
    join
    model_event();
    if (!complete) begin
      expected_records.delete();
      m_pending = '0;
    end
    if (check_after) check_event();
  endtask

  // Check the mask, the records and the status once the check is over
  task automatic check_event();
    logic [31:0] value;
    repeat (CHECK_BOUND + RECORD_BOUND + 8) @(negedge clk);
    if (hlth_mask != N_CH'(m_mask)) fail("mask changed before the next event");
    check_mask_read();
    if (complete) begin
      reg_read(R_STATUS, value);
      for (int p = 0; p < P; p++) begin
        if (value[p] != m_clean[p]) fail($sformatf("port %0d clean %0b, expected %0b", p, value[p], m_clean[p]));
      end
      if (value[26:16] != m_fail_count)
        fail($sformatf("%0d failed channels reported, expected %0d", value[26:16], m_fail_count));
      reg_read(R_EVENT, value);
      if (value[7:0] != m_evt) fail($sformatf("HLTH_EVENT %0d, expected %0d", value[7:0], m_evt));
    end
    check_records();
  endtask

  // Read every mask word that the address can name
  task automatic check_mask_read();
    logic [31:0] value;
    logic [31:0] expected;
    for (int w = 0; w < 32; w++) begin
      expected = '0;
      for (int b = 0; b < 32; b++) if (w * 32 + b < N_CH) expected[b] = m_mask[w*32+b];
      reg_read(R_HMASK + 12'(4 * w), value);
      if (value != expected) fail($sformatf("HMASK word %0d reads %08h, expected %08h", w, value, expected));
    end
  endtask

  // Every record matches one failing channel, and dropped ones are counted
  // in HLTH_LOST
  task automatic check_records();
    logic [31:0] value;
    int want = expected_records.size();
    int got = seen_records.size();
    reg_read(R_LOST, value);
    foreach (seen_records[i]) begin
      int match = -1;
      foreach (expected_records[e]) begin
        if (expected_records[e].channel == seen_records[i].channel) match = e;
      end
      if (match < 0) begin
        fail($sformatf("unexpected or repeated record for channel %0d", seen_records[i].channel));
        continue;
      end
      if (seen_records[i].reasons != expected_records[match].reasons ||
          seen_records[i].evt != expected_records[match].evt)
        fail($sformatf("record of channel %0d: reasons %02h event %0d, expected %02h event %0d",
                       seen_records[i].channel, seen_records[i].reasons, seen_records[i].evt,
                       expected_records[match].reasons, expected_records[match].evt));
      if (seen_cycles[i] - done_cycle > latency_max) latency_max = seen_cycles[i] - done_cycle;
      if (seen_cycles[i] - done_cycle > CHECK_BOUND + RECORD_BOUND)
        fail($sformatf("record of channel %0d came %0d clocks after the event",
                       seen_records[i].channel, seen_cycles[i] - done_cycle));
      expected_records.delete(match);
    end
    m_lost += want - got;
    m_dropped += want - got;
    if (value != 32'(m_lost)) fail($sformatf("HLTH_LOST %0d, expected %0d", value, m_lost));
    if (port_dropped != m_dropped)
      fail($sformatf("hlth_rec_lost adds up to %0d since reset, expected %0d", port_dropped,
                     m_dropped));
    if (want > 0) $display("  event %0d: %0d failing channels, %0d records", m_evt, want, got);
    expected_records.delete();
    seen_records.delete();
    seen_cycles.delete();
  endtask

  // Check the mask after the next event has started
  task automatic check_mask_after_start();
    repeat (100) @(negedge clk);
    if (hlth_mask != N_CH'(m_mask)) begin
      for (int e = 0; e < N_CH; e++) begin
        if (hlth_mask[e] != m_mask[e]) begin
          fail($sformatf("mask bit %0d is %0b, expected %0b", e, hlth_mask[e], m_mask[e]));
          break;
        end
      end
    end
  endtask

  // Compare the statistics registers of some channels with the model
  task automatic check_stats(int count);
    logic [31:0] value;
    int checked = 0;
    for (int n = 0; n < count; n++) begin
      int e = $urandom_range(N_CH - 1);
      if (!m_clean[e/64]) continue;
      reg_write(R_SEL, e);
      do begin
        @(negedge clk);
        reg_read(R_STATUS, value);
      end while (value[31]);
      reg_read(R_SUM, value);
      if ($signed(value) != m_sum[e]) fail($sformatf("HLTH_SUM of %0d: %0d, expected %0d", e, $signed(value), m_sum[e]));
      reg_read(R_ENERGY, value);
      if (value != m_energy[e]) fail($sformatf("HLTH_ENERGY of %0d: %0d, expected %0d", e, value, m_energy[e]));
      reg_read(R_SAT, value);
      if (value != m_sat[e]) fail($sformatf("HLTH_SAT of %0d: %0d, expected %0d", e, value, m_sat[e]));
      reg_read(R_STUCK, value);
      if (value != {2'd0, 14'(m_one[e]), 2'd0, 14'(m_zero[e])})
        fail($sformatf("HLTH_STUCK of %0d: %08h", e, value));
      checked++;
    end
    if (checked > 0) $display("  statistics of %0d channels read back", checked);
  endtask

  // Statistics read 0 before the first check and above the last element
  task automatic check_zero_stats(int e);
    logic [31:0] value;
    reg_write(R_SEL, e);
    do begin
      @(negedge clk);
      reg_read(R_STATUS, value);
    end while (value[31]);
    foreach (STAT_REGS[i]) begin
      reg_read(STAT_REGS[i], value);
      if (value != 0) fail($sformatf("statistics register %03h of element %0d reads %08h", STAT_REGS[i], e, value));
    end
  endtask

  // Sample generators
  function automatic int healthy_sample();
    return $urandom_range(2000) - 1000;
  endfunction

  task automatic fill_healthy();
    for (int p = 0; p < P; p++)
    for (int s = 0; s < slots; s++) begin
      fate[p][s] = GOOD;
      for (int i = 0; i < frame_length; i++) for (int c = 0; c < port_channels; c++) samples[p][s][i][c] = healthy_sample();
    end
    for (int p = 0; p < P; p++) begin
      erase_burst[p]  = 0;
      group_major[p] = 1'b0;
    end
  endtask

  // Make a channel faulty in the whole event
  task automatic spoil(int e, int kind);
    for (int s = 0; s < slots; s++)
    for (int i = 0; i < frame_length; i++) begin
      int x = samples[e/64][s][i][e%64];
      case (kind)
        0: x = x + 3000;
        1: x = x / 64;
        2: x = (i % 3 == 0) ? 8191 : -8192;
        3: x = x & ~(1 << 9);
        4: x = x | (1 << 2);
        default: x = (x * 5 > 8191) ? 8191 : (x * 5 < -8192) ? -8192 : x * 5;
      endcase
      samples[e/64][s][i][e%64] = x;
    end
  endtask

  // Loose thresholds that healthy channels pass at any window length
  task automatic normal_thresholds();
    mean_max = 16383;
    energy_min = 16;
    energy_max = 300 * 16;
    sat_max = 0;
    stuck_check = 14'h3FFF;
    cfg_hlth = pack_cfg();
  endtask

  // Test cases
  task automatic test_random();
    for (int n = 0; n < 6; n++) begin
      slots = 4 + $urandom_range(6);
      k_reg = 4 + $urandom_range(1);
      start_reg = 16 * $urandom_range(slots - (1 << (k_reg - 4)));
      normal_thresholds();
      fill_healthy();
      gap_percent = $urandom_range(20);
      for (int f = 0; f < 3; f++) spoil($urandom_range(N_CH - 1), $urandom_range(5));
      complete = (n != 2);
      $display("random: event with %0d slots, window %0d at %0d", slots, 1 << window_k(), start_reg);
      run_event();
      check_stats(6);
      fork
        check_mask_after_start();
        begin
          fill_healthy();
          complete = 1'b1;
          run_event(1'b0);
        end
      join
      check_event();
    end
  endtask

  task automatic test_collide();
    slots = 6;
    k_reg = 5;
    start_reg = 32;
    normal_thresholds();
    for (int n = 0; n < 3; n++) begin
      fill_healthy();
      gap_percent = 0;
      for (int p = 0; p < P; p++) group_major[p] = 1'b1;
      for (int f = 0; f < 2; f++) spoil($urandom_range(N_CH - 1), 2 * f);
      $display("collide: each partial word updated in back-to-back clocks");
      run_event();
      check_stats(10);
    end
  endtask

  // Each threshold at its limit passes, and one past it fails
  task automatic test_thresholds();
    int probe;
    slots = 6;
    start_reg = 16;
    for (int kind = 0; kind < 5; kind++) begin
      for (int past = 0; past < 2; past++) begin
        k_reg = (kind == 0) ? 6 : 4;
        fill_healthy();
        gap_percent = 5;
        probe = $urandom_range(N_CH - 1);
        if (kind == 3) spoil(probe, 2);
        if (kind == 4) spoil(probe, 3);
        complete = 1'b1;
        mean_max = 16383 * 16;
        energy_min = 0;
        energy_max = 19'h7FFFF;
        sat_max = 16383;
        stuck_check = 0;
        // Find the probe's statistics with the model, thresholds still loose
        enable = 1'b0;
        model_event();
        enable = 1'b1;
        case (kind)
          0: begin
            // Make the sum a multiple of the scale, then put the limit on it
            int shift = window_k() - 4;
            longint magnitude;
            samples[probe/64][start_reg/16][0][probe%64] -= int'(m_sum[probe] % (1 << shift));
            model_event();
            magnitude = m_sum[probe] < 0 ? -m_sum[probe] : m_sum[probe];
            mean_max = magnitude >> shift;
            if (past) samples[probe/64][start_reg/16][1][probe%64] += (m_sum[probe] < 0) ? -1 : 1;
          end
          1: energy_min = (m_energy[probe] >> (window_k() - 4)) + past;
          2: energy_max = (m_energy[probe] >> (window_k() - 4)) - past;
          3: sat_max = m_sat[probe] - past;
          4: stuck_check = past ? (1 << 9) : 14'h3FFF & ~(1 << 9) & ~m_zero[probe] & ~m_one[probe];
        endcase
        cfg_hlth = pack_cfg();
        expected_records.delete();
        m_pending = '0;
        $display("thresholds: reason %0d, channel %0d %s the limit", kind, probe,
                 past ? "one past" : "at");
        run_event();
        if (m_pending[probe] != past) fail("probe channel outcome is not the intended one");
        fork
          check_mask_after_start();
          begin
            fill_healthy();
            normal_thresholds();
            stuck_check = 0;
            mean_max = 16383 * 16;
            energy_min = 0;
            energy_max = 19'h7FFFF;
            sat_max = 16383;
            cfg_hlth = pack_cfg();
            run_event(1'b0);
          end
        join
        check_event();
        clear_all();
      end
    end
  endtask

  // Frames that fail their CRC never reach the statistics
  task automatic test_crc();
    slots = 6;
    k_reg = 5;
    start_reg = 16;
    normal_thresholds();
    fill_healthy();
    gap_percent = 0;
    for (int i = 0; i < frame_length; i++) for (int c = 0; c < port_channels; c++) samples[0][0][i][c] = 8191;
    fate[0][0] = BAD;
    for (int i = 0; i < frame_length; i++) for (int c = 0; c < port_channels; c++) samples[0][4][i][c] = -8192;
    fate[0][4] = BAD;
    if (P > 1) begin
      for (int i = 0; i < frame_length; i++) for (int c = 0; c < port_channels; c++) samples[P-1][2][i][c] = 8191;
      fate[P-1][2] = BAD;
    end
    spoil(5, 2);
    spoil(N_CH - 1, 2);
    $display("crc: saturated frames fail their CRC before, after and inside the window");
    run_event();
    check_stats(20);
    if (!m_clean[0]) fail("port 0 should be checked");
    if (P > 1 && m_clean[P-1]) fail("last port should not be checked");
    fork
      check_mask_after_start();
      begin
        fill_healthy();
        run_event(1'b0);
      end
    join
    check_event();
  endtask

  // A port with an erased or incomplete window is never checked
  task automatic test_erased();
    for (int n = 0; n < 5; n++) begin
      slots = 40;
      k_reg = 5;
      start_reg = (n == 3) ? 16 * 39 : 16 * 34;
      normal_thresholds();
      fill_healthy();
      gap_percent = 0;
      case (n)
        0: begin
          // One erased slot inside the window, on every port but the last
          for (int p = 0; p < P - 1 || p == 0; p++) fate[p][35] = MISS;
        end
        1: begin
          // A silent port, all of its slots erased by their deadlines
          for (int s = 0; s < slots; s++) fate[0][s] = MISS;
        end
        2: begin
          // 33 erased slots below the window come out in one burst
          for (int s = 0; s < 33; s++) fate[0][s] = MISS;
          erase_burst[0] = 33;
        end
        4: begin
          // 64 erased slots below the window
          slots = 70;
          start_reg = 16 * 66;
          for (int s = 0; s < 64; s++) fate[0][s] = MISS;
        end
        default: ;
      endcase
      for (int e = 0; e < N_CH; e += 5) spoil(e, 2);
      $display("erased: case %0d", n);
      run_event();
      if ((n == 2) != m_clean[0]) fail("port 0 checked against the plan");
      if (P > 1 && (n != 3) != m_clean[P-1]) fail("last port checked against the plan");
      fork
        check_mask_after_start();
        begin
          fill_healthy();
          slots = 4;
          run_event(1'b0);
        end
      join
      check_event();
      clear_all();
    end
  endtask

  // Clear the mask per channel and whole, and in the clock of a new failure
  task automatic test_clear();
    int victim;
    slots = 4;
    k_reg = 4;
    start_reg = 16;
    normal_thresholds();
    fill_healthy();
    for (int f = 0; f < 4; f++) spoil(f * 13 % N_CH, 2);
    $display("clear: four failing channels, cleared one by one");
    run_event();
    fork
      check_mask_after_start();
      begin
        fill_healthy();
        run_event(1'b0);
      end
    join
    check_event();
    for (int f = 0; f < 4; f++) begin
      clear_channel(f * 13 % N_CH);
      if (hlth_mask != N_CH'(m_mask)) fail("per-channel clear did not take");
    end
    $display("clear: whole mask, and a clear of a failure that waits for the next event");
    fill_healthy();
    for (int f = 0; f < 6; f++) spoil(f * 7 % N_CH, 0);
    run_event();
    victim = 7 % N_CH;
    clear_channel(victim);
    fork
      check_mask_after_start();
      begin
        fill_healthy();
        run_event(1'b0);
      end
    join
    check_event();
    clear_all();
    if (hlth_mask != '0) fail("whole clear left bits set");
    $display("clear: a clear in the clock of the event start drops the waiting failure");
    fill_healthy();
    spoil(3, 2);
    spoil(5, 2);
    run_event();
    fill_healthy();
    start_clear = 3;
    fork
      check_mask_after_start();
      run_event(1'b0);
    join
    if (hlth_mask[3] || !hlth_mask[5]) fail("clear at the event start not applied as specified");
    check_event();
    clear_all();
  endtask

  // Add up the drop count that the register file sums into REC_LOST_TOTAL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_dropped <= 0;
    else port_dropped <= port_dropped + int'(hlth_rec_lost);
  end

  // Many failures: records are buffered four deep and the rest are counted
  task automatic test_lost();
    slots = 4;
    k_reg = 4;
    start_reg = 0;
    normal_thresholds();
    fill_healthy();
    ready_percent = 15;
    for (int e = 0; e < N_CH; e += 3) spoil(e, 2);
    $display("lost: %0d failing channels with slow record service", (N_CH + 2) / 3);
    run_event();
    if (m_lost == 0) fail("no record was dropped");
    $display("lost: %0d records dropped, hlth_rec_lost adds up to %0d", m_dropped, port_dropped);
    reg_write(R_CLEAR, 32'd2);
    m_lost = 0;
    ready_percent = 70;
    fork
      check_mask_after_start();
      begin
        fill_healthy();
        run_event(1'b0);
      end
    join
    check_event();
  endtask

  // Core reset in mid-event, then an access in the first clock after it
  task automatic test_reset();
    logic [31:0] value;
    slots = 6;
    k_reg = 5;
    start_reg = 0;
    normal_thresholds();
    fill_healthy();
    for (int e = 0; e < N_CH; e += 9) spoil(e, 2);
    run_event();
    fork
      begin
        fill_healthy();
        slots = 30;
        run_event(1'b0);
      end
      begin
        repeat (600) @(negedge clk);
        #0.7 rst_n = 1'b0;
      end
    join_any
    disable fork;
    $display("reset: core reset in mid-event");
    seq_evt_active = 1'b0;
    seq_evt_start = 1'b0;
    lnk_wr_valid = '0;
    lnk_slot_valid = '0;
    repeat (3) @(negedge clk);
    if (hlth_mask != '0) fail("mask not cleared by the reset");
    if (hlth_rec_valid) fail("record offered in reset");
    m_mask = '0;
    m_pending = '0;
    m_lost = 0;
    m_dropped = 0;
    expected_records.delete();
    seen_records.delete();
    seen_cycles.delete();
    rst_n = 1'b1;
    // First clock after the reset: write and read back
    reg_write(R_CTRL, 32'd1);
    reg_read(R_CTRL, value);
    if (value != 32'd1) fail("HLTH_CTRL write in the first clock after reset lost");
    reg_read(R_STATUS, value);
    if (value != 32'd0) fail($sformatf("HLTH_STATUS %08h after reset", value));

    // Read the statistics before any selection, as the reset left them
    foreach (STAT_REGS[r]) begin
      reg_read(STAT_REGS[r], value);
      if (value != 32'd0) fail($sformatf("statistics register %03h reads %08h after reset", STAT_REGS[r], value));
    end
    check_zero_stats(5);
    if (N_CH < 1024) check_zero_stats(N_CH);
    fill_healthy();
    slots = 6;
    for (int e = 1; e < N_CH; e += 11) spoil(e, 4);
    run_event();
    check_stats(8);
    fork
      check_mask_after_start();
      begin
        fill_healthy();
        run_event(1'b0);
      end
    join
    check_event();
  endtask

  // Main sequence
  initial begin
    logic [31:0] value;
    if (!$value$plusargs("test=%s", test_name)) test_name = "hlth_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_hlth: %0dx%0d, %0d ports, seed %0d", ROWS, COLS, P, seed);
    rst_n = 1'b0;
    seq_evt_start = 1'b0;
    seq_evt_active = 1'b0;
    seq_evt_abort = 1'b0;
    seq_evt_id = 8'($urandom);
    lnk_wr_valid = '0;
    lnk_wr_index = '0;
    lnk_wr_group = '0;
    lnk_wr_data = '0;
    lnk_slot_valid = '0;
    lnk_slot_erase = '0;
    lnk_slot_index = '0;
    hlth_wr = 1'b0;
    hlth_wr_addr = '0;
    hlth_wr_data = '0;
    hlth_wr_mask = '0;
    hlth_rd_addr = '0;
    ready_percent = 70;
    latency_max = 0;
    gap_percent = 0;
    complete = 1'b1;
    m_mask = '0;
    m_pending = '0;
    m_lost = 0;
    m_dropped = 0;
    m_evt = 8'($urandom);
    k_reg = 4;
    start_reg = 0;
    normal_thresholds();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    reg_read(R_CTRL, value);
    if (value != 0) fail("checking on after reset");
    reg_write(R_CTRL, 32'd1);
    enable = 1'b1;

    case (test_name)
      "hlth_random_1x64", "hlth_random_16x16": test_random();
      "hlth_collide_1x64", "hlth_collide_16x16": test_collide();
      "hlth_thresholds_1x64", "hlth_thresholds_16x16": test_thresholds();
      "hlth_crc_1x64", "hlth_crc_16x16": test_crc();
      "hlth_erased_1x64", "hlth_erased_16x16": test_erased();
      "hlth_clear_1x64", "hlth_clear_16x16", "hlth_clear_32x32": test_clear();
      "hlth_lost_1x64", "hlth_lost_16x16": test_lost();
      "hlth_reset_1x64", "hlth_reset_16x16": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("FIGURE hlth_record_after_event_max_clocks %0d limit %0d", latency_max,
             CHECK_BOUND + RECORD_BOUND);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
