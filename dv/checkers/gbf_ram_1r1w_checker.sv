// Two-port RAM checker

module gbf_ram_1r1w_checker #(
    parameter DEPTH = 512
) (
    input clk,
    input wr_en,
    input [$clog2(DEPTH)-1:0] wr_addr,
    input rd_en,
    input [$clog2(DEPTH)-1:0] rd_addr
);

  // Addresses inside the array
  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("gbf_ram_1r1w: write address %0d outside depth %0d", wr_addr, DEPTH);

  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("gbf_ram_1r1w: read address %0d outside depth %0d", rd_addr, DEPTH);

endmodule

bind gbf_ram_1r1w gbf_ram_1r1w_checker #(
    .DEPTH(DEPTH)
) u_gbf_ram_1r1w_checker (
    .clk(clk),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .rd_en(rd_en),
    .rd_addr(rd_addr)
);
