// Reset synchronizer with a late release

module gbf_rst_sync (
    input  wire clk,
    input  wire arst_n,
    output wire rst_n
);

  import gbf_cdc_pkg::*;

  // The history variables start from declared values, and the clocked
  // process keeps its draws and edge times in blocking variables.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off BLKSEQ */

  reg meta;
  reg stable;

  // Release history
  realtime release_time = -1.0;
  realtime edge_time = 0.0;
  bit held = 1'b0;

  // Generator state
  bit seeded = 1'b0;
  bit late_on = 1'b0;
  int window = 10;
  logic [31:0] state = 32'h1;
  bit late;

  always @(posedge arst_n) release_time = $realtime;

  // Assert at once, release on the second or third clock
  // A release in the very step of the previous edge was not seen by that
  // edge, so it is already one edge late and resolves on the next one.
  always @(posedge clk or negedge arst_n) begin
    if (!seeded) begin
      state   = cdc_seed($sformatf("%m"));
      late_on = cdc_late_on();
      window  = cdc_window();
      seeded  = 1'b1;
    end
    late = 1'b0;
    if (arst_n && held && late_on && release_time != edge_time && cdc_near(
            release_time, edge_time, window
        )) begin
      state = cdc_next(state);
      late  = state[0];
    end
    edge_time = $realtime;
    held = !arst_n;
    if (!arst_n) begin
      meta   <= 1'b0;
      stable <= 1'b0;
    end else begin
      meta   <= !late;
      stable <= meta;
    end
  end

  assign rst_n = stable;

  /* verilator lint_on BLKSEQ */
  /* verilator lint_on PROCASSINIT */

endmodule
