// Asynchronous FIFO checker

module gbf_afifo_checker #(
    parameter ADDR_W = 4
) (
    input wr_clk,
    input wr_rst_n,
    input wr_en,
    input wr_full,
    input [ADDR_W:0] wr_level,
    input wr_local_rst_n,
    input [ADDR_W:0] wr_gray,
    input rd_clk,
    input rd_rst_n,
    input rd_en,
    input rd_empty,
    input [ADDR_W:0] rd_level,
    input rd_local_rst_n,
    input [ADDR_W:0] rd_gray
);

  localparam DEPTH = 1 << ADDR_W;

  // Internal checks wait for the port resets and both local resets, because
  // a simulation can start with a local reset high that no edge has cleared
  // yet, and one side can see the other's pointer cleared before its own.
  wire wr_active = wr_rst_n && rd_rst_n && wr_local_rst_n && rd_local_rst_n;
  wire rd_active = wr_rst_n && rd_rst_n && rd_local_rst_n && wr_local_rst_n;

  // The checker samples the asynchronous resets only to disable its
  // properties, which is not a second flop on the reset nets.
  /* verilator lint_off SYNCASYNCNET */

  // Handshakes
  a_write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_en |-> !wr_full)
  else $error("gbf_afifo: write while full");

  a_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_en |-> !rd_empty)
  else $error("gbf_afifo: read while empty");

  // Gray pointers step one bit at a time
  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_active) $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1)
  else
    $error("gbf_afifo: write Gray pointer changed %0d bits", $countones(wr_gray ^ $past(wr_gray)));

  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_active) $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1)
  else
    $error("gbf_afifo: read Gray pointer changed %0d bits", $countones(rd_gray ^ $past(rd_gray)));

  // Occupancy within the depth
  a_wr_level :
  assert property (@(posedge wr_clk) disable iff (!wr_active) wr_level <= DEPTH)
  else $error("gbf_afifo: write level %0d above depth", wr_level);

  a_rd_level :
  assert property (@(posedge rd_clk) disable iff (!rd_active) rd_level <= DEPTH)
  else $error("gbf_afifo: read level %0d above depth", rd_level);

  // A port closes from the clock after its own reset goes low, and within
  // three clocks of its own after the other reset goes low. The flags are
  // checked from the next clock on, because the first edge of a simulation
  // can come before any reset edge has reached the flops.
  a_wr_closed_in_reset :
  assert property (@(posedge wr_clk) !wr_rst_n |=> wr_full)
  else $error("gbf_afifo: wr_full low during a write-side reset");

  a_wr_closed_after_read_reset :
  assert property (@(posedge wr_clk) !rd_rst_n [* 3] |=> wr_full)
  else $error("gbf_afifo: wr_full low three clocks into a read-side reset");

  a_rd_closed_in_reset :
  assert property (@(posedge rd_clk) !rd_rst_n |=> rd_empty)
  else $error("gbf_afifo: rd_empty low during a read-side reset");

  a_rd_closed_after_write_reset :
  assert property (@(posedge rd_clk) !wr_rst_n [* 3] |=> rd_empty)
  else $error("gbf_afifo: rd_empty low three clocks into a write-side reset");

  // Read side out of reset first
  // The write side must have been in reset for two clocks, because its
  // synchronizer has no reset and can start with one release from any state.
  a_release_order :
  assert property (@(posedge wr_clk) !wr_local_rst_n [* 2] ##1 wr_local_rst_n |-> rd_local_rst_n)
  else $error("gbf_afifo: write side released before the read side");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_afifo gbf_afifo_checker #(
    .ADDR_W(ADDR_W)
) u_gbf_afifo_checker (
    .wr_clk(wr_clk),
    .wr_rst_n(wr_rst_n),
    .wr_en(wr_en),
    .wr_full(wr_full),
    .wr_level(wr_level),
    .wr_local_rst_n(wr_local_rst_n),
    .wr_gray(wr_gray),
    .rd_clk(rd_clk),
    .rd_rst_n(rd_rst_n),
    .rd_en(rd_en),
    .rd_empty(rd_empty),
    .rd_level(rd_level),
    .rd_local_rst_n(rd_local_rst_n),
    .rd_gray(rd_gray)
);
