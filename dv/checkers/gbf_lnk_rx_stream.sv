// Link receiver entry stream

module gbf_lnk_rx_stream (
    input  wire       lnk_clk,
    input  wire       lnk_rst_n,
    input  wire       attempt,
    input  wire       push,
    input  wire       first,
    input  wire       last,
    input  wire       has_data,
    input  wire       other,
    input  wire       in_frame,
    output reg        open,
    output reg        close_lost,
    output reg        first_lost,
    output reg  [4:0] lone_wait
);

  // Stream state as the FIFO sees it. A frame is open from its pushed first
  // entry to its pushed last entry, close_lost marks that its last entry found
  // no room, and first_lost marks a frame whose first entry carried data and
  // found no room.
  wire lost = attempt && !push;
  wire open_next = (push && first && !last) || (open && !(push && last));
  wire close_lost_next = (lost && last) || (close_lost && !(push && (first || last)));
  wire first_lost_next = (lost && first && has_data && !last) || (first_lost && !(attempt && last));

  always @(posedge lnk_clk or negedge lnk_rst_n) begin
    if (!lnk_rst_n) begin
      open <= 1'b0;
      close_lost <= 1'b0;
      first_lost <= 1'b0;
    end else begin
      open <= open_next;
      close_lost <= close_lost_next;
      first_lost <= first_lost_next;
    end
  end

  // Count the clocks from a control word of another type outside a frame, at
  // stage 2, to the first entry of the frame it opens, at stage 3. The count
  // is one bit wider than the receiver's lone age, so that it can pass the
  // largest wait by one.
  always @(posedge lnk_clk or negedge lnk_rst_n) begin
    if (!lnk_rst_n) lone_wait <= 5'd0;
    else if (other && !in_frame) lone_wait <= 5'd1;
    else if (attempt && first) lone_wait <= 5'd0;
    else if (lone_wait != 5'd0) lone_wait <= lone_wait + 5'd1;
  end

endmodule
