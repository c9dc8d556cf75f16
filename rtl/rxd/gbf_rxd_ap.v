// Expanding aperture
`include "gbf_build.vh"

module gbf_rxd_ap #(
    parameter QUAD  = 256,
    parameter QCOLS = 16,
    parameter QROWS = 16
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [ `GBF_PITCH_W-1:0] cfg_pitch,
    input  wire [  `GBF_FNUM_W-1:0] cfg_fnum,
    input  wire [`GBF_RADIUS_W-1:0] r_s3,
    output reg                      ap_valid,
    output reg  [         QUAD-1:0] inside_s8
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer G_FRAC_W = GBF_AP_G_FRAC_W;
  // The factor is at most 2^19, so it needs no integer bits
  localparam integer G_W = G_FRAC_W;
  localparam integer G_HALF_W = G_W / 2;
  localparam integer M_W = 2 * $clog2(GBF_MAX_COLS) + 1;
  localparam integer PITCH_W = `GBF_PITCH_W;
  localparam integer FNUM_W = `GBF_FNUM_W;
  localparam integer FNUM_CODES = 1 << FNUM_W;
  localparam integer P2_W = 2 * PITCH_W;
  localparam integer MP_W = M_W + P2_W;
  localparam integer CEIL_SHIFT = GBF_AP_SHIFT;
  localparam integer C_W = MP_W - CEIL_SHIFT;
  localparam integer ODD_W = GBF_CX_W;
  localparam integer PG_W = `GBF_RADIUS_W + G_HALF_W;
  localparam integer ROUND_W = PG_W + G_HALF_W;
  localparam integer W_SHIFT = G_FRAC_W - GBF_Q4_FRAC_W;
  localparam integer W_W = ROUND_W - W_SHIFT;
  localparam integer W_HALF_W = W_W / 2;
  localparam integer W2_W = 2 * W_W;
  localparam [MP_W-1:0] CEIL_ROUND = (1 << CEIL_SHIFT) - 1;
  localparam [ROUND_W-1:0] W_HALF = 1 << (W_SHIFT - 1);
  localparam integer Q_W = $clog2(QUAD);
  localparam integer QI_W = (QCOLS > 1) ? $clog2(QCOLS) : 1;
  localparam integer QJ_W = (QROWS > 1) ? $clog2(QROWS) : 1;
  localparam integer LAST_QI_VALUE = QCOLS - 1;
  localparam integer LAST_QJ_VALUE = QROWS - 1;
  localparam integer LAST_Q_VALUE = QUAD - 1;
  localparam [QI_W-1:0] LAST_QI = LAST_QI_VALUE[QI_W-1:0];
  localparam [QJ_W-1:0] LAST_QJ = LAST_QJ_VALUE[QJ_W-1:0];
  localparam [Q_W-1:0] LAST_Q = LAST_Q_VALUE[Q_W-1:0];
  localparam [FNUM_CODES*G_W-1:0] G_ROM = g_rom(FNUM_CODES);

  // Half-aperture factor
  reg     [        G_W-1:0] rxd_ap_g;
  reg                       rxd_ap_off;

  // Element constants
  reg     [    PITCH_W-1:0] rxd_ap_pitch_seen;
  reg                       rxd_ap_stale;
  reg                       rxd_ap_walk;
  reg     [       QI_W-1:0] rxd_ap_qi;
  reg     [       QJ_W-1:0] rxd_ap_qj;
  reg     [        Q_W-1:0] rxd_ap_q;
  reg     [       P2_W-1:0] rxd_ap_p2;
  reg                       rxd_ap_v_e1;
  reg                       rxd_ap_v_e2;
  reg                       rxd_ap_v_e3;
  reg     [        Q_W-1:0] rxd_ap_q_e1;
  reg     [        Q_W-1:0] rxd_ap_q_e2;
  reg     [        Q_W-1:0] rxd_ap_q_e3;
  reg     [        M_W-1:0] rxd_ap_m_e1;
  reg     [M_W+PITCH_W-1:0] rxd_ap_mlo_e2;
  reg     [M_W+PITCH_W-1:0] rxd_ap_mhi_e2;
  reg     [       MP_W-1:0] rxd_ap_mp_e3;
  reg     [   C_W*QUAD-1:0] rxd_ap_c;
  wire                      rxd_ap_restart;
  wire    [        M_W-1:0] rxd_ap_m;
  wire    [      ODD_W-1:0] rxd_ap_odd_i;
  wire    [      ODD_W-1:0] rxd_ap_odd_j;

  // The ceiling drops the fraction bits of the product.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [       MP_W-1:0] rxd_ap_ceil;
  wire    [    ROUND_W-1:0] rxd_ap_w_round;
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-point radius terms
  reg     [       PG_W-1:0] rxd_ap_pg_lo_s4;
  reg     [       PG_W-1:0] rxd_ap_pg_hi_s4;
  reg     [        W_W-1:0] rxd_ap_w_s5;
  reg     [ 2*W_HALF_W-1:0] rxd_ap_hh_s6;
  reg     [ 2*W_HALF_W-1:0] rxd_ap_hl_s6;
  reg     [ 2*W_HALF_W-1:0] rxd_ap_ll_s6;
  reg     [       W2_W-1:0] rxd_ap_w2_s7;
  reg                       rxd_ap_big_s7;
  integer                   q;

  // Look up the factor for the f-number
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_ap_g   <= {G_W{1'b0}};
      rxd_ap_off <= 1'b1;
    end else begin
      rxd_ap_g   <= G_ROM[cfg_fnum*G_W+:G_W];
      rxd_ap_off <= cfg_fnum == {FNUM_W{1'b0}};
    end
  end

  // Recompute m x PITCH^2 for every element when the pitch changes
  // One element per clock, so the constants are ready QUAD + 4 clocks after
  // a new pitch. Rows are not reported ready before then.
  assign rxd_ap_restart = rxd_ap_stale || cfg_pitch != rxd_ap_pitch_seen;
  assign rxd_ap_odd_i = {{(ODD_W - 1 - QI_W) {1'b0}}, rxd_ap_qi, 1'b1};
  assign rxd_ap_odd_j = (QROWS > 1) ? {{(ODD_W - 1 - QJ_W) {1'b0}}, rxd_ap_qj, 1'b1} : {ODD_W{1'b0}};
  assign rxd_ap_m = rxd_ap_odd_i * rxd_ap_odd_i + rxd_ap_odd_j * rxd_ap_odd_j;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_ap_pitch_seen <= {PITCH_W{1'b0}};
      rxd_ap_stale      <= 1'b1;
      rxd_ap_walk       <= 1'b0;
      rxd_ap_qi         <= {QI_W{1'b0}};
      rxd_ap_qj         <= {QJ_W{1'b0}};
      rxd_ap_q          <= {Q_W{1'b0}};
      rxd_ap_v_e1       <= 1'b0;
      rxd_ap_v_e2       <= 1'b0;
      rxd_ap_v_e3       <= 1'b0;
      ap_valid          <= 1'b0;
    end else if (rxd_ap_restart) begin
      rxd_ap_pitch_seen <= cfg_pitch;
      rxd_ap_stale      <= 1'b0;
      rxd_ap_walk       <= 1'b1;
      rxd_ap_qi         <= {QI_W{1'b0}};
      rxd_ap_qj         <= {QJ_W{1'b0}};
      rxd_ap_q          <= {Q_W{1'b0}};
      rxd_ap_v_e1       <= 1'b0;
      rxd_ap_v_e2       <= 1'b0;
      rxd_ap_v_e3       <= 1'b0;
      ap_valid          <= 1'b0;
    end else begin
      rxd_ap_v_e1 <= rxd_ap_walk;
      rxd_ap_v_e2 <= rxd_ap_v_e1;
      rxd_ap_v_e3 <= rxd_ap_v_e2;
      if (rxd_ap_v_e3 && rxd_ap_q_e3 == LAST_Q) ap_valid <= 1'b1;
      if (rxd_ap_walk) begin
        rxd_ap_q <= rxd_ap_q + 1'b1;
        if (rxd_ap_qi == LAST_QI) begin
          rxd_ap_qi <= {QI_W{1'b0}};
          rxd_ap_qj <= rxd_ap_qj + 1'b1;
          if (rxd_ap_qj == LAST_QJ) rxd_ap_walk <= 1'b0;
        end else begin
          rxd_ap_qi <= rxd_ap_qi + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    rxd_ap_p2     <= cfg_pitch * cfg_pitch;
    rxd_ap_m_e1   <= rxd_ap_m;
    rxd_ap_q_e1   <= rxd_ap_q;
    rxd_ap_mlo_e2 <= rxd_ap_m_e1 * rxd_ap_p2[PITCH_W-1:0];
    rxd_ap_mhi_e2 <= rxd_ap_m_e1 * rxd_ap_p2[P2_W-1:PITCH_W];
    rxd_ap_q_e2   <= rxd_ap_q_e1;
    rxd_ap_mp_e3  <= {rxd_ap_mhi_e2, {PITCH_W{1'b0}}} + {{PITCH_W{1'b0}}, rxd_ap_mlo_e2};
    rxd_ap_q_e3   <= rxd_ap_q_e2;
  end

  // Keep ceil(m x PITCH^2 / 2^CEIL_SHIFT) per element
  // With w^2 an integer, m x PITCH^2 <= w^2 x 2^CEIL_SHIFT holds exactly when
  // this ceiling is at most w^2, so the compare needs C_W bits instead of 58.
  assign rxd_ap_ceil = rxd_ap_mp_e3 + CEIL_ROUND;

  always @(posedge clk) begin
    if (rxd_ap_v_e3) rxd_ap_c[rxd_ap_q_e3*C_W+:C_W] <= rxd_ap_ceil[MP_W-1:CEIL_SHIFT];
  end

  // Half aperture of the point's nappe, Q.4
  assign rxd_ap_w_round = {rxd_ap_pg_hi_s4, {G_HALF_W{1'b0}}} +
      {{G_HALF_W{1'b0}}, rxd_ap_pg_lo_s4} + W_HALF;

  always @(posedge clk) begin
    rxd_ap_pg_lo_s4 <= r_s3 * rxd_ap_g[G_HALF_W-1:0];
    rxd_ap_pg_hi_s4 <= r_s3 * rxd_ap_g[G_W-1:G_HALF_W];
    rxd_ap_w_s5 <= rxd_ap_w_round[ROUND_W-1:W_SHIFT];
    rxd_ap_hh_s6 <= rxd_ap_w_s5[W_W-1:W_HALF_W] * rxd_ap_w_s5[W_W-1:W_HALF_W];
    rxd_ap_hl_s6 <= rxd_ap_w_s5[W_W-1:W_HALF_W] * rxd_ap_w_s5[W_HALF_W-1:0];
    rxd_ap_ll_s6 <= rxd_ap_w_s5[W_HALF_W-1:0] * rxd_ap_w_s5[W_HALF_W-1:0];
    rxd_ap_w2_s7    <= {rxd_ap_hh_s6, {(2 * W_HALF_W) {1'b0}}} +
        {{(W_HALF_W - 1) {1'b0}}, rxd_ap_hl_s6, {(W_HALF_W + 1) {1'b0}}} +
        {{(2 * W_HALF_W) {1'b0}}, rxd_ap_ll_s6};
    rxd_ap_big_s7 <= rxd_ap_off;
  end

  // Compare every quadrant element with the nappe's circle
  always @(posedge clk) begin
    for (q = 0; q < QUAD; q = q + 1) begin
      inside_s8[q] <= rxd_ap_big_s7 || rxd_ap_w2_s7[W2_W-1:C_W] != {(W2_W - C_W) {1'b0}} ||
          rxd_ap_c[q*C_W+:C_W] <= rxd_ap_w2_s7[C_W-1:0];
    end
  end

  // Factor ROM, (2^20 + F) div 2F
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [FNUM_CODES*G_W-1:0] g_rom;
    input integer entries;
    integer f;
    integer value;
    begin
      g_rom = {(FNUM_CODES * G_W) {1'b0}};
      for (f = 1; f < entries; f = f + 1) begin
        value = ((1 << G_FRAC_W) + f) / (2 * f);
        g_rom[f*G_W+:G_W] = value[G_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
