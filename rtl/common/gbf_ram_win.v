// Window bank RAM
`include "gbf_build.vh"

module gbf_ram_win #(
    parameter DEPTH = 512
) (
    input wire clk,
    input wire rst_n,
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [`GBF_WCODE_W-1:0] wr_data,
    input wire rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [`GBF_WCODE_W-1:0] rd_data
);

  localparam AW = $clog2(DEPTH);
  localparam WORD_W = `GBF_WCODE_W;
  localparam PAIR_W = 2 * WORD_W;
  localparam ROW_AW = AW - 1;
  localparam ROWS = DEPTH / 2;

  wire [ROW_AW-1:0] wr_row = wr_addr[AW-1:1];
  wire [ROW_AW-1:0] rd_row = rd_addr[AW-1:1];
  wire wr_odd = wr_addr[0];
  wire [PAIR_W-1:0] row_rd_data_s1;
  reg rd_en_s1;
  reg rd_odd_s1;
  reg [WORD_W-1:0] rd_data_s2;

  // Track the read through the RAM stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_en_s1 <= 1'b0;
    else rd_en_s1 <= rd_en;
  end

  always @(posedge clk) begin
    if (rd_en) rd_odd_s1 <= rd_addr[0];
  end

  generate
`ifdef GBF_ASAP7_MACROS
    if (1) begin : g_macro
      localparam MACRO_W = 64;
      localparam MACRO_D = 128;
      localparam MACRO_AW = 7;
      localparam MACROS = ROWS / MACRO_D;
      localparam SELECT_W = (MACROS > 1) ? ROW_AW - MACRO_AW : 1;

      wire [SELECT_W-1:0] wr_select;
      wire [SELECT_W-1:0] rd_select;
      reg [SELECT_W-1:0] rd_select_s1;
      wire [MACROS*MACRO_W-1:0] macro_data;
      wire [MACRO_W-1:0] row_wr_data = {{(MACRO_W - PAIR_W) {1'b0}}, wr_data, wr_data};
      wire [MACRO_W-1:0] row_wr_mask = {
        {(MACRO_W - PAIR_W) {1'b0}}, {WORD_W{wr_odd}}, {WORD_W{!wr_odd}}
      };

      // Pick the macro from the upper row bits
      if (MACROS > 1) begin : g_select
        assign wr_select = wr_row[ROW_AW-1:MACRO_AW];
        assign rd_select = rd_row[ROW_AW-1:MACRO_AW];
      end else begin : g_single
        assign wr_select = 1'b0;
        assign rd_select = 1'b0;
      end

      always @(posedge clk) begin
        if (rd_en) rd_select_s1 <= rd_select;
      end

      // Write each word into its half of the 64-bit row through the mask
      genvar index;
      for (index = 0; index < MACROS; index = index + 1) begin : g_bank
        localparam [SELECT_W-1:0] SELECT_ID = index;

        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .ren_in(rd_en && rd_select == SELECT_ID),
            .raddr_in(rd_row[MACRO_AW-1:0]),
            .rdata_out(macro_data[index*MACRO_W+:MACRO_W]),
            .wclk(clk),
            .wen_in(wr_en && wr_select == SELECT_ID),
            .waddr_in(wr_row[MACRO_AW-1:0]),
            .wdata_in(row_wr_data),
            .wmask_in(row_wr_mask)
        );
      end

      assign row_rd_data_s1 = macro_data[rd_select_s1*MACRO_W+:PAIR_W];
    end
`else
    if (1) begin : g_behavioural
      reg [PAIR_W-1:0] mem[0:ROWS-1];
      reg [PAIR_W-1:0] row_s1;

      // Read the old row when both ports meet on one row
      always @(posedge clk) begin
        if (wr_en && wr_odd) mem[wr_row][PAIR_W-1:WORD_W] <= wr_data;
        if (wr_en && !wr_odd) mem[wr_row][WORD_W-1:0] <= wr_data;
        if (rd_en) row_s1 <= mem[rd_row];
      end

      assign row_rd_data_s1 = row_s1;
    end
`endif
  endgenerate

  // Select the word
  always @(posedge clk) begin
    if (rd_en_s1)
      rd_data_s2 <= rd_odd_s1 ? row_rd_data_s1[PAIR_W-1:WORD_W] : row_rd_data_s1[WORD_W-1:0];
  end

  assign rd_data = rd_data_s2;

endmodule
