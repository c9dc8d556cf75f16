// Weight renormalization
`include "gbf_build.vh"

module gbf_das_norm (
    input wire clk,
    input wire [`GBF_SUM_W-1:0] norm_sum,
    input wire [`GBF_WSUM_W-1:0] norm_w_inc,
    input wire [`GBF_WSUM_W-1:0] norm_w_tot,
    output wire [`GBF_SUM_W-1:0] norm_value,
    output wire norm_empty
);

  localparam integer STAGES = 13;
  localparam integer SUM_W = `GBF_SUM_W;
  localparam integer WSUM_W = `GBF_WSUM_W;
  localparam integer EXP_W = 5;
  localparam integer MANT_W = 16;
  localparam integer INDEX_W = 9;
  localparam integer RECIP_W = 11;
  localparam integer DEV_W = 18;
  localparam integer CORR_W = RECIP_W + DEV_W + 1;
  localparam integer NEWTON_SHIFT = 19;
  localparam integer STEP_W = CORR_W - NEWTON_SHIFT;
  localparam integer INV_W = 17;
  localparam integer INV_LO_W = 9;
  localparam integer INV_HI_W = INV_W - INV_LO_W;
  localparam integer TERM_W = WSUM_W + INV_W;
  localparam integer SCALED_W = TERM_W - 3;
  localparam integer GAIN_W = 24;
  localparam integer GAIN_HALF_W = GAIN_W / 2;
  localparam integer PART_W = SUM_W + GAIN_HALF_W;
  localparam integer VALUE_W = PART_W + 1;
  localparam integer ROUND_SHIFT = 12;
  localparam [CORR_W-1:0] NEWTON_HALF = {
    {(CORR_W - NEWTON_SHIFT) {1'b0}}, 1'b1, {(NEWTON_SHIFT - 1) {1'b0}}
  };
  localparam [GAIN_W-1:0] GAIN_MAX = {GAIN_W{1'b1}};
  localparam [SUM_W-1:0] SUM_MAX = {1'b0, {(SUM_W - 1) {1'b1}}};
  localparam [SUM_W-1:0] SUM_MIN = {1'b1, {(SUM_W - 1) {1'b0}}};

  // Operands carried down the pipeline
  reg     [          SUM_W-1:0] das_sum_s        [1:STAGES-1];
  reg     [         WSUM_W-1:0] das_w_tot_s      [       1:5];
  reg     [          EXP_W-1:0] das_exp_s        [       1:7];
  reg     [         STAGES-1:1] das_zero_s;
  reg     [         STAGES-1:1] das_full_s;

  // Reciprocal of the mantissa
  reg     [         MANT_W-2:0] das_mant_s1;
  reg     [         MANT_W-2:0] das_mant_s2;
  reg     [        RECIP_W-1:0] das_recip_s2;
  reg     [        RECIP_W-1:0] das_recip_s3;
  reg     [        RECIP_W-1:0] das_recip_s4;
  reg     [          DEV_W-1:0] das_dev_s3;
  reg     [         CORR_W-1:0] das_corr_s4;
  reg     [          INV_W-1:0] das_inv_s5;

  // Gain and scaled sum
  // The low three bits of t lie below every rounding place
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [WSUM_W+INV_LO_W-1:0] das_term_lo_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [WSUM_W+INV_HI_W-1:0] das_term_hi_s6;
  reg     [       SCALED_W-1:0] das_term_s7;
  reg     [       SCALED_W-1:0] das_scaled_s8;
  reg     [         GAIN_W-1:0] das_gain_s9;
  // The low bits of the low part only round
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [         PART_W-1:0] das_part_lo_s10;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [         PART_W-1:0] das_part_hi_s10;
  reg     [         PART_W-1:0] das_part_hi_s11;
  reg     [          SUM_W-1:0] das_round_lo_s11;
  reg     [        VALUE_W-1:0] das_value_s12;
  reg     [          SUM_W-1:0] das_value_s13;
  reg                           das_empty_s13;

  reg     [               31:0] das_shifted;
  reg     [          EXP_W-1:0] das_zeros;
  wire    [        RECIP_W-1:0] das_recip;
  wire    [          DEV_W-1:0] das_dev;
  // The bits below the shift only carry into the step
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [         CORR_W-1:0] das_step_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [         STEP_W-1:0] das_step;
  wire    [          SUM_W-1:0] das_round_lo;
  wire    [        VALUE_W-1:0] das_value;

  integer                       stage;

  // Normalize W_inc to its leading one
  always @(*) begin
    das_shifted = {norm_w_inc, 6'd0};
    das_zeros   = {EXP_W{1'b0}};
    if (das_shifted[31:16] == 16'd0) begin
      das_shifted  = das_shifted << 16;
      das_zeros[4] = 1'b1;
    end
    if (das_shifted[31:24] == 8'd0) begin
      das_shifted  = das_shifted << 8;
      das_zeros[3] = 1'b1;
    end
    if (das_shifted[31:28] == 4'd0) begin
      das_shifted  = das_shifted << 4;
      das_zeros[2] = 1'b1;
    end
    if (das_shifted[31:30] == 2'd0) begin
      das_shifted  = das_shifted << 2;
      das_zeros[1] = 1'b1;
    end
    if (!das_shifted[31]) begin
      das_shifted  = das_shifted << 1;
      das_zeros[0] = 1'b1;
    end
  end

  // Stage 1: exponent, mantissa and the two special cases
  always @(posedge clk) begin
    das_w_tot_s[1] <= norm_w_tot;
    das_exp_s[1]   <= 5'd25 - das_zeros;
    das_mant_s1    <= das_shifted[30:16];
    das_zero_s[1]  <= (norm_w_inc == {WSUM_W{1'b0}});
    das_full_s[1]  <= (norm_w_inc == norm_w_tot);
  end

  gbf_das_recip u_recip (
      .recip_index(das_mant_s1[MANT_W-2-:INDEX_W]),
      .recip_value(das_recip)
  );

  // Stage 2: seed r0 from the ROM
  always @(posedge clk) begin
    das_mant_s2  <= das_mant_s1;
    das_recip_s2 <= das_recip;
  end

  // Stage 3: u = M x r0 - 2^25, which fits the low bits of the product
  assign das_dev = {1'b1, das_mant_s2} * das_recip_s2;

  always @(posedge clk) begin
    das_recip_s3 <= das_recip_s2;
    das_dev_s3   <= das_dev;
  end

  // Stage 4: r0 x u
  always @(posedge clk) begin
    das_recip_s4 <= das_recip_s3;
    das_corr_s4  <= $signed({1'b0, das_recip_s3}) * $signed(das_dev_s3);
  end

  // Stage 5: r1 = 64 r0 + ((2^18 - r0 x u) >> 19)
  assign das_step_full = NEWTON_HALF - das_corr_s4;
  assign das_step = das_step_full[CORR_W-1:NEWTON_SHIFT];

  always @(posedge clk) begin
    das_inv_s5 <= {das_recip_s4, 6'd0} + {{(INV_W - STEP_W) {das_step[STEP_W-1]}}, das_step};
  end

  // Stage 6: two partial products of t = W_tot x r1
  always @(posedge clk) begin
    das_term_lo_s6 <= das_w_tot_s[5] * das_inv_s5[INV_LO_W-1:0];
    das_term_hi_s6 <= das_w_tot_s[5] * das_inv_s5[INV_W-1:INV_LO_W];
  end

  // Stage 7: add the parts of t >> 3
  always @(posedge clk) begin
    das_term_s7 <= {{INV_HI_W{1'b0}}, das_term_lo_s6[WSUM_W+INV_LO_W-1:3]} +
        {das_term_hi_s6, {(INV_LO_W - 3) {1'b0}}};
  end

  // Stage 8: shift right by e more, one place more than the gain needs
  always @(posedge clk) begin
    das_scaled_s8 <= das_term_s7 >> das_exp_s[7];
  end

  // Stage 9: round the last place and clamp the gain
  always @(posedge clk) begin
    if (das_scaled_s8 >= {{(SCALED_W - GAIN_W - 1) {1'b0}}, GAIN_MAX, 1'b1}) begin
      das_gain_s9 <= GAIN_MAX;
    end else begin
      das_gain_s9 <= das_scaled_s8[GAIN_W:1] + {{(GAIN_W - 1) {1'b0}}, das_scaled_s8[0]};
    end
  end

  // Stage 10: two partial products of S x g
  always @(posedge clk) begin
    das_part_lo_s10 <= $signed(das_sum_s[9]) * $signed({1'b0, das_gain_s9[GAIN_HALF_W-1:0]});
    das_part_hi_s10 <= $signed(das_sum_s[9]) * $signed({1'b0, das_gain_s9[GAIN_W-1:GAIN_HALF_W]});
  end

  assign das_round_lo = das_part_lo_s10[PART_W-1:ROUND_SHIFT] +
      {{(SUM_W - 1) {1'b0}}, das_part_lo_s10[ROUND_SHIFT-1]};

  // Stage 11: round the low part
  always @(posedge clk) begin
    das_part_hi_s11  <= das_part_hi_s10;
    das_round_lo_s11 <= das_round_lo;
  end

  assign das_value = {das_part_hi_s11[PART_W-1], das_part_hi_s11} +
      {{(VALUE_W - SUM_W) {das_round_lo_s11[SUM_W-1]}}, das_round_lo_s11};

  // Stage 12: add the parts
  always @(posedge clk) begin
    das_value_s12 <= das_value;
  end

  // Stage 13: saturate and pick the special cases
  always @(posedge clk) begin
    das_empty_s13 <= das_zero_s[STAGES-1];
    if (das_zero_s[STAGES-1]) begin
      das_value_s13 <= {SUM_W{1'b0}};
    end else if (das_full_s[STAGES-1]) begin
      das_value_s13 <= das_sum_s[STAGES-1];
    end else if ($signed(das_value_s12) > $signed({{(VALUE_W - SUM_W) {1'b0}}, SUM_MAX})) begin
      das_value_s13 <= SUM_MAX;
    end else if ($signed(das_value_s12) < $signed({{(VALUE_W - SUM_W) {1'b1}}, SUM_MIN})) begin
      das_value_s13 <= SUM_MIN;
    end else begin
      das_value_s13 <= das_value_s12[SUM_W-1:0];
    end
  end

  // Delay the operands and flags
  always @(posedge clk) begin
    das_sum_s[1] <= norm_sum;
    for (stage = 2; stage < STAGES; stage = stage + 1) begin
      das_sum_s[stage] <= das_sum_s[stage-1];
    end
    for (stage = 2; stage <= 5; stage = stage + 1) begin
      das_w_tot_s[stage] <= das_w_tot_s[stage-1];
    end
    for (stage = 2; stage <= 7; stage = stage + 1) begin
      das_exp_s[stage] <= das_exp_s[stage-1];
    end
    das_zero_s[STAGES-1:2] <= das_zero_s[STAGES-2:1];
    das_full_s[STAGES-1:2] <= das_full_s[STAGES-2:1];
  end

  assign norm_value = das_value_s13;
  assign norm_empty = das_empty_s13;

endmodule
