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

  localparam integer TAG_W = GBF_LV_TAG_W;
  // Tag bit 0 selects the elevation plane
  localparam integer TAG_PLANE = 0;
  localparam integer FRAC_W = GBF_LV_FRAC_W;
  localparam integer SCALE_W = `GBF_LV_SCALE_W;

  // CORDIC
  // Keep three guard bits above the input for the CORDIC gain of 1.65 on a
  // diagonal pixel.
  localparam integer ITER = GBF_LV_CORDIC_STEPS;
  localparam integer POS_SHIFT = GBF_LV_POS_FRAC_W - FRAC_W;
  localparam integer CIN_W = GBF_LV_COORD_W - POS_SHIFT;
  localparam integer CW = CIN_W + 3;
  localparam integer AW = `GBF_LV_ANGLE_W;

  // Radius with the gain removed
  localparam integer GAIN_W = GBF_LV_GAIN_FRAC_W;
  localparam [GAIN_W-1:0] GAIN_INV = GBF_LV_GAIN_INV[GAIN_W-1:0];
  localparam integer RADIUS_SHIFT = FRAC_W + GAIN_W - GBF_Q4_FRAC_W;
  localparam integer CX_LO_W = 12;
  localparam integer CX_HI_W = CW - CX_LO_W;
  localparam integer RAD_HI_W = CX_HI_W + GAIN_W + 1;
  localparam integer RAD_LO_W = CX_LO_W + GAIN_W;
  localparam integer RAD_SUM_W = RAD_HI_W + CX_LO_W;
  localparam integer RADIUS_W = RAD_SUM_W - RADIUS_SHIFT - 1;
  localparam signed [RAD_SUM_W-1:0] RAD_HALF = 1 << (RADIUS_SHIFT - 1);

  // Line coordinate
  localparam integer ANGLE_D_W = AW + 1;
  localparam integer LINE_SHIFT = GBF_LV_ANGLE_FRAC_W + GBF_LV_LSCALE_FRAC_W - FRAC_W;
  localparam integer ANG_LO_W = 9;
  localparam integer ANG_HI_W = ANGLE_D_W - ANG_LO_W;
  // Leave out the extra sign bit of the product, because the scale is unsigned
  localparam integer ANG_PROD_W = ANG_HI_W + SCALE_W;
  localparam integer ANG_SUM_W = ANG_PROD_W + ANG_LO_W;
  localparam integer LF_W = ANG_SUM_W - LINE_SHIFT;

  // Nappe coordinate
  localparam integer NAPPE_SHIFT = GBF_Q4_FRAC_W + GBF_LV_NSCALE_FRAC_W - FRAC_W;
  localparam integer DN_LO_W = 11;
  localparam integer DN_HI_W = RADIUS_W - DN_LO_W;
  localparam integer NF_PROD_W = DN_HI_W + SCALE_W + 1;
  localparam integer NF_SUM_W = NF_PROD_W + DN_LO_W;
  localparam integer NF_W = NF_SUM_W - NAPPE_SHIFT;
  localparam [`GBF_NAPPES_W-1:0] NAPPES_ONE = 1;
  localparam [GBF_LV_LINES_W-1:0] LINES_ONE = 1;

  // Arctangents of 2^-i, Q.16 radians
  /* verilator lint_off UNUSEDSIGNAL */
  function [AW-1:0] atan_step;
    input integer step;
    integer value;
    begin
      case (step)
        0: value = 51472;
        1: value = 30386;
        2: value = 16055;
        3: value = 8150;
        4: value = 4091;
        5: value = 2047;
        6: value = 1024;
        7: value = 512;
        8: value = 256;
        9: value = 128;
        10: value = 64;
        11: value = 32;
        12: value = 16;
        13: value = 8;
        14: value = 4;
        default: value = 2;
      endcase
      atan_step = value[AW-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // CORDIC vectoring
  wire signed [CW-1:0] scv_cx_in = {
    {(CW - CIN_W) {pix_z[GBF_LV_COORD_W-1]}}, pix_z[GBF_LV_COORD_W-1:POS_SHIFT]
  };
  wire signed [CW-1:0] scv_cy_in = {
    {(CW - CIN_W) {pix_x[GBF_LV_COORD_W-1]}}, pix_x[GBF_LV_COORD_W-1:POS_SHIFT]
  };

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
        assign zero_in  = pix_z[GBF_LV_COORD_W-1];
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

  wire scv_valid_c = g_iter[ITER-1].valid;
  wire [TAG_W-1:0] scv_tag_c = g_iter[ITER-1].tag;
  wire scv_zero_c = g_iter[ITER-1].zero;
  wire signed [CW-1:0] scv_cx_c = g_iter[ITER-1].cx;
  wire signed [AW-1:0] scv_ca_c = g_iter[ITER-1].ca;

  // Stage A
  reg scv_valid_a;
  reg [TAG_W-1:0] scv_tag_a;
  reg scv_zero_a;
  reg signed [RAD_HI_W-1:0] scv_rad_hi_a;
  reg [RAD_LO_W-1:0] scv_rad_lo_a;
  reg signed [ANGLE_D_W-1:0] scv_dang_a;

  // Stage B
  reg scv_valid_b;
  reg [TAG_W-1:0] scv_tag_b;
  reg scv_zero_b;
  reg signed [RADIUS_W-1:0] scv_radius_b;
  reg signed [ANG_PROD_W-1:0] scv_ang_hi_b;
  reg [ANG_LO_W+SCALE_W-1:0] scv_ang_lo_b;

  // Stage C
  reg scv_valid_c2;
  reg [TAG_W-1:0] scv_tag_c2;
  reg scv_zero_c2;
  reg signed [RADIUS_W-1:0] scv_dn_c2;
  reg signed [LF_W-1:0] scv_lf_c2;

  // Stage D
  reg scv_valid_d;
  reg [TAG_W-1:0] scv_tag_d;
  reg scv_zero_d;
  reg signed [NF_PROD_W-1:0] scv_nf_hi_d;
  reg [DN_LO_W+SCALE_W-1:0] scv_nf_lo_d;
  reg signed [LF_W-1:0] scv_lf_d;

  // Stage E
  reg scv_valid_e;
  reg [TAG_W-1:0] scv_tag_e;
  reg scv_zero_e;
  reg signed [NF_W-1:0] scv_nf_e;
  reg signed [LF_W-1:0] scv_lf_e;

  // Stage F
  reg scv_valid_f;
  reg [TAG_W-1:0] scv_tag_f;
  reg scv_zero_f;
  reg [GBF_NAPPE_W-1:0] scv_nappe_f;
  reg [GBF_LV_FRAC_W-1:0] scv_nappe_frac_f;
  reg [GBF_LV_LINE_W-1:0] scv_line_f;
  reg [GBF_LV_FRAC_W-1:0] scv_line_frac_f;

  wire signed [CX_HI_W-1:0] scv_cx_hi_c = scv_cx_c[CW-1:CX_LO_W];
  wire [CX_LO_W-1:0] scv_cx_lo_c = scv_cx_c[CX_LO_W-1:0];
  wire signed [AW-1:0] scv_a0_c = scv_tag_c[TAG_PLANE] ? cfg_el_a0 : cfg_az_a0;
  wire [`GBF_LV_SCALE_W-1:0] scv_lscale_b = scv_tag_a[TAG_PLANE] ? cfg_el_lscale : cfg_az_lscale;
  wire [GBF_LV_LINES_W-1:0] scv_lines_f = scv_tag_e[TAG_PLANE] ? cfg_el_lines : cfg_az_lines;

  // Remove the gain, and offset the angle
  always @(posedge clk) begin
    scv_tag_a <= scv_tag_c;
    scv_zero_a <= scv_zero_c;
    scv_rad_hi_a <= scv_cx_hi_c * $signed({1'b0, GAIN_INV});
    scv_rad_lo_a <= scv_cx_lo_c * GAIN_INV;
    scv_dang_a <= {scv_ca_c[AW-1], scv_ca_c} - {scv_a0_c[AW-1], scv_a0_c};
  end

  wire signed [RAD_SUM_W-1:0] scv_rad_sum_a = {scv_rad_hi_a, {CX_LO_W{1'b0}}} +
      {{(RAD_SUM_W - RAD_LO_W) {1'b0}}, scv_rad_lo_a} + RAD_HALF;
  wire signed [ANG_HI_W-1:0] scv_dang_hi_a = scv_dang_a[ANGLE_D_W-1:ANG_LO_W];
  wire [ANG_LO_W-1:0] scv_dang_lo_a = scv_dang_a[ANG_LO_W-1:0];

  // Round the radius, and scale the angle to lines
  always @(posedge clk) begin
    scv_tag_b <= scv_tag_a;
    scv_zero_b <= scv_zero_a;
    scv_radius_b <= scv_rad_sum_a[RADIUS_SHIFT+:RADIUS_W];
    scv_ang_hi_b <= scv_dang_hi_a * $signed({1'b0, scv_lscale_b});
    scv_ang_lo_b <= scv_dang_lo_a * scv_lscale_b;
  end

  wire signed [ANG_SUM_W-1:0] scv_ang_sum_b = {scv_ang_hi_b, {ANG_LO_W{1'b0}}} +
      {{(ANG_SUM_W - ANG_LO_W - SCALE_W) {1'b0}}, scv_ang_lo_b};

  // Offset the radius to the first nappe
  always @(posedge clk) begin
    scv_tag_c2  <= scv_tag_b;
    scv_zero_c2 <= scv_zero_b;
    scv_dn_c2   <= scv_radius_b - $signed({{(RADIUS_W - `GBF_RADIUS_W) {1'b0}}, cfg_r0});
    scv_lf_c2   <= scv_ang_sum_b[LINE_SHIFT+:LF_W];
  end

  wire signed [DN_HI_W-1:0] scv_dn_hi_c2 = scv_dn_c2[RADIUS_W-1:DN_LO_W];
  wire [DN_LO_W-1:0] scv_dn_lo_c2 = scv_dn_c2[DN_LO_W-1:0];

  // Scale the radius to nappes
  always @(posedge clk) begin
    scv_tag_d   <= scv_tag_c2;
    scv_zero_d  <= scv_zero_c2;
    scv_nf_hi_d <= scv_dn_hi_c2 * $signed({1'b0, cfg_nscale});
    scv_nf_lo_d <= scv_dn_lo_c2 * cfg_nscale;
    scv_lf_d    <= scv_lf_c2;
  end

  wire signed [NF_SUM_W-1:0] scv_nf_sum_d = {scv_nf_hi_d, {DN_LO_W{1'b0}}} +
      {{(NF_SUM_W - DN_LO_W - SCALE_W) {1'b0}}, scv_nf_lo_d};

  always @(posedge clk) begin
    scv_tag_e  <= scv_tag_d;
    scv_zero_e <= scv_zero_d;
    scv_nf_e   <= scv_nf_sum_d[NAPPE_SHIFT+:NF_W];
    scv_lf_e   <= scv_lf_d;
  end

  // Keep pixels inside the sector and the nappes
  wire scv_nf_low_e = scv_nf_e[NF_W-1];
  wire scv_nf_high_e = scv_nf_e > $signed(
      {{(NF_W - `GBF_NAPPES_W - FRAC_W) {1'b0}}, cfg_nappes - NAPPES_ONE, {FRAC_W{1'b0}}}
  );
  wire scv_lf_low_e = scv_lf_e[LF_W-1];
  wire scv_lf_high_e = scv_lf_e > $signed(
      {{(LF_W - GBF_LV_LINES_W - FRAC_W) {1'b0}}, scv_lines_f - LINES_ONE, {FRAC_W{1'b0}}}
  );

  always @(posedge clk) begin
    scv_tag_f <= scv_tag_e;
    scv_zero_f <= scv_zero_e || scv_nf_low_e || scv_nf_high_e || scv_lf_low_e || scv_lf_high_e ||
        cfg_nappes == {`GBF_NAPPES_W{1'b0}} || scv_lines_f == {GBF_LV_LINES_W{1'b0}};
    scv_nappe_f <= scv_nf_e[FRAC_W+:GBF_NAPPE_W];
    scv_nappe_frac_f <= scv_nf_e[FRAC_W-1:0];
    scv_line_f <= scv_lf_e[FRAC_W+:GBF_LV_LINE_W];
    scv_line_frac_f <= scv_lf_e[FRAC_W-1:0];
  end

  wire scv_unused = &{
      1'b0,
      pix_x[POS_SHIFT-1:0],
      pix_z[POS_SHIFT-1:0],
      g_iter[ITER-1].cy,
      scv_rad_sum_a[RAD_SUM_W-1],
      scv_rad_sum_a[RADIUS_SHIFT-1:0],
      scv_ang_sum_b[LINE_SHIFT-1:0],
      scv_nf_sum_d[NAPPE_SHIFT-1:0]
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
