// Live view plane buffer
`include "gbf_build.vh"

module gbf_scv_plane (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      wr_en,
    input  wire                      wr_buf,
    input  wire [  `GBF_NAPPE_W-1:0] wr_nappe,
    input  wire [`GBF_LV_LINE_W-1:0] wr_line,
    input  wire [    `GBF_VOX_W-1:0] wr_voxel,
    input  wire                      rd_en,
    input  wire                      rd_buf,
    input  wire [  `GBF_NAPPE_W-1:0] rd_nappe,
    input  wire [`GBF_LV_LINE_W-1:0] rd_line,
    output wire [    `GBF_VOX_W-1:0] rd_v00,
    output wire [    `GBF_VOX_W-1:0] rd_v01,
    output wire [    `GBF_VOX_W-1:0] rd_v10,
    output wire [    `GBF_VOX_W-1:0] rd_v11
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer WORD_W = GBF_LV_WORD_W;
  localparam integer WORD_VOXELS = WORD_W / GBF_VOX_W;
  localparam integer BYTE_W = $clog2(WORD_VOXELS);
  localparam integer NAPPE_ADDR_W = GBF_NAPPE_W - 1;
  localparam integer LINE_ADDR_W = GBF_LV_LINE_W - 1;
  localparam integer ADDR_W = LINE_ADDR_W + NAPPE_ADDR_W - BYTE_W;
  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer NAPPE_PARITY_BIT = 0;
  localparam integer LINE_PARITY_BIT = 1;
  localparam integer BANK_W = 2;
  localparam integer BANKS = 1 << BANK_W;
  localparam integer BUFFER_BIT = BANK_W;
  localparam integer RAM_ID_W = BANK_W + 1;
  localparam integer RAMS = 1 << RAM_ID_W;

  // Read side
  wire [NAPPE_ADDR_W-1:0] scv_rd_nappe_even;
  wire [NAPPE_ADDR_W-1:0] scv_rd_nappe_odd;
  wire [ LINE_ADDR_W-1:0] scv_rd_line_even;
  wire [ LINE_ADDR_W-1:0] scv_rd_line_odd;
  wire [      WORD_W-1:0] scv_ram_data      [ 0:RAMS-1];
  wire [   GBF_VOX_W-1:0] scv_bank_byte     [0:BANKS-1];
  reg                     scv_rd_buf_s1;
  reg                     scv_nappe_odd_s1;
  reg                     scv_line_odd_s1;

  // Write side, a read-modify-write of one 8-byte word
  wire [      ADDR_W-1:0] scv_wr_addr;
  wire [      BANK_W-1:0] scv_wr_bank;
  reg                     scv_wr_valid_s1;
  reg                     scv_wr_buf_s1;
  reg  [      BANK_W-1:0] scv_wr_bank_s1;
  reg  [      ADDR_W-1:0] scv_wr_addr_s1;
  reg  [      BYTE_W-1:0] scv_wr_byte_s1;
  reg  [   GBF_VOX_W-1:0] scv_wr_voxel_s1;
  reg  [      WORD_W-1:0] scv_last_word;
  wire [      WORD_W-1:0] scv_old_word_s1;
  reg  [      WORD_W-1:0] scv_new_word_s1;
  reg                     scv_forward_s1;

  // Neighbour rows in the even and odd banks
  assign scv_rd_nappe_even = rd_nappe[NAPPE_ADDR_W:1] + {{(NAPPE_ADDR_W - 1) {1'b0}}, rd_nappe[0]};
  assign scv_rd_nappe_odd = rd_nappe[NAPPE_ADDR_W:1];
  assign scv_rd_line_even = rd_line[LINE_ADDR_W:1] + {{(LINE_ADDR_W - 1) {1'b0}}, rd_line[0]};
  assign scv_rd_line_odd = rd_line[LINE_ADDR_W:1];

  // Word and bank of the voxel
  assign scv_wr_addr = {wr_line[LINE_ADDR_W:1], wr_nappe[NAPPE_ADDR_W:BYTE_W+1]};
  assign scv_wr_bank = {wr_line[0], wr_nappe[0]};

  // Merge the voxel into the word read, or into the word written last clock.
  // The match is registered a clock early because its select drives every bit of the word.
  assign scv_old_word_s1 = scv_forward_s1 ? scv_last_word :
      scv_ram_data[{scv_wr_buf_s1, scv_wr_bank_s1}];

  always @(*) begin
    scv_new_word_s1 = scv_old_word_s1;
    scv_new_word_s1[GBF_VOX_W*scv_wr_byte_s1+:GBF_VOX_W] = scv_wr_voxel_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_wr_valid_s1 <= 1'b0;
      scv_forward_s1  <= 1'b0;
    end else begin
      scv_wr_valid_s1 <= wr_en;
      scv_forward_s1  <= scv_wr_valid_s1 && wr_buf == scv_wr_buf_s1 &&
          scv_wr_bank == scv_wr_bank_s1 && scv_wr_addr == scv_wr_addr_s1;
    end
  end

  always @(posedge clk) begin
    scv_wr_buf_s1   <= wr_buf;
    scv_wr_bank_s1  <= scv_wr_bank;
    scv_wr_addr_s1  <= scv_wr_addr;
    scv_wr_byte_s1  <= wr_nappe[BYTE_W:1];
    scv_wr_voxel_s1 <= wr_voxel;
    scv_last_word   <= scv_new_word_s1;
  end

  // RAM r holds buffer r[2] of bank r[1:0], with nappe parity r[0] and line
  // parity r[1]. A RAM serves either the conversion or the fill, never both.
  genvar ram;
  generate
    for (ram = 0; ram < RAMS; ram = ram + 1) begin : g_ram
      localparam [RAM_ID_W-1:0] RAM_ID = ram;
      localparam NAPPE_PARITY = RAM_ID[NAPPE_PARITY_BIT];
      localparam LINE_PARITY = RAM_ID[LINE_PARITY_BIT];
      localparam BUF_ID = RAM_ID[BUFFER_BIT];
      wire [NAPPE_ADDR_W-1:0] bank_nappe = NAPPE_PARITY ? scv_rd_nappe_odd : scv_rd_nappe_even;
      wire [LINE_ADDR_W-1:0] bank_line = LINE_PARITY ? scv_rd_line_odd : scv_rd_line_even;
      wire conv_rd = rd_en && rd_buf == BUF_ID;
      wire fill_rd = wr_en && wr_buf == BUF_ID && scv_wr_bank == RAM_ID[BANK_W-1:0];
      wire fill_wr = scv_wr_valid_s1 && scv_wr_buf_s1 == BUF_ID && scv_wr_bank_s1 == RAM_ID[BANK_W-1:0];
      wire [ADDR_W-1:0] read_addr = conv_rd ? {bank_line, bank_nappe[NAPPE_ADDR_W-1:BYTE_W]} : scv_wr_addr;
      wire bank_unused = &{1'b0, bank_nappe[BYTE_W-1:0]};

      gbf_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(DEPTH)
      ) u_bank (
          .clk    (clk),
          .wr_en  (fill_wr),
          .wr_addr(scv_wr_addr_s1),
          .wr_data(scv_new_word_s1),
          .rd_en  (conv_rd || fill_rd),
          .rd_addr(read_addr),
          .rd_data(scv_ram_data[ram])
      );
    end
  endgenerate

  // Remember the bytes of the neighbours
  reg [BYTE_W-1:0] scv_byte_even_s1;
  reg [BYTE_W-1:0] scv_byte_odd_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scv_rd_buf_s1    <= 1'b0;
      scv_nappe_odd_s1 <= 1'b0;
      scv_line_odd_s1  <= 1'b0;
      scv_byte_even_s1 <= {BYTE_W{1'b0}};
      scv_byte_odd_s1  <= {BYTE_W{1'b0}};
    end else if (rd_en) begin
      scv_rd_buf_s1    <= rd_buf;
      scv_nappe_odd_s1 <= rd_nappe[0];
      scv_line_odd_s1  <= rd_line[0];
      scv_byte_even_s1 <= scv_rd_nappe_even[BYTE_W-1:0];
      scv_byte_odd_s1  <= scv_rd_nappe_odd[BYTE_W-1:0];
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_byte
      localparam [BANK_W-1:0] BANK_ID = bank;
      wire [WORD_W-1:0] word = scv_ram_data[{scv_rd_buf_s1, BANK_ID}];
      wire [BYTE_W-1:0] byte_sel = BANK_ID[NAPPE_PARITY_BIT] ? scv_byte_odd_s1 : scv_byte_even_s1;
      assign scv_bank_byte[bank] = word[GBF_VOX_W*byte_sel+:GBF_VOX_W];
    end
  endgenerate

  assign rd_v00 = scv_bank_byte[{scv_line_odd_s1, scv_nappe_odd_s1}];
  assign rd_v01 = scv_bank_byte[{!scv_line_odd_s1, scv_nappe_odd_s1}];
  assign rd_v10 = scv_bank_byte[{scv_line_odd_s1, !scv_nappe_odd_s1}];
  assign rd_v11 = scv_bank_byte[{!scv_line_odd_s1, !scv_nappe_odd_s1}];

endmodule
