// Delay-and-sum
`include "gbf_build.vh"

module gbf_das (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              tbl_ld_en,
    input  wire [        `GBF_TBL_SEL_W-1:0] tbl_ld_sel,
    input  wire [       `GBF_TBL_ADDR_W-1:0] tbl_ld_addr,
    // Only bits 15:0 of a word belong to the apodization table
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `GBF_TBL_DATA_W-1:0] tbl_ld_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                              seq_evt_start,
    input  wire [             `GBF_N_CH-1:0] cfg_chmask,
    input  wire [             `GBF_N_CH-1:0] hlth_mask,
    input  wire                              rxd_rd_valid,
    input  wire [             `GBF_N_CH-1:0] rxd_rd_outwin,
    input  wire [             `GBF_N_CH-1:0] rxd_rd_outap,
    input  wire [          `GBF_NAPPE_W-1:0] rxd_fp_nappe,
    input  wire [           `GBF_LINE_W-1:0] rxd_fp_line,
    input  wire [         `GBF_EVT_ID_W-1:0] rxd_fp_evt_id,
    input  wire                              rxd_fp_first,
    input  wire                              rxd_fp_last,
    input  wire [`GBF_N_CH*`GBF_WCODE_W-1:0] win_rd_data,
    input  wire [             `GBF_N_CH-1:0] win_rd_erased,
    output wire                              das_fp_valid,
    output wire [            `GBF_SUM_W-1:0] das_fp_value,
    output wire                              das_fp_empty,
    output wire [           `GBF_NINC_W-1:0] das_fp_ninc,
    output wire [          `GBF_NAPPE_W-1:0] das_fp_nappe,
    output wire [           `GBF_LINE_W-1:0] das_fp_line,
    output wire [         `GBF_EVT_ID_W-1:0] das_fp_evt_id,
    output wire                              das_fp_first,
    output wire                              das_fp_last,
    output wire                              das_rec_valid,
    input  wire                              das_rec_ready,
    output wire [            `GBF_REC_W-1:0] das_rec_data,
    output wire [          `GBF_COUNT_W-1:0] das_rec_merged,
    output wire [          `GBF_COUNT_W-1:0] das_win_sbe_count,
    output wire [          `GBF_COUNT_W-1:0] das_win_dbe_count,
    output wire [          `GBF_COUNT_W-1:0] das_empty_count
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer LEVELS = $clog2(GBF_N_CH);
  localparam integer TREE_STAGES = (LEVELS + 1) / 2;
  localparam integer NORM_STAGES = 13;
  localparam integer GATHER_STAGES = 3;
  localparam integer TREE_OUT = GATHER_STAGES + TREE_STAGES;
  localparam integer DAS_LATENCY = TREE_OUT + NORM_STAGES;
  localparam integer COUNT_W = LEVELS + 1;
  localparam integer SIDE_W = GBF_NAPPE_W + GBF_LINE_W + GBF_EVT_ID_W + 2;
  localparam [GBF_TBL_ADDR_W-1:0] APOD_WORDS = GBF_N_CH[GBF_TBL_ADDR_W-1:0];

  // Sideband and flags of the focal point
  reg     [          DAS_LATENCY:1] das_valid_s;
  reg     [             SIDE_W-1:0] das_side_s      [         1:DAS_LATENCY];
  reg     [           GBF_N_CH-1:0] das_excl_s1;
  reg     [           GBF_N_CH-1:0] das_excl_s2;
  reg     [           GBF_N_CH-1:0] das_excl_s3;
  reg     [            COUNT_W-1:0] das_ninc_s      [TREE_OUT+1:DAS_LATENCY];

  // Decoded window words
  wire    [GBF_N_CH*GBF_WSMP_W-1:0] das_dec_data;
  wire    [           GBF_N_CH-1:0] das_dec_sbe;
  wire    [           GBF_N_CH-1:0] das_dec_dbe;
  reg     [GBF_N_CH*GBF_WSMP_W-1:0] das_data_s3;
  reg     [           GBF_N_CH-1:0] das_sbe_s3;
  reg     [           GBF_N_CH-1:0] das_dbe_s3;

  // Apodization copy and tree leaves
  reg                               das_ld_en_s1;
  reg     [           GBF_CH_W-1:0] das_ld_addr_s1;
  reg     [         GBF_APOD_W-1:0] das_ld_data_s1;
  reg     [GBF_N_CH*GBF_APOD_W-1:0] das_apod;
  wire    [           GBF_N_CH-1:0] das_include;
  reg     [GBF_N_CH*GBF_WSMP_W-1:0] das_leaf_sum;
  reg     [GBF_N_CH*GBF_APOD_W-1:0] das_leaf_weight;
  wire    [           GBF_N_CH-1:0] das_leaf_count;
  wire    [           GBF_N_CH-1:0] das_leaf_sbe;
  wire    [           GBF_N_CH-1:0] das_leaf_dbe;

  // Tree results
  wire    [  GBF_WSMP_W+LEVELS-1:0] das_tree_sum;
  wire    [  GBF_APOD_W+LEVELS-1:0] das_tree_weight;
  wire    [            COUNT_W-1:0] das_tree_count;
  wire    [            COUNT_W-1:0] das_tree_sbe;
  wire    [            COUNT_W-1:0] das_tree_dbe;
  wire    [          GBF_SUM_W-1:0] das_sum;
  reg     [         GBF_WSUM_W-1:0] das_w_inc;
  reg     [        `GBF_NINC_W-1:0] das_ninc;
  reg     [         GBF_WSUM_W-1:0] das_w_tot;
  wire    [          GBF_SUM_W-1:0] das_value;
  wire                              das_empty;

  integer                           stage;
  integer                           channel;
  genvar element;

  // Delay the sideband to the end of the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_valid_s <= {DAS_LATENCY{1'b0}};
    end else begin
      das_valid_s <= {das_valid_s[DAS_LATENCY-1:1], rxd_rd_valid};
    end
  end

  always @(posedge clk) begin
    das_side_s[1] <= {rxd_fp_nappe, rxd_fp_line, rxd_fp_evt_id, rxd_fp_first, rxd_fp_last};
    for (stage = 2; stage <= DAS_LATENCY; stage = stage + 1) begin
      das_side_s[stage] <= das_side_s[stage-1];
    end
  end

  // Exclude by window, aperture and masks, then by erasure
  always @(posedge clk) begin
    das_excl_s1 <= rxd_rd_outwin | rxd_rd_outap | cfg_chmask | hlth_mask;
    das_excl_s2 <= das_excl_s1;
    das_excl_s3 <= das_excl_s2 | win_rd_erased;
  end

  // Correct the window words
  generate
    for (element = 0; element < GBF_N_CH; element = element + 1) begin : g_decode
      gbf_secded_dec #(
          .DATA_W(GBF_WSMP_W)
      ) u_dec (
          .code(win_rd_data[element*GBF_WCODE_W+:GBF_WCODE_W]),
          .data(das_dec_data[element*GBF_WSMP_W+:GBF_WSMP_W]),
          .sbe (das_dec_sbe[element]),
          .dbe (das_dec_dbe[element])
      );
    end
  endgenerate

  always @(posedge clk) begin
    das_data_s3 <= das_dec_data;
    das_sbe_s3  <= das_dec_sbe;
    das_dbe_s3  <= das_dec_dbe;
  end

  // Copy the apodization table as it is loaded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_ld_en_s1 <= 1'b0;
    end else begin
      das_ld_en_s1 <= tbl_ld_en && (tbl_ld_sel == GBF_TBL_APOD) && (tbl_ld_addr < APOD_WORDS);
    end
  end

  always @(posedge clk) begin
    das_ld_addr_s1 <= tbl_ld_addr[GBF_CH_W-1:0];
    das_ld_data_s1 <= tbl_ld_data[GBF_APOD_W-1:0];
  end

  always @(posedge clk) begin
    if (das_ld_en_s1) das_apod[das_ld_addr_s1*GBF_APOD_W+:GBF_APOD_W] <= das_ld_data_s1;
  end

  // Form the leaves. Between focal points every element counts as included,
  // so the weight tree then sums the whole table and gives W_tot without an
  // accumulator of its own.
  assign das_include = (~das_excl_s3 & ~das_dbe_s3) | {GBF_N_CH{~das_valid_s[GATHER_STAGES]}};
  assign das_leaf_count = das_include & {GBF_N_CH{das_valid_s[GATHER_STAGES]}};
  assign das_leaf_sbe = das_include & das_sbe_s3 & {GBF_N_CH{das_valid_s[GATHER_STAGES]}};
  assign das_leaf_dbe = ~das_excl_s3 & das_dbe_s3 & {GBF_N_CH{das_valid_s[GATHER_STAGES]}};

  always @(*) begin
    for (channel = 0; channel < GBF_N_CH; channel = channel + 1) begin
      das_leaf_sum[channel*GBF_WSMP_W+:GBF_WSMP_W] =
          das_data_s3[channel*GBF_WSMP_W+:GBF_WSMP_W] & {GBF_WSMP_W{das_include[channel]}};
      das_leaf_weight[channel*GBF_APOD_W+:GBF_APOD_W] =
          das_apod[channel*GBF_APOD_W+:GBF_APOD_W] & {GBF_APOD_W{das_include[channel]}};
    end
  end

  // Sum the included samples, weights and counts
  gbf_das_tree #(
      .LEAVES(GBF_N_CH),
      .IN_W  (GBF_WSMP_W),
      .SIGNED(1)
  ) u_sum_tree (
      .clk     (clk),
      .tree_in (das_leaf_sum),
      .tree_sum(das_tree_sum)
  );

  gbf_das_tree #(
      .LEAVES(GBF_N_CH),
      .IN_W  (GBF_APOD_W),
      .SIGNED(0)
  ) u_weight_tree (
      .clk     (clk),
      .tree_in (das_leaf_weight),
      .tree_sum(das_tree_weight)
  );

  gbf_das_tree #(
      .LEAVES(GBF_N_CH),
      .IN_W  (1),
      .SIGNED(0)
  ) u_count_tree (
      .clk     (clk),
      .tree_in (das_leaf_count),
      .tree_sum(das_tree_count)
  );

  gbf_das_tree #(
      .LEAVES(GBF_N_CH),
      .IN_W  (1),
      .SIGNED(0)
  ) u_sbe_tree (
      .clk     (clk),
      .tree_in (das_leaf_sbe),
      .tree_sum(das_tree_sbe)
  );

  gbf_das_tree #(
      .LEAVES(GBF_N_CH),
      .IN_W  (1),
      .SIGNED(0)
  ) u_dbe_tree (
      .clk     (clk),
      .tree_in (das_leaf_dbe),
      .tree_sum(das_tree_dbe)
  );

  // Extend the tree results to the full widths
  assign das_sum = {
    {(GBF_SUM_W - GBF_WSMP_W - LEVELS + 1) {das_tree_sum[GBF_WSMP_W+LEVELS-1]}},
    das_tree_sum[GBF_WSMP_W+LEVELS-2:0]
  };

  always @(*) begin
    das_w_inc = {GBF_WSUM_W{1'b0}};
    das_w_inc[GBF_APOD_W+LEVELS-1:0] = das_tree_weight;
    das_ninc = {`GBF_NINC_W{1'b0}};
    das_ninc[COUNT_W-1:0] = das_ninc_s[DAS_LATENCY];
  end

  // Take W_tot from the weight tree when no focal point is in it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_w_tot <= {GBF_WSUM_W{1'b0}};
    end else if (!das_valid_s[TREE_OUT]) begin
      das_w_tot <= das_w_inc;
    end
  end

  // Restore the gain of the excluded weight
  gbf_das_norm u_norm (
      .clk       (clk),
      .norm_sum  (das_sum),
      .norm_w_inc(das_w_inc),
      .norm_w_tot(das_w_tot),
      .norm_value(das_value),
      .norm_empty(das_empty)
  );

  // Delay the included count
  always @(posedge clk) begin
    das_ninc_s[TREE_OUT+1] <= das_tree_count;
    for (stage = TREE_OUT + 2; stage <= DAS_LATENCY; stage = stage + 1) begin
      das_ninc_s[stage] <= das_ninc_s[stage-1];
    end
  end

  // Count corrected and uncorrectable words
  gbf_sat_count #(
      .WIDTH (`GBF_COUNT_W),
      .STEP_W(COUNT_W)
  ) u_sbe_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (das_tree_sbe & {COUNT_W{das_valid_s[TREE_OUT]}}),
      .count(das_win_sbe_count)
  );

  gbf_sat_count #(
      .WIDTH (`GBF_COUNT_W),
      .STEP_W(COUNT_W)
  ) u_dbe_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (das_tree_dbe & {COUNT_W{das_valid_s[TREE_OUT]}}),
      .count(das_win_dbe_count)
  );

  // Count empty focal points
  gbf_sat_count #(
      .WIDTH (`GBF_COUNT_W),
      .STEP_W(1)
  ) u_empty_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (das_valid_s[DAS_LATENCY] && das_empty),
      .count(das_empty_count)
  );

  // Record the first uncorrectable word of each bank
  gbf_das_rec u_rec (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_evt_start(seq_evt_start),
      .rec_hit      (das_leaf_dbe),
      .rec_nappe    (das_side_s[GATHER_STAGES][SIDE_W-1-:GBF_NAPPE_W]),
      .rec_evt_id   (das_side_s[GATHER_STAGES][GBF_EVT_ID_W+1:2]),
      .das_rec_valid(das_rec_valid),
      .das_rec_ready(das_rec_ready),
      .das_rec_data (das_rec_data),
      .das_merged   (das_rec_merged)
  );

  assign das_fp_valid = das_valid_s[DAS_LATENCY];
  assign {das_fp_nappe, das_fp_line, das_fp_evt_id, das_fp_first, das_fp_last} =
      das_side_s[DAS_LATENCY];
  assign das_fp_value = das_value;
  assign das_fp_empty = das_empty;
  assign das_fp_ninc = das_ninc;

endmodule
