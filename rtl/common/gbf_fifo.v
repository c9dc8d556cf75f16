// Synchronous FIFO

module gbf_fifo #(
    parameter WIDTH  = 8,
    parameter ADDR_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    output wire [WIDTH-1:0] rd_data,
    output reg  [ ADDR_W:0] level
);

  localparam DEPTH = 1 << ADDR_W;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr;
  reg [ADDR_W-1:0] rd_ptr;

  // Store entries
  always @(posedge clk) begin
    if (wr_en) mem[wr_ptr] <= wr_data;
  end

  // Move the pointers and the level. The writer and the reader must respect
  // the level, because a write when full or a read when empty is not refused.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {ADDR_W{1'b0}};
      rd_ptr <= {ADDR_W{1'b0}};
      level  <= {(ADDR_W + 1) {1'b0}};
    end else if (clear) begin
      wr_ptr <= {ADDR_W{1'b0}};
      rd_ptr <= {ADDR_W{1'b0}};
      level  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (wr_en) wr_ptr <= wr_ptr + 1'b1;
      if (rd_en) rd_ptr <= rd_ptr + 1'b1;
      if (wr_en && !rd_en) level <= level + 1'b1;
      else if (!wr_en && rd_en) level <= level - 1'b1;
    end
  end

  assign rd_data = mem[rd_ptr];

endmodule
