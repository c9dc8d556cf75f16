// Live view plane buffer

module gbf_scv_plane (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       wr_en,
    input  wire       wr_buf,
    input  wire [8:0] wr_nappe,
    input  wire [5:0] wr_line,
    input  wire [7:0] wr_voxel,
    input  wire       rd_en,
    input  wire       rd_buf,
    input  wire [8:0] rd_nappe,
    input  wire [5:0] rd_line,
    output wire [7:0] rd_v00,
    output wire [7:0] rd_v01,
    output wire [7:0] rd_v10,
    output wire [7:0] rd_v11
);

  localparam integer BANKS = 4;
  localparam integer NAPPE_ADDR_W = 8;
  localparam integer LINE_ADDR_W = 5;
  localparam integer ADDR_W = 1 + LINE_ADDR_W + NAPPE_ADDR_W;
  localparam integer DEPTH = 1 << ADDR_W;

  wire [      ADDR_W-1:0] scv_wr_addr;
  wire [NAPPE_ADDR_W-1:0] scv_rd_nappe_even;
  wire [NAPPE_ADDR_W-1:0] scv_rd_nappe_odd;
  wire [ LINE_ADDR_W-1:0] scv_rd_line_even;
  wire [ LINE_ADDR_W-1:0] scv_rd_line_odd;
  wire [             7:0] scv_bank_data     [0:BANKS-1];
  reg                     scv_nappe_odd_s1;
  reg                     scv_line_odd_s1;

  assign scv_wr_addr = {wr_buf, wr_line[5:1], wr_nappe[8:1]};

  // Neighbour rows in the even and odd banks
  assign scv_rd_nappe_even = rd_nappe[8:1] + {{(NAPPE_ADDR_W - 1) {1'b0}}, rd_nappe[0]};
  assign scv_rd_nappe_odd = rd_nappe[8:1];
  assign scv_rd_line_even = rd_line[5:1] + {{(LINE_ADDR_W - 1) {1'b0}}, rd_line[0]};
  assign scv_rd_line_odd = rd_line[5:1];

  // Bank b holds nappe parity b[0] and line parity b[1]
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [1:0] BANK_ID = bank;
      localparam NAPPE_PARITY = BANK_ID[0];
      localparam LINE_PARITY = BANK_ID[1];
      wire [NAPPE_ADDR_W-1:0] bank_nappe = NAPPE_PARITY ? scv_rd_nappe_odd : scv_rd_nappe_even;
      wire [LINE_ADDR_W-1:0] bank_line = LINE_PARITY ? scv_rd_line_odd : scv_rd_line_even;
      wire bank_wr = wr_en && wr_nappe[0] == NAPPE_PARITY && wr_line[0] == LINE_PARITY;

      gbf_ram_1r1w #(
          .WIDTH(8),
          .DEPTH(DEPTH)
      ) u_bank (
          .clk    (clk),
          .wr_en  (bank_wr),
          .wr_addr(scv_wr_addr),
          .wr_data(wr_voxel),
          .rd_en  (rd_en),
          .rd_addr({rd_buf, bank_line, bank_nappe}),
          .rd_data(scv_bank_data[bank])
      );
    end
  endgenerate

  // Remember which bank holds the base neighbour
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_nappe_odd_s1 <= 1'b0;
      scv_line_odd_s1  <= 1'b0;
    end else if (rd_en) begin
      scv_nappe_odd_s1 <= rd_nappe[0];
      scv_line_odd_s1  <= rd_line[0];
    end
  end

  assign rd_v00 = scv_bank_data[{scv_line_odd_s1, scv_nappe_odd_s1}];
  assign rd_v01 = scv_bank_data[{!scv_line_odd_s1, scv_nappe_odd_s1}];
  assign rd_v10 = scv_bank_data[{scv_line_odd_s1, !scv_nappe_odd_s1}];
  assign rd_v11 = scv_bank_data[{!scv_line_odd_s1, !scv_nappe_odd_s1}];

endmodule
