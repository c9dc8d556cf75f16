// Asynchronous FIFO

module gbf_afifo #(
    parameter WIDTH  = 8,
    parameter ADDR_W = 4
) (
    input wire wr_clk,
    input wire wr_rst_n,
    input wire wr_en,
    input wire [WIDTH-1:0] wr_data,
    output wire wr_full,
    output wire [ADDR_W:0] wr_level,
    input wire rd_clk,
    input wire rd_rst_n,
    input wire rd_en,
    output wire [WIDTH-1:0] rd_data,
    output wire rd_empty,
    output wire [ADDR_W:0] rd_level
);

  localparam DEPTH = 1 << ADDR_W;
  localparam PTR_W = ADDR_W + 1;

  wire rd_local_rst_n;
  wire wr_local_rst_n;
  wire wr_port_rst_n;
  wire wr_seen_rst_n;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] wr_gray;
  reg [PTR_W-1:0] wr_level_q;
  wire [PTR_W-1:0] rd_gray_wr;
  wire [PTR_W-1:0] rd_ptr_wr = gray_to_binary(rd_gray_wr);
  wire wr_push = wr_en && !wr_full;
  wire [PTR_W-1:0] wr_ptr_next = wr_ptr + {{ADDR_W{1'b0}}, wr_push};
  wire [PTR_W-1:0] wr_level_next = wr_ptr_next - rd_ptr_wr;

  reg [PTR_W-1:0] rd_ptr;
  reg [PTR_W-1:0] rd_gray;
  reg [PTR_W-1:0] rd_level_q;
  wire [PTR_W-1:0] wr_gray_rd;
  wire [PTR_W-1:0] wr_ptr_rd = gray_to_binary(wr_gray_rd);
  wire rd_pop = rd_en && !rd_empty;
  wire [PTR_W-1:0] rd_ptr_next = rd_ptr + {{ADDR_W{1'b0}}, rd_pop};
  wire [PTR_W-1:0] rd_level_next = wr_ptr_rd - rd_ptr_next;

  function [PTR_W-1:0] gray_to_binary;
    input [PTR_W-1:0] gray;
    integer index;
    begin
      gray_to_binary[PTR_W-1] = gray[PTR_W-1];
      for (index = PTR_W - 2; index >= 0; index = index - 1) begin
        gray_to_binary[index] = gray_to_binary[index+1] ^ gray[index];
      end
    end
  endfunction

  // Read side reset
  // The write-side reset enters on rd_clk edges, so rd_empty, rd_data and the
  // levels only change on an edge of rd_clk. After any reset the read side
  // stays in reset until it has seen the write side in reset, because the
  // write pointer clears only then, and lnk_clk may have been stopped.
  gbf_rst_cross u_rd_rst_sync (
      .clk   (rd_clk),
      .arst_n(rd_rst_n),
      .srst_n(wr_rst_n && (rd_local_rst_n || !wr_seen_rst_n)),
      .rst_n (rd_local_rst_n)
  );

  gbf_rst_cross u_wr_seen_sync (
      .clk   (rd_clk),
      .arst_n(1'b1),
      .srst_n(wr_local_rst_n),
      .rst_n (wr_seen_rst_n)
  );

  // Write side resets
  // The pointers follow the read side on wr_clk edges and leave reset after
  // it, so no word is written while the read side ignores the write pointer.
  // wr_rst_n closes the port at once but leaves the pointers to the read
  // side, so the write pointer never jumps while the read side is live. The
  // port opens with the pointers, never before them.
  gbf_rst_cross u_wr_rst_sync (
      .clk   (wr_clk),
      .arst_n(1'b1),
      .srst_n(rd_local_rst_n),
      .rst_n (wr_local_rst_n)
  );

  gbf_rst_cross u_wr_port_sync (
      .clk   (wr_clk),
      .arst_n(wr_rst_n),
      .srst_n(rd_local_rst_n),
      .rst_n (wr_port_rst_n)
  );

  // Write side
  always @(posedge wr_clk) begin
    if (wr_push) mem[wr_ptr[ADDR_W-1:0]] <= wr_data;
  end

  always @(posedge wr_clk or negedge wr_local_rst_n) begin
    if (!wr_local_rst_n) begin
      wr_ptr     <= {PTR_W{1'b0}};
      wr_gray    <= {PTR_W{1'b0}};
      wr_level_q <= {PTR_W{1'b0}};
    end else begin
      wr_ptr     <= wr_ptr_next;
      wr_gray    <= wr_ptr_next ^ (wr_ptr_next >> 1);
      wr_level_q <= wr_level_next;
    end
  end

  gbf_sync2 #(
      .WIDTH(PTR_W),
      .RESET_VALUE(0)
  ) u_rd_gray_sync (
      .clk(wr_clk),
      .rst_n(wr_local_rst_n),
      .d(rd_gray),
      .q(rd_gray_wr)
  );

  assign wr_full  = wr_level_q[ADDR_W] || !wr_local_rst_n || !wr_port_rst_n;
  assign wr_level = wr_level_q;

  // Read side
  always @(posedge rd_clk or negedge rd_local_rst_n) begin
    if (!rd_local_rst_n) begin
      rd_ptr     <= {PTR_W{1'b0}};
      rd_gray    <= {PTR_W{1'b0}};
      rd_level_q <= {PTR_W{1'b0}};
    end else begin
      rd_ptr     <= rd_ptr_next;
      rd_gray    <= rd_ptr_next ^ (rd_ptr_next >> 1);
      rd_level_q <= rd_level_next;
    end
  end

  gbf_sync2 #(
      .WIDTH(PTR_W),
      .RESET_VALUE(0)
  ) u_wr_gray_sync (
      .clk(rd_clk),
      .rst_n(rd_local_rst_n),
      .d(wr_gray),
      .q(wr_gray_rd)
  );

  assign rd_data  = mem[rd_ptr[ADDR_W-1:0]];
  assign rd_empty = (rd_level_q == {PTR_W{1'b0}}) || !rd_local_rst_n;
  assign rd_level = rd_level_q;

endmodule
