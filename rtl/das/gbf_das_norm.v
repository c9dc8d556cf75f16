// Weight renormalization

module gbf_das_norm (
    input         clk,
    input  [27:0] norm_sum,
    input  [25:0] norm_w_inc,
    input  [25:0] norm_w_tot,
    output [27:0] norm_value,
    output        norm_empty
);

  localparam integer SUM_W = 28;
  localparam integer WSUM_W = 26;
  localparam integer EXP_W = 5;
  localparam integer MANT_W = 10;
  localparam integer RECIP_W = 11;
  localparam integer PROD_W = WSUM_W + RECIP_W;
  localparam integer SCALED_W = PROD_W + 3;
  localparam integer GAIN_W = 24;
  localparam integer GAIN_HALF_W = GAIN_W / 2;
  localparam integer PART_W = SUM_W + GAIN_HALF_W;
  localparam integer VALUE_W = PART_W + 1;
  localparam integer ROUND_SHIFT = 12;
  localparam [GAIN_W-1:0] GAIN_MAX = {GAIN_W{1'b1}};
  localparam [SUM_W-1:0] SUM_MAX = {1'b0, {(SUM_W - 1) {1'b1}}};
  localparam [SUM_W-1:0] SUM_MIN = {1'b1, {(SUM_W - 1) {1'b0}}};

  reg  [   SUM_W-1:0] das_sum_s1;
  reg  [   SUM_W-1:0] das_sum_s2;
  reg  [   SUM_W-1:0] das_sum_s3;
  reg  [   SUM_W-1:0] das_sum_s4;
  reg  [   SUM_W-1:0] das_sum_s5;
  reg  [   SUM_W-1:0] das_sum_s6;
  reg  [   SUM_W-1:0] das_sum_s7;
  reg  [   SUM_W-1:0] das_sum_s8;
  reg  [  WSUM_W-1:0] das_w_tot_s1;
  reg  [  WSUM_W-1:0] das_w_tot_s2;
  reg  [   EXP_W-1:0] das_exp_s1;
  reg  [   EXP_W-1:0] das_exp_s2;
  reg  [   EXP_W-1:0] das_exp_s3;
  reg  [  MANT_W-2:0] das_mant_s1;
  reg  [         8:1] das_zero_s;
  reg  [         8:1] das_full_s;
  reg  [ RECIP_W-1:0] das_recip_s2;
  reg  [  PROD_W-1:0] das_prod_s3;
  reg  [SCALED_W-1:0] das_scaled_s4;
  reg  [  GAIN_W-1:0] das_gain_s5;
  // The low bits of the low part only round
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  PART_W-1:0] das_part_lo_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [  PART_W-1:0] das_part_hi_s6;
  reg  [  PART_W-1:0] das_part_hi_s7;
  reg  [   SUM_W-1:0] das_round_lo_s7;
  reg  [ VALUE_W-1:0] das_value_s8;
  reg  [   SUM_W-1:0] das_value_s9;
  reg                 das_empty_s9;

  reg  [        31:0] das_shifted;
  reg  [   EXP_W-1:0] das_zeros;
  wire [ RECIP_W-1:0] das_recip;
  wire [   SUM_W-1:0] das_round_lo;
  wire [ VALUE_W-1:0] das_value;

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
    das_sum_s1    <= norm_sum;
    das_w_tot_s1  <= norm_w_tot;
    das_exp_s1    <= 5'd25 - das_zeros;
    das_mant_s1   <= das_shifted[30:22];
    das_zero_s[1] <= (norm_w_inc == {WSUM_W{1'b0}});
    das_full_s[1] <= (norm_w_inc == norm_w_tot);
  end

  gbf_das_recip u_recip (
      .recip_index(das_mant_s1),
      .recip_value(das_recip)
  );

  // Stage 2: reciprocal of the mantissa
  always @(posedge clk) begin
    das_sum_s2   <= das_sum_s1;
    das_w_tot_s2 <= das_w_tot_s1;
    das_exp_s2   <= das_exp_s1;
    das_recip_s2 <= das_recip;
  end

  // Stage 3: t = W_tot x RECIP
  always @(posedge clk) begin
    das_sum_s3  <= das_sum_s2;
    das_exp_s3  <= das_exp_s2;
    das_prod_s3 <= das_w_tot_s2 * das_recip_s2;
  end

  // Stage 4: shift t right by e - 3, one place more than the gain needs
  always @(posedge clk) begin
    das_sum_s4    <= das_sum_s3;
    das_scaled_s4 <= {das_prod_s3, 3'd0} >> das_exp_s3;
  end

  // Stage 5: round the last place and clamp the gain
  always @(posedge clk) begin
    das_sum_s5 <= das_sum_s4;
    if (das_scaled_s4 >= {{(SCALED_W - GAIN_W - 1) {1'b0}}, GAIN_MAX, 1'b1}) begin
      das_gain_s5 <= GAIN_MAX;
    end else begin
      das_gain_s5 <= das_scaled_s4[GAIN_W:1] + {{(GAIN_W - 1) {1'b0}}, das_scaled_s4[0]};
    end
  end

  // Stage 6: two partial products of S x g
  always @(posedge clk) begin
    das_sum_s6     <= das_sum_s5;
    das_part_lo_s6 <= $signed(das_sum_s5) * $signed({1'b0, das_gain_s5[GAIN_HALF_W-1:0]});
    das_part_hi_s6 <= $signed(das_sum_s5) * $signed({1'b0, das_gain_s5[GAIN_W-1:GAIN_HALF_W]});
  end

  assign das_round_lo = das_part_lo_s6[PART_W-1:ROUND_SHIFT] +
      {{(SUM_W - 1) {1'b0}}, das_part_lo_s6[ROUND_SHIFT-1]};

  // Stage 7: round the low part
  always @(posedge clk) begin
    das_sum_s7      <= das_sum_s6;
    das_part_hi_s7  <= das_part_hi_s6;
    das_round_lo_s7 <= das_round_lo;
  end

  assign das_value = {das_part_hi_s7[PART_W-1], das_part_hi_s7} +
      {{(VALUE_W - SUM_W) {das_round_lo_s7[SUM_W-1]}}, das_round_lo_s7};

  // Stage 8: add the parts
  always @(posedge clk) begin
    das_sum_s8   <= das_sum_s7;
    das_value_s8 <= das_value;
  end

  // Stage 9: saturate and pick the special cases
  always @(posedge clk) begin
    das_empty_s9 <= das_zero_s[8];
    if (das_zero_s[8]) begin
      das_value_s9 <= {SUM_W{1'b0}};
    end else if (das_full_s[8]) begin
      das_value_s9 <= das_sum_s8;
    end else if ($signed(das_value_s8) > $signed({{(VALUE_W - SUM_W) {1'b0}}, SUM_MAX})) begin
      das_value_s9 <= SUM_MAX;
    end else if ($signed(das_value_s8) < $signed({{(VALUE_W - SUM_W) {1'b1}}, SUM_MIN})) begin
      das_value_s9 <= SUM_MIN;
    end else begin
      das_value_s9 <= das_value_s8[SUM_W-1:0];
    end
  end

  // Delay the flags
  always @(posedge clk) begin
    das_zero_s[8:2] <= das_zero_s[7:1];
    das_full_s[8:2] <= das_full_s[7:1];
  end

  assign norm_value = das_value_s9;
  assign norm_empty = das_empty_s9;

endmodule
