// Reset crossing checker

module gbf_rst_cross_checker (
    input clk,
    input arst_n,
    input srst_n,
    input rst_n
);

  // The checker samples the asynchronous reset, which is not a second flop
  // on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Note arst_n low since the last edge
  // A pulse of arst_n between two edges clears rst_n but is never sampled,
  // so this flop holds it until the next edge.
  reg arst_seen;

  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) arst_seen <= 1'b1;
    else arst_seen <= 1'b0;
  end

  // Asserted at once by arst_n
  // The first clock is skipped, because arst_seen and the wrapper can still
  // hold their start values then.
  a_async_assert :
  assert property (@(posedge clk) 1'b1 ##1 arst_seen |-> !rst_n)
  else $error("gbf_rst_cross: arst_n low but output high");

  a_async_release :
  assert property (@(posedge clk) 1'b1 ##1 arst_seen |=> !rst_n)
  else $error("gbf_rst_cross: released on the first edge after arst_n");

  // Allow a third edge with the late-edge synchronizer models
`ifdef GBF_CDC_LATE_EDGE
  // Asserted on the second or third edge after srst_n
  // A synchronizer that resolves late can miss a pulse of one edge, so
  // the pulse must be held over two edges.
  a_sync_assert :
  assert property (@(posedge clk) !srst_n ##1 !srst_n |=> ##1 !rst_n)
  else $error("gbf_rst_cross: srst_n low but output high three edges later");

  // Output is srst_n of two or three edges before
  a_sync_follow :
  assert property (@(posedge clk) srst_n ##1 srst_n && !arst_seen ##1 !arst_seen ##1 !arst_seen
                   |-> rst_n)
  else $error("gbf_rst_cross: output low without a reset three edges earlier");

  // Released only from srst_n high two or three edges before
  // A pulse that resolves late on both edges moves by one edge. The first
  // clocks are skipped for start values.
  a_sync_release :
  assert property (@(posedge clk) 1'b1 ##3 !rst_n ##1 rst_n |-> $past(
      srst_n, 2
  ) || $past(
      srst_n, 3
  ))
  else $error("gbf_rst_cross: released without srst_n high two or three edges earlier");
`else
  // Asserted on the second edge after srst_n
  a_sync_assert :
  assert property (@(posedge clk) !srst_n |=> ##1 !rst_n)
  else $error("gbf_rst_cross: srst_n low but output high two edges later");

  // Output is srst_n of two edges before
  // This is also what fails an output that drops early or between edges.
  a_sync_follow :
  assert property (@(posedge clk) srst_n ##1 !arst_seen ##1 !arst_seen |-> rst_n)
  else $error("gbf_rst_cross: output low without a reset two edges earlier");
`endif

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_rst_cross gbf_rst_cross_checker u_gbf_rst_cross_checker (
    .clk(clk),
    .arst_n(arst_n),
    .srst_n(srst_n),
    .rst_n(rst_n)
);
