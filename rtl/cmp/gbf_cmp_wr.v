// Memory writer burst assembly
`include "gbf_build.vh"

module gbf_cmp_wr (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           cmp_wr_enable,
    input  wire                           cmp_wr_drop,
    input  wire [    `GBF_MAX_EVENTS-1:0] cmp_wr_aborted,
    input  wire                           cmp_in_head_valid,
    output wire                           cmp_in_pop,
    input  wire [         `GBF_VOX_W-1:0] cmp_in_head_data,
    input  wire [      `GBF_EVT_ID_W-1:0] cmp_in_head_id,
    input  wire                           cmp_in_head_last,
    input  wire [  `GBF_CMP_OFFSET_W-1:0] cmp_in_head_block,
    input  wire [    `GBF_CMP_BYTE_W-1:0] cmp_in_head_byte,
    input  wire [       `GBF_GROUP_W-1:0] cmp_in_head_group,
    input  wire [       `GBF_NAPPE_W-1:0] cmp_in_head_nappe,
    input  wire [        `GBF_LINE_W-1:0] cmp_in_head_line,
    input  wire                           cmp_hdr_go,
    input  wire [         `GBF_VOL_W-1:0] cmp_hdr_volume,
    input  wire                           cmp_hdr_complete,
    input  wire [        `GBF_MODE_W-1:0] cmp_hdr_mode,
    input  wire [      `GBF_EVENTS_W-1:0] cmp_hdr_events,
    input  wire [       `GBF_LINES_W-1:0] cmp_hdr_lines,
    input  wire [      `GBF_NAPPES_W-1:0] cmp_hdr_nappes,
    input  wire [    `GBF_MAX_GROUPS-1:0] cmp_hdr_valid,
    output wire                           cmp_hdr_busy,
    input  wire                           cmp_slot_free,
    input  wire [    `GBF_CMP_SLOT_W-1:0] cmp_slot_fill,
    output wire                           cmp_slot_open,
    output wire                           cmp_slot_close,
    output wire                           cmp_slot_header,
    output wire [  `GBF_CMP_OFFSET_W-1:0] cmp_slot_block,
    output wire [      `GBF_EVT_ID_W-1:0] cmp_slot_id,
    output wire [     `GBF_CMP_BEATS-1:0] cmp_slot_mask,
    output wire                           cmp_buf_wr_en,
    output wire [`GBF_CMP_BUF_ADDR_W-1:0] cmp_buf_wr_addr,
    output wire [    `GBF_AXI_DATA_W-1:0] cmp_buf_wr_data,
    output wire                           cmp_wr_fin_valid,
    output wire [       `GBF_GROUP_W-1:0] cmp_wr_fin_group,
    output wire [       `GBF_NAPPE_W-1:0] cmp_wr_fin_nappe,
    output wire [        `GBF_LINE_W-1:0] cmp_wr_fin_line,
    output wire [         `GBF_VOX_W-1:0] cmp_wr_fin_voxel
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_regs.vh"

  localparam integer BEAT_W = `GBF_AXI_DATA_W;
  localparam integer BEATS = `GBF_CMP_BEATS;
  localparam integer BEAT_INDEX_W = `GBF_CMP_BEAT_W;
  localparam integer BYTE_W = `GBF_CMP_BYTE_W;
  localparam integer LANE_W = BYTE_W - BEAT_INDEX_W;
  localparam integer OFFSET_W = `GBF_CMP_OFFSET_W;
  localparam integer EVT_W = GBF_EVT_ID_W;
  localparam integer WORD_W = GBF_CMP_HDR_WORD_W;
  localparam integer EVENTS_W = `GBF_EVENTS_W;
  localparam integer MODE_W = `GBF_MODE_W;
  localparam integer LINES_W = `GBF_LINES_W;
  localparam integer NAPPES_W = `GBF_NAPPES_W;
  localparam integer VALID_LOW_INDEX = GBF_CMP_HDR_VALID_BEAT;
  localparam integer VALID_HIGH_INDEX = GBF_CMP_HDR_VALID_BEAT + 1;
  localparam [BEAT_INDEX_W-1:0] VALID_LOW_BEAT = VALID_LOW_INDEX[BEAT_INDEX_W-1:0];
  localparam [BEAT_INDEX_W-1:0] VALID_HIGH_BEAT = VALID_HIGH_INDEX[BEAT_INDEX_W-1:0];
  localparam [BEATS-1:0] HDR_MASK = (1 << 0) | (1 << VALID_LOW_INDEX) | (1 << VALID_HIGH_INDEX);

  // Header beats
  localparam integer HDR_STATE_W = 2;
  localparam [HDR_STATE_W-1:0] HDR_IDLE = 0;
  localparam [HDR_STATE_W-1:0] HDR_WORDS = 1;
  localparam [HDR_STATE_W-1:0] HDR_VALID_LOW = 2;
  localparam [HDR_STATE_W-1:0] HDR_VALID_HIGH = 3;

  // Open chunk
  reg                     cmp_open;
  reg  [    OFFSET_W-1:0] cmp_open_block;
  reg  [       EVT_W-1:0] cmp_open_id;
  reg  [       BEATS-1:0] cmp_open_mask;
  reg  [      BEAT_W-1:0] cmp_beat;
  reg  [BEAT_INDEX_W-1:0] cmp_beat_index;
  reg                     cmp_beat_dirty;
  reg  [ HDR_STATE_W-1:0] cmp_hdr_state;

  // Decisions of this clock
  wire                    cmp_head_drop;
  wire                    cmp_open_dead;
  wire                    cmp_head_other;
  wire                    cmp_head_new_beat;
  wire                    cmp_head_take;
  wire                    cmp_head_ends;
  wire                    cmp_flush_only;
  wire [BEAT_INDEX_W-1:0] cmp_head_beat;
  reg  [      BEAT_W-1:0] cmp_beat_merged;
  wire                    cmp_close_data;
  reg                     cmp_wr_en;
  reg  [BEAT_INDEX_W-1:0] cmp_wr_beat;
  reg  [      BEAT_W-1:0] cmp_wr_data;
  wire [      WORD_W-1:0] cmp_hdr_word2;
  wire [      WORD_W-1:0] cmp_hdr_word3;
  wire                    cmp_head_beat_ends;
  wire [       BEATS-1:0] cmp_head_bit;
  wire [       BEATS-1:0] cmp_index_bit;

  assign cmp_head_beat = cmp_in_head_byte[BYTE_W-1:LANE_W];

  // Voxels of an aborted event, or all voxels after an AXI error, are dropped
  assign cmp_head_drop = cmp_in_head_valid && (cmp_wr_drop || cmp_wr_aborted[cmp_in_head_id]);
  assign cmp_open_dead = cmp_open && (cmp_wr_drop || cmp_wr_aborted[cmp_open_id]);

  assign cmp_head_other = cmp_open &&
      (cmp_in_head_block != cmp_open_block || cmp_in_head_id != cmp_open_id);
  assign cmp_head_new_beat = cmp_beat_dirty && cmp_head_beat != cmp_beat_index;

  // A voxel lands when its chunk is open, or a slot is free to open it
  assign cmp_head_take = cmp_wr_enable && cmp_in_head_valid && !cmp_head_drop && !cmp_open_dead &&
      (cmp_hdr_state == HDR_IDLE) &&
      (cmp_open ? (!cmp_head_other && !cmp_head_new_beat) : cmp_slot_free);
  assign cmp_head_ends = cmp_in_head_last || (&cmp_in_head_byte);
  assign cmp_head_beat_ends = cmp_head_ends || (&cmp_in_head_byte[LANE_W-1:0]);
  assign cmp_head_bit = {{(BEATS - 1) {1'b0}}, 1'b1} << cmp_head_beat;
  assign cmp_index_bit = {{(BEATS - 1) {1'b0}}, 1'b1} << cmp_beat_index;

  // Close the chunk before a voxel of another chunk, and flush a beat before a skipped one
  assign cmp_flush_only = cmp_wr_enable && cmp_in_head_valid && !cmp_head_drop && !cmp_open_dead &&
      cmp_open && (cmp_head_other || cmp_head_new_beat);
  assign cmp_close_data = (cmp_head_take && cmp_head_ends) || (cmp_flush_only && cmp_head_other);

  // Merge the voxel into the current beat
  always @(*) begin
    cmp_beat_merged = cmp_beat_dirty ? cmp_beat : {BEAT_W{1'b0}};
    cmp_beat_merged[cmp_in_head_byte[LANE_W-1:0]*`GBF_VOX_W+:`GBF_VOX_W] = cmp_in_head_data;
  end

  // Header words 2 and 3
  assign cmp_hdr_word2 = {
    {(WORD_W - GBF_CMP_HDR_EVENTS_LSB - EVENTS_W) {1'b0}},
    cmp_hdr_events,
    {(GBF_CMP_HDR_EVENTS_LSB - GBF_CMP_HDR_MODE_LSB - MODE_W) {1'b0}},
    cmp_hdr_mode,
    {(GBF_CMP_HDR_MODE_LSB - 1) {1'b0}},
    cmp_hdr_complete
  };
  assign cmp_hdr_word3 = {
    {(WORD_W - GBF_CMP_HDR_NAPPES_LSB - NAPPES_W) {1'b0}},
    cmp_hdr_nappes,
    {(GBF_CMP_HDR_NAPPES_LSB - LINES_W) {1'b0}},
    cmp_hdr_lines
  };

  // Beat written into the slot buffer
  always @(*) begin
    cmp_wr_en   = 1'b0;
    cmp_wr_beat = cmp_beat_index;
    cmp_wr_data = cmp_beat;
    case (cmp_hdr_state)
      HDR_WORDS: begin
        cmp_wr_en = 1'b1;
        cmp_wr_beat = {BEAT_INDEX_W{1'b0}};
        cmp_wr_data = {
          cmp_hdr_word3,
          cmp_hdr_word2,
          {(WORD_W - `GBF_VOL_W) {1'b0}},
          cmp_hdr_volume,
          GBF_VOL_MAGIC
        };
      end
      HDR_VALID_LOW: begin
        cmp_wr_en   = 1'b1;
        cmp_wr_beat = VALID_LOW_BEAT;
        cmp_wr_data = cmp_hdr_valid[BEAT_W-1:0];
      end
      HDR_VALID_HIGH: begin
        cmp_wr_en   = 1'b1;
        cmp_wr_beat = VALID_HIGH_BEAT;
        cmp_wr_data = cmp_hdr_valid[2*BEAT_W-1:BEAT_W];
      end
      default: begin
        if (cmp_flush_only) begin
          cmp_wr_en = cmp_beat_dirty;
        end else if (cmp_head_take && cmp_head_beat_ends) begin
          cmp_wr_en   = 1'b1;
          cmp_wr_beat = cmp_head_beat;
          cmp_wr_data = cmp_beat_merged;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_open <= 1'b0;
      cmp_open_block <= {OFFSET_W{1'b0}};
      cmp_open_id <= {EVT_W{1'b0}};
      cmp_open_mask <= {BEATS{1'b0}};
      cmp_beat <= {BEAT_W{1'b0}};
      cmp_beat_index <= {BEAT_INDEX_W{1'b0}};
      cmp_beat_dirty <= 1'b0;
      cmp_hdr_state <= HDR_IDLE;
    end else begin
      case (cmp_hdr_state)
        HDR_WORDS: cmp_hdr_state <= HDR_VALID_LOW;
        HDR_VALID_LOW: cmp_hdr_state <= HDR_VALID_HIGH;
        HDR_VALID_HIGH: cmp_hdr_state <= HDR_IDLE;
        default: begin
          if (cmp_hdr_go && !cmp_open && cmp_slot_free) cmp_hdr_state <= HDR_WORDS;
        end
      endcase

      if (cmp_open_dead) begin
        // Forget a partial chunk of an aborted event
        cmp_open <= 1'b0;
        cmp_beat_dirty <= 1'b0;
      end else if (cmp_flush_only) begin
        cmp_beat_dirty <= 1'b0;
        if (cmp_beat_dirty) cmp_open_mask[cmp_beat_index] <= 1'b1;
        if (cmp_head_other) cmp_open <= 1'b0;
      end else if (cmp_head_take) begin
        if (!cmp_open) begin
          cmp_open_block <= cmp_in_head_block;
          cmp_open_id <= cmp_in_head_id;
        end
        cmp_open <= !cmp_head_ends;
        if (cmp_head_beat_ends) begin
          cmp_beat_dirty <= 1'b0;
        end else begin
          cmp_beat_dirty <= 1'b1;
          cmp_beat <= cmp_beat_merged;
        end
        cmp_beat_index <= cmp_head_beat;
        cmp_open_mask <= (cmp_open ? cmp_open_mask : {BEATS{1'b0}}) |
            (cmp_head_beat_ends ? cmp_head_bit : {BEATS{1'b0}});
      end
    end
  end

  assign cmp_in_pop = cmp_head_take || cmp_head_drop;
  assign cmp_hdr_busy = cmp_hdr_state != HDR_IDLE;

  assign cmp_slot_open = cmp_open;
  assign cmp_slot_close = cmp_close_data || (cmp_hdr_state == HDR_VALID_HIGH);
  assign cmp_slot_header = cmp_hdr_state == HDR_VALID_HIGH;
  assign cmp_slot_block = cmp_open ? cmp_open_block : cmp_in_head_block;
  assign cmp_slot_id = (cmp_hdr_state == HDR_VALID_HIGH) ? {EVT_W{1'b0}} :
      (cmp_open ? cmp_open_id : cmp_in_head_id);
  assign cmp_slot_mask = (cmp_hdr_state == HDR_VALID_HIGH) ? HDR_MASK :
      (cmp_open ? cmp_open_mask : {BEATS{1'b0}}) |
      ((cmp_head_take && cmp_head_beat_ends) ? cmp_head_bit : {BEATS{1'b0}}) |
      ((cmp_flush_only && cmp_beat_dirty) ? cmp_index_bit : {BEATS{1'b0}});

  // Every voxel that lands in a beat is a final voxel
  assign cmp_wr_fin_valid = cmp_head_take;
  assign cmp_wr_fin_group = cmp_in_head_group;
  assign cmp_wr_fin_nappe = cmp_in_head_nappe;
  assign cmp_wr_fin_line = cmp_in_head_line;
  assign cmp_wr_fin_voxel = cmp_in_head_data;

  assign cmp_buf_wr_en = cmp_wr_en;
  assign cmp_buf_wr_addr = {cmp_slot_fill, cmp_wr_beat};
  assign cmp_buf_wr_data = cmp_wr_data;

endmodule
