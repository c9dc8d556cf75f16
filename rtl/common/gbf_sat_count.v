// Saturating counter

module gbf_sat_count #(
    parameter WIDTH  = 32,
    parameter STEP_W = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire [STEP_W-1:0] step,
    output reg  [ WIDTH-1:0] count
);

  localparam [WIDTH-1:0] FULL = {WIDTH{1'b1}};

  wire [WIDTH:0] sum = {1'b0, count} + {{(WIDTH + 1 - STEP_W) {1'b0}}, step};

  // Add the step and hold at the top. A clear restarts from the step of the
  // same clock, so that nothing counted in that clock is lost.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) count <= {WIDTH{1'b0}};
    else if (clear) count <= {{(WIDTH - STEP_W) {1'b0}}, step};
    else count <= sum[WIDTH] ? FULL : sum[WIDTH-1:0];
  end

endmodule
