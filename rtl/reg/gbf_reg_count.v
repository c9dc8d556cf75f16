// Record loss and corrected word counters
`include "gbf_build.vh"

module gbf_reg_count (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        reg_fault_dropped,
    input  wire [    `GBF_COUNT_W-1:0] reg_rec_lost_own,
    input  wire [`GBF_HLTH_LOST_W-1:0] hlth_rec_lost,
    input  wire [    `GBF_COUNT_W-1:0] lnk_rec_lost,
    input  wire [    `GBF_COUNT_W-1:0] seq_rec_lost,
    input  wire [  `GBF_TBL_ERR_W-1:0] tbl_sbe,
    input  wire [`GBF_SBE_COUNT_W-1:0] wgt_sbe_count,
    input  wire [`GBF_SBE_COUNT_W-1:0] rxd_sbe_count,
    output wire [    `GBF_COUNT_W-1:0] reg_rec_lost_total,
    output wire [    `GBF_COUNT_W-1:0] reg_tbl_sbe_count
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer COUNT_W = `GBF_COUNT_W;
  localparam [COUNT_W-1:0] SATURATED = {COUNT_W{1'b1}};
  localparam integer SBE_SUM_W = `GBF_SBE_COUNT_W + 2;
  localparam integer LOST_SUM_W = COUNT_W + 3;
  localparam [`GBF_TBL_ERR_W-1:0] TABLE_ONE = 1;
  localparam [`GBF_TBL_ERR_W-1:0] COUNTED_TABLES = (TABLE_ONE << GBF_TBL_APOD) |
      (TABLE_ONE << GBF_TBL_TGC) | (TABLE_ONE << GBF_TBL_REF);

  // Count records lost to the queue and in the health unit
  wire [COUNT_W-1:0] reg_rec_lost_queue;
  wire [COUNT_W-1:0] reg_rec_lost_hlth;

  gbf_sat_count #(
      .WIDTH (COUNT_W),
      .STEP_W(1)
  ) u_lost_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (reg_fault_dropped),
      .count(reg_rec_lost_queue)
  );

  gbf_sat_count #(
      .WIDTH (COUNT_W),
      .STEP_W(`GBF_HLTH_LOST_W)
  ) u_lost_hlth (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (hlth_rec_lost),
      .count(reg_rec_lost_hlth)
  );

  // Sum every loss count in two steps, two additions each
  reg [COUNT_W:0] reg_rec_lost_units;
  reg [COUNT_W:0] reg_rec_lost_local;
  reg [COUNT_W-1:0] reg_rec_lost_hlth_d;
  reg [LOST_SUM_W-1:0] reg_rec_lost_sum;

  assign reg_rec_lost_total =
      reg_rec_lost_sum[LOST_SUM_W-1:COUNT_W] != {(LOST_SUM_W - COUNT_W) {1'b0}} ? SATURATED :
      reg_rec_lost_sum[COUNT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rec_lost_units  <= {(COUNT_W + 1) {1'b0}};
      reg_rec_lost_local  <= {(COUNT_W + 1) {1'b0}};
      reg_rec_lost_hlth_d <= {COUNT_W{1'b0}};
      reg_rec_lost_sum    <= {LOST_SUM_W{1'b0}};
    end else begin
      reg_rec_lost_units <= {1'b0, lnk_rec_lost} + {1'b0, seq_rec_lost};
      reg_rec_lost_local <= {1'b0, reg_rec_lost_own} + {1'b0, reg_rec_lost_queue};
      reg_rec_lost_hlth_d <= reg_rec_lost_hlth;
      reg_rec_lost_sum <= {{(LOST_SUM_W - COUNT_W - 1) {1'b0}}, reg_rec_lost_units} +
          {{(LOST_SUM_W - COUNT_W - 1) {1'b0}}, reg_rec_lost_local} +
          {{(LOST_SUM_W - COUNT_W) {1'b0}}, reg_rec_lost_hlth_d};
    end
  end

  // Count corrected table words. The tables held in several copies or read
  // in lanes come as counts, the others as one flag per table.
  reg     [     SBE_SUM_W-1:0] reg_sbe_bits;
  wire    [`GBF_TBL_ERR_W-1:0] reg_sbe_flags = tbl_sbe & ~COUNTED_TABLES;
  integer                      sbe_index;

  always @(*) begin
    reg_sbe_bits = {{(SBE_SUM_W - `GBF_SBE_COUNT_W) {1'b0}}, wgt_sbe_count} +
        {{(SBE_SUM_W - `GBF_SBE_COUNT_W) {1'b0}}, rxd_sbe_count};
    for (sbe_index = 0; sbe_index < `GBF_TBL_ERR_W; sbe_index = sbe_index + 1) begin
      reg_sbe_bits = reg_sbe_bits + {{(SBE_SUM_W - 1) {1'b0}}, reg_sbe_flags[sbe_index]};
    end
  end

  gbf_sat_count #(
      .WIDTH (COUNT_W),
      .STEP_W(SBE_SUM_W)
  ) u_tbl_sbe (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (reg_sbe_bits),
      .count(reg_tbl_sbe_count)
  );

endmodule
