// Window bank RAM

module gbf_ram_win #(
    parameter DEPTH = 512
) (
    input clk,
    input rst_n,
    input wr_en,
    input [$clog2(DEPTH)-1:0] wr_addr,
    input [23:0] wr_data,
    input rd_en,
    input [$clog2(DEPTH)-1:0] rd_addr,
    output [23:0] rd_data
);

  localparam AW = $clog2(DEPTH);
  localparam WORD_W = 24;
  localparam PAIR_W = 2 * WORD_W;
  localparam ROW_AW = AW - 1;
  localparam ROWS = DEPTH / 2;

  reg hold_valid;
  reg [ROW_AW-1:0] hold_row;
  reg [WORD_W-1:0] hold_data;
  wire [ROW_AW-1:0] wr_row = wr_addr[AW-1:1];
  wire [ROW_AW-1:0] rd_row = rd_addr[AW-1:1];
  wire wr_even = wr_en && !wr_addr[0];
  wire row_wr_en = wr_en && wr_addr[0] && hold_valid && hold_row == wr_row;
  wire [PAIR_W-1:0] row_wr_data = {wr_data, hold_data};
  wire [PAIR_W-1:0] row_rd_data_s1;
  reg rd_en_s1;
  reg rd_odd_s1;
  reg [WORD_W-1:0] rd_data_s2;

  // Hold an even word until its odd partner arrives
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_valid <= 1'b0;
    else if (wr_even) hold_valid <= 1'b1;
    else if (row_wr_en) hold_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (wr_even) begin
      hold_row  <= wr_row;
      hold_data <= wr_data;
    end
  end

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
      wire [MACRO_W-1:0] padded_data = {{(MACRO_W - PAIR_W) {1'b0}}, row_wr_data};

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

      // Place two words in each 64-bit row
      genvar index;
      for (index = 0; index < MACROS; index = index + 1) begin : g_bank
        localparam [SELECT_W-1:0] SELECT_ID = index;

        gbf_ram_1r1w_macro #(
            .WIDTH(MACRO_W),
            .DEPTH(MACRO_D)
        ) u_macro (
            .clk(clk),
            .wr_en(row_wr_en && wr_select == SELECT_ID),
            .wr_addr(wr_row[MACRO_AW-1:0]),
            .wr_data(padded_data),
            .rd_en(rd_en && rd_select == SELECT_ID),
            .rd_addr(rd_row[MACRO_AW-1:0]),
            .rd_data(macro_data[index*MACRO_W+:MACRO_W])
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
        if (row_wr_en) mem[wr_row] <= row_wr_data;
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
