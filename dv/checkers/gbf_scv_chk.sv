// Live view checker

// Properties are disabled by the asynchronous reset on purpose
/* verilator lint_off SYNCASYNCNET */

module gbf_scv_chk #(
    parameter int TWO_PLANES = 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] m_axis_tdata,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic         m_axis_tlast,
    input logic         m_axis_tuser,
    input logic         m_axis_tid,
    input logic         scv_busy,
    input logic         scv_fill_buf,
    input logic         scv_conv_buf,
    input logic         scv_issuing,
    input logic         cap_az_we,
    input logic         cap_el_we,
    input logic         cap_wr_buf,
    input logic         scv_rd_en,
    input logic         pix_valid,
    input logic [  6:0] scv_fifo_count,
    input logic         seq_vol_start,
    input logic [255:0] seq_group_valid,
    input logic [255:0] scv_grp_seen,
    input logic         cmp_vol_done,
    input logic [ 15:0] scv_chunk_hit,
    input logic         scv_chg_valid,
    input logic         scv_look_valid,
    input logic         scv_span_valid,
    input logic [ 15:0] scv_dropped
);

  localparam int LAST = 511;

  logic [8:0] col;
  logic [8:0] row;
  logic       plane;
  logic       xfer;

  assign xfer = m_axis_tvalid && m_axis_tready;

  // Position of the next pixel in the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col   <= 9'd0;
      row   <= 9'd0;
      plane <= 1'b0;
    end else if (xfer) begin
      if (col != 9'(LAST)) begin
        col <= col + 9'd1;
      end else begin
        col <= 9'd0;
        if (row != 9'(LAST)) begin
          row <= row + 9'd1;
        end else begin
          row   <= 9'd0;
          plane <= TWO_PLANES != 0 ? !plane : 1'b0;
        end
      end
    end
  end

  // Stream handshake
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid &&
      $stable(
      {m_axis_tdata, m_axis_tlast, m_axis_tuser, m_axis_tid}
  ))
  else $error("scv: stream beat changed before tready");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("scv: tvalid asserted during core reset");

  // Sideband positions
  a_tuser_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tuser == (col == 9'd0 && row == 9'd0))
  else $error("scv: tuser not on the first pixel of a plane");

  a_tlast_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (col == 9'(LAST)))
  else $error("scv: tlast not on the last pixel of a row");

  a_tid_plane :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tid == plane)
  else $error("scv: tid does not follow the plane order");

  // Buffer ownership
  a_buffers_apart :
  assert property (@(posedge clk) disable iff (!rst_n) scv_busy |-> scv_fill_buf != scv_conv_buf)
  else $error("scv: fill and conversion buffers are the same");

  a_no_write_into_conversion :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cap_az_we || cap_el_we) && scv_busy |-> cap_wr_buf != scv_conv_buf)
  else $error("scv: capture wrote the buffer being converted");

  a_read_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) scv_rd_en || scv_issuing |-> scv_busy)
  else $error("scv: plane read outside a conversion");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_valid |-> scv_fifo_count < 7'd64 || (m_axis_tvalid && m_axis_tready))
  else $error("scv: output FIFO overflow");

  a_stream_ends_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      !scv_busy |-> !m_axis_tvalid && col == 9'd0 && row == 9'd0 && !plane)
  else $error("scv: stream stopped away from a plane boundary");

  // Line valid bits against the header bits
  a_one_group_change :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_vol_start |-> $countones(
      seq_group_valid ^ scv_grp_seen
  ) <= 1)
  else $error("scv: several group valid bits changed in one clock");

  a_bits_settled_at_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_vol_done |-> seq_group_valid == scv_grp_seen && scv_chunk_hit == 16'd0 &&
      !scv_chg_valid && !scv_look_valid && !scv_span_valid)
  else $error("scv: header written before a group valid change reached the line bits");

  // A volume dropped because the converter was still busy
  cp_scv_drop_volume :
  cover property (@(posedge clk) disable iff (!rst_n) scv_dropped != $past(scv_dropped));

  // TREADY held low for as many clocks as a row has pixels, with a pixel waiting
  localparam int ROW_PIXELS = 512;

  int ready_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_low <= 0;
    else if (m_axis_tready) ready_low <= 0;
    else if (ready_low < ROW_PIXELS) ready_low <= ready_low + 1;
  end

  cp_scv_tready_low_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready && ready_low >= ROW_PIXELS);

endmodule
