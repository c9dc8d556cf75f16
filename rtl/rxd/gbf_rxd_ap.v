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

  localparam integer G_W = 20;
  localparam integer M_W = 13;
  localparam integer C_W = 27;
  localparam integer Q_W = $clog2(QUAD);
  localparam integer QI_W = (QCOLS > 1) ? $clog2(QCOLS) : 1;
  localparam integer QJ_W = (QROWS > 1) ? $clog2(QROWS) : 1;
  localparam integer LAST_QI_VALUE = QCOLS - 1;
  localparam integer LAST_QJ_VALUE = QROWS - 1;
  localparam integer LAST_Q_VALUE = QUAD - 1;
  localparam [QI_W-1:0] LAST_QI = LAST_QI_VALUE[QI_W-1:0];
  localparam [QJ_W-1:0] LAST_QJ = LAST_QJ_VALUE[QJ_W-1:0];
  localparam [Q_W-1:0] LAST_Q = LAST_Q_VALUE[Q_W-1:0];
  localparam [256*G_W-1:0] G_ROM = g_rom(256);

  // Half-aperture factor
  reg     [     G_W-1:0] rxd_ap_g;
  reg                    rxd_ap_off;

  // Element constants
  reg     [        15:0] rxd_ap_pitch_seen;
  reg                    rxd_ap_stale;
  reg                    rxd_ap_walk;
  reg     [    QI_W-1:0] rxd_ap_qi;
  reg     [    QJ_W-1:0] rxd_ap_qj;
  reg     [     Q_W-1:0] rxd_ap_q;
  reg     [        31:0] rxd_ap_p2;
  reg                    rxd_ap_v_e1;
  reg                    rxd_ap_v_e2;
  reg                    rxd_ap_v_e3;
  reg     [     Q_W-1:0] rxd_ap_q_e1;
  reg     [     Q_W-1:0] rxd_ap_q_e2;
  reg     [     Q_W-1:0] rxd_ap_q_e3;
  reg     [     M_W-1:0] rxd_ap_m_e1;
  reg     [    M_W+15:0] rxd_ap_mlo_e2;
  reg     [    M_W+15:0] rxd_ap_mhi_e2;
  reg     [    M_W+31:0] rxd_ap_mp_e3;
  reg     [C_W*QUAD-1:0] rxd_ap_c;
  wire                   rxd_ap_restart;
  wire    [     M_W-1:0] rxd_ap_m;
  wire    [         7:0] rxd_ap_odd_i;
  wire    [         7:0] rxd_ap_odd_j;

  // The ceiling drops the fraction bits of the product.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [    M_W+31:0] rxd_ap_ceil;
  wire    [        35:0] rxd_ap_w_round;
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-point radius terms
  reg     [        25:0] rxd_ap_pg_lo_s4;
  reg     [        25:0] rxd_ap_pg_hi_s4;
  reg     [        19:0] rxd_ap_w_s5;
  reg     [        19:0] rxd_ap_hh_s6;
  reg     [        19:0] rxd_ap_hl_s6;
  reg     [        19:0] rxd_ap_ll_s6;
  reg     [        39:0] rxd_ap_w2_s7;
  reg                    rxd_ap_big_s7;
  integer                q;

  // Look up the factor for the f-number
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_ap_g   <= {G_W{1'b0}};
      rxd_ap_off <= 1'b1;
    end else begin
      rxd_ap_g   <= G_ROM[cfg_fnum*G_W+:G_W];
      rxd_ap_off <= cfg_fnum == 8'd0;
    end
  end

  // Recompute m x PITCH^2 for every element when the pitch changes
  // One element per clock, so the constants are ready QUAD + 4 clocks after
  // a new pitch. Rows are not reported ready before then.
  assign rxd_ap_restart = rxd_ap_stale || cfg_pitch != rxd_ap_pitch_seen;
  assign rxd_ap_odd_i = {{(7 - QI_W) {1'b0}}, rxd_ap_qi, 1'b1};
  assign rxd_ap_odd_j = (QROWS > 1) ? {{(7 - QJ_W) {1'b0}}, rxd_ap_qj, 1'b1} : 8'd0;
  assign rxd_ap_m = rxd_ap_odd_i * rxd_ap_odd_i + rxd_ap_odd_j * rxd_ap_odd_j;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_ap_pitch_seen <= 16'd0;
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
    rxd_ap_mlo_e2 <= rxd_ap_m_e1 * rxd_ap_p2[15:0];
    rxd_ap_mhi_e2 <= rxd_ap_m_e1 * rxd_ap_p2[31:16];
    rxd_ap_q_e2   <= rxd_ap_q_e1;
    rxd_ap_mp_e3  <= {rxd_ap_mhi_e2, 16'd0} + {16'd0, rxd_ap_mlo_e2};
    rxd_ap_q_e3   <= rxd_ap_q_e2;
  end

  // Keep ceil(m x PITCH^2 / 2^18) per element
  // With w^2 an integer, m x PITCH^2 <= w^2 x 2^18 holds exactly when this
  // ceiling is at most w^2, so the compare needs 27 bits instead of 58.
  assign rxd_ap_ceil = rxd_ap_mp_e3 + 45'h3ffff;

  always @(posedge clk) begin
    if (rxd_ap_v_e3) rxd_ap_c[rxd_ap_q_e3*C_W+:C_W] <= rxd_ap_ceil[M_W+31:18];
  end

  // Half aperture of the point's nappe, Q.4
  assign rxd_ap_w_round = {rxd_ap_pg_hi_s4, 10'd0} + {10'd0, rxd_ap_pg_lo_s4} + 36'h8000;

  always @(posedge clk) begin
    rxd_ap_pg_lo_s4 <= r_s3 * rxd_ap_g[9:0];
    rxd_ap_pg_hi_s4 <= r_s3 * rxd_ap_g[19:10];
    rxd_ap_w_s5     <= rxd_ap_w_round[35:16];
    rxd_ap_hh_s6    <= rxd_ap_w_s5[19:10] * rxd_ap_w_s5[19:10];
    rxd_ap_hl_s6    <= rxd_ap_w_s5[19:10] * rxd_ap_w_s5[9:0];
    rxd_ap_ll_s6    <= rxd_ap_w_s5[9:0] * rxd_ap_w_s5[9:0];
    rxd_ap_w2_s7    <= {rxd_ap_hh_s6, 20'd0} + {9'd0, rxd_ap_hl_s6, 11'd0} + {20'd0, rxd_ap_ll_s6};
    rxd_ap_big_s7   <= rxd_ap_off;
  end

  // Compare every quadrant element with the nappe's circle
  always @(posedge clk) begin
    for (q = 0; q < QUAD; q = q + 1) begin
      inside_s8[q] <= rxd_ap_big_s7 || rxd_ap_w2_s7[39:C_W] != {(40 - C_W) {1'b0}} ||
          rxd_ap_c[q*C_W+:C_W] <= rxd_ap_w2_s7[C_W-1:0];
    end
  end

  // Factor ROM, (2^20 + F) div 2F
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [256*G_W-1:0] g_rom;
    input integer entries;
    integer f;
    integer value;
    begin
      g_rom = {(256 * G_W) {1'b0}};
      for (f = 1; f < entries; f = f + 1) begin
        value = ((1 << 20) + f) / (2 * f);
        g_rom[f*G_W+:G_W] = value[G_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
