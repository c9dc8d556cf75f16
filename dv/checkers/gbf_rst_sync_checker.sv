// Reset synchronizer checker

module gbf_rst_sync_checker (
    input clk,
    input arst_n,
    input rst_n
);

  // The checker samples the asynchronous reset, which is not a second flop
  // on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Output asserted with the input
  // The output is checked one clock later, because before the first edge of
  // a simulation the flops can still hold their start values.
  a_assert :
  assert property (@(posedge clk) !arst_n |=> !rst_n)
  else $error("gbf_rst_sync: reset input low but output released");

  // Release only after the input was high for two clocks
  a_release :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> $past(arst_n) && $past(arst_n, 2))
  else $error("gbf_rst_sync: released too early");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_rst_sync gbf_rst_sync_checker u_gbf_rst_sync_checker (
    .clk(clk),
    .arst_n(arst_n),
    .rst_n(rst_n)
);
