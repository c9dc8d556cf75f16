// Link receiver testbench
`timescale 1ns / 1ps
`include "gbf_build.vh"

module tb_lnk;

  // Loop counters and packed fields are wider than the values they carry.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"

  localparam integer P = GBF_PORTS;
  localparam real TCORE = 3.125;
  localparam real TLNK = 2.942;
  localparam integer LAT_MAX = 32;
  localparam integer REC_BOUND = 64;
  localparam integer FIFO_DEPTH = 32;
  localparam integer MAX_SLOTS = 512;

  // Frame kinds
  localparam integer K_GOOD = 0;
  localparam integer K_CRC = 1;
  localparam integer K_INDEX = 2;
  localparam integer K_DROP = 3;
  localparam integer K_MALFORMED = 4;
  localparam integer K_STALE = 5;
  localparam integer K_SHORT = 6;
  localparam integer K_LONG = 7;
  localparam integer K_EMPTY = 8;
  localparam integer K_BEYOND = 9;
  localparam integer K_SHORT_CRC = 10;
  localparam integer K_STOP = 11;
  localparam integer K_TYPE = 12;
  localparam integer K_LONE = 13;
  localparam integer K_PAIR = 14;
  localparam integer K_TAIL = 15;
  localparam integer K_SOLE = 16;
  localparam integer K_INNER = 17;
  localparam integer K_LOOSE = 18;

  // Word roles on the link
  localparam integer W_HEADER = 0;
  localparam integer W_PAYLOAD = 1;
  localparam integer W_TRAILER = 2;
  localparam integer W_LOOSE = 3;
  localparam integer W_IDLE = 4;

  // Slot outcomes
  localparam integer O_NONE = 0;
  localparam integer O_VERIFY = 1;
  localparam integer O_ERASE = 2;

  // Core-side frame events of the model
  localparam integer C_OPEN = 0;
  localparam integer C_CLOSE = 1;
  localparam integer C_ABANDON = 2;
  localparam integer C_STRAY = 3;
  localparam integer C_DISPLACE = 4;

  // Clocks and resets
  reg clk = 1'b0;
  reg lnk_clk = 1'b0;

  // The monitors sample the core reset to know when outputs count.
  /* verilator lint_off SYNCASYNCNET */
  reg rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */
  reg lnk_rst_n = 1'b1;

  // Assert both resets with an edge, before the first clock. The FIFO
  // checker's level properties are not disabled by reset, and from a random
  // state the levels are unknown until the first clock resets them, so
  // assertions stay off until both resets are applied.
  initial begin
    $assertoff;
    #0.1;
    rst_n = 1'b0;
    lnk_rst_n = 1'b0;
  end

  initial begin
    #0.7;
    forever begin
      #1.562 clk = 1'b1;
      #1.563 clk = 1'b0;
    end
  end

  // Link clock. A run of fast cycles starts in the clock after port 0 drives
  // word fast_word, counted from the start, and ends on the nominal grid, so
  // the phase of the two clocks after it is the phase without it.
  int phy_sent[P];
  bit fast_armed;
  int fast_word;
  int fast_run;
  real fast_half = 0.046;
  real lnk_period;

  // The fast half period is a plusarg, so its delays are not constant.
  /* verilator lint_off ZERODLY */
  initial begin
    lnk_period = TLNK;
    #1.3;
    forever begin
      if (fast_armed && phy_sent[0] >= fast_word) begin
        realtime t_grid;
        fast_armed = 1'b0;
        t_grid = $realtime;
        lnk_period = 2.0 * fast_half;
        repeat (fast_run) begin
          #(fast_half) lnk_clk = 1'b1;
          #(fast_half) lnk_clk = 1'b0;
        end
        lnk_period = TLNK;
        #(t_grid + TLNK * $ceil(($realtime - t_grid) / TLNK) - $realtime);
      end else begin
        #1.471 lnk_clk = 1'b1;
        #1.471 lnk_clk = 1'b0;
      end
    end
  end
  /* verilator lint_on ZERODLY */

  // DUT
  wire  [    P-1:0] lnk_valid;
  wire  [    P-1:0] lnk_ctrl;
  wire  [P*112-1:0] lnk_data;
  reg               seq_evt_start = 1'b0;
  reg               seq_evt_active = 1'b0;
  reg               seq_evt_abort = 1'b0;
  reg   [      7:0] seq_evt_id = 8'd0;
  reg   [     13:0] cfg_samples = 14'd0;
  reg   [      7:0] cfg_skew = 8'd0;
  wire  [    P-1:0] lnk_wr_valid;
  wire  [    P-1:0] lnk_wr_first;
  wire  [ P*14-1:0] lnk_wr_index;
  wire  [  P*3-1:0] lnk_wr_group;
  wire  [P*112-1:0] lnk_wr_data;
  wire  [    P-1:0] lnk_slot_valid;
  wire  [    P-1:0] lnk_slot_erase;
  wire  [  P*9-1:0] lnk_slot_index;
  wire              lnk_lost;
  wire              lnk_rec_valid;
  reg               lnk_rec_ready;
  wire  [     43:0] lnk_rec_data;
  wire  [     31:0] lnk_rec_lost;
  logic [     31:0] lost_base = 32'd0;
  reg   [      3:0] reg_link_sel = 4'd0;
  wire  [     15:0] lnk_stat_good;
  wire  [     15:0] lnk_stat_erased;
  wire  [     15:0] lnk_stat_dropped;
  wire  [     15:0] lnk_stat_late;
  wire  [     15:0] lnk_stat_hwm;

  gbf_lnk dut (
      .lnk_clk         (lnk_clk),
      .lnk_rst_n       (lnk_rst_n),
      .lnk_valid       (lnk_valid),
      .lnk_ctrl        (lnk_ctrl),
      .lnk_data        (lnk_data),
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_evt_start   (seq_evt_start),
      .seq_evt_active  (seq_evt_active),
      .seq_evt_abort   (seq_evt_abort),
      .seq_evt_id      (seq_evt_id),
      .cfg_samples     (cfg_samples),
      .cfg_skew        (cfg_skew),
      .lnk_wr_valid    (lnk_wr_valid),
      .lnk_wr_first    (lnk_wr_first),
      .lnk_wr_index    (lnk_wr_index),
      .lnk_wr_group    (lnk_wr_group),
      .lnk_wr_data     (lnk_wr_data),
      .lnk_slot_valid  (lnk_slot_valid),
      .lnk_slot_erase  (lnk_slot_erase),
      .lnk_slot_index  (lnk_slot_index),
      .lnk_lost        (lnk_lost),
      .lnk_rec_valid   (lnk_rec_valid),
      .lnk_rec_ready   (lnk_rec_ready),
      .lnk_rec_data    (lnk_rec_data),
      .lnk_rec_lost    (lnk_rec_lost),
      .reg_link_sel    (reg_link_sel),
      .lnk_stat_good   (lnk_stat_good),
      .lnk_stat_erased (lnk_stat_erased),
      .lnk_stat_dropped(lnk_stat_dropped),
      .lnk_stat_late   (lnk_stat_late),
      .lnk_stat_hwm    (lnk_stat_hwm)
  );

  // Test control. Loops over the ports run to a variable bound, so that the
  // simulator keeps them as loops and the large tasks stay one copy each.
  int n_ports = P;
  string test_name = "lnk";
  string base_name = "lnk";
  int unsigned seed = 1;
  int errors = 0;
  string first_error = "";
  int unsigned watchdog = 2000000;

  task automatic fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
    $display("ERROR %s", reason);
  endtask

  task automatic finish();
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1, "%s", first_error);
    end
  endtask

  always @(posedge clk) begin
    if ($realtime > TCORE * watchdog) begin
      $display("FAIL %s: watchdog expired after %0d clocks", test_name, watchdog);
      $fatal(1, "watchdog");
    end
  end

  initial void'($value$plusargs("watchdog=%d", watchdog));

  // Print the clocks run, from which the mutant runner sets +watchdog
  final $display("watchdog count %0d of %0d", $rtoi($realtime / TCORE), watchdog);

  // Event time in core clocks, clock 1 of the event starting at tau 0
  realtime t_e0 = 0.0;

  function automatic real tau_at(input realtime t);
    return (t - t_e0) / TCORE;
  endfunction

  function automatic int tau_now();
    return int'(tau_at($realtime));
  endfunction

  // CRC-32 of zlib, a byte at a time, bits 7:0 of a word first
  function automatic logic [31:0] crc_word(input logic [31:0] crc, input logic [111:0] word);
    /* verilator no_inline_task */
    logic [31:0] state;
    state = crc;
    for (int b = 0; b < 14; b++) begin
      state = state ^ {24'd0, word[8*b+:8]};
      for (int i = 0; i < 8; i++) state = state[0] ? ((state >> 1) ^ 32'hEDB88320) : (state >> 1);
    end
    return state;
  endfunction

  function automatic logic [31:0] crc_bytes_check();
    logic [31:0] state;
    string text;
    text  = "123456789";
    state = 32'hFFFFFFFF;
    for (int b = 0; b < text.len(); b++) begin
      state = state ^ {24'd0, text[b]};
      for (int i = 0; i < 8; i++) state = state[0] ? ((state >> 1) ^ 32'hEDB88320) : (state >> 1);
    end
    return state ^ 32'hFFFFFFFF;
  endfunction

  // Payload of word k of a frame, from a hash of its place
  function automatic logic [63:0] mix64(input logic [63:0] key);
    /* verilator no_inline_task */
    logic [63:0] z;
    z = key + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [111:0] payload_word(input int ev, input int port, input int seq,
                                                input int k);
    logic [63:0] key;
    logic [63:0] lo;
    logic [63:0] hi;
    key = {8'(ev), 8'(port), 16'(seq), 16'(k), 16'(seed)};
    lo  = mix64(key);
    hi  = mix64(key ^ 64'h5555_0000_0000_0001);
    return {hi[47:0], lo};
  endfunction

  // Frames sent on the link
  typedef struct {
    int  ev;
    int  port;
    int  seq;
    int  kind;
    int  type_field;
    int  index_field;
    int  evt_field;
    int  npay;
    bit  hdr_bad;
    bit  body_bad;
    bit  crc_bad;
    bit  fifo_lost;
    bit  trailer_lost;
    int  flip_word;
    int  flip_bit;
    real t_hdr;
    real t_pay1;
    real t_trl;
    bit  sent_hdr;
    bit  sent_trl;
    real t_plan;
  } frame_t;

  frame_t frames[$];

  typedef struct {
    bit           ctrl;
    logic [111:0] data;
    real          not_before;
    int           frame;
    int           role;
    int           k;
  } word_t;

  word_t phy_q[P][$];
  bit phy_enable[P];

  // Link resets of an event, as the first and last sampling edge lost
  typedef struct {
    int  ev;
    real t_from;
    real t_to;
  } window_t;

  window_t lnk_windows[$];

  // Note when the link side samples the words that the model needs
  function automatic void note_send(input word_t w, input real t_sample);
    if (w.role == W_HEADER || (w.role == W_LOOSE && w.k == 0)) begin
      frames[w.frame].t_hdr = t_sample;
      frames[w.frame].sent_hdr = 1'b1;
    end
    if (w.role == W_PAYLOAD && w.k == 1) frames[w.frame].t_pay1 = t_sample;
    if (w.role == W_TRAILER) begin
      frames[w.frame].t_trl = t_sample;
      frames[w.frame].sent_trl = 1'b1;
    end
  endfunction

  // Bus-functional link PHYs
  reg [P-1:0] phy_valid = '0;
  reg [P-1:0] phy_ctrl = '0;
  reg [111:0] phy_data[P];

  genvar gp;
  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_phy
      assign lnk_valid[gp] = phy_valid[gp];
      assign lnk_ctrl[gp] = phy_ctrl[gp];
      assign lnk_data[gp*112+:112] = phy_data[gp];

      always @(posedge lnk_clk) begin
        real   t_sample;
        word_t w;
        t_sample = tau_at($realtime + lnk_period);
        if (phy_enable[gp] && phy_q[gp].size() != 0 && t_sample >= phy_q[gp][0].not_before &&
            phy_q[gp][0].role == W_IDLE) begin
          void'(phy_q[gp].pop_front());
          phy_valid[gp] <= 1'b0;
          phy_ctrl[gp]  <= 1'($urandom);
          phy_data[gp]  <= {$urandom, $urandom, $urandom, $urandom};
          phy_sent[gp]  <= phy_sent[gp] + 1;
        end else if (phy_enable[gp] && phy_q[gp].size() != 0 &&
                     t_sample >= phy_q[gp][0].not_before) begin
          w = phy_q[gp].pop_front();
          phy_valid[gp] <= 1'b1;
          phy_ctrl[gp]  <= w.ctrl;
          phy_data[gp]  <= w.data;
          note_send(w, t_sample);
          phy_sent[gp] <= phy_sent[gp] + 1;
        end else begin
          phy_valid[gp] <= 1'b0;
          phy_ctrl[gp]  <= 1'($urandom);
          phy_data[gp]  <= {$urandom, $urandom, $urandom, $urandom};
        end
      end
    end
  endgenerate

  // Start the record of a frame that has sent no word yet
  function automatic frame_t new_frame(input int ev, input int p, input int j, input int kind);
    frame_t f;
    f = '{default: 0};
    f.ev = ev;
    f.port = p;
    f.seq = j;
    f.kind = kind;
    f.flip_word = -1;
    f.t_hdr = 1.0e9;
    f.t_pay1 = 1.0e9;
    f.t_trl = 1.0e9;
    return f;
  endfunction

  // Build one frame and queue its words
  task automatic send_frame(input int ev, input int p, input int j, input int evt, input int kind,
                            input int slots, input real t_start, input bit burst);
    frame_t f;
    int fi;
    logic [111:0] header;
    logic [111:0] word;
    logic [31:0] crc;
    int index;
    int length;
    real step;
    int total;
    int n;
    int inner_at;

    f = new_frame(ev, p, j, kind);
    index = j * 16;
    length = 128;
    f.type_field = (kind == K_TYPE) ? ctrl_type[p][j] : GBF_WT_HEADER;
    f.evt_field = evt;
    f.npay = 128;
    case (kind)
      K_STALE: f.evt_field = (evt + 128) % 256;
      K_MALFORMED: length = 127;
      K_SHORT, K_SHORT_CRC: f.npay = 100;
      K_LONG: f.npay = 131;
      K_EMPTY: f.npay = 0;
      K_BEYOND: index = (slots + j % 4) * 16;
      default: ;
    endcase
    if (kind == K_BEYOND) f.seq = index / 16;

    header = '0;
    header[GBF_HDR_TYPE_LSB+:4] = 4'(f.type_field);
    header[GBF_HDR_SEQ_LSB+:16] = 16'(f.seq);
    header[GBF_HDR_EVT_LSB+:8] = 8'(f.evt_field);
    header[GBF_HDR_PORT_LSB+:8] = 8'(p);
    header[GBF_HDR_INDEX_LSB+:16] = 16'(index);
    header[GBF_HDR_LEN_LSB+:12] = 12'(length);

    // CRC over the frame as built, before any corruption on the wire
    crc = crc_word(32'hFFFFFFFF, header);
    for (int k = 0; k < f.npay; k++) crc = crc_word(crc, payload_word(ev, p, f.seq, k));
    crc = crc ^ 32'hFFFFFFFF;

    if (kind == K_INDEX) begin
      index = index ^ 256;
      header[GBF_HDR_INDEX_LSB+:16] = 16'(index);
    end
    if (kind == K_CRC || kind == K_SHORT_CRC) begin
      f.flip_word = $urandom_range(f.npay - 1, 0);
      f.flip_bit  = $urandom_range(111, 0);
    end
    inner_at = (kind == K_INNER) ? $urandom_range(f.npay - 2, 0) : -1;
    f.index_field = index;
    f.body_bad = (kind == K_INNER);

    // Judge the frame as sent, by the rules of the specification
    f.hdr_bad = (f.type_field != GBF_WT_HEADER) || (f.seq != index / 16) || (index % 16 != 0) ||
        (index >= slots * 16) || (length != 128);
    begin
      logic [31:0] check;
      check = crc_word(32'hFFFFFFFF, header);
      for (int k = 0; k < f.npay; k++) begin
        word = payload_word(ev, p, f.seq, k);
        if (k == f.flip_word) word[f.flip_bit] = ~word[f.flip_bit];
        check = crc_word(check, word);
      end
      f.crc_bad = ((check ^ 32'hFFFFFFFF) != crc);
    end

    frames.push_back(f);
    fi = frames.size() - 1;

    total = f.npay + 2;
    step = burst ? 0.0 : 128.0 / 130.0;
    phy_q[p].push_back('{1'b1, header, t_start, fi, W_HEADER, 0});
    for (int k = 0; k < f.npay; k++) begin
      word = payload_word(ev, p, f.seq, k);
      if (k == f.flip_word) word[f.flip_bit] = ~word[f.flip_bit];
      phy_q[p].push_back('{1'b0, word, t_start + step * (k + 1), fi, W_PAYLOAD, k});

      // Slip a control word of another type in among the payload words
      if (kind == K_INNER && k == inner_at) begin
        logic [111:0] stray;
        stray = {$urandom, $urandom, $urandom, $urandom};
        stray[GBF_HDR_TYPE_LSB+:4] = 4'(ctrl_type[p][j]);
        phy_q[p].push_back('{1'b1, stray, t_start + step * (k + 1), fi, W_PAYLOAD, -1});
      end
    end
    word = '0;
    word[GBF_HDR_TYPE_LSB+:4] = GBF_WT_TRAILER;
    word[31:0] = crc;
    n = total - 1;
    phy_q[p].push_back('{1'b1, word, t_start + step * n, fi, W_TRAILER, 0});
  endtask

  // Queue a lone control word of another type. It opens a malformed frame
  // of no payload that the next header closes.
  task automatic send_lone(input int ev, input int p, input int j, input int word_type,
                           input real t_start);
    frame_t f;
    logic [111:0] word;

    f = new_frame(ev, p, j, K_LONE);
    f.type_field = word_type;
    f.hdr_bad = 1'b1;
    frames.push_back(f);

    // Fill the other fields at random, since no field of the word counts
    word = {$urandom, $urandom, $urandom, $urandom};
    word[GBF_HDR_TYPE_LSB+:4] = 4'(word_type);
    phy_q[p].push_back('{1'b1, word, t_start, frames.size() - 1, W_HEADER, 0});
  endtask

  // Start a run of payload words that belongs to no frame of its own
  function automatic int start_loose(input int ev, input int p, input int j);
    frames.push_back(new_frame(ev, p, j, K_LOOSE));
    return frames.size() - 1;
  endfunction

  // Queue the next payload word of a run
  task automatic send_loose(input int fi, input real t_start);
    int k;
    k = frames[fi].npay;
    frames[fi].npay++;
    phy_q[frames[fi].port].push_back(
        '{1'b0, payload_word(frames[fi].ev, frames[fi].port, frames[fi].seq, 200 + k), t_start, fi,
        W_LOOSE, k});
  endtask

  // Queue a lone word and one payload word after it
  task automatic send_lone_payload(input int ev, input int p, input int j, input int word_type,
                                   input real t_start);
    send_lone(ev, p, j, word_type, t_start);
    send_loose(start_loose(ev, p, j), t_start);
  endtask

  // Event plan
  int plan_ev = 0;
  int plan_evt = 0;
  int plan_slots = 64;
  int plan_skew = 64;
  int port_skew[P];
  bit port_burst[P];
  int fault_kind[P][MAX_SLOTS];
  int ctrl_type[P][MAX_SLOTS];

  task automatic clear_plan(input int slots, input int skew);
    plan_slots = slots;
    plan_skew  = skew;
    for (int p = 0; p < n_ports; p++) begin
      port_skew[p]  = 0;
      port_burst[p] = 1'b1;
      for (int j = 0; j < MAX_SLOTS; j++) begin
        fault_kind[p][j] = K_GOOD;
        ctrl_type[p][j]  = GBF_WT_HEADER;
      end
    end
  endtask

  // Type of the second word of a pair, another type again
  function automatic int pair_type(input int word_type);
    return (word_type == 15) ? 0 : ((word_type == 0) ? 3 : word_type + 1);
  endfunction

  // Queue the frames of the plan for every port, up to last_frame
  task automatic queue_plan(input int last_frame);
    for (int p = 0; p < n_ports; p++) begin
      for (int j = 0; j < plan_slots && j <= last_frame; j++) begin
        if (fault_kind[p][j] == K_STOP) break;
        if (fault_kind[p][j] == K_DROP) continue;
        if (fault_kind[p][j] == K_LONE || fault_kind[p][j] == K_PAIR) begin
          send_lone(plan_ev, p, j, ctrl_type[p][j], real'(j * 128 + port_skew[p]));
          if (fault_kind[p][j] == K_PAIR)
            send_lone(plan_ev, p, j, pair_type(ctrl_type[p][j]), real'(j * 128 + port_skew[p]));
          send_frame(plan_ev, p, j, plan_evt, K_GOOD, plan_slots, real'(j * 128 + port_skew[p]),
                     port_burst[p]);
          continue;
        end

        // A lone word right after the trailer, or in place of the frame
        if (fault_kind[p][j] == K_TAIL) begin
          send_frame(plan_ev, p, j, plan_evt, K_GOOD, plan_slots, real'(j * 128 + port_skew[p]),
                     port_burst[p]);
          send_lone(plan_ev, p, j, ctrl_type[p][j], 0.0);
          continue;
        end
        if (fault_kind[p][j] == K_SOLE) begin
          send_lone(plan_ev, p, j, ctrl_type[p][j], real'(j * 128 + port_skew[p]));
          continue;
        end
        send_frame(plan_ev, p, j, plan_evt, fault_kind[p][j], plan_slots,
                   real'(j * 128 + port_skew[p]), port_burst[p]);
      end
    end
  endtask

  // Start an event in the next clock
  task automatic start_event();
    @(posedge clk);
    start_event_now();
  endtask

  // Start an event in the clock that begins at this edge
  task automatic start_event_now();
    plan_ev++;
    plan_evt = (plan_evt + 1 + $urandom_range(3, 0)) % 256;
    seq_evt_start <= 1'b1;
    seq_evt_active <= 1'b1;
    seq_evt_id <= 8'(plan_evt);
    cfg_samples <= 14'(plan_slots * 16);
    cfg_skew <= 8'(plan_skew);
    t_e0 = $realtime;
    for (int p = 0; p < n_ports; p++) phy_enable[p] = 1'b1;
    @(posedge clk);
    seq_evt_start <= 1'b0;
  endtask

  task automatic stop_event();
    @(posedge clk);
    seq_evt_active <= 1'b0;
    repeat (8) @(posedge clk);
  endtask

  task automatic wait_tau(input int t);
    while (tau_now() < t) @(posedge clk);
  endtask

  function automatic int event_end();
    return plan_slots * 128 + plan_skew + 4 * LAT_MAX;
  endfunction

  // Output monitors
  typedef struct {
    int index;
    bit erase;
    int t;
  } slot_ev_t;

  typedef struct {
    int           index;
    int           group;
    bit           first;
    logic [111:0] data;
    int           t;
  } wr_ev_t;

  typedef struct {
    logic [43:0] data;
    int          t;
  } rec_ev_t;

  slot_ev_t mon_slots[P][$];
  wr_ev_t mon_writes[P][$];
  rec_ev_t mon_recs[$];
  int mon_lost[$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < n_ports; p++) begin
        if (lnk_slot_valid[p])
          mon_slots[p].push_back('{int'(lnk_slot_index[p*9+:9]), lnk_slot_erase[p], tau_now()});
        if (lnk_wr_valid[p])
          mon_writes[p].push_back('{int'(lnk_wr_index[p*14+:14]), int'(lnk_wr_group[p*3+:3]),
                                  lnk_wr_first[p], lnk_wr_data[p*112+:112], tau_now()});
      end
      if (lnk_rec_valid && lnk_rec_ready) mon_recs.push_back('{lnk_rec_data, tau_now()});
      if (lnk_lost) mon_lost.push_back(tau_now());
    end
  end

  task automatic clear_monitors();
    for (int p = 0; p < n_ports; p++) begin
      mon_slots[p].delete();
      mon_writes[p].delete();
    end
    mon_recs.delete();
    mon_lost.delete();
  endtask

  // Expected results of the reference model
  typedef struct {
    int  rtype;
    int  index;
    int  evt;
    int  detail;
    real reveal;
    bit  used;
  } rec_exp_t;

  typedef struct {
    int frame;
    int slot;
    int nwords;
    bit partial;
    bit lossy;
  } wframe_t;

  typedef struct {
    int  kind;
    real t;
    int  frame;
  } cev_t;

  rec_exp_t exp_recs[$];
  wframe_t exp_writes[P][$];
  int exp_outcome[P][MAX_SLOTS];
  bit exp_dl_erased[P][MAX_SLOTS];
  int exp_lossy_close[P][MAX_SLOTS];
  int exp_good[P];
  int exp_erased[P];
  int exp_late[P];
  int exp_dropped[P];
  int exp_lost_slot = -1;

  // A frame left open by a link reset stays open into the next event
  bit carried_open[P];

  task automatic clear_counts();
    for (int p = 0; p < n_ports; p++) begin
      carried_open[p] = 1'b0;
      exp_good[p] = 0;
      exp_erased[p] = 0;
      exp_late[p] = 0;
      exp_dropped[p] = 0;
    end
  endtask

  function automatic bit in_window(input int ev, input real t);
    foreach (lnk_windows[i])
    if (lnk_windows[i].ev == ev && t >= lnk_windows[i].t_from && t <= lnk_windows[i].t_to)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit after_window(input int ev, input real t_from, input real t_to);
    foreach (lnk_windows[i])
    if (lnk_windows[i].ev == ev && t_from <= lnk_windows[i].t_to && t_to > lnk_windows[i].t_to)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic int verdict_type(input frame_t f);
    if (f.hdr_bad || f.body_bad) return GBF_FT_MALFORMED;
    if (f.npay != 128 || f.fifo_lost) return GBF_FT_LENGTH;
    if (f.crc_bad) return GBF_FT_CRC;
    return 0;
  endfunction

  // The frame handling rules of the specification, per port
  task automatic model_port(input int ev, input int p, input int evt, input int slots,
                            input int skew);
    cev_t cev[$];
    bit open_left;
    bit open_carried;
    bit header_close;
    bit cur_stale;
    int x;
    int dl;
    bit cur_open;
    int cur_frame;
    int cur_slot;
    bit cur_written;
    bit cur_evt_ok;
    bit cur_bad;
    int cur_write;

    for (int s = 0; s < MAX_SLOTS; s++) begin
      exp_outcome[p][s] = O_NONE;
      exp_dl_erased[p][s] = 1'b0;
      exp_lossy_close[p][s] = -1;
    end
    exp_writes[p].delete();

    // What reaches the core side, frame by frame
    open_left = carried_open[p];
    open_carried = carried_open[p];
    header_close = 1'b0;
    foreach (frames[i]) begin
      frame_t f;
      real t_open;
      f = frames[i];
      if (f.ev != ev || f.port != p || !f.sent_hdr) continue;

      // Payload words outside a frame count once per run
      if (f.kind == K_LOOSE) begin
        if (!open_left && !in_window(ev, f.t_hdr)) cev.push_back('{C_STRAY, f.t_hdr, i});
        continue;
      end
      if (in_window(ev, f.t_hdr)) begin
        if (after_window(ev, f.t_hdr, f.t_trl)) cev.push_back('{C_STRAY, f.t_trl, i});
        continue;
      end
      t_open = (f.kind == K_LONE) ? f.t_hdr : ((f.npay >= 2) ? f.t_pay1 : f.t_trl);
      if (in_window(ev, t_open) || (f.npay == 0 && in_window(ev, f.t_trl))) begin
        if (after_window(ev, f.t_hdr, f.t_trl)) cev.push_back('{C_STRAY, f.t_trl, i});
        continue;
      end

      // A lone word inside a frame of this event takes the place of its
      // trailer, closes it as malformed and opens nothing. A frame carried
      // over from the previous event stays open on the link until a word
      // closes it, so a lone word after it closes it, and the trigger has
      // dropped it.
      if (f.kind == K_LONE && open_left && !open_carried) begin
        cev.push_back('{C_DISPLACE, t_open, i});
        open_left = 1'b0;
        continue;
      end
      if (f.kind == K_LONE && open_left && open_carried) begin
        cev.push_back('{C_CLOSE, t_open, i});
        open_left = 1'b0;
        open_carried = 1'b0;
        continue;
      end
      // A header after a frame whose trailer never went out closes that
      // frame itself, ahead of the first entry of its own frame
      if (open_left) cev.push_back('{C_ABANDON, header_close ? f.t_hdr : t_open, i});
      header_close = 1'b0;
      cev.push_back('{C_OPEN, t_open, i});
      open_carried = 1'b0;
      if (f.kind == K_LONE) begin
        open_left = 1'b1;
      end else if (f.trailer_lost) begin
        open_left = 1'b1;
        header_close = 1'b1;
      end else if (in_window(ev, f.t_trl) || after_window(ev, f.t_hdr, f.t_trl)) begin
        open_left = 1'b1;
        if (after_window(ev, f.t_hdr, f.t_trl)) cev.push_back('{C_STRAY, f.t_trl, i});
      end else begin
        open_left = 1'b0;
        cev.push_back('{C_CLOSE, f.t_trl, i});
      end
    end
    cur_stale = carried_open[p];
    carried_open[p] = open_left;

    // Walk the core events with the deadlines in between
    x = 0;
    dl = 0;
    cur_open = 1'b0;
    cur_frame = -1;
    cur_slot = 0;
    cur_written = 1'b0;
    cur_evt_ok = 1'b0;
    cur_bad = 1'b0;
    cur_write = -1;
    for (int e = 0; e <= cev.size(); e++) begin
      real t_ev;
      t_ev = (e < cev.size()) ? cev[e].t : real'(event_end());

      // Deadlines clearly before this event take effect first
      while (dl < slots) begin
        real t_dl;
        t_dl = real'((dl + 1) * 128 + skew);
        if (e < cev.size()) begin
          if (t_dl >= t_ev) begin
            if (t_dl < t_ev + LAT_MAX && x == dl && cev[e].kind != C_STRAY) begin
              fail($sformatf(
                   "ambiguous stimulus: port %0d deadline of slot %0d at %0.1f near event at %0.1f",
                   p,
                   dl,
                   t_dl,
                   t_ev
                   ));
            end
            break;
          end
        end else if (t_dl > t_ev) begin
          break;
        end
        if (x == dl) begin
          exp_outcome[p][x]   = O_ERASE;
          exp_dl_erased[p][x] = 1'b1;
          exp_late[p]++;
          exp_erased[p]++;
          exp_recs.push_back('{GBF_FT_DEADLINE, p, evt, x, t_dl, 1'b0});
          if (cur_open && cur_written && cur_slot == x && cur_write >= 0)
            exp_writes[p][cur_write].partial = 1'b1;
          x++;
        end
        dl++;
      end
      if (e == cev.size()) break;

      case (cev[e].kind)
        C_OPEN: begin
          frame_t f;
          f = frames[cev[e].frame];
          cur_stale = 1'b0;
          cur_open = 1'b1;
          cur_frame = cev[e].frame;
          cur_slot = f.index_field / 16;
          cur_evt_ok = (f.evt_field == evt);
          cur_bad = f.hdr_bad;
          cur_written = cur_evt_ok && !cur_bad && x < slots && cur_slot == x;
          cur_write = -1;
          if (cur_written && f.npay > 0) begin
            exp_writes[p].push_back('{cur_frame, cur_slot, (f.npay > 128) ? 128 : f.npay, 1'b0,
                                    f.fifo_lost});
            cur_write = exp_writes[p].size() - 1;
          end
        end
        C_CLOSE, C_ABANDON, C_DISPLACE: begin
          frame_t f;
          int rtype;
          f = '{default: 0};
          if (!cur_stale) f = frames[cur_frame];
          if (cev[e].kind == C_DISPLACE) cur_bad = 1'b1;
          rtype = cur_bad ? GBF_FT_MALFORMED :
              ((cev[e].kind == C_ABANDON) ? GBF_FT_LENGTH : verdict_type(f));
          if (cev[e].kind != C_CLOSE && cur_write >= 0) exp_writes[p][cur_write].partial = 1'b1;
          if (x >= slots || cur_stale) begin
            exp_dropped[p]++;
          end else if (rtype != 0) begin
            exp_outcome[p][x] = O_ERASE;
            exp_erased[p]++;
            exp_recs.push_back('{rtype, p, evt, x, cev[e].t, 1'b0});
            if (f.fifo_lost) exp_lossy_close[p][x] = int'(cev[e].t);
            x++;
          end else if (cur_written && cur_slot == x) begin
            exp_outcome[p][x] = O_VERIFY;
            exp_good[p]++;
            x++;
          end else if (cur_evt_ok && cur_slot >= x) begin
            exp_recs.push_back('{GBF_FT_SEQ_GAP, p, evt, x, cev[e].t, 1'b0});
            while (x <= cur_slot) begin
              exp_outcome[p][x] = O_ERASE;
              exp_erased[p]++;
              x++;
            end
          end else begin
            exp_dropped[p]++;
          end
          cur_open = 1'b0;
        end
        C_STRAY: exp_dropped[p]++;
        default: ;
      endcase
    end
  endtask

  // Expected results of one event
  task automatic model_event(input int ev, input int evt, input int slots, input int skew);
    exp_recs.delete();
    exp_lost_slot = -1;
    for (int p = 0; p < n_ports; p++) model_port(ev, p, evt, slots, skew);
    // Only a miss of frame 0 on every port loses the event
    for (int s = 0; s < slots && s < 1; s++) begin
      bit all;
      all = 1'b1;
      for (int p = 0; p < n_ports; p++) all &= exp_dl_erased[p][s];
      if (all) begin
        exp_lost_slot = s;
        exp_recs.push_back('{GBF_FT_PORTS_LOST, 0, evt, s, real'((s + 1) * 128 + skew), 1'b0});
      end
    end
  endtask

  // Time of the last word written into each slot
  int last_write_t[P][MAX_SLOTS];

  // Record latency per fault type
  int lat_max[256];
  int lat_count[256];

  // Compare the outputs of an event with the model; a prefix only when cut by a core reset
  task automatic check_event(input string label, input bit prefix, input bit check_latency);
    int slots;
    slots = plan_slots;

    for (int p = 0; p < n_ports; p++) begin
      int wi;
      int errors_before;

      for (int i = 0; i < MAX_SLOTS; i++) last_write_t[p][i] = -1;

      // A frame that lost words to a full FIFO is erased by its own close
      for (int i = 0; i < slots; i++) begin
        int found;
        if (exp_lossy_close[p][i] < 0) continue;
        found = -1;
        foreach (mon_slots[p][n]) if (found < 0 && mon_slots[p][n].index == i) found = n;
        if (found < 0)
          fail($sformatf(
               "%s: port %0d slot %0d undecided, its frame lost words and closed at clock %0d",
               label,
               p,
               i,
               exp_lossy_close[p][i]
               ));
        else if (!mon_slots[p][found].erase)
          fail($sformatf(
               "%s: port %0d slot %0d verified at clock %0d, its frame lost words and closed at clock %0d",
               label,
               p,
               i,
               mon_slots[p][found].t,
               exp_lossy_close[p][i]
               ));
        else if (mon_slots[p][found].t > exp_lossy_close[p][i] + REC_BOUND)
          fail($sformatf(
               "%s: port %0d slot %0d erased at clock %0d, its frame lost words and closed at clock %0d",
               label,
               p,
               i,
               mon_slots[p][found].t,
               exp_lossy_close[p][i]
               ));
      end

      // Written words against the frames that the model writes
      wi = 0;
      errors_before = errors;
      foreach (exp_writes[p][n]) begin
        wframe_t e;
        frame_t f;
        int k;
        e = exp_writes[p][n];
        f = frames[e.frame];
        k = 0;
        last_write_t[p][e.slot] = -1;

        // A frame that lost words to a full FIFO is erased, so any of its
        // own words, in order, may reach its slot before the erasure
        if (e.lossy) begin
          while (wi < mon_writes[p].size() && mon_writes[p][wi].index / 16 == e.slot) begin
            int found;
            found = -1;
            for (int j = k; j < f.npay && found < 0; j++)
            if (mon_writes[p][wi].data == payload_word(f.ev, f.port, f.seq, j)) found = j;
            if (found < 0) begin
              fail($sformatf(
                   "%s: port %0d write %0d at index %0d, clock %0d, carries no word of frame %0d",
                   label,
                   p,
                   wi,
                   mon_writes[p][wi].index,
                   mon_writes[p][wi].t,
                   f.seq
                   ));
              break;
            end
            k = found + 1;
            wi++;
          end
          if (errors != errors_before) break;
          continue;
        end

        while (k < e.nwords && wi < mon_writes[p].size()) begin
          wr_ev_t w;
          logic [111:0] data;
          bit match;
          w = mon_writes[p][wi];
          data = payload_word(f.ev, f.port, f.seq, k);
          if (k == f.flip_word) data[f.flip_bit] = ~data[f.flip_bit];
          match = (w.index == e.slot * 16 + k / 8) && (w.group == k % 8) &&
              (w.first == (k == 0)) && (w.data == data);
          if (!match) begin
            if (!e.partial)
              fail($sformatf(
                   "%s: port %0d write %0d: index %0d group %0d first %0b, expected word %0d of slot %0d",
                   label,
                   p,
                   wi,
                   w.index,
                   w.group,
                   w.first,
                   k,
                   e.slot
                   ));
            break;
          end
          k++;
          wi++;
          if (k == e.nwords) last_write_t[p][e.slot] = w.t;
        end
        if (k < e.nwords && !e.partial && !(prefix && wi == mon_writes[p].size()))
          fail($sformatf("%s: port %0d slot %0d got %0d of %0d words", label, p, e.slot, k, e.nwords
               ));
        if (errors != errors_before) break;
      end
      if (wi < mon_writes[p].size())
        fail($sformatf(
             "%s: port %0d wrote %0d words the model does not write (first at index %0d)",
             label,
             p,
             mon_writes[p].size() - wi,
             mon_writes[p][wi].index
             ));

      // Slot events in order, each slot once, with the expected outcome
      if (!prefix && mon_slots[p].size() != slots)
        fail($sformatf(
             "%s: port %0d gave %0d slot events for %0d slots", label, p, mon_slots[p].size(), slots
             ));
      foreach (mon_slots[p][i]) begin
        int want;
        if (i >= slots) break;
        want = exp_outcome[p][i];
        if (mon_slots[p][i].index != i) begin
          fail($sformatf(
               "%s: port %0d slot event %0d for slot %0d", label, p, i, mon_slots[p][i].index));
          break;
        end
        if (want == O_NONE || (want == O_ERASE) != mon_slots[p][i].erase) begin
          fail($sformatf(
               "%s: port %0d slot %0d %s, model says %s",
               label,
               p,
               i,
               mon_slots[p][i].erase ? "erased" : "verified",
               want == O_VERIFY ? "verified" : (want == O_ERASE ? "erased" : "undecided")
               ));
          break;
        end

        // A verify follows the last word by one clock and a deadline erasure
        // the deadline clock by two, unless earlier slot events still wait
        begin
          int t_prev;
          int t_want;
          t_want = -1;
          t_prev = (i == 0) ? -1000 : mon_slots[p][i-1].t;
          if (want == O_VERIFY && last_write_t[p][i] >= 0) t_want = last_write_t[p][i] + 1;
          if (exp_dl_erased[p][i]) t_want = (i + 1) * 128 + plan_skew + 2;
          if (t_want >= 0 && t_prev + 1 > t_want) t_want = t_prev + 1;
          if (t_want >= 0 && mon_slots[p][i].t != t_want) begin
            fail($sformatf(
                 "%s: port %0d slot %0d event at clock %0d, expected at %0d",
                 label,
                 p,
                 i,
                 mon_slots[p][i].t,
                 t_want
                 ));
            break;
          end
        end
      end

    end

    // Records as a set, each within its latency bound
    foreach (mon_recs[i]) begin
      int rtype;
      int index;
      int evt;
      int detail;
      bit found;
      rtype = mon_recs[i].data[43:36];
      index = mon_recs[i].data[35:24];
      evt = mon_recs[i].data[23:16];
      detail = mon_recs[i].data[15:0];
      found = 1'b0;
      foreach (exp_recs[j]) begin
        if (!exp_recs[j].used && exp_recs[j].rtype == rtype && exp_recs[j].index == index &&
            exp_recs[j].evt == evt && exp_recs[j].detail == detail) begin
          int latency;
          exp_recs[j].used = 1'b1;
          found = 1'b1;
          latency = mon_recs[i].t - int'($floor(exp_recs[j].reveal));
          if (check_latency) begin
            if (latency > lat_max[rtype]) lat_max[rtype] = latency;
            lat_count[rtype]++;
            if (latency > REC_BOUND)
              fail($sformatf(
                   "%s: record %0h port %0d slot %0d took %0d clocks",
                   label,
                   rtype,
                   index,
                   detail,
                   latency
                   ));
          end
          break;
        end
      end
      if (!found)
        fail($sformatf(
             "%s: unexpected record type %0h index %0d event %0d detail %0d",
             label,
             rtype,
             index,
             evt,
             detail
             ));
    end
    if (!prefix) begin
      // A record that met its port's waiting one is counted instead
      int missing = 0;
      foreach (exp_recs[j]) begin
        if (!exp_recs[j].used) begin
          missing++;
          if (missing > int'(lnk_rec_lost - lost_base))
            fail($sformatf(
                 "%s: missing record type %0h index %0d detail %0d",
                 label,
                 exp_recs[j].rtype,
                 exp_recs[j].index,
                 exp_recs[j].detail
                 ));
        end
      end
      if (missing != int'(lnk_rec_lost - lost_base))
        fail($sformatf(
             "%s: %0d records missing, %0d counted lost", label, missing, lnk_rec_lost - lost_base
             ));
      lost_base = lnk_rec_lost;
      if (mon_lost.size() != (exp_lost_slot >= 0 ? 1 : 0))
        fail($sformatf(
             "%s: %0d ports-lost pulses, model expects %0d",
             label,
             mon_lost.size(),
             exp_lost_slot >= 0 ? 1 : 0
             ));
    end else if (mon_lost.size() > 1) begin
      fail($sformatf("%s: %0d ports-lost pulses", label, mon_lost.size()));
    end

    $display("[%0t] %s: checked %0d records, lost %0d", $time, label, mon_recs.size(),
             mon_lost.size());
  endtask

  // Run the model and the comparison in one process of their own
  string check_label;
  bit check_prefix;
  bit check_latency_on;
  event check_go;
  event check_done;

  initial begin
    forever begin
      @(check_go);
      model_event(plan_ev, plan_evt, plan_slots, plan_skew);
      check_event(check_label, check_prefix, check_latency_on);
      ->check_done;
    end
  end

  task automatic model_and_check(input string label, input bit prefix, input bit check_latency);
    check_label = label;
    check_prefix = prefix;
    check_latency_on = check_latency;
    ->check_go;
    @(check_done);
  endtask

  // Read the counters of every port and compare them with the model
  int hwm_max = 0;

  task automatic check_counters(input string label);
    for (int p = 0; p < n_ports; p++) begin
      @(posedge clk);
      reg_link_sel <= 4'(p);
      repeat (3) @(posedge clk);
      if (lnk_stat_good != 16'(exp_good[p]) || lnk_stat_erased != 16'(exp_erased[p]) ||
          lnk_stat_dropped != 16'(exp_dropped[p]) || lnk_stat_late != 16'(exp_late[p]))
        fail($sformatf(
             "%s: port %0d counters good %0d erased %0d dropped %0d late %0d, model %0d %0d %0d %0d",
             label,
             p,
             lnk_stat_good,
             lnk_stat_erased,
             lnk_stat_dropped,
             lnk_stat_late,
             exp_good[p],
             exp_erased[p],
             exp_dropped[p],
             exp_late[p]
             ));
      if (lnk_stat_hwm > FIFO_DEPTH)
        fail($sformatf("%s: port %0d FIFO high-water mark %0d", label, p, lnk_stat_hwm));
      if (int'(lnk_stat_hwm) > hwm_max) hwm_max = lnk_stat_hwm;
      $display("[%0t] %s: port %0d good %0d erased %0d dropped %0d late %0d hwm %0d", $time, label,
               p, lnk_stat_good, lnk_stat_erased, lnk_stat_dropped, lnk_stat_late, lnk_stat_hwm);
    end
    @(posedge clk);
    reg_link_sel <= 4'd15;
  endtask

  // Random record backpressure
  int ready_pct = 100;

  always @(posedge clk) begin
    lnk_rec_ready <= ($urandom_range(99, 0) < ready_pct);
  end

  // Run one planned event from start to check
  task automatic run_event(input string label, input int last_frame);
    clear_monitors();
    start_event();
    $display("[%0t] %s: event %0d ID %0d, %0d slots, SKEW %0d", $time, label, plan_ev, plan_evt,
             plan_slots, plan_skew);
    queue_plan(last_frame);
    wait_tau(event_end());
    stop_event();
    model_and_check(label, 1'b0, ready_pct == 100);
    check_counters(label);
  endtask

  // Resets
  task automatic reset_both();
    rst_n = 1'b0;
    lost_base = 32'd0;
    lnk_rst_n = 1'b0;
    repeat (5) @(posedge clk);
    $asserton;
    @(posedge lnk_clk);
    lnk_rst_n <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
  endtask

  // Hold the link reset from now and release it so that the header of frame
  // release_slot is the word of the first clock after lnk_rst_n rises
  task automatic link_reset_window(input int release_slot, input int skew_first);
    lnk_rst_n <= 1'b0;
    link_reset_release(tau_at($realtime), release_slot, skew_first);
  endtask

  task automatic link_reset_release(input real t_from, input int release_slot,
                                    input int skew_first);
    real t_hdr;
    window_t w;
    t_hdr = real'(release_slot * 128 + skew_first);
    forever begin
      @(posedge lnk_clk);
      if (tau_at($realtime + TLNK) >= t_hdr) break;
    end
    lnk_rst_n <= 1'b1;
    w.ev = plan_ev;
    w.t_from = t_from;
    w.t_to = tau_at($realtime) + 0.01;
    lnk_windows.push_back(w);
    $display("[%0t] link reset from %0.1f to %0.1f", $time, w.t_from, w.t_to);
  endtask

  // Tests
  task automatic test_full_rate();
    // A PHY paced by the samples, one payload word per core clock
    clear_plan(487, 64);
    for (int p = 0; p < n_ports; p++) begin
      port_skew[p]  = $urandom_range(20, 0);
      port_burst[p] = 1'b0;
    end
    run_event("full rate, paced", MAX_SLOTS);
    check_all_verified("full rate, paced");
    $display("FIGURE lnk_fifo_hwm_paced %0d words", hwm_max);

    // A PHY that sends each frame at the full link rate
    clear_plan(487, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(20, 0);
    run_event("full rate, burst", MAX_SLOTS);
    check_all_verified("full rate, burst");
    $display("FIGURE lnk_fifo_hwm %0d words", hwm_max);
  endtask

  task automatic check_all_verified(input string label);
    for (int p = 0; p < n_ports; p++) begin
      for (int s = 0; s < plan_slots; s++)
      if (exp_outcome[p][s] != O_VERIFY)
        fail($sformatf("%s: port %0d slot %0d not verified", label, p, s));
    end
  endtask

  task automatic test_stop();
    clear_plan(160, 64);
    for (int p = 0; p < n_ports; p++) begin
      port_skew[p] = $urandom_range(16, 0);
      fault_kind[p][100] = K_STOP;
    end
    run_event("stop", MAX_SLOTS);
    if (exp_lost_slot != -1) fail($sformatf("stop: model lost slot %0d", exp_lost_slot));

    // Nothing of the event arrives
    clear_plan(16, 64);
    for (int p = 0; p < n_ports; p++) fault_kind[p][0] = K_STOP;
    run_event("silent", MAX_SLOTS);
    if (exp_lost_slot != 0) fail($sformatf("silent: model lost slot %0d", exp_lost_slot));
  endtask

  task automatic test_link_reset_stop();
    clear_plan(128, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = 2 * p;
    clear_monitors();
    start_event();
    queue_plan(MAX_SLOTS);
    wait_tau(40 * 128 + 60);
    begin
      window_t w;
      lnk_rst_n <= 1'b0;
      w.ev = plan_ev;
      w.t_from = tau_at($realtime);
      w.t_to = 1.0e9;
      lnk_windows.push_back(w);
      for (int p = 0; p < n_ports; p++) phy_enable[p] = 1'b0;
      repeat (300) @(posedge lnk_clk);
      lnk_rst_n <= 1'b1;
      for (int p = 0; p < n_ports; p++) phy_q[p].delete();
    end
    wait_tau(event_end());
    stop_event();
    model_event(plan_ev, plan_evt, plan_slots, plan_skew);
    if (exp_lost_slot != -1) fail($sformatf("link reset: model lost slot %0d", exp_lost_slot));
    check_event("link reset, ports silent", 1'b0, 1'b1);
    check_counters("link reset, ports silent");

    // Link in reset from before the event until after the deadline of frame 0
    clear_plan(32, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = 2 * p;
    clear_monitors();
    @(posedge lnk_clk);
    lnk_rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    start_event();
    queue_plan(MAX_SLOTS);
    link_reset_release(-1.0e9, 2, 0);
    wait_tau(event_end());
    stop_event();
    model_and_check("link reset over frame 0", 1'b0, 1'b1);
    if (exp_lost_slot != 0)
      fail($sformatf("link reset over frame 0: model lost slot %0d", exp_lost_slot));
    check_counters("link reset over frame 0");
  endtask

  task automatic test_resets();
    // Link reset in mid-frame, released for a header in the first clock after
    // it ends. The other ports end their cut frames well after the release.
    clear_plan(64, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = (p == 0) ? 0 : 8 + 6 * p;
    clear_monitors();
    start_event();
    $display("[%0t] link reset event %0d", $time, plan_ev);
    queue_plan(MAX_SLOTS);
    wait_tau(20 * 128 + 60);
    link_reset_window(23, 0);
    wait_tau(event_end());
    stop_event();
    model_and_check("link reset", 1'b0, 1'b1);
    check_counters("link reset");
    for (int p = 0; p < n_ports; p++) begin
      if (exp_outcome[p][23] != O_VERIFY)
        fail($sformatf("link reset: port %0d frame after the reset not verified", p));
    end

    // Core reset in mid-frame, then an event and a frame in the first clock after it
    clear_plan(64, 64);
    clear_monitors();
    start_event();
    $display("[%0t] core reset event %0d", $time, plan_ev);
    queue_plan(31);
    wait_tau(30 * 128 + 60);
    begin
      int t_cut;
      t_cut = tau_now();
      rst_n = 1'b0;
      model_and_check("before core reset", 1'b1, 1'b0);
      clear_counts();
      wait_tau(33 * 128);
      seq_evt_active <= 1'b0;
    end
    clear_plan(64, 64);
    clear_monitors();
    @(posedge clk);
    rst_n <= 1'b1;
    start_event_now();
    $display("[%0t] event %0d starts in the first clock after the core reset", $time, plan_ev);
    queue_plan(MAX_SLOTS);
    wait_tau(event_end());
    stop_event();
    model_and_check("after core reset", 1'b0, 1'b1);
    check_counters("after core reset");
    for (int p = 0; p < n_ports; p++) begin
      for (int s = 0; s < plan_slots; s++)
      if (exp_outcome[p][s] != O_VERIFY)
        fail($sformatf("after core reset: port %0d slot %0d not verified", p, s));
    end
  endtask

  task automatic test_bad_index();
    int port;
    port = (P > 1) ? 1 : 0;
    clear_plan(64, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(20, 0);
    fault_kind[port][20] = K_INDEX;
    run_event("corrupted index", MAX_SLOTS);
    if (exp_outcome[port][20] != O_ERASE) fail("corrupted index: model keeps the slot");
  endtask

  task automatic test_faults();
    clear_plan(64, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(20, 0);
    fault_kind[0][63] = K_CRC;
    fault_kind[1%P][10] = K_DROP;
    fault_kind[2%P][15] = K_STALE;
    fault_kind[3%P][25] = K_MALFORMED;
    fault_kind[0][30] = K_SHORT;
    fault_kind[1%P][35] = K_LONG;
    fault_kind[2%P][40] = K_EMPTY;
    fault_kind[3%P][45] = K_CRC;
    fault_kind[0][50] = K_BEYOND;
    fault_kind[1%P][55] = K_SHORT_CRC;
    port_burst[0] = 1'b0;
    run_event("faults", MAX_SLOTS);
    check_inactive_frames();

    // A late SKEW, so that a dropped frame shows as a gap at the next trailer
    clear_plan(32, 200);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(30, 0);
    fault_kind[0][10] = K_DROP;
    fault_kind[(P-1)][20] = K_CRC;
    run_event("gap", MAX_SLOTS);
    if (exp_outcome[0][10] != O_ERASE || exp_outcome[0][11] != O_ERASE || exp_outcome[0][12] != O_VERIFY)
      fail("gap: model outcome differs from the gap case");
  endtask

  // Fail unless the model expects a record of this type for port 0 and slot
  task automatic expect_record(input string label, input int rtype, input int slot);
    bit found;
    found = 1'b0;
    foreach (exp_recs[i])
      if (exp_recs[i].rtype == rtype && exp_recs[i].index == 0 && exp_recs[i].detail == slot)
        found = 1'b1;
    if (!found) fail($sformatf("%s: model has no record %02h for slot %0d", label, rtype, slot));
  endtask

  // Faults in the first and the last frame of an event
  task automatic test_edge_faults();
    int last;

    // A late SKEW, so that a frame after a dropped one shows a gap
    clear_plan(32, 200);
    last = plan_slots - 1;
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(30, 0);
    fault_kind[0][0] = K_CRC;
    fault_kind[0][last] = K_MALFORMED;
    run_event("CRC first, malformed last", MAX_SLOTS);
    expect_record("CRC first", GBF_FT_CRC, 0);
    expect_record("malformed last", GBF_FT_MALFORMED, last);

    clear_plan(32, 200);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(30, 0);
    fault_kind[0][0] = K_MALFORMED;
    fault_kind[0][last] = K_SHORT;
    run_event("malformed first, short last", MAX_SLOTS);
    expect_record("malformed first", GBF_FT_MALFORMED, 0);
    expect_record("short last", GBF_FT_LENGTH, last);

    clear_plan(32, 200);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(30, 0);
    fault_kind[0][0] = K_DROP;
    run_event("first frame dropped", MAX_SLOTS);
    expect_record("gap first", GBF_FT_SEQ_GAP, 0);
    if (exp_outcome[0][0] != O_ERASE || exp_outcome[0][1] != O_ERASE || exp_outcome[0][2] != O_VERIFY)
      fail("gap first: model outcome differs from the gap case");

    // The last frame opens before the deadline of the dropped slot ahead of
    // it and closes after it, so its own slot is erased as a gap
    clear_plan(32, 64);
    port_skew[0] = 0;
    port_burst[0] = 1'b0;
    fault_kind[0][last-1] = K_DROP;
    run_event("last frame opened before a deadline", MAX_SLOTS);
    expect_record("gap last", GBF_FT_DEADLINE, last - 1);
    expect_record("gap last", GBF_FT_SEQ_GAP, last);
  endtask

  // Control words of a type other than header and trailer. Every port is
  // less than SKEW late, so that each header comes before the deadline of
  // the slot ahead of it.
  task automatic test_ctrl_type();
    int dropped;

    clear_plan(32, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(20, 0);
    fault_kind[0][3] = K_TYPE;
    ctrl_type[0][3]  = 3;
    run_event("header of type 3", MAX_SLOTS);
    expect_record("header of type 3", GBF_FT_MALFORMED, 3);
    if (exp_outcome[0][3] != O_ERASE || exp_outcome[0][4] != O_VERIFY || exp_late[0] != 0)
      fail("header of type 3: model outcome differs from the malformed case");

    // Lone words of every type from 3 to 15 on each port, before frames
    // 2, 6, 10 and so on. Each erases the slot of the frame that follows
    // it, so that frame is dropped.
    clear_plan(64, 64);
    for (int p = 0; p < n_ports; p++) begin
      port_skew[p] = $urandom_range(20, 0);
      for (int n = 0; n < 13; n++) begin
        fault_kind[p][4*n+2] = K_LONE;
        ctrl_type[p][4*n+2]  = 3 + (n + p) % 13;
      end
    end
    dropped = exp_dropped[0];
    run_event("lone control words", MAX_SLOTS);
    expect_record("lone control word", GBF_FT_MALFORMED, 2);
    expect_record("lone control word", GBF_FT_MALFORMED, 50);
    if (exp_outcome[0][2] != O_ERASE || exp_outcome[0][3] != O_VERIFY ||
        exp_dropped[0] - dropped != 13 || exp_late[0] != 0)
      fail("lone control words: model outcome differs from the malformed case");
  endtask

  // A header of type 3 while the frame before it is still open, because that
  // frame lost its trailer. The word closes the open frame and must open a
  // malformed frame of its own, as a good header would open a frame, so that
  // slot 3 is erased with a malformed record and frame 4 is verified. Then a
  // trailer of type 3, which closes its frame and opens nothing.
  // Print the monitored records and count those of port 0 of one type, for
  // one slot or, with a negative slot, for any
  function automatic int seen_records(input string label, input int rtype, input int slot);
    seen_records = 0;
    foreach (mon_recs[i]) begin
      int kind;
      int index;
      int detail;
      kind   = int'(mon_recs[i].data[GBF_REC_TYPE_LSB+:GBF_REC_TYPE_W]);
      index  = int'(mon_recs[i].data[GBF_REC_INDEX_LSB+:GBF_REC_INDEX_W]);
      detail = int'(mon_recs[i].data[GBF_REC_DETAIL_LSB+:GBF_REC_DETAIL_W]);
      if (label != "")
        $display(
            "[%0t] %s: record %02h port %0d slot %0d at clock %0d",
            $time,
            label,
            kind,
            index,
            detail,
            mon_recs[i].t
        );
      if (index == 0 && kind == rtype && (slot < 0 || detail == slot)) seen_records++;
    end
  endfunction

  // Whether port 0 verified a slot and never erased it
  function automatic bit slot_verified(input int slot);
    bit verified;
    bit erased;
    verified = 1'b0;
    erased   = 1'b0;
    foreach (mon_slots[0][i])
    if (mon_slots[0][i].index == slot) begin
      if (mon_slots[0][i].erase) erased = 1'b1;
      else verified = 1'b1;
    end
    return verified && !erased;
  endfunction

  task automatic test_ctrl_in_frame();
    int lost;
    int closed_2;
    int malformed;
    int gaps;
    int late;

    clear_plan(32, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = 0;
    fault_kind[0][3] = K_TYPE;
    ctrl_type[0][3]  = 3;
    clear_monitors();
    start_event();
    $display("[%0t] control word in a frame: event %0d ID %0d, %0d slots, SKEW %0d", $time,
             plan_ev, plan_evt, plan_slots, plan_skew);
    queue_plan(MAX_SLOTS);

    // Take the trailer of frame 2 off the link of port 0
    lost = -1;
    foreach (phy_q[0][i])
      if (phy_q[0][i].role == W_TRAILER && frames[phy_q[0][i].frame].seq == 2) lost = i;
    if (lost < 0) fail("control word in a frame: no trailer of frame 2 queued");
    else phy_q[0].delete(lost);

    wait_tau(event_end());
    stop_event();

    // Records and slot outcomes of port 0
    closed_2 = seen_records("control word in a frame", GBF_FT_MALFORMED, 2) +
        seen_records("", GBF_FT_LENGTH, 2);
    malformed = seen_records("", GBF_FT_MALFORMED, 3);
    gaps = seen_records("", GBF_FT_SEQ_GAP, -1);
    late = seen_records("", GBF_FT_DEADLINE, -1);
    if (closed_2 != 1) fail($sformatf("control word in a frame: %0d records for slot 2", closed_2));
    if (malformed != 1)
      fail($sformatf("control word in a frame: %0d malformed records for slot 3", malformed));
    if (gaps != 0 || late != 0)
      fail($sformatf("control word in a frame: %0d gap and %0d deadline records", gaps, late));
    if (!slot_verified(4)) fail("control word in a frame: frame 4 not verified");

    // Give the trailer of frame 6 type 3, its other bits as sent. It takes
    // the trailer's place, so slot 6 is malformed and frame 7 is verified.
    clear_plan(32, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = 0;
    clear_monitors();
    start_event();
    $display("[%0t] trailer of type 3: event %0d ID %0d, %0d slots, SKEW %0d", $time, plan_ev,
             plan_evt, plan_slots, plan_skew);
    queue_plan(MAX_SLOTS);
    lost = -1;
    foreach (phy_q[0][i])
      if (phy_q[0][i].role == W_TRAILER && frames[phy_q[0][i].frame].seq == 6) lost = i;
    if (lost < 0) fail("trailer of type 3: no trailer of frame 6 queued");
    else phy_q[0][lost].data[GBF_HDR_TYPE_LSB+:4] = 4'd3;
    wait_tau(event_end());
    stop_event();

    malformed = seen_records("trailer of type 3", GBF_FT_MALFORMED, 6);
    gaps = seen_records("", GBF_FT_SEQ_GAP, -1);
    late = seen_records("", GBF_FT_DEADLINE, -1);
    if (malformed != 1)
      fail($sformatf("trailer of type 3: %0d malformed records for slot 6", malformed));
    if (gaps != 0 || late != 0)
      fail($sformatf("trailer of type 3: %0d gap and %0d deadline records", gaps, late));
    if (!slot_verified(7)) fail("trailer of type 3: frame 7 not verified");
  endtask

  // Fail unless the model gives port 0 these outcomes from a slot on
  task automatic expect_outcomes(input string label, input int slot, input string pattern);
    for (int n = 0; n < pattern.len(); n++) begin
      int want;
      want = (pattern[n] == "v") ? O_VERIFY : O_ERASE;
      if (exp_outcome[0][slot+n] != want)
        fail($sformatf("%s: model gives port 0 slot %0d another outcome", label, slot + n));
    end
  endtask

  // Types other than header and trailer, in the order the tests use them
  function automatic int other_type(input int n);
    return (n % 14 == 0) ? 0 : 2 + n % 14;
  endfunction

  // Control words of another type in every place of an event. Every port
  // is less than SKEW late, so that each header comes before the deadline
  // of the slot ahead of it.
  task automatic test_ctrl_edges();
    int dropped;
    int last;

    // Headers of every type but 1 and 2, frame 0 and the last frame among
    // them on every port, so no port misses the deadline of frame 0
    clear_plan(64, 64);
    last = plan_slots - 1;
    for (int p = 0; p < n_ports; p++) begin
      port_skew[p] = $urandom_range(20, 0);
      for (int n = 0; n < 13; n++) begin
        fault_kind[p][5*n] = K_TYPE;
        ctrl_type[p][5*n]  = other_type(n + p);
      end
      fault_kind[p][last] = K_TYPE;
      ctrl_type[p][last]  = other_type(13 + p);
    end
    run_event("headers of every other type", MAX_SLOTS);
    expect_record("header of another type", GBF_FT_MALFORMED, 0);
    expect_record("header of another type", GBF_FT_MALFORMED, last);
    expect_outcomes("headers of every other type", 0, "ev");
    if (exp_lost_slot != -1 || exp_late[0] != 0)
      fail("headers of every other type: model loses slots to deadlines");

    // Lone words of type 0 before frame 0, before a header, as a pair,
    // after a trailer, in place of a frame before a lost one and before
    // the last frame
    clear_plan(32, 64);
    last = plan_slots - 1;
    for (int p = 0; p < n_ports; p++) begin
      port_skew[p] = $urandom_range(20, 0);
      fault_kind[p][0] = K_LONE;
      ctrl_type[p][0] = 0;
      fault_kind[p][8] = K_LONE;
      ctrl_type[p][8] = other_type(p + 3);
      fault_kind[p][12] = K_PAIR;
      ctrl_type[p][12] = 0;
      fault_kind[p][16] = K_TAIL;
      ctrl_type[p][16] = other_type(p + 5);
      fault_kind[p][20] = K_SOLE;
      ctrl_type[p][20] = 0;
      fault_kind[p][21] = K_DROP;
      fault_kind[p][last] = K_LONE;
      ctrl_type[p][last] = other_type(p + 7);
    end
    dropped = exp_dropped[0];
    run_event("lone words in every place", MAX_SLOTS);
    expect_outcomes("lone word before frame 0", 0, "ev");
    expect_outcomes("lone word before a header", 8, "ev");
    expect_outcomes("pair of lone words", 12, "ev");
    expect_outcomes("lone word after a trailer", 16, "vev");
    expect_outcomes("lone word in place of a frame", 20, "eev");
    expect_outcomes("lone word before the last frame", last, "e");
    expect_record("lone word in place of a frame", GBF_FT_DEADLINE, 20);
    expect_record("lone word in place of a frame", GBF_FT_MALFORMED, 21);
    if (exp_dropped[0] - dropped != 5 || exp_late[0] != 1)
      fail("lone words in every place: model counts differ from the case");
  endtask

  // Control words of another type inside a payload
  task automatic test_ctrl_inner();
    clear_plan(32, 64);
    for (int p = 0; p < n_ports; p++) begin
      port_skew[p] = $urandom_range(20, 0);
      for (int n = 0; n < 7; n++) begin
        fault_kind[p][4*n+3] = K_INNER;
        ctrl_type[p][4*n+3]  = other_type(n + p);
      end
    end
    run_event("control words inside a payload", MAX_SLOTS);
    expect_outcomes("control word inside a payload", 3, "ev");
    expect_record("control word inside a payload", GBF_FT_MALFORMED, 27);
  endtask

  // A lone word left open at the end of an event and between events
  task automatic test_ctrl_carry();
    int dropped;
    int last;
    clear_plan(32, 64);
    last = plan_slots - 1;
    for (int p = 0; p < n_ports; p++) begin
      port_skew[p] = $urandom_range(20, 0);
      fault_kind[p][last] = K_TAIL;
      ctrl_type[p][last] = other_type(p);
    end
    run_event("lone word after the last trailer", MAX_SLOTS);
    check_all_verified("lone word after the last trailer");

    // The lone word after the last trailer is open at the next trigger, so
    // it is dropped and frame 0 is verified
    clear_plan(32, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(20, 0);
    dropped = exp_dropped[0];
    run_event("after a lone word at the end of an event", MAX_SLOTS);
    check_all_verified("after a lone word at the end of an event");
    if (exp_dropped[0] - dropped != 1)
      fail("after a lone word at the end of an event: model counts differ from the case");

    // Lone words between events, then a lone word before frame 0 on port 0,
    // which closes the frame that the first word left open
    lone_between("lone words between events", 1'b0);
    clear_plan(32, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(20, 0);
    fault_kind[0][0] = K_LONE;
    ctrl_type[0][0] = 15;
    dropped = exp_dropped[0];
    run_event("after lone words between events", MAX_SLOTS);
    expect_outcomes("after lone words between events", 0, "vv");
    if (exp_dropped[0] - dropped != 1)
      fail("after lone words between events: model counts differ from the case");
  endtask

  // Send a lone word on every port after the event, alone or with one
  // payload word, which stays open to the next trigger, and check that it
  // changes nothing until then
  task automatic lone_between(input string label, input bit with_payload);
    int t0;
    clear_monitors();
    t0 = tau_now() + 4;
    for (int p = 0; p < n_ports; p++) begin
      if (with_payload) send_lone_payload(plan_ev, p, 0, other_type(p + 9), real'(t0 + 5 * p));
      else send_lone(plan_ev, p, 0, other_type(p + 9), real'(t0 + 5 * p));
      carried_open[p] = 1'b1;
    end
    wait_tau(t0 + 200);
    check_silent(label);
  endtask

  // Check that nothing reached the window, the slot events or the records
  // since the monitors were cleared, and read the counters
  task automatic check_silent(input string label);
    for (int p = 0; p < n_ports; p++) begin
      if (mon_writes[p].size() != 0 || mon_slots[p].size() != 0)
        fail($sformatf(
             "%s: port %0d wrote %0d words and gave %0d slot events",
             label,
             p,
             mon_writes[p].size(),
             mon_slots[p].size()
             ));
    end
    if (mon_recs.size() != 0 || mon_lost.size() != 0)
      fail($sformatf("%s: records or a ports-lost pulse without an event", label));
    check_counters(label);
  endtask

  // Control words of type 2 where a header belongs
  task automatic test_ctrl_trailer();
    clear_plan(32, 64);
    for (int p = 0; p < n_ports; p++) begin
      port_skew[p] = $urandom_range(20, 0);
      fault_kind[p][0] = K_TYPE;
      fault_kind[p][5] = K_TYPE;
      fault_kind[p][10] = K_LONE;
      fault_kind[p][15] = K_TAIL;
      fault_kind[p][20] = K_SOLE;
      fault_kind[p][21] = K_DROP;
      fault_kind[p][26] = K_PAIR;
      ctrl_type[p][0] = GBF_WT_TRAILER;
      ctrl_type[p][5] = GBF_WT_TRAILER;
      ctrl_type[p][10] = GBF_WT_TRAILER;
      ctrl_type[p][15] = GBF_WT_TRAILER;
      ctrl_type[p][20] = GBF_WT_TRAILER;
      ctrl_type[p][26] = GBF_WT_TRAILER;
    end
    run_event("type 2 in place of a header", MAX_SLOTS);
    expect_outcomes("header of type 2", 0, "ev");
    expect_outcomes("header of type 2", 5, "ev");
    expect_outcomes("lone word of type 2", 10, "ev");
    expect_outcomes("lone word of type 2 after a trailer", 15, "vev");
    expect_outcomes("lone word of type 2 in place of a frame", 20, "eev");
    expect_outcomes("pair of lone words from type 2", 26, "ev");
    clear_plan(32, 64);
    run_event("after type 2 words", MAX_SLOTS);
    check_all_verified("after type 2 words");
  endtask

  // Control words of random other types in random places, against the model
  task automatic test_ctrl_random();
    int kinds[5] = '{K_TYPE, K_LONE, K_PAIR, K_TAIL, K_SOLE};
    ready_pct = 60;
    for (int n = 0; n < 5; n++) begin
      int skew;
      int slots;
      slots = $urandom_range(96, 24);
      skew  = $urandom_range(110, 64);
      clear_plan(slots, skew);
      for (int p = 0; p < n_ports; p++) begin
        port_skew[p]  = $urandom_range(skew - 40, 0);
        port_burst[p] = $urandom_range(1, 0);
        // Draw no fault right after a word left open for a whole frame. The
        // specification does not say whether a control word of another type
        // closes the frame that it falls in.
        for (int j = 0; j < slots; j++) begin
          bit open_before;
          open_before = (j > 0) && (fault_kind[p][j-1] == K_TAIL || fault_kind[p][j-1] == K_SOLE);
          if (!open_before && $urandom_range(99, 0) < 10) begin
            fault_kind[p][j] = kinds[$urandom_range(4, 0)];
            ctrl_type[p][j]  = other_type($urandom_range(13, 0));
          end
        end

        // Leave no word open at the end of the event
        if (fault_kind[p][slots-1] == K_TAIL || fault_kind[p][slots-1] == K_SOLE)
          fault_kind[p][slots-1] = K_LONE;

        // Report the draw
        for (int j = 0; j < slots; j++)
        if (fault_kind[p][j] != K_GOOD)
          $display(
              "random %0d: port %0d slot %0d kind %0d type %0d",
              n,
              p,
              j,
              fault_kind[p][j],
              ctrl_type[p][j]
          );
      end
      run_event($sformatf("random %0d", n), MAX_SLOTS);
    end
    ready_pct = 100;
  endtask

  // Send the first frames of port 0 back to back at the link rate, which
  // outruns the core clock, then hold the next frame so that the FIFO reaches
  // 32 words without a write while full. The start and hold were found by a
  // sweep, and a change of the FIFO's synchronizer moves them, so the test
  // fails unless the high-water mark is exactly 32.
  int  burst_frames = 4;
  real burst_start = 13.0;
  real burst_hold = 4.6;

  task automatic fill_fifo();
    real t_next;
    void'($value$plusargs("burst_frames=%d", burst_frames));
    void'($value$plusargs("burst_start=%f", burst_start));
    void'($value$plusargs("burst_hold=%f", burst_hold));
    clear_plan(32, 200);
    fault_kind[0][0] = K_STOP;
    clear_monitors();
    start_event();
    $display(
        "[%0t] FIFO fill: event %0d ID %0d, %0d frames back to back, then a hold of %0.1f clocks",
        $time, plan_ev, plan_evt, burst_frames, burst_hold);
    queue_plan(MAX_SLOTS);
    for (int j = 0; j < plan_slots; j++) begin
      if (j < burst_frames) t_next = burst_start;
      else if (j == burst_frames)
        t_next = burst_start + real'(j) * 130.0 * TLNK / TCORE + burst_hold;
      else t_next = real'(j * 128);
      send_frame(plan_ev, 0, j, plan_evt, K_GOOD, plan_slots, t_next, 1'b1);
    end
    wait_tau(event_end());
    stop_event();
    model_and_check("FIFO fill", 1'b0, 1'b1);
    hwm_max = 0;
    check_counters("FIFO fill");
    $display("FIFO fill: high-water mark %0d words", hwm_max);
    if (hwm_max != FIFO_DEPTH)
      fail($sformatf("FIFO fill: high-water mark %0d, not %0d", hwm_max, FIFO_DEPTH));
  endtask

  // Frames between events are dropped and counted, and change nothing else
  task automatic check_inactive_frames();
    int t0;
    clear_monitors();
    t0 = tau_now() + 4;
    for (int p = 0; p < n_ports; p++) begin
      send_frame(plan_ev, p, 0, plan_evt, K_GOOD, plan_slots, real'(t0 + 3 * p), 1'b1);
      exp_dropped[p]++;
    end
    wait_tau(t0 + 300);
    check_silent("between events");
  endtask

  task automatic test_late();
    int port;
    port = (P > 2) ? 2 : P - 1;
    clear_plan(64, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(10, 0);
    port_skew[port] = 20;
    fault_kind[port][30] = K_DROP;
    run_event("late port", MAX_SLOTS);
    if (exp_outcome[port][30] != O_ERASE || exp_outcome[port][31] != O_ERASE ||
        exp_outcome[port][32] != O_VERIFY)
      fail("late port: model outcome differs from the review case");
  endtask

  // Words and slot events of every port end with the last window read
  task automatic check_quiet_after(input string label, input int t_end);
    for (int p = 0; p < n_ports; p++) begin
      foreach (mon_writes[p][i])
      if (mon_writes[p][i].t > t_end + 2) begin
        fail($sformatf(
             "%s: port %0d wrote index %0d at clock %0d, after the last read at %0d",
             label,
             p,
             mon_writes[p][i].index,
             mon_writes[p][i].t,
             t_end
             ));
        break;
      end
      foreach (mon_slots[p][i])
      if (mon_slots[p][i].t > t_end + 2) begin
        fail($sformatf(
             "%s: port %0d slot event %0d at clock %0d, after the last read at %0d",
             label,
             p,
             mon_slots[p][i].index,
             mon_slots[p][i].t,
             t_end
             ));
        break;
      end
    end
  endtask

  // Frames of one port whose trailer the link side took before and after a moment
  function automatic int trailers_before(input int ev, input int p, input int t);
    int count = 0;
    foreach (frames[i])
    if (frames[i].ev == ev && frames[i].port == p && frames[i].sent_trl &&
                            frames[i].t_trl < real'(t))
      count++;
    return count;
  endfunction

  function automatic int trailers_near(input int ev, input int t, input int lead, input int lag);
    int count = 0;
    foreach (frames[i])
    if (frames[i].ev == ev && frames[i].sent_trl &&
                            frames[i].t_trl >= real'(t - lead) &&
                            frames[i].t_trl <= real'(t + lag))
      count++;
    return count;
  endfunction

  task automatic test_after_reads();
    int t_read;
    int t_abort;
    int old_ev;
    int old_evt;
    int unused;
    int verified;

    // Faults and a stopped port after the last window read
    clear_plan(64, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(16, 0);
    fault_kind[0][44] = K_CRC;
    fault_kind[(P-1)][48] = K_MALFORMED;
    fault_kind[(2%P)][50] = K_STALE;
    fault_kind[(1%P)][58] = K_STOP;
    clear_monitors();
    start_event();
    $display("[%0t] after the last read: event %0d ID %0d", $time, plan_ev, plan_evt);
    queue_plan(MAX_SLOTS);
    wait_tau(40 * 128 + 64 + 70);
    @(posedge clk);
    seq_evt_active <= 1'b0;
    t_read = tau_now() + 1;
    $display("[%0t] last window read at clock %0d", $time, t_read);
    wait_tau(event_end());
    model_and_check("after the last read", 1'b1, 1'b1);
    unused = 0;
    foreach (exp_recs[j]) if (!exp_recs[j].used) unused++;
    if (unused != 0 || lnk_rec_lost != lost_base)
      fail($sformatf(
           "after the last read: %0d records missing, %0d lost", unused, lnk_rec_lost - lost_base));
    check_quiet_after("after the last read", t_read);
    for (int p = 0; p < n_ports; p++) begin
      verified = 0;
      for (int s = 0; s < plan_slots; s++) begin
        if (exp_outcome[p][s] == O_NONE)
          fail($sformatf("after the last read: port %0d slot %0d undecided in the model", p, s));
        if (exp_outcome[p][s] == O_VERIFY) verified++;
      end
      if (verified <= mon_slots[p].size())
        fail($sformatf("after the last read: port %0d has no verified slot after the read", p));
    end
    check_counters("after the last read");

    // A late copy before the next trigger
    check_inactive_frames();

    // Frames of the old event open at the next trigger and after it
    old_ev  = plan_ev;
    old_evt = plan_evt;
    clear_plan(64, 250);
    for (int p = 0; p < n_ports; p++) port_skew[p] = 200;
    clear_monitors();
    for (int p = 0; p < n_ports; p++) begin
      send_frame(old_ev, p, 63, old_evt, K_GOOD, plan_slots, -1.0e6, 1'b1);
      exp_dropped[p]++;
    end
    repeat (60) @(posedge clk);
    start_event();
    $display("[%0t] old frames after the trigger: event %0d ID %0d, old ID %0d", $time, plan_ev,
             plan_evt, old_evt);
    for (int p = 0; p < n_ports; p++) begin
      send_frame(old_ev, p, 20, old_evt, K_GOOD, plan_slots, -1.0e6, 1'b1);
      exp_dropped[p]++;
    end
    queue_plan(MAX_SLOTS);
    wait_tau(event_end());
    stop_event();
    model_and_check("old frames after the trigger", 1'b0, 1'b1);
    check_all_verified("old frames after the trigger");
    check_counters("old frames after the trigger");

    // An aborted event ends the frame handling at once
    clear_plan(64, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(16, 0);
    clear_monitors();
    start_event();
    $display("[%0t] aborted: event %0d ID %0d", $time, plan_ev, plan_evt);
    queue_plan(MAX_SLOTS);
    wait_tau(40 * 128 + 80);
    @(posedge clk);
    seq_evt_active <= 1'b0;
    seq_evt_abort  <= 1'b1;
    t_abort = tau_now() + 1;
    @(posedge clk);
    seq_evt_abort <= 1'b0;
    wait_tau(event_end());
    if (trailers_near(plan_ev, t_abort, 40, 4) != 0)
      fail("aborted: ambiguous stimulus, a trailer near the abort");
    model_and_check("aborted", 1'b1, 1'b0);
    check_quiet_after("aborted", t_abort);
    if (mon_recs.size() != 0 || mon_lost.size() != 0)
      fail($sformatf(
           "aborted: %0d records and %0d ports-lost pulses", mon_recs.size(), mon_lost.size()));
    for (int p = 0; p < n_ports; p++) begin
      int kept;
      kept = trailers_before(plan_ev, p, t_abort);
      if (mon_slots[p].size() != kept)
        fail($sformatf(
             "aborted: port %0d gave %0d slot events, %0d frames came before the abort",
             p,
             mon_slots[p].size(),
             kept
             ));
      exp_good[p] -= plan_slots - kept;
      exp_dropped[p] += plan_slots - kept;
    end
    check_counters("aborted");
  endtask

  task automatic test_random();
    int events;
    events = 3;
    ready_pct = 60;
    for (int n = 0; n < events; n++) begin
      int skew;
      int slots;
      slots = $urandom_range(128, 32);
      if ($urandom_range(1, 0) == 1) begin
        skew = 200;
        clear_plan(slots, skew);
        for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(30, 0);
      end else begin
        skew = $urandom_range(110, 64);
        clear_plan(slots, skew);
        for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(skew - 40, 0);
      end
      for (int p = 0; p < n_ports; p++) begin
        port_burst[p] = $urandom_range(1, 0);
        for (int j = 0; j < slots; j++) begin
          if ($urandom_range(99, 0) < 6) fault_kind[p][j] = $urandom_range(K_SHORT_CRC, K_CRC);
        end
      end
      run_event($sformatf("random %0d", n), MAX_SLOTS);
    end
    ready_pct = 100;
  endtask

  // Link reset releases, each followed by a header in the first lnk_clk cycle
  localparam integer PHASE_BINS = 8;
  localparam integer RELEASE_STEP = 3;

  task automatic test_rst_release();
    int events;
    int releases;
    int lost;
    int bin_count[PHASE_BINS];
    int bin_lost[PHASE_BINS];
    int release_slot[$];
    real release_phase[$];

    events = 8;
    void'($value$plusargs("release_events=%d", events));
    releases = 0;
    lost = 0;
    for (int b = 0; b < PHASE_BINS; b++) begin
      bin_count[b] = 0;
      bin_lost[b]  = 0;
    end

    for (int n = 0; n < events; n++) begin
      int skew_first;
      string label;

      // Shift the headers by whole core clocks to move the phase
      label = $sformatf("release event %0d", n);
      skew_first = $urandom_range(15, 0);
      clear_plan(64, 64);
      for (int p = 0; p < n_ports; p++) port_skew[p] = (p == 0) ? skew_first : 20 + 6 * p;
      release_slot.delete();
      release_phase.delete();
      clear_monitors();
      start_event();
      $display("[%0t] %s: event %0d, port 0 headers %0d clocks into their slots", $time, label,
               plan_ev, skew_first);
      queue_plan(MAX_SLOTS);

      // Cut a frame and release the link for the header of the next slot but one
      for (int j = RELEASE_STEP; j < plan_slots; j += RELEASE_STEP) begin
        realtime t_rise;
        wait_tau((j - 1) * 128 + 60 + skew_first);
        link_reset_window(j, skew_first);
        t_rise = $realtime;
        @(posedge clk);
        release_slot.push_back(j);
        release_phase.push_back($realtime - t_rise);
      end
      wait_tau(event_end());
      stop_event();
      model_and_check(label, 1'b0, 1'b1);
      check_counters(label);

      // Judge each frame that followed a release
      foreach (release_slot[i]) begin
        int j;
        int bin;
        bit verified;
        j   = release_slot[i];
        bin = int'($floor(release_phase[i] / TCORE * PHASE_BINS));
        if (bin >= PHASE_BINS) bin = PHASE_BINS - 1;
        if (exp_outcome[0][j] != O_VERIFY)
          fail($sformatf("%s: model does not verify slot %0d after the release", label, j));
        verified = (mon_slots[0].size() > j) && (mon_slots[0][j].index == j) &&
            !mon_slots[0][j].erase;
        releases++;
        bin_count[bin]++;
        if (!verified) begin
          lost++;
          bin_lost[bin]++;
          fail($sformatf(
               "%s: frame of slot %0d after a release %0.3f ns before a clk edge not received good",
               label,
               j,
               release_phase[i]
               ));
        end
      end
      $display("[%0t] %s: %0d releases so far, %0d frames lost", $time, label, releases, lost);
    end

    // Every eighth of the clk period must have been met
    for (int b = 0; b < PHASE_BINS; b++) begin
      $display("release phase %0.3f to %0.3f ns: %0d releases, %0d frames lost",
               TCORE * b / PHASE_BINS, TCORE * (b + 1) / PHASE_BINS, bin_count[b], bin_lost[b]);
      if (bin_count[b] == 0) fail($sformatf("no release in phase bin %0d", b));
    end
    $display("FIGURE lnk_release_frames_lost %0d of %0d", lost, releases);
  endtask

  // Link clock edges. A word planned for an edge is due half a link clock
  // before that edge samples it, so it leaves on exactly that edge.
  realtime lnk_edge_time;
  realtime edge_base = 0.0;

  always @(posedge lnk_clk) lnk_edge_time <= $realtime;

  function automatic real edge_tau(input int n);
    return tau_at(edge_base + real'(n + 1) * TLNK);
  endfunction

  function automatic real edge_due(input int n);
    return edge_tau(n) - 0.5 * TLNK / TCORE;
  endfunction

  // First edge from 2 on that samples at or after a moment
  function automatic int edge_at_or_after(input real t);
    int n;
    n = int'($floor((t_e0 + t * TCORE - edge_base) / TLNK)) - 1;
    if (n < 2) n = 2;
    while (edge_tau(n) < t) n++;
    while (n > 2 && edge_tau(n - 1) >= t) n--;
    return n;
  endfunction

  // Words in the gap before a frame, one character per link clock: L a lone
  // control word of another type, P a payload word and I an idle clock. F
  // fills the gap with lone words. A pattern ends on the edge before the
  // header, or with gap_right clear starts on the edge after the trailer.
  string gap_items[P][MAX_SLOTS];
  bit gap_right[P][MAX_SLOTS];

  // The core takes one entry per clock, and the 128 payload words of each
  // frame period use every clock, so an extra entry stays in the FIFO until
  // the port pauses. A burst frame fills about 14 of the 32 words, which
  // leaves 18. The budget keeps two of them for the phase of the clocks.
  int entry_budget = 16;
  int gap_entries[P];
  int gap_frames[P];
  int gap_count[P];
  int gap_skipped[P];
  int gap_rooms[8];
  int lone_serial = 0;

  task automatic clear_gaps();
    for (int p = 0; p < n_ports; p++) begin
      gap_entries[p] = 0;
      gap_frames[p]  = 0;
      gap_count[p]   = 0;
      gap_skipped[p] = 0;
      for (int j = 0; j < MAX_SLOTS; j++) begin
        gap_items[p][j] = "";
        gap_right[p][j] = 1'b1;
      end
    end
  endtask

  function automatic void set_gap(input int p, input int j, input string items, input bit right);
    if (j < 0 || j >= plan_slots) return;
    gap_items[p][j] = items;
    gap_right[p][j] = right;
  endfunction

  // FIFO entries of a pattern. A frame of no payload words crosses as one
  // entry and a frame with payload as its payload words. Loose payload words
  // are dropped on the link side, and are counted anyway.
  function automatic int pattern_entries(input string items);
    bit open;
    int held;
    int entries;
    open = 1'b0;
    held = 0;
    entries = 0;
    for (int i = 0; i < items.len(); i++) begin
      if (items[i] == "L") begin
        if (open) entries += (held == 0) ? 1 : held;
        open = !open;
        held = 0;
      end else if (items[i] == "P") begin
        if (open) held++;
        else entries++;
      end
    end
    if (open) entries += (held == 0) ? 1 : held;
    return entries;
  endfunction

  // Malformed frames that a pattern opens
  function automatic int pattern_frames(input string items);
    bit open;
    int opened;
    open   = 1'b0;
    opened = 0;
    for (int i = 0; i < items.len(); i++) begin
      if (items[i] == "L") begin
        if (!open) opened++;
        open = !open;
      end
    end
    return opened;
  endfunction

  // Queue the words of the gap before frame j, on the edges from first up
  // to the header's edge
  task automatic queue_gap(input int p, input int j, input int first, input int head);
    string items;
    int room;
    int start;
    int run;
    int entries;
    room  = head - first;
    items = gap_items[p][j];
    if (items == "" || room <= 0) return;
    if (items == "F") begin
      items = "";
      for (int i = 0; i < room; i++) items = {items, "L"};
    end
    if (items.len() > room) begin
      if (gap_right[p][j]) items = items.substr(items.len() - room, items.len() - 1);
      else items = items.substr(0, room - 1);
    end

    // Keep the entries of the event within the budget
    entries = pattern_entries(items);
    if (gap_entries[p] + entries > entry_budget) begin
      gap_skipped[p]++;
      return;
    end
    gap_entries[p] += entries;
    gap_frames[p] += pattern_frames(items);
    gap_count[p]++;

    start = gap_right[p][j] ? head - items.len() : first;
    run   = -1;
    for (int i = 0; i < items.len(); i++) begin
      if (items[i] == "L") begin
        send_lone(plan_ev, p, j, other_type(lone_serial), edge_due(start + i));
        frames[frames.size()-1].t_plan = edge_tau(start + i);
        lone_serial++;
        run = -1;
      end else if (items[i] == "P") begin
        if (run < 0) begin
          run = start_loose(plan_ev, p, j);
          frames[run].t_plan = edge_tau(start + i);
        end
        send_loose(run, edge_due(start + i));
      end else begin
        run = -1;
      end
    end
  endtask

  // Queue every frame of the plan as a burst on its own edge, with the gap
  // patterns between the frames
  task automatic queue_rate_plan();
    edge_base = lnk_edge_time;
    for (int p = 0; p < n_ports; p++) begin
      int first;
      int head;
      first = 2;
      for (int j = 0; j < plan_slots; j++) begin
        head = edge_at_or_after(real'(j * 128 + port_skew[p]));
        if (head < first) head = first;
        if (j > 0 && head - first < 8) gap_rooms[head-first]++;
        queue_gap(p, j, first, head);
        send_frame(plan_ev, p, j, plan_evt, K_GOOD, plan_slots, edge_due(head), 1'b1);
        frames[frames.size()-1].t_plan = edge_tau(head);
        first = head + 130;
      end
    end
  endtask

  // Fail unless every planned word left on its edge and the model loses no
  // frame to a length, gap or deadline verdict
  task automatic check_rate_event(input string label);
    foreach (frames[i]) begin
      if (frames[i].ev != plan_ev || frames[i].t_plan == 0.0) continue;
      if (!frames[i].sent_hdr || frames[i].t_hdr > frames[i].t_plan + 0.01 ||
          frames[i].t_hdr < frames[i].t_plan - 0.01) begin
        fail($sformatf(
             "%s: stimulus, port %0d word before slot %0d left at %0.2f, planned at %0.2f",
             label,
             frames[i].port,
             frames[i].seq,
             frames[i].t_hdr,
             frames[i].t_plan
             ));
        break;
      end
    end
    foreach (exp_recs[i]) begin
      if (exp_recs[i].rtype != GBF_FT_MALFORMED) begin
        fail($sformatf(
             "%s: model gives record %02h for port %0d slot %0d",
             label,
             exp_recs[i].rtype,
             exp_recs[i].index,
             exp_recs[i].detail
             ));
        break;
      end
    end
    for (int p = 0; p < n_ports; p++) begin
      int verified;
      int erased;
      verified = 0;
      erased   = 0;
      for (int s = 0; s < plan_slots; s++) begin
        if (exp_outcome[p][s] == O_VERIFY) verified++;
        if (exp_outcome[p][s] == O_ERASE) erased++;
      end
      $display(
          "[%0t] %s: port %0d %0d patterns (%0d left out), %0d lone frames, %0d entries, %0d slots verified and %0d erased",
          $time, label, p, gap_count[p], gap_skipped[p], gap_frames[p], gap_entries[p], verified,
          erased);
      if (verified + erased != plan_slots)
        fail($sformatf("%s: model leaves port %0d slots undecided", label, p));
      if (erased > gap_frames[p])
        fail($sformatf(
             "%s: model erases %0d slots of port %0d for %0d lone frames",
             label,
             erased,
             p,
             gap_frames[p]
             ));
    end
  endtask

  // Lone control words of other types in the spare link clocks of an event
  // whose frames are sent in bursts. A frame period of 128 clocks is 136
  // link clocks, so a burst of 130 words leaves gaps of 5 or 6.
  task automatic test_ctrl_rate();
    string catalog[$];
    catalog = '{
        "L",
        "LL",
        "LLL",
        "LLLL",
        "LLLLL",
        "F",
        "LI",
        "LII",
        "LIL",
        "LIIL",
        "LILIL",
        "LIILIL",
        "LP",
        "LPP",
        "LPPP",
        "LPI",
        "LIP",
        "LPL",
        "LLP",
        "LPLP"
    };
    void'($value$plusargs("entry_budget=%d", entry_budget));
    hwm_max = 0;
    for (int i = 0; i < 8; i++) gap_rooms[i] = 0;
    for (int plan = 0; plan < 5; plan++) begin
      string label;
      clear_plan(487, 64);
      clear_gaps();
      for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(20, 8);

      // Place the patterns of this event
      case (plan)
        0: label = "whole gaps of lone words";
        1: label = "runs of lone words";
        2: label = "lone words between idle clocks";
        3: label = "lone words and payload words";
        default: label = "random patterns";
      endcase
      for (int p = 0; p < n_ports; p++) begin
        case (plan)
          0: begin
            for (int n = 0; n < 5; n++) set_gap(p, 1 + 97 * p + n, "F", 1'b1);
            set_gap(p, 6 + 97 * p, "L", 1'b1);
          end
          1: begin
            set_gap(p, 0, "L", 1'b1);
            set_gap(p, 48 + 7 * p, "LL", 1'b1);
            set_gap(p, 96 + 7 * p, "LLL", 1'b1);
            set_gap(p, 144 + 7 * p, "LLLL", 1'b1);
            set_gap(p, 192 + 7 * p, "LLLLL", 1'b1);
            set_gap(p, 240 + 7 * p, "F", 1'b1);
            set_gap(p, 288 + 7 * p, "L", 1'b0);
            set_gap(p, 336 + 7 * p, "LL", 1'b0);
            set_gap(p, plan_slots - 1, "LLL", 1'b1);
          end
          2: begin
            string items[13];
            bit right[13];
            items = '{
                "LIL",
                "LIIL",
                "LILIL",
                "LIILIL",
                "L",
                "LI",
                "LII",
                "LIL",
                "LIIL",
                "LIILI",
                "LILIL",
                "LLI",
                "LIIIL"
            };
            right = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1};
            for (int n = 0; n < 13; n++) set_gap(p, 5 + 36 * n + 3 * p, items[n], right[n]);
          end
          3: begin
            string items[9];
            bit right[9];
            items = '{"LP", "LPP", "LPPPP", "LP", "LPI", "LLP", "LPL", "LPLP", "LLP"};
            right = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0};
            for (int n = 0; n < 9; n++) set_gap(p, 10 + 50 * n + 5 * p, items[n], right[n]);
          end
          default: begin
            for (int j = 0; j < plan_slots; j++)
            if ($urandom_range(99, 0) < 2)
              set_gap(p, j, catalog[$urandom_range(catalog.size()-1, 0)], 1'($urandom));
          end
        endcase
      end

      // Run the event and compare it with the model
      clear_monitors();
      start_event();
      $display("[%0t] %s: event %0d ID %0d, %0d slots, SKEW %0d", $time, label, plan_ev, plan_evt,
               plan_slots, plan_skew);
      queue_rate_plan();
      wait_tau(event_end());
      stop_event();
      model_and_check(label, 1'b0, 1'b1);
      check_counters(label);
      check_rate_event(label);
    end
    $display("lone words at rate: %0d gaps of 5 link clocks and %0d of 6 between bursts",
             gap_rooms[5], gap_rooms[6]);
    $display("FIGURE lnk_fifo_hwm_lone %0d words", hwm_max);
  endtask

  // A lone word and one payload word, then silence until after the next
  // trigger. The frame is open at the trigger, so it is dropped and counted,
  // and frame 0 of the next event is verified.
  int dropped_before[P];

  task automatic test_ctrl_open();
    // Right after the last trailer of an event
    clear_plan(32, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(20, 0);
    clear_monitors();
    start_event();
    $display("[%0t] lone and payload word after the last trailer: event %0d ID %0d", $time,
             plan_ev, plan_evt);
    queue_plan(MAX_SLOTS);
    for (int p = 0; p < n_ports; p++)
      send_lone_payload(plan_ev, p, plan_slots - 1, other_type(p + 4), 0.0);
    wait_tau(event_end());
    stop_event();
    model_and_check("lone and payload word after the last trailer", 1'b0, 1'b1);
    check_counters("lone and payload word after the last trailer");
    check_all_verified("lone and payload word after the last trailer");
    for (int p = 0; p < n_ports; p++)
      if (!carried_open[p])
        fail($sformatf("lone and payload word after the last trailer: model closes port %0d", p));
    open_at_trigger("after a lone and payload word at the end of an event");

    // Between events
    lone_between("lone and payload word between events", 1'b1);
    open_at_trigger("after a lone and payload word between events");
  endtask

  // Run a clean event after every port left a frame open
  task automatic open_at_trigger(input string label);
    for (int p = 0; p < n_ports; p++) dropped_before[p] = exp_dropped[p];
    clear_plan(32, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(20, 0);
    run_event(label, MAX_SLOTS);
    check_all_verified(label);
    for (int p = 0; p < n_ports; p++)
      if (exp_dropped[p] - dropped_before[p] != 1)
        fail($sformatf(
             "%s: model drops %0d frames of port %0d", label, exp_dropped[p] - dropped_before[p], p
             ));
  endtask

  // A lone word in the link clock after the trailer that fills the FIFO of
  // port 0 to its 32 words, alone and with one payload word after it. The
  // frames after it come 32 clocks late, so that the FIFO drains first.
  int full_at = -1;
  realtime full_start;

  // Run an event that fills the FIFO of port 0 to its end and check it
  // The dropped count of port 0 is taken before the model adds the event.
  task automatic finish_full_event(input string label, output int dropped);
    full_at = -1;
    fork
      while (full_at < 0 && tau_now() < event_end()) begin
        @(posedge clk);
        if (reg_link_sel == 4'd0 && lnk_stat_hwm == 16'(FIFO_DEPTH)) full_at = tau_now();
      end
    join_none

    wait_tau(event_end());
    stop_event();
    dropped = exp_dropped[0];
    model_and_check(label, 1'b0, 1'b1);
    hwm_max = 0;
    check_counters(label);
  endtask

  // Start a FIFO fill event of port 0 with its frames stopped from stop_slot.
  // Every fill after the first starts on the phase of the two clocks of the
  // first, which repeats every 2942 core clocks, because the fill to exactly
  // 32 words holds for that phase only.
  task automatic start_full_event(input int index, input int stop_slot);
    if (index > 0) begin
      reset_both();
      clear_counts();
    end
    clear_plan(32, 200);
    fault_kind[0][stop_slot] = K_STOP;
    clear_monitors();
    reg_link_sel <= 4'd0;
    if (index == 0) begin
      start_event();
      full_start = t_e0;
    end else begin
      do @(posedge clk); while (int'(($realtime - full_start) / TCORE) % 2942 != 0);
      start_event_now();
    end
  endtask

  task automatic test_ctrl_full();
    for (int variant = 0; variant < 2; variant++) begin
      string label;
      int lone;
      int dropped;
      label = (variant == 0) ? "lone word at a full FIFO" : "lone and payload word at a full FIFO";
      start_full_event(variant, 0);
      $display("[%0t] %s: event %0d ID %0d, %0d frames back to back, then a hold of %0.1f clocks",
               $time, label, plan_ev, plan_evt, burst_frames, burst_hold);
      queue_plan(MAX_SLOTS);
      lone = -1;
      for (int j = 0; j < plan_slots; j++) begin
        real t_next;
        if (j < burst_frames) t_next = burst_start;
        else if (j == burst_frames)
          t_next = burst_start + real'(j) * 130.0 * TLNK / TCORE + burst_hold;
        else t_next = real'(j * 128 + 32);
        send_frame(plan_ev, 0, j, plan_evt, K_GOOD, plan_slots, t_next, 1'b1);
        if (j == burst_frames) begin
          lone = frames.size();
          if (variant == 0) send_lone(plan_ev, 0, j, other_type(6), t_next);
          else send_lone_payload(plan_ev, 0, j, other_type(7), t_next);
        end
      end

      finish_full_event(label, dropped);
      $display("[%0t] %s: lone word sampled at clock %0.1f, high-water mark %0d from clock %0d",
               $time, label, frames[lone].t_hdr, hwm_max, full_at);
      if (hwm_max != FIFO_DEPTH)
        fail($sformatf("%s: high-water mark %0d, not %0d", label, hwm_max, FIFO_DEPTH));
      expect_outcomes(label, burst_frames + 1, "ev");
      expect_record(label, GBF_FT_MALFORMED, burst_frames + 1);
      if (exp_dropped[0] - dropped != 1)
        fail($sformatf("%s: model counts differ from the case", label));
    end
  endtask

  // A lone word of another type on every port while the core is in reset.
  // The reset is held for about ten times LONE_WAIT link clocks, so that the
  // lone first entry meets the closed FIFO more than once. The link side
  // drops every word while rst_n is low, so the next event must verify every
  // slot with no record. Only the count variant compares LINK_DROPPED, and
  // it expects no count for the word.
  task automatic test_reset_lone(input bit check_dropped);
    int t_lone;

    // Clean event before the reset
    clear_plan(32, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(20, 0);
    run_event("before the core reset", MAX_SLOTS);
    check_all_verified("before the core reset");

    // Core reset with a lone word on every port
    @(posedge clk);
    rst_n = 1'b0;
    clear_counts();
    clear_monitors();
    t_lone = tau_now() + 4;
    $display("[%0t] core reset, lone words from clock %0d", $time, t_lone);
    for (int p = 0; p < n_ports; p++)
      send_lone(plan_ev, p, 0, other_type(p + 5), real'(t_lone + 3 * p));
    wait_tau(t_lone + 3 * n_ports + 80);
    @(posedge clk);
    rst_n <= 1'b1;
    $display("[%0t] core reset released", $time);
    repeat (200) @(posedge clk);
    for (int p = 0; p < n_ports; p++)
      if (mon_writes[p].size() != 0 || mon_slots[p].size() != 0)
        fail($sformatf("lone word in core reset: port %0d output before the next event", p));
    if (mon_recs.size() != 0 || mon_lost.size() != 0)
      fail("lone word in core reset: records or a ports-lost pulse before the next event");

    // Next event, every frame good
    clear_plan(32, 64);
    for (int p = 0; p < n_ports; p++) port_skew[p] = $urandom_range(20, 0);
    clear_monitors();
    start_event();
    $display("[%0t] after a lone word in core reset: event %0d ID %0d", $time, plan_ev, plan_evt);
    queue_plan(MAX_SLOTS);
    wait_tau(event_end());
    stop_event();
    model_and_check("after a lone word in core reset", 1'b0, 1'b1);
    check_all_verified("after a lone word in core reset");
    if (check_dropped) begin
      check_counters("after a lone word in core reset");
      return;
    end

    // Compare every counter but LINK_DROPPED
    for (int p = 0; p < n_ports; p++) begin
      @(posedge clk);
      reg_link_sel <= 4'(p);
      repeat (3) @(posedge clk);
      $display(
          "[%0t] after a lone word in core reset: port %0d good %0d erased %0d dropped %0d late %0d",
          $time, p, lnk_stat_good, lnk_stat_erased, lnk_stat_dropped, lnk_stat_late);
      if (lnk_stat_good != 16'(exp_good[p]) || lnk_stat_erased != 16'(exp_erased[p]) ||
          lnk_stat_late != 16'(exp_late[p]))
        fail($sformatf(
             "after a lone word in core reset: port %0d counters good %0d erased %0d late %0d, model %0d %0d %0d",
             p,
             lnk_stat_good,
             lnk_stat_erased,
             lnk_stat_late,
             exp_good[p],
             exp_erased[p],
             exp_late[p]
             ));
    end
    @(posedge clk);
    reg_link_sel <= 4'd15;
  endtask

  // Queue idle link clocks on a port
  task automatic send_idle(input int p, input int count, input real t_start);
    for (int n = 0; n < count; n++) phy_q[p].push_back('{1'b0, 112'd0, t_start, -1, W_IDLE, n});
  endtask

  // Hold back the words of a frame from payload word split on, with its
  // trailer, until a later time
  task automatic hold_rest(input int p, input int fi, input int split, input real t_rest);
    foreach (phy_q[p][i])
      if (phy_q[p][i].frame == fi &&
        ((phy_q[p][i].role == W_PAYLOAD && phy_q[p][i].k >= split) ||
                              phy_q[p][i].role == W_TRAILER))
        phy_q[p][i].not_before = t_rest;
  endtask

  // Start fast link cycles when the word this far behind the last one queued
  // on port 0 is driven
  task automatic fast_after(input int words, input int cycles);
    fast_word  = phy_sent[0] + phy_q[0].size() + words;
    fast_run   = cycles;
    fast_armed = 1'b1;
  endtask

  // First entries that meet a full FIFO on port 0. In cases a and b the
  // trailer of frame burst_frames fills the FIFO as in the FIFO fill test,
  // and in case c frame 0 fills it. From word fast_at after that trailer, or
  // from the header of frame 0, the link clock runs at 32 times its nominal
  // rate, so the core takes no entry before the next first entry is tried.
  // The rate and fast_at were set with a probe on the FIFO's full flag, and a
  // change of the receiver pipeline or of the FIFO synchronizers moves them.
  // With +room=N, N core clocks of idle link cycles come before the first
  // entry as a control, and the model expects the same outcomes. Each frame
  // marked fifo_lost sends 16 payload words within a core clock into a FIFO
  // that is a few words from full, so it loses words at any phase.
  localparam integer FAST_WORDS = 16;

  task automatic test_first_full();
    string cases;
    int room;
    int room_cycles;
    int fast_at;
    cases = "abc";
    room = 0;
    fast_at = 1;
    void'($value$plusargs("cases=%s", cases));
    void'($value$plusargs("room=%d", room));
    void'($value$plusargs("fast_at=%d", fast_at));
    void'($value$plusargs("fast_half=%f", fast_half));
    room_cycles = int'($ceil(real'(room) * TCORE / (2.0 * fast_half)));
    for (int n = 0; n < cases.len(); n++) begin
      string label;
      int subject;
      int opener;
      int dropped;
      case (cases[n])
        "a": label = "first entry with payload at a full FIFO";
        "b": label = "lone first entry at a full FIFO twice";
        default: label = "close and first entry at a full FIFO";
      endcase
      start_full_event(n, 0);

      // Pace the other ports, so that the fast cycles find at most a word or
      // two due on each of them
      for (int p = 1; p < n_ports; p++) port_burst[p] = 1'b0;
      $display("[%0t] %s: event %0d ID %0d, room %0d, fast from word %0d", $time, label, plan_ev,
               plan_evt, room, fast_at);
      queue_plan(MAX_SLOTS);

      subject = -1;
      opener  = -1;
      if (cases[n] == "c") begin
        // Frame 0 on fast link cycles fills the FIFO, and its close and the
        // first entry of frame 1 come while it is full
        fast_after(1, 130 + room_cycles + FAST_WORDS + 8);
        send_frame(plan_ev, 0, 0, plan_evt, K_GOOD, plan_slots, burst_start, 1'b1);
        frames[frames.size()-1].fifo_lost = 1'b1;
        send_idle(0, room_cycles, burst_start);
        send_frame(plan_ev, 0, 1, plan_evt, K_GOOD, plan_slots, burst_start, 1'b1);
        subject = frames.size() - 1;
        frames[subject].fifo_lost = 1'b1;
        hold_rest(0, subject, FAST_WORDS, 80.0);
        for (int j = 2; j < plan_slots; j++)
        send_frame(plan_ev, 0, j, plan_evt, K_GOOD, plan_slots, real'(j * 128 + 32), 1'b1);
      end else begin
        for (int j = 0; j <= burst_frames; j++) begin
          real t_next;
          t_next = (j < burst_frames) ? burst_start :
              burst_start + real'(j) * 130.0 * TLNK / TCORE + burst_hold;
          send_frame(plan_ev, 0, j, plan_evt, K_GOOD, plan_slots, t_next, 1'b1);
        end
        fast_after(fast_at, room_cycles + 10 + FAST_WORDS + 8);
        send_idle(0, room_cycles, 0.0);
        if (cases[n] == "a") begin
          // Header and payload words of the next frame right after the
          // trailer, the rest once the FIFO has drained
          send_frame(plan_ev, 0, burst_frames + 1, plan_evt, K_GOOD, plan_slots, 0.0, 1'b1);
          subject = frames.size() - 1;
          frames[subject].fifo_lost = 1'b1;
          hold_rest(0, subject, FAST_WORDS, real'((burst_frames + 1) * 128 + 40));
        end else begin
          // A lone word after the trailer, nine idle link clocks, so that its
          // first entry goes alone, and payload words of the frame it opened
          send_lone(plan_ev, 0, burst_frames + 1, other_type(8), 0.0);
          opener = frames.size() - 1;
          frames[opener].fifo_lost = 1'b1;
          send_idle(0, 9, 0.0);
          begin
            int run;
            run = start_loose(plan_ev, 0, burst_frames + 1);
            for (int k = 0; k < FAST_WORDS; k++) send_loose(run, 0.0);
          end
          send_frame(plan_ev, 0, burst_frames + 1, plan_evt, K_GOOD, plan_slots,
                     real'((burst_frames + 1) * 128 + 32), 1'b1);
          subject = frames.size() - 1;
        end
        for (int j = burst_frames + 2; j < plan_slots; j++)
        send_frame(plan_ev, 0, j, plan_evt, K_GOOD, plan_slots, real'(j * 128 + 32), 1'b1);
      end

      finish_full_event(label, dropped);
      $display("[%0t] %s: high-water mark %0d from clock %0d, frame %0d header at clock %0.2f",
               $time, label, hwm_max, full_at, frames[subject].seq, frames[subject].t_hdr);
      if (opener >= 0)
        $display("[%0t] %s: lone word at clock %0.2f", $time, label, frames[opener].t_hdr);
      if (hwm_max != FIFO_DEPTH)
        fail($sformatf("%s: high-water mark %0d, not %0d", label, hwm_max, FIFO_DEPTH));

      // Outcomes of the specification, as the model gives them
      case (cases[n])
        "a": begin
          expect_outcomes(label, burst_frames, "vev");
          expect_record(label, GBF_FT_LENGTH, burst_frames + 1);
        end
        "b": begin
          expect_outcomes(label, burst_frames, "vev");
          expect_record(label, GBF_FT_MALFORMED, burst_frames + 1);
          if (exp_dropped[0] - dropped != 1)
            fail($sformatf("%s: model counts differ from the case", label));
        end
        default: begin
          expect_outcomes(label, 0, "eev");
          expect_record(label, GBF_FT_LENGTH, 0);
          expect_record(label, GBF_FT_LENGTH, 1);
        end
      endcase
      if (exp_late[0] != 0) fail($sformatf("%s: model erases slots at their deadlines", label));
    end
  endtask

  // Close entries of port 0 as the FIFO sees them. A close is tried in the
  // link clock after its closing word leaves stage 2, and each record notes
  // whether the FIFO was full then, for how many link clocks it stayed full,
  // and how many entries were refused since the close before.
  typedef struct {
    real t;
    bit  full;
    int  held;
    int  refused;
  } close_probe_t;

  close_probe_t close_probes[$];
  bit probe_close_due;
  int probe_held_at = -1;
  int probe_refused;

  function automatic void probe_entry(input bit full, input bit refused, input bit close);
    if (probe_held_at >= 0 && probe_held_at < close_probes.size()) begin
      if (full) close_probes[probe_held_at].held++;
      else probe_held_at = -1;
    end
    if (probe_close_due) begin
      close_probes.push_back('{tau_at($realtime), full, 0, probe_refused});
      probe_refused = 0;
      probe_held_at = full ? close_probes.size() - 1 : -1;
    end
    if (refused) probe_refused++;
    probe_close_due = close;
  endfunction

  always @(posedge lnk_clk)
    probe_entry(
        dut.g_port[0].lnk_data_full,
        dut.g_port[0].u_rx.lnk_push_s3 && !dut.g_port[0].lnk_data_push,
        dut.g_port[0].u_rx.lnk_close);

  // Print the probe of the first close after a frame's header, and fail
  // unless it found the FIFO full for at least min_held link clocks and,
  // with alone, no entry of the frame was refused before it
  task automatic check_close_probe(input string label, input int fi, input int min_held,
                                   input bit alone);
    int found;
    string state;
    found = -1;
    foreach (close_probes[i]) if (found < 0 && close_probes[i].t > frames[fi].t_hdr) found = i;
    if (found < 0) begin
      fail($sformatf("%s: no close of frame %0d reached the FIFO", label, frames[fi].seq));
      return;
    end
    state = close_probes[found].full ? "full" : "not full";
    $display(
        "[%0t] %s: close of frame %0d tried at clock %0.2f with the FIFO %s, full for %0d more link clocks, %0d entries refused before it",
        $time, label, frames[fi].seq, close_probes[found].t, state, close_probes[found].held,
        close_probes[found].refused);
    if (!close_probes[found].full)
      fail($sformatf("%s: close of frame %0d found room in the FIFO", label, frames[fi].seq));
    else if (close_probes[found].held < min_held)
      fail($sformatf(
           "%s: FIFO full for %0d link clocks after the close, not %0d",
           label,
           close_probes[found].held,
           min_held
           ));
    if (alone && close_probes[found].refused != 0)
      fail($sformatf(
           "%s: %0d entries of frame %0d refused before its close",
           label,
           close_probes[found].refused,
           frames[fi].seq
           ));
  endtask

  // Close entries that meet a full FIFO on port 0, each case in an event of
  // its own after a reset, on the phase of the clocks of the FIFO fill test.
  // Frame 2 is the subject. From the clock after its header, or after its
  // payload word close_from in case h, the link clock runs at 32 times its
  // nominal rate, so the FIFO fills and its close finds no room. The frames
  // after it come late enough for the FIFO to drain.
  //   a, b  trailer at a full FIFO, frame 3 sent or missing
  //   c, d  as a and b, with the link clock at 128 times its rate for a
  //         while after the trailer, so the FIFO stays full for many of its
  //         clocks
  //   e     trailer missing, closed by the header of frame 3, whose payload
  //         follows once the FIFO has drained
  //   f     as e, with frame 3 sent at once, so it loses words too
  //   g     closed by a control word of another type in the trailer's place
  //   h     only the close finds the FIFO full, which close_from was set for
  //         with the probe on the receiver's entries
  localparam integer LAST_SUBJECT = 2;
  localparam integer LAST_LATE = 120;

  task automatic test_last_full();
    string cases;
    int close_from;
    real fast_base;
    cases = "abcdefgh";
    close_from = 108;
    void'($value$plusargs("cases=%s", cases));
    void'($value$plusargs("close_from=%d", close_from));
    void'($value$plusargs("fast_half=%f", fast_half));
    fast_base = fast_half;
    for (int n = 0; n < cases.len(); n++) begin
      string label;
      int subject;
      int next;
      int dropped;
      int tail;
      real t_subject;
      bit missing;
      bit header_close;

      case (cases[n])
        "a": label = "trailer at a full FIFO";
        "b": label = "trailer at a full FIFO, next frame missing";
        "c": label = "trailer at a FIFO that stays full";
        "d": label = "trailer at a FIFO that stays full, next frame missing";
        "e": label = "header close at a full FIFO";
        "f": label = "header close at a full FIFO, next frame at once";
        "g": label = "close by another type at a full FIFO";
        default: label = "only the close at a full FIFO";
      endcase
      missing = (cases[n] == "b" || cases[n] == "d");
      header_close = (cases[n] == "e" || cases[n] == "f");

      start_full_event(n, LAST_SUBJECT);
      for (int p = 0; p < n_ports; p++) port_burst[p] = 1'b0;
      close_probes.delete();
      $display("[%0t] %s: event %0d ID %0d", $time, label, plan_ev, plan_evt);
      queue_plan(MAX_SLOTS);

      // Subject frame, fast from its header or from a late payload word
      t_subject = real'(LAST_SUBJECT * 128 + 13);
      case (cases[n])
        "c", "d": tail = 600;
        "f": tail = 16;
        default: tail = 8;
      endcase
      if (cases[n] == "c" || cases[n] == "d") fast_half = fast_base / 4.0;
      else fast_half = fast_base;
      if (cases[n] == "h") fast_after(close_from + 2, 128 - close_from + tail);
      else fast_after(1, 129 + tail);
      send_frame(plan_ev, 0, LAST_SUBJECT, plan_evt, K_GOOD, plan_slots, t_subject, 1'b1);
      subject = frames.size() - 1;
      frames[subject].fifo_lost = 1'b1;

      // Take the trailer off the link, or give it another type
      foreach (phy_q[0][i]) begin
        if (phy_q[0][i].frame == subject && phy_q[0][i].role == W_TRAILER) begin
          if (header_close) begin
            phy_q[0].delete(i);
            frames[subject].trailer_lost = 1'b1;
          end else if (cases[n] == "g") begin
            phy_q[0][i].data[GBF_HDR_TYPE_LSB+:4] = 4'(other_type(9));
            frames[subject].body_bad = 1'b1;
          end
          break;
        end
      end

      // Frames after it, the first one right behind a header close
      next = -1;
      for (int j = LAST_SUBJECT + 1; j < plan_slots; j++) begin
        if (missing && j == LAST_SUBJECT + 1) continue;
        if (header_close && j == LAST_SUBJECT + 1) begin
          send_frame(plan_ev, 0, j, plan_evt, K_GOOD, plan_slots, t_subject, 1'b1);
          next = frames.size() - 1;
          if (cases[n] == "e") hold_rest(0, next, 0, real'(j * 128 + LAST_LATE));
          else frames[next].fifo_lost = 1'b1;
        end else begin
          send_frame(plan_ev, 0, j, plan_evt, K_GOOD, plan_slots, real'(j * 128 + LAST_LATE), 1'b1);
          if (j == LAST_SUBJECT + 1) next = frames.size() - 1;
        end
      end

      finish_full_event(label, dropped);
      $display("[%0t] %s: high-water mark %0d from clock %0d, frame %0d header at clock %0.2f",
               $time, label, hwm_max, full_at, frames[subject].seq, frames[subject].t_hdr);
      check_close_probe(label, subject, (cases[n] == "c" || cases[n] == "d") ? 16 : 0,
                        cases[n] == "h");
      if (hwm_max != FIFO_DEPTH)
        fail($sformatf("%s: high-water mark %0d, not %0d", label, hwm_max, FIFO_DEPTH));

      // Outcomes of the specification, as the model gives them
      case (cases[n])
        "b", "d": begin
          expect_outcomes(label, LAST_SUBJECT, "eeev");
          expect_record(label, GBF_FT_LENGTH, LAST_SUBJECT);
          expect_record(label, GBF_FT_DEADLINE, LAST_SUBJECT + 1);
          expect_record(label, GBF_FT_SEQ_GAP, LAST_SUBJECT + 2);
          if (exp_late[0] != 1) fail($sformatf("%s: model counts differ from the case", label));
        end
        "f": begin
          expect_outcomes(label, LAST_SUBJECT, "eev");
          expect_record(label, GBF_FT_LENGTH, LAST_SUBJECT);
          expect_record(label, GBF_FT_LENGTH, LAST_SUBJECT + 1);
        end
        "g": begin
          expect_outcomes(label, LAST_SUBJECT, "evv");
          expect_record(label, GBF_FT_MALFORMED, LAST_SUBJECT);
        end
        default: begin
          expect_outcomes(label, LAST_SUBJECT, "evv");
          expect_record(label, GBF_FT_LENGTH, LAST_SUBJECT);
        end
      endcase
      if (!missing && exp_late[0] != 0)
        fail($sformatf("%s: model erases slots at their deadlines", label));
    end
  endtask

  // Main
  initial begin
    if ($value$plusargs("test=%s", test_name)) begin
    end
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    for (int p = 0; p < n_ports; p++) begin
      phy_enable[p] = 1'b0;
      phy_data[p]   = '0;
    end
    for (int i = 0; i < 256; i++) begin
      lat_max[i]   = 0;
      lat_count[i] = 0;
    end
    clear_counts();
    $display("[%0t] %s: %0d ports, seed %0d", $time, test_name, P, seed);

    if (crc_bytes_check() != 32'hCBF43926) fail("testbench CRC-32 does not match zlib");

    reset_both();

    // Run a late-edge test as the test of the same name and build
    // The words from _cdc up to the build name only tell the variants apart.
    base_name = test_name;
    for (int i = 0; i + 4 <= test_name.len(); i++) begin
      if (test_name.substr(i, i + 3) == "_cdc") begin
        automatic int last = test_name.len() - 1;
        while (last > i && test_name[last] != "_") last--;
        base_name = {test_name.substr(0, i - 1), test_name.substr(last, test_name.len() - 1)};
        break;
      end
    end

    if (base_name == "lnk_full_rate_1x64" || base_name == "lnk_full_rate_16x16") test_full_rate();
    else if (base_name == "lnk_stop_1x64") test_stop();
    else if (base_name == "lnk_link_reset_16x16") test_link_reset_stop();
    else if (base_name == "lnk_resets_16x16" || base_name == "lnk_resets_1x64") test_resets();
    else if (base_name == "lnk_bad_index_16x16") test_bad_index();
    else if (base_name == "lnk_faults_16x16" || base_name == "lnk_faults_1x64") test_faults();
    else if (base_name == "lnk_late_16x16") test_late();
    else if (base_name == "lnk_edge_faults_1x64" || base_name == "lnk_edge_faults_16x16")
      test_edge_faults();
    else if (base_name == "lnk_ctrl_type_1x64" || base_name == "lnk_ctrl_type_16x16")
      test_ctrl_type();
    else if (base_name == "lnk_ctrl_in_frame_1x64" || base_name == "lnk_ctrl_in_frame_16x16")
      test_ctrl_in_frame();
    else if (base_name == "lnk_ctrl_edges_1x64" || base_name == "lnk_ctrl_edges_16x16")
      test_ctrl_edges();
    else if (base_name == "lnk_ctrl_trailer_16x16") test_ctrl_trailer();
    else if (base_name == "lnk_ctrl_inner_1x64" || base_name == "lnk_ctrl_inner_16x16")
      test_ctrl_inner();
    else if (base_name == "lnk_ctrl_carry_1x64" || base_name == "lnk_ctrl_carry_16x16")
      test_ctrl_carry();
    else if (base_name == "lnk_ctrl_random_1x64" || base_name == "lnk_ctrl_random_16x16")
      test_ctrl_random();
    else if (base_name == "lnk_fifo_full_1x64" || base_name == "lnk_fifo_full_16x16") fill_fifo();
    else if (base_name == "lnk_ctrl_rate_1x64" || base_name == "lnk_ctrl_rate_16x16")
      test_ctrl_rate();
    else if (base_name == "lnk_ctrl_open_1x64" || base_name == "lnk_ctrl_open_16x16")
      test_ctrl_open();
    else if (base_name == "lnk_ctrl_full_1x64" || base_name == "lnk_ctrl_full_16x16")
      test_ctrl_full();
    else if (base_name == "lnk_reset_lone_1x64") test_reset_lone(1'b0);
    else if (base_name == "lnk_reset_lone_count_1x64") test_reset_lone(1'b1);
    else if (base_name == "lnk_first_full_1x64" || base_name == "lnk_first_full_16x16")
      test_first_full();
    else if (base_name == "lnk_last_full_1x64" || base_name == "lnk_last_full_16x16")
      test_last_full();
    else if (base_name == "lnk_random_16x16" || base_name == "lnk_random_1x64") test_random();
    else if (base_name == "lnk_after_reads_1x64" || base_name == "lnk_after_reads_16x16")
      test_after_reads();
    else if (base_name == "lnk_rst_release_1x64") test_rst_release();
    else fail($sformatf("unknown test %s", test_name));

    if (lat_count[GBF_FT_CRC] != 0)
      $display("FIGURE lnk_rec_latency_crc %0d clocks", lat_max[GBF_FT_CRC]);
    if (lat_count[GBF_FT_SEQ_GAP] != 0)
      $display("FIGURE lnk_rec_latency_gap %0d clocks", lat_max[GBF_FT_SEQ_GAP]);
    if (lat_count[GBF_FT_DEADLINE] != 0)
      $display("FIGURE lnk_rec_latency_deadline %0d clocks", lat_max[GBF_FT_DEADLINE]);
    finish();
  end

  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
