// Envelope and log compression
`include "gbf_build.vh"

module gbf_env (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [            `GBF_LINES_W-1:0] cfg_lines,
    input  wire [           `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire [        `GBF_ENV_SHIFT_W-1:0] cfg_env_shift,
    input  wire [`GBF_FIR_TAPS*`GBF_TAP_W-1:0] cfg_fir_i,
    input  wire [`GBF_FIR_TAPS*`GBF_TAP_W-1:0] cfg_fir_q,
    input  wire [         `GBF_LOG_GAIN_W-1:0] cfg_log_gain,
    input  wire [       `GBF_LOG_OFFSET_W-1:0] cfg_log_offset,
    input  wire                                seq_evt_abort,
    input  wire [           `GBF_EVT_ID_W-1:0] seq_evt_id,
    input  wire                                das_fp_valid,
    input  wire [              `GBF_SUM_W-1:0] das_fp_value,
    input  wire                                das_fp_empty,
    input  wire [            `GBF_NAPPE_W-1:0] das_fp_nappe,
    input  wire [             `GBF_LINE_W-1:0] das_fp_line,
    input  wire [           `GBF_EVT_ID_W-1:0] das_fp_evt_id,
    // The event's first focal point is nappe 0, line 0, which the nappe alone shows
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                das_fp_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                das_fp_last,
    output wire                                env_vox_valid,
    output wire [              `GBF_VOX_W-1:0] env_vox_data,
    output wire [            `GBF_NAPPE_W-1:0] env_vox_nappe,
    output wire [             `GBF_LINE_W-1:0] env_vox_line,
    output wire [           `GBF_EVT_ID_W-1:0] env_vox_evt_id,
    output wire                                env_vox_last
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer TAPS = 8;
  localparam integer HISTORY = TAPS - 1;
  localparam integer X_W = 18;
  localparam integer HISTORY_W = HISTORY * X_W;
  localparam integer TAPS_W = TAPS * X_W;
  localparam integer SCALED_W = GBF_SUM_W + 1;
  localparam integer STEP_W = GBF_NAPPE_W + 1;
  localparam integer LEAD = TAPS / 2;
  localparam integer FIR_STAGES = 4;
  localparam integer LOG_STAGES = 7;
  localparam integer TAP_STAGE = 3;
  localparam integer IQ_STAGE = TAP_STAGE + FIR_STAGES;
  localparam integer OUT_STAGE = IQ_STAGE + LOG_STAGES;
  localparam [X_W-1:0] X_MAX = {1'b0, {(X_W - 1) {1'b1}}};
  localparam [X_W-1:0] X_MIN = {1'b1, {(X_W - 1) {1'b0}}};
  localparam [STEP_W-1:0] LEAD_STEPS = LEAD[STEP_W-1:0];
  localparam [GBF_NAPPE_W-1:0] LEAD_NAPPES = LEAD[GBF_NAPPE_W-1:0];

  // Event abort
  reg                           env_abort_hold;
  reg     [   GBF_EVT_ID_W-1:0] env_abort_id;
  wire                          env_drop;
  wire                          env_take;

  // Flush of four zero nappes
  reg                           env_flush_active;
  reg     [         STEP_W-1:0] env_flush_nappe;
  reg     [     GBF_LINE_W-1:0] env_flush_line;
  reg     [   GBF_EVT_ID_W-1:0] env_flush_evt;
  wire                          env_flush_kill;
  wire                          env_flush_go;
  wire    [         STEP_W-1:0] env_flush_end_nappe;
  wire    [       GBF_LINE_W:0] env_flush_next_line;
  wire                          env_flush_line_end;
  wire                          env_flush_end;

  // Selected input
  wire    [         STEP_W-1:0] env_in_nappe;
  wire    [     GBF_LINE_W-1:0] env_in_line;
  wire    [   GBF_EVT_ID_W-1:0] env_in_evt;
  wire    [    GBF_NAPPE_W-1:0] env_in_out_nappe;
  reg     [       SCALED_W-1:0] env_scaled;
  reg     [            X_W-1:0] env_x_in;

  // Line buffer read-modify-write
  reg                           env_valid_s1;
  reg     [            X_W-1:0] env_x_s1;
  reg     [     GBF_LINE_W-1:0] env_line_s1;
  reg                           env_start_s1;
  reg                           env_valid_s2;
  reg     [            X_W-1:0] env_x_s2;
  reg     [     GBF_LINE_W-1:0] env_line_s2;
  reg                           env_start_s2;
  reg                           env_wrote_s3;
  reg     [     GBF_LINE_W-1:0] env_line_s3;
  reg     [      HISTORY_W-1:0] env_history_s3;
  reg     [         TAPS_W-1:0] env_taps_s3;
  wire    [      HISTORY_W-1:0] env_ram_history;
  reg     [      HISTORY_W-1:0] env_history;
  wire    [         TAPS_W-1:0] env_taps;

  // Voxel sideband from the clock its input is taken
  reg     [OUT_STAGE:TAP_STAGE] env_vox_s;
  reg                           env_emit_s1;
  reg                           env_emit_s2;
  reg     [        OUT_STAGE:1] env_last_s;
  reg     [    GBF_NAPPE_W-1:0] env_nappe_s         [1:OUT_STAGE];
  reg     [     GBF_LINE_W-1:0] env_vline_s         [3:OUT_STAGE];
  reg     [   GBF_EVT_ID_W-1:0] env_evt_s           [1:OUT_STAGE];

  // Datapath
  wire    [      `GBF_IQ_W-1:0] env_fir_i;
  wire    [      `GBF_IQ_W-1:0] env_fir_q;
  wire    [                7:0] env_voxel;

  integer                       stage;

  // Drop every focal point of an aborted event, including those still on
  // their way from the window. The hold ends when another event arrives.
  assign env_drop = (env_abort_hold && das_fp_evt_id == env_abort_id) ||
      (seq_evt_abort && das_fp_evt_id == seq_evt_id);
  assign env_take = das_fp_valid && !env_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_abort_hold <= 1'b0;
      env_abort_id   <= {GBF_EVT_ID_W{1'b0}};
    end else if (seq_evt_abort) begin
      env_abort_hold <= 1'b1;
      env_abort_id   <= seq_evt_id;
    end else if (das_fp_valid && das_fp_evt_id != env_abort_id) begin
      env_abort_hold <= 1'b0;
    end
  end

  // Flush the event after its last focal point, in the clocks without input
  assign env_flush_kill = seq_evt_abort && env_flush_evt == seq_evt_id;
  assign env_flush_go = env_flush_active && !env_take && !env_flush_kill;
  assign env_flush_end_nappe = cfg_nappes + LEAD_STEPS - 1'b1;
  assign env_flush_next_line = {1'b0, env_flush_line} + 1'b1;
  assign env_flush_line_end = env_flush_next_line == cfg_lines;
  assign env_flush_end = env_flush_line_end && env_flush_nappe == env_flush_end_nappe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_flush_active <= 1'b0;
      env_flush_nappe  <= {STEP_W{1'b0}};
      env_flush_line   <= {GBF_LINE_W{1'b0}};
      env_flush_evt    <= {GBF_EVT_ID_W{1'b0}};
    end else if (env_take && das_fp_last) begin
      env_flush_active <= 1'b1;
      env_flush_nappe  <= cfg_nappes;
      env_flush_line   <= {GBF_LINE_W{1'b0}};
      env_flush_evt    <= das_fp_evt_id;
    end else if (env_flush_kill) begin
      env_flush_active <= 1'b0;
    end else if (env_flush_go) begin
      if (env_flush_end) begin
        env_flush_active <= 1'b0;
      end else if (env_flush_line_end) begin
        env_flush_nappe <= env_flush_nappe + 1'b1;
        env_flush_line  <= {GBF_LINE_W{1'b0}};
      end else begin
        env_flush_line <= env_flush_line + 1'b1;
      end
    end
  end

  // Select the input and scale it to the filter
  assign env_in_nappe = env_take ? {1'b0, das_fp_nappe} : env_flush_nappe;
  assign env_in_line = env_take ? das_fp_line : env_flush_line;
  assign env_in_evt = env_take ? das_fp_evt_id : env_flush_evt;
  assign env_in_out_nappe = env_in_nappe[GBF_NAPPE_W-1:0] - LEAD_NAPPES;

  always @(*) begin
    env_scaled = $signed({das_fp_value, 1'b0}) >>> cfg_env_shift;
    env_scaled = env_scaled + 1'b1;
    env_scaled = $signed(env_scaled) >>> 1;
    if (!env_take || das_fp_empty) begin
      env_x_in = {X_W{1'b0}};
    end else if ($signed(env_scaled) > $signed({{(SCALED_W - X_W) {1'b0}}, X_MAX})) begin
      env_x_in = X_MAX;
    end else if ($signed(env_scaled) < $signed({{(SCALED_W - X_W) {1'b1}}, X_MIN})) begin
      env_x_in = X_MIN;
    end else begin
      env_x_in = env_scaled[X_W-1:0];
    end
  end

  // Register the taken input
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_valid_s1 <= 1'b0;
      env_emit_s1  <= 1'b0;
    end else begin
      env_valid_s1 <= env_take || env_flush_go;
      env_emit_s1  <= (env_take || env_flush_go) && env_in_nappe >= LEAD_STEPS;
    end
  end

  always @(posedge clk) begin
    env_x_s1       <= env_x_in;
    env_line_s1    <= env_in_line;
    env_start_s1   <= env_in_nappe == {STEP_W{1'b0}};
    env_nappe_s[1] <= env_in_out_nappe;
    env_evt_s[1]   <= env_in_evt;
  end

  // Read the history of the line
  gbf_ram_1r1w #(
      .WIDTH(HISTORY_W),
      .DEPTH(GBF_MAX_LINES)
  ) u_lines (
      .clk    (clk),
      .wr_en  (env_valid_s2),
      .wr_addr(env_line_s2),
      .wr_data(env_taps[HISTORY_W-1:0]),
      .rd_en  (env_valid_s1),
      .rd_addr(env_line_s1),
      .rd_data(env_ram_history)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_valid_s2 <= 1'b0;
      env_emit_s2  <= 1'b0;
      env_wrote_s3 <= 1'b0;
    end else begin
      env_valid_s2 <= env_valid_s1 && !(seq_evt_abort && env_evt_s[1] == seq_evt_id);
      env_emit_s2  <= env_emit_s1 && !(seq_evt_abort && env_evt_s[1] == seq_evt_id);
      env_wrote_s3 <= env_valid_s2;
    end
  end

  always @(posedge clk) begin
    env_x_s2     <= env_x_s1;
    env_line_s2  <= env_line_s1;
    env_start_s2 <= env_start_s1;
    env_line_s3  <= env_line_s2;
  end

  // Start each line from zeros, and forward the write of the clock before
  // because the RAM returns the old word when one line is read and written
  // in one clock (a single line per event).
  always @(*) begin
    if (env_start_s2) begin
      env_history = {HISTORY_W{1'b0}};
    end else if (env_wrote_s3 && env_line_s3 == env_line_s2) begin
      env_history = env_history_s3;
    end else begin
      env_history = env_ram_history;
    end
  end

  assign env_taps = {env_history, env_x_s2};

  always @(posedge clk) begin
    env_history_s3 <= env_taps[HISTORY_W-1:0];
    env_taps_s3    <= env_taps;
  end

  // Filter, detect and compress
  gbf_env_fir u_fir (
      .clk      (clk),
      .fir_taps (env_taps_s3),
      .cfg_fir_i(cfg_fir_i),
      .cfg_fir_q(cfg_fir_q),
      .fir_i    (env_fir_i),
      .fir_q    (env_fir_q)
  );

  gbf_env_log u_log (
      .clk           (clk),
      .log_i         (env_fir_i),
      .log_q         (env_fir_q),
      .cfg_log_gain  (cfg_log_gain),
      .cfg_log_offset(cfg_log_offset),
      .log_voxel     (env_voxel)
  );

  // Carry the voxel sideband, dropping voxels of an aborted event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_vox_s  <= {(OUT_STAGE - TAP_STAGE + 1) {1'b0}};
      env_last_s <= {OUT_STAGE{1'b0}};
    end else begin
      env_last_s <= {env_last_s[OUT_STAGE-1:1], env_flush_go && env_flush_end};
      env_vox_s[TAP_STAGE] <= env_emit_s2 && !(seq_evt_abort && env_evt_s[2] == seq_evt_id);
      for (stage = TAP_STAGE + 1; stage <= OUT_STAGE; stage = stage + 1) begin
        env_vox_s[stage] <= env_vox_s[stage-1] &&
            !(seq_evt_abort && env_evt_s[stage-1] == seq_evt_id);
      end
    end
  end

  always @(posedge clk) begin
    env_vline_s[TAP_STAGE] <= env_line_s2;
    for (stage = 2; stage <= OUT_STAGE; stage = stage + 1) begin
      env_nappe_s[stage] <= env_nappe_s[stage-1];
      env_evt_s[stage]   <= env_evt_s[stage-1];
    end
    for (stage = TAP_STAGE + 1; stage <= OUT_STAGE; stage = stage + 1) begin
      env_vline_s[stage] <= env_vline_s[stage-1];
    end
  end

  assign env_vox_valid = env_vox_s[OUT_STAGE] &&
      !(seq_evt_abort && env_evt_s[OUT_STAGE] == seq_evt_id);
  assign env_vox_data = env_voxel;
  assign env_vox_nappe = env_nappe_s[OUT_STAGE];
  assign env_vox_line = env_vline_s[OUT_STAGE];
  assign env_vox_evt_id = env_evt_s[OUT_STAGE];
  assign env_vox_last = env_last_s[OUT_STAGE];

endmodule
