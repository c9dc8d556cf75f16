// Synchronous FIFO checker

module gbf_fifo_checker #(
    parameter ADDR_W = 4
) (
    input clk,
    input rst_n,
    input clear,
    input wr_en,
    input rd_en,
    input [ADDR_W:0] level
);

  localparam DEPTH = 1 << ADDR_W;

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Handshakes
  a_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> level < DEPTH)
  else $error("gbf_fifo: write while full");

  a_read_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> level != 0)
  else $error("gbf_fifo: read while empty");

  // Occupancy within the depth
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH)
  else $error("gbf_fifo: level %0d above depth", level);

  // Level follows the transfers
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !$past(clear) |->
      level == $past(level) + $past(wr_en) - $past(rd_en))
  else $error("gbf_fifo: level %0d after %0d with write %0b and read %0b", level, $past(level),
               $past(wr_en), $past(rd_en));

  a_level_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $past(clear) |-> level == 0)
  else $error("gbf_fifo: level %0d after a clear", level);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_fifo gbf_fifo_checker #(
    .ADDR_W(ADDR_W)
) u_gbf_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .wr_en(wr_en),
    .rd_en(rd_en),
    .level(level)
);
