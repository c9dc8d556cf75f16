// One fakeregfile macro

module gbf_ram_1r1w_macro #(
    parameter WIDTH = 64,
    parameter DEPTH = 128
) (
    input wire clk,
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,
    input wire rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  // Write whole rows
  wire [WIDTH-1:0] mask = {WIDTH{1'b1}};

  // Pick the macro of this shape
  generate
    if (WIDTH == 46 && DEPTH == 32) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk(clk),
          .ren_in(rd_en),
          .raddr_in(rd_addr),
          .rdata_out(rd_data),
          .wclk(clk),
          .wen_in(wr_en),
          .waddr_in(wr_addr),
          .wdata_in(wr_data),
          .wmask_in(mask)
      );
    end else if (WIDTH == 64 && DEPTH == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk(clk),
          .ren_in(rd_en),
          .raddr_in(rd_addr),
          .rdata_out(rd_data),
          .wclk(clk),
          .wen_in(wr_en),
          .waddr_in(wr_addr),
          .wdata_in(wr_data),
          .wmask_in(mask)
      );
    end else begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk(clk),
          .ren_in(rd_en),
          .raddr_in(rd_addr),
          .rdata_out(rd_data),
          .wclk(clk),
          .wen_in(wr_en),
          .waddr_in(wr_addr),
          .wdata_in(wr_data),
          .wmask_in(mask)
      );
    end
  endgenerate

endmodule
