// Link receiver entry stream

module gbf_lnk_rx_stream (
    input  wire       lnk_clk,
    input  wire       lnk_rst_n,
    input  wire       push,
    input  wire       first,
    input  wire       last,
    input  wire       has_data,
    input  wire       entry_attempt,
    input  wire       entry_first,
    input  wire       other,
    input  wire       in_frame,
    output reg        open,
    output reg  [7:0] words,
    output reg  [4:0] lone_wait
);

  // Stream state as the FIFO sees it. A frame is open from its pushed first
  // entry to its pushed last entry, and words counts its pushed payload words.
  wire open_next = (push && first && !last) || (open && !(push && last));
  wire [7:0] words_base = (push && first) ? 8'd0 : words;
  wire [7:0] words_next = words_base + {7'd0, push && has_data && words_base != 8'hFF};

  always @(posedge lnk_clk or negedge lnk_rst_n) begin
    if (!lnk_rst_n) begin
      open  <= 1'b0;
      words <= 8'd0;
    end else begin
      open  <= open_next;
      words <= words_next;
    end
  end

  // Count the clocks from a control word of another type outside a frame, at
  // stage 2, to the first entry of the frame it opens, at stage 3, whether
  // the entry goes to the FIFO or waits. The count is one bit wider than the
  // receiver's lone age, so that it can pass the largest wait by one.
  always @(posedge lnk_clk or negedge lnk_rst_n) begin
    if (!lnk_rst_n) lone_wait <= 5'd0;
    else if (other && !in_frame) lone_wait <= 5'd1;
    else if (entry_attempt && entry_first) lone_wait <= 5'd0;
    else if (lone_wait != 5'd0) lone_wait <= lone_wait + 5'd1;
  end

endmodule
