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

  localparam integer ROW_FETCH = GBF_QUAD / 16;
  localparam [7:0] ROW_FETCH_CLOCKS = ROW_FETCH[7:0];
  localparam [11:0] DEPTH = GBF_D[11:0];
  localparam [4:0] MAX_PASSES = 5'd25;
  localparam [8:0] MAX_EVENTS = 9'd256;
  localparam [7:0] MAX_LINES = 8'd128;
  localparam [9:0] MAX_NAPPES = 10'd512;
  localparam [13:0] MAX_SAMPLES = 14'd8192;
  localparam [6:0] MAX_GRID = 7'd64;
  localparam integer TBL_READ = 2;
  localparam [3:0] MAX_ENV_SHIFT = 4'd10;
  localparam [8:0] ROW_WAIT_CLOCKS = ROW_FETCH[8:0] + 9'd7;

  // Phases
  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_WALK = 3'd1;
  localparam [2:0] PH_SCAN = 3'd2;
  localparam [2:0] PH_WAIT = 3'd3;
  localparam [2:0] PH_TILE = 3'd4;
  localparam [2:0] PH_ROWS = 3'd5;
  localparam [2:0] PH_FLUSH = 3'd6;
  localparam [2:0] PH_DONE = 3'd7;

  reg [2:0] seq_phase;
  wire [6:0] grid_az = cfg_grid[6:0];
  wire [6:0] grid_el = cfg_grid[13:7];
  wire zone_mode = cfg_mode == GBF_MODE_ZONE;

  // Check the fields in the clock after the start
  reg seq_issue_fail;
  reg seq_window_fail;
  reg seq_field_fail;
  reg seq_tables_fail;
  reg [21:0] seq_radius_step;
  reg seq_radius_s1;
  reg seq_radius_fail;
  reg [13:0] seq_grid_area;
  reg [9:0] seq_zone_az_k[1:7];
  reg [9:0] seq_zone_el_k[1:7];
  reg [1:0] seq_zone_shift;
  reg [6:0] seq_zone_kmask;
  wire [7:0] issue_lines = (cfg_lines > ROW_FETCH_CLOCKS) ? cfg_lines : ROW_FETCH_CLOCKS;
  wire [8:0] issue_sum = {1'b0, issue_lines} + 9'd4;

  // A group of one or two lines issues its nappe before the next row is
  // fetched, so the nappe takes QUAD / 16 + 7 - L clocks in all.
  wire [8:0] issue_row_wait = ({1'b0, cfg_lines} < ROW_WAIT_CLOCKS) ?
      ROW_WAIT_CLOCKS - {1'b0, cfg_lines} : 9'd0;
  wire [8:0] issue_clocks = (issue_row_wait > issue_sum) ? issue_row_wait : issue_sum;
  wire [9:0] issue_need = {issue_clocks, 1'b0};
  wire [11:0] window_need = {1'b0, cfg_span} + {3'd0, cfg_step[12:4]} + {11'd0, cfg_step[3:0] != 4'd0} +
      12'd40 + {7'd0, cfg_skew[7:3]} + {11'd0, cfg_skew[2:0] != 3'd0};
  wire       field_fail = cfg_mode > GBF_MODE_COMPOUND || cfg_zone > 2'd2 ||
      cfg_passes == 5'd0 || cfg_passes > MAX_PASSES || cfg_events == 9'd0 || cfg_events > MAX_EVENTS ||
      cfg_lines == 8'd0 || cfg_lines > MAX_LINES || cfg_nappes == 10'd0 || cfg_nappes > MAX_NAPPES ||
      cfg_samples == 14'd0 || cfg_samples > MAX_SAMPLES || cfg_samples[3:0] != 4'd0 ||
      cfg_span == 11'd0 || {1'b0, cfg_span} > DEPTH || cfg_vol_ring < 3'd2 || cfg_vol_ring > 3'd4 ||
      grid_az == 7'd0 || grid_az > MAX_GRID || grid_el == 7'd0 || grid_el > MAX_GRID ||
      {cfg_span, 1'b0} < {4'd0, cfg_lines} || {cfg_samples, 1'b0} < {7'd0, cfg_lines} ||
      cfg_op > GBF_OP_MIN || cfg_env_shift > MAX_ENV_SHIFT || cfg_trig_timeout == 24'd0 ||
      cfg_evt_timeout == 32'd0 || cfg_vol_low != 8'd0 || {1'b0, cfg_planes[5:0]} >= grid_el ||
      {1'b0, cfg_planes[11:6]} >= grid_az;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_issue_fail  <= 1'b0;
      seq_window_fail <= 1'b0;
      seq_field_fail  <= 1'b0;
      seq_tables_fail <= 1'b0;
      seq_radius_step <= 22'd0;
      seq_radius_s1   <= 1'b0;
      seq_radius_fail <= 1'b0;
      seq_grid_area   <= 14'd0;
      seq_zone_shift  <= 2'd1;
      seq_zone_kmask  <= 7'd0;
      for (k = 1; k < 8; k = k + 1) begin
        seq_zone_az_k[k] <= 10'd0;
        seq_zone_el_k[k] <= 10'd0;
      end
    end else if (seq_chk_start) begin
      seq_issue_fail  <= cfg_step < {3'd0, issue_need};
      seq_window_fail <= window_need > DEPTH;
      seq_field_fail  <= field_fail;
      seq_tables_fail <= reg_tbl_valid != 8'hFF;
      seq_radius_step <= {12'd0, cfg_nappes - 10'd1} * {10'd0, cfg_dr};
      seq_radius_s1   <= 1'b1;
      seq_grid_area   <= {7'd0, grid_az} * {7'd0, grid_el};
      case (cfg_zone)
        2'd0: begin
          seq_zone_shift <= 2'd1;
          seq_zone_kmask <= 7'b0000001;
        end
        2'd1: begin
          seq_zone_shift <= 2'd2;
          seq_zone_kmask <= 7'b0000111;
        end
        default: begin
          seq_zone_shift <= 2'd3;
          seq_zone_kmask <= 7'b1111111;
        end
      endcase
      for (k = 1; k < 8; k = k + 1) begin
        seq_zone_az_k[k] <= {3'd0, grid_az} * {7'd0, k[2:0]};
        seq_zone_el_k[k] <= {3'd0, grid_el} * {7'd0, k[2:0]};
      end
    end else begin
      seq_radius_s1 <= 1'b0;
      if (seq_radius_s1) seq_radius_fail <= {7'd0, cfg_r0} + {1'b0, seq_radius_step} > 23'h00FFFF;
    end
  end

  // Walk the event list, one entry per clock. An invalid field skips the
  // walk, because EVENTS past the loaded entries would read words that were
  // never written and stop the engine on a double-bit error.
  reg [8:0] seq_walk_count;
  reg [8:0] seq_walk_index;
  reg seq_walk_issue;
  wire seq_walk_tables = reg_tbl_valid[GBF_TBL_EVENT[2:0]] && reg_tbl_valid[GBF_TBL_GROUP[2:0]];
  reg [TBL_READ-1:0] seq_evt_pipe;
  reg [TBL_READ-1:0] seq_grp_pipe;
  reg [7:0] seq_grp_id_s1;
  reg [7:0] seq_grp_id_s2;
  wire seq_evt_ready = seq_evt_pipe[TBL_READ-1];
  wire seq_grp_ready = seq_grp_pipe[TBL_READ-1];

  // Scan the used groups for the tiling. The scan runs in full whenever the
  // tables are read in zone mode, also after a straddle or an overlap, so the
  // check time depends on the configuration alone.
  reg [8:0] seq_scan_group;
  reg [255:0] seq_used;
  wire seq_scan_used = seq_used[seq_scan_group[7:0]];

  assign seq_chk_evt_rd = seq_walk_issue;
  assign seq_chk_evt_addr = seq_walk_index[7:0];
  assign seq_chk_grp_rd   = seq_evt_ready || (seq_phase == PH_SCAN && !seq_scan_group[8] && seq_scan_used);
  assign seq_chk_grp_addr = seq_evt_ready ? seq_evt_rd_data[7:0] : seq_scan_group[7:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_walk_count <= 9'd0;
      seq_walk_index <= 9'd0;
      seq_walk_issue <= 1'b0;
      seq_evt_pipe   <= {TBL_READ{1'b0}};
      seq_grp_pipe   <= {TBL_READ{1'b0}};
      seq_grp_id_s1  <= 8'd0;
      seq_grp_id_s2  <= 8'd0;
    end else begin
      if (seq_chk_start) begin
        seq_walk_count <= cfg_events;
        seq_walk_index <= 9'd0;
        seq_walk_issue <= seq_walk_tables && !field_fail;
      end else if (seq_walk_issue) begin
        seq_walk_index <= seq_walk_index + 9'd1;
        if (seq_walk_index + 9'd1 == seq_walk_count || seq_phase != PH_WALK) seq_walk_issue <= 1'b0;
      end
      seq_evt_pipe  <= {seq_evt_pipe[TBL_READ-2:0], seq_walk_issue && seq_phase == PH_WALK};
      seq_grp_pipe  <= {seq_grp_pipe[TBL_READ-2:0], seq_evt_ready && !seq_evt_rd_dbe};
      seq_grp_id_s1 <= seq_chk_grp_addr;
      seq_grp_id_s2 <= seq_grp_id_s1;
    end
  end

  // Register each line group of the walk
  reg         seq_a1_valid;
  reg  [ 7:0] seq_a1_group;
  reg  [ 5:0] seq_a1_az0;
  reg  [ 5:0] seq_a1_el0;
  reg  [ 6:0] seq_a1_width;
  reg  [ 6:0] seq_a1_height;
  reg  [13:0] seq_a1_area;
  reg  [ 7:0] seq_a1_az_end;
  reg  [ 7:0] seq_a1_el_end;
  reg  [ 7:0] seq_a1_az_limit;
  reg  [ 7:0] seq_a1_el_limit;
  wire [ 5:0] grp_az0 = seq_grp_rd_data[5:0];
  wire [ 5:0] grp_el0 = seq_grp_rd_data[11:6];
  wire [ 6:0] grp_width = seq_grp_rd_data[18:12];
  wire [ 6:0] grp_height = seq_grp_rd_data[25:19];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_a1_valid <= 1'b0;
      seq_a1_group <= 8'd0;
      seq_a1_az0 <= 6'd0;
      seq_a1_el0 <= 6'd0;
      seq_a1_width <= 7'd0;
      seq_a1_height <= 7'd0;
      seq_a1_area <= 14'd0;
      seq_a1_az_end <= 8'd0;
      seq_a1_el_end <= 8'd0;
      seq_a1_az_limit <= 8'd0;
      seq_a1_el_limit <= 8'd0;
    end else begin
      seq_a1_valid <= seq_grp_ready && seq_phase == PH_WALK && !seq_grp_rd_dbe;
      seq_a1_group <= seq_grp_id_s2;
      seq_a1_az0 <= grp_az0;
      seq_a1_el0 <= grp_el0;
      seq_a1_width <= grp_width;
      seq_a1_height <= grp_height;
      seq_a1_area <= grp_width * grp_height;
      seq_a1_az_end <= {2'd0, grp_az0} + {1'b0, grp_width} - 8'd1;
      seq_a1_el_end <= {2'd0, grp_el0} + {1'b0, grp_height} - 8'd1;
      seq_a1_az_limit <= {2'd0, grp_az0} + {1'b0, grp_width};
      seq_a1_el_limit <= {2'd0, grp_el0} + {1'b0, grp_height};
    end
  end

  // Find the zone boundaries that a tile crosses
  reg  [ 6:0] seq_cross_az;
  reg  [ 6:0] seq_cross_el;
  wire [10:0] az_first = {5'd0, seq_a1_az0} << seq_zone_shift;
  wire [10:0] az_last = {3'd0, seq_a1_az_end} << seq_zone_shift;
  wire [10:0] el_first = {5'd0, seq_a1_el0} << seq_zone_shift;
  wire [10:0] el_last = {3'd0, seq_a1_el_end} << seq_zone_shift;

  always @(*) begin
    for (k = 1; k < 8; k = k + 1) begin
      seq_cross_az[k-1] = ({1'b0, seq_zone_az_k[k]} > az_first) && ({1'b0, seq_zone_az_k[k]} <= az_last);
      seq_cross_el[k-1] = ({1'b0, seq_zone_el_k[k]} > el_first) && ({1'b0, seq_zone_el_k[k]} <= el_last);
    end
  end

  // Check each line group against the lines and the zones
  reg         seq_group_fail;
  reg         seq_bounds_fail;
  reg         seq_straddle;
  reg  [21:0] seq_area;
  reg         seq_overlap;
  reg         seq_walk_dbe;
  wire        a1_empty = seq_a1_width == 7'd0 || seq_a1_height == 7'd0;
  wire        a1_new = !seq_used[seq_a1_group];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_group_fail <= 1'b0;
      seq_bounds_fail <= 1'b0;
      seq_straddle <= 1'b0;
      seq_area <= 22'd0;
      seq_used <= 256'd0;
      seq_walk_dbe <= 1'b0;
    end else if (seq_chk_start) begin
      seq_group_fail <= 1'b0;
      seq_bounds_fail <= 1'b0;
      seq_straddle <= 1'b0;
      seq_area <= 22'd0;
      seq_used <= 256'd0;
      seq_walk_dbe <= 1'b0;
    end else begin
      if ((seq_evt_ready && seq_evt_rd_dbe) || (seq_grp_ready && seq_phase == PH_WALK && seq_grp_rd_dbe) ||
          (seq_phase == PH_TILE && seq_grp_rd_dbe)) begin
        seq_walk_dbe <= 1'b1;
      end
      if (seq_a1_valid) begin
        if (seq_a1_area != {6'd0, cfg_lines}) seq_group_fail <= 1'b1;
        if (seq_a1_az_limit > {1'b0, grid_az} || seq_a1_el_limit > {1'b0, grid_el})
          seq_bounds_fail <= 1'b1;
        if (!a1_empty && ((seq_cross_az | seq_cross_el) & seq_zone_kmask) != 7'd0)
          seq_straddle <= 1'b1;
        if (a1_new) begin
          seq_used[seq_a1_group] <= 1'b1;
          seq_area <= seq_area + {8'd0, seq_a1_area};
        end
      end
    end
  end

  // Mark the cells of each used group once, in a bitmap of the line grid
  localparam integer MAP_ROWS = 64;
  reg [MAP_ROWS-1:0] seq_row_init;
  reg [63:0] seq_tile_mask;
  reg [5:0] seq_row;
  reg [6:0] seq_rows_left;
  reg seq_map_s1;
  reg [5:0] seq_map_row_s1;
  wire [63:0] seq_map_rd_data;
  wire [63:0] seq_map_old = seq_row_init[seq_map_row_s1] ? seq_map_rd_data : 64'd0;
  wire seq_map_rd = seq_phase == PH_ROWS;
  wire seq_tables_read = seq_walk_tables && !seq_field_fail;
  wire seq_tile_run = zone_mode && seq_tables_read;
  wire seq_tiled = !seq_bounds_fail && !seq_straddle && seq_area == {8'd0, seq_grid_area};

  gbf_ram_1r1w #(
      .WIDTH(64),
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
      seq_chk_detail <= 5'd0;
      seq_chk_dbe <= 1'b0;
      seq_scan_group <= 9'd0;
      seq_row_init <= {MAP_ROWS{1'b0}};
      seq_tile_mask <= 64'd0;
      seq_row <= 6'd0;
      seq_rows_left <= 7'd0;
      seq_map_s1 <= 1'b0;
      seq_map_row_s1 <= 6'd0;
      seq_overlap <= 1'b0;
      seq_wait <= 2'd0;
    end else begin
      seq_chk_done <= 1'b0;
      seq_map_s1 <= seq_map_rd;
      seq_map_row_s1 <= seq_row;
      if (seq_map_s1) begin
        seq_row_init[seq_map_row_s1] <= 1'b1;
        if ((seq_map_old & seq_tile_mask) != 64'd0) seq_overlap <= 1'b1;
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
            seq_scan_group <= 9'd0;
            seq_phase <= seq_tile_run ? PH_SCAN : PH_DONE;
          end
        end
        PH_SCAN: begin
          if (seq_scan_group[8]) begin
            seq_phase <= PH_DONE;
          end else if (seq_scan_used) begin
            seq_phase <= PH_WAIT;
          end else begin
            seq_scan_group <= seq_scan_group + 9'd1;
          end
        end
        PH_WAIT:  seq_phase <= PH_TILE;
        PH_TILE: begin
          if (seq_grp_rd_dbe) begin
            seq_phase <= PH_DONE;
          end else begin
            seq_tile_mask <= ((64'd1 << grp_width) - 64'd1) << grp_az0;
            seq_row <= grp_el0;
            seq_rows_left <= grp_height;
            seq_scan_group <= seq_scan_group + 9'd1;
            seq_phase <= (grp_height == 7'd0) ? PH_FLUSH : PH_ROWS;
          end
        end
        PH_ROWS: begin
          seq_row <= seq_row + 6'd1;
          seq_rows_left <= seq_rows_left - 7'd1;
          if (seq_rows_left == 7'd1) seq_phase <= PH_FLUSH;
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
