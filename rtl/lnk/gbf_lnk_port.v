// Link port frame handling
`include "gbf_build.vh"

module gbf_lnk_port #(
    parameter integer PORT = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         lnk_data_empty,
    output wire                         lnk_data_pop,
    input  wire                         lnk_hdr_empty,
    output wire                         lnk_hdr_pop,
    input  wire [       `GBF_LNK_W-1:0] lnk_in_data,
    input  wire                         lnk_in_has_data,
    input  wire                         lnk_in_first,
    input  wire                         lnk_in_last,
    input  wire [      `GBF_SLOT_W-1:0] lnk_in_slot,
    input  wire [    `GBF_EVT_ID_W-1:0] lnk_in_evt,
    input  wire                         lnk_in_hdr_bad,
    input  wire                         lnk_in_malformed,
    input  wire                         lnk_in_length,
    input  wire                         lnk_in_crc,
    input  wire                         seq_evt_start,
    input  wire                         seq_evt_active,
    input  wire                         lnk_evt_open,
    input  wire [    `GBF_EVT_ID_W-1:0] seq_evt_id,
    input  wire [     `GBF_SLOTS_W-1:0] cfg_slots,
    input  wire [     `GBF_SLOTS_W-1:0] lnk_slots,
    input  wire                         lnk_dl_fire,
    input  wire [     `GBF_SLOTS_W-1:0] lnk_dl_slot,
    output reg                          lnk_wr_valid_s2,
    output reg                          lnk_wr_first_s2,
    output reg  [       `GBF_IDX_W-1:0] lnk_wr_index_s2,
    output reg  [`GBF_WORD_GROUP_W-1:0] lnk_wr_group_s2,
    output reg  [       `GBF_LNK_W-1:0] lnk_wr_data_s2,
    output reg                          lnk_slot_valid_s2,
    output reg                          lnk_slot_erase_s2,
    output reg  [      `GBF_SLOT_W-1:0] lnk_slot_index_s2,
    output reg                          lnk_dl_erase_s2,
    output reg                          lnk_rec_valid,
    output reg  [       `GBF_REC_W-1:0] lnk_rec_data,
    input  wire                         lnk_rec_take,
    output reg                          lnk_rec_lost,
    output reg  [ `GBF_LINK_STAT_W-1:0] lnk_count_good,
    output reg  [ `GBF_LINK_STAT_W-1:0] lnk_count_erased,
    output reg  [ `GBF_LINK_STAT_W-1:0] lnk_count_dropped,
    output reg  [ `GBF_LINK_STAT_W-1:0] lnk_count_late
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"

  localparam [GBF_LNK_REC_INDEX_W-1:0] PORT_ID = PORT[GBF_LNK_REC_INDEX_W-1:0];
  localparam integer VQ_AW = 3;
  localparam [GBF_LNK_WORD_W-1:0] WORD_ONE = 1;

  // Entry register
  reg                        lnk_valid_s1;
  reg  [      GBF_LNK_W-1:0] lnk_data_s1;
  reg                        lnk_has_data_s1;
  reg                        lnk_first_s1;
  reg                        lnk_last_s1;
  reg  [     GBF_SLOT_W-1:0] lnk_slot_s1;
  reg  [   GBF_EVT_ID_W-1:0] lnk_evt_s1;
  reg                        lnk_hdr_bad_s1;
  reg                        lnk_in_range_s1;
  reg                        lnk_malformed_s1;
  reg                        lnk_length_s1;
  reg                        lnk_crc_s1;

  // Open frame
  reg                        lnk_open;
  reg  [     GBF_SLOT_W-1:0] lnk_frame_slot;
  reg                        lnk_frame_written;
  reg                        lnk_frame_in_event;
  reg                        lnk_frame_evt_ok;
  reg                        lnk_frame_bad;
  reg  [ GBF_LNK_WORD_W-1:0] lnk_word;

  // Slot state
  reg  [GBF_LNK_SLOTS_W-1:0] lnk_expected;
  reg  [GBF_LNK_SLOTS_W-1:0] lnk_emit;

  // A frame that lost its trailer is closed in a clock of its own, before
  // the next frame's first entry is taken, so that one clock never holds two
  // verdicts of one port.
  wire                       lnk_stall = lnk_valid_s1 && lnk_first_s1 && lnk_open;
  wire                       lnk_proc = lnk_valid_s1 && !lnk_stall;

  // A first entry waits for its header, which crosses in a FIFO of its own
  assign lnk_data_pop = !lnk_data_empty && !lnk_stall && (!lnk_in_first || !lnk_hdr_empty);
  assign lnk_hdr_pop  = lnk_data_pop && lnk_in_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_valid_s1 <= 1'b0;
    end else if (!lnk_stall) begin
      lnk_valid_s1 <= lnk_data_pop;
    end
  end

  always @(posedge clk) begin
    if (lnk_data_pop) begin
      lnk_data_s1      <= lnk_in_data;
      lnk_has_data_s1  <= lnk_in_has_data;
      lnk_first_s1     <= lnk_in_first;
      lnk_last_s1      <= lnk_in_last;
      lnk_slot_s1      <= lnk_in_slot;
      lnk_evt_s1       <= lnk_in_evt;
      lnk_hdr_bad_s1   <= lnk_in_hdr_bad;
      lnk_in_range_s1  <= ({1'b0, lnk_in_slot} < cfg_slots);
      lnk_malformed_s1 <= lnk_in_malformed;
      lnk_length_s1    <= lnk_in_length;
      lnk_crc_s1       <= lnk_in_crc;
    end
  end

  // Event state. Window writes stop at the last window read.
  wire lnk_live = lnk_evt_open && !seq_evt_start;
  wire lnk_reading = seq_evt_active && !seq_evt_start;
  wire lnk_slot_live = (lnk_expected < lnk_slots);

  // Header decision at the first entry
  wire lnk_opening = lnk_proc && lnk_first_s1;
  wire lnk_new_bad = lnk_hdr_bad_s1 || !lnk_in_range_s1;
  wire lnk_new_evt_ok = (lnk_evt_s1 == seq_evt_id);
  wire lnk_new_written = lnk_live && lnk_new_evt_ok && !lnk_new_bad && lnk_slot_live &&
      ({1'b0, lnk_slot_s1} == lnk_expected);

  wire [GBF_SLOT_W-1:0] lnk_cur_slot = lnk_opening ? lnk_slot_s1 : lnk_frame_slot;
  wire lnk_cur_open = lnk_opening || lnk_open;
  wire lnk_cur_written = lnk_opening ? lnk_new_written : lnk_frame_written;
  wire lnk_cur_in_event = lnk_opening ? lnk_live : lnk_frame_in_event;
  wire lnk_cur_evt_ok = lnk_opening ? lnk_new_evt_ok : lnk_frame_evt_ok;
  wire lnk_cur_bad = lnk_opening ? lnk_new_bad : lnk_frame_bad;
  wire [GBF_LNK_WORD_W-1:0] lnk_cur_word = lnk_opening ? {GBF_LNK_WORD_W{1'b0}} : lnk_word;
  wire lnk_hit = lnk_cur_written && ({1'b0, lnk_cur_slot} == lnk_expected);

  // Verdict
  wire lnk_closing = lnk_stall || (lnk_proc && lnk_last_s1 && lnk_cur_open);
  wire lnk_orphan = lnk_proc && lnk_last_s1 && !lnk_cur_open;
  wire lnk_stray = lnk_proc && !lnk_first_s1 && !lnk_last_s1 && !lnk_has_data_s1;
  wire lnk_v_malformed = lnk_cur_bad || (!lnk_stall && lnk_malformed_s1);
  wire lnk_v_length = !lnk_v_malformed && (lnk_stall || lnk_length_s1);
  wire lnk_v_crc = !lnk_v_malformed && !lnk_v_length && !lnk_stall && lnk_crc_s1;
  wire lnk_v_good = !lnk_v_malformed && !lnk_v_length && !lnk_v_crc;

  // Slot decisions, the verdict ahead of the deadline of the same clock
  wire lnk_counts = lnk_closing && lnk_live && lnk_cur_in_event && lnk_slot_live;
  wire lnk_verify = lnk_counts && lnk_v_good && lnk_hit;
  wire lnk_bad = lnk_counts && !lnk_v_good;
  wire lnk_gap = lnk_counts && lnk_v_good && !lnk_hit && lnk_cur_evt_ok &&
      ({1'b0, lnk_cur_slot} >= lnk_expected);
  wire lnk_decided = lnk_verify || lnk_bad || lnk_gap;
  wire lnk_kill = lnk_dl_fire && lnk_live && (lnk_expected == lnk_dl_slot);
  wire lnk_deadline = lnk_kill && !lnk_decided;
  wire lnk_drop = (lnk_closing && !lnk_decided) || lnk_orphan || lnk_stray;

  // Write gate
  wire lnk_write = lnk_proc && lnk_has_data_s1 && lnk_cur_open && lnk_hit && lnk_reading &&
      !lnk_cur_word[GBF_LNK_WORD_W-1] && (!lnk_kill || lnk_verify);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_wr_valid_s2 <= 1'b0;
      lnk_wr_first_s2 <= 1'b0;
    end else begin
      lnk_wr_valid_s2 <= lnk_write;
      lnk_wr_first_s2 <= lnk_write && (lnk_cur_word == {GBF_LNK_WORD_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    lnk_wr_index_s2 <= {1'b0, lnk_cur_slot, lnk_cur_word[GBF_LNK_GROUP_W+:GBF_LNK_SMP_W]};
    lnk_wr_group_s2 <= lnk_cur_word[GBF_LNK_GROUP_W-1:0];
    lnk_wr_data_s2  <= lnk_data_s1;
  end

  // Frame tracking
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_open <= 1'b0;
      lnk_frame_slot <= {GBF_SLOT_W{1'b0}};
      lnk_frame_written <= 1'b0;
      lnk_frame_in_event <= 1'b0;
      lnk_frame_evt_ok <= 1'b0;
      lnk_frame_bad <= 1'b0;
      lnk_word <= {GBF_LNK_WORD_W{1'b0}};
    end else begin
      if (lnk_closing) begin
        lnk_open <= 1'b0;
      end else if (lnk_opening) begin
        lnk_open <= 1'b1;
        lnk_frame_slot <= lnk_slot_s1;
        lnk_frame_written <= lnk_new_written;
        lnk_frame_in_event <= lnk_live;
        lnk_frame_evt_ok <= lnk_new_evt_ok;
        lnk_frame_bad <= lnk_new_bad;
      end

      if (lnk_proc && lnk_has_data_s1 && lnk_cur_open && !lnk_cur_word[GBF_LNK_WORD_W-1]) begin
        lnk_word <= lnk_cur_word + WORD_ONE;
      end else if (lnk_opening) begin
        lnk_word <= {GBF_LNK_WORD_W{1'b0}};
      end

      // A frame open at the event start belongs to no event
      if (seq_evt_start) begin
        lnk_frame_written  <= 1'b0;
        lnk_frame_in_event <= 1'b0;
      end
    end
  end

  // Expected slot
  localparam [GBF_LNK_SLOTS_W-1:0] SLOT_ONE = 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_expected <= {GBF_LNK_SLOTS_W{1'b0}};
    end else if (seq_evt_start) begin
      lnk_expected <= {GBF_LNK_SLOTS_W{1'b0}};
    end else if (lnk_verify || lnk_bad || lnk_deadline) begin
      lnk_expected <= lnk_expected + SLOT_ONE;
    end else if (lnk_gap) begin
      lnk_expected <= {1'b0, lnk_cur_slot} + SLOT_ONE;
    end
  end

  // Verified slots waiting for their turn
  wire [VQ_AW:0] lnk_vq_level;
  wire [GBF_SLOT_W-1:0] lnk_vq_head;
  wire lnk_vq_empty = lnk_vq_level == {(VQ_AW + 1) {1'b0}};
  wire lnk_emit_go = lnk_reading && (lnk_emit < lnk_expected);
  wire lnk_vq_push = lnk_verify && lnk_reading;
  wire lnk_emit_verify = !lnk_vq_empty && (lnk_vq_head == lnk_emit[GBF_SLOT_W-1:0]);

  gbf_fifo #(
      .WIDTH (GBF_SLOT_W),
      .ADDR_W(VQ_AW)
  ) u_vq (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (seq_evt_start),
      .wr_en  (lnk_vq_push),
      .wr_data(lnk_expected[GBF_SLOT_W-1:0]),
      .rd_en  (lnk_emit_go && lnk_emit_verify),
      .rd_data(lnk_vq_head),
      .level  (lnk_vq_level)
  );

  // Slot events, one per clock in slot order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_emit <= {GBF_LNK_SLOTS_W{1'b0}};
      lnk_slot_valid_s2 <= 1'b0;
      lnk_slot_erase_s2 <= 1'b0;
      lnk_slot_index_s2 <= {GBF_SLOT_W{1'b0}};
    end else begin
      lnk_slot_valid_s2 <= lnk_emit_go;
      lnk_slot_erase_s2 <= lnk_emit_go && !lnk_emit_verify;
      lnk_slot_index_s2 <= lnk_emit[GBF_SLOT_W-1:0];
      if (seq_evt_start) lnk_emit <= {GBF_LNK_SLOTS_W{1'b0}};
      else if (lnk_emit_go) lnk_emit <= lnk_emit + SLOT_ONE;
    end
  end

  // Fault record, held until the arbiter takes it. A record that finds the
  // previous one still waiting is dropped and counted, so that no record
  // waits behind another of its port.
  wire lnk_rec_new = lnk_bad || lnk_gap || lnk_deadline;
  wire [GBF_LNK_REC_TYPE_W-1:0] lnk_rec_type = lnk_deadline ? GBF_FT_DEADLINE :
      lnk_gap ? GBF_FT_SEQ_GAP :
      lnk_v_malformed ? GBF_FT_MALFORMED :
      lnk_v_length ? GBF_FT_LENGTH : GBF_FT_CRC;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_rec_lost <= 1'b0;
    end else begin
      lnk_rec_lost <= lnk_rec_new && lnk_rec_valid && !lnk_rec_take;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_rec_valid <= 1'b0;
      lnk_rec_data  <= {GBF_REC_W{1'b0}};
    end else if (lnk_rec_new && (!lnk_rec_valid || lnk_rec_take)) begin
      lnk_rec_valid <= 1'b1;
      lnk_rec_data <= {
        lnk_rec_type,
        PORT_ID,
        seq_evt_id,
        {(GBF_LNK_REC_DETAIL_W - GBF_LNK_SLOTS_W) {1'b0}},
        lnk_expected
      };
    end else if (lnk_rec_take) begin
      lnk_rec_valid <= 1'b0;
    end
  end

  // Count erasures where they are decided, a whole gap at once
  localparam [GBF_LNK_STAT_W-1:0] STAT_ONE = 1;
  wire [GBF_LNK_SLOTS_W-1:0] lnk_gap_slots = {1'b0, lnk_cur_slot} - lnk_expected + SLOT_ONE;
  reg  [GBF_LNK_SLOTS_W-1:0] lnk_erase_add;

  // Counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_erase_add <= {GBF_LNK_SLOTS_W{1'b0}};
      lnk_dl_erase_s2 <= 1'b0;
      lnk_count_good <= {GBF_LNK_STAT_W{1'b0}};
      lnk_count_erased <= {GBF_LNK_STAT_W{1'b0}};
      lnk_count_dropped <= {GBF_LNK_STAT_W{1'b0}};
      lnk_count_late <= {GBF_LNK_STAT_W{1'b0}};
    end else begin
      lnk_dl_erase_s2 <= lnk_deadline;
      lnk_erase_add   <= lnk_gap ? lnk_gap_slots : {{(GBF_LNK_SLOTS_W - 1) {1'b0}}, lnk_bad || lnk_deadline};
      if (lnk_verify) lnk_count_good <= lnk_count_good + STAT_ONE;
      lnk_count_erased <= lnk_count_erased + {{(GBF_LNK_STAT_W - GBF_LNK_SLOTS_W) {1'b0}}, lnk_erase_add};
      if (lnk_drop) lnk_count_dropped <= lnk_count_dropped + STAT_ONE;
      if (lnk_deadline) lnk_count_late <= lnk_count_late + STAT_ONE;
    end
  end

endmodule
