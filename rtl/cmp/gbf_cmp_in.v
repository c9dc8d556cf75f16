// Memory writer input stage
`include "gbf_build.vh"

module gbf_cmp_in (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [     `GBF_LINES_W-1:0] cfg_lines,
    input  wire [    `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire                         seq_vol_start,
    input  wire                         seq_evt_start,
    input  wire                         seq_evt_abort,
    input  wire [    `GBF_EVT_ID_W-1:0] seq_evt_id,
    input  wire [     `GBF_GROUP_W-1:0] seq_evt_brick,
    input  wire [      `GBF_PASS_W-1:0] seq_evt_pass,
    input  wire                         env_vox_valid,
    input  wire [       `GBF_VOX_W-1:0] env_vox_data,
    input  wire [     `GBF_NAPPE_W-1:0] env_vox_nappe,
    input  wire [      `GBF_LINE_W-1:0] env_vox_line,
    input  wire [    `GBF_EVT_ID_W-1:0] env_vox_evt_id,
    input  wire                         env_vox_last,
    output wire [  `GBF_CMP_ROOM_W-1:0] cmp_room,
    output wire [  `GBF_MAX_EVENTS-1:0] cmp_in_aborted,
    output wire                         cmp_in_pending,
    output wire                         cmp_in_busy,
    output wire                         cmp_in_head_valid,
    input  wire                         cmp_in_pop,
    output wire [       `GBF_VOX_W-1:0] cmp_in_head_data,
    output wire [    `GBF_EVT_ID_W-1:0] cmp_in_head_id,
    output wire                         cmp_in_head_last,
    output wire [      `GBF_PASS_W-1:0] cmp_in_head_pass,
    output wire [`GBF_CMP_OFFSET_W-1:0] cmp_in_head_block,
    output wire [  `GBF_CMP_BYTE_W-1:0] cmp_in_head_byte,
    output wire [     `GBF_GROUP_W-1:0] cmp_in_head_group,
    output wire [     `GBF_NAPPE_W-1:0] cmp_in_head_nappe,
    output wire [      `GBF_LINE_W-1:0] cmp_in_head_line
);

  `include "gbf_params.vh"

  localparam integer RING = 4;
  localparam integer RING_W = $clog2(RING);
  localparam integer DEPTH = GBF_CMP_FIFO_DEPTH;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = PTR_W + 1;
  localparam integer VOX_W = `GBF_VOX_W;
  localparam integer PASS_W = `GBF_PASS_W;
  localparam integer OFFSET_W = `GBF_CMP_OFFSET_W;
  localparam integer BYTE_W = `GBF_CMP_BYTE_W;
  localparam integer BRICK_BYTES_W = $clog2(GBF_MAX_LINES * GBF_MAX_NAPPES) + 1;
  localparam integer BLOCKS_W = BRICK_BYTES_W - BYTE_W;
  localparam integer BASE_W = GBF_GROUP_W + BLOCKS_W;

  // FIFO entry: {data, event ID, last, pass, block, byte, group, nappe, line}
  localparam integer LINE_LSB = 0;
  localparam integer NAPPE_LSB = LINE_LSB + GBF_LINE_W;
  localparam integer GROUP_LSB = NAPPE_LSB + GBF_NAPPE_W;
  localparam integer BYTE_LSB = GROUP_LSB + GBF_GROUP_W;
  localparam integer BLOCK_LSB = BYTE_LSB + BYTE_W;
  localparam integer PASS_LSB = BLOCK_LSB + OFFSET_W;
  localparam integer LAST_BIT = PASS_LSB + PASS_W;
  localparam integer ID_LSB = LAST_BIT + 1;
  localparam integer DATA_LSB = ID_LSB + GBF_EVT_ID_W;
  localparam integer ENTRY_W = DATA_LSB + VOX_W;
  localparam [CNT_W-1:0] FULL = DEPTH[CNT_W-1:0];

  // Brick size in 256-byte blocks
  reg     [  BRICK_BYTES_W-1:0] cmp_brick_bytes;
  reg     [       BLOCKS_W-1:0] cmp_brick_blocks;

  // Recent events
  reg     [           RING-1:0] cmp_ring_used;
  reg     [           RING-1:0] cmp_ring_pending;
  reg     [           RING-1:0] cmp_ring_aborted;
  reg     [   GBF_EVT_ID_W-1:0] cmp_ring_id           [0:RING-1];
  reg     [    GBF_GROUP_W-1:0] cmp_ring_brick        [0:RING-1];
  reg     [         PASS_W-1:0] cmp_ring_pass         [0:RING-1];
  reg     [         BASE_W-1:0] cmp_ring_base         [0:RING-1];
  reg     [           RING-1:0] cmp_ring_base_due;
  reg     [         RING_W-1:0] cmp_ring_wr;
  reg     [         RING_W-1:0] cmp_ring_last;
  reg     [         RING_W-1:0] cmp_ring_age          [0:RING-1];
  reg     [`GBF_MAX_EVENTS-1:0] cmp_abort_map;

  // Input pipeline
  reg                           cmp_vox_valid_s1;
  reg     [          VOX_W-1:0] cmp_vox_data_s1;
  reg     [    GBF_NAPPE_W-1:0] cmp_vox_nappe_s1;
  reg     [     GBF_LINE_W-1:0] cmp_vox_line_s1;
  reg     [   GBF_EVT_ID_W-1:0] cmp_vox_id_s1;
  reg                           cmp_vox_last_s1;
  reg                           cmp_vox_valid_s2;
  reg     [          VOX_W-1:0] cmp_vox_data_s2;
  reg     [   GBF_EVT_ID_W-1:0] cmp_vox_id_s2;
  reg                           cmp_vox_last_s2;
  reg     [         PASS_W-1:0] cmp_vox_pass_s2;
  reg     [         BASE_W-1:0] cmp_vox_base_s2;
  reg     [       OFFSET_W-1:0] cmp_vox_offset_s2;
  reg     [    GBF_GROUP_W-1:0] cmp_vox_group_s2;
  reg     [    GBF_NAPPE_W-1:0] cmp_vox_nappe_s2;
  reg     [     GBF_LINE_W-1:0] cmp_vox_line_s2;

  // FIFO
  reg     [          PTR_W-1:0] cmp_fifo_wr;
  reg     [          PTR_W-1:0] cmp_fifo_rd;
  reg     [          CNT_W-1:0] cmp_fifo_count;
  reg                           cmp_fifo_out_valid;
  wire                          cmp_fifo_push;
  wire                          cmp_fifo_read;
  wire    [        ENTRY_W-1:0] cmp_fifo_wr_data;
  wire    [        ENTRY_W-1:0] cmp_fifo_rd_data;
  wire    [          CNT_W-1:0] cmp_fifo_used;

  // Ring look-up of the voxel's event
  reg                           cmp_hit_s1;
  reg     [         RING_W-1:0] cmp_hit_slot_s1;
  // Offsets and blocks of a valid configuration fit 16 bits, so the top bits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  BRICK_BYTES_W-1:0] cmp_offset_product_s1;
  wire    [         BASE_W-1:0] cmp_block_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [       OFFSET_W-1:0] cmp_offset_s1;
  integer                       slot;

  // Derive the brick size from the working set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_brick_bytes  <= {BRICK_BYTES_W{1'b0}};
      cmp_brick_blocks <= {BLOCKS_W{1'b0}};
    end else begin
      cmp_brick_bytes <= cfg_lines * cfg_nappes;
      cmp_brick_blocks <= cmp_brick_bytes[BRICK_BYTES_W-1:BYTE_W] +
          {{(BLOCKS_W - 1) {1'b0}}, |cmp_brick_bytes[BYTE_W-1:0]};
    end
  end

  // Find the voxel's event among the recent starts
  always @(*) begin
    cmp_hit_s1 = 1'b0;
    cmp_hit_slot_s1 = {RING_W{1'b0}};
    for (slot = 0; slot < RING; slot = slot + 1) begin
      if (cmp_ring_used[slot] && cmp_ring_id[slot] == cmp_vox_id_s1) begin
        cmp_hit_s1 = 1'b1;
        cmp_hit_slot_s1 = slot[RING_W-1:0];
      end
    end
  end

  // Starts since each slot's own, zero for the latest
  always @(*) begin
    for (slot = 0; slot < RING; slot = slot + 1) begin
      cmp_ring_age[slot] = cmp_ring_last - slot[RING_W-1:0];
    end
  end

  assign cmp_offset_product_s1 = cmp_vox_nappe_s1 * cfg_lines;
  assign cmp_offset_s1 = cmp_offset_product_s1[OFFSET_W-1:0] +
      {{(OFFSET_W - GBF_LINE_W) {1'b0}}, cmp_vox_line_s1};

  // Track started, finished and aborted events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_ring_used <= {RING{1'b0}};
      cmp_ring_pending <= {RING{1'b0}};
      cmp_ring_aborted <= {RING{1'b0}};
      cmp_ring_base_due <= {RING{1'b0}};
      cmp_ring_wr <= {RING_W{1'b0}};
      cmp_ring_last <= {RING_W{1'b0}};
      cmp_abort_map <= {`GBF_MAX_EVENTS{1'b0}};
      for (slot = 0; slot < RING; slot = slot + 1) begin
        cmp_ring_id[slot] <= {GBF_EVT_ID_W{1'b0}};
        cmp_ring_brick[slot] <= {GBF_GROUP_W{1'b0}};
        cmp_ring_pass[slot] <= {PASS_W{1'b0}};
        cmp_ring_base[slot] <= {BASE_W{1'b0}};
      end
    end else begin
      // Brick base one clock after the start
      for (slot = 0; slot < RING; slot = slot + 1) begin
        if (cmp_ring_base_due[slot]) begin
          cmp_ring_base[slot] <= cmp_ring_brick[slot] * cmp_brick_blocks;
        end
      end
      cmp_ring_base_due <= {RING{1'b0}};

      // Close an event at its last voxel, and every older event at a voxel of a later one
      if (cmp_vox_valid_s1 && cmp_hit_s1) begin
        for (slot = 0; slot < RING; slot = slot + 1) begin
          if (cmp_ring_age[slot] > cmp_ring_age[cmp_hit_slot_s1]) cmp_ring_pending[slot] <= 1'b0;
        end
        if (cmp_vox_last_s1) cmp_ring_pending[cmp_hit_slot_s1] <= 1'b0;
      end

      if (seq_evt_abort) begin
        cmp_abort_map[seq_evt_id] <= 1'b1;
        if (cmp_ring_id[cmp_ring_last] == seq_evt_id) begin
          cmp_ring_aborted[cmp_ring_last] <= 1'b1;
          cmp_ring_pending[cmp_ring_last] <= 1'b0;
        end
      end

      if (seq_evt_start) begin
        cmp_abort_map[seq_evt_id] <= 1'b0;
        cmp_ring_used[cmp_ring_wr] <= 1'b1;
        cmp_ring_pending[cmp_ring_wr] <= 1'b1;
        cmp_ring_aborted[cmp_ring_wr] <= 1'b0;
        cmp_ring_id[cmp_ring_wr] <= seq_evt_id;
        cmp_ring_brick[cmp_ring_wr] <= seq_evt_brick;
        cmp_ring_pass[cmp_ring_wr] <= seq_evt_pass;
        cmp_ring_base_due[cmp_ring_wr] <= 1'b1;
        cmp_ring_last <= cmp_ring_wr;
        cmp_ring_wr <= cmp_ring_wr + 1'b1;
      end

      // A new volume forgets the last one's events
      if (seq_vol_start) begin
        cmp_ring_pending <= {RING{1'b0}};
      end
    end
  end

  // Register the voxel, then look up its event and place it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_vox_valid_s1  <= 1'b0;
      cmp_vox_data_s1   <= {VOX_W{1'b0}};
      cmp_vox_nappe_s1  <= {GBF_NAPPE_W{1'b0}};
      cmp_vox_line_s1   <= {GBF_LINE_W{1'b0}};
      cmp_vox_id_s1     <= {GBF_EVT_ID_W{1'b0}};
      cmp_vox_last_s1   <= 1'b0;
      cmp_vox_valid_s2  <= 1'b0;
      cmp_vox_data_s2   <= {VOX_W{1'b0}};
      cmp_vox_id_s2     <= {GBF_EVT_ID_W{1'b0}};
      cmp_vox_last_s2   <= 1'b0;
      cmp_vox_pass_s2   <= {PASS_W{1'b0}};
      cmp_vox_base_s2   <= {BASE_W{1'b0}};
      cmp_vox_offset_s2 <= {OFFSET_W{1'b0}};
      cmp_vox_group_s2  <= {GBF_GROUP_W{1'b0}};
      cmp_vox_nappe_s2  <= {GBF_NAPPE_W{1'b0}};
      cmp_vox_line_s2   <= {GBF_LINE_W{1'b0}};
    end else begin
      cmp_vox_valid_s1 <= env_vox_valid;
      cmp_vox_data_s1 <= env_vox_data;
      cmp_vox_nappe_s1 <= env_vox_nappe;
      cmp_vox_line_s1 <= env_vox_line;
      cmp_vox_id_s1 <= env_vox_evt_id;
      cmp_vox_last_s1 <= env_vox_last;

      cmp_vox_valid_s2  <= cmp_vox_valid_s1 && cmp_hit_s1 && !cmp_ring_aborted[cmp_hit_slot_s1] &&
          !cmp_abort_map[cmp_vox_id_s1];
      cmp_vox_data_s2 <= cmp_vox_data_s1;
      cmp_vox_id_s2 <= cmp_vox_id_s1;
      cmp_vox_last_s2 <= cmp_vox_last_s1;
      cmp_vox_pass_s2 <= cmp_ring_pass[cmp_hit_slot_s1];
      cmp_vox_base_s2 <= cmp_ring_base[cmp_hit_slot_s1];
      cmp_vox_offset_s2 <= cmp_offset_s1;
      cmp_vox_group_s2 <= cmp_ring_brick[cmp_hit_slot_s1];
      cmp_vox_nappe_s2 <= cmp_vox_nappe_s1;
      cmp_vox_line_s2 <= cmp_vox_line_s1;
    end
  end

  assign cmp_block_s2 = cmp_vox_base_s2 +
      {{(BASE_W - OFFSET_W + BYTE_W) {1'b0}}, cmp_vox_offset_s2[OFFSET_W-1:BYTE_W]};

  // Push kept voxels. The room gate upstream keeps a voxel from ever finding the FIFO full
  assign cmp_fifo_push = cmp_vox_valid_s2 && (cmp_fifo_count != FULL);
  assign cmp_fifo_wr_data = {
    cmp_vox_data_s2,
    cmp_vox_id_s2,
    cmp_vox_last_s2,
    cmp_vox_pass_s2,
    cmp_block_s2[OFFSET_W-1:0],
    cmp_vox_offset_s2[BYTE_W-1:0],
    cmp_vox_group_s2,
    cmp_vox_nappe_s2,
    cmp_vox_line_s2
  };

  // Read ahead into the output word whenever it is free or being taken
  assign cmp_fifo_read = (cmp_fifo_count != {CNT_W{1'b0}}) && (!cmp_fifo_out_valid || cmp_in_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_fifo_wr <= {PTR_W{1'b0}};
      cmp_fifo_rd <= {PTR_W{1'b0}};
      cmp_fifo_count <= {CNT_W{1'b0}};
      cmp_fifo_out_valid <= 1'b0;
    end else begin
      if (cmp_fifo_push) cmp_fifo_wr <= cmp_fifo_wr + 1'b1;
      if (cmp_fifo_read) cmp_fifo_rd <= cmp_fifo_rd + 1'b1;
      cmp_fifo_count <= cmp_fifo_count + {{(CNT_W - 1) {1'b0}}, cmp_fifo_push} -
          {{(CNT_W - 1) {1'b0}}, cmp_fifo_read};
      if (cmp_fifo_read) cmp_fifo_out_valid <= 1'b1;
      else if (cmp_in_pop) cmp_fifo_out_valid <= 1'b0;
    end
  end

  gbf_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo_ram (
      .clk    (clk),
      .wr_en  (cmp_fifo_push),
      .wr_addr(cmp_fifo_wr),
      .wr_data(cmp_fifo_wr_data),
      .rd_en  (cmp_fifo_read),
      .rd_addr(cmp_fifo_rd),
      .rd_data(cmp_fifo_rd_data)
  );

  // Free entries, counting the voxels still in the input registers
  assign cmp_fifo_used = cmp_fifo_count + {{(CNT_W - 1) {1'b0}}, cmp_vox_valid_s1} +
      {{(CNT_W - 1) {1'b0}}, cmp_vox_valid_s2};
  assign cmp_room = (cmp_fifo_used >= FULL) ? {`GBF_CMP_ROOM_W{1'b0}} : (FULL - cmp_fifo_used);

  assign cmp_in_aborted = cmp_abort_map;
  assign cmp_in_pending = |cmp_ring_pending;
  assign cmp_in_busy = cmp_vox_valid_s1 || cmp_vox_valid_s2 || cmp_fifo_out_valid ||
      (cmp_fifo_count != {CNT_W{1'b0}});

  assign cmp_in_head_valid = cmp_fifo_out_valid;
  assign cmp_in_head_data = cmp_fifo_rd_data[DATA_LSB+:VOX_W];
  assign cmp_in_head_id = cmp_fifo_rd_data[ID_LSB+:GBF_EVT_ID_W];
  assign cmp_in_head_last = cmp_fifo_rd_data[LAST_BIT];
  assign cmp_in_head_pass = cmp_fifo_rd_data[PASS_LSB+:PASS_W];
  assign cmp_in_head_block = cmp_fifo_rd_data[BLOCK_LSB+:OFFSET_W];
  assign cmp_in_head_byte = cmp_fifo_rd_data[BYTE_LSB+:BYTE_W];
  assign cmp_in_head_group = cmp_fifo_rd_data[GROUP_LSB+:GBF_GROUP_W];
  assign cmp_in_head_nappe = cmp_fifo_rd_data[NAPPE_LSB+:GBF_NAPPE_W];
  assign cmp_in_head_line = cmp_fifo_rd_data[LINE_LSB+:GBF_LINE_W];

endmodule
