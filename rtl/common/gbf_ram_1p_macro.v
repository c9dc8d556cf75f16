// One fakeram7 macro

module gbf_ram_1p_macro #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input wire clk,
    input wire ce,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wr_data,
    output wire [WIDTH-1:0] rd_data
);

  // Pick the macro of this shape
  generate
    if (WIDTH == 21 && DEPTH == 64) begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wr_data),
          .rd_out(rd_data)
      );
    end else if (WIDTH == 25 && DEPTH == 64) begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wr_data),
          .rd_out(rd_data)
      );
    end else if (WIDTH == 28 && DEPTH == 64) begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wr_data),
          .rd_out(rd_data)
      );
    end else if (WIDTH == 256 && DEPTH == 64) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wr_data),
          .rd_out(rd_data)
      );
    end else if (WIDTH == 64 && DEPTH == 128) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wr_data),
          .rd_out(rd_data)
      );
    end else if (WIDTH == 32 && DEPTH == 256) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wr_data),
          .rd_out(rd_data)
      );
    end else if (WIDTH == 34 && DEPTH == 256) begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wr_data),
          .rd_out(rd_data)
      );
    end else if (WIDTH == 256 && DEPTH == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wr_data),
          .rd_out(rd_data)
      );
    end else begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wr_data),
          .rd_out(rd_data)
      );
    end
  endgenerate

endmodule
