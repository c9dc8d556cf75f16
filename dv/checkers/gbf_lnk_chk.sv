// Link receiver checker
`include "gbf_build.vh"

module gbf_lnk_chk (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     lnk_clk,
    input wire                     lnk_rst_n,
    input wire [   `GBF_PORTS-1:0] lnk_valid,
    input wire                     seq_evt_start,
    input wire                     seq_evt_active,
    // SAMPLES is a multiple of 16, so its low bits are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [             13:0] cfg_samples,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [   `GBF_PORTS-1:0] lnk_wr_valid,
    input wire [   `GBF_PORTS-1:0] lnk_wr_first,
    input wire [`GBF_PORTS*14-1:0] lnk_wr_index,
    input wire [ `GBF_PORTS*3-1:0] lnk_wr_group,
    input wire [   `GBF_PORTS-1:0] lnk_slot_valid,
    input wire [   `GBF_PORTS-1:0] lnk_slot_erase,
    input wire [ `GBF_PORTS*9-1:0] lnk_slot_index,
    input wire                     lnk_lost,
    input wire                     lnk_rec_valid,
    input wire                     lnk_rec_ready,
    input wire [             43:0] lnk_rec_data,
    input wire [     `GBF_PORTS:0] rec_waiting,
    input wire [     `GBF_PORTS:0] rec_take,
    input wire                     rec_load
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"

  localparam integer P = GBF_PORTS;
  localparam [5:0] FIFO_DEPTH = 6'd32;
  localparam [3:0] VQ_DEPTH = 4'd8;

  // The checker samples the asynchronous resets only to disable its
  // properties, which is not a second flop on the reset nets.
  /* verilator lint_off SYNCASYNCNET */

  // Mark the first clock out of reset, before the registered copies are valid
  reg       running;
  reg [9:0] slots;
  reg [1:0] lost_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      slots <= 10'd0;
      lost_count <= 2'd0;
    end else begin
      running <= 1'b1;
      if (seq_evt_start) begin
        slots <= cfg_samples[13:4];
        lost_count <= 2'd0;
      end else if (lnk_lost && lost_count != 2'd3) begin
        lost_count <= lost_count + 2'd1;
      end
    end
  end

  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port_chk
      wire [ 13:0] index = lnk_wr_index[p*14+:14];
      wire [  2:0] group = lnk_wr_group[p*3+:3];
      wire [  9:0] wr_slot = {1'b0, index[12:4]};
      wire [  8:0] slot_index = lnk_slot_index[p*9+:9];
      wire [  9:0] expected = g_port[p].u_port.lnk_expected;
      wire [  3:0] vq_used = g_port[p].u_port.lnk_vq_level;

      // Slot events seen, and the words of the frame being written
      reg  [  9:0] next_slot;
      reg  [  9:0] write_slot;
      reg  [  7:0] write_count;
      reg  [  6:0] write_word;
      reg  [511:0] complete;
      reg  [  9:0] expected_q;

      always @(posedge clk) expected_q <= expected;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          next_slot <= 10'd0;
          write_slot <= 10'h3FF;
          write_count <= 8'd0;
          write_word <= 7'd0;
          complete <= 512'd0;
        end else begin
          if (seq_evt_start) next_slot <= 10'd0;
          else if (lnk_slot_valid[p]) next_slot <= next_slot + 10'd1;

          if (seq_evt_start) begin
            write_slot <= 10'h3FF;
            write_count <= 8'd0;
            complete <= 512'd0;
          end else if (lnk_wr_valid[p]) begin
            write_slot  <= wr_slot;
            write_word  <= {index[3:0], group};
            write_count <= lnk_wr_first[p] ? 8'd1 : write_count + 8'd1;
            if (!lnk_wr_first[p] && write_count == 8'd127) complete[wr_slot[8:0]] <= 1'b1;
          end
        end
      end

      // Expected-slot rule
      a_write_expected :
      assert property (@(posedge clk) disable iff (!rst_n)
          running && lnk_wr_valid[p] |-> wr_slot == expected_q)
      else
        $error(
            "gbf_lnk: port %0d wrote slot %0d while slot %0d was expected", p, wr_slot, expected_q
        );

      a_write_undecided :
      assert property (@(posedge clk) disable iff (!rst_n)
          lnk_wr_valid[p] |-> wr_slot >= next_slot && wr_slot < slots)
      else $error("gbf_lnk: port %0d wrote slot %0d after its slot event", p, wr_slot);

      // Nothing reaches the window after the last window read
      a_write_reading :
      assert property (@(posedge clk) disable iff (!rst_n) running && lnk_wr_valid[p] |-> $past(
          seq_evt_active
      ))
      else $error("gbf_lnk: port %0d wrote after the last window read", p);

      a_slot_reading :
      assert property (@(posedge clk) disable iff (!rst_n) running && lnk_slot_valid[p] |-> $past(
          seq_evt_active
      ))
      else $error("gbf_lnk: port %0d slot event after the last window read", p);

      // Words of a frame in order
      a_write_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          lnk_wr_valid[p] && lnk_wr_first[p] |-> index[3:0] == 4'd0 && group == 3'd0)
      else $error("gbf_lnk: port %0d first word at index %0d group %0d", p, index, group);

      a_write_next :
      assert property (@(posedge clk) disable iff (!rst_n)
          lnk_wr_valid[p] && !lnk_wr_first[p] |->
          wr_slot == write_slot && {index[3:0], group} == write_word + 7'd1 &&
          write_count != 8'd0)
      else $error("gbf_lnk: port %0d word out of order at index %0d group %0d", p, index, group);

      // Slot events in order, each slot once
      a_slot_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          lnk_slot_valid[p] |-> {1'b0, slot_index} == next_slot && next_slot < slots)
      else
        $error(
            "gbf_lnk: port %0d slot event %0d, expected %0d of %0d", p, slot_index, next_slot, slots
        );

      a_slot_decided :
      assert property (@(posedge clk) disable iff (!rst_n)
          lnk_slot_valid[p] |-> {1'b0, slot_index} < expected)
      else $error("gbf_lnk: port %0d slot event %0d ahead of the expected slot", p, slot_index);

      // A verified slot holds exactly one frame of words
      a_verify_complete :
      assert property (@(posedge clk) disable iff (!rst_n)
          lnk_slot_valid[p] && !lnk_slot_erase[p] |-> complete[slot_index])
      else $error("gbf_lnk: port %0d verified slot %0d without its 128 words", p, slot_index);

      // Verified-slot queue within its depth
      a_verify_queue :
      assert property (@(posedge clk) disable iff (!rst_n) vq_used <= VQ_DEPTH)
      else $error("gbf_lnk: port %0d verified-slot queue overflow", p);

      // FIFOs never written while full, and a header with every first entry
      a_fifo_push :
      assert property (@(posedge lnk_clk) disable iff (!lnk_rst_n || !rst_n)
          g_port[p].lnk_data_push |-> !g_port[p].lnk_data_full)
      else $error("gbf_lnk: port %0d payload FIFO written while full", p);

      a_hdr_push :
      assert property (@(posedge lnk_clk) disable iff (!lnk_rst_n || !rst_n)
          g_port[p].lnk_hdr_push |-> !g_port[p].lnk_hdr_full && g_port[p].lnk_data_push &&
          g_port[p].lnk_data_in[GBF_LNK_W+1])
      else $error("gbf_lnk: port %0d header written without its first entry", p);

      a_hdr_pop :
      assert property (@(posedge clk) disable iff (!lnk_rst_n || !rst_n)
          g_port[p].lnk_data_pop && g_port[p].lnk_data_out[GBF_LNK_W+1] |->
          g_port[p].lnk_hdr_pop && !g_port[p].lnk_hdr_empty)
      else $error("gbf_lnk: port %0d first entry read without its header", p);

      // Receiver entry stream, as the FIFO sees it
      wire rx_rst_n = g_port[p].u_rx.lnk_rst_n;
      wire rx_attempt = g_port[p].u_rx.lnk_push_s3;
      wire rx_entry_first = g_port[p].u_rx.lnk_entry_first_s3;
      wire rx_push = g_port[p].lnk_data_push;
      wire rx_first = g_port[p].u_rx.lnk_out_first_s3;
      wire rx_last = g_port[p].u_rx.lnk_out_last_s3;
      wire rx_data = g_port[p].u_rx.lnk_out_has_data_s3;
      wire rx_judged = g_port[p].u_rx.lnk_out_malformed_s3 || g_port[p].u_rx.lnk_out_length_s3;
      wire rx_other = g_port[p].u_rx.lnk_other_s2;
      wire rx_next = g_port[p].u_rx.lnk_push_next;
      wire [3:0] rx_sources = {
        g_port[p].u_rx.lnk_push_word,
        g_port[p].u_rx.lnk_close,
        g_port[p].u_rx.lnk_push_stray,
        g_port[p].u_rx.lnk_push_first
      };
      wire rx_open;
      wire [7:0] rx_words;
      wire [4:0] rx_lone_wait;
      wire [4:0] rx_lone_due = g_port[p].u_rx.LONE_WAIT + 5'd1;
      wire [7:0] rx_words_closed = (rx_first ? 8'd0 : rx_words) + {7'd0, rx_data};

      gbf_lnk_rx_stream u_stream (
          .lnk_clk      (lnk_clk),
          .lnk_rst_n    (rx_rst_n),
          .push         (rx_push),
          .first        (rx_first),
          .last         (rx_last),
          .has_data     (rx_data),
          .entry_attempt(rx_attempt),
          .entry_first  (rx_entry_first),
          .other        (rx_other),
          .in_frame     (g_port[p].u_rx.lnk_in_frame),
          .open         (rx_open),
          .words        (rx_words),
          .lone_wait    (rx_lone_wait)
      );

      a_rx_first_closed :
      assert property (@(posedge lnk_clk) disable iff (!rx_rst_n) rx_push && rx_first |-> !rx_open)
      else $error("gbf_lnk: port %0d first entry while a frame is open", p);

      a_rx_last_open :
      assert property (@(posedge lnk_clk) disable iff (!rx_rst_n)
          rx_push && !rx_first && (rx_last || rx_data) |-> rx_open)
      else $error("gbf_lnk: port %0d frame entry without its first entry", p);

      a_rx_marker_outside :
      assert property (@(posedge lnk_clk) disable iff (!rx_rst_n)
          rx_push && !rx_first && !rx_last && !rx_data |-> !rx_open)
      else $error("gbf_lnk: port %0d stray-word marker inside a frame", p);

      a_rx_lost_verdict :
      assert property (@(posedge lnk_clk) disable iff (!rx_rst_n)
          rx_push && rx_last && !rx_judged |-> rx_words_closed == 8'(GBF_FRAME_WORDS))
      else
        $error(
            "gbf_lnk: port %0d frame of %0d payload entries closed with the right length",
            p,
            rx_words_closed
        );

      a_rx_header_beside :
      assert property (@(posedge lnk_clk) disable iff (!rx_rst_n)
          rx_push && rx_first |-> g_port[p].lnk_hdr_push)
      else $error("gbf_lnk: port %0d first entry written without its header", p);

      a_rx_one_source :
      assert property (@(posedge lnk_clk) disable iff (!rx_rst_n) $onehot0(rx_sources))
      else $error("gbf_lnk: port %0d two entries in one clock", p);

      // First entry of a lone frame at stage 3 within LONE_WAIT + 1 clocks of its word
      a_rx_lone_first :
      assert property (@(posedge lnk_clk) disable iff (!rx_rst_n)
          rx_lone_wait <= rx_lone_due &&
          (rx_lone_wait != rx_lone_due || (rx_attempt && rx_entry_first)))
      else $error("gbf_lnk: port %0d lone control word without its first entry", p);

      a_rx_run_entries :
      assert property (@(posedge lnk_clk) disable iff (!rx_rst_n)
          rx_other && rx_next ##1 rx_other |-> !rx_next)
      else $error("gbf_lnk: port %0d two entries from two control words of another type", p);

      // Check out of link reset only, because the level can be undefined early in a reset
      a_fifo_level :
      assert property (@(posedge lnk_clk) disable iff (!lnk_rst_n)
          g_port[p].lnk_wr_level <= FIFO_DEPTH)
      else $error("gbf_lnk: port %0d FIFO level %0d", p, g_port[p].lnk_wr_level);
    end
  endgenerate

  // Records held until taken, and of link types only
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lnk_rec_valid && !lnk_rec_ready |=> lnk_rec_valid && $stable(
      lnk_rec_data
  ))
  else $error("gbf_lnk: record dropped or changed before it was taken");

  a_record_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      lnk_rec_valid |-> lnk_rec_data[43:36] >= GBF_FT_CRC &&
      lnk_rec_data[43:36] <= GBF_FT_PORTS_LOST && lnk_rec_data[35:24] < P[11:0])
  else $error("gbf_lnk: record of type %0h index %0d", lnk_rec_data[43:36], lnk_rec_data[35:24]);

  // A waiting port record, or the ports-lost record, is loaded into the
  // unit's offer within P loads of others, so it waits at most P + 1 grants
  // of the register file in all.
  int loads_waited[P+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int source = 0; source <= P; source++) loads_waited[source] <= 0;
    end else begin
      for (int source = 0; source <= P; source++) begin
        if (!rec_waiting[source] || rec_take[source]) loads_waited[source] <= 0;
        else if (rec_load) loads_waited[source] <= loads_waited[source] + 1;
      end
    end
  end

  generate
    for (genvar source = 0; source <= P; source++) begin : g_rec_wait
      a_record_loads :
      assert property (@(posedge clk) disable iff (!rst_n) loads_waited[source] <= P)
      else
        $error("gbf_lnk: record of source %0d waited for %0d loads", source, loads_waited[source]);
    end
  endgenerate

  // One ports-lost pulse per event
  a_lost_once :
  assert property (@(posedge clk) disable iff (!rst_n) lost_count <= 2'd1)
  else $error("gbf_lnk: ports lost more than once in an event");

  // Link faults in the first, a middle and the last frame of the event
  wire [7:0] rec_type = lnk_rec_data[43:36];
  wire [9:0] rec_slot = lnk_rec_data[9:0];
  wire       rec_taken = lnk_rec_valid && lnk_rec_ready;
  wire       rec_first = rec_slot == 10'd0;
  wire       rec_last = rec_slot == slots - 10'd1;
  wire       rec_middle = !rec_first && !rec_last;

  cp_lnk_crc_first :
  cover property (@(posedge clk) disable iff (!rst_n) rec_taken && rec_type == GBF_FT_CRC && rec_first);
  cp_lnk_crc_middle :
  cover property (@(posedge clk) disable iff (!rst_n) rec_taken && rec_type == GBF_FT_CRC && rec_middle);
  cp_lnk_crc_last :
  cover property (@(posedge clk) disable iff (!rst_n) rec_taken && rec_type == GBF_FT_CRC && rec_last);
  cp_lnk_malformed_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_taken && rec_type == GBF_FT_MALFORMED && rec_first);
  cp_lnk_malformed_middle :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_taken && rec_type == GBF_FT_MALFORMED && rec_middle);
  cp_lnk_malformed_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_taken && rec_type == GBF_FT_MALFORMED && rec_last);
  cp_lnk_length_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_taken && rec_type == GBF_FT_LENGTH && rec_first);
  cp_lnk_length_middle :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_taken && rec_type == GBF_FT_LENGTH && rec_middle);
  cp_lnk_length_last :
  cover property (@(posedge clk) disable iff (!rst_n) rec_taken && rec_type == GBF_FT_LENGTH && rec_last);
  cp_lnk_gap_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_taken && rec_type == GBF_FT_SEQ_GAP && rec_first);
  cp_lnk_gap_middle :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_taken && rec_type == GBF_FT_SEQ_GAP && rec_middle);
  cp_lnk_gap_last :
  cover property (@(posedge clk) disable iff (!rst_n) rec_taken && rec_type == GBF_FT_SEQ_GAP && rec_last);
  cp_lnk_deadline_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_taken && rec_type == GBF_FT_DEADLINE && rec_first);
  cp_lnk_deadline_middle :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_taken && rec_type == GBF_FT_DEADLINE && rec_middle);
  cp_lnk_deadline_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_taken && rec_type == GBF_FT_DEADLINE && rec_last);

  // Port FIFO full, and the deadline erasing the last slot of a port
  wire [P-1:0] fifo_full;
  wire [P-1:0] deadline_last;

  generate
    for (p = 0; p < P; p = p + 1) begin : g_port_cover
      assign fifo_full[p] = g_port[p].lnk_wr_level == FIFO_DEPTH;
      assign deadline_last[p] = g_port[p].u_port.lnk_deadline &&
          g_port[p].u_port.lnk_expected == slots - 10'd1;
    end
  endgenerate

  // The level, not the full flag, which is also high while the FIFO leaves reset
  cp_lnk_fifo_full :
  cover property (@(posedge lnk_clk) disable iff (!lnk_rst_n || !rst_n) fifo_full != '0);

  cp_lnk_deadline_erase_last :
  cover property (@(posedge clk) disable iff (!rst_n) deadline_last != '0);

  // Each reset in traffic, and traffic in the first clock after it
  cp_core_reset_in_event :
  cover property (@(posedge clk) rst_n && seq_evt_active ##1 !rst_n);

  cp_link_reset_in_traffic :
  cover property (@(posedge lnk_clk) lnk_rst_n && lnk_valid != '0 ##1 !lnk_rst_n);

  cp_link_word_after_reset :
  cover property (@(posedge lnk_clk) !lnk_rst_n ##1 lnk_rst_n && lnk_valid != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_lnk gbf_lnk_chk u_gbf_lnk_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lnk_clk       (lnk_clk),
    .lnk_rst_n     (lnk_rst_n),
    .lnk_valid     (lnk_valid),
    .seq_evt_start (seq_evt_start),
    .seq_evt_active(seq_evt_active),
    .cfg_samples   (cfg_samples),
    .lnk_wr_valid  (lnk_wr_valid),
    .lnk_wr_first  (lnk_wr_first),
    .lnk_wr_index  (lnk_wr_index),
    .lnk_wr_group  (lnk_wr_group),
    .lnk_slot_valid(lnk_slot_valid),
    .lnk_slot_erase(lnk_slot_erase),
    .lnk_slot_index(lnk_slot_index),
    .lnk_lost      (lnk_lost),
    .lnk_rec_valid (lnk_rec_valid),
    .lnk_rec_ready (lnk_rec_ready),
    .lnk_rec_data  (lnk_rec_data),
    .rec_waiting   ({lnk_lost_rec_valid, lnk_port_rec_valid}),
    .rec_take      (lnk_rec_take),
    .rec_load      (u_rec.lnk_load)
);
