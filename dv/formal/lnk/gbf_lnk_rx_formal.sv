// Link receiver entry harness
`include "gbf_build.vh"

module gbf_lnk_rx_formal #(
    parameter FULL_LOW = 0
) (
    input wire         lnk_clk,
    input wire         lnk_rst_n,
    input wire         lnk_valid,
    input wire         lnk_ctrl,
    input wire [111:0] lnk_data,
    input wire         lnk_data_full,
    input wire         lnk_hdr_full
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  wire lnk_data_push;
  wire lnk_hdr_push;
  wire has_data;
  wire first;
  wire last;
  wire malformed;
  wire length;

  // Unit under proof
  gbf_lnk_rx #(
      .PORT(0)
  ) u_rx (
      .lnk_clk             (lnk_clk),
      .lnk_rst_n           (lnk_rst_n),
      .lnk_valid           (lnk_valid),
      .lnk_ctrl            (lnk_ctrl),
      .lnk_data            (lnk_data),
      .lnk_data_full       (lnk_data_full),
      .lnk_hdr_full        (lnk_hdr_full),
      .lnk_data_push       (lnk_data_push),
      .lnk_hdr_push        (lnk_hdr_push),
      .lnk_out_data_s3     (),
      .lnk_out_has_data_s3 (has_data),
      .lnk_out_first_s3    (first),
      .lnk_out_last_s3     (last),
      .lnk_out_slot_s3     (),
      .lnk_out_evt_s3      (),
      .lnk_out_hdr_bad_s3  (),
      .lnk_out_malformed_s3(malformed),
      .lnk_out_length_s3   (length),
      .lnk_out_crc_s3      ()
  );

  // Reset in the first clock only
  reg started = 1'b0;

  always @(posedge lnk_clk) started <= 1'b1;

  always @(*) begin
    assume (lnk_rst_n == started);
  end

  // Hold both FIFOs open in the flow task
  always @(*) begin
    if (FULL_LOW) assume (!lnk_data_full && !lnk_hdr_full);
  end

  // Classify each word at the port and two clocks later at stage 2
  wire [3:0] word_type = lnk_data[GBF_HDR_TYPE_LSB+:4];
  wire in_header = lnk_valid && lnk_ctrl && word_type == GBF_WT_HEADER;
  wire in_trailer = lnk_valid && lnk_ctrl && word_type == GBF_WT_TRAILER;
  wire in_other = lnk_valid && lnk_ctrl && !in_header && !in_trailer;
  wire in_payload = lnk_valid && !lnk_ctrl;

  wire header = u_rx.lnk_header_s2;
  wire trailer = u_rx.lnk_trailer_s2;
  wire other = u_rx.lnk_other_s2;
  wire payload = u_rx.lnk_payload_s2;

  reg [3:0] class_d1;
  reg [3:0] class_d2;
  reg [1:0] age = 2'd0;

  always @(posedge lnk_clk) begin
    class_d1 <= {in_header, in_trailer, in_other, in_payload};
    class_d2 <= class_d1;
    if (age != 2'd2) age <= age + 2'd1;
  end

  always @(*) begin
    if (age == 2'd2) assert ({header, trailer, other, payload} == class_d2);
  end

  // Follow the frame rule of the specification on the words at stage 2
  reg in_frame;

  always @(posedge lnk_clk) begin
    if (!lnk_rst_n) in_frame <= 1'b0;
    else if (header) in_frame <= 1'b1;
    else if (trailer) in_frame <= 1'b0;
    else if (other) in_frame <= !in_frame;
  end

  always @(*) begin
    if (lnk_rst_n) assert (u_rx.lnk_in_frame == in_frame);
  end

  // Entry at stage 3, whether pushed or not
  wire attempt = u_rx.lnk_push_s3;
  wire no_room = lnk_data_full || (first && lnk_hdr_full);
  wire lost = attempt && !lnk_data_push;

  // FIFO handshake, header beside every first entry
  always @(*) begin
    if (lnk_rst_n) begin
      assert (lnk_data_push == (attempt && !no_room));
      assert (lnk_hdr_push == (lnk_data_push && first));
      if (!attempt) assert (!has_data && !first && !last);
    end
  end

  // One entry source per clock
  wire [3:0] sources = {
    u_rx.lnk_push_word, u_rx.lnk_close, u_rx.lnk_push_stray, u_rx.lnk_push_first
  };

  always @(*) begin
    if (lnk_rst_n) assert ((sources & (sources - 4'd1)) == 4'd0);
  end

  // Stream state as the FIFO sees it, and the next state for the lemmas
  wire       open;
  wire       close_lost;
  wire       first_lost;
  wire [4:0] lone_wait;

  gbf_lnk_rx_stream u_stream (
      .lnk_clk   (lnk_clk),
      .lnk_rst_n (lnk_rst_n),
      .attempt   (attempt),
      .push      (lnk_data_push),
      .first     (first),
      .last      (last),
      .has_data  (has_data),
      .other     (other),
      .in_frame  (in_frame),
      .open      (open),
      .close_lost(close_lost),
      .first_lost(first_lost),
      .lone_wait (lone_wait)
  );

  wire open_now = u_stream.open_next;
  wire close_lost_now = u_stream.close_lost_next;
  wire first_lost_now = u_stream.first_lost_next;

  // Take the lone-entry wait from the receiver, so that the proof follows its value
  wire [4:0] lone_due = u_rx.LONE_WAIT + 5'd1;

  // Well-formed stream, apart from the two losses above
  wire settled = !open || close_lost;
  wire framed = open && !close_lost;

  always @(*) begin
    if (lnk_rst_n && attempt) begin
      if (first) assert (settled && !first_lost);
      if (last && !first) assert (framed || first_lost);
      if (has_data && !first && !last) assert (framed || first_lost);
      if (!has_data && !first && !last) assert (settled && !first_lost);
      if (last && first_lost) assert (malformed || length);
    end
  end

  // Lemmas relating the stream state after this clock's entry to the frame state
  wire first_now = u_rx.lnk_first_now;

  always @(*) begin
    if (lnk_rst_n) begin
      if (!in_frame || first_now) begin
        assert (!first_lost_now);
        assert (!open_now || close_lost_now);
      end else begin
        assert ((open_now && !close_lost_now && !first_lost_now) ||
                (first_lost_now && (!open_now || close_lost_now)));
      end
      if (first_lost_now) assert (in_frame && u_rx.lnk_damaged_now);
      if (u_rx.lnk_lone_age != 4'd0)
        assert (in_frame && u_rx.lnk_first_pending && u_rx.lnk_frame_bad &&
                u_rx.lnk_lone_age < lone_due);
      if (attempt && first && !has_data && !last) assert (in_frame && !u_rx.lnk_first_pending);
      if (attempt && has_data && !last) assert (in_frame && !u_rx.lnk_first_pending);
      if (attempt && last && in_frame) assert (u_rx.lnk_first_pending && !u_rx.lnk_held_valid);
      if (attempt && !has_data && !first && !last) assert (!in_frame);
    end
  end

  // First entry of a frame opened by a control word of another type, at
  // stage 3 at most LONE_WAIT + 1 clocks after the word is at stage 2
  always @(*) begin
    if (lnk_rst_n) begin
      assert (lone_wait <= lone_due);
      if (lone_wait == lone_due) assert (attempt && first);
      if (lone_wait != 5'd0 && lone_wait < lone_due && !(attempt && first))
        assert (in_frame && u_rx.lnk_first_pending && u_rx.lnk_lone_age == lone_wait);
    end
  end

  // Entries of a run of control words of another type. The balance adds one
  // for each slot of the run with an entry and takes one for each without.
  reg               run_d1;
  reg               run_d2;
  reg signed  [2:0] balance;
  wire signed [2:0] step = lnk_data_push ? 3'sd1 : -3'sd1;
  wire signed [2:0] balance_now = (run_d2 ? balance : 3'sd0) + step;

  always @(posedge lnk_clk) begin
    if (!lnk_rst_n) begin
      run_d1  <= 1'b0;
      run_d2  <= 1'b0;
      balance <= 3'sd0;
    end else begin
      run_d1  <= other;
      run_d2  <= run_d1;
      balance <= run_d1 ? balance_now : 3'sd0;
    end
  end

  always @(*) begin
    if (FULL_LOW && lnk_rst_n && run_d1) begin
      assert (balance_now <= 3'sd1);
      assert (balance_now >= -3'sd1);
      assert (attempt == !in_frame);
      if (balance_now == 3'sd1) assert (lnk_data_push);
      if (balance_now == -3'sd1) assert (!lnk_data_push);
    end
  end

  // Reach a lone first entry that finds no room and its first flag sent again,
  // both losses of the stream rule, a lone first entry on time and a run at
  // its bound
  reg lone_lost;
  reg lone_waited;

  always @(posedge lnk_clk) begin
    if (!lnk_rst_n) begin
      lone_lost   <= 1'b0;
      lone_waited <= 1'b0;
    end else if (lost && first && !has_data && !last) begin
      lone_lost   <= 1'b1;
      lone_waited <= 1'b0;
    end else if (attempt && (first || last)) begin
      lone_lost   <= 1'b0;
      lone_waited <= 1'b0;
    end else if (lone_lost) begin
      lone_waited <= 1'b1;
    end
  end

  always @(*) begin
    if (lnk_rst_n) begin
      cover (lone_lost && lnk_data_push && first && has_data && !last && !lone_waited);
      cover (lone_lost && lnk_data_push && first && has_data && !last && lone_waited);
      cover (lone_lost && lnk_data_push && first && last);
      cover (lnk_data_push && first && open && close_lost);
      cover (lnk_data_push && last && !first && !open);
      cover (lnk_data_push && last && !first && first_lost && open);
      cover (lone_wait == lone_due && lnk_data_push && first && !has_data);
      cover (run_d1 && run_d2 && balance == 3'sd0 && balance_now == 3'sd1);
    end
  end

endmodule
