// Window bank checker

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
    input [$clog2(DEPTH)-2:0] rd_row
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
    .rd_row(rd_row)
);
