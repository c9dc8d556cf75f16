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
    input [$clog2(DEPTH)-2:0] rd_row,
    input hold_valid,
    input [$clog2(DEPTH)-2:0] hold_row,
    input row_wr_en
);

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Odd word finds its even partner
  a_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en && wr_addr[0] |-> hold_valid && hold_row == wr_row)
  else $error("gbf_ram_win: odd word %0d written without its even partner", wr_addr);

  // No read of the row being written
  a_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_wr_en && rd_en && rd_row == wr_row))
  else $error("gbf_ram_win: row %0d read in the clock it is written", rd_row);

  // Held word replaced before its partner
  c_replace :
  cover property (@(posedge clk) disable iff (!rst_n) wr_en && !wr_addr[0] && hold_valid);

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
    .rd_row(rd_row),
    .hold_valid(hold_valid),
    .hold_row(hold_row),
    .row_wr_en(row_wr_en)
);
