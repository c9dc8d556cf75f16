// Table RAM with SECDED

module gbf_tbl_ram #(
    parameter DATA_W = 16,
    parameter DEPTH  = 512
) (
    input wire clk,
    input wire rst_n,
    input wire ld_en,
    input wire [$clog2(DEPTH)-1:0] ld_addr,
    input wire [DATA_W-1:0] ld_data,
    input wire rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    output reg rd_valid,
    output reg [DATA_W-1:0] rd_data,
    output reg rd_sbe,
    output reg rd_dbe,
    output reg wb_done
);

  `include "gbf_secded.vh"

  localparam AW = $clog2(DEPTH);
  localparam CODE_W = DATA_W + gbf_secded_chk_w(DATA_W);

  reg wb_pending;
  reg [AW-1:0] wb_addr;
  reg [DATA_W-1:0] wb_data;

  // A read of the word waiting for write-back takes the corrected word from
  // the holding register, so the write-back uses the port in that clock. A
  // port read in every clock still writes back at the next read of the word.
  wire wb_hit = wb_pending && rd_en && !ld_en && rd_addr == wb_addr;
  wire wb_fire = wb_pending && !ld_en && (!rd_en || wb_hit);
  wire ram_en = ld_en || rd_en || wb_fire;
  wire ram_we = ld_en || wb_fire;
  wire [AW-1:0] ram_addr = ld_en ? ld_addr : (rd_en ? rd_addr : wb_addr);
  wire [DATA_W-1:0] encode_data = ld_en ? ld_data : wb_data;
  wire [CODE_W-1:0] ram_wr_code;
  wire [CODE_W-1:0] ram_rd_code_s1;
  reg rd_en_s1;
  reg rd_fresh_s1;
  reg rd_bypass_s1;
  reg [DATA_W-1:0] rd_bypass_data_s1;
  reg [AW-1:0] rd_addr_s1;
  wire [DATA_W-1:0] decoded_s1;
  wire sbe_s1;
  wire dbe_s1;
  wire capture;
  wire cancel;

  // Encode loads and write-backs
  gbf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(encode_data),
      .code(ram_wr_code)
  );

  // Store the code words
  gbf_ram_1p #(
      .WIDTH(CODE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wr_data(ram_wr_code),
      .rd_data(ram_rd_code_s1)
  );

  // Track the read through the RAM stage
  // A read that meets a load in the same clock is not performed, so its
  // result register keeps the previous word.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_s1     <= 1'b0;
      rd_fresh_s1  <= 1'b0;
      rd_bypass_s1 <= 1'b0;
    end else begin
      rd_en_s1     <= rd_en;
      rd_fresh_s1  <= rd_en && !ld_en;
      rd_bypass_s1 <= wb_hit;
    end
  end

  always @(posedge clk) begin
    if (rd_en) rd_addr_s1 <= rd_addr;
    if (wb_hit) rd_bypass_data_s1 <= wb_data;
  end

  // Decode
  gbf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code(ram_rd_code_s1),
      .data(decoded_s1),
      .sbe (sbe_s1),
      .dbe (dbe_s1)
  );

  // Register the result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_sbe   <= 1'b0;
      rd_dbe   <= 1'b0;
    end else begin
      rd_valid <= rd_en_s1;
      if (rd_fresh_s1) begin
        rd_sbe <= sbe_s1 && !rd_bypass_s1;
        rd_dbe <= dbe_s1 && !rd_bypass_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_fresh_s1) rd_data <= rd_bypass_s1 ? rd_bypass_data_s1 : decoded_s1;
  end

  // Keep one corrected word for write-back
  // A load to the address being captured or held wins over the corrected
  // word, so the write-back never overwrites newer data.
  assign capture = rd_fresh_s1 && !rd_bypass_s1 && sbe_s1 && !wb_pending &&
      !(ld_en && ld_addr == rd_addr_s1);
  assign cancel = wb_pending && ld_en && ld_addr == wb_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_pending <= 1'b0;
      wb_done    <= 1'b0;
    end else begin
      wb_done <= wb_fire;
      if (capture) wb_pending <= 1'b1;
      else if (wb_fire || cancel) wb_pending <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      wb_addr <= rd_addr_s1;
      wb_data <= decoded_s1;
    end
  end

endmodule
