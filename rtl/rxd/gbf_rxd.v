// Receive delay indices
`include "gbf_build.vh"

module gbf_rxd (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 tbl_ld_en,
    input  wire [           `GBF_TBL_SEL_W-1:0] tbl_ld_sel,
    input  wire [          `GBF_TBL_ADDR_W-1:0] tbl_ld_addr,
    input  wire [          `GBF_TBL_DATA_W-1:0] tbl_ld_data,
    input  wire                                 seq_evt_start,
    input  wire                                 seq_evt_abort,
    input  wire [            `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire [              `GBF_SPAN_W-1:0] cfg_span,
    input  wire [               `GBF_IDX_W-1:0] cfg_samples,
    input  wire [             `GBF_PITCH_W-1:0] cfg_pitch,
    input  wire [              `GBF_FNUM_W-1:0] cfg_fnum,
    input  wire                                 txd_fp_valid,
    input  wire [             `GBF_NAPPE_W-1:0] txd_fp_nappe,
    input  wire [              `GBF_LINE_W-1:0] txd_fp_line,
    input  wire [            `GBF_EVT_ID_W-1:0] txd_fp_evt_id,
    input  wire                                 txd_fp_first,
    input  wire                                 txd_fp_last,
    input  wire [                `GBF_Q4_W-1:0] txd_fp_tx,
    input  wire [               `GBF_IDX_W-1:0] txd_fp_lo,
    input  wire [             `GBF_STEER_W-1:0] txd_fp_kt,
    input  wire [             `GBF_STEER_W-1:0] txd_fp_kp,
    input  wire [            `GBF_RADIUS_W-1:0] txd_fp_r,
    input  wire [             `GBF_NAPPE_W-1:0] txd_next_nappe,
    output wire                                 rxd_row_ready,
    output wire                                 rxd_rd_valid,
    output wire [`GBF_N_CH*`GBF_RD_INDEX_W-1:0] rxd_rd_index,
    output wire [                `GBF_N_CH-1:0] rxd_rd_outwin,
    output wire [                `GBF_N_CH-1:0] rxd_rd_outap,
    output wire [             `GBF_NAPPE_W-1:0] rxd_fp_nappe,
    output wire [              `GBF_LINE_W-1:0] rxd_fp_line,
    output wire [            `GBF_EVT_ID_W-1:0] rxd_fp_evt_id,
    output wire                                 rxd_fp_first,
    output wire                                 rxd_fp_last,
    output wire [           `GBF_TBL_ERR_W-1:0] rxd_tbl_sbe,
    output wire [         `GBF_SBE_COUNT_W-1:0] rxd_tbl_sbe_count,
    output wire [           `GBF_TBL_ERR_W-1:0] rxd_tbl_dbe,
    output wire [           `GBF_TBL_ERR_W-1:0] rxd_tbl_err_addr
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer IW = GBF_D_W + 1;
  localparam integer FRAC_W = GBF_Q4_FRAC_W;
  localparam integer SUM_W = IW + FRAC_W;
  localparam integer STEER_W = `GBF_STEER_W;
  localparam integer SLOT_W = `GBF_ROW_SLOT_W;
  localparam integer SPAN_W = `GBF_SPAN_W;
  localparam integer SB_LAST_BIT = 0;
  localparam integer SB_FIRST_BIT = 1;
  localparam integer SB_EVT_LSB = 2;
  localparam integer SB_LINE_LSB = SB_EVT_LSB + GBF_EVT_ID_W;
  localparam integer SB_NAPPE_LSB = SB_LINE_LSB + GBF_LINE_W;
  localparam integer SB_W = SB_NAPPE_LSB + GBF_NAPPE_W;
  localparam integer COEF_W = GBF_CX_W;
  // Size the products for coefficients below GBF_MAX_COLS in magnitude, and
  // drop one more fraction bit because a coefficient counts half pitches.
  localparam integer PROD_W = STEER_W + $clog2(GBF_MAX_COLS);
  localparam integer PROD_FRAC_W = GBF_STEER_FRAC_W + 1 - FRAC_W;
  localparam integer T_W = PROD_W - PROD_FRAC_W;
  localparam integer TX8_W = GBF_Q4_W + 1;
  localparam integer BOUND_W = GBF_Q4_W + 2;
  localparam integer FULL_W = GBF_Q4_W + 3;
  localparam integer LIMIT_W = GBF_IDX_W + 1;
  localparam integer LIM_W = GBF_REF_W + 2;
  localparam integer CHK_W = LIM_W + 1;
  localparam signed [TX8_W-1:0] TX_HALF = 1 << (FRAC_W - 1);
  localparam signed [BOUND_W-1:0] BOUND_HALF = 1 << (FRAC_W - 1);
  localparam signed [PROD_W-1:0] PROD_HALF = 1 << (PROD_FRAC_W - 1);
  localparam signed [FULL_W-1:0] LIM_MAX = (1 << (LIM_W - 1)) - 1;
  localparam signed [FULL_W-1:0] LIM_MIN = -(1 << (LIM_W - 1));

  // Point pipeline
  reg                                 rxd_v_s1;
  reg                                 rxd_v_s2;
  reg                                 rxd_v_s3;
  reg                                 rxd_v_s4;
  reg                                 rxd_v_s5;
  reg                                 rxd_v_s6;
  reg                                 rxd_v_s7;
  reg                                 rxd_v_s8;
  reg        [              SB_W-1:0] rxd_sb_s1;
  reg        [              SB_W-1:0] rxd_sb_s2;
  reg        [              SB_W-1:0] rxd_sb_s3;
  reg        [              SB_W-1:0] rxd_sb_s4;
  reg        [              SB_W-1:0] rxd_sb_s5;
  reg        [              SB_W-1:0] rxd_sb_s6;
  reg        [              SB_W-1:0] rxd_sb_s7;
  reg        [              SB_W-1:0] rxd_sb_s8;
  reg        [            SLOT_W-1:0] rxd_slot_s1;
  reg        [            SLOT_W-1:0] rxd_slot_s2;
  reg        [            SLOT_W-1:0] rxd_slot_s3;
  reg        [            SLOT_W-1:0] rxd_slot_s4;
  reg        [            SLOT_W-1:0] rxd_slot_s5;
  reg        [            SLOT_W-1:0] rxd_slot_s6;
  reg        [            SLOT_W-1:0] rxd_slot_s7;
  reg signed [          GBF_Q4_W-1:0] rxd_tx_s1;
  reg        [         GBF_IDX_W-1:0] rxd_lo_s1;
  reg signed [           STEER_W-1:0] rxd_kt_s1;
  reg signed [           STEER_W-1:0] rxd_kt_s2;
  reg signed [           STEER_W-1:0] rxd_kt_s3;
  reg signed [           STEER_W-1:0] rxd_kt_s4;
  reg signed [           STEER_W-1:0] rxd_kp_s1;
  reg signed [           STEER_W-1:0] rxd_kp_s2;
  reg signed [           STEER_W-1:0] rxd_kp_s3;
  reg signed [           STEER_W-1:0] rxd_kp_s4;
  reg        [     `GBF_RADIUS_W-1:0] rxd_r_s1;
  reg        [     `GBF_RADIUS_W-1:0] rxd_r_s2;
  reg        [     `GBF_RADIUS_W-1:0] rxd_r_s3;
  reg signed [             TX8_W-1:0] rxd_tx8_s2;
  reg signed [             TX8_W-1:0] rxd_tx8_s3;
  reg signed [             TX8_W-1:0] rxd_tx8_s4;
  reg signed [             TX8_W-1:0] rxd_tx8_s5;
  reg signed [             TX8_W-1:0] rxd_tx8_s6;
  reg signed [           BOUND_W-1:0] rxd_bl_s2;
  reg signed [           BOUND_W-1:0] rxd_bl_s3;
  reg signed [           BOUND_W-1:0] rxd_bl_s4;
  reg signed [           BOUND_W-1:0] rxd_bl_s5;
  reg signed [           BOUND_W-1:0] rxd_bl_s6;
  reg        [           LIMIT_W-1:0] rxd_hsum_s2;
  reg        [           LIMIT_W-1:0] rxd_hlim_s3;
  reg signed [           BOUND_W-1:0] rxd_bu_s4;
  reg signed [           BOUND_W-1:0] rxd_bu_s5;
  reg signed [           BOUND_W-1:0] rxd_bu_s6;

  // Column, row and element terms
  wire       [    GBF_COLS*SUM_W-1:0] rxd_ccol_s7;
  wire       [    GBF_COLS*LIM_W-1:0] rxd_lcol_s7;
  wire       [    GBF_COLS*LIM_W-1:0] rxd_ucol_s7;
  wire       [      GBF_ROWS*T_W-1:0] rxd_brow_s7;
  wire       [GBF_QUAD*GBF_REF_W-1:0] rxd_ref_row;
  wire       [          GBF_QUAD-1:0] rxd_inside_s8;
  wire       [       GBF_N_CH*IW-1:0] rxd_index_s8;
  wire       [          GBF_N_CH-1:0] rxd_outwin_s8;

  // Row and aperture control
  wire                                rxd_ap_valid;
  wire       [            SLOT_W-1:0] rxd_fp_slot;

  // Reference rows
  gbf_rxd_ref #(
      .QUAD(GBF_QUAD)
  ) u_ref (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl_ld_en     (tbl_ld_en),
      .tbl_ld_sel    (tbl_ld_sel),
      .tbl_ld_addr   (tbl_ld_addr),
      .tbl_ld_data   (tbl_ld_data),
      .seq_evt_start (seq_evt_start),
      .seq_evt_abort (seq_evt_abort),
      .cfg_nappes    (cfg_nappes),
      .txd_next_nappe(txd_next_nappe),
      .txd_fp_valid  (txd_fp_valid),
      .txd_fp_last   (txd_fp_last),
      .txd_fp_nappe  (txd_fp_nappe),
      .ap_valid      (rxd_ap_valid),
      .row_ready     (rxd_row_ready),
      .fp_slot       (rxd_fp_slot),
      .use_slot      (rxd_slot_s7),
      .use_row       (rxd_ref_row),
      .tbl_sbe       (rxd_tbl_sbe),
      .tbl_sbe_count (rxd_tbl_sbe_count),
      .tbl_dbe       (rxd_tbl_dbe),
      .tbl_err_addr  (rxd_tbl_err_addr)
  );

  // Aperture mask
  gbf_rxd_ap #(
      .QUAD (GBF_QUAD),
      .QCOLS(GBF_QCOLS),
      .QROWS(GBF_QROWS)
  ) u_ap (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_pitch(cfg_pitch),
      .cfg_fnum (cfg_fnum),
      .r_s3     (rxd_r_s3),
      .ap_valid (rxd_ap_valid),
      .inside_s8(rxd_inside_s8)
  );

  // Valid flags
  // Issued points always run to the end, an abort only stops the fetch.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_v_s1 <= 1'b0;
      rxd_v_s2 <= 1'b0;
      rxd_v_s3 <= 1'b0;
      rxd_v_s4 <= 1'b0;
      rxd_v_s5 <= 1'b0;
      rxd_v_s6 <= 1'b0;
      rxd_v_s7 <= 1'b0;
      rxd_v_s8 <= 1'b0;
    end else begin
      rxd_v_s1 <= txd_fp_valid;
      rxd_v_s2 <= rxd_v_s1;
      rxd_v_s3 <= rxd_v_s2;
      rxd_v_s4 <= rxd_v_s3;
      rxd_v_s5 <= rxd_v_s4;
      rxd_v_s6 <= rxd_v_s5;
      rxd_v_s7 <= rxd_v_s6;
      rxd_v_s8 <= rxd_v_s7;
    end
  end

  // Sideband and row slot
  always @(posedge clk) begin
    rxd_sb_s1   <= {txd_fp_nappe, txd_fp_line, txd_fp_evt_id, txd_fp_first, txd_fp_last};
    rxd_sb_s2   <= rxd_sb_s1;
    rxd_sb_s3   <= rxd_sb_s2;
    rxd_sb_s4   <= rxd_sb_s3;
    rxd_sb_s5   <= rxd_sb_s4;
    rxd_sb_s6   <= rxd_sb_s5;
    rxd_sb_s7   <= rxd_sb_s6;
    rxd_sb_s8   <= rxd_sb_s7;
    rxd_slot_s1 <= rxd_fp_slot;
    rxd_slot_s2 <= rxd_slot_s1;
    rxd_slot_s3 <= rxd_slot_s2;
    rxd_slot_s4 <= rxd_slot_s3;
    rxd_slot_s5 <= rxd_slot_s4;
    rxd_slot_s6 <= rxd_slot_s5;
    rxd_slot_s7 <= rxd_slot_s6;
  end

  // Capture the point
  always @(posedge clk) begin
    rxd_tx_s1 <= txd_fp_tx;
    rxd_lo_s1 <= txd_fp_lo;
    rxd_kt_s1 <= txd_fp_kt;
    rxd_kp_s1 <= txd_fp_kp;
    rxd_r_s1  <= txd_fp_r;
    rxd_kt_s2 <= rxd_kt_s1;
    rxd_kp_s2 <= rxd_kp_s1;
    rxd_r_s2  <= rxd_r_s1;
    rxd_kt_s3 <= rxd_kt_s2;
    rxd_kp_s3 <= rxd_kp_s2;
    rxd_r_s3  <= rxd_r_s2;
    rxd_kt_s4 <= rxd_kt_s3;
    rxd_kp_s4 <= rxd_kp_s3;
  end

  // Window bounds of the point, Q.4 against the sum before rounding
  // In window means lo <= idx < min(lo + SPAN, SAMPLES), which becomes two
  // sign tests on REF + A + B + 8 with the bounds folded into the column term.
  always @(posedge clk) begin
    rxd_tx8_s2 <= {rxd_tx_s1[GBF_Q4_W-1], rxd_tx_s1} + TX_HALF;
    rxd_bl_s2 <= {{(BOUND_W - GBF_Q4_W) {rxd_tx_s1[GBF_Q4_W-1]}}, rxd_tx_s1} + BOUND_HALF - $signed(
        {{(BOUND_W - GBF_IDX_W - FRAC_W) {1'b0}}, rxd_lo_s1, {FRAC_W{1'b0}}}
    );
    rxd_hsum_s2 <= {1'b0, rxd_lo_s1} + {{(LIMIT_W - SPAN_W) {1'b0}}, cfg_span};
    rxd_tx8_s3 <= rxd_tx8_s2;
    rxd_bl_s3 <= rxd_bl_s2;
    rxd_hlim_s3 <= (rxd_hsum_s2 < {1'b0, cfg_samples}) ? rxd_hsum_s2 : {1'b0, cfg_samples};
    rxd_tx8_s4 <= rxd_tx8_s3;
    rxd_bl_s4 <= rxd_bl_s3;
    rxd_bu_s4 <= {rxd_tx8_s3[TX8_W-1], rxd_tx8_s3} - $signed({1'b0, rxd_hlim_s3, {FRAC_W{1'b0}}});
    rxd_tx8_s5 <= rxd_tx8_s4;
    rxd_bl_s5 <= rxd_bl_s4;
    rxd_bu_s5 <= rxd_bu_s4;
    rxd_tx8_s6 <= rxd_tx8_s5;
    rxd_bl_s6 <= rxd_bl_s5;
    rxd_bu_s6 <= rxd_bu_s5;
  end

  // Column terms: x kt by a constant multiply, rounded, then the three bounds
  genvar col;
  generate
    for (col = 0; col < GBF_COLS; col = col + 1) begin : g_col
      localparam integer CX_VALUE = 2 * col - (GBF_COLS - 1);
      localparam signed [COEF_W-1:0] CX = CX_VALUE[COEF_W-1:0];

      reg signed  [PROD_W-1:0] prod_s5;
      reg signed  [   T_W-1:0] term_s6;
      reg         [ SUM_W-1:0] index_s7;
      reg         [ LIM_W-1:0] lower_s7;
      reg         [ LIM_W-1:0] upper_s7;

      // The rounding drops the fraction bits, and the index keeps only its
      // low bits, modulo 2D.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PROD_W-1:0] round;
      wire signed [FULL_W-1:0] index_full;
      /* verilator lint_on UNUSEDSIGNAL */

      wire signed [FULL_W-1:0] lower_full;
      wire signed [FULL_W-1:0] upper_full;
      wire signed [FULL_W-1:0] term_full;

      assign round = prod_s5 + PROD_HALF;
      assign term_full = {{(FULL_W - T_W) {term_s6[T_W-1]}}, term_s6};
      assign index_full = {{(FULL_W - TX8_W) {rxd_tx8_s6[TX8_W-1]}}, rxd_tx8_s6} - term_full;
      assign lower_full = {rxd_bl_s6[BOUND_W-1], rxd_bl_s6} - term_full;
      assign upper_full = {rxd_bu_s6[BOUND_W-1], rxd_bu_s6} - term_full;

      always @(posedge clk) begin
        prod_s5  <= CX * rxd_kt_s4;
        term_s6  <= round[PROD_W-1:PROD_FRAC_W];
        index_s7 <= index_full[SUM_W-1:0];
        lower_s7 <= sat_lim(lower_full);
        upper_s7 <= sat_lim(upper_full);
      end

      assign rxd_ccol_s7[col*SUM_W+:SUM_W] = index_s7;
      assign rxd_lcol_s7[col*LIM_W+:LIM_W] = lower_s7;
      assign rxd_ucol_s7[col*LIM_W+:LIM_W] = upper_s7;
    end
  endgenerate

  // Row terms: B = -round(y kp), formed as (~p + 128) >> 8
  genvar row;
  generate
    for (row = 0; row < GBF_ROWS; row = row + 1) begin : g_row
      localparam integer CY_VALUE = 2 * row - (GBF_ROWS - 1);
      localparam signed [COEF_W-1:0] CY = CY_VALUE[COEF_W-1:0];

      reg signed [PROD_W-1:0] prod_s5;
      reg signed [   T_W-1:0] term_s6;
      reg signed [   T_W-1:0] term_s7;

      // The rounding drops the fraction bits.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PROD_W-1:0] round;
      /* verilator lint_on UNUSEDSIGNAL */

      assign round = ~prod_s5 + PROD_HALF;

      always @(posedge clk) begin
        prod_s5 <= CY * rxd_kp_s4;
        term_s6 <= round[PROD_W-1:PROD_FRAC_W];
        term_s7 <= term_s6;
      end

      assign rxd_brow_s7[row*T_W+:T_W] = term_s7;
    end
  endgenerate

  // Element sums, from the point's row of the reference table
  genvar element;
  generate
    for (element = 0; element < GBF_N_CH; element = element + 1) begin : g_element
      localparam integer I = element % GBF_COLS;
      localparam integer J = element / GBF_COLS;
      localparam integer QI = (I >= GBF_COLS / 2) ? I - GBF_COLS / 2 : GBF_COLS / 2 - 1 - I;
      localparam integer QJ = (GBF_ROWS == 1) ? 0 :
          ((J >= GBF_ROWS / 2) ? J - GBF_ROWS / 2 : GBF_ROWS / 2 - 1 - J);
      localparam integer Q = QJ * GBF_QCOLS + QI;

      wire        [GBF_REF_W-1:0] ref_value;
      wire signed [      T_W-1:0] row_term;

      // The fraction bits of the index are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      wire        [    SUM_W-1:0] index_sum;
      /* verilator lint_on UNUSEDSIGNAL */

      wire signed [    CHK_W-1:0] lower_sum;
      wire signed [    CHK_W-1:0] upper_sum;
      wire signed [    CHK_W-1:0] row_wide;
      reg         [       IW-1:0] index_s8;
      reg                         outwin_s8;

      assign ref_value = rxd_ref_row[Q*GBF_REF_W+:GBF_REF_W];
      assign row_term = rxd_brow_s7[J*T_W+:T_W];
      assign row_wide = {{(CHK_W - T_W) {row_term[T_W-1]}}, row_term};
      assign index_sum = ref_value[SUM_W-1:0] + rxd_ccol_s7[I*SUM_W+:SUM_W] + row_wide[SUM_W-1:0];
      assign lower_sum = $signed(
          {{(CHK_W - GBF_REF_W) {1'b0}}, ref_value}
      ) + $signed(
          {rxd_lcol_s7[I*LIM_W+LIM_W-1], rxd_lcol_s7[I*LIM_W+:LIM_W]}
      ) + row_wide;
      assign upper_sum = $signed(
          {{(CHK_W - GBF_REF_W) {1'b0}}, ref_value}
      ) + $signed(
          {rxd_ucol_s7[I*LIM_W+LIM_W-1], rxd_ucol_s7[I*LIM_W+:LIM_W]}
      ) + row_wide;

      always @(posedge clk) begin
        index_s8  <= index_sum[SUM_W-1:FRAC_W];
        outwin_s8 <= lower_sum[CHK_W-1] || !upper_sum[CHK_W-1];
      end

      assign rxd_index_s8[element*IW+:IW] = index_s8;
      assign rxd_outwin_s8[element] = outwin_s8;
      assign rxd_rd_outap[element] = !rxd_inside_s8[Q];
    end
  endgenerate

  // Outputs
  assign rxd_rd_valid  = rxd_v_s8;
  assign rxd_rd_index  = rxd_index_s8;
  assign rxd_rd_outwin = rxd_outwin_s8;
  assign rxd_fp_nappe  = rxd_sb_s8[SB_NAPPE_LSB+:GBF_NAPPE_W];
  assign rxd_fp_line   = rxd_sb_s8[SB_LINE_LSB+:GBF_LINE_W];
  assign rxd_fp_evt_id = rxd_sb_s8[SB_EVT_LSB+:GBF_EVT_ID_W];
  assign rxd_fp_first  = rxd_sb_s8[SB_FIRST_BIT];
  assign rxd_fp_last   = rxd_sb_s8[SB_LAST_BIT];

  // Saturate a bound term to LIM_W bits
  // A clamped term keeps the sign of REF + term + B, because REF + B lies
  // within [-2^12, 2^16 + 2^12].
  function automatic [LIM_W-1:0] sat_lim;
    input signed [FULL_W-1:0] value;
    begin
      if (value > LIM_MAX) sat_lim = LIM_MAX[LIM_W-1:0];
      else if (value < LIM_MIN) sat_lim = LIM_MIN[LIM_W-1:0];
      else sat_lim = value[LIM_W-1:0];
    end
  endfunction

endmodule
