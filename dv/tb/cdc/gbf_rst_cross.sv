// Reset crossing synchronizer with late edges

module gbf_rst_cross (
    input  wire clk,
    input  wire arst_n,
    input  wire srst_n,
    output wire rst_n
);

  import gbf_cdc_pkg::*;

  // The history variables start from declared values, and the clocked
  // process keeps its draws and edge times in blocking variables.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off BLKSEQ */

  reg meta;
  reg stable;

  // Input history
  logic srst_last = 1'b1;
  logic srst_before = 1'b1;
  realtime change_time = -1.0;
  realtime release_time = -1.0;
  realtime edge_time = 0.0;
  bit held = 1'b0;

  // Generator state
  bit seeded = 1'b0;
  bit late_on = 1'b0;
  int window = 10;
  logic [31:0] state = 32'h1;
  bit candidate;
  bit late;

  always @(srst_n) begin
    if ($realtime != change_time) begin
      srst_before = srst_last;
      change_time = $realtime;
    end
    srst_last = srst_n;
  end

  always @(posedge arst_n) release_time = $realtime;

  // Assert at once from arst_n, or on the second or third clock from srst_n
  // A change of srst_n or a release of arst_n within the window before this
  // edge can resolve one edge late. A late release keeps the flop at its reset value.
  always @(posedge clk or negedge arst_n) begin
    if (!seeded) begin
      state   = cdc_seed($sformatf("%m"));
      late_on = cdc_late_on();
      window  = cdc_window();
      seeded  = 1'b1;
    end
    candidate = (held && release_time != edge_time && cdc_near(release_time, edge_time, window)) ||
        (change_time > edge_time && srst_n !== srst_before &&
         cdc_near(change_time, edge_time, window));
    late = 1'b0;
    if (arst_n && late_on && candidate) begin
      state = cdc_next(state);
      late  = state[0];
    end
    edge_time = $realtime;
    if (!arst_n) begin
      meta   <= 1'b0;
      stable <= 1'b0;
    end else begin
      meta   <= late ? (!held && srst_before) : srst_n;
      stable <= meta;
    end
    held = !arst_n;
  end

  assign rst_n = stable;

  /* verilator lint_on BLKSEQ */
  /* verilator lint_on PROCASSINIT */

endmodule
