// Retry progress harness
`include "gbf_build.vh"

module gbf_seq_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        reg_start,
    input wire        reg_stop,
    input wire        reg_commit,
    input wire [ 7:0] reg_tbl_valid,
    input wire        reg_tbl_dbe,
    input wire [ 1:0] cfg_mode,
    input wire [ 1:0] cfg_zone,
    input wire [ 4:0] cfg_passes,
    input wire [ 8:0] cfg_events,
    input wire [13:0] cfg_samples,
    input wire [ 7:0] cfg_skew,
    input wire [23:0] cfg_trig_timeout,
    input wire [31:0] cfg_evt_timeout,
    input wire        tx_trigger,
    input wire        txr_ready,
    input wire        txd_fp_valid,
    input wire        txd_reads_done,
    input wire        lnk_lost,
    input wire        win_overrun,
    input wire        cmp_axi_err,
    input wire        cmp_vol_done,
    input wire        seq_rec_ready,
    input wire        fair
);

  localparam [3:0] ST_VSTART = 4'd3;
  localparam [3:0] ST_FETCH = 4'd4;
  localparam [3:0] ST_REQ = 4'd5;
  localparam [3:0] ST_ARMED = 4'd6;
  localparam [3:0] ST_RUN = 4'd7;
  localparam [3:0] ST_RESOLVE = 4'd8;
  localparam [3:0] ST_VEND = 4'd9;
  localparam integer TRIG_MAX = 3;
  localparam integer EVT_MAX = 5;
  localparam integer SAMPLES_MAX = 1;
  localparam integer SKEW_MAX = 2;
  localparam integer ATTEMPT_LIMIT = TRIG_MAX + EVT_MAX + 1;
  localparam integer READ_CLOCKS = 10;
  localparam integer QUIET_MAX = 8 * SAMPLES_MAX + SKEW_MAX;
  localparam integer WAIT_MAX = QUIET_MAX > READ_CLOCKS ? QUIET_MAX : READ_CLOCKS;
  localparam integer REQ_LIMIT = WAIT_MAX + 2;
  localparam integer EVENT_LIMIT = 5 + 3 * (REQ_LIMIT + ATTEMPT_LIMIT + 1);

  wire       txr_valid;
  wire [3:0] state = u_seq.seq_state;
  wire       fetch_begin = state == ST_FETCH && u_seq.seq_fetch_step == 3'd0;
  wire       in_event = state >= ST_FETCH && state <= ST_RESOLVE;
  wire       armed = state == ST_ARMED;
  wire       running = state == ST_RUN;
  wire       handshake = txr_valid && txr_ready;

  // Unit under proof, tables never loaded
  gbf_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbl_ld_en       (1'b0),
      .tbl_ld_sel      (4'd0),
      .tbl_ld_addr     (18'd0),
      .tbl_ld_data     (32'd0),
      .reg_start       (reg_start),
      .reg_stop        (reg_stop),
      .reg_commit      (reg_commit),
      .reg_tbl_valid   (reg_tbl_valid),
      .reg_tbl_dbe     (reg_tbl_dbe),
      .seq_swap        (),
      .cfg_mode        (cfg_mode),
      .cfg_op          (2'd0),
      .cfg_zone        (cfg_zone),
      .cfg_passes      (cfg_passes),
      .cfg_events      (cfg_events),
      .cfg_lines       (8'd1),
      .cfg_nappes      (10'd1),
      .cfg_samples     (cfg_samples),
      .cfg_step        (13'd16),
      .cfg_span        (11'd16),
      .cfg_r0          (16'd0),
      .cfg_dr          (12'd0),
      .cfg_skew        (cfg_skew),
      .cfg_vol_ring    (3'd0),
      .cfg_trig_timeout(cfg_trig_timeout),
      .cfg_evt_timeout (cfg_evt_timeout),
      .cfg_grid        (14'd0),
      .cfg_planes      (14'd0),
      .cfg_env_shift   (4'd0),
      .cfg_vol_base    (32'd0),
      .cfg_vol_stride  (32'd0),
      .tx_trigger      (tx_trigger),
      .txr_valid       (txr_valid),
      .txr_ready       (txr_ready),
      .txr_event_id    (),
      .txr_origin      (),
      .txd_fp_valid    (txd_fp_valid),
      .txd_reads_done  (txd_reads_done),
      .lnk_lost        (lnk_lost),
      .win_overrun     (win_overrun),
      .cmp_axi_err     (cmp_axi_err),
      .cmp_vol_done    (cmp_vol_done),
      .seq_evt_start   (),
      .seq_evt_active  (),
      .seq_evt_abort   (),
      .seq_evt_id      (),
      .seq_evt_origin  (),
      .seq_evt_az0     (),
      .seq_evt_el0     (),
      .seq_evt_width   (),
      .seq_evt_height  (),
      .seq_evt_brick   (),
      .seq_evt_pass    (),
      .seq_evt_index   (),
      .seq_vol_start   (),
      .seq_vol_number  (),
      .seq_vol_end     (),
      .seq_vol_aborted (),
      .seq_group_valid (),
      .seq_running     (),
      .seq_stopping    (),
      .seq_cfg_error   (),
      .seq_table_fault (),
      .seq_vol_count   (),
      .seq_irq_vol_done(),
      .seq_irq_stopped (),
      .seq_rec_valid   (),
      .seq_rec_ready   (seq_rec_ready),
      .seq_rec_data    (),
      .seq_rec_lost    (),
      .seq_tbl_sbe     (),
      .seq_tbl_dbe     (),
      .seq_tbl_err_addr()
  );

  // Reset in the first clock only
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Hold small timeouts and volume sizes over the proof
  reg  [96:0] past_cfg = 97'd0;
  wire [96:0] cfg_all = {cfg_mode, cfg_zone, cfg_passes, cfg_events, cfg_samples, cfg_skew,
                         cfg_trig_timeout, cfg_evt_timeout, fair};

  always @(posedge clk) begin
    past_cfg <= cfg_all;
  end

  always @(*) begin
    if (started) assume (cfg_all == past_cfg);
    assume (cfg_trig_timeout <= TRIG_MAX);
    assume (cfg_evt_timeout <= EVT_MAX);
    assume (cfg_samples <= SAMPLES_MAX);
    assume (cfg_skew <= SKEW_MAX);
    assume (cfg_events <= 9'd2);
    assume (cfg_passes <= 5'd2);
  end

  // A fair transmitter takes every request at once. The register file takes
  // each record in the clock it is offered, because the engine holds its
  // state while its record queue is full, and the attempt bounds below count
  // no such clocks.
  always @(*) begin
    if (fair) assume (txr_ready);
    assume (seq_rec_ready);
  end

  // Issue focal points only in the clock after one spent running, as gbf_txd
  // stops at seq_evt_abort and at the last point
  reg was_running = 1'b0;

  always @(posedge clk) begin
    was_running <= rst_n && u_seq.seq_state == ST_RUN;
  end

  always @(*) begin
    if (txd_fp_valid) assume (was_running);
  end

  // Raise no request while an issued point has yet to read the window
  reg [READ_CLOCKS-1:0] issued_recently = {READ_CLOCKS{1'b0}};
  reg                   request_before = 1'b0;

  always @(posedge clk) begin
    issued_recently <= {issued_recently[READ_CLOCKS-2:0], txd_fp_valid};
    request_before  <= txr_valid;
  end

  always @(*) begin
    if (rst_n && txr_valid && !request_before) assert (issued_recently == {READ_CLOCKS{1'b0}});
  end

  // Tie the point history to the hold count, which makes the request property
  // inductive. A point seen k + 1 clocks ago leaves a count of 10 - k or more.
  integer point;

  always @(*) begin
    for (point = 0; point < READ_CLOCKS; point = point + 1) begin
      if (rst_n && issued_recently[point]) assert (u_seq.seq_drain >= READ_CLOCKS - point);
    end
  end

  // Count the attempts of the current event and the clocks of each attempt
  reg [2:0] attempts;
  reg [7:0] armed_clocks;
  reg [7:0] run_clocks;
  reg [7:0] event_clocks;

  always @(posedge clk) begin
    if (!rst_n) begin
      attempts <= 3'd0;
      armed_clocks <= 8'd0;
      run_clocks <= 8'd0;
      event_clocks <= 8'd0;
    end else begin
      if (fetch_begin) attempts <= 3'd0;
      else if (handshake && attempts != 3'd7) attempts <= attempts + 3'd1;

      armed_clocks <= armed ? armed_clocks + 8'd1 : 8'd0;
      run_clocks <= running ? run_clocks + 8'd1 : 8'd0;

      if (fetch_begin || !in_event) event_clocks <= 8'd0;
      else if (event_clocks != 8'hFF) event_clocks <= event_clocks + 8'd1;
    end
  end

`ifndef SEQ_ORDER
  // Every attempt ends: the trigger wait within TRIG_TIMEOUT, the event one
  // clock after EVT_TIMEOUT
  wire [7:0] armed_limit = (cfg_trig_timeout == 24'd0) ? 8'd1 : cfg_trig_timeout[7:0];

  always @(*) begin
    if (rst_n && armed) assert (armed_clocks < armed_limit);
    if (rst_n && running) assert (run_clocks < cfg_evt_timeout[7:0] + 8'd1);
  end

  // At most three attempts per event, and no request after the third
  always @(*) begin
    if (rst_n) begin
      assert (attempts <= 3'd3);
      if (state == ST_REQ) assert (attempts <= 3'd2);
    end
  end

  // The third failure moves on to the next event or ends the volume
  always @(*) begin
    if (rst_n && state == ST_RESOLVE && u_seq.seq_failed && attempts == 3'd3) begin
      assert (u_seq.seq_attempt == 2'd2);
    end
  end

  // With a fair transmitter every event is resolved within the limit
  always @(*) begin
    if (rst_n && fair) assert (event_clocks <= EVENT_LIMIT);
  end
`endif

  // Helper invariants. Each holds of the design, and together they make the
  // properties above inductive, so k-induction proves them at a small depth.
  localparam integer ATTEMPT_CLOCKS = REQ_LIMIT + ATTEMPT_LIMIT + 1;

  wire        requesting = state == ST_REQ;
  wire        resolving = state == ST_RESOLVE;
  wire        fetching = state == ST_FETCH;
  wire [ 2:0] fetch_step = u_seq.seq_fetch_step;
  wire [ 1:0] attempt = u_seq.seq_attempt;
  wire        request_held = u_seq.seq_txr_valid_r;
  wire [39:0] quiet = u_seq.seq_quiet;
  wire [39:0] drain = u_seq.seq_drain;
  wire [39:0] wait_left = quiet > drain ? quiet : drain;
  wire [39:0] timer = u_seq.seq_timer;
  wire [39:0] clocks = event_clocks;
  wire [39:0] quiet_limit = 40'd8 * cfg_samples + cfg_skew;
  wire [39:0] trig_timeout = cfg_trig_timeout;
  wire [39:0] evt_timeout = cfg_evt_timeout;
  wire [39:0] attempt_base = 40'd4 + ATTEMPT_CLOCKS * attempt;

  // Hold a transmit request only in the request state
  always @(*) begin
    if (rst_n && request_held) assert (requesting);
  end

`ifndef SEQ_ORDER
  // Relate the retry counter, the request and the quiet time to the harness
  always @(*) begin
    if (rst_n) begin
      assert (attempt != 2'd3);
      assert (quiet <= quiet_limit);
      assert (drain <= READ_CLOCKS);
      if (fetching) assert (fetch_step <= 3'd4);
      if (fetching && fetch_step != 3'd0) begin
        assert (attempts == 3'd0);
        assert (event_clocks == {5'd0, fetch_step} - 8'd1);
      end
      if (requesting) assert (attempts == {1'b0, attempt});
      if (requesting && request_held) assert (quiet == 40'd0);
      if (armed || running || resolving) assert (attempts == {1'b0, attempt} + 3'd1);
    end
  end

  // Tie the attempt timers to the clock counts
  always @(*) begin
    if (rst_n && armed) begin
      assert (timer <= trig_timeout);
      assert ({32'd0, armed_clocks} == trig_timeout - timer);
      if (cfg_trig_timeout != 24'd0) assert (timer != 40'd0);
    end
    if (rst_n && running) begin
      assert (timer <= evt_timeout);
      assert ({32'd0, run_clocks} == evt_timeout - timer);
    end
  end

  // Bound the clocks of the event so far by the phase of the current attempt
  always @(*) begin
    if (rst_n && fair) begin
      if (requesting && !request_held) assert (clocks + wait_left <= attempt_base + WAIT_MAX);
      if (requesting && request_held) assert (clocks <= attempt_base + WAIT_MAX + 1);
      if (armed) assert (clocks + timer <= attempt_base + WAIT_MAX + 2 + TRIG_MAX);
      if (running) assert (clocks + timer <= attempt_base + WAIT_MAX + 2 + TRIG_MAX + EVT_MAX);
      if (resolving) assert (clocks <= attempt_base + ATTEMPT_CLOCKS - 1);
    end
  end
`endif

  // Reach the next event and the end of the volume after a third failure
  reg third_failure;

  always @(posedge clk) begin
    if (!rst_n) third_failure <= 1'b0;
    else if (state == ST_RESOLVE && u_seq.seq_failed && attempts == 3'd3) third_failure <= 1'b1;
  end

  always @(*) begin
    if (rst_n) begin
      cover (third_failure && fetch_begin);
      cover (third_failure && state == ST_VEND);
    end
  end

  // Follow the entry and pass of the current event and the next event ID
  reg  [7:0] entry;
  reg  [4:0] pass_number;
  reg        after_start;
  reg        after_resolve;
  reg        after_abort;
  reg  [7:0] request_id;
  wire [8:0] following_entry = {1'b0, entry} + 9'd1;
  wire [5:0] following_pass = {1'b0, pass_number} + 6'd1;
  wire       pass_ends = following_entry >= cfg_events;
  wire       volume_ends = pass_ends && following_pass >= {1'b0, cfg_passes};
  wire [7:0] expect_entry = after_resolve && !pass_ends ? following_entry[7:0] : 8'd0;
  wire [4:0] expect_pass = !after_resolve ? 5'd0 : pass_ends ? following_pass[4:0] : pass_number;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry <= 8'd0;
      pass_number <= 5'd0;
      after_start <= 1'b0;
      after_resolve <= 1'b0;
      after_abort <= 1'b0;
      request_id <= 8'd0;
    end else begin
      after_start <= state == ST_VSTART;
      after_resolve <= state == ST_RESOLVE;
      after_abort <= state == ST_RESOLVE && u_seq.seq_abort_req;
      if (fetch_begin) begin
        entry <= expect_entry;
        pass_number <= expect_pass;
      end
      if (handshake) request_id <= request_id + 8'd1;
    end
  end

`ifdef SEQ_ORDER
  // Fetch entry 0 of pass 0 at the volume start, and after each resolved
  // event the next entry, entry 0 of the next pass, or no entry after the
  // last pass
  always @(*) begin
    if (rst_n && fetch_begin) begin
      assert (after_start || after_resolve);
      assert (!(after_resolve && volume_ends));
      assert (u_seq.seq_evt_addr == expect_entry);
      assert (u_seq.seq_pass == expect_pass);
    end
    if (rst_n && after_resolve && state == ST_VEND) assert (volume_ends || after_abort);
  end

  // Start every attempt with the entry and pass of its event and the ID of
  // its request
  always @(*) begin
    if (rst_n && u_seq.seq_evt_start) begin
      assert (u_seq.seq_evt_index == entry);
      assert (u_seq.seq_evt_pass == pass_number);
      assert (u_seq.seq_evt_id == request_id - 8'd1);
    end
  end

  // Give each transmit request the ID after the one of the request before
  always @(*) begin
    if (rst_n && txr_valid) assert (u_seq.txr_event_id == request_id);
  end

  // Helper invariants of the event order and the event IDs
  wire [7:0] event_index = u_seq.seq_event;
  wire [4:0] event_pass = u_seq.seq_pass;
  wire [7:0] next_id = u_seq.seq_next_id;
  wire [7:0] attempt_id = u_seq.seq_att_id;

  always @(*) begin
    if (rst_n) begin
      assert (next_id == request_id);
      assert (entry == 8'd0 || {1'b0, entry} < cfg_events);
      assert (pass_number == 5'd0 || pass_number < cfg_passes);
      if (after_start) assert (fetch_begin);
      if (after_resolve) assert (fetch_begin || requesting || resolving || state == ST_VEND);
      if (in_event && !fetch_begin) begin
        assert (event_index == entry);
        assert (event_pass == pass_number);
      end
      if (requesting) assert (attempt_id == next_id);
      if (armed || running || resolving) assert (attempt_id + 8'd1 == next_id);
      if (u_seq.seq_evt_start_r) begin
        assert (running);
        assert (u_seq.seq_evt_id_r == attempt_id);
        assert (u_seq.seq_evt_index_r == event_index);
        assert (u_seq.seq_evt_pass_r == event_pass);
      end
    end
  end
`endif

  // Reach the fetch of the first entry of the next pass
  always @(*) begin
    if (rst_n) cover (fetch_begin && after_resolve && expect_pass == 5'd1 && cfg_events == 9'd2);
  end

endmodule
