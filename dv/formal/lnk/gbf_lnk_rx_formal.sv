// Link receiver entry harness
`include "gbf_build.vh"

module gbf_lnk_rx_formal #(
    parameter FULL_LOW   = 0,
    parameter FULL_FRAME = 0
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

  // Entry at stage 3 and the close kept for a retry
  wire attempt = u_rx.lnk_push_s3;
  wire entry_data = u_rx.lnk_entry_has_data_s3;
  wire entry_first = u_rx.lnk_entry_first_s3;
  wire entry_last = u_rx.lnk_entry_last_s3;
  wire entry_marker = !entry_data && !entry_first && !entry_last;
  wire entry_judged = u_rx.lnk_entry_malformed_s3 || u_rx.lnk_entry_length_s3;
  wire retry = u_rx.lnk_retry;
  wire retry_first = u_rx.lnk_retry_first;
  wire retry_judged = u_rx.lnk_retry_malformed || u_rx.lnk_retry_length;
  wire no_room = lnk_data_full || (first && lnk_hdr_full);
  wire entry_pushed = attempt && !retry && lnk_data_push;
  wire refused = attempt && !entry_pushed;

  // FIFO handshake, header beside every first entry
  always @(*) begin
    if (lnk_rst_n) begin
      assert (lnk_data_push == ((attempt || retry) && !no_room));
      assert (lnk_hdr_push == (lnk_data_push && first));
      if (retry) begin
        assert (last && !has_data);
      end else if (!attempt) begin
        assert (!has_data && !first && !last);
      end
    end
  end

  // One entry source per clock
  wire [3:0] sources = {
    u_rx.lnk_push_word, u_rx.lnk_close, u_rx.lnk_push_stray, u_rx.lnk_push_first
  };

  always @(*) begin
    if (lnk_rst_n) assert ((sources & (sources - 4'd1)) == 4'd0);
  end

  // Stream state as the FIFO sees it
  wire       open;
  wire [7:0] words;
  wire [4:0] lone_wait;

  gbf_lnk_rx_stream u_stream (
      .lnk_clk      (lnk_clk),
      .lnk_rst_n    (lnk_rst_n),
      .push         (lnk_data_push),
      .first        (first),
      .last         (last),
      .has_data     (has_data),
      .entry_attempt(attempt),
      .entry_first  (entry_first),
      .other        (other),
      .in_frame     (in_frame),
      .open         (open),
      .words        (words),
      .lone_wait    (lone_wait)
  );

  wire [7:0] frame_words = GBF_FRAME_WORDS[7:0];
  wire [7:0] words_closed = (first ? 8'd0 : words) + {7'd0, has_data};

  // Take the lone-entry wait from the receiver, so that the proof follows its value
  wire [4:0] lone_due = u_rx.LONE_WAIT + 5'd1;

  // Stream rule on every pushed entry
  always @(*) begin
    if (lnk_rst_n && lnk_data_push) begin
      if (first) assert (!open);
      if (!first && (last || has_data)) assert (open);
      if (!first && !last && !has_data) assert (!open);
      if (last && !malformed && !length) assert (words_closed == frame_words);
    end
  end

  // Lemmas relating the stream state to the retry register, the entry at
  // stage 3 and the frame state
  wire [7:0] count = u_rx.lnk_count;
  wire first_pending = u_rx.lnk_first_pending;
  wire held = u_rx.lnk_held_valid;
  wire damaged = u_rx.lnk_damaged;
  wire [7:0] held_word = {7'd0, held};
  wire [7:0] entry_word = {7'd0, attempt && entry_data && !entry_last};

  always @(*) begin
    if (lnk_rst_n) begin
      if (retry) begin
        assert (open == !retry_first);
        assert (retry_judged);
        if (attempt) assert (entry_first || entry_marker);
        if (in_frame && !(attempt && entry_first && !entry_last)) assert (first_pending);
      end else if (attempt && !entry_marker) begin
        assert (open == !entry_first);
      end else if (attempt) begin
        assert (!open);
      end else begin
        assert (open == (in_frame && !first_pending));
      end

      if (attempt && entry_last) begin
        if (in_frame) assert (first_pending && !held && count == 8'd0);
        if (!entry_data) assert (entry_judged);
        if (!entry_first && !entry_judged)
          assert (!retry && words + {7'd0, entry_data} == frame_words);
      end
      if (attempt && !entry_last && !entry_marker) assert (in_frame && !first_pending);
      if (attempt && entry_marker) assert (!in_frame);
      if (attempt && entry_first && !entry_last && !damaged)
        assert (count == {7'd0, entry_data} + held_word);

      if (in_frame) assert (held == (count != 8'd0) && count <= frame_words);
      if (in_frame && first_pending && !damaged) assert (count == held_word);
      if (!retry && in_frame && !first_pending && !damaged && !(attempt && entry_first))
        assert (words + entry_word + held_word == count);

      if (u_rx.lnk_lone_age != 4'd0)
        assert (in_frame && first_pending && u_rx.lnk_lone_age < lone_due);
      if (FULL_LOW) assert (!retry);
    end
  end

  // First entry of a frame opened by a control word of another type, at
  // stage 3 at most LONE_WAIT + 1 clocks after the word is at stage 2, and
  // pushed then when the FIFOs have room
  always @(*) begin
    if (lnk_rst_n) begin
      assert (lone_wait <= lone_due);
      if (lone_wait == lone_due) assert (attempt && entry_first);
      if (FULL_LOW && lone_wait == lone_due) assert (lnk_data_push && first);
      if (lone_wait != 5'd0 && lone_wait < lone_due && !(attempt && entry_first))
        assert (in_frame && first_pending && u_rx.lnk_lone_age == lone_wait);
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

  // Follow a refused lone first entry, a refused first entry with data, and
  // the wait of a retry
  reg lone_lost;
  reg lone_waited;
  reg open_lost;
  reg [1:0] retry_wait;

  always @(posedge lnk_clk) begin
    if (!lnk_rst_n) begin
      lone_lost   <= 1'b0;
      lone_waited <= 1'b0;
    end else if (refused && entry_first && !entry_data && !entry_last) begin
      lone_lost   <= 1'b1;
      lone_waited <= 1'b0;
    end else if (attempt && (entry_first || entry_last)) begin
      lone_lost   <= 1'b0;
      lone_waited <= 1'b0;
    end else if (lone_lost) begin
      lone_waited <= 1'b1;
    end
  end

  always @(posedge lnk_clk) begin
    if (!lnk_rst_n) open_lost <= 1'b0;
    else if (refused && entry_first && entry_data && !entry_last) open_lost <= 1'b1;
    else if (attempt) open_lost <= 1'b0;
  end

  always @(posedge lnk_clk) begin
    if (!lnk_rst_n || !retry || lnk_data_push) retry_wait <= 2'd0;
    else if (retry_wait != 2'd3) retry_wait <= retry_wait + 2'd1;
  end

  // Reach a close judged good, in a task of its own because it takes a
  // whole frame of payload words
  always @(*) begin
    if (FULL_FRAME && lnk_rst_n)
      cover (lnk_data_push && last && !malformed && !length && words_closed == frame_words);
  end

  // Reach the retry and first-flag cases, a lone first entry on time and a
  // run at its bound
  always @(*) begin
    if (!FULL_FRAME && lnk_rst_n) begin
      cover (lone_lost && entry_pushed && entry_first && entry_data && !entry_last && !lone_waited);
      cover (lone_lost && entry_pushed && entry_first && entry_data && !entry_last && lone_waited);
      cover (lone_lost && entry_pushed && entry_first && entry_last);
      cover (open_lost && entry_pushed && entry_first && entry_data && !entry_last);
      cover (open_lost && entry_pushed && entry_first && entry_last);
      cover (retry && lnk_data_push && retry_wait == 2'd0);
      cover (retry && lnk_data_push && retry_wait >= 2'd2);
      cover (retry && lnk_data_push && attempt && entry_last);
      cover (retry && !lnk_data_push && attempt && entry_last);
      cover (lone_wait == lone_due && lnk_data_push && first && !has_data);
      cover (run_d1 && run_d2 && balance == 3'sd0 && balance_now == 3'sd1);
    end
  end

endmodule
