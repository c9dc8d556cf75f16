// Link port receiver
`include "gbf_build.vh"

module gbf_lnk_rx #(
    parameter integer PORT = 0
) (
    input  wire                     lnk_clk,
    input  wire                     lnk_rst_n,
    input  wire                     lnk_valid,
    input  wire                     lnk_ctrl,
    input  wire [   `GBF_LNK_W-1:0] lnk_data,
    input  wire                     lnk_data_full,
    input  wire                     lnk_hdr_full,
    output wire                     lnk_data_push,
    output wire                     lnk_hdr_push,
    output reg  [   `GBF_LNK_W-1:0] lnk_out_data_s3,
    output wire                     lnk_out_has_data_s3,
    output wire                     lnk_out_first_s3,
    output wire                     lnk_out_last_s3,
    output wire [  `GBF_SLOT_W-1:0] lnk_out_slot_s3,
    output wire [`GBF_EVT_ID_W-1:0] lnk_out_evt_s3,
    output wire                     lnk_out_hdr_bad_s3,
    output wire                     lnk_out_malformed_s3,
    output wire                     lnk_out_length_s3,
    output wire                     lnk_out_crc_s3
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam [GBF_LNK_CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam [GBF_LNK_CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [GBF_LNK_WORD_W-1:0] FRAME_WORDS = GBF_FRAME_WORDS[GBF_LNK_WORD_W-1:0];
  localparam [GBF_LNK_PORT_ID_W-1:0] PORT_ID = PORT[GBF_LNK_PORT_ID_W-1:0];
  localparam [GBF_LNK_WORD_W-1:0] WORD_ONE = 1;
  localparam integer HALF_W = GBF_LNK_W / 2;
  localparam integer LONE_AGE_W = 4;
  localparam [LONE_AGE_W-1:0] LONE_WAIT = 8;
  localparam [LONE_AGE_W-1:0] LONE_ONE = 1;

  // Shift data bits in, bit 0 first, from a zero state
  function [31:0] crc_data_term;
    input [111:0] data;
    integer bit_index;
    reg [31:0] state;
    reg feedback;
    begin
      state = 32'h0;
      for (bit_index = 0; bit_index < GBF_LNK_W; bit_index = bit_index + 1) begin
        feedback = state[0] ^ data[bit_index];
        state = {1'b0, state[31:1]} ^ (feedback ? CRC_POLY : 32'h0);
      end
      crc_data_term = state;
    end
  endfunction

  // Advance a state over 112 zero bits
  function [31:0] crc_state_term;
    input [31:0] start;
    integer bit_index;
    reg [31:0] state;
    begin
      state = start;
      for (bit_index = 0; bit_index < GBF_LNK_W; bit_index = bit_index + 1) begin
        state = {1'b0, state[31:1]} ^ (state[0] ? CRC_POLY : 32'h0);
      end
      crc_state_term = state;
    end
  endfunction

  // The CRC step is linear, so row r of each mask selects the input bits
  // whose XOR gives bit r. Synthesis builds balanced trees from the masks,
  // where the bit-serial functions above would give chains.
  function [32*GBF_LNK_W-1:0] crc_data_masks;
    input integer width;
    integer row;
    integer col;
    reg [31:0] column;
    begin
      crc_data_masks = {(32 * GBF_LNK_W) {1'b0}};
      for (col = 0; col < width; col = col + 1) begin
        column = crc_data_term({{(GBF_LNK_W - 1) {1'b0}}, 1'b1} << col);
        for (row = 0; row < 32; row = row + 1) crc_data_masks[row*GBF_LNK_W+col] = column[row];
      end
    end
  endfunction

  function [32*32-1:0] crc_state_masks;
    input integer width;
    integer row;
    integer col;
    reg [31:0] column;
    begin
      crc_state_masks = {(32 * 32) {1'b0}};
      for (col = 0; col < width; col = col + 1) begin
        column = crc_state_term(32'h1 << col);
        for (row = 0; row < 32; row = row + 1) crc_state_masks[row*32+col] = column[row];
      end
    end
  endfunction

  localparam [GBF_LNK_CRC_W*GBF_LNK_W-1:0] CRC_DATA_MASK = crc_data_masks(GBF_LNK_W);
  localparam [GBF_LNK_CRC_W*GBF_LNK_CRC_W-1:0] CRC_STATE_MASK = crc_state_masks(GBF_LNK_CRC_W);

  // Input register. The two input stages have no reset, so that a word taken
  // in the first clock after a reset ends reaches the frame logic just as
  // the synchronizer releases it two clocks later. Words taken during a reset
  // leave the stages while the frame logic is still in reset.
  reg                 lnk_valid_s1;
  reg                 lnk_ctrl_s1;
  reg [GBF_LNK_W-1:0] lnk_data_s1;

  always @(posedge lnk_clk) begin
    lnk_valid_s1 <= lnk_valid;
    lnk_ctrl_s1  <= lnk_ctrl;
    lnk_data_s1  <= lnk_data;
  end

  // Classify the word and check the header fields
  wire [GBF_LNK_TYPE_W-1:0] lnk_type_s1 = lnk_data_s1[GBF_HDR_TYPE_LSB+:GBF_LNK_TYPE_W];
  wire [GBF_HDR_SEQ_W-1:0] lnk_seq_s1 = lnk_data_s1[GBF_HDR_SEQ_LSB+:GBF_HDR_SEQ_W];
  wire [GBF_LNK_PORT_ID_W-1:0] lnk_port_s1 = lnk_data_s1[GBF_HDR_PORT_LSB+:GBF_LNK_PORT_ID_W];
  wire [GBF_HDR_INDEX_W-1:0] lnk_index_s1 = lnk_data_s1[GBF_HDR_INDEX_LSB+:GBF_HDR_INDEX_W];
  wire [GBF_HDR_LEN_W-1:0] lnk_length_s1 = lnk_data_s1[GBF_HDR_LEN_LSB+:GBF_HDR_LEN_W];

  wire lnk_header_s1 = lnk_valid_s1 && lnk_ctrl_s1 && (lnk_type_s1 == GBF_WT_HEADER);
  wire lnk_trailer_s1 = lnk_valid_s1 && lnk_ctrl_s1 && (lnk_type_s1 == GBF_WT_TRAILER);
  wire lnk_other_s1 = lnk_valid_s1 && lnk_ctrl_s1 && !lnk_header_s1 && !lnk_trailer_s1;
  wire lnk_payload_s1 = lnk_valid_s1 && !lnk_ctrl_s1;

  wire lnk_hdr_bad_s1 = (lnk_seq_s1 != {{GBF_LNK_SMP_W{1'b0}}, lnk_index_s1[GBF_HDR_INDEX_W-1:GBF_LNK_SMP_W]}) ||
      (lnk_port_s1 != PORT_ID) || (lnk_index_s1[GBF_LNK_SMP_W-1:0] != {GBF_LNK_SMP_W{1'b0}}) ||
      (lnk_index_s1[GBF_HDR_INDEX_W-1:GBF_IDX_W-1] != {(GBF_HDR_INDEX_W - GBF_IDX_W + 1){1'b0}}) || (lnk_length_s1 != {{(GBF_HDR_LEN_W - GBF_LNK_WORD_W){1'b0}}, FRAME_WORDS}) ||
      (lnk_data_s1[GBF_HDR_LEN_LSB-1:0] != {GBF_HDR_LEN_LSB{1'b0}});
  wire lnk_trl_bad_s1 = (lnk_data_s1[GBF_HDR_TYPE_LSB-1:GBF_LNK_CRC_W] != {(GBF_HDR_TYPE_LSB - GBF_LNK_CRC_W) {1'b0}});

  // CRC terms of the two word halves
  wire [GBF_LNK_CRC_W-1:0] lnk_term_lo_s1;
  wire [GBF_LNK_CRC_W-1:0] lnk_term_hi_s1;

  genvar crc_bit;
  generate
    for (crc_bit = 0; crc_bit < GBF_LNK_CRC_W; crc_bit = crc_bit + 1) begin : g_term
      assign lnk_term_lo_s1[crc_bit] = ^(lnk_data_s1[HALF_W-1:0] &
          CRC_DATA_MASK[crc_bit*GBF_LNK_W+:HALF_W]);
      assign lnk_term_hi_s1[crc_bit] = ^(lnk_data_s1[GBF_LNK_W-1:HALF_W] &
          CRC_DATA_MASK[crc_bit*GBF_LNK_W+HALF_W+:HALF_W]);
    end
  endgenerate

  reg lnk_header_s2;
  reg lnk_trailer_s2;
  reg lnk_other_s2;
  reg lnk_payload_s2;
  reg [GBF_LNK_W-1:0] lnk_data_s2;
  reg lnk_hdr_bad_s2;
  reg lnk_trl_bad_s2;
  reg [GBF_LNK_CRC_W-1:0] lnk_term_lo_s2;
  reg [GBF_LNK_CRC_W-1:0] lnk_term_hi_s2;

  always @(posedge lnk_clk) begin
    lnk_header_s2  <= lnk_header_s1;
    lnk_trailer_s2 <= lnk_trailer_s1;
    lnk_other_s2   <= lnk_other_s1;
    lnk_payload_s2 <= lnk_payload_s1;
  end

  always @(posedge lnk_clk) begin
    lnk_data_s2    <= lnk_data_s1;
    lnk_hdr_bad_s2 <= lnk_hdr_bad_s1;
    lnk_trl_bad_s2 <= lnk_trl_bad_s1;
    lnk_term_lo_s2 <= lnk_term_lo_s1;
    lnk_term_hi_s2 <= lnk_term_hi_s1;
  end

  // Frame state
  reg lnk_in_frame;
  reg lnk_stray;
  reg [GBF_LNK_WORD_W-1:0] lnk_count;
  reg lnk_long;
  reg lnk_damaged;
  reg lnk_first_pending;
  reg lnk_held_valid;
  reg [GBF_LNK_W-1:0] lnk_held_data;
  reg [GBF_SLOT_W-1:0] lnk_frame_slot;
  reg [GBF_EVT_ID_W-1:0] lnk_frame_evt;
  reg lnk_frame_bad;
  reg [GBF_LNK_CRC_W-1:0] lnk_crc;

  wire lnk_room = (lnk_count != FRAME_WORDS);
  wire lnk_take = lnk_payload_s2 && lnk_in_frame && lnk_room;

  // Open a frame marked malformed on a control word of another type outside
  // a frame, so that the words after it are judged as one frame.
  wire lnk_open_other = lnk_other_s2 && !lnk_in_frame;
  wire lnk_start = lnk_header_s2 || lnk_open_other;

  // Running CRC
  wire [GBF_LNK_CRC_W-1:0] lnk_crc_base = lnk_start ? CRC_INIT : lnk_crc;
  wire [GBF_LNK_CRC_W-1:0] lnk_crc_carry;
  wire [GBF_LNK_CRC_W-1:0] lnk_crc_next = lnk_crc_carry ^ lnk_term_lo_s2 ^ lnk_term_hi_s2;

  generate
    for (crc_bit = 0; crc_bit < GBF_LNK_CRC_W; crc_bit = crc_bit + 1) begin : g_carry
      assign lnk_crc_carry[crc_bit] = ^(lnk_crc_base & CRC_STATE_MASK[crc_bit*GBF_LNK_CRC_W+:GBF_LNK_CRC_W]);
    end
  endgenerate
  wire lnk_crc_ok = ((lnk_crc ^ CRC_INIT) == lnk_data_s2[GBF_LNK_CRC_W-1:0]);

  // A first entry and its header go into the two FIFOs together or not at
  // all. An entry waits behind a close that is sent again, and a frame entry
  // that finds no room damages the frame.
  reg lnk_push_s3;
  reg lnk_entry_has_data_s3;
  reg lnk_entry_first_s3;
  reg lnk_entry_last_s3;
  reg [GBF_SLOT_W-1:0] lnk_entry_slot_s3;
  reg [GBF_EVT_ID_W-1:0] lnk_entry_evt_s3;
  reg lnk_entry_hdr_bad_s3;
  reg lnk_entry_malformed_s3;
  reg lnk_entry_length_s3;
  reg lnk_entry_crc_s3;
  reg lnk_retry;
  reg lnk_retry_first;

  wire lnk_entry_blocked = lnk_data_full || (lnk_entry_first_s3 && lnk_hdr_full);
  wire lnk_retry_push = lnk_retry && !lnk_data_full && !(lnk_retry_first && lnk_hdr_full);
  wire lnk_refused = lnk_push_s3 && (lnk_retry || lnk_entry_blocked);
  wire lnk_push_lost = lnk_refused && lnk_entry_has_data_s3 && !lnk_entry_last_s3;
  wire lnk_damaged_now = lnk_damaged || lnk_push_lost;

  // A stray-word marker that finds no room is sent again with the next word
  // of the run, so that a run counts once if any of it can cross.
  wire lnk_stray_lost = lnk_refused && !lnk_entry_has_data_s3 && !lnk_entry_first_s3 &&
      !lnk_entry_last_s3;
  wire lnk_stray_seen = lnk_stray && !lnk_stray_lost;

  // A first entry that finds no room leaves its payload word behind and its
  // first flag goes out again with the frame's next entry
  wire lnk_open_lost = lnk_refused && lnk_entry_first_s3 && !lnk_entry_last_s3;
  wire lnk_first_now = lnk_first_pending || lnk_open_lost;

  // A last entry that finds no room is kept without its payload word and
  // sent ahead of every later entry. A frame that lost that word has the
  // wrong length. A frame that opens and closes while an earlier close still
  // waits has no entry that reached the FIFO, so its close is dropped too.
  wire lnk_close_lost = lnk_refused && lnk_entry_last_s3;
  wire lnk_retry_load = lnk_close_lost && (!lnk_retry || lnk_retry_push);
  wire lnk_word_lost = lnk_entry_has_data_s3 && !lnk_entry_malformed_s3;

  // Verdict of a frame closed by this word
  wire lnk_close = lnk_in_frame && (lnk_header_s2 || lnk_trailer_s2 || lnk_other_s2);
  wire lnk_close_malformed = lnk_frame_bad || lnk_other_s2 || (lnk_trailer_s2 && lnk_trl_bad_s2);
  wire lnk_close_length = !lnk_close_malformed &&
      (lnk_header_s2 || lnk_room || lnk_long || lnk_damaged_now);
  wire lnk_close_crc = !lnk_close_malformed && !lnk_close_length && !lnk_crc_ok;

  // Entries. A frame opened by a control word of another type that stays
  // open for LONE_WAIT clocks without an entry sends its first entry alone,
  // so that the core side sees the frame open at a later trigger. A paced
  // port leaves fewer spare link clocks than that in a frame period, so in
  // dense traffic the first entry still goes with a payload word or the
  // close, and the word costs the FIFO no more entries than before.
  reg [LONE_AGE_W-1:0] lnk_lone_age;
  wire lnk_push_word = lnk_take && lnk_held_valid;
  wire lnk_push_first = (lnk_lone_age == LONE_WAIT) && lnk_first_pending && !lnk_close &&
      !lnk_push_word;
  wire lnk_push_stray = !lnk_in_frame && !lnk_stray_seen && (lnk_payload_s2 || lnk_trailer_s2);
  wire lnk_push_next = lnk_push_word || lnk_close || lnk_push_stray || lnk_push_first;

  always @(posedge lnk_clk or negedge lnk_rst_n) begin
    if (!lnk_rst_n) begin
      lnk_push_s3 <= 1'b0;
      lnk_entry_has_data_s3 <= 1'b0;
      lnk_entry_first_s3 <= 1'b0;
      lnk_entry_last_s3 <= 1'b0;
    end else begin
      lnk_push_s3 <= lnk_push_next;
      lnk_entry_has_data_s3 <= (lnk_push_word || lnk_close) && lnk_held_valid;
      lnk_entry_first_s3 <= ((lnk_push_word || lnk_close) && lnk_first_now) || lnk_push_first;
      lnk_entry_last_s3 <= lnk_close;
    end
  end

  always @(posedge lnk_clk) begin
    lnk_out_data_s3        <= lnk_held_data;
    lnk_entry_slot_s3      <= lnk_frame_slot;
    lnk_entry_evt_s3       <= lnk_frame_evt;
    lnk_entry_hdr_bad_s3   <= lnk_frame_bad;
    lnk_entry_malformed_s3 <= lnk_close_malformed;
    lnk_entry_length_s3    <= lnk_close_length;
    lnk_entry_crc_s3       <= lnk_close_crc;
  end

  // Close sent again
  reg [GBF_SLOT_W-1:0] lnk_retry_slot;
  reg [GBF_EVT_ID_W-1:0] lnk_retry_evt;
  reg lnk_retry_hdr_bad;
  reg lnk_retry_malformed;
  reg lnk_retry_length;
  reg lnk_retry_crc;

  always @(posedge lnk_clk or negedge lnk_rst_n) begin
    if (!lnk_rst_n) begin
      lnk_retry <= 1'b0;
      lnk_retry_first <= 1'b0;
    end else if (lnk_retry_load) begin
      lnk_retry <= 1'b1;
      lnk_retry_first <= lnk_entry_first_s3;
    end else if (lnk_retry_push) begin
      lnk_retry <= 1'b0;
      lnk_retry_first <= 1'b0;
    end
  end

  always @(posedge lnk_clk) begin
    if (lnk_retry_load) begin
      lnk_retry_slot      <= lnk_entry_slot_s3;
      lnk_retry_evt       <= lnk_entry_evt_s3;
      lnk_retry_hdr_bad   <= lnk_entry_hdr_bad_s3;
      lnk_retry_malformed <= lnk_entry_malformed_s3;
      lnk_retry_length    <= lnk_entry_length_s3 || lnk_word_lost;
      lnk_retry_crc       <= lnk_entry_crc_s3 && !lnk_entry_has_data_s3;
    end
  end

  // FIFO entry
  assign lnk_out_has_data_s3 = lnk_entry_has_data_s3 && !lnk_retry;
  assign lnk_out_first_s3 = lnk_retry ? lnk_retry_first : lnk_entry_first_s3;
  assign lnk_out_last_s3 = lnk_retry || lnk_entry_last_s3;
  assign lnk_out_slot_s3 = lnk_retry ? lnk_retry_slot : lnk_entry_slot_s3;
  assign lnk_out_evt_s3 = lnk_retry ? lnk_retry_evt : lnk_entry_evt_s3;
  assign lnk_out_hdr_bad_s3 = lnk_retry ? lnk_retry_hdr_bad : lnk_entry_hdr_bad_s3;
  assign lnk_out_malformed_s3 = lnk_retry ? lnk_retry_malformed : lnk_entry_malformed_s3;
  assign lnk_out_length_s3 = lnk_retry ? lnk_retry_length : lnk_entry_length_s3;
  assign lnk_out_crc_s3 = lnk_retry ? lnk_retry_crc : lnk_entry_crc_s3;

  assign lnk_data_push = lnk_retry ? lnk_retry_push : (lnk_push_s3 && !lnk_entry_blocked);
  assign lnk_hdr_push = lnk_data_push && lnk_out_first_s3;

  // Frame tracking
  always @(posedge lnk_clk or negedge lnk_rst_n) begin
    if (!lnk_rst_n) begin
      lnk_in_frame <= 1'b0;
      lnk_stray <= 1'b0;
      lnk_count <= {GBF_LNK_WORD_W{1'b0}};
      lnk_long <= 1'b0;
      lnk_damaged <= 1'b0;
      lnk_first_pending <= 1'b0;
      lnk_lone_age <= {LONE_AGE_W{1'b0}};
      lnk_held_valid <= 1'b0;
      lnk_frame_slot <= {GBF_SLOT_W{1'b0}};
      lnk_frame_evt <= {GBF_EVT_ID_W{1'b0}};
      lnk_frame_bad <= 1'b0;
    end else if (lnk_start) begin
      lnk_in_frame <= 1'b1;
      lnk_stray <= 1'b0;
      lnk_count <= {GBF_LNK_WORD_W{1'b0}};
      lnk_long <= 1'b0;
      lnk_damaged <= 1'b0;
      lnk_first_pending <= 1'b1;
      lnk_lone_age <= lnk_open_other ? LONE_ONE : {LONE_AGE_W{1'b0}};
      lnk_held_valid <= 1'b0;
      lnk_frame_slot <= lnk_data_s2[GBF_HDR_INDEX_LSB+GBF_LNK_SMP_W+:GBF_SLOT_W];
      lnk_frame_evt <= lnk_data_s2[GBF_HDR_EVT_LSB+:GBF_EVT_ID_W];
      lnk_frame_bad <= lnk_hdr_bad_s2 || lnk_other_s2;
    end else begin
      lnk_damaged <= lnk_damaged_now;

      // Hold each payload word until the next word shows whether it is the last
      if (lnk_take) begin
        lnk_count <= lnk_count + WORD_ONE;
        lnk_held_valid <= 1'b1;
        if (lnk_held_valid) lnk_first_pending <= 1'b0;
      end else if (lnk_payload_s2 && lnk_in_frame) begin
        lnk_long <= 1'b1;
      end

      // Count the clocks of a lone frame until its first entry goes. A first
      // entry that found no room goes with the next entry, or alone again.
      if (lnk_push_first) lnk_first_pending <= 1'b0;
      else if (lnk_open_lost && !lnk_close && !lnk_push_word) lnk_first_pending <= 1'b1;

      if (lnk_open_lost && !lnk_close && !lnk_push_word) begin
        lnk_lone_age <= LONE_ONE;
      end else if (lnk_lone_age != {LONE_AGE_W{1'b0}}) begin
        lnk_lone_age <= (lnk_close || lnk_push_first || lnk_push_word) ? {LONE_AGE_W{1'b0}} :
            lnk_lone_age + LONE_ONE;
      end

      if (lnk_close) begin
        lnk_in_frame   <= 1'b0;
        lnk_held_valid <= 1'b0;
      end

      if (lnk_push_stray) lnk_stray <= 1'b1;
      else if (lnk_stray_lost) lnk_stray <= 1'b0;
    end
  end

  always @(posedge lnk_clk) begin
    if (lnk_take) lnk_held_data <= lnk_data_s2;
  end

  always @(posedge lnk_clk or negedge lnk_rst_n) begin
    if (!lnk_rst_n) begin
      lnk_crc <= CRC_INIT;
    end else if (lnk_start || lnk_take) begin
      lnk_crc <= lnk_crc_next;
    end
  end

endmodule
