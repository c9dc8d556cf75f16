// Live view voxel capture
`include "gbf_build.vh"

module gbf_scv_cap (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cap_enable,
    input  wire                      cap_buf,
    input  wire [ `GBF_PLANES_W-1:0] cap_planes,
    input  wire                      seq_evt_start,
    input  wire [  `GBF_GROUP_W-1:0] seq_evt_brick,
    input  wire [  `GBF_ANGLE_W-1:0] seq_evt_az0,
    input  wire [  `GBF_ANGLE_W-1:0] seq_evt_el0,
    input  wire [   `GBF_LINE_W-1:0] seq_evt_width,
    input  wire                      cmp_fin_valid,
    input  wire [  `GBF_GROUP_W-1:0] cmp_fin_group,
    input  wire [  `GBF_NAPPE_W-1:0] cmp_fin_nappe,
    input  wire [   `GBF_LINE_W-1:0] cmp_fin_line,
    input  wire [    `GBF_VOX_W-1:0] cmp_fin_voxel,
    output wire                      cap_az_we,
    output wire                      cap_el_we,
    output wire                      cap_wr_buf,
    output wire [  `GBF_NAPPE_W-1:0] cap_wr_nappe,
    output wire [`GBF_LV_LINE_W-1:0] cap_az_line,
    output wire [`GBF_LV_LINE_W-1:0] cap_el_line,
    output wire [    `GBF_VOX_W-1:0] cap_wr_voxel
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer GEOM_W = GBF_LV_GEOM_HEIGHT_LSB;
  localparam integer POS_W = GBF_LINE_W + 1;
  localparam integer RECIP_W = 15;
  localparam integer RECIP_SHIFT = 14;
  localparam integer WIDTHS = 128;
  localparam integer PROD_W = GBF_LINE_W + RECIP_W;

  // Group geometry table
  wire [       GEOM_W-1:0] scv_geom_wr_data;
  wire [       GEOM_W-1:0] scv_geom_rd_data;
  wire [       GEOM_W-1:0] scv_geom_s2;

  // Reciprocals of the group width
  wire [      RECIP_W-1:0] scv_recip_rom      [0:WIDTHS-1];

  // Stage 1
  reg                      scv_valid_s1;
  reg                      scv_buf_s1;
  reg  [  GBF_NAPPE_W-1:0] scv_nappe_s1;
  reg  [   GBF_LINE_W-1:0] scv_line_s1;
  reg  [    GBF_VOX_W-1:0] scv_voxel_s1;
  reg                      scv_bypass_s1;
  reg  [       GEOM_W-1:0] scv_bypass_geom_s1;

  // Stage 2
  reg                      scv_valid_s2;
  reg                      scv_buf_s2;
  reg  [  GBF_NAPPE_W-1:0] scv_nappe_s2;
  reg  [   GBF_LINE_W-1:0] scv_line_s2;
  reg  [    GBF_VOX_W-1:0] scv_voxel_s2;
  reg  [  GBF_ANGLE_W-1:0] scv_az0_s2;
  reg  [  GBF_ANGLE_W-1:0] scv_el0_s2;
  reg  [   GBF_LINE_W-1:0] scv_width_s2;
  wire [       PROD_W-1:0] scv_prod_s1;

  // Stage 3
  reg  [   GBF_LINE_W-1:0] scv_row_s2;
  wire [ 2*GBF_LINE_W-1:0] scv_row_start_s2;
  wire [   GBF_LINE_W-1:0] scv_col_s2;
  reg                      scv_valid_s3;
  reg                      scv_buf_s3;
  reg  [  GBF_NAPPE_W-1:0] scv_nappe_s3;
  reg  [    GBF_VOX_W-1:0] scv_voxel_s3;
  reg  [        POS_W-1:0] scv_az_s3;
  reg  [        POS_W-1:0] scv_el_s3;

  // Stage 4
  reg                      scv_az_we_s4;
  reg                      scv_el_we_s4;
  reg                      scv_buf_s4;
  reg  [  GBF_NAPPE_W-1:0] scv_nappe_s4;
  reg  [GBF_LV_LINE_W-1:0] scv_az_s4;
  reg  [GBF_LV_LINE_W-1:0] scv_el_s4;
  reg  [    GBF_VOX_W-1:0] scv_voxel_s4;

  // Build the reciprocal table
  genvar width;
  generate
    for (width = 0; width < WIDTHS; width = width + 1) begin : g_recip
      localparam integer RECIP = (width == 0) ? 0 : ((1 << RECIP_SHIFT) + width - 1) / width;
      localparam [RECIP_W-1:0] RECIP_VALUE = RECIP[RECIP_W-1:0];
      assign scv_recip_rom[width] = RECIP_VALUE;
    end
  endgenerate

  // Record each group's tile when its event starts
  assign scv_geom_wr_data = {seq_evt_width, seq_evt_el0, seq_evt_az0};

  gbf_ram_1r1w #(
      .WIDTH(GEOM_W),
      .DEPTH(GBF_MAX_GROUPS)
  ) u_geom (
      .clk    (clk),
      .wr_en  (seq_evt_start),
      .wr_addr(seq_evt_brick),
      .wr_data(scv_geom_wr_data),
      .rd_en  (cmp_fin_valid),
      .rd_addr(cmp_fin_group),
      .rd_data(scv_geom_rd_data)
  );

  // Look up the voxel's group
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_valid_s1  <= 1'b0;
      scv_bypass_s1 <= 1'b0;
    end else begin
      scv_valid_s1  <= cmp_fin_valid && cap_enable;
      scv_bypass_s1 <= seq_evt_start && seq_evt_brick == cmp_fin_group;
    end
  end

  // The macro mapping leaves a read of the address being written undefined,
  // so the new tile is forwarded instead.
  always @(posedge clk) begin
    scv_buf_s1 <= cap_buf;
    scv_nappe_s1 <= cmp_fin_nappe;
    scv_line_s1 <= cmp_fin_line;
    scv_voxel_s1 <= cmp_fin_voxel;
    scv_bypass_geom_s1 <= scv_geom_wr_data;
  end

  assign scv_geom_s2 = scv_bypass_s1 ? scv_bypass_geom_s1 : scv_geom_rd_data;
  assign scv_prod_s1 = scv_line_s1 * scv_recip_rom[scv_geom_s2[GBF_LV_GEOM_WIDTH_LSB+:GBF_LINE_W]];

  // Multiply the line by the reciprocal width
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scv_valid_s2 <= 1'b0;
    else scv_valid_s2 <= scv_valid_s1;
  end

  always @(posedge clk) begin
    scv_buf_s2   <= scv_buf_s1;
    scv_nappe_s2 <= scv_nappe_s1;
    scv_line_s2  <= scv_line_s1;
    scv_voxel_s2 <= scv_voxel_s1;
    scv_az0_s2   <= scv_geom_s2[GBF_LV_GEOM_AZ0_LSB+:GBF_ANGLE_W];
    scv_el0_s2   <= scv_geom_s2[GBF_LV_GEOM_EL0_LSB+:GBF_ANGLE_W];
    scv_width_s2 <= scv_geom_s2[GBF_LV_GEOM_WIDTH_LSB+:GBF_LINE_W];
    scv_row_s2   <= scv_prod_s1[RECIP_SHIFT+:GBF_LINE_W];
  end

  // Split the line into tile row and column
  assign scv_row_start_s2 = scv_row_s2 * scv_width_s2;
  assign scv_col_s2 = scv_line_s2 - scv_row_start_s2[GBF_LINE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) scv_valid_s3 <= 1'b0;
    else scv_valid_s3 <= scv_valid_s2;
  end

  always @(posedge clk) begin
    scv_buf_s3 <= scv_buf_s2;
    scv_nappe_s3 <= scv_nappe_s2;
    scv_voxel_s3 <= scv_voxel_s2;
    scv_az_s3 <= {{(POS_W - GBF_ANGLE_W) {1'b0}}, scv_az0_s2} + {1'b0, scv_col_s2};
    scv_el_s3 <= {{(POS_W - GBF_ANGLE_W) {1'b0}}, scv_el0_s2} + {1'b0, scv_row_s2};
  end

  // Keep the lines of the two planes
  wire [GBF_LV_LINE_W-1:0] scv_az_plane = cap_planes[GBF_PLANES_AZ_LSB+:GBF_LV_LINE_W];
  wire [GBF_LV_LINE_W-1:0] scv_el_plane = cap_planes[GBF_PLANES_EL_LSB+:GBF_LV_LINE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_az_we_s4 <= 1'b0;
      scv_el_we_s4 <= 1'b0;
    end else begin
      scv_az_we_s4 <= scv_valid_s3 && scv_el_s3 == {{(POS_W - GBF_LV_LINE_W) {1'b0}}, scv_az_plane} &&
          scv_az_s3[POS_W-1:GBF_LV_LINE_W] == {(POS_W - GBF_LV_LINE_W) {1'b0}};
      scv_el_we_s4 <= scv_valid_s3 && scv_az_s3 == {{(POS_W - GBF_LV_LINE_W) {1'b0}}, scv_el_plane} &&
          scv_el_s3[POS_W-1:GBF_LV_LINE_W] == {(POS_W - GBF_LV_LINE_W) {1'b0}};
    end
  end

  always @(posedge clk) begin
    scv_buf_s4   <= scv_buf_s3;
    scv_nappe_s4 <= scv_nappe_s3;
    scv_az_s4    <= scv_az_s3[GBF_LV_LINE_W-1:0];
    scv_el_s4    <= scv_el_s3[GBF_LV_LINE_W-1:0];
    scv_voxel_s4 <= scv_voxel_s3;
  end

  wire scv_unused = &{1'b0, cap_planes[GBF_PLANES_EL_LSB-1:GBF_LV_LINE_W], scv_prod_s1[PROD_W-1:RECIP_SHIFT+GBF_LINE_W], scv_prod_s1[RECIP_SHIFT-1:0], scv_row_start_s2[2*GBF_LINE_W-1:GBF_LINE_W]};

  assign cap_az_we    = scv_az_we_s4;
  assign cap_el_we    = scv_el_we_s4;
  assign cap_wr_buf   = scv_buf_s4;
  assign cap_wr_nappe = scv_nappe_s4;
  assign cap_az_line  = scv_az_s4;
  assign cap_el_line  = scv_el_s4;
  assign cap_wr_voxel = scv_voxel_s4;

endmodule
