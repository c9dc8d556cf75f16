// Two-flop synchronizer with late edges

module gbf_sync2 #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  import gbf_cdc_pkg::*;

  // The history variables start from declared values, and the clocked
  // process keeps its draws and edge times in blocking variables.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off BLKSEQ */

  reg [WIDTH-1:0] meta;
  reg [WIDTH-1:0] stable;

  // Input history
  logic [WIDTH-1:0] d_last = '0;
  logic [WIDTH-1:0] d_before = '0;
  realtime change_time = 0.0;
  bit changed = 1'b0;

  // Generator state
  bit seeded = 1'b0;
  bit late_on = 1'b0;
  int window = 10;
  logic [31:0] state = 32'h1;
  logic [31:0] draw;
  logic [WIDTH-1:0] late;
  realtime edge_time = 0.0;

  // Note the value before the latest change
  // Several changes in one time step count as one, so a bit that glitches
  // within a step is not taken for a change.
  always @(d) begin
    if (!changed || $realtime != change_time) begin
      d_before = d_last;
      change_time = $realtime;
      changed = 1'b1;
    end
    d_last = d;
  end

  // Sample twice in the destination clock
  // Only the bits of the latest change since the previous edge, and only
  // when it came within the window before this edge, can resolve late. Earlier changes in the same period are settled, so a Gray code
  // from a faster clock still shows a value that it held.
  always @(posedge clk or negedge rst_n) begin
    if (!seeded) begin
      state   = cdc_seed($sformatf("%m"));
      late_on = cdc_late_on();
      window  = cdc_window();
      seeded  = 1'b1;
    end
    late = '0;
    if (rst_n && late_on && changed && change_time > edge_time && cdc_near(
            change_time, edge_time, window
        )) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (i % 32 == 0) begin
          state = cdc_next(state);
          draw  = state;
        end
        if (d[i] !== d_before[i] && draw[i%32]) late[i] = 1'b1;
      end
    end
    edge_time = $realtime;
    if (!rst_n) begin
      meta   <= RESET_VALUE;
      stable <= RESET_VALUE;
    end else begin
      meta   <= (d & ~late) | (d_before & late);
      stable <= meta;
    end
  end

  assign q = stable;

  /* verilator lint_on BLKSEQ */
  /* verilator lint_on PROCASSINIT */

endmodule
