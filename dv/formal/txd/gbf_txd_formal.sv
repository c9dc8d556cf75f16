// Focal point issue harness
`include "gbf_build.vh"

module gbf_txd_formal #(
    parameter PROOF = 0,
    parameter LINES = 2,
    parameter NAPPES = 3,
    parameter QUEUE_PROOF = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire        seq_evt_start,
    input wire        seq_evt_abort,
    input wire [ 7:0] seq_evt_id,
    input wire [ 5:0] seq_evt_origin,
    input wire [ 5:0] seq_evt_az0,
    input wire [ 5:0] seq_evt_el0,
    input wire [ 6:0] seq_evt_width,
    input wire [ 6:0] seq_evt_height,
    input wire [14:0] win_commit,
    input wire        rxd_row_ready,
    input wire [10:0] cmp_room,
    input wire [13:0] cfg_samples,
    input wire [12:0] cfg_step,
    input wire [10:0] cfg_span,
    input wire [15:0] cfg_r0,
    input wire [11:0] cfg_dr,
    input wire [15:0] cfg_pitch
);

`include "gbf_params.vh"

  localparam integer PROOF_ORDER = 0;
  localparam integer PROOF_PENDING = 1;
  localparam integer PROOF_PROGRESS = 2;
  localparam integer PROGRESS_LIMIT = 52;
  localparam [7:0] CFG_LINES = LINES[7:0];
  localparam [9:0] CFG_NAPPES = NAPPES[9:0];

  wire       txd_fp_valid;
  wire [8:0] txd_fp_nappe;
  wire [6:0] txd_fp_line;
  wire [7:0] txd_fp_evt_id;
  wire       txd_fp_first;
  wire       txd_fp_last;
  wire [13:0] txd_lo_pending;
  wire       txd_reads_done;

  // Unit under proof, tables never loaded
  gbf_txd u_txd (
      .clk              (clk),
      .rst_n            (rst_n),
      .tbl_ld_en        (1'b0),
      .tbl_ld_sel       (4'd0),
      .tbl_ld_addr      (18'd0),
      .tbl_ld_data      (32'd0),
      .seq_evt_start    (seq_evt_start),
      .seq_evt_abort    (seq_evt_abort),
      .seq_evt_id       (seq_evt_id),
      .seq_evt_origin   (seq_evt_origin),
      .seq_evt_az0      (seq_evt_az0),
      .seq_evt_el0      (seq_evt_el0),
      .seq_evt_width    (seq_evt_width),
      .seq_evt_height   (seq_evt_height),
      .cfg_lines        (CFG_LINES),
      .cfg_nappes       (CFG_NAPPES),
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
      .txd_fp_tx        (),
      .txd_fp_lo        (),
      .txd_fp_kt        (),
      .txd_fp_kp        (),
      .txd_fp_r         (),
      .txd_next_nappe   (),
      .txd_lo_pending   (txd_lo_pending),
      .txd_reads_done   (txd_reads_done),
      .txd_busy_cycles  (),
      .txd_budget_cycles(),
      .txd_tbl_sbe      (),
      .txd_tbl_dbe      (),
      .txd_tbl_err_addr ()
  );

  // Reset in the first clock only
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Hold the configuration over the proof
  reg [81:0] past_cfg = 82'd0;
  wire [81:0] cfg_all = {cfg_samples, cfg_step, cfg_span, cfg_r0, cfg_dr, cfg_pitch};

  always @(posedge clk) begin
    past_cfg <= cfg_all;
  end

  always @(*) begin
    if (started) assume (cfg_all == past_cfg);
  end

  // Follow the sequencer: it can fail the event from its start clock up to the
  // clock of reads_done, and the abort reaches the unit one clock later.
  reg run;
  wire in_run = seq_evt_start || run;

  always @(posedge clk) begin
    if (!rst_n) run <= 1'b0;
    else run <= in_run && !txd_reads_done && !seq_evt_abort;
  end

  reg past_in_run = 1'b0;
  reg past_start = 1'b0;
  reg [7:0] past_id = 8'd0;
  reg [5:0] past_origin = 6'd0;
  reg [5:0] past_az0 = 6'd0;
  reg [5:0] past_el0 = 6'd0;
  reg [6:0] past_width = 7'd0;
  reg [6:0] past_height = 7'd0;
  reg [13:0] past_lo = 14'd0;

  always @(posedge clk) begin
    past_in_run <= rst_n && in_run && !seq_evt_abort;
    past_start <= seq_evt_start;
    past_id <= seq_evt_id;
    past_origin <= seq_evt_origin;
    past_az0 <= seq_evt_az0;
    past_el0 <= seq_evt_el0;
    past_width <= seq_evt_width;
    past_height <= seq_evt_height;
    past_lo <= txd_lo_pending;
  end

  // Sequencer rules: a start only between events, an abort only after a start,
  // event fields held from one start to the next
  always @(*) begin
    if (rst_n) begin
      if (seq_evt_start) assume (!run && !past_in_run && !seq_evt_abort);
      if (seq_evt_abort) assume (past_in_run);
      if (started && !seq_evt_start) begin
        assume (seq_evt_id == past_id);
        assume (seq_evt_origin == past_origin);
        assume (seq_evt_az0 == past_az0);
        assume (seq_evt_el0 == past_el0);
        assume (seq_evt_width == past_width);
        assume (seq_evt_height == past_height);
      end
    end
  end

  // The progress proof opens every issue gate
  always @(*) begin
    if (PROOF == PROOF_PROGRESS) begin
      assume (rxd_row_ready);
      assume (cmp_room == 11'd1024);
      assume (win_commit == {1'b0, cfg_samples});
    end
  end

  // Expected next point of the event
  reg        issuing;
  reg        aborted;
  reg        all_issued;
  reg        done_seen;
  reg [8:0]  exp_nappe;
  reg [6:0]  exp_line;
  reg [7:0]  event_id;
  reg [7:0]  event_clocks;
  wire       exp_last_line = {1'b0, exp_line} == CFG_LINES - 8'd1;
  wire       exp_last = exp_last_line && {1'b0, exp_nappe} == CFG_NAPPES - 10'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      aborted <= 1'b0;
      all_issued <= 1'b0;
      done_seen <= 1'b0;
      exp_nappe <= 9'd0;
      exp_line <= 7'd0;
      event_id <= 8'd0;
      event_clocks <= 8'd0;
    end else if (seq_evt_start) begin
      issuing <= 1'b1;
      aborted <= 1'b0;
      all_issued <= 1'b0;
      done_seen <= 1'b0;
      exp_nappe <= 9'd0;
      exp_line <= 7'd0;
      event_id <= seq_evt_id;
      event_clocks <= 8'd0;
    end else begin
      if (event_clocks != 8'hFF) event_clocks <= event_clocks + 8'd1;
      if (seq_evt_abort) begin
        issuing <= 1'b0;
        aborted <= 1'b1;
      end
      if (txd_reads_done) done_seen <= 1'b1;
      if (txd_fp_valid) begin
        if (exp_last) begin
          all_issued <= 1'b1;
        end else if (exp_last_line) begin
          exp_nappe <= exp_nappe + 9'd1;
          exp_line <= 7'd0;
        end else begin
          exp_line <= exp_line + 7'd1;
        end
      end
    end
  end

  // Issue exactly in order, once, never after an abort or the last point
  always @(*) begin
    if (PROOF == PROOF_ORDER && rst_n && txd_fp_valid) begin
      assert (issuing);
      assert (!aborted);
      assert (!all_issued);
      assert (txd_fp_nappe == exp_nappe);
      assert (txd_fp_line == exp_line);
      assert (txd_fp_evt_id == event_id);
      assert (txd_fp_first == (exp_nappe == 9'd0 && exp_line == 7'd0));
      assert (txd_fp_last == exp_last);
    end
  end

  // Reads done once, only after the last point and never for an aborted event
  always @(*) begin
    if (PROOF == PROOF_ORDER && rst_n && txd_reads_done) begin
      assert (all_issued);
      assert (!aborted);
      assert (!done_seen);
    end
  end

  // Event done within the limit when every gate is open
  always @(*) begin
    if (PROOF == PROOF_PROGRESS && rst_n && issuing && !aborted) begin
      assert (done_seen || txd_reads_done || event_clocks < PROGRESS_LIMIT);
    end
  end

  // Reach a full event and a restart after an abort
  reg aborted_after_issue;

  always @(posedge clk) begin
    if (!rst_n) aborted_after_issue <= 1'b0;
    else if (seq_evt_abort && (exp_line != 7'd0 || exp_nappe != 9'd0)) aborted_after_issue <= 1'b1;
  end

  always @(*) begin
    if (rst_n && !QUEUE_PROOF) begin
      cover (txd_reads_done);
      cover (txd_fp_valid && txd_fp_last && aborted_after_issue);
    end
  end

  // The pending lo only grows within an event
  always @(*) begin
    if (PROOF == PROOF_PENDING && rst_n && started && !past_start) assert (txd_lo_pending >= past_lo);
  end

  // Lemmas for the induction: the nappe limits step up from the event base,
  // and every point in flight lies between lo_pending and the next nappe.
  localparam integer STAGES = GBF_RXD_LATENCY;
  localparam [21:0] ACC_MAX = 22'd8191;

  wire [19:0] iss_lo = u_txd.txd_iss_lo;
  wire [19:0] nxt_lo = u_txd.txd_nxt_lo;
  wire [19:0] base_lo = u_txd.txd_base_lo;
  wire [21:0] nxt_acc = u_txd.txd_nxt_acc;
  wire [9:0]  iss_nappe = u_txd.txd_iss_nappe;
  wire        running = u_txd.txd_running;
  wire [13:0] iss_lo14 = u_txd.txd_iss_lo14;
  wire [13:0] fp_lo = u_txd.txd_fp_lo;
  wire        fp_valid = u_txd.txd_fp_valid;
  wire [STAGES:1] rd_valid = u_txd.txd_rd_valid;
  wire [14*STAGES-1:0] rd_lo = u_txd.txd_rd_lo;

  always @(*) begin
    if (PROOF == PROOF_PENDING && rst_n) begin
      assert (base_lo[19:13] == 7'd0);
      assert (nxt_lo == base_lo + {2'b00, nxt_acc[21:4]});
      assert (iss_lo <= nxt_lo);
      assert (iss_nappe < CFG_NAPPES);
      if (running) assert (nxt_acc <= ACC_MAX * ({12'd0, iss_nappe} + 22'd1));
      else assert (nxt_acc <= ACC_MAX * NAPPES);
      if (fp_valid) assert (fp_lo <= iss_lo14 && txd_lo_pending <= fp_lo);
      assert (txd_lo_pending <= iss_lo14);
    end
  end

  genvar stage;
  genvar later;
  generate
    for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage_lemma
      wire [13:0] lo = rd_lo[14*(stage-1)+:14];

      always @(*) begin
        if (PROOF == PROOF_PENDING && rst_n && rd_valid[stage]) begin
          assert (txd_lo_pending <= lo && lo <= iss_lo14);
          if (fp_valid) assert (lo <= fp_lo);
        end
      end

      for (later = stage + 1; later <= STAGES; later = later + 1) begin : g_order
        always @(*) begin
          if (PROOF == PROOF_PENDING && rst_n && rd_valid[stage] && rd_valid[later]) begin
            assert (rd_lo[14*(later-1)+:14] <= lo);
          end
        end
      end
    end
  endgenerate

  // Lemmas for the order induction. The issue counters lead the expected
  // point by the point on the port, the origin setup ends once per event
  // before the first issue, and at most one last flag is in the read pipeline.
  wire [STAGES:1] rd_last = u_txd.txd_rd_last;
  wire [7:0] iss_line = u_txd.txd_iss_line;
  wire [7:0] unit_id = u_txd.txd_evt_id;
  wire org_armed = u_txd.u_gen.txd_org_armed;
  wire setup_done = u_txd.txd_setup_done;
  wire iss_at_exp = iss_nappe == {1'b0, exp_nappe} && iss_line == {1'b0, exp_line};
  wire iss_at_zero = iss_nappe == 10'd0 && iss_line == 8'd0;
  wire exp_at_zero = exp_nappe == 9'd0 && exp_line == 7'd0;
  wire iss_after_exp = exp_last_line ?
      iss_nappe == {1'b0, exp_nappe} + 10'd1 && iss_line == 8'd0 :
      iss_nappe == {1'b0, exp_nappe} && iss_line == {1'b0, exp_line} + 8'd1;

  always @(*) begin
    if (PROOF == PROOF_ORDER && rst_n) begin
      assert ({1'b0, exp_nappe} < CFG_NAPPES && {1'b0, exp_line} < CFG_LINES);
      assert (iss_nappe < CFG_NAPPES && iss_line < CFG_LINES);
      assert (unit_id == event_id);
      if (running) assert (issuing && !aborted && !all_issued && !org_armed && !setup_done);
      if (org_armed || setup_done) begin
        assert (issuing && !aborted && !all_issued && !running && !txd_fp_valid);
        assert (exp_at_zero && iss_at_zero && !(org_armed && setup_done));
      end
      if (running && !txd_fp_valid) assert (iss_at_exp);
      if (running && txd_fp_valid) assert (!exp_last && iss_after_exp);
      if (!running && txd_fp_valid) assert (exp_last);
      assert ((rd_last & (rd_last - 1'b1)) == '0);
      if (rd_last != '0) assert (all_issued && !aborted && !done_seen && !txd_reads_done);
      if (!all_issued) assert (rd_last == '0 && !done_seen);
    end
  end

  // Generator and queue. The generator takes every point once and in order,
  // the points taken and not yet issued never exceed the queue depth, and a
  // point is never written into a full queue.
  localparam integer POINTS = NAPPES * LINES;
  localparam integer GEN_STAGES = 21;
  localparam [5:0] QUEUE_DEPTH = 6'd32;

  wire        gen_take = u_txd.txd_gen_take;
  wire        gen_active = u_txd.u_gen.txd_gen_active;
  wire [ 9:0] gen_nappe = u_txd.u_gen.txd_gen_nappe;
  wire [ 7:0] gen_line = u_txd.u_gen.txd_gen_line;
  wire [ 5:0] q_space = u_txd.txd_q_space;
  wire [ 5:0] q_count = u_txd.txd_q_count;
  wire        q_push = u_txd.txd_push;
  wire        q_pop = u_txd.txd_issue;
  wire [GEN_STAGES:1] gen_valid = {
    u_txd.u_gen.txd_v_s21,
    u_txd.u_gen.u_isqrt.txd_sq_valid,
    u_txd.u_gen.txd_v_s10,
    u_txd.u_gen.txd_v_s9,
    u_txd.u_gen.txd_v_s8,
    u_txd.u_gen.txd_v_s7,
    u_txd.u_gen.txd_v_s6,
    u_txd.u_gen.txd_v_s5,
    u_txd.u_gen.txd_v_s4,
    u_txd.u_gen.txd_v_s3,
    u_txd.u_gen.txd_v_s2,
    u_txd.u_gen.txd_v_s1
  };

  // Count the points taken in the event
  reg [7:0] taken;

  always @(posedge clk) begin
    if (!rst_n || seq_evt_start) taken <= 8'd0;
    else if (gen_take && !seq_evt_abort) taken <= taken + 8'd1;
  end

  // Count the points in the generator pipeline
  reg [5:0] gen_busy;
  integer gen_stage;

  always @(*) begin
    gen_busy = 6'd0;
    for (gen_stage = 1; gen_stage <= GEN_STAGES; gen_stage = gen_stage + 1) begin
      gen_busy = gen_busy + {5'd0, gen_valid[gen_stage]};
    end
  end

  wire [15:0] gen_pos = gen_nappe * LINES[15:0] + {8'd0, gen_line};
  wire [15:0] exp_pos = exp_nappe * LINES[15:0] + {9'd0, exp_line};
  wire [15:0] issued = all_issued ? POINTS[15:0] : exp_pos + {15'd0, txd_fp_valid};
  wire [15:0] held = taken - issued;

  always @(*) begin
    if (PROOF == PROOF_ORDER && QUEUE_PROOF && rst_n) begin
      assert (gen_pos == {8'd0, taken});
      if (gen_take) assert ({8'd0, taken} < POINTS);
      if (q_push && !q_pop) assert (q_count < QUEUE_DEPTH);
    end
  end

  // Reach a generator held by the credit and a full queue
  always @(*) begin
    if (rst_n && QUEUE_PROOF) begin
      cover (gen_active && q_space == 6'd0);
      cover (q_count == QUEUE_DEPTH);
    end
  end

  // Lemmas for the generator: the counters stay in range, the generator runs
  // while points are left to take, and the points taken and not issued are in
  // the pipeline or the queue, each holding one place of the credit.
  always @(*) begin
    if (PROOF == PROOF_ORDER && QUEUE_PROOF && rst_n) begin
      assert (gen_line < LINES && gen_nappe <= NAPPES);
      if (gen_nappe == NAPPES) assert (gen_line == 8'd0);
      assert (q_space <= QUEUE_DEPTH && q_count <= QUEUE_DEPTH);
      if (aborted || org_armed || setup_done) begin
        assert (!gen_active && gen_busy == 6'd0);
        assert (q_space == QUEUE_DEPTH && q_count == 6'd0);
      end
      if (!aborted) begin
        assert (gen_active == (running && {8'd0, taken} < POINTS));
        assert (held == {10'd0, QUEUE_DEPTH - q_space});
        assert (held == {10'd0, q_count + gen_busy});
      end
    end
  end

endmodule
