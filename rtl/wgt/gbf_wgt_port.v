// Weighting of one link port
`include "gbf_build.vh"

module gbf_wgt_port (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     ld_apod_en,
    input  wire [               `GBF_PORT_CH_W-1:0] ld_apod_addr,
    input  wire                                     ld_tgc_en,
    input  wire [              `GBF_TGC_ADDR_W-1:0] ld_tgc_addr,
    input  wire [                   `GBF_TGC_W-1:0] ld_data,
    input  wire                                     in_valid,
    input  wire                                     in_first,
    input  wire [                   `GBF_IDX_W-1:0] in_index,
    input  wire [            `GBF_WORD_GROUP_W-1:0] in_group,
    input  wire [                   `GBF_LNK_W-1:0] in_data,
    output wire                                     out_valid,
    output wire                                     out_first,
    output wire [                   `GBF_IDX_W-1:0] out_index,
    output wire [            `GBF_WORD_GROUP_W-1:0] out_group,
    output wire [`GBF_SMP_PER_WORD*`GBF_WSMP_W-1:0] out_data,
    output reg                                      apod_sbe,
    output reg  [              `GBF_APOD_SBE_W-1:0] apod_sbe_count,
    output reg                                      apod_dbe,
    output reg  [               `GBF_PORT_CH_W-1:0] apod_err_addr,
    output reg                                      tgc_sbe,
    output reg                                      tgc_dbe,
    output reg  [              `GBF_TGC_ADDR_W-1:0] tgc_err_addr
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer LANES = GBF_SMP_PER_WORD;
  localparam integer X_W = GBF_RAW_W;
  localparam integer W_W = GBF_WSMP_W;
  localparam integer P1_W = X_W + GBF_APOD_W + 1;
  localparam integer P2_W = W_W + GBF_TGC_W + 1;
  localparam integer ROUND = 12;
  localparam integer TGC_ADDR_W = `GBF_TGC_ADDR_W;
  localparam integer TGC_DEPTH = 1 << TGC_ADDR_W;
  localparam integer FRAME_W = $clog2(GBF_FRAME_SMP);
  localparam integer XW = GBF_IDX_W;
  localparam integer GROUP_W = `GBF_WORD_GROUP_W;
  localparam integer CH_W = `GBF_PORT_CH_W;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer APOD_SBE_W = `GBF_APOD_SBE_W;
  localparam signed [P1_W-1:0] HALF1 = 1 << (ROUND - 1);
  localparam signed [P2_W-1:0] HALF2 = 1 << (ROUND - 1);

  // Stage registers, flags
  reg                         wgt_valid_s1;
  reg                         wgt_valid_s2;
  reg                         wgt_valid_s3;
  reg                         wgt_valid_s4;
  reg                         wgt_valid_s5;
  reg                         wgt_valid_s6;
  reg                         wgt_first_s1;
  reg                         wgt_first_s2;
  reg                         wgt_first_s3;
  reg                         wgt_first_s4;
  reg                         wgt_first_s5;
  reg                         wgt_first_s6;
  reg  [              XW-1:0] wgt_index_s1;
  reg  [              XW-1:0] wgt_index_s2;
  reg  [              XW-1:0] wgt_index_s3;
  reg  [              XW-1:0] wgt_index_s4;
  reg  [              XW-1:0] wgt_index_s5;
  reg  [              XW-1:0] wgt_index_s6;
  reg  [         GROUP_W-1:0] wgt_group_s1;
  reg  [         GROUP_W-1:0] wgt_group_s2;
  reg  [         GROUP_W-1:0] wgt_group_s3;
  reg  [         GROUP_W-1:0] wgt_group_s4;
  reg  [         GROUP_W-1:0] wgt_group_s5;
  reg  [         GROUP_W-1:0] wgt_group_s6;

  // Stage registers, data
  reg  [       LANES*X_W-1:0] wgt_x_s1;
  reg  [       LANES*X_W-1:0] wgt_x_s2;
  reg  [      LANES*P1_W-1:0] wgt_prod_s3;
  reg  [       GBF_TGC_W-1:0] wgt_gain_s3;
  reg  [       LANES*W_W-1:0] wgt_t1_s4;
  reg  [       GBF_TGC_W-1:0] wgt_gain_s4;
  reg  [      LANES*P2_W-1:0] wgt_prod_s5;
  reg  [       LANES*W_W-1:0] wgt_w_s6;
  reg  [       GBF_TGC_W-1:0] wgt_gain_hold;

  // Table read results
  wire [LANES*GBF_APOD_W-1:0] wgt_apod_s2;
  wire [           LANES-1:0] wgt_apod_sbe_s2;
  wire [           LANES-1:0] wgt_apod_dbe_s2;
  wire [           LANES-1:0] wgt_apod_valid_s2;
  wire [           LANES-1:0] wgt_apod_wb;
  wire [       GBF_TGC_W-1:0] wgt_tgc_s2;
  wire                        wgt_tgc_valid_s2;
  wire                        wgt_tgc_sbe_s2;
  wire                        wgt_tgc_dbe_s2;
  wire                        wgt_tgc_wb;
  wire [       GBF_TGC_W-1:0] wgt_gain_s2;

  // Apodization copy, one table per lane indexed by channel group. A lane reads each
  // of its eight words once in every eight words of a frame, so a corrected word is
  // written back at its next read at the latest, even while the port streams.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_apod
      gbf_tbl_ram #(
          .DATA_W(GBF_APOD_W),
          .DEPTH (GBF_GROUPS)
      ) u_apod (
          .clk     (clk),
          .rst_n   (rst_n),
          .ld_en   (ld_apod_en && (ld_apod_addr[LANE_W-1:0] == lane)),
          .ld_addr (ld_apod_addr[CH_W-1:LANE_W]),
          .ld_data (ld_data),
          .rd_en   (in_valid),
          .rd_addr (in_group),
          .rd_valid(wgt_apod_valid_s2[lane]),
          .rd_data (wgt_apod_s2[lane*GBF_APOD_W+:GBF_APOD_W]),
          .rd_sbe  (wgt_apod_sbe_s2[lane]),
          .rd_dbe  (wgt_apod_dbe_s2[lane]),
          .wb_done (wgt_apod_wb[lane])
      );
    end
  endgenerate

  // Gain copy, read once per frame at its first word, so a write-back follows within two clocks
  gbf_tbl_ram #(
      .DATA_W(GBF_TGC_W),
      .DEPTH (TGC_DEPTH)
  ) u_tgc (
      .clk     (clk),
      .rst_n   (rst_n),
      .ld_en   (ld_tgc_en),
      .ld_addr (ld_tgc_addr),
      .ld_data (ld_data),
      .rd_en   (in_valid && in_first),
      .rd_addr (in_index[FRAME_W+:TGC_ADDR_W]),
      .rd_valid(wgt_tgc_valid_s2),
      .rd_data (wgt_tgc_s2),
      .rd_sbe  (wgt_tgc_sbe_s2),
      .rd_dbe  (wgt_tgc_dbe_s2),
      .wb_done (wgt_tgc_wb)
  );

  // Write-backs are counted nowhere, so their done flags stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             wgt_unused = &{1'b0, wgt_apod_wb, wgt_tgc_wb};
  /* verilator lint_on UNUSEDSIGNAL */

  // Error flags hold between reads, so take them with the read result only
  wire [LANES-1:0] wgt_apod_sbe_hit = wgt_apod_sbe_s2 & wgt_apod_valid_s2;
  wire [LANES-1:0] wgt_apod_dbe_hit = wgt_apod_dbe_s2 & wgt_apod_valid_s2;
  wire             wgt_tgc_sbe_hit = wgt_tgc_sbe_s2 && wgt_tgc_valid_s2;
  wire             wgt_tgc_dbe_hit = wgt_tgc_dbe_s2 && wgt_tgc_valid_s2;

  // Pick the gain of the frame
  assign wgt_gain_s2 = wgt_first_s2 ? wgt_tgc_s2 : wgt_gain_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_gain_hold <= {GBF_TGC_W{1'b0}};
    end else if (wgt_valid_s2) begin
      wgt_gain_hold <= wgt_gain_s2;
    end
  end

  // Move the flags along
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_valid_s1 <= 1'b0;
      wgt_valid_s2 <= 1'b0;
      wgt_valid_s3 <= 1'b0;
      wgt_valid_s4 <= 1'b0;
      wgt_valid_s5 <= 1'b0;
      wgt_valid_s6 <= 1'b0;
      wgt_first_s1 <= 1'b0;
      wgt_first_s2 <= 1'b0;
      wgt_first_s3 <= 1'b0;
      wgt_first_s4 <= 1'b0;
      wgt_first_s5 <= 1'b0;
      wgt_first_s6 <= 1'b0;
    end else begin
      wgt_valid_s1 <= in_valid;
      wgt_valid_s2 <= wgt_valid_s1;
      wgt_valid_s3 <= wgt_valid_s2;
      wgt_valid_s4 <= wgt_valid_s3;
      wgt_valid_s5 <= wgt_valid_s4;
      wgt_valid_s6 <= wgt_valid_s5;
      wgt_first_s1 <= in_valid && in_first;
      wgt_first_s2 <= wgt_first_s1;
      wgt_first_s3 <= wgt_first_s2;
      wgt_first_s4 <= wgt_first_s3;
      wgt_first_s5 <= wgt_first_s4;
      wgt_first_s6 <= wgt_first_s5;
    end
  end

  // Move index, group and samples along
  always @(posedge clk) begin
    wgt_index_s1 <= in_index;
    wgt_index_s2 <= wgt_index_s1;
    wgt_index_s3 <= wgt_index_s2;
    wgt_index_s4 <= wgt_index_s3;
    wgt_index_s5 <= wgt_index_s4;
    wgt_index_s6 <= wgt_index_s5;
    wgt_group_s1 <= in_group;
    wgt_group_s2 <= wgt_group_s1;
    wgt_group_s3 <= wgt_group_s2;
    wgt_group_s4 <= wgt_group_s3;
    wgt_group_s5 <= wgt_group_s4;
    wgt_group_s6 <= wgt_group_s5;
    wgt_x_s1 <= in_data;
    wgt_x_s2 <= wgt_x_s1;
    wgt_gain_s3 <= wgt_gain_s2;
    wgt_gain_s4 <= wgt_gain_s3;
  end

  // Arithmetic per lane
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [     X_W-1:0] x_s2 = wgt_x_s2[lane*X_W+:X_W];
      wire signed [GBF_APOD_W:0] apod_s2 = {1'b0, wgt_apod_s2[lane*GBF_APOD_W+:GBF_APOD_W]};
      wire signed [    P1_W-1:0] prod_s2 = x_s2 * apod_s2;
      wire signed [    P1_W-1:0] sum_s3 = $signed(wgt_prod_s3[lane*P1_W+:P1_W]) + HALF1;
      wire signed [     W_W-1:0] t1_s4 = wgt_t1_s4[lane*W_W+:W_W];
      wire signed [ GBF_TGC_W:0] gain_s4 = {1'b0, wgt_gain_s4};
      wire signed [    P2_W-1:0] prod_s4 = t1_s4 * gain_s4;
      wire signed [    P2_W-1:0] sum_s5 = $signed(wgt_prod_s5[lane*P2_W+:P2_W]) + HALF2;
      wire                       high_s5 = !sum_s5[P2_W-1] && (|sum_s5[P2_W-2:ROUND+W_W-1]);
      wire                       low_s5 = sum_s5[P2_W-1] && !(&sum_s5[P2_W-2:ROUND+W_W-1]);
      reg         [     W_W-1:0] w_s5;

      // Clamp to W_W bits
      always @(*) begin
        if (high_s5) begin
          w_s5 = {1'b0, {(W_W - 1) {1'b1}}};
        end else if (low_s5) begin
          w_s5 = {1'b1, {(W_W - 1) {1'b0}}};
        end else begin
          w_s5 = sum_s5[ROUND+W_W-1:ROUND];
        end
      end

      // The rounded first product always fits 18 bits, so its top bits are dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [P1_W-1:0] sum_s3_bits = sum_s3;
      wire [P2_W-1:0] sum_s5_bits = sum_s5;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        wgt_prod_s3[lane*P1_W+:P1_W] <= prod_s2;
        wgt_t1_s4[lane*W_W+:W_W] <= sum_s3_bits[ROUND+W_W-1:ROUND];
        wgt_prod_s5[lane*P2_W+:P2_W] <= prod_s4;
        wgt_w_s6[lane*W_W+:W_W] <= w_s5;
      end
    end
  endgenerate

  // Count the lanes that corrected a word
  reg [APOD_SBE_W-1:0] wgt_apod_sbe_lanes;
  integer e;

  always @(*) begin
    wgt_apod_sbe_lanes = {APOD_SBE_W{1'b0}};
    for (e = 0; e < LANES; e = e + 1) begin
      wgt_apod_sbe_lanes = wgt_apod_sbe_lanes + {{(APOD_SBE_W - 1) {1'b0}}, wgt_apod_sbe_hit[e]};
    end
  end

  // Report table errors, double-bit first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apod_sbe <= 1'b0;
      apod_sbe_count <= {APOD_SBE_W{1'b0}};
      apod_dbe <= 1'b0;
      apod_err_addr <= {CH_W{1'b0}};
      tgc_sbe <= 1'b0;
      tgc_dbe <= 1'b0;
      tgc_err_addr <= {TGC_ADDR_W{1'b0}};
    end else begin
      apod_sbe <= |wgt_apod_sbe_hit;
      apod_sbe_count <= wgt_apod_sbe_lanes;
      apod_dbe <= |wgt_apod_dbe_hit;
      apod_err_addr <= {CH_W{1'b0}};
      for (e = LANES - 1; e >= 0; e = e - 1) begin
        if (wgt_apod_sbe_hit[e] && !(|wgt_apod_dbe_hit))
          apod_err_addr <= {wgt_group_s2, e[LANE_W-1:0]};
      end
      for (e = LANES - 1; e >= 0; e = e - 1) begin
        if (wgt_apod_dbe_hit[e]) apod_err_addr <= {wgt_group_s2, e[LANE_W-1:0]};
      end
      tgc_sbe <= wgt_tgc_sbe_hit;
      tgc_dbe <= wgt_tgc_dbe_hit;
      tgc_err_addr <= (wgt_tgc_sbe_hit || wgt_tgc_dbe_hit) ? wgt_index_s2[FRAME_W+:TGC_ADDR_W] : {TGC_ADDR_W{1'b0}};
    end
  end

  assign out_valid = wgt_valid_s6;
  assign out_first = wgt_first_s6;
  assign out_index = wgt_index_s6;
  assign out_group = wgt_group_s6;
  assign out_data  = wgt_w_s6;

endmodule
