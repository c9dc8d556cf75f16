// Live view scan converter
`include "gbf_build.vh"

module gbf_scv (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [     `GBF_GRID_W-1:0] cfg_grid,
    input  wire [   `GBF_PLANES_W-1:0] cfg_planes,
    input  wire [   `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire [   `GBF_RADIUS_W-1:0] cfg_r0,
    input  wire                        cfg_lv_enable,
    input  wire [ `GBF_LV_SCALE_W-1:0] cfg_lv_nscale,
    input  wire [   `GBF_LV_POS_W-1:0] cfg_lv_az_x0,
    input  wire [   `GBF_LV_POS_W-1:0] cfg_lv_az_z0,
    input  wire [ `GBF_LV_PIXEL_W-1:0] cfg_lv_az_pixel,
    input  wire [ `GBF_LV_ANGLE_W-1:0] cfg_lv_az_a0,
    input  wire [ `GBF_LV_SCALE_W-1:0] cfg_lv_az_lscale,
    input  wire [   `GBF_LV_POS_W-1:0] cfg_lv_el_x0,
    input  wire [   `GBF_LV_POS_W-1:0] cfg_lv_el_z0,
    input  wire [ `GBF_LV_PIXEL_W-1:0] cfg_lv_el_pixel,
    input  wire [ `GBF_LV_ANGLE_W-1:0] cfg_lv_el_a0,
    input  wire [ `GBF_LV_SCALE_W-1:0] cfg_lv_el_lscale,
    input  wire                        seq_vol_start,
    input  wire                        seq_vol_aborted,
    input  wire                        seq_evt_start,
    input  wire [    `GBF_GROUP_W-1:0] seq_evt_brick,
    input  wire [    `GBF_ANGLE_W-1:0] seq_evt_az0,
    input  wire [    `GBF_ANGLE_W-1:0] seq_evt_el0,
    input  wire [     `GBF_LINE_W-1:0] seq_evt_width,
    input  wire [     `GBF_LINE_W-1:0] seq_evt_height,
    input  wire [ `GBF_MAX_GROUPS-1:0] seq_group_valid,
    input  wire                        cmp_vol_done,
    input  wire                        cmp_fin_valid,
    input  wire [    `GBF_GROUP_W-1:0] cmp_fin_group,
    input  wire [    `GBF_NAPPE_W-1:0] cmp_fin_nappe,
    input  wire [     `GBF_LINE_W-1:0] cmp_fin_line,
    input  wire [      `GBF_VOX_W-1:0] cmp_fin_voxel,
    output wire [      `GBF_VOX_W-1:0] m_axis_tdata,
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire                        m_axis_tlast,
    output wire                        m_axis_tuser,
    output wire                        m_axis_tid,
    output wire [`GBF_AXIL_DATA_W-1:0] scv_status,
    output wire [ `GBF_LV_COUNT_W-1:0] scv_dropped
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer TWO_PLANES = (GBF_ROWS > 1) ? 1 : 0;
  localparam integer PIX_W = 9;
  localparam [PIX_W-1:0] PIX_LAST = {PIX_W{1'b1}};
  localparam [PIX_W-1:0] PIX_ONE = 1;
  localparam integer POS_W = `GBF_LV_POS_W;
  localparam integer PITCH_W = `GBF_LV_PIXEL_W;
  localparam integer COORD_W = GBF_LV_COORD_W;
  localparam integer TAG_W = GBF_LV_TAG_W;
  localparam integer TAG_EL = 0;
  localparam integer TAG_LAST = 1;
  localparam integer TAG_USER = 2;
  localparam integer TAG_FINAL = 3;
  localparam integer FIFO_AW = 6;
  localparam integer FIFO_DEPTH = 1 << FIFO_AW;
  localparam integer ENTRY_W = GBF_LV_ENTRY_W;
  localparam [FIFO_AW:0] FIFO_FULL = FIFO_DEPTH[FIFO_AW:0];
  localparam integer GEOM_W = GBF_LV_GEOM_W;
  localparam integer CHUNK = 16;
  localparam integer CHUNK_W = 4;
  localparam integer CHUNKS = GBF_MAX_GROUPS / CHUNK;
  localparam integer LINES = GBF_LV_MAX_LINES;
  localparam [LINES-1:0] ALL_LINES = {LINES{1'b1}};
  localparam [LINES-1:0] NO_LINES = {LINES{1'b0}};
  localparam integer END_W = GBF_LINE_W + 1;
  localparam [GBF_LV_COUNT_W-1:0] COUNT_ONE = 1;

  integer                        chunk;
  integer                        position;

  // Volume being captured
  reg                            scv_f_enable;
  reg     [     `GBF_GRID_W-1:0] scv_f_grid;
  reg     [   `GBF_PLANES_W-1:0] scv_f_planes;
  reg     [   `GBF_NAPPES_W-1:0] scv_f_nappes;
  reg     [   `GBF_RADIUS_W-1:0] scv_f_r0;
  reg     [ `GBF_LV_SCALE_W-1:0] scv_f_nscale;
  reg     [   `GBF_LV_POS_W-1:0] scv_f_az_x0;
  reg     [   `GBF_LV_POS_W-1:0] scv_f_az_z0;
  reg     [ `GBF_LV_PIXEL_W-1:0] scv_f_az_pixel;
  reg     [ `GBF_LV_ANGLE_W-1:0] scv_f_az_a0;
  reg     [ `GBF_LV_SCALE_W-1:0] scv_f_az_lscale;
  reg     [   `GBF_LV_POS_W-1:0] scv_f_el_x0;
  reg     [   `GBF_LV_POS_W-1:0] scv_f_el_z0;
  reg     [ `GBF_LV_PIXEL_W-1:0] scv_f_el_pixel;
  reg     [ `GBF_LV_ANGLE_W-1:0] scv_f_el_a0;
  reg     [ `GBF_LV_SCALE_W-1:0] scv_f_el_lscale;
  reg     [GBF_LV_MAX_LINES-1:0] scv_f_az_valid;
  reg     [GBF_LV_MAX_LINES-1:0] scv_f_el_valid;
  reg                            scv_fill_buf;

  // Volume being converted
  reg     [     `GBF_GRID_W-1:0] scv_c_grid;
  reg     [   `GBF_NAPPES_W-1:0] scv_c_nappes;
  reg     [   `GBF_RADIUS_W-1:0] scv_c_r0;
  reg     [ `GBF_LV_SCALE_W-1:0] scv_c_nscale;
  reg     [   `GBF_LV_POS_W-1:0] scv_c_el_x0;
  reg     [   `GBF_LV_POS_W-1:0] scv_c_el_z0;
  reg     [ `GBF_LV_PIXEL_W-1:0] scv_c_az_pixel;
  reg     [ `GBF_LV_PIXEL_W-1:0] scv_c_el_pixel;
  reg     [   `GBF_LV_POS_W-1:0] scv_c_az_x0;
  reg     [ `GBF_LV_ANGLE_W-1:0] scv_c_az_a0;
  reg     [ `GBF_LV_SCALE_W-1:0] scv_c_az_lscale;
  reg     [ `GBF_LV_ANGLE_W-1:0] scv_c_el_a0;
  reg     [ `GBF_LV_SCALE_W-1:0] scv_c_el_lscale;
  reg     [GBF_LV_MAX_LINES-1:0] scv_c_az_valid;
  reg     [GBF_LV_MAX_LINES-1:0] scv_c_el_valid;
  reg                            scv_conv_buf;
  reg                            scv_busy;
  reg     [  GBF_LV_COUNT_W-1:0] scv_vol_count;
  wire    [  GBF_LV_COUNT_W-1:0] scv_drop_count;

  // Line valid bits
  reg     [  GBF_MAX_GROUPS-1:0] scv_grp_seen;
  wire    [  GBF_MAX_GROUPS-1:0] scv_grp_diff;
  reg     [          CHUNKS-1:0] scv_chunk_hit;
  reg     [          CHUNKS-1:0] scv_chunk_set;
  reg     [  CHUNKS*CHUNK_W-1:0] scv_chunk_index;
  reg     [  CHUNKS*CHUNK_W-1:0] scv_chunk_index_next;
  reg     [     GBF_GROUP_W-1:0] scv_chg_group_next;
  reg                            scv_chg_valid;
  reg                            scv_chg_set;
  reg     [     GBF_GROUP_W-1:0] scv_chg_group;
  reg                            scv_look_valid;
  reg                            scv_look_set;
  reg                            scv_look_fwd;
  reg     [          GEOM_W-1:0] scv_look_fwd_geom;
  wire    [          GEOM_W-1:0] scv_geom_wr_data;
  wire    [          GEOM_W-1:0] scv_geom_rd_data;
  wire    [          GEOM_W-1:0] scv_geom;
  wire    [     GBF_ANGLE_W-1:0] scv_tile_az0;
  wire    [     GBF_ANGLE_W-1:0] scv_tile_el0;
  wire    [      GBF_LINE_W-1:0] scv_tile_width;
  wire    [      GBF_LINE_W-1:0] scv_tile_height;
  wire    [   GBF_LV_LINE_W-1:0] scv_az_plane;
  wire    [   GBF_LV_LINE_W-1:0] scv_el_plane;
  wire    [           END_W-1:0] scv_grp_az_end;
  wire    [           END_W-1:0] scv_grp_el_end;
  wire                           scv_grp_in_az;
  wire                           scv_grp_in_el;
  reg                            scv_span_valid;
  reg                            scv_span_set;
  reg     [GBF_LV_MAX_LINES-1:0] scv_az_span;
  reg     [GBF_LV_MAX_LINES-1:0] scv_el_span;

  // Pixel issue
  reg                            scv_issuing;
  reg                            scv_plane;
  reg     [           PIX_W-1:0] scv_px;
  reg     [           PIX_W-1:0] scv_py;
  reg     [         COORD_W-1:0] scv_px_x;
  reg     [         COORD_W-1:0] scv_px_z;
  reg     [           FIFO_AW:0] scv_reserved;
  wire                           scv_issue;
  wire    [           TAG_W-1:0] scv_issue_tag;
  wire    [ `GBF_LV_PIXEL_W-1:0] scv_pitch;
  wire    [   `GBF_LV_POS_W-1:0] scv_next_x0;

  // Capture and plane buffers
  wire                           cap_az_we;
  wire                           cap_el_we;
  wire                           cap_wr_buf;
  wire    [     GBF_NAPPE_W-1:0] cap_wr_nappe;
  wire    [   GBF_LV_LINE_W-1:0] cap_az_line;
  wire    [   GBF_LV_LINE_W-1:0] cap_el_line;
  wire    [       GBF_VOX_W-1:0] cap_wr_voxel;
  wire                           scv_rd_en;
  wire    [     GBF_NAPPE_W-1:0] scv_rd_nappe;
  wire    [   GBF_LV_LINE_W-1:0] scv_rd_line;
  wire    [       GBF_VOX_W-1:0] scv_az_v00;
  wire    [       GBF_VOX_W-1:0] scv_az_v01;
  wire    [       GBF_VOX_W-1:0] scv_az_v10;
  wire    [       GBF_VOX_W-1:0] scv_az_v11;
  wire    [       GBF_VOX_W-1:0] scv_el_v00;
  wire    [       GBF_VOX_W-1:0] scv_el_v01;
  wire    [       GBF_VOX_W-1:0] scv_el_v10;
  wire    [       GBF_VOX_W-1:0] scv_el_v11;

  // Conversion pipeline
  wire                           map_valid;
  wire    [           TAG_W-1:0] map_tag;
  wire                           map_zero;
  wire    [     GBF_NAPPE_W-1:0] map_nappe;
  wire    [   GBF_LV_FRAC_W-1:0] map_nappe_frac;
  wire    [   GBF_LV_LINE_W-1:0] map_line;
  wire    [   GBF_LV_FRAC_W-1:0] map_line_frac;
  wire                           pix_valid;
  wire    [           TAG_W-1:0] pix_tag;
  wire    [       GBF_VOX_W-1:0] pix_data;

  // Output FIFO
  wire    [           FIFO_AW:0] scv_fifo_count;
  wire    [         ENTRY_W-1:0] scv_head;
  wire    [           TAG_W-1:0] scv_head_tag;
  wire                           scv_pop;
  wire                           scv_last_xfer;
  wire                           scv_done_ok;
  wire                           scv_take;
  wire                           scv_drop;

  // Latch the working set when a volume starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_f_enable <= 1'b0;
      scv_f_grid <= {`GBF_GRID_W{1'b0}};
      scv_f_planes <= {`GBF_PLANES_W{1'b0}};
      scv_f_nappes <= {`GBF_NAPPES_W{1'b0}};
      scv_f_r0 <= {`GBF_RADIUS_W{1'b0}};
      scv_f_nscale <= {`GBF_LV_SCALE_W{1'b0}};
      scv_f_az_x0 <= {POS_W{1'b0}};
      scv_f_az_z0 <= {POS_W{1'b0}};
      scv_f_az_pixel <= {PITCH_W{1'b0}};
      scv_f_az_a0 <= {`GBF_LV_ANGLE_W{1'b0}};
      scv_f_az_lscale <= {`GBF_LV_SCALE_W{1'b0}};
      scv_f_el_x0 <= {POS_W{1'b0}};
      scv_f_el_z0 <= {POS_W{1'b0}};
      scv_f_el_pixel <= {PITCH_W{1'b0}};
      scv_f_el_a0 <= {`GBF_LV_ANGLE_W{1'b0}};
      scv_f_el_lscale <= {`GBF_LV_SCALE_W{1'b0}};
    end else if (seq_vol_start) begin
      scv_f_enable <= cfg_lv_enable;
      scv_f_grid <= cfg_grid;
      scv_f_planes <= cfg_planes;
      scv_f_nappes <= cfg_nappes;
      scv_f_r0 <= cfg_r0;
      scv_f_nscale <= cfg_lv_nscale;
      scv_f_az_x0 <= cfg_lv_az_x0;
      scv_f_az_z0 <= cfg_lv_az_z0;
      scv_f_az_pixel <= cfg_lv_az_pixel;
      scv_f_az_a0 <= cfg_lv_az_a0;
      scv_f_az_lscale <= cfg_lv_az_lscale;
      scv_f_el_x0 <= cfg_lv_el_x0;
      scv_f_el_z0 <= cfg_lv_el_z0;
      scv_f_el_pixel <= cfg_lv_el_pixel;
      scv_f_el_a0 <= cfg_lv_el_a0;
      scv_f_el_lscale <= cfg_lv_el_lscale;
    end
  end

  // Record each group's tile when its event starts
  assign scv_geom_wr_data = {seq_evt_height, seq_evt_width, seq_evt_el0, seq_evt_az0};

  gbf_ram_1r1w #(
      .WIDTH(GEOM_W),
      .DEPTH(GBF_MAX_GROUPS)
  ) u_grp_geom (
      .clk    (clk),
      .wr_en  (seq_evt_start),
      .wr_addr(seq_evt_brick),
      .wr_data(scv_geom_wr_data),
      .rd_en  (scv_chg_valid),
      .rd_addr(scv_chg_group),
      .rd_data(scv_geom_rd_data)
  );

  // Follow the header bits. The sequencer changes one bit per clock, except
  // for the clear at a volume start, so each chunk is encoded as one-hot.
  assign scv_grp_diff = seq_group_valid ^ scv_grp_seen;

  always @(*) begin
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      scv_chunk_index_next[chunk*CHUNK_W+:CHUNK_W] = {CHUNK_W{1'b0}};
      for (position = 0; position < CHUNK; position = position + 1) begin
        if (scv_grp_diff[chunk*CHUNK+position]) begin
          scv_chunk_index_next[chunk*CHUNK_W+:CHUNK_W] =
              scv_chunk_index_next[chunk*CHUNK_W+:CHUNK_W] | position[CHUNK_W-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_grp_seen <= {GBF_MAX_GROUPS{1'b0}};
      scv_chunk_hit <= {CHUNKS{1'b0}};
      scv_chunk_set <= {CHUNKS{1'b0}};
      scv_chunk_index <= {(CHUNKS * CHUNK_W) {1'b0}};
    end else begin
      scv_grp_seen <= seq_group_valid;
      scv_chunk_index <= scv_chunk_index_next;
      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
        scv_chunk_hit[chunk] <= !seq_vol_start && |scv_grp_diff[chunk*CHUNK+:CHUNK];
        scv_chunk_set[chunk] <= |(scv_grp_diff[chunk*CHUNK+:CHUNK] &
                                  seq_group_valid[chunk*CHUNK+:CHUNK]);
      end
    end
  end

  // Pick the chunk
  always @(*) begin
    scv_chg_group_next = {GBF_GROUP_W{1'b0}};
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      if (scv_chunk_hit[chunk]) begin
        scv_chg_group_next = scv_chg_group_next |
            {chunk[GBF_GROUP_W-CHUNK_W-1:0], scv_chunk_index[chunk*CHUNK_W+:CHUNK_W]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_chg_valid <= 1'b0;
      scv_chg_set   <= 1'b0;
      scv_chg_group <= {GBF_GROUP_W{1'b0}};
    end else begin
      scv_chg_valid <= !seq_vol_start && |scv_chunk_hit;
      scv_chg_set   <= |scv_chunk_set;
      scv_chg_group <= scv_chg_group_next;
    end
  end

  // Look up the group's tile. The macro leaves a read of the row being written
  // undefined, so a tile written in the same clock is forwarded.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_look_valid <= 1'b0;
      scv_look_set <= 1'b0;
      scv_look_fwd <= 1'b0;
      scv_look_fwd_geom <= {GEOM_W{1'b0}};
    end else begin
      scv_look_valid <= scv_chg_valid && !seq_vol_start;
      scv_look_set <= scv_chg_set;
      scv_look_fwd <= seq_evt_start && seq_evt_brick == scv_chg_group;
      scv_look_fwd_geom <= scv_geom_wr_data;
    end
  end

  assign scv_geom = scv_look_fwd ? scv_look_fwd_geom : scv_geom_rd_data;

  // Unpack the tile and the plane indices
  assign scv_tile_az0 = scv_geom[GBF_LV_GEOM_AZ0_LSB+:GBF_ANGLE_W];
  assign scv_tile_el0 = scv_geom[GBF_LV_GEOM_EL0_LSB+:GBF_ANGLE_W];
  assign scv_tile_width = scv_geom[GBF_LV_GEOM_WIDTH_LSB+:GBF_LINE_W];
  assign scv_tile_height = scv_geom[GBF_LV_GEOM_HEIGHT_LSB+:GBF_LINE_W];
  assign scv_az_plane = scv_f_planes[GBF_PLANES_AZ_LSB+:GBF_LV_LINE_W];
  assign scv_el_plane = scv_f_planes[GBF_PLANES_EL_LSB+:GBF_LV_LINE_W];

  // Mask the tile's lines in each plane
  assign scv_grp_az_end = {{(END_W - GBF_ANGLE_W) {1'b0}}, scv_tile_az0} + {1'b0, scv_tile_width};
  assign scv_grp_el_end = {{(END_W - GBF_ANGLE_W) {1'b0}}, scv_tile_el0} + {1'b0, scv_tile_height};
  assign scv_grp_in_az = scv_az_plane >= scv_tile_el0 &&
      {{(END_W - GBF_LV_LINE_W) {1'b0}}, scv_az_plane} < scv_grp_el_end;
  assign scv_grp_in_el = scv_el_plane >= scv_tile_az0 &&
      {{(END_W - GBF_LV_LINE_W) {1'b0}}, scv_el_plane} < scv_grp_az_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_span_valid <= 1'b0;
      scv_span_set <= 1'b0;
      scv_az_span <= NO_LINES;
      scv_el_span <= NO_LINES;
    end else begin
      scv_span_valid <= scv_look_valid && !seq_vol_start;
      scv_span_set <= scv_look_set;
      scv_az_span <= scv_grp_in_az ?
          ~(ALL_LINES << scv_grp_az_end) & (ALL_LINES << scv_tile_az0) : NO_LINES;
      scv_el_span <= scv_grp_in_el ?
          ~(ALL_LINES << scv_grp_el_end) & (ALL_LINES << scv_tile_el0) : NO_LINES;
    end
  end

  // Set or clear the lines as the header bit went
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_f_az_valid <= NO_LINES;
      scv_f_el_valid <= NO_LINES;
    end else if (seq_vol_start) begin
      scv_f_az_valid <= NO_LINES;
      scv_f_el_valid <= NO_LINES;
    end else if (scv_span_valid) begin
      if (scv_span_set) begin
        scv_f_az_valid <= scv_f_az_valid | scv_az_span;
        scv_f_el_valid <= scv_f_el_valid | scv_el_span;
      end else begin
        scv_f_az_valid <= scv_f_az_valid & ~scv_az_span;
        scv_f_el_valid <= scv_f_el_valid & ~scv_el_span;
      end
    end
  end

  // Hand a complete volume to the converter, or drop it
  assign scv_done_ok = cmp_vol_done && scv_f_enable && !seq_vol_aborted;
  assign scv_take = scv_done_ok && (!scv_busy || scv_last_xfer);
  assign scv_drop = scv_done_ok && !scv_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_fill_buf <= 1'b0;
      scv_conv_buf <= 1'b1;
      scv_busy <= 1'b0;
      scv_vol_count <= {GBF_LV_COUNT_W{1'b0}};
      scv_c_grid <= {`GBF_GRID_W{1'b0}};
      scv_c_nappes <= {`GBF_NAPPES_W{1'b0}};
      scv_c_r0 <= {`GBF_RADIUS_W{1'b0}};
      scv_c_nscale <= {`GBF_LV_SCALE_W{1'b0}};
      scv_c_az_x0 <= {POS_W{1'b0}};
      scv_c_az_pixel <= {PITCH_W{1'b0}};
      scv_c_az_a0 <= {`GBF_LV_ANGLE_W{1'b0}};
      scv_c_az_lscale <= {`GBF_LV_SCALE_W{1'b0}};
      scv_c_el_x0 <= {POS_W{1'b0}};
      scv_c_el_z0 <= {POS_W{1'b0}};
      scv_c_el_pixel <= {PITCH_W{1'b0}};
      scv_c_el_a0 <= {`GBF_LV_ANGLE_W{1'b0}};
      scv_c_el_lscale <= {`GBF_LV_SCALE_W{1'b0}};
      scv_c_az_valid <= NO_LINES;
      scv_c_el_valid <= NO_LINES;
    end else begin
      if (scv_take) begin
        scv_fill_buf <= !scv_fill_buf;
        scv_conv_buf <= scv_fill_buf;
        scv_busy <= 1'b1;
        scv_vol_count <= scv_vol_count + COUNT_ONE;
        scv_c_grid <= scv_f_grid;
        scv_c_nappes <= scv_f_nappes;
        scv_c_r0 <= scv_f_r0;
        scv_c_nscale <= scv_f_nscale;
        scv_c_az_x0 <= scv_f_az_x0;
        scv_c_az_pixel <= scv_f_az_pixel;
        scv_c_az_a0 <= scv_f_az_a0;
        scv_c_az_lscale <= scv_f_az_lscale;
        scv_c_el_x0 <= scv_f_el_x0;
        scv_c_el_z0 <= scv_f_el_z0;
        scv_c_el_pixel <= scv_f_el_pixel;
        scv_c_el_a0 <= scv_f_el_a0;
        scv_c_el_lscale <= scv_f_el_lscale;
        scv_c_az_valid <= scv_f_az_valid;
        scv_c_el_valid <= scv_f_el_valid;
      end else if (scv_last_xfer) begin
        scv_busy <= 1'b0;
      end
    end
  end

  // Count dropped volumes
  gbf_sat_count #(
      .WIDTH (GBF_LV_COUNT_W),
      .STEP_W(1)
  ) u_drop_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (scv_drop),
      .count(scv_drop_count)
  );

  // Walk the pixels of both planes
  assign scv_issue = scv_issuing && scv_reserved != FIFO_FULL;
  assign scv_pitch = scv_plane ? scv_c_el_pixel : scv_c_az_pixel;
  assign scv_next_x0 = scv_plane ? scv_c_el_x0 : scv_c_az_x0;
  assign scv_issue_tag[TAG_EL] = scv_plane;
  assign scv_issue_tag[TAG_LAST] = scv_px == PIX_LAST;
  assign scv_issue_tag[TAG_USER] = scv_px == {PIX_W{1'b0}} && scv_py == {PIX_W{1'b0}};
  assign scv_issue_tag[TAG_FINAL] = scv_px == PIX_LAST && scv_py == PIX_LAST &&
      (scv_plane || TWO_PLANES == 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_issuing <= 1'b0;
      scv_plane <= 1'b0;
      scv_px <= {PIX_W{1'b0}};
      scv_py <= {PIX_W{1'b0}};
      scv_px_x <= {COORD_W{1'b0}};
      scv_px_z <= {COORD_W{1'b0}};
    end else if (scv_take) begin
      scv_issuing <= 1'b1;
      scv_plane <= 1'b0;
      scv_px <= {PIX_W{1'b0}};
      scv_py <= {PIX_W{1'b0}};
      scv_px_x <= {{(COORD_W - POS_W) {scv_f_az_x0[POS_W-1]}}, scv_f_az_x0};
      scv_px_z <= {{(COORD_W - POS_W) {scv_f_az_z0[POS_W-1]}}, scv_f_az_z0};
    end else if (scv_issue) begin
      if (scv_px != PIX_LAST) begin
        scv_px   <= scv_px + PIX_ONE;
        scv_px_x <= scv_px_x + {{(COORD_W - PITCH_W) {1'b0}}, scv_pitch};
      end else if (scv_py != PIX_LAST) begin
        scv_px   <= {PIX_W{1'b0}};
        scv_py   <= scv_py + PIX_ONE;
        scv_px_x <= {{(COORD_W - POS_W) {scv_next_x0[POS_W-1]}}, scv_next_x0};
        scv_px_z <= scv_px_z + {{(COORD_W - PITCH_W) {1'b0}}, scv_pitch};
      end else if (!scv_plane && TWO_PLANES != 0) begin
        scv_px <= {PIX_W{1'b0}};
        scv_py <= {PIX_W{1'b0}};
        scv_plane <= 1'b1;
        scv_px_x <= {{(COORD_W - POS_W) {scv_c_el_x0[POS_W-1]}}, scv_c_el_x0};
        scv_px_z <= {{(COORD_W - POS_W) {scv_c_el_z0[POS_W-1]}}, scv_c_el_z0};
      end else begin
        scv_issuing <= 1'b0;
      end
    end
  end

  // Reserve a FIFO entry for every pixel in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scv_reserved <= {(FIFO_AW + 1) {1'b0}};
    else if (scv_issue && !scv_pop) scv_reserved <= scv_reserved + 1'b1;
    else if (!scv_issue && scv_pop) scv_reserved <= scv_reserved - 1'b1;
  end

  gbf_scv_map u_map (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_az_a0     (scv_c_az_a0),
      .cfg_az_lscale (scv_c_az_lscale),
      .cfg_el_a0     (scv_c_el_a0),
      .cfg_el_lscale (scv_c_el_lscale),
      .cfg_r0        (scv_c_r0),
      .cfg_nscale    (scv_c_nscale),
      .cfg_nappes    (scv_c_nappes),
      .cfg_az_lines  (scv_c_grid[GBF_GRID_AZ_LSB+:GBF_LINE_W]),
      .cfg_el_lines  (scv_c_grid[GBF_GRID_EL_LSB+:GBF_LINE_W]),
      .pix_valid     (scv_issue),
      .pix_x         (scv_px_x),
      .pix_z         (scv_px_z),
      .pix_tag       (scv_issue_tag),
      .map_valid     (map_valid),
      .map_tag       (map_tag),
      .map_zero      (map_zero),
      .map_nappe     (map_nappe),
      .map_nappe_frac(map_nappe_frac),
      .map_line      (map_line),
      .map_line_frac (map_line_frac)
  );

  gbf_scv_interp u_interp (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_nappes    (scv_c_nappes),
      .cfg_az_lines  (scv_c_grid[GBF_GRID_AZ_LSB+:GBF_LINE_W]),
      .cfg_el_lines  (scv_c_grid[GBF_GRID_EL_LSB+:GBF_LINE_W]),
      .cfg_az_valid  (scv_c_az_valid),
      .cfg_el_valid  (scv_c_el_valid),
      .map_valid     (map_valid),
      .map_tag       (map_tag),
      .map_zero      (map_zero),
      .map_nappe     (map_nappe),
      .map_nappe_frac(map_nappe_frac),
      .map_line      (map_line),
      .map_line_frac (map_line_frac),
      .rd_en         (scv_rd_en),
      .rd_nappe      (scv_rd_nappe),
      .rd_line       (scv_rd_line),
      .az_v00        (scv_az_v00),
      .az_v01        (scv_az_v01),
      .az_v10        (scv_az_v10),
      .az_v11        (scv_az_v11),
      .el_v00        (scv_el_v00),
      .el_v01        (scv_el_v01),
      .el_v10        (scv_el_v10),
      .el_v11        (scv_el_v11),
      .pix_valid     (pix_valid),
      .pix_tag       (pix_tag),
      .pix_data      (pix_data)
  );

  gbf_scv_cap u_cap (
      .clk          (clk),
      .rst_n        (rst_n),
      .cap_enable   (scv_f_enable),
      .cap_buf      (scv_fill_buf),
      .cap_planes   (scv_f_planes),
      .seq_evt_start(seq_evt_start),
      .seq_evt_brick(seq_evt_brick),
      .seq_evt_az0  (seq_evt_az0),
      .seq_evt_el0  (seq_evt_el0),
      .seq_evt_width(seq_evt_width),
      .cmp_fin_valid(cmp_fin_valid),
      .cmp_fin_group(cmp_fin_group),
      .cmp_fin_nappe(cmp_fin_nappe),
      .cmp_fin_line (cmp_fin_line),
      .cmp_fin_voxel(cmp_fin_voxel),
      .cap_az_we    (cap_az_we),
      .cap_el_we    (cap_el_we),
      .cap_wr_buf   (cap_wr_buf),
      .cap_wr_nappe (cap_wr_nappe),
      .cap_az_line  (cap_az_line),
      .cap_el_line  (cap_el_line),
      .cap_wr_voxel (cap_wr_voxel)
  );

  gbf_scv_plane u_az (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (cap_az_we),
      .wr_buf  (cap_wr_buf),
      .wr_nappe(cap_wr_nappe),
      .wr_line (cap_az_line),
      .wr_voxel(cap_wr_voxel),
      .rd_en   (scv_rd_en),
      .rd_buf  (scv_conv_buf),
      .rd_nappe(scv_rd_nappe),
      .rd_line (scv_rd_line),
      .rd_v00  (scv_az_v00),
      .rd_v01  (scv_az_v01),
      .rd_v10  (scv_az_v10),
      .rd_v11  (scv_az_v11)
  );

  // The 1x64 build has no elevation plane
  generate
    if (TWO_PLANES != 0) begin : g_el
      gbf_scv_plane u_el (
          .clk     (clk),
          .rst_n   (rst_n),
          .wr_en   (cap_el_we),
          .wr_buf  (cap_wr_buf),
          .wr_nappe(cap_wr_nappe),
          .wr_line (cap_el_line),
          .wr_voxel(cap_wr_voxel),
          .rd_en   (scv_rd_en),
          .rd_buf  (scv_conv_buf),
          .rd_nappe(scv_rd_nappe),
          .rd_line (scv_rd_line),
          .rd_v00  (scv_el_v00),
          .rd_v01  (scv_el_v01),
          .rd_v10  (scv_el_v10),
          .rd_v11  (scv_el_v11)
      );
    end else begin : g_no_el
      wire unused_el = &{1'b0, cap_el_we, cap_el_line};
      assign scv_el_v00 = {GBF_VOX_W{1'b0}};
      assign scv_el_v01 = {GBF_VOX_W{1'b0}};
      assign scv_el_v10 = {GBF_VOX_W{1'b0}};
      assign scv_el_v11 = {GBF_VOX_W{1'b0}};
    end
  endgenerate

  // Output FIFO
  assign scv_pop = m_axis_tvalid && m_axis_tready;
  assign scv_head_tag = scv_head[GBF_VOX_W+:TAG_W];
  assign scv_last_xfer = scv_pop && scv_head_tag[TAG_FINAL];

  gbf_fifo #(
      .WIDTH (ENTRY_W),
      .ADDR_W(FIFO_AW)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .wr_en  (pix_valid),
      .wr_data({pix_tag, pix_data}),
      .rd_en  (scv_pop),
      .rd_data(scv_head),
      .level  (scv_fifo_count)
  );

  // Gate the valid with the reset itself, so that nothing is offered before
  // the first clock edge of a reset that was asserted without a clock.
  assign m_axis_tvalid = rst_n && scv_fifo_count != {(FIFO_AW + 1) {1'b0}};
  assign m_axis_tdata = scv_head[0+:GBF_VOX_W];
  assign m_axis_tlast = m_axis_tvalid && scv_head_tag[TAG_LAST];
  assign m_axis_tuser = scv_head_tag[TAG_USER];
  assign m_axis_tid = scv_head_tag[TAG_EL];
  assign scv_status = {scv_vol_count, {(`GBF_AXIL_DATA_W - GBF_LV_COUNT_W - 1) {1'b0}}, scv_busy};
  assign scv_dropped = scv_drop_count;

endmodule
