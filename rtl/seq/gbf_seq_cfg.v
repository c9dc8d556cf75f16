// Configuration check at volume start
`include "gbf_build.vh"

module gbf_seq_cfg (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           seq_chk_start,
    input  wire [        `GBF_MODE_W-1:0] cfg_mode,
    input  wire [          `GBF_OP_W-1:0] cfg_op,
    input  wire [        `GBF_ZONE_W-1:0] cfg_zone,
    input  wire [        `GBF_PASS_W-1:0] cfg_passes,
    input  wire [      `GBF_EVENTS_W-1:0] cfg_events,
    input  wire [       `GBF_LINES_W-1:0] cfg_lines,
    input  wire [      `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire [         `GBF_IDX_W-1:0] cfg_samples,
    input  wire [        `GBF_STEP_W-1:0] cfg_step,
    input  wire [        `GBF_SPAN_W-1:0] cfg_span,
    input  wire [      `GBF_RADIUS_W-1:0] cfg_r0,
    input  wire [ `GBF_RADIUS_STEP_W-1:0] cfg_dr,
    input  wire [        `GBF_SKEW_W-1:0] cfg_skew,
    input  wire [    `GBF_VOL_RING_W-1:0] cfg_vol_ring,
    input  wire [        `GBF_GRID_W-1:0] cfg_grid,
    input  wire [   `GBF_ENV_SHIFT_W-1:0] cfg_env_shift,
    input  wire [`GBF_TRIG_TIMEOUT_W-1:0] cfg_trig_timeout,
    input  wire [ `GBF_EVT_TIMEOUT_W-1:0] cfg_evt_timeout,
    input  wire [     `GBF_VOL_LOW_W-1:0] cfg_vol_low,
    input  wire [`GBF_PLANES_CHECK_W-1:0] cfg_planes,
    input  wire [        `GBF_TABLES-1:0] reg_tbl_valid,
    output wire                           seq_chk_evt_rd,
    output wire [       `GBF_EVENT_W-1:0] seq_chk_evt_addr,
    input  wire [       `GBF_GROUP_W-1:0] seq_evt_rd_data,
    input  wire                           seq_evt_rd_dbe,
    output wire                           seq_chk_grp_rd,
    output wire [       `GBF_GROUP_W-1:0] seq_chk_grp_addr,
    input  wire [   `GBF_GROUP_ROW_W-1:0] seq_grp_rd_data,
    input  wire                           seq_grp_rd_dbe,
    output reg                            seq_chk_done,
    output reg  [          `GBF_CE_W-1:0] seq_chk_detail,
    output reg                            seq_chk_dbe
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_regs.vh"

  localparam integer ISSUE_W = `GBF_LINES_W + 1;
  localparam integer NEED_W = ISSUE_W + 1;
  localparam integer DEPTH_W = `GBF_SPAN_W + 1;
  localparam integer RADIUS_STEP_W = `GBF_NAPPES_W + `GBF_RADIUS_STEP_W;
  localparam integer RADIUS_SUM_W = RADIUS_STEP_W + 1;
  localparam integer AREA_W = 2 * `GBF_LINE_W;
  localparam integer AREA_SUM_W = AREA_W + `GBF_GROUP_W;
  localparam integer EDGE_W = `GBF_LINE_W + 1;
  localparam integer ZONE_BITS = 3;
  localparam integer ZONES = 1 << ZONE_BITS;
  localparam integer ZONE_K_W = `GBF_LINE_W + ZONE_BITS;
  localparam integer COORD_W = ZONE_K_W + 1;
  localparam integer SHIFT_W = 2;
  localparam integer FRAME_SMP_W = $clog2(GBF_FRAME_SMP);
  localparam integer STEP_INT_W = `GBF_STEP_W - GBF_Q4_FRAC_W;
  localparam integer SKEW_SHIFT = 3;
  localparam integer SKEW_INT_W = `GBF_SKEW_W - SKEW_SHIFT;
  localparam integer LINE_INDEX_W = `GBF_ANGLE_W;
  localparam integer PLANE_W = `GBF_LV_LINE_W;
  localparam integer PHASE_W = 3;

  localparam integer ROW_FETCH = GBF_QUAD / 16;
  localparam [`GBF_LINES_W-1:0] ROW_FETCH_CLOCKS = ROW_FETCH[`GBF_LINES_W-1:0];
  localparam [DEPTH_W-1:0] DEPTH = GBF_D[DEPTH_W-1:0];
  localparam [`GBF_PASS_W-1:0] MAX_PASSES = GBF_MAX_PASSES[`GBF_PASS_W-1:0];
  localparam [`GBF_EVENTS_W-1:0] MAX_EVENTS = GBF_MAX_EVENTS[`GBF_EVENTS_W-1:0];
  localparam [`GBF_LINES_W-1:0] MAX_LINES = GBF_MAX_LINES[`GBF_LINES_W-1:0];
  localparam [`GBF_NAPPES_W-1:0] MAX_NAPPES = GBF_MAX_NAPPES[`GBF_NAPPES_W-1:0];
  localparam [`GBF_IDX_W-1:0] MAX_SAMPLES = GBF_MAX_SAMPLES[`GBF_IDX_W-1:0];
  localparam [`GBF_LINE_W-1:0] MAX_GRID = GBF_MAX_GRID_LINES[`GBF_LINE_W-1:0];
  localparam [`GBF_ENV_SHIFT_W-1:0] MAX_ENV_SHIFT = GBF_MAX_ENV_SHIFT[`GBF_ENV_SHIFT_W-1:0];
  localparam [`GBF_VOL_RING_W-1:0] MIN_VOL_RING = GBF_MIN_VOL_RING[`GBF_VOL_RING_W-1:0];
  localparam [`GBF_VOL_RING_W-1:0] MAX_VOL_RING = GBF_MAX_VOL_RING[`GBF_VOL_RING_W-1:0];
  localparam integer TBL_READ = 2;
  localparam integer TABLE_INDEX_W = $clog2(`GBF_TABLES);

  // Unit steps of the counters
  localparam [`GBF_EVENTS_W-1:0] ONE_EVENT = 1;
  localparam [`GBF_GROUP_W:0] ONE_GROUP = 1;
  localparam [`GBF_LINE_W-1:0] ONE_LINE = 1;
  localparam [LINE_INDEX_W-1:0] ONE_ROW = 1;
  localparam [EDGE_W-1:0] ONE_EDGE = 1;
  localparam [GBF_MAX_GRID_LINES-1:0] ONE_CELL = 1;

  // Issue and window terms of the specification's inequalities
  localparam [ISSUE_W-1:0] ISSUE_EXTRA = 4;
  localparam [ISSUE_W-1:0] ROW_WAIT_CLOCKS = ROW_FETCH[ISSUE_W-1:0] + 7;
  localparam [DEPTH_W-1:0] WINDOW_EXTRA = 32 + 8;
  localparam [RADIUS_SUM_W-1:0] RADIUS_LIMIT = {
    1'b0, {RADIUS_STEP_W - `GBF_RADIUS_W{1'b0}}, {`GBF_RADIUS_W{1'b1}}
  };

  // Boundaries between zones, one bit each
  localparam [ZONES-2:0] BOUNDARIES_2X2 = 7'b0000001;
  localparam [ZONES-2:0] BOUNDARIES_4X4 = 7'b0000111;
  localparam [ZONES-2:0] BOUNDARIES_8X8 = 7'b1111111;

  // Phases
  localparam [PHASE_W-1:0] PH_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PH_WALK = 3'd1;
  localparam [PHASE_W-1:0] PH_SCAN = 3'd2;
  localparam [PHASE_W-1:0] PH_WAIT = 3'd3;
  localparam [PHASE_W-1:0] PH_TILE = 3'd4;
  localparam [PHASE_W-1:0] PH_ROWS = 3'd5;
  localparam [PHASE_W-1:0] PH_FLUSH = 3'd6;
  localparam [PHASE_W-1:0] PH_DONE = 3'd7;

  reg [PHASE_W-1:0] seq_phase;
  wire [`GBF_LINE_W-1:0] grid_az = cfg_grid[GBF_GRID_AZ_LSB+:`GBF_LINE_W];
  wire [`GBF_LINE_W-1:0] grid_el = cfg_grid[GBF_GRID_EL_LSB+:`GBF_LINE_W];
  wire [PLANE_W-1:0] plane_az = cfg_planes[GBF_PLANES_CHECK_AZ_LSB+:PLANE_W];
  wire [PLANE_W-1:0] plane_el = cfg_planes[GBF_PLANES_CHECK_EL_LSB+:PLANE_W];
  wire zone_mode = cfg_mode == GBF_MODE_ZONE;

  // Check the fields in the clock after the start
  reg seq_issue_fail;
  reg seq_window_fail;
  reg seq_field_fail;
  reg seq_tables_fail;
  reg [RADIUS_STEP_W-1:0] seq_radius_step;
  reg seq_radius_s1;
  reg seq_radius_fail;
  reg [AREA_W-1:0] seq_grid_area;
  reg [ZONE_K_W-1:0] seq_zone_az_k[1:ZONES-1];
  reg [ZONE_K_W-1:0] seq_zone_el_k[1:ZONES-1];
  reg [SHIFT_W-1:0] seq_zone_shift;
  reg [ZONES-2:0] seq_zone_kmask;
  wire [`GBF_LINES_W-1:0] issue_lines = (cfg_lines > ROW_FETCH_CLOCKS) ? cfg_lines : ROW_FETCH_CLOCKS;
  wire [ISSUE_W-1:0] issue_sum = {1'b0, issue_lines} + ISSUE_EXTRA;

  // A group of one or two lines issues its nappe before the next row is
  // fetched, so the nappe takes QUAD / 16 + 7 - L clocks in all.
  wire [ISSUE_W-1:0] issue_row_wait = ({1'b0, cfg_lines} < ROW_WAIT_CLOCKS) ?
      ROW_WAIT_CLOCKS - {1'b0, cfg_lines} : {ISSUE_W{1'b0}};
  wire [ISSUE_W-1:0] issue_clocks = (issue_row_wait > issue_sum) ? issue_row_wait : issue_sum;
  wire [NEED_W-1:0] issue_need = {issue_clocks, 1'b0};
  wire [STEP_INT_W-1:0] step_int = cfg_step[`GBF_STEP_W-1:GBF_Q4_FRAC_W];
  wire step_frac = |cfg_step[GBF_Q4_FRAC_W-1:0];
  wire [SKEW_INT_W-1:0] skew_int = cfg_skew[`GBF_SKEW_W-1:SKEW_SHIFT];
  wire skew_frac = |cfg_skew[SKEW_SHIFT-1:0];
  wire [DEPTH_W-1:0] window_need = {1'b0, cfg_span} + {{DEPTH_W - STEP_INT_W{1'b0}}, step_int} +
      {{DEPTH_W - 1{1'b0}}, step_frac} + WINDOW_EXTRA + {{DEPTH_W - SKEW_INT_W{1'b0}}, skew_int} +
      {{DEPTH_W - 1{1'b0}}, skew_frac};
  wire field_fail = cfg_mode > GBF_MODE_COMPOUND || cfg_zone > GBF_ZONE_8X8 || ~|cfg_passes ||
      cfg_passes > MAX_PASSES || ~|cfg_events || cfg_events > MAX_EVENTS || ~|cfg_lines ||
      cfg_lines > MAX_LINES || ~|cfg_nappes || cfg_nappes > MAX_NAPPES || ~|cfg_samples ||
      cfg_samples > MAX_SAMPLES || |cfg_samples[FRAME_SMP_W-1:0] || ~|cfg_span ||
      {1'b0, cfg_span} > DEPTH || cfg_vol_ring < MIN_VOL_RING || cfg_vol_ring > MAX_VOL_RING ||
      ~|grid_az || grid_az > MAX_GRID || ~|grid_el || grid_el > MAX_GRID ||
      {cfg_span, 1'b0} < {{DEPTH_W - `GBF_LINES_W{1'b0}}, cfg_lines} ||
      {cfg_samples, 1'b0} < {{`GBF_IDX_W + 1 - `GBF_LINES_W{1'b0}}, cfg_lines} ||
      cfg_op > GBF_OP_MIN || cfg_env_shift > MAX_ENV_SHIFT || ~|cfg_trig_timeout ||
      ~|cfg_evt_timeout || |cfg_vol_low || {1'b0, plane_az} >= grid_el || {1'b0, plane_el} >= grid_az;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_issue_fail  <= 1'b0;
      seq_window_fail <= 1'b0;
      seq_field_fail  <= 1'b0;
      seq_tables_fail <= 1'b0;
      seq_radius_step <= {RADIUS_STEP_W{1'b0}};
      seq_radius_s1   <= 1'b0;
      seq_radius_fail <= 1'b0;
      seq_grid_area   <= {AREA_W{1'b0}};
      seq_zone_shift  <= 2'd1;
      seq_zone_kmask  <= {ZONES - 1{1'b0}};
      for (k = 1; k < ZONES; k = k + 1) begin
        seq_zone_az_k[k] <= {ZONE_K_W{1'b0}};
        seq_zone_el_k[k] <= {ZONE_K_W{1'b0}};
      end
    end else if (seq_chk_start) begin
      seq_issue_fail <= cfg_step < {{`GBF_STEP_W - NEED_W{1'b0}}, issue_need};
      seq_window_fail <= window_need > DEPTH;
      seq_field_fail <= field_fail;
      seq_tables_fail <= ~&reg_tbl_valid;
      seq_radius_step <= {{`GBF_RADIUS_STEP_W{1'b0}}, cfg_nappes - {{`GBF_NAPPES_W - 1{1'b0}}, 1'b1}} *
          {{`GBF_NAPPES_W{1'b0}}, cfg_dr};
      seq_radius_s1 <= 1'b1;
      seq_grid_area <= {{`GBF_LINE_W{1'b0}}, grid_az} * {{`GBF_LINE_W{1'b0}}, grid_el};
      case (cfg_zone)
        GBF_ZONE_2X2: begin
          seq_zone_shift <= 2'd1;
          seq_zone_kmask <= BOUNDARIES_2X2;
        end
        GBF_ZONE_4X4: begin
          seq_zone_shift <= 2'd2;
          seq_zone_kmask <= BOUNDARIES_4X4;
        end
        default: begin
          seq_zone_shift <= 2'd3;
          seq_zone_kmask <= BOUNDARIES_8X8;
        end
      endcase
      for (k = 1; k < ZONES; k = k + 1) begin
        seq_zone_az_k[k] <= {{ZONE_BITS{1'b0}}, grid_az} * {{`GBF_LINE_W{1'b0}}, k[ZONE_BITS-1:0]};
        seq_zone_el_k[k] <= {{ZONE_BITS{1'b0}}, grid_el} * {{`GBF_LINE_W{1'b0}}, k[ZONE_BITS-1:0]};
      end
    end else begin
      seq_radius_s1 <= 1'b0;
      if (seq_radius_s1)
        seq_radius_fail <= {{RADIUS_STEP_W + 1 - `GBF_RADIUS_W{1'b0}}, cfg_r0} + {1'b0, seq_radius_step} >
            RADIUS_LIMIT;
    end
  end

  // Walk the event list, one entry per clock. An invalid field skips the
  // walk, because EVENTS past the loaded entries would read words that were
  // never written and stop the engine on a double-bit error.
  reg [`GBF_EVENTS_W-1:0] seq_walk_count;
  reg [`GBF_EVENTS_W-1:0] seq_walk_index;
  reg seq_walk_issue;
  wire seq_walk_tables = reg_tbl_valid[GBF_TBL_EVENT[TABLE_INDEX_W-1:0]] &&
      reg_tbl_valid[GBF_TBL_GROUP[TABLE_INDEX_W-1:0]];
  reg [TBL_READ-1:0] seq_evt_pipe;
  reg [TBL_READ-1:0] seq_grp_pipe;
  reg [`GBF_GROUP_W-1:0] seq_grp_id_s1;
  reg [`GBF_GROUP_W-1:0] seq_grp_id_s2;
  wire seq_evt_ready = seq_evt_pipe[TBL_READ-1];
  // Read no group through an event entry with a double-bit error, because its
  // group field may name a word that the configuration never loaded
  wire seq_evt_group_rd = seq_evt_ready && !seq_evt_rd_dbe;
  wire seq_grp_ready = seq_grp_pipe[TBL_READ-1];

  // Scan the used groups for the tiling. The scan runs in full whenever the
  // tables are read in zone mode, also after a straddle or an overlap, so the
  // check time depends on the configuration alone.
  reg [`GBF_GROUP_W:0] seq_scan_group;
  reg [GBF_MAX_GROUPS-1:0] seq_used;
  wire [`GBF_GROUP_W-1:0] scan_group = seq_scan_group[`GBF_GROUP_W-1:0];
  wire scan_done = seq_scan_group[`GBF_GROUP_W];
  wire seq_scan_used = seq_used[scan_group];

  assign seq_chk_evt_rd = seq_walk_issue;
  assign seq_chk_evt_addr = seq_walk_index[`GBF_EVENT_W-1:0];
  assign seq_chk_grp_rd = seq_evt_group_rd || (seq_phase == PH_SCAN && !scan_done && seq_scan_used);
  assign seq_chk_grp_addr = seq_evt_ready ? seq_evt_rd_data[GBF_EVENT_GROUP_LSB+:`GBF_GROUP_W] : scan_group;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_walk_count <= {`GBF_EVENTS_W{1'b0}};
      seq_walk_index <= {`GBF_EVENTS_W{1'b0}};
      seq_walk_issue <= 1'b0;
      seq_evt_pipe   <= {TBL_READ{1'b0}};
      seq_grp_pipe   <= {TBL_READ{1'b0}};
      seq_grp_id_s1  <= {`GBF_GROUP_W{1'b0}};
      seq_grp_id_s2  <= {`GBF_GROUP_W{1'b0}};
    end else begin
      if (seq_chk_start) begin
        seq_walk_count <= cfg_events;
        seq_walk_index <= {`GBF_EVENTS_W{1'b0}};
        seq_walk_issue <= seq_walk_tables && !field_fail;
      end else if (seq_walk_issue) begin
        seq_walk_index <= seq_walk_index + ONE_EVENT;
        if (seq_walk_index + ONE_EVENT == seq_walk_count || seq_phase != PH_WALK)
          seq_walk_issue <= 1'b0;
      end
      seq_evt_pipe  <= {seq_evt_pipe[TBL_READ-2:0], seq_walk_issue && seq_phase == PH_WALK};
      seq_grp_pipe  <= {seq_grp_pipe[TBL_READ-2:0], seq_evt_group_rd};
      seq_grp_id_s1 <= seq_chk_grp_addr;
      seq_grp_id_s2 <= seq_grp_id_s1;
    end
  end

  // Register each line group of the walk
  reg seq_a1_valid;
  reg [`GBF_GROUP_W-1:0] seq_a1_group;
  reg [`GBF_ANGLE_W-1:0] seq_a1_az0;
  reg [`GBF_ANGLE_W-1:0] seq_a1_el0;
  reg [`GBF_LINE_W-1:0] seq_a1_width;
  reg [`GBF_LINE_W-1:0] seq_a1_height;
  reg [AREA_W-1:0] seq_a1_area;
  reg [EDGE_W-1:0] seq_a1_az_end;
  reg [EDGE_W-1:0] seq_a1_el_end;
  reg [EDGE_W-1:0] seq_a1_az_limit;
  reg [EDGE_W-1:0] seq_a1_el_limit;
  wire [`GBF_ANGLE_W-1:0] grp_az0 = seq_grp_rd_data[GBF_GROUP_AZ0_LSB+:`GBF_ANGLE_W];
  wire [`GBF_ANGLE_W-1:0] grp_el0 = seq_grp_rd_data[GBF_GROUP_EL0_LSB+:`GBF_ANGLE_W];
  wire [`GBF_LINE_W-1:0] grp_width = seq_grp_rd_data[GBF_GROUP_WIDTH_LSB+:`GBF_LINE_W];
  wire [`GBF_LINE_W-1:0] grp_height = seq_grp_rd_data[GBF_GROUP_HEIGHT_LSB+:`GBF_LINE_W];
  wire [EDGE_W-1:0] grp_az_limit = {{EDGE_W - `GBF_ANGLE_W{1'b0}}, grp_az0} + {1'b0, grp_width};
  wire [EDGE_W-1:0] grp_el_limit = {{EDGE_W - `GBF_ANGLE_W{1'b0}}, grp_el0} + {1'b0, grp_height};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_a1_valid <= 1'b0;
      seq_a1_group <= {`GBF_GROUP_W{1'b0}};
      seq_a1_az0 <= {`GBF_ANGLE_W{1'b0}};
      seq_a1_el0 <= {`GBF_ANGLE_W{1'b0}};
      seq_a1_width <= {`GBF_LINE_W{1'b0}};
      seq_a1_height <= {`GBF_LINE_W{1'b0}};
      seq_a1_area <= {AREA_W{1'b0}};
      seq_a1_az_end <= {EDGE_W{1'b0}};
      seq_a1_el_end <= {EDGE_W{1'b0}};
      seq_a1_az_limit <= {EDGE_W{1'b0}};
      seq_a1_el_limit <= {EDGE_W{1'b0}};
    end else begin
      seq_a1_valid <= seq_grp_ready && seq_phase == PH_WALK && !seq_grp_rd_dbe;
      seq_a1_group <= seq_grp_id_s2;
      seq_a1_az0 <= grp_az0;
      seq_a1_el0 <= grp_el0;
      seq_a1_width <= grp_width;
      seq_a1_height <= grp_height;
      seq_a1_area <= grp_width * grp_height;
      seq_a1_az_end <= grp_az_limit - ONE_EDGE;
      seq_a1_el_end <= grp_el_limit - ONE_EDGE;
      seq_a1_az_limit <= grp_az_limit;
      seq_a1_el_limit <= grp_el_limit;
    end
  end

  // Find the zone boundaries that a tile crosses
  reg  [  ZONES-2:0] seq_cross_az;
  reg  [  ZONES-2:0] seq_cross_el;
  wire [COORD_W-1:0] az_first = {{COORD_W - `GBF_ANGLE_W{1'b0}}, seq_a1_az0} << seq_zone_shift;
  wire [COORD_W-1:0] az_last = {{COORD_W - EDGE_W{1'b0}}, seq_a1_az_end} << seq_zone_shift;
  wire [COORD_W-1:0] el_first = {{COORD_W - `GBF_ANGLE_W{1'b0}}, seq_a1_el0} << seq_zone_shift;
  wire [COORD_W-1:0] el_last = {{COORD_W - EDGE_W{1'b0}}, seq_a1_el_end} << seq_zone_shift;

  always @(*) begin
    for (k = 1; k < ZONES; k = k + 1) begin
      seq_cross_az[k-1] = ({1'b0, seq_zone_az_k[k]} > az_first) && ({1'b0, seq_zone_az_k[k]} <= az_last);
      seq_cross_el[k-1] = ({1'b0, seq_zone_el_k[k]} > el_first) && ({1'b0, seq_zone_el_k[k]} <= el_last);
    end
  end

  // Check each line group against the lines and the zones
  reg                   seq_group_fail;
  reg                   seq_bounds_fail;
  reg                   seq_straddle;
  reg  [AREA_SUM_W-1:0] seq_area;
  reg                   seq_overlap;
  reg                   seq_walk_dbe;
  wire                  a1_empty = ~|seq_a1_width || ~|seq_a1_height;
  wire                  a1_new = !seq_used[seq_a1_group];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_group_fail <= 1'b0;
      seq_bounds_fail <= 1'b0;
      seq_straddle <= 1'b0;
      seq_area <= {AREA_SUM_W{1'b0}};
      seq_used <= {GBF_MAX_GROUPS{1'b0}};
      seq_walk_dbe <= 1'b0;
    end else if (seq_chk_start) begin
      seq_group_fail <= 1'b0;
      seq_bounds_fail <= 1'b0;
      seq_straddle <= 1'b0;
      seq_area <= {AREA_SUM_W{1'b0}};
      seq_used <= {GBF_MAX_GROUPS{1'b0}};
      seq_walk_dbe <= 1'b0;
    end else begin
      if ((seq_evt_ready && seq_evt_rd_dbe) || (seq_grp_ready && seq_phase == PH_WALK && seq_grp_rd_dbe) ||
          (seq_phase == PH_TILE && seq_grp_rd_dbe)) begin
        seq_walk_dbe <= 1'b1;
      end
      if (seq_a1_valid) begin
        if (seq_a1_area != {{AREA_W - `GBF_LINES_W{1'b0}}, cfg_lines}) seq_group_fail <= 1'b1;
        if (seq_a1_az_limit > {1'b0, grid_az} || seq_a1_el_limit > {1'b0, grid_el})
          seq_bounds_fail <= 1'b1;
        if (!a1_empty && ((seq_cross_az | seq_cross_el) & seq_zone_kmask) != {ZONES - 1{1'b0}})
          seq_straddle <= 1'b1;
        if (a1_new) begin
          seq_used[seq_a1_group] <= 1'b1;
          seq_area <= seq_area + {{AREA_SUM_W - AREA_W{1'b0}}, seq_a1_area};
        end
      end
    end
  end

  // Mark the cells of each used group once, in a bitmap of the line grid
  localparam integer MAP_ROWS = GBF_MAX_GRID_LINES;
  localparam integer MAP_W = GBF_MAX_GRID_LINES;
  reg [MAP_ROWS-1:0] seq_row_init;
  reg [MAP_W-1:0] seq_tile_mask;
  reg [LINE_INDEX_W-1:0] seq_row;
  reg [`GBF_LINE_W-1:0] seq_rows_left;
  reg seq_map_s1;
  reg [LINE_INDEX_W-1:0] seq_map_row_s1;
  wire [MAP_W-1:0] seq_map_rd_data;
  wire [MAP_W-1:0] seq_map_old = seq_row_init[seq_map_row_s1] ? seq_map_rd_data : {MAP_W{1'b0}};
  wire seq_map_rd = seq_phase == PH_ROWS;
  wire seq_tables_read = seq_walk_tables && !seq_field_fail;
  wire seq_tile_run = zone_mode && seq_tables_read;
  wire seq_tiled = !seq_bounds_fail && !seq_straddle && seq_area == {{AREA_SUM_W - AREA_W{1'b0}}, seq_grid_area};

  gbf_ram_1r1w #(
      .WIDTH(MAP_W),
      .DEPTH(MAP_ROWS)
  ) u_map (
      .clk    (clk),
      .wr_en  (seq_map_s1),
      .wr_addr(seq_map_row_s1),
      .wr_data(seq_map_old | seq_tile_mask),
      .rd_en  (seq_map_rd),
      .rd_addr(seq_row),
      .rd_data(seq_map_rd_data)
  );

  // Sequence the phases
  reg [1:0] seq_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_phase <= PH_IDLE;
      seq_chk_done <= 1'b0;
      seq_chk_detail <= {`GBF_CE_W{1'b0}};
      seq_chk_dbe <= 1'b0;
      seq_scan_group <= {`GBF_GROUP_W + 1{1'b0}};
      seq_row_init <= {MAP_ROWS{1'b0}};
      seq_tile_mask <= {MAP_W{1'b0}};
      seq_row <= {LINE_INDEX_W{1'b0}};
      seq_rows_left <= {`GBF_LINE_W{1'b0}};
      seq_map_s1 <= 1'b0;
      seq_map_row_s1 <= {LINE_INDEX_W{1'b0}};
      seq_overlap <= 1'b0;
      seq_wait <= 2'd0;
    end else begin
      seq_chk_done <= 1'b0;
      seq_map_s1 <= seq_map_rd;
      seq_map_row_s1 <= seq_row;
      if (seq_map_s1) begin
        seq_row_init[seq_map_row_s1] <= 1'b1;
        if ((seq_map_old & seq_tile_mask) != {MAP_W{1'b0}}) seq_overlap <= 1'b1;
      end
      case (seq_phase)
        PH_IDLE: begin
          if (seq_chk_start) begin
            seq_phase <= PH_WALK;
            seq_overlap <= 1'b0;
            seq_row_init <= {MAP_ROWS{1'b0}};
            seq_wait <= 2'd3;
          end
        end
        PH_WALK: begin
          // Wait for the radius check, then for the last group of the walk
          if (seq_wait != 2'd0) begin
            seq_wait <= seq_wait - 2'd1;
          end else if (seq_walk_dbe) begin
            seq_phase <= PH_DONE;
          end else if (!seq_walk_issue && seq_evt_pipe == {TBL_READ{1'b0}} &&
                       seq_grp_pipe == {TBL_READ{1'b0}} && !seq_a1_valid) begin
            seq_scan_group <= {`GBF_GROUP_W + 1{1'b0}};
            seq_phase <= seq_tile_run ? PH_SCAN : PH_DONE;
          end
        end
        PH_SCAN: begin
          if (scan_done) begin
            seq_phase <= PH_DONE;
          end else if (seq_scan_used) begin
            seq_phase <= PH_WAIT;
          end else begin
            seq_scan_group <= seq_scan_group + ONE_GROUP;
          end
        end
        PH_WAIT:  seq_phase <= PH_TILE;
        PH_TILE: begin
          if (seq_grp_rd_dbe) begin
            seq_phase <= PH_DONE;
          end else begin
            seq_tile_mask <= ((ONE_CELL << grp_width) - ONE_CELL) << grp_az0;
            seq_row <= grp_el0;
            seq_rows_left <= grp_height;
            seq_scan_group <= seq_scan_group + ONE_GROUP;
            seq_phase <= ~|grp_height ? PH_FLUSH : PH_ROWS;
          end
        end
        PH_ROWS: begin
          seq_row <= seq_row + ONE_ROW;
          seq_rows_left <= seq_rows_left - ONE_LINE;
          if (seq_rows_left == ONE_LINE) seq_phase <= PH_FLUSH;
        end
        PH_FLUSH: seq_phase <= PH_SCAN;
        default: begin
          seq_phase <= PH_IDLE;
          seq_chk_done <= 1'b1;
          seq_chk_dbe <= seq_walk_dbe;
          seq_chk_detail <= {
            seq_field_fail || seq_group_fail || seq_radius_fail,
            seq_tables_fail,
            seq_tile_run && (!seq_tiled || seq_overlap),
            seq_window_fail,
            seq_issue_fail
          };
        end
      endcase
    end
  end

endmodule
