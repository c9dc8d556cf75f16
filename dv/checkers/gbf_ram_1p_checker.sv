// One-port RAM checker

module gbf_ram_1p_checker #(
    parameter DEPTH = 256
) (
    input clk,
    input en,
    input [$clog2(DEPTH)-1:0] addr
);

  // Address inside the array
  a_addr_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
  else $error("gbf_ram_1p: address %0d outside depth %0d", addr, DEPTH);

endmodule

bind gbf_ram_1p gbf_ram_1p_checker #(
    .DEPTH(DEPTH)
) u_gbf_ram_1p_checker (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
