// fakeram7_64x28 simulation model

module fakeram7_64x28 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [27:0] wd_in,
    output reg [27:0] rd_out
);

  localparam WIDTH = 28;
  localparam DEPTH = 64;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  // Only WIDTH bits of the last random word are shown.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WIDTH+31:0] noise;
  /* verilator lint_on UNUSEDSIGNAL */
  integer chunk;

  // Write, or read with one clock of latency
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : noise[WIDTH-1:0];
  end

  // Refresh the data shown when the output is undefined
  always @(posedge clk) begin
    for (chunk = 0; chunk < WIDTH; chunk = chunk + 32) noise[chunk+:32] <= $random;
  end

endmodule
