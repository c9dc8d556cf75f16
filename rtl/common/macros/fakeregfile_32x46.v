// fakeregfile_32x46 simulation model

module fakeregfile_32x46 (
    input rclk,
    input ren_in,
    input [4:0] raddr_in,
    output reg [45:0] rdata_out,
    input wclk,
    input wen_in,
    input [4:0] waddr_in,
    input [45:0] wdata_in,
    input [45:0] wmask_in
);

  localparam WIDTH = 46;
  localparam DEPTH = 32;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  // Only WIDTH bits of the last random word are shown.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WIDTH+31:0] noise;
  /* verilator lint_on UNUSEDSIGNAL */
  integer chunk;

  // Write the bits selected by the mask
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  // Read with one clock of latency
  // A read of the row being written in the same clock is treated as
  // undefined, because the Liberty gives no read-during-write behaviour.
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) rdata_out <= mem[raddr_in];
    else rdata_out <= noise[WIDTH-1:0];
  end

  // Refresh the data shown when the output is undefined
  always @(posedge rclk) begin
    for (chunk = 0; chunk < WIDTH; chunk = chunk + 32) noise[chunk+:32] <= $random;
  end

endmodule
