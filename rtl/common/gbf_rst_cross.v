// Reset crossing synchronizer

module gbf_rst_cross (
    input  wire clk,
    input  wire arst_n,
    input  wire srst_n,
    output wire rst_n
);

  reg meta;
  reg stable;

  // Assert at once from arst_n, or on the second clock from srst_n
  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      meta   <= 1'b0;
      stable <= 1'b0;
    end else begin
      meta   <= srst_n;
      stable <= meta;
    end
  end

  assign rst_n = stable;

endmodule
