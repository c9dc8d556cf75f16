// Reset synchronizer

module gbf_rst_sync (
    input  wire clk,
    input  wire arst_n,
    output wire rst_n
);

  reg meta;
  reg stable;

  // Assert at once, release on the second clock
  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      meta   <= 1'b0;
      stable <= 1'b0;
    end else begin
      meta   <= 1'b1;
      stable <= meta;
    end
  end

  assign rst_n = stable;

endmodule
