// Transmit delay generator
`include "gbf_build.vh"

module gbf_txd_gen (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          evt_start,
    input  wire                          evt_abort,
    input  wire [     `GBF_ORIGIN_W-1:0] evt_origin,
    input  wire [      `GBF_ANGLE_W-1:0] evt_az0,
    input  wire [      `GBF_ANGLE_W-1:0] evt_el0,
    input  wire [       `GBF_LINE_W-1:0] evt_width,
    input  wire [       `GBF_LINE_W-1:0] evt_height,
    input  wire [      `GBF_LINES_W-1:0] cfg_lines,
    input  wire [     `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire [     `GBF_RADIUS_W-1:0] cfg_r0,
    input  wire [`GBF_RADIUS_STEP_W-1:0] cfg_dr,
    input  wire [      `GBF_PITCH_W-1:0] cfg_pitch,
    input  wire                          gen_credit,
    output wire                          gen_take,
    output wire                          org_rd_en,
    output wire [`GBF_ORIGIN_ADDR_W-1:0] org_rd_addr,
    input  wire                          org_rd_valid,
    input  wire [`GBF_ORIGIN_WORD_W-1:0] org_rd_data,
    output wire                          line_rd_en,
    output wire [      `GBF_ANGLE_W-1:0] az_rd_addr,
    output wire [      `GBF_ANGLE_W-1:0] el_rd_addr,
    input  wire [ `GBF_ANGLE_WORD_W-1:0] az_rd_data,
    input  wire [ `GBF_ANGLE_WORD_W-1:0] el_rd_data,
    output reg                           setup_done,
    output reg  [        `GBF_LO0_W-1:0] setup_lo0,
    output wire                          pt_valid,
    output wire [         `GBF_Q4_W-1:0] pt_tx,
    output wire [      `GBF_STEER_W-1:0] pt_kt,
    output wire [      `GBF_STEER_W-1:0] pt_kp
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  // Table word formats
  localparam integer COORD_W = GBF_Q4_W;
  localparam integer LO0_LSB = COORD_W;
  localparam integer TRIG_W = GBF_TRIG_W;
  localparam integer TRIG_FRAC_W = GBF_TRIG_FRAC_W;
  localparam integer SIN_LSB = 0;
  localparam integer COS_LSB = TRIG_W;
  localparam integer ORIGIN_SEL_W = `GBF_ORIGIN_ADDR_W - GBF_ORIGIN_W;
  localparam [ORIGIN_SEL_W-1:0] WORD_OX = 0;
  localparam [ORIGIN_SEL_W-1:0] WORD_OY = 1;
  localparam [ORIGIN_SEL_W-1:0] WORD_OZ = 2;
  localparam [ORIGIN_SEL_W-1:0] WORD_ST = 3;
  localparam [ORIGIN_SEL_W-1:0] ORIGIN_SEL_ONE = 1;

  // Point counters
  localparam integer RADIUS_W = `GBF_RADIUS_W;
  localparam integer RADIUS_STEP_W = `GBF_RADIUS_STEP_W;
  localparam integer LINES_W = `GBF_LINES_W;
  localparam integer NAPPES_W = `GBF_NAPPES_W;
  localparam integer LINE_W = `GBF_LINE_W;
  localparam [LINES_W-1:0] LINES_ONE = 1;
  localparam [NAPPES_W-1:0] NAPPES_ONE = 1;
  localparam [LINE_W-1:0] LINE_ONE = 1;

  // Origin squares
  localparam integer SQUARE_W = 2 * COORD_W;
  localparam integer SQ_W = SQUARE_W - 1;
  localparam integer O2_W = SQ_W + 1;

  // Direction and steering products
  localparam integer STEER_W = `GBF_STEER_W;
  localparam integer PITCH_S_W = `GBF_PITCH_W + 1;
  localparam integer STEER_SHIFT = GBF_PITCH_FRAC_W + TRIG_FRAC_W - GBF_STEER_FRAC_W;
  localparam integer DIR_PROD_W = 2 * TRIG_W;
  localparam integer UY_W = DIR_PROD_W - TRIG_FRAC_W;
  localparam integer KT_PROD_W = PITCH_S_W + TRIG_W;
  localparam integer KP_PROD_W = PITCH_S_W + UY_W;
  localparam signed [DIR_PROD_W-1:0] DIR_HALF = 1 << (TRIG_FRAC_W - 1);
  localparam signed [KT_PROD_W-1:0] KT_HALF = 1 << (STEER_SHIFT - 1);
  localparam signed [KP_PROD_W-1:0] KP_HALF = 1 << (STEER_SHIFT - 1);
  localparam signed [KT_PROD_W-1:0] KT_MAX = (1 << (STEER_W - 1)) - 1;
  localparam signed [KT_PROD_W-1:0] KT_MIN = -(1 << (STEER_W - 1));
  localparam signed [KP_PROD_W-1:0] KP_MAX = (1 << (STEER_W - 1)) - 1;
  localparam signed [KP_PROD_W-1:0] KP_MIN = -(1 << (STEER_W - 1));

  // Origin projection
  localparam integer POX_W = COORD_W + TRIG_W;
  localparam integer POY_W = COORD_W + UY_W;
  localparam integer SXY_W = POY_W + 1;
  localparam integer OU_SUM_W = SXY_W + 1;
  localparam integer OU_W = OU_SUM_W - TRIG_FRAC_W;
  localparam signed [OU_SUM_W-1:0] OU_HALF = 1 << (TRIG_FRAC_W - 1);

  // Radius products and distance squared
  localparam integer OU_LO_W = OU_W / 2;
  localparam integer OU_HI_W = OU_W - OU_LO_W;
  localparam integer ROU_LO_W = RADIUS_W + OU_LO_W;
  localparam integer ROU_HI_W = RADIUS_W + 1 + OU_HI_W;
  localparam integer RR_W = 2 * RADIUS_W;
  localparam integer NEAR_W = RR_W + 2;
  localparam integer FAR_W = ROU_HI_W + OU_LO_W + 2;
  localparam integer ROOT_W = COORD_W + 1;
  localparam integer D2_W = 2 * ROOT_W;
  localparam integer ROOT_STAGES = (ROOT_W + 1) / 2;

  // Start offset
  localparam integer TX_FULL_W = ROOT_W + 2;
  localparam signed [TX_FULL_W-1:0] TX_MAX = (1 << (GBF_Q4_W - 1)) - 1;
  localparam signed [TX_FULL_W-1:0] TX_MIN = -(1 << (GBF_Q4_W - 1));

  // Event setup
  reg         [       GBF_ORIGIN_W-1:0] txd_org_index;
  reg                                   txd_org_busy;
  reg         [       ORIGIN_SEL_W-1:0] txd_org_count;
  reg                                   txd_org_armed;
  reg         [       ORIGIN_SEL_W-1:0] txd_org_ret;
  reg signed  [            COORD_W-1:0] txd_ox;
  reg signed  [            COORD_W-1:0] txd_oy;
  reg signed  [            COORD_W-1:0] txd_oz;
  reg signed  [            COORD_W-1:0] txd_st;
  reg                                   txd_sq_valid;
  reg         [               SQ_W-1:0] txd_sq;
  reg         [               O2_W-1:0] txd_o2;
  wire signed [            COORD_W-1:0] txd_org_coord;
  // A square is never negative, so its sign bit is not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [           SQUARE_W-1:0] txd_org_square;
  /* verilator lint_on UNUSEDSIGNAL */

  // Point counters
  reg                                   txd_gen_active;
  reg         [           NAPPES_W-1:0] txd_gen_nappe;
  reg         [            LINES_W-1:0] txd_gen_line;
  reg         [             LINE_W-1:0] txd_gen_col;
  reg         [             LINE_W-1:0] txd_gen_row;
  reg         [           RADIUS_W-1:0] txd_gen_r;
  reg         [        GBF_ANGLE_W-1:0] txd_gen_az0;
  reg         [        GBF_ANGLE_W-1:0] txd_gen_el0;
  reg         [             LINE_W-1:0] txd_gen_width;
  reg         [             LINE_W-1:0] txd_gen_height;
  wire                                  txd_gen_line_end;
  wire                                  txd_gen_col_end;

  // Geometry pipeline
  reg                                   txd_v_s1;
  reg                                   txd_v_s2;
  reg                                   txd_v_s3;
  reg                                   txd_v_s4;
  reg                                   txd_v_s5;
  reg                                   txd_v_s6;
  reg                                   txd_v_s7;
  reg                                   txd_v_s8;
  reg                                   txd_v_s9;
  reg                                   txd_v_s10;
  reg                                   txd_v_s21;
  reg         [           RADIUS_W-1:0] txd_r_s1;
  reg         [           RADIUS_W-1:0] txd_r_s2;
  reg         [           RADIUS_W-1:0] txd_r_s3;
  reg         [           RADIUS_W-1:0] txd_r_s4;
  reg         [           RADIUS_W-1:0] txd_r_s5;
  reg         [           RADIUS_W-1:0] txd_r_s6;
  reg         [           RADIUS_W-1:0] txd_r_s7;
  reg signed  [         DIR_PROD_W-1:0] txd_ctsp_s3;
  reg signed  [         DIR_PROD_W-1:0] txd_ctcp_s3;
  reg signed  [          KT_PROD_W-1:0] txd_pst_s3;
  reg signed  [             TRIG_W-1:0] txd_ux_s3;
  reg signed  [             TRIG_W-1:0] txd_ux_s4;
  reg signed  [               UY_W-1:0] txd_uy_s4;
  reg signed  [               UY_W-1:0] txd_uz_s4;
  reg signed  [            STEER_W-1:0] txd_kt_s4;
  reg signed  [              POX_W-1:0] txd_pox_s5;
  reg signed  [              POY_W-1:0] txd_poy_s5;
  reg signed  [              POY_W-1:0] txd_poz_s5;
  reg signed  [          KP_PROD_W-1:0] txd_puy_s5;
  reg signed  [            STEER_W-1:0] txd_kt_s5;
  reg signed  [              SXY_W-1:0] txd_sxy_s6;
  reg signed  [              POY_W-1:0] txd_poz_s6;
  reg signed  [            STEER_W-1:0] txd_kt_s6;
  reg signed  [            STEER_W-1:0] txd_kp_s6;
  reg signed  [               OU_W-1:0] txd_ou_s7;
  reg signed  [            STEER_W-1:0] txd_kt_s7;
  reg signed  [            STEER_W-1:0] txd_kp_s7;
  reg         [           ROU_LO_W-1:0] txd_rou_lo_s8;
  reg signed  [           ROU_HI_W-1:0] txd_rou_hi_s8;
  reg         [               RR_W-1:0] txd_rr_s8;
  reg signed  [            STEER_W-1:0] txd_kt_s8;
  reg signed  [            STEER_W-1:0] txd_kp_s8;
  reg signed  [             NEAR_W-1:0] txd_near_s9;
  reg signed  [              FAR_W-1:0] txd_far_s9;
  reg signed  [            STEER_W-1:0] txd_kt_s9;
  reg signed  [            STEER_W-1:0] txd_kp_s9;
  reg         [               D2_W-1:0] txd_d2_s10;
  reg signed  [            STEER_W-1:0] txd_kt_s10;
  reg signed  [            STEER_W-1:0] txd_kp_s10;
  reg signed  [           GBF_Q4_W-1:0] txd_tx_s21;
  reg signed  [            STEER_W-1:0] txd_kt_s21;
  reg signed  [            STEER_W-1:0] txd_kp_s21;
  reg         [STEER_W*ROOT_STAGES-1:0] txd_kt_pipe;
  reg         [STEER_W*ROOT_STAGES-1:0] txd_kp_pipe;
  wire signed [             TRIG_W-1:0] txd_sin_theta;
  wire signed [             TRIG_W-1:0] txd_cos_theta;
  wire signed [             TRIG_W-1:0] txd_sin_phi;
  wire signed [             TRIG_W-1:0] txd_cos_phi;
  wire signed [          PITCH_S_W-1:0] txd_pitch;
  wire signed [          KT_PROD_W-1:0] txd_kt_round;
  wire signed [          KP_PROD_W-1:0] txd_kp_round;

  // The rounded sums drop their fraction bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [         DIR_PROD_W-1:0] txd_uy_round;
  wire signed [         DIR_PROD_W-1:0] txd_uz_round;
  wire signed [           OU_SUM_W-1:0] txd_ou_round;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [             NEAR_W-1:0] txd_rr_ext;
  wire signed [             NEAR_W-1:0] txd_rou_lo_x2;
  wire signed [              FAR_W-1:0] txd_o2_ext;
  wire signed [              FAR_W-1:0] txd_rou_hi_x2;
  wire signed [              FAR_W-1:0] txd_d2_signed;
  wire                                  txd_root_valid;
  wire        [             ROOT_W-1:0] txd_root;
  wire signed [          TX_FULL_W-1:0] txd_tx_full;
  wire                                  txd_flush;

  assign txd_flush   = evt_start || evt_abort;

  // Read the four words of the event's origin
  assign org_rd_en   = txd_org_busy;
  assign org_rd_addr = {txd_org_index, txd_org_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_org_index <= {GBF_ORIGIN_W{1'b0}};
      txd_org_busy  <= 1'b0;
      txd_org_count <= {ORIGIN_SEL_W{1'b0}};
      txd_org_armed <= 1'b0;
      txd_org_ret   <= {ORIGIN_SEL_W{1'b0}};
    end else if (evt_start) begin
      txd_org_index <= evt_origin;
      txd_org_busy  <= 1'b1;
      txd_org_count <= {ORIGIN_SEL_W{1'b0}};
      txd_org_armed <= 1'b1;
      txd_org_ret   <= {ORIGIN_SEL_W{1'b0}};
    end else if (evt_abort) begin
      txd_org_busy  <= 1'b0;
      txd_org_armed <= 1'b0;
    end else begin
      if (txd_org_busy) begin
        txd_org_count <= txd_org_count + ORIGIN_SEL_ONE;
        if (txd_org_count == WORD_ST) txd_org_busy <= 1'b0;
      end
      if (txd_org_armed && org_rd_valid) begin
        txd_org_ret <= txd_org_ret + ORIGIN_SEL_ONE;
        if (txd_org_ret == WORD_ST) txd_org_armed <= 1'b0;
      end
    end
  end

  // Keep the coordinates and square them as they arrive
  assign txd_org_coord  = org_rd_data[COORD_W-1:0];
  assign txd_org_square = txd_org_coord * txd_org_coord;

  always @(posedge clk) begin
    if (org_rd_valid) begin
      case (txd_org_ret)
        WORD_OX: txd_ox <= txd_org_coord;
        WORD_OY: txd_oy <= txd_org_coord;
        WORD_OZ: txd_oz <= txd_org_coord;
        default: begin
          txd_st    <= txd_org_coord;
          setup_lo0 <= org_rd_data[LO0_LSB+:`GBF_LO0_W];
        end
      endcase
    end
    txd_sq <= txd_org_square[SQ_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_sq_valid <= 1'b0;
      txd_o2       <= {O2_W{1'b0}};
      setup_done   <= 1'b0;
    end else begin
      txd_sq_valid <= txd_org_armed && org_rd_valid && txd_org_ret != WORD_ST && !txd_flush;
      setup_done   <= txd_org_armed && org_rd_valid && txd_org_ret == WORD_ST && !txd_flush;
      if (evt_start) txd_o2 <= {O2_W{1'b0}};
      else if (txd_sq_valid) txd_o2 <= txd_o2 + {1'b0, txd_sq};
    end
  end

  // Walk the focal points nappe by nappe, line by line
  assign gen_take         = txd_gen_active && gen_credit;
  assign txd_gen_line_end = txd_gen_line == cfg_lines - LINES_ONE;
  assign txd_gen_col_end  = txd_gen_col == txd_gen_width - LINE_ONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_gen_active <= 1'b0;
      txd_gen_nappe  <= {NAPPES_W{1'b0}};
      txd_gen_line   <= {LINES_W{1'b0}};
      txd_gen_col    <= {LINE_W{1'b0}};
      txd_gen_row    <= {LINE_W{1'b0}};
      txd_gen_r      <= {RADIUS_W{1'b0}};
      txd_gen_az0    <= {GBF_ANGLE_W{1'b0}};
      txd_gen_el0    <= {GBF_ANGLE_W{1'b0}};
      txd_gen_width  <= {LINE_W{1'b0}};
      txd_gen_height <= {LINE_W{1'b0}};
    end else if (txd_flush) begin
      txd_gen_active <= 1'b0;
      if (evt_start) begin
        txd_gen_nappe  <= {NAPPES_W{1'b0}};
        txd_gen_line   <= {LINES_W{1'b0}};
        txd_gen_col    <= {LINE_W{1'b0}};
        txd_gen_row    <= {LINE_W{1'b0}};
        txd_gen_r      <= cfg_r0;
        txd_gen_az0    <= evt_az0;
        txd_gen_el0    <= evt_el0;
        txd_gen_width  <= evt_width;
        txd_gen_height <= evt_height;
      end
    end else if (setup_done) begin
      txd_gen_active <= 1'b1;
    end else if (gen_take) begin
      if (txd_gen_line_end) begin
        txd_gen_line <= {LINES_W{1'b0}};
        txd_gen_col <= {LINE_W{1'b0}};
        txd_gen_row <= {LINE_W{1'b0}};
        txd_gen_nappe <= txd_gen_nappe + NAPPES_ONE;
        txd_gen_r <= txd_gen_r + {{(RADIUS_W - RADIUS_STEP_W) {1'b0}}, cfg_dr};
        if (txd_gen_nappe == cfg_nappes - NAPPES_ONE) txd_gen_active <= 1'b0;
      end else begin
        txd_gen_line <= txd_gen_line + LINES_ONE;
        if (txd_gen_col_end) begin
          txd_gen_col <= {LINE_W{1'b0}};
          txd_gen_row <= (txd_gen_row == txd_gen_height - LINE_ONE) ? {LINE_W{1'b0}} : txd_gen_row + LINE_ONE;
        end else begin
          txd_gen_col <= txd_gen_col + LINE_ONE;
        end
      end
    end
  end

  // Read the line's angles
  assign line_rd_en = gen_take;
  assign az_rd_addr = txd_gen_az0 + txd_gen_col[GBF_ANGLE_W-1:0];
  assign el_rd_addr = txd_gen_el0 + txd_gen_row[GBF_ANGLE_W-1:0];

  // Valid flags of the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_v_s1  <= 1'b0;
      txd_v_s2  <= 1'b0;
      txd_v_s3  <= 1'b0;
      txd_v_s4  <= 1'b0;
      txd_v_s5  <= 1'b0;
      txd_v_s6  <= 1'b0;
      txd_v_s7  <= 1'b0;
      txd_v_s8  <= 1'b0;
      txd_v_s9  <= 1'b0;
      txd_v_s10 <= 1'b0;
      txd_v_s21 <= 1'b0;
    end else begin
      txd_v_s1  <= gen_take && !txd_flush;
      txd_v_s2  <= txd_v_s1 && !txd_flush;
      txd_v_s3  <= txd_v_s2 && !txd_flush;
      txd_v_s4  <= txd_v_s3 && !txd_flush;
      txd_v_s5  <= txd_v_s4 && !txd_flush;
      txd_v_s6  <= txd_v_s5 && !txd_flush;
      txd_v_s7  <= txd_v_s6 && !txd_flush;
      txd_v_s8  <= txd_v_s7 && !txd_flush;
      txd_v_s9  <= txd_v_s8 && !txd_flush;
      txd_v_s10 <= txd_v_s9 && !txd_flush;
      txd_v_s21 <= txd_root_valid && !txd_flush;
    end
  end

  // Table read stages
  always @(posedge clk) begin
    txd_r_s1 <= txd_gen_r;
    txd_r_s2 <= txd_r_s1;
  end

  // Direction products and the azimuth steering term
  assign txd_sin_theta = az_rd_data[SIN_LSB+:TRIG_W];
  assign txd_cos_theta = az_rd_data[COS_LSB+:TRIG_W];
  assign txd_sin_phi   = el_rd_data[SIN_LSB+:TRIG_W];
  assign txd_cos_phi   = el_rd_data[COS_LSB+:TRIG_W];
  assign txd_pitch     = {1'b0, cfg_pitch};

  always @(posedge clk) begin
    txd_ctsp_s3 <= txd_cos_theta * txd_sin_phi;
    txd_ctcp_s3 <= txd_cos_theta * txd_cos_phi;
    txd_pst_s3  <= txd_pitch * txd_sin_theta;
    txd_ux_s3   <= txd_sin_theta;
    txd_r_s3    <= txd_r_s2;
  end

  // Round uy, uz and kt
  assign txd_uy_round = txd_ctsp_s3 + DIR_HALF;
  assign txd_uz_round = txd_ctcp_s3 + DIR_HALF;
  assign txd_kt_round = txd_pst_s3 + KT_HALF;

  always @(posedge clk) begin
    txd_uy_s4 <= txd_uy_round[DIR_PROD_W-1:TRIG_FRAC_W];
    txd_uz_s4 <= txd_uz_round[DIR_PROD_W-1:TRIG_FRAC_W];
    txd_kt_s4 <= sat_kt(txd_kt_round >>> STEER_SHIFT);
    txd_ux_s4 <= txd_ux_s3;
    txd_r_s4  <= txd_r_s3;
  end

  // Origin projections and the elevation steering term
  always @(posedge clk) begin
    txd_pox_s5 <= txd_ox * txd_ux_s4;
    txd_poy_s5 <= txd_oy * txd_uy_s4;
    txd_poz_s5 <= txd_oz * txd_uz_s4;
    txd_puy_s5 <= txd_pitch * txd_uy_s4;
    txd_kt_s5  <= txd_kt_s4;
    txd_r_s5   <= txd_r_s4;
  end

  assign txd_kp_round = txd_puy_s5 + KP_HALF;

  always @(posedge clk) begin
    txd_sxy_s6 <= {{(SXY_W - POX_W) {txd_pox_s5[POX_W-1]}}, txd_pox_s5} + {txd_poy_s5[POY_W-1], txd_poy_s5};
    txd_poz_s6 <= txd_poz_s5;
    txd_kp_s6 <= sat_kp(txd_kp_round >>> STEER_SHIFT);
    txd_kt_s6 <= txd_kt_s5;
    txd_r_s6 <= txd_r_s5;
  end

  // Projection of the origin on the line, Q.4
  assign txd_ou_round = {txd_sxy_s6[SXY_W-1], txd_sxy_s6} + {{(OU_SUM_W - POY_W) {txd_poz_s6[POY_W-1]}}, txd_poz_s6} + OU_HALF;

  always @(posedge clk) begin
    txd_ou_s7 <= txd_ou_round[OU_SUM_W-1:TRIG_FRAC_W];
    txd_kt_s7 <= txd_kt_s6;
    txd_kp_s7 <= txd_kp_s6;
    txd_r_s7  <= txd_r_s6;
  end

  // Radius products, split to keep each multiply near 16 bits
  always @(posedge clk) begin
    txd_rou_lo_s8 <= txd_r_s7 * txd_ou_s7[OU_LO_W-1:0];
    txd_rou_hi_s8 <= $signed({1'b0, txd_r_s7}) * $signed(txd_ou_s7[OU_W-1:OU_LO_W]);
    txd_rr_s8     <= txd_r_s7 * txd_r_s7;
    txd_kt_s8     <= txd_kt_s7;
    txd_kp_s8     <= txd_kp_s7;
  end

  // Distance squared, Q.8, one long addition per stage
  assign txd_rr_ext    = {{(NEAR_W - RR_W) {1'b0}}, txd_rr_s8};
  assign txd_rou_lo_x2 = {{(NEAR_W - ROU_LO_W - 1) {1'b0}}, txd_rou_lo_s8, 1'b0};
  assign txd_o2_ext    = {{(FAR_W - O2_W) {1'b0}}, txd_o2};
  assign txd_rou_hi_x2 = {txd_rou_hi_s8[ROU_HI_W-1], txd_rou_hi_s8, {(OU_LO_W + 1) {1'b0}}};

  always @(posedge clk) begin
    txd_near_s9 <= txd_rr_ext - txd_rou_lo_x2;
    txd_far_s9  <= txd_o2_ext - txd_rou_hi_x2;
    txd_kt_s9   <= txd_kt_s8;
    txd_kp_s9   <= txd_kp_s8;
  end

  assign txd_d2_signed = {{(FAR_W - NEAR_W) {txd_near_s9[NEAR_W-1]}}, txd_near_s9} + txd_far_s9;

  always @(posedge clk) begin
    if (txd_d2_signed < 0) txd_d2_s10 <= {D2_W{1'b0}};
    else if (txd_d2_signed[FAR_W-1:D2_W] != {(FAR_W - D2_W) {1'b0}}) txd_d2_s10 <= {D2_W{1'b1}};
    else txd_d2_s10 <= txd_d2_signed[D2_W-1:0];
    txd_kt_s10 <= txd_kt_s9;
    txd_kp_s10 <= txd_kp_s9;
  end

  // Square root, Q.4
  gbf_txd_isqrt #(
      .IN_W(D2_W)
  ) u_isqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (txd_flush),
      .in_valid (txd_v_s10),
      .in_value (txd_d2_s10),
      .out_valid(txd_root_valid),
      .out_root (txd_root)
  );

  // Carry the steering terms past the root
  always @(posedge clk) begin
    txd_kt_pipe <= {txd_kt_pipe[STEER_W*(ROOT_STAGES-1)-1:0], txd_kt_s10};
    txd_kp_pipe <= {txd_kp_pipe[STEER_W*(ROOT_STAGES-1)-1:0], txd_kp_s10};
  end

  // Subtract the start offset
  assign txd_tx_full = $signed(
      {{(TX_FULL_W - ROOT_W) {1'b0}}, txd_root}
  ) - {{(TX_FULL_W - COORD_W) {txd_st[COORD_W-1]}}, txd_st};

  always @(posedge clk) begin
    txd_tx_s21 <= sat_tx(txd_tx_full);
    txd_kt_s21 <= txd_kt_pipe[STEER_W*ROOT_STAGES-1-:STEER_W];
    txd_kp_s21 <= txd_kp_pipe[STEER_W*ROOT_STAGES-1-:STEER_W];
  end

  assign pt_valid = txd_v_s21;
  assign pt_tx    = txd_tx_s21;
  assign pt_kt    = txd_kt_s21;
  assign pt_kp    = txd_kp_s21;

  // Saturate the steering terms and the delay
  function automatic [STEER_W-1:0] sat_kt;
    input signed [KT_PROD_W-1:0] value;
    begin
      if (value > KT_MAX) sat_kt = KT_MAX[STEER_W-1:0];
      else if (value < KT_MIN) sat_kt = KT_MIN[STEER_W-1:0];
      else sat_kt = value[STEER_W-1:0];
    end
  endfunction

  function automatic [STEER_W-1:0] sat_kp;
    input signed [KP_PROD_W-1:0] value;
    begin
      if (value > KP_MAX) sat_kp = KP_MAX[STEER_W-1:0];
      else if (value < KP_MIN) sat_kp = KP_MIN[STEER_W-1:0];
      else sat_kp = value[STEER_W-1:0];
    end
  endfunction

  function automatic [GBF_Q4_W-1:0] sat_tx;
    input signed [TX_FULL_W-1:0] value;
    begin
      if (value > TX_MAX) sat_tx = TX_MAX[GBF_Q4_W-1:0];
      else if (value < TX_MIN) sat_tx = TX_MIN[GBF_Q4_W-1:0];
      else sat_tx = value[GBF_Q4_W-1:0];
    end
  endfunction

endmodule
