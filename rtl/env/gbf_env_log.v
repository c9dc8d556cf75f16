// Power and log compression
`include "gbf_build.vh"

module gbf_env_log (
    input  wire                         clk,
    input  wire [        `GBF_IQ_W-1:0] log_i,
    input  wire [        `GBF_IQ_W-1:0] log_q,
    input  wire [  `GBF_LOG_GAIN_W-1:0] cfg_log_gain,
    input  wire [`GBF_LOG_OFFSET_W-1:0] cfg_log_offset,
    output wire [       `GBF_VOX_W-1:0] log_voxel
);

  localparam integer IQ_W = 20;
  localparam integer SQUARE_W = 2 * IQ_W - 1;
  localparam integer POWER_W = SQUARE_W + 1;
  localparam integer NORM_W = 64;
  localparam integer EXP_W = 6;
  localparam integer FRAC_W = 6;
  localparam integer ROM_W = 7;
  localparam integer L2_W = 12;
  localparam integer GAIN_W = 16;
  localparam integer SCALED_W = L2_W + GAIN_W;
  localparam integer OFFSET_W = 32;
  localparam integer TOTAL_W = OFFSET_W + 2;
  localparam integer ROUND_SHIFT = 16;
  localparam [TOTAL_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam integer TOP_BIT = POWER_W - 1;
  localparam [EXP_W-1:0] TOP_EXP = TOP_BIT[EXP_W-1:0];
  localparam [7:0] VOXEL_MAX = 8'd255;

  reg  [SQUARE_W-1:0] env_square_i_s1;
  reg  [SQUARE_W-1:0] env_square_q_s1;
  reg  [ POWER_W-1:0] env_power_s2;
  reg  [   EXP_W-1:0] env_exp_s3;
  reg  [  FRAC_W-1:0] env_frac_s3;
  reg                 env_zero_s3;
  reg  [    L2_W-1:0] env_l2_s4;
  reg  [SCALED_W-1:0] env_scaled_s5;

  // The fraction below the rounding point is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [ TOTAL_W-1:0] env_total_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [         7:0] env_voxel_s7;

  // Only the six bits below the leading one are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  NORM_W-1:0] env_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [   EXP_W-1:0] env_zeros;
  wire [   ROM_W-1:0] env_rom;

  // Stage 1: square I and Q
  always @(posedge clk) begin
    env_square_i_s1 <= $signed(log_i) * $signed(log_i);
    env_square_q_s1 <= $signed(log_q) * $signed(log_q);
  end

  // Stage 2: power
  always @(posedge clk) begin
    env_power_s2 <= {1'b0, env_square_i_s1} + {1'b0, env_square_q_s1};
  end

  // Normalize the power to its leading one
  always @(*) begin
    env_norm  = {env_power_s2, {(NORM_W - POWER_W) {1'b0}}};
    env_zeros = {EXP_W{1'b0}};
    if (env_norm[63:32] == 32'd0) begin
      env_norm     = env_norm << 32;
      env_zeros[5] = 1'b1;
    end
    if (env_norm[63:48] == 16'd0) begin
      env_norm     = env_norm << 16;
      env_zeros[4] = 1'b1;
    end
    if (env_norm[63:56] == 8'd0) begin
      env_norm     = env_norm << 8;
      env_zeros[3] = 1'b1;
    end
    if (env_norm[63:60] == 4'd0) begin
      env_norm     = env_norm << 4;
      env_zeros[2] = 1'b1;
    end
    if (env_norm[63:62] == 2'd0) begin
      env_norm     = env_norm << 2;
      env_zeros[1] = 1'b1;
    end
    if (!env_norm[63]) begin
      env_norm     = env_norm << 1;
      env_zeros[0] = 1'b1;
    end
  end

  // Stage 3: exponent and fraction
  always @(posedge clk) begin
    env_exp_s3  <= TOP_EXP - env_zeros;
    env_frac_s3 <= env_norm[NORM_W-2-:FRAC_W];
    env_zero_s3 <= (env_power_s2 == {POWER_W{1'b0}});
  end

  gbf_env_log2 u_log2 (
      .log2_index(env_frac_s3),
      .log2_value(env_rom)
  );

  // Stage 4: L2 = 64 e + LOG2ROM[f]
  always @(posedge clk) begin
    if (env_zero_s3) begin
      env_l2_s4 <= {L2_W{1'b0}};
    end else begin
      env_l2_s4 <= {env_exp_s3, {FRAC_W{1'b0}}} + {{(L2_W - ROM_W) {1'b0}}, env_rom};
    end
  end

  // Stage 5: gain
  always @(posedge clk) begin
    env_scaled_s5 <= env_l2_s4 * cfg_log_gain;
  end

  // Stage 6: offset and rounding half
  always @(posedge clk) begin
    env_total_s6 <= {{(TOTAL_W - SCALED_W) {1'b0}}, env_scaled_s5} +
        {{(TOTAL_W - OFFSET_W) {cfg_log_offset[OFFSET_W-1]}}, cfg_log_offset} + ROUND_HALF;
  end

  // Stage 7: clamp to a byte
  always @(posedge clk) begin
    if (env_total_s6[TOTAL_W-1]) begin
      env_voxel_s7 <= 8'd0;
    end else if (env_total_s6[TOTAL_W-2:ROUND_SHIFT+8] != {(TOTAL_W - ROUND_SHIFT - 9) {1'b0}}) begin
      env_voxel_s7 <= VOXEL_MAX;
    end else begin
      env_voxel_s7 <= env_total_s6[ROUND_SHIFT+7:ROUND_SHIFT];
    end
  end

  assign log_voxel = env_voxel_s7;

endmodule
