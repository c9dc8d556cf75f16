// Window bank checker
`include "gbf_build.vh"

module gbf_ram_win_checker #(
    parameter DEPTH = 512
) (
    input clk,
    input rst_n,
    input wr_en,
    input [$clog2(DEPTH)-1:0] wr_addr,
    input [$clog2(DEPTH)-2:0] wr_row,
    input rd_en,
    input [$clog2(DEPTH)-1:0] rd_addr,
    input [$clog2(DEPTH)-2:0] rd_row,
    input [`GBF_WCODE_W-1:0] rd_data
);

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // No read of the row being written
  a_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_en && rd_en && rd_row == wr_row))
  else $error("gbf_ram_win: row %0d read in the clock it is written", rd_row);

  // Even word read back before its odd partner is written
  c_even_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_en && !wr_addr[0] ##1 rd_en && rd_addr == $past(
      wr_addr
  ) && !(wr_en && wr_row == rd_row));

  // Track the read address to its data, and flag a double-bit error in it
  `include "gbf_secded.vh"

  localparam DATA_W = `GBF_WSMP_W;
  localparam HAMMING_W = `GBF_WCODE_W - DATA_W - 1;

  reg [$clog2(DEPTH)-1:0] rd_addr_s1;
  reg [$clog2(DEPTH)-1:0] rd_addr_s2;
  reg [1:0] rd_valid_q;
  reg [$clog2(DEPTH)-1:0] dbe_addr;
  reg dbe_held;
  reg [DEPTH-1:0] written;
  reg [HAMMING_W-1:0] syndrome;
  integer check;
  integer data_bit;

  always @(*) begin
    for (check = 0; check < HAMMING_W; check = check + 1) begin
      syndrome[check] = rd_data[DATA_W+check];
      for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin
        if (((gbf_secded_pos(data_bit) >> check) & 1) != 0) begin
          syndrome[check] = syndrome[check] ^ rd_data[data_bit];
        end
      end
    end
  end

  // Only a word written since reset counts, because the banks start with
  // random contents
  wire rd_dbe = rd_valid_q[1] && written[rd_addr_s2] && !(^rd_data) && syndrome != '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 2'b00;
      dbe_held   <= 1'b0;
      written    <= '0;
    end else begin
      if (wr_en) written[wr_addr] <= 1'b1;
      rd_valid_q <= {rd_valid_q[0], rd_en};
      if (rd_dbe) dbe_held <= 1'b1;
      else if (wr_en && wr_addr == dbe_addr) dbe_held <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rd_en) rd_addr_s1 <= rd_addr;
    rd_addr_s2 <= rd_addr_s1;
    if (rd_dbe) dbe_addr <= rd_addr_s2;
  end

  // A word read back with a double-bit error, then overwritten
  cp_win_dbe_overwrite :
  cover property (@(posedge clk) disable iff (!rst_n) dbe_held && wr_en && wr_addr == dbe_addr);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_ram_win gbf_ram_win_checker #(
    .DEPTH(DEPTH)
) u_gbf_ram_win_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .wr_row(wr_row),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .rd_row(rd_row),
    .rd_data(rd_data)
);
