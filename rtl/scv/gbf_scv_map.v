// Live view pixel to nappe and line
`include "gbf_build.vh"

module gbf_scv_map (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [`GBF_LV_ANGLE_W-1:0] cfg_az_a0,
    input  wire [`GBF_LV_SCALE_W-1:0] cfg_az_lscale,
    input  wire [`GBF_LV_ANGLE_W-1:0] cfg_el_a0,
    input  wire [`GBF_LV_SCALE_W-1:0] cfg_el_lscale,
    input  wire [  `GBF_RADIUS_W-1:0] cfg_r0,
    input  wire [`GBF_LV_SCALE_W-1:0] cfg_nscale,
    input  wire [  `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire [`GBF_LV_LINES_W-1:0] cfg_az_lines,
    input  wire [`GBF_LV_LINES_W-1:0] cfg_el_lines,
    input  wire                       pix_valid,
    input  wire [`GBF_LV_COORD_W-1:0] pix_x,
    input  wire [`GBF_LV_COORD_W-1:0] pix_z,
    input  wire [  `GBF_LV_TAG_W-1:0] pix_tag,
    output wire                       map_valid,
    output wire [  `GBF_LV_TAG_W-1:0] map_tag,
    output wire                       map_zero,
    output wire [   `GBF_NAPPE_W-1:0] map_nappe,
    output wire [ `GBF_LV_FRAC_W-1:0] map_nappe_frac,
    output wire [ `GBF_LV_LINE_W-1:0] map_line,
    output wire [ `GBF_LV_FRAC_W-1:0] map_line_frac
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  // Tag bit 0 selects the elevation plane
  localparam integer TAG_W = GBF_LV_TAG_W;
  localparam integer ITER = 16;
  localparam integer CW = 26;
  localparam integer AW = 19;
  localparam [15:0] GAIN_INV = 16'd39797;
  localparam integer ANGLE_D_W = 20;
  localparam integer RADIUS_W = 22;
  localparam integer NF_W = 29;
  localparam integer LF_W = 20;

  // Arctangents of 2^-i, Q.16 radians
  function [AW-1:0] atan_step;
    input integer step;
    begin
      case (step)
        0: atan_step = 19'd51472;
        1: atan_step = 19'd30386;
        2: atan_step = 19'd16055;
        3: atan_step = 19'd8150;
        4: atan_step = 19'd4091;
        5: atan_step = 19'd2047;
        6: atan_step = 19'd1024;
        7: atan_step = 19'd512;
        8: atan_step = 19'd256;
        9: atan_step = 19'd128;
        10: atan_step = 19'd64;
        11: atan_step = 19'd32;
        12: atan_step = 19'd16;
        13: atan_step = 19'd8;
        14: atan_step = 19'd4;
        default: atan_step = 19'd2;
      endcase
    end
  endfunction

  // CORDIC vectoring
  wire signed [CW-1:0] scv_cx_in = {{(CW - 23) {pix_z[26]}}, pix_z[26:4]};
  wire signed [CW-1:0] scv_cy_in = {{(CW - 23) {pix_x[26]}}, pix_x[26:4]};

  genvar i;
  generate
    for (i = 0; i < ITER; i = i + 1) begin : g_iter
      reg                     valid;
      reg         [TAG_W-1:0] tag;
      reg                     zero;
      reg signed  [   CW-1:0] cx;
      reg signed  [   CW-1:0] cy;
      reg signed  [   AW-1:0] ca;
      wire                    valid_in;
      wire        [TAG_W-1:0] tag_in;
      wire                    zero_in;
      wire signed [   CW-1:0] cx_in;
      wire signed [   CW-1:0] cy_in;
      wire signed [   AW-1:0] ca_in;

      if (i == 0) begin : g_first
        assign valid_in = pix_valid;
        assign tag_in   = pix_tag;
        assign zero_in  = pix_z[26];
        assign cx_in    = scv_cx_in;
        assign cy_in    = scv_cy_in;
        assign ca_in    = {AW{1'b0}};
      end else begin : g_next
        assign valid_in = g_iter[i-1].valid;
        assign tag_in   = g_iter[i-1].tag;
        assign zero_in  = g_iter[i-1].zero;
        assign cx_in    = g_iter[i-1].cx;
        assign cy_in    = g_iter[i-1].cy;
        assign ca_in    = g_iter[i-1].ca;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) valid <= 1'b0;
        else valid <= valid_in;
      end

      always @(posedge clk) begin
        tag  <= tag_in;
        zero <= zero_in;
        if (!cy_in[CW-1]) begin
          cx <= cx_in + (cy_in >>> i);
          cy <= cy_in - (cx_in >>> i);
          ca <= ca_in + atan_step(i);
        end else begin
          cx <= cx_in - (cy_in >>> i);
          cy <= cy_in + (cx_in >>> i);
          ca <= ca_in - atan_step(i);
        end
      end
    end
  endgenerate

  wire                              scv_valid_c = g_iter[ITER-1].valid;
  wire        [          TAG_W-1:0] scv_tag_c = g_iter[ITER-1].tag;
  wire                              scv_zero_c = g_iter[ITER-1].zero;
  wire signed [             CW-1:0] scv_cx_c = g_iter[ITER-1].cx;
  wire signed [             AW-1:0] scv_ca_c = g_iter[ITER-1].ca;

  // Stage A
  reg                               scv_valid_a;
  reg         [          TAG_W-1:0] scv_tag_a;
  reg                               scv_zero_a;
  reg signed  [               30:0] scv_rad_hi_a;
  reg         [               27:0] scv_rad_lo_a;
  reg signed  [      ANGLE_D_W-1:0] scv_dang_a;

  // Stage B
  reg                               scv_valid_b;
  reg         [          TAG_W-1:0] scv_tag_b;
  reg                               scv_zero_b;
  reg signed  [       RADIUS_W-1:0] scv_radius_b;
  reg signed  [               26:0] scv_ang_hi_b;
  reg         [               24:0] scv_ang_lo_b;

  // Stage C
  reg                               scv_valid_c2;
  reg         [          TAG_W-1:0] scv_tag_c2;
  reg                               scv_zero_c2;
  reg signed  [       RADIUS_W-1:0] scv_dn_c2;
  reg signed  [           LF_W-1:0] scv_lf_c2;

  // Stage D
  reg                               scv_valid_d;
  reg         [          TAG_W-1:0] scv_tag_d;
  reg                               scv_zero_d;
  reg signed  [               27:0] scv_nf_hi_d;
  reg         [               26:0] scv_nf_lo_d;
  reg signed  [           LF_W-1:0] scv_lf_d;

  // Stage E
  reg                               scv_valid_e;
  reg         [          TAG_W-1:0] scv_tag_e;
  reg                               scv_zero_e;
  reg signed  [           NF_W-1:0] scv_nf_e;
  reg signed  [           LF_W-1:0] scv_lf_e;

  // Stage F
  reg                               scv_valid_f;
  reg         [          TAG_W-1:0] scv_tag_f;
  reg                               scv_zero_f;
  reg         [    GBF_NAPPE_W-1:0] scv_nappe_f;
  reg         [  GBF_LV_FRAC_W-1:0] scv_nappe_frac_f;
  reg         [  GBF_LV_LINE_W-1:0] scv_line_f;
  reg         [  GBF_LV_FRAC_W-1:0] scv_line_frac_f;

  wire signed [               13:0] scv_cx_hi_c = scv_cx_c[CW-1:12];
  wire        [               11:0] scv_cx_lo_c = scv_cx_c[11:0];
  wire signed [             AW-1:0] scv_a0_c = scv_tag_c[0] ? cfg_el_a0 : cfg_az_a0;
  wire        [`GBF_LV_SCALE_W-1:0] scv_lscale_b = scv_tag_a[0] ? cfg_el_lscale : cfg_az_lscale;
  wire        [ GBF_LV_LINES_W-1:0] scv_lines_f = scv_tag_e[0] ? cfg_el_lines : cfg_az_lines;

  // Remove the gain, and offset the angle
  always @(posedge clk) begin
    scv_tag_a <= scv_tag_c;
    scv_zero_a <= scv_zero_c;
    scv_rad_hi_a <= scv_cx_hi_c * $signed({1'b0, GAIN_INV});
    scv_rad_lo_a <= scv_cx_lo_c * GAIN_INV;
    scv_dang_a <= {scv_ca_c[AW-1], scv_ca_c} - {scv_a0_c[AW-1], scv_a0_c};
  end

  wire signed [42:0] scv_rad_sum_a = {scv_rad_hi_a, 12'd0} + {15'd0, scv_rad_lo_a} + 43'd524288;
  wire signed [10:0] scv_dang_hi_a = scv_dang_a[ANGLE_D_W-1:9];
  wire [8:0] scv_dang_lo_a = scv_dang_a[8:0];

  // Round the radius, and scale the angle to lines
  always @(posedge clk) begin
    scv_tag_b <= scv_tag_a;
    scv_zero_b <= scv_zero_a;
    scv_radius_b <= scv_rad_sum_a[20+:RADIUS_W];
    scv_ang_hi_b <= scv_dang_hi_a * $signed({1'b0, scv_lscale_b});
    scv_ang_lo_b <= scv_dang_lo_a * scv_lscale_b;
  end

  wire signed [35:0] scv_ang_sum_b = {scv_ang_hi_b, 9'd0} + {11'd0, scv_ang_lo_b};

  // Offset the radius to the first nappe
  always @(posedge clk) begin
    scv_tag_c2  <= scv_tag_b;
    scv_zero_c2 <= scv_zero_b;
    scv_dn_c2   <= scv_radius_b - $signed({6'd0, cfg_r0});
    scv_lf_c2   <= scv_ang_sum_b[16+:LF_W];
  end

  wire signed [10:0] scv_dn_hi_c2 = scv_dn_c2[RADIUS_W-1:11];
  wire [10:0] scv_dn_lo_c2 = scv_dn_c2[10:0];

  // Scale the radius to nappes
  always @(posedge clk) begin
    scv_tag_d   <= scv_tag_c2;
    scv_zero_d  <= scv_zero_c2;
    scv_nf_hi_d <= scv_dn_hi_c2 * $signed({1'b0, cfg_nscale});
    scv_nf_lo_d <= scv_dn_lo_c2 * cfg_nscale;
    scv_lf_d    <= scv_lf_c2;
  end

  wire signed [38:0] scv_nf_sum_d = {scv_nf_hi_d, 11'd0} + {12'd0, scv_nf_lo_d};

  always @(posedge clk) begin
    scv_tag_e  <= scv_tag_d;
    scv_zero_e <= scv_zero_d;
    scv_nf_e   <= scv_nf_sum_d[10+:NF_W];
    scv_lf_e   <= scv_lf_d;
  end

  // Keep pixels inside the sector and the nappes
  wire scv_nf_low_e = scv_nf_e[NF_W-1];
  wire scv_nf_high_e = scv_nf_e > $signed({11'd0, cfg_nappes - 10'd1, 8'd0});
  wire scv_lf_low_e = scv_lf_e[LF_W-1];
  wire scv_lf_high_e = scv_lf_e > $signed({5'd0, scv_lines_f - 7'd1, 8'd0});

  always @(posedge clk) begin
    scv_tag_f <= scv_tag_e;
    scv_zero_f <= scv_zero_e || scv_nf_low_e || scv_nf_high_e || scv_lf_low_e || scv_lf_high_e ||
        cfg_nappes == 10'd0 || scv_lines_f == 7'd0;
    scv_nappe_f <= scv_nf_e[16:8];
    scv_nappe_frac_f <= scv_nf_e[7:0];
    scv_line_f <= scv_lf_e[13:8];
    scv_line_frac_f <= scv_lf_e[7:0];
  end

  wire scv_unused = &{
      1'b0, pix_x[3:0], pix_z[3:0], g_iter[ITER-1].cy, scv_rad_sum_a[42], scv_rad_sum_a[19:0],
      scv_ang_sum_b[15:0], scv_nf_sum_d[9:0]
  };

  // Valid flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_valid_a  <= 1'b0;
      scv_valid_b  <= 1'b0;
      scv_valid_c2 <= 1'b0;
      scv_valid_d  <= 1'b0;
      scv_valid_e  <= 1'b0;
      scv_valid_f  <= 1'b0;
    end else begin
      scv_valid_a  <= scv_valid_c;
      scv_valid_b  <= scv_valid_a;
      scv_valid_c2 <= scv_valid_b;
      scv_valid_d  <= scv_valid_c2;
      scv_valid_e  <= scv_valid_d;
      scv_valid_f  <= scv_valid_e;
    end
  end

  assign map_valid      = scv_valid_f;
  assign map_tag        = scv_tag_f;
  assign map_zero       = scv_zero_f;
  assign map_nappe      = scv_nappe_f;
  assign map_nappe_frac = scv_nappe_frac_f;
  assign map_line       = scv_line_f;
  assign map_line_frac  = scv_line_frac_f;

endmodule
