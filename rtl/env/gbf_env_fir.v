// Quadrature FIR pair
`include "gbf_build.vh"

module gbf_env_fir (
    input  wire                                   clk,
    input  wire [`GBF_FIR_TAPS*`GBF_ENV_IN_W-1:0] fir_taps,
    input  wire [   `GBF_FIR_TAPS*`GBF_TAP_W-1:0] cfg_fir_i,
    input  wire [   `GBF_FIR_TAPS*`GBF_TAP_W-1:0] cfg_fir_q,
    output wire [                  `GBF_IQ_W-1:0] fir_i,
    output wire [                  `GBF_IQ_W-1:0] fir_q
);

  localparam integer TAPS = 8;
  localparam integer X_W = 18;
  localparam integer COEF_W = 16;
  localparam integer PROD_W = X_W + COEF_W;
  localparam integer PAIR_W = PROD_W + 1;
  localparam integer QUAD_W = PROD_W + 2;
  localparam integer ACC_W = PROD_W + 3;
  localparam integer OUT_W = 20;
  localparam integer ROUND_SHIFT = 15;
  localparam integer SHIFTED_W = ACC_W - ROUND_SHIFT;
  localparam [ACC_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam [OUT_W-1:0] OUT_MIN = {1'b1, {(OUT_W - 1) {1'b0}}};

  reg     [TAPS*PROD_W-1:0] env_prod_i_s1;
  reg     [TAPS*PROD_W-1:0] env_prod_q_s1;
  reg     [     QUAD_W-1:0] env_low_i_s2;
  reg     [     QUAD_W-1:0] env_high_i_s2;
  reg     [     QUAD_W-1:0] env_low_q_s2;
  reg     [     QUAD_W-1:0] env_high_q_s2;

  // The bits below the rounding point are dropped by the shift
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [      ACC_W-1:0] env_acc_i_s3;
  reg     [      ACC_W-1:0] env_acc_q_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  reg     [      OUT_W-1:0] env_out_i_s4;
  reg     [      OUT_W-1:0] env_out_q_s4;

  integer                   tap;

  // Return the sign-extended product of tap k
  function [PAIR_W-1:0] product_ext;
    input [TAPS*PROD_W-1:0] products;
    input integer index;
    begin
      product_ext = {products[index*PROD_W+PROD_W-1], products[index*PROD_W+:PROD_W]};
    end
  endfunction

  // Return the sum of four products
  function [QUAD_W-1:0] quad_sum;
    input [TAPS*PROD_W-1:0] products;
    input integer first;
    reg [PAIR_W-1:0] left;
    reg [PAIR_W-1:0] right;
    begin
      left = product_ext(products, first) + product_ext(products, first + 1);
      right = product_ext(products, first + 2) + product_ext(products, first + 3);
      quad_sum = {left[PAIR_W-1], left} + {right[PAIR_W-1], right};
    end
  endfunction

  // Saturate a shifted sum to 20 bits
  function [OUT_W-1:0] saturate;
    input [SHIFTED_W-1:0] value;
    begin
      if ($signed(value) > $signed({{(SHIFTED_W - OUT_W) {1'b0}}, OUT_MAX})) begin
        saturate = OUT_MAX;
      end else if ($signed(value) < $signed({{(SHIFTED_W - OUT_W) {1'b1}}, OUT_MIN})) begin
        saturate = OUT_MIN;
      end else begin
        saturate = value[OUT_W-1:0];
      end
    end
  endfunction

  // Stage 1: multiply every tap
  always @(posedge clk) begin
    for (tap = 0; tap < TAPS; tap = tap + 1) begin
      env_prod_i_s1[tap*PROD_W+:PROD_W] <= $signed(
          fir_taps[tap*X_W+:X_W]
      ) * $signed(
          cfg_fir_i[tap*COEF_W+:COEF_W]
      );
      env_prod_q_s1[tap*PROD_W+:PROD_W] <= $signed(
          fir_taps[tap*X_W+:X_W]
      ) * $signed(
          cfg_fir_q[tap*COEF_W+:COEF_W]
      );
    end
  end

  // Stage 2: sum the products in fours
  always @(posedge clk) begin
    env_low_i_s2  <= quad_sum(env_prod_i_s1, 0);
    env_high_i_s2 <= quad_sum(env_prod_i_s1, 4);
    env_low_q_s2  <= quad_sum(env_prod_q_s1, 0);
    env_high_q_s2 <= quad_sum(env_prod_q_s1, 4);
  end

  // Stage 3: final sum with the rounding half
  always @(posedge clk) begin
    env_acc_i_s3 <= {env_low_i_s2[QUAD_W-1], env_low_i_s2} +
        {env_high_i_s2[QUAD_W-1], env_high_i_s2} + ROUND_HALF;
    env_acc_q_s3 <= {env_low_q_s2[QUAD_W-1], env_low_q_s2} +
        {env_high_q_s2[QUAD_W-1], env_high_q_s2} + ROUND_HALF;
  end

  // Stage 4: shift and saturate
  always @(posedge clk) begin
    env_out_i_s4 <= saturate(env_acc_i_s3[ACC_W-1:ROUND_SHIFT]);
    env_out_q_s4 <= saturate(env_acc_q_s3[ACC_W-1:ROUND_SHIFT]);
  end

  assign fir_i = env_out_i_s4;
  assign fir_q = env_out_q_s4;

endmodule
