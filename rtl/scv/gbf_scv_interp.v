// Live view bilinear interpolation
`include "gbf_build.vh"

module gbf_scv_interp (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [    `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire [  `GBF_LV_LINES_W-1:0] cfg_az_lines,
    input  wire [  `GBF_LV_LINES_W-1:0] cfg_el_lines,
    input  wire [`GBF_LV_MAX_LINES-1:0] cfg_az_valid,
    input  wire [`GBF_LV_MAX_LINES-1:0] cfg_el_valid,
    input  wire                         map_valid,
    input  wire [    `GBF_LV_TAG_W-1:0] map_tag,
    input  wire                         map_zero,
    input  wire [     `GBF_NAPPE_W-1:0] map_nappe,
    input  wire [   `GBF_LV_FRAC_W-1:0] map_nappe_frac,
    input  wire [   `GBF_LV_LINE_W-1:0] map_line,
    input  wire [   `GBF_LV_FRAC_W-1:0] map_line_frac,
    output wire                         rd_en,
    output wire [     `GBF_NAPPE_W-1:0] rd_nappe,
    output wire [   `GBF_LV_LINE_W-1:0] rd_line,
    input  wire [       `GBF_VOX_W-1:0] az_v00,
    input  wire [       `GBF_VOX_W-1:0] az_v01,
    input  wire [       `GBF_VOX_W-1:0] az_v10,
    input  wire [       `GBF_VOX_W-1:0] az_v11,
    input  wire [       `GBF_VOX_W-1:0] el_v00,
    input  wire [       `GBF_VOX_W-1:0] el_v01,
    input  wire [       `GBF_VOX_W-1:0] el_v10,
    input  wire [       `GBF_VOX_W-1:0] el_v11,
    output wire                         pix_valid,
    output wire [    `GBF_LV_TAG_W-1:0] pix_tag,
    output wire [       `GBF_VOX_W-1:0] pix_data
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer TAG_W = GBF_LV_TAG_W;
  localparam integer TAG_EL = 0;
  localparam integer FRAC_W = GBF_LV_FRAC_W;
  localparam integer WEIGHT_W = FRAC_W + 1;
  localparam integer NEAR_W = GBF_VOX_W + WEIGHT_W;
  localparam integer SUM_W = NEAR_W + WEIGHT_W;
  localparam [WEIGHT_W-1:0] WEIGHT_ONE = 1 << FRAC_W;
  localparam [SUM_W-1:0] SUM_HALF = 1 << (2 * FRAC_W - 1);
  localparam [GBF_LV_LINES_W-1:0] LINE_ONE = 1;
  localparam [`GBF_NAPPES_W-1:0] NAPPE_ONE = 1;

  // Stage R, RAM read
  reg scv_valid_r;
  reg [TAG_W-1:0] scv_tag_r;
  reg scv_zero_r;
  reg [GBF_LV_FRAC_W-1:0] scv_wn_r;
  reg [GBF_LV_FRAC_W-1:0] scv_wl_r;
  reg scv_use00_r;
  reg scv_use01_r;
  reg scv_use10_r;
  reg scv_use11_r;

  // Stage V, neighbours
  reg scv_valid_v;
  reg [TAG_W-1:0] scv_tag_v;
  reg scv_zero_v;
  reg [GBF_LV_FRAC_W-1:0] scv_wn_v;
  reg [GBF_LV_FRAC_W-1:0] scv_wl_v;
  reg [GBF_VOX_W-1:0] scv_v00_v;
  reg [GBF_VOX_W-1:0] scv_v01_v;
  reg [GBF_VOX_W-1:0] scv_v10_v;
  reg [GBF_VOX_W-1:0] scv_v11_v;

  // Stage L, along the lines
  reg scv_valid_l;
  reg [TAG_W-1:0] scv_tag_l;
  reg scv_zero_l;
  reg [GBF_LV_FRAC_W-1:0] scv_wn_l;
  reg [NEAR_W-1:0] scv_near_l;
  reg [NEAR_W-1:0] scv_far_l;

  // Stage P, pixel
  reg scv_valid_p;
  reg [TAG_W-1:0] scv_tag_p;
  reg [GBF_VOX_W-1:0] scv_pix_p;

  // Decide which neighbours exist
  wire [GBF_LV_MAX_LINES-1:0] scv_line_valid = map_tag[TAG_EL] ? cfg_el_valid : cfg_az_valid;
  wire [GBF_LV_LINES_W-1:0] scv_lines = map_tag[TAG_EL] ? cfg_el_lines : cfg_az_lines;
  wire [GBF_LV_LINES_W-1:0] scv_next_line = {1'b0, map_line} + LINE_ONE;
  wire [`GBF_NAPPES_W-1:0] scv_next_nappe = {1'b0, map_nappe} + NAPPE_ONE;
  wire scv_base_ok = scv_line_valid[map_line];
  wire scv_side_ok = scv_next_line < scv_lines && scv_line_valid[scv_next_line[GBF_LV_LINE_W-1:0]];
  wire scv_deep_ok = scv_next_nappe < cfg_nappes;

  assign rd_en    = map_valid;
  assign rd_nappe = map_nappe;
  assign rd_line  = map_line;

  always @(posedge clk) begin
    scv_tag_r   <= map_tag;
    scv_zero_r  <= map_zero;
    scv_wn_r    <= map_nappe_frac;
    scv_wl_r    <= map_line_frac;
    scv_use00_r <= scv_base_ok;
    scv_use01_r <= scv_side_ok;
    scv_use10_r <= scv_base_ok && scv_deep_ok;
    scv_use11_r <= scv_side_ok && scv_deep_ok;
  end

  // Take the neighbours of the plane, zero where missing
  wire scv_el_r = scv_tag_r[TAG_EL];

  always @(posedge clk) begin
    scv_tag_v  <= scv_tag_r;
    scv_zero_v <= scv_zero_r;
    scv_wn_v   <= scv_wn_r;
    scv_wl_v   <= scv_wl_r;
    scv_v00_v  <= scv_use00_r ? (scv_el_r ? el_v00 : az_v00) : {GBF_VOX_W{1'b0}};
    scv_v01_v  <= scv_use01_r ? (scv_el_r ? el_v01 : az_v01) : {GBF_VOX_W{1'b0}};
    scv_v10_v  <= scv_use10_r ? (scv_el_r ? el_v10 : az_v10) : {GBF_VOX_W{1'b0}};
    scv_v11_v  <= scv_use11_r ? (scv_el_r ? el_v11 : az_v11) : {GBF_VOX_W{1'b0}};
  end

  // Interpolate between lines
  wire [WEIGHT_W-1:0] scv_wl_inv_v = WEIGHT_ONE - {1'b0, scv_wl_v};

  always @(posedge clk) begin
    scv_tag_l  <= scv_tag_v;
    scv_zero_l <= scv_zero_v;
    scv_wn_l   <= scv_wn_v;
    scv_near_l <= scv_wl_inv_v * scv_v00_v + scv_wl_v * scv_v01_v;
    scv_far_l  <= scv_wl_inv_v * scv_v10_v + scv_wl_v * scv_v11_v;
  end

  // Interpolate between nappes and round
  wire [WEIGHT_W-1:0] scv_wn_inv_l = WEIGHT_ONE - {1'b0, scv_wn_l};
  wire [SUM_W-1:0] scv_sum_l = scv_wn_inv_l * scv_near_l + scv_wn_l * scv_far_l + SUM_HALF;

  always @(posedge clk) begin
    scv_tag_p <= scv_tag_l;
    scv_pix_p <= scv_zero_l ? {GBF_VOX_W{1'b0}} : scv_sum_l[2*FRAC_W+:GBF_VOX_W];
  end

  wire scv_unused = &{1'b0, scv_sum_l[SUM_W-1:2*FRAC_W+GBF_VOX_W], scv_sum_l[2*FRAC_W-1:0]};

  // Valid flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_valid_r <= 1'b0;
      scv_valid_v <= 1'b0;
      scv_valid_l <= 1'b0;
      scv_valid_p <= 1'b0;
    end else begin
      scv_valid_r <= map_valid;
      scv_valid_v <= scv_valid_r;
      scv_valid_l <= scv_valid_v;
      scv_valid_p <= scv_valid_l;
    end
  end

  assign pix_valid = scv_valid_p;
  assign pix_tag   = scv_tag_p;
  assign pix_data  = scv_pix_p;

endmodule
