// Memory writer AXI4 bursts and in-flight table
`include "gbf_build.vh"

module gbf_cmp_axi (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [   `GBF_CMP_BLOCK_W-1:0] cmp_vol_block,
    input  wire                           cmp_vol_clear,
    output wire                           cmp_slot_free,
    output wire [    `GBF_CMP_SLOT_W-1:0] cmp_slot_fill,
    input  wire                           cmp_slot_close,
    input  wire                           cmp_slot_header,
    input  wire [  `GBF_CMP_OFFSET_W-1:0] cmp_slot_block,
    input  wire [      `GBF_EVT_ID_W-1:0] cmp_slot_id,
    input  wire [     `GBF_CMP_BEATS-1:0] cmp_slot_mask,
    input  wire                           cmp_buf_wr_en,
    input  wire [`GBF_CMP_BUF_ADDR_W-1:0] cmp_buf_wr_addr,
    input  wire [    `GBF_AXI_DATA_W-1:0] cmp_buf_wr_data,
    input  wire                           cmp_err_ext,
    output wire                           cmp_err,
    output wire                           cmp_err_pulse,
    output wire                           cmp_axi_idle,
    output wire                           cmp_hdr_done,
    output wire                           cmp_rec_valid,
    input  wire                           cmp_rec_ready,
    output wire [         `GBF_REC_W-1:0] cmp_rec_data,
    output wire                           m_axi_awvalid,
    input  wire                           m_axi_awready,
    output wire [      `GBF_AXI_ID_W-1:0] m_axi_awid,
    output wire [    `GBF_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire                           m_axi_wvalid,
    input  wire                           m_axi_wready,
    output wire [    `GBF_AXI_DATA_W-1:0] m_axi_wdata,
    output wire                           m_axi_wlast,
    input  wire                           m_axi_bvalid,
    output wire                           m_axi_bready,
    input  wire [      `GBF_AXI_ID_W-1:0] m_axi_bid,
    input  wire [    `GBF_AXI_RESP_W-1:0] m_axi_bresp
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"

  localparam integer SLOT_W = `GBF_CMP_SLOT_W;
  localparam integer SLOTS = 1 << SLOT_W;
  localparam integer ENTRY_W = `GBF_AXI_ID_W;
  localparam integer ENTRIES = 1 << ENTRY_W;
  localparam integer BLOCK_W = `GBF_CMP_BLOCK_W;
  localparam integer OFFSET_W = `GBF_CMP_OFFSET_W;
  localparam integer EVT_W = GBF_EVT_ID_W;
  localparam integer BEATS = `GBF_CMP_BEATS;
  localparam integer BEAT_INDEX_W = `GBF_CMP_BEAT_W;
  localparam integer BUF_ADDR_W = `GBF_CMP_BUF_ADDR_W;
  localparam integer BEAT_W = `GBF_AXI_DATA_W;
  localparam integer LAST_BEAT_INDEX = BEATS - 1;
  localparam [SLOT_W:0] SLOTS_ALL = SLOTS[SLOT_W:0];
  localparam [BEAT_INDEX_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_INDEX_W-1:0];

  // Slot ring: closed chunks waiting for AW, then for their W beats
  reg     [     BLOCK_W-1:0] cmp_slot_addr    [  0:SLOTS-1];
  reg     [       EVT_W-1:0] cmp_slot_evt     [  0:SLOTS-1];
  reg     [       BEATS-1:0] cmp_slot_beats   [  0:SLOTS-1];
  reg     [       SLOTS-1:0] cmp_slot_hdr;
  reg     [       SLOTS-1:0] cmp_slot_kill;
  reg     [      SLOT_W-1:0] cmp_fill_ptr;
  reg     [      SLOT_W-1:0] cmp_aw_ptr;
  reg     [      SLOT_W-1:0] cmp_w_ptr;
  reg     [        SLOT_W:0] cmp_used;
  reg     [        SLOT_W:0] cmp_wait_aw;
  wire    [        SLOT_W:0] cmp_wait_w;

  // In-flight write table, indexed by AWID
  reg     [     ENTRIES-1:0] cmp_tbl_valid;
  reg     [     BLOCK_W-1:0] cmp_tbl_addr     [0:ENTRIES-1];
  reg     [       EVT_W-1:0] cmp_tbl_evt      [0:ENTRIES-1];
  reg     [     ENTRIES-1:0] cmp_tbl_hdr;
  reg                        cmp_tbl_has_free;
  reg     [     ENTRY_W-1:0] cmp_tbl_free;
  reg                        cmp_tbl_hit;

  // AW channel
  reg                        cmp_aw_valid;
  reg     [     BLOCK_W-1:0] cmp_aw_block;
  reg     [     ENTRY_W-1:0] cmp_aw_id;
  wire                       cmp_aw_skip;
  wire                       cmp_aw_issue;

  // W channel
  reg                        cmp_w_valid;
  reg     [      SLOT_W-1:0] cmp_w_slot;
  reg     [BEAT_INDEX_W-1:0] cmp_w_beat;
  reg                        cmp_w_keep;
  wire                       cmp_w_fire;
  wire                       cmp_w_finish;
  wire                       cmp_w_kill_free;
  wire    [      SLOT_W-1:0] cmp_w_next_ptr;
  reg                        cmp_buf_rd_en;
  reg     [  BUF_ADDR_W-1:0] cmp_buf_rd_addr;
  wire    [      SLOT_W-1:0] cmp_buf_rd_slot;
  wire    [BEAT_INDEX_W-1:0] cmp_buf_rd_beat;
  wire    [      BEAT_W-1:0] cmp_buf_rd_data;

  // B channel, error and record
  wire                       cmp_b_fire;
  wire                       cmp_b_error;
  wire                       cmp_err_any;
  reg                        cmp_err_r;
  reg                        cmp_err_pulse_r;
  reg                        cmp_hdr_done_r;
  reg                        cmp_rec_valid_r;
  reg     [   GBF_REC_W-1:0] cmp_rec_data_r;
  integer                    entry;

  assign cmp_wait_w = cmp_used - cmp_wait_aw;

  // Lowest free entry, and any entry that holds the next chunk's block
  always @(*) begin
    cmp_tbl_has_free = 1'b0;
    cmp_tbl_free = {ENTRY_W{1'b0}};
    cmp_tbl_hit = 1'b0;
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (!cmp_tbl_valid[entry]) begin
        cmp_tbl_has_free = 1'b1;
        cmp_tbl_free = entry[ENTRY_W-1:0];
      end
      if (cmp_tbl_valid[entry] && cmp_tbl_addr[entry] == cmp_slot_addr[cmp_aw_ptr]) begin
        cmp_tbl_hit = 1'b1;
      end
    end
  end

  // Kill waiting chunks after an error of either engine. The compounding engine's
  // flag is used as it comes, because the own flag follows it one clock later.
  assign cmp_err_any = cmp_err_r || cmp_err_ext;

  // Present an AW only for a complete chunk whose block has no write in flight
  assign cmp_aw_skip = (cmp_wait_aw != 0) && cmp_err_any && !cmp_slot_hdr[cmp_aw_ptr];
  assign cmp_aw_issue = (cmp_wait_aw != 0) && !cmp_aw_valid && !cmp_aw_skip &&
      cmp_tbl_has_free && !cmp_tbl_hit;

  // W beats of presented chunks, back to back
  assign cmp_w_fire = cmp_w_valid && m_axi_wready;
  assign cmp_w_finish = cmp_w_fire && (cmp_w_beat == LAST_BEAT);
  assign cmp_w_kill_free = !cmp_w_valid && (cmp_wait_w != 0) && cmp_slot_kill[cmp_w_ptr];
  assign cmp_w_next_ptr = cmp_w_ptr + 1'b1;

  always @(*) begin
    cmp_buf_rd_en   = 1'b0;
    cmp_buf_rd_addr = {cmp_w_slot, cmp_w_beat + 1'b1};
    if (cmp_w_fire && !cmp_w_finish) begin
      cmp_buf_rd_en = 1'b1;
    end else if (!cmp_w_valid && (cmp_wait_w != 0) && !cmp_slot_kill[cmp_w_ptr]) begin
      cmp_buf_rd_en   = 1'b1;
      cmp_buf_rd_addr = {cmp_w_ptr, {BEAT_INDEX_W{1'b0}}};
    end else if (cmp_w_finish && (cmp_wait_w > 1) && !cmp_slot_kill[cmp_w_next_ptr]) begin
      cmp_buf_rd_en   = 1'b1;
      cmp_buf_rd_addr = {cmp_w_next_ptr, {BEAT_INDEX_W{1'b0}}};
    end
  end

  assign cmp_buf_rd_slot = cmp_buf_rd_addr[BUF_ADDR_W-1:BEAT_INDEX_W];
  assign cmp_buf_rd_beat = cmp_buf_rd_addr[BEAT_INDEX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_w_valid <= 1'b0;
      cmp_w_slot  <= {SLOT_W{1'b0}};
      cmp_w_beat  <= {BEAT_INDEX_W{1'b0}};
      cmp_w_keep  <= 1'b0;
    end else begin
      if (cmp_buf_rd_en) begin
        cmp_w_valid <= 1'b1;
        cmp_w_slot  <= cmp_buf_rd_slot;
        cmp_w_beat  <= cmp_buf_rd_beat;
        cmp_w_keep  <= cmp_slot_beats[cmp_buf_rd_slot][cmp_buf_rd_beat];
      end else if (cmp_w_fire) begin
        cmp_w_valid <= 1'b0;
      end
    end
  end

  gbf_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(SLOTS * BEATS)
  ) u_slot_ram (
      .clk    (clk),
      .wr_en  (cmp_buf_wr_en),
      .wr_addr(cmp_buf_wr_addr),
      .wr_data(cmp_buf_wr_data),
      .rd_en  (cmp_buf_rd_en),
      .rd_addr(cmp_buf_rd_addr),
      .rd_data(cmp_buf_rd_data)
  );

  // Slot ring bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_fill_ptr <= {SLOT_W{1'b0}};
      cmp_aw_ptr <= {SLOT_W{1'b0}};
      cmp_w_ptr <= {SLOT_W{1'b0}};
      cmp_used <= {(SLOT_W + 1) {1'b0}};
      cmp_wait_aw <= {(SLOT_W + 1) {1'b0}};
      cmp_slot_hdr <= {SLOTS{1'b0}};
      cmp_slot_kill <= {SLOTS{1'b0}};
      for (entry = 0; entry < SLOTS; entry = entry + 1) begin
        cmp_slot_addr[entry]  <= {BLOCK_W{1'b0}};
        cmp_slot_evt[entry]   <= {EVT_W{1'b0}};
        cmp_slot_beats[entry] <= {BEATS{1'b0}};
      end
    end else begin
      if (cmp_slot_close) begin
        cmp_slot_addr[cmp_fill_ptr] <= cmp_slot_header ? cmp_vol_block :
            cmp_vol_block + 1'b1 + {{(BLOCK_W - OFFSET_W) {1'b0}}, cmp_slot_block};
        cmp_slot_evt[cmp_fill_ptr] <= cmp_slot_id;
        cmp_slot_beats[cmp_fill_ptr] <= cmp_slot_mask;
        cmp_slot_hdr[cmp_fill_ptr] <= cmp_slot_header;
        cmp_slot_kill[cmp_fill_ptr] <= 1'b0;
        cmp_fill_ptr <= cmp_fill_ptr + 1'b1;
      end

      // A chunk that may not be written any more is passed to W as killed
      if (cmp_aw_skip) cmp_slot_kill[cmp_aw_ptr] <= 1'b1;
      if (cmp_aw_skip || cmp_aw_issue) cmp_aw_ptr <= cmp_aw_ptr + 1'b1;

      if (cmp_w_finish || cmp_w_kill_free) cmp_w_ptr <= cmp_w_ptr + 1'b1;

      cmp_used <= cmp_used + {{SLOT_W{1'b0}}, cmp_slot_close} -
          {{SLOT_W{1'b0}}, cmp_w_finish || cmp_w_kill_free};
      cmp_wait_aw <= cmp_wait_aw + {{SLOT_W{1'b0}}, cmp_slot_close} -
          {{SLOT_W{1'b0}}, cmp_aw_skip || cmp_aw_issue};
    end
  end

  // AW, held until the handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_aw_valid <= 1'b0;
      cmp_aw_block <= {BLOCK_W{1'b0}};
      cmp_aw_id <= {ENTRY_W{1'b0}};
    end else begin
      if (cmp_aw_issue) begin
        cmp_aw_valid <= 1'b1;
        cmp_aw_block <= cmp_slot_addr[cmp_aw_ptr];
        cmp_aw_id <= cmp_tbl_free;
      end else if (m_axi_awready) begin
        cmp_aw_valid <= 1'b0;
      end
    end
  end

  assign cmp_b_fire  = m_axi_bvalid;
  assign cmp_b_error = cmp_b_fire && m_axi_bresp[GBF_AXI_RESP_ERR] && cmp_tbl_valid[m_axi_bid];

  // Open an entry with the AW, close it with the B response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_tbl_valid <= {ENTRIES{1'b0}};
      cmp_tbl_hdr   <= {ENTRIES{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        cmp_tbl_addr[entry] <= {BLOCK_W{1'b0}};
        cmp_tbl_evt[entry]  <= {EVT_W{1'b0}};
      end
    end else begin
      if (cmp_b_fire) cmp_tbl_valid[m_axi_bid] <= 1'b0;
      if (cmp_aw_issue) begin
        cmp_tbl_valid[cmp_tbl_free] <= 1'b1;
        cmp_tbl_addr[cmp_tbl_free]  <= cmp_slot_addr[cmp_aw_ptr];
        cmp_tbl_evt[cmp_tbl_free]   <= cmp_slot_evt[cmp_aw_ptr];
        cmp_tbl_hdr[cmp_tbl_free]   <= cmp_slot_hdr[cmp_aw_ptr];
      end
    end
  end

  // First error of a volume: stop issuing, and record it unless the compounding engine did
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_err_r <= 1'b0;
      cmp_err_pulse_r <= 1'b0;
      cmp_hdr_done_r <= 1'b0;
      cmp_rec_valid_r <= 1'b0;
      cmp_rec_data_r <= {GBF_REC_W{1'b0}};
    end else begin
      cmp_err_pulse_r <= 1'b0;
      cmp_hdr_done_r  <= cmp_b_fire && cmp_tbl_valid[m_axi_bid] && cmp_tbl_hdr[m_axi_bid];
      if (cmp_rec_ready) cmp_rec_valid_r <= 1'b0;
      if (cmp_vol_clear) begin
        cmp_err_r <= 1'b0;
      end else if (cmp_err_ext) begin
        cmp_err_r <= 1'b1;
      end else if (cmp_b_error && !cmp_err_r) begin
        cmp_err_r <= 1'b1;
        cmp_err_pulse_r <= 1'b1;
        cmp_rec_valid_r <= 1'b1;
        cmp_rec_data_r <= {
          m_axi_bresp[GBF_AXI_RESP_DEC] ? GBF_FT_AXI_DECERR : GBF_FT_AXI_SLVERR,
          {GBF_REC_INDEX_W{1'b0}},
          cmp_tbl_evt[m_axi_bid],
          cmp_tbl_addr[m_axi_bid][GBF_REC_DETAIL_W-1:0]
        };
      end
    end
  end

  assign cmp_slot_free = cmp_used != SLOTS_ALL;
  assign cmp_slot_fill = cmp_fill_ptr;
  assign cmp_err = cmp_err_r;
  assign cmp_err_pulse = cmp_err_pulse_r;
  assign cmp_axi_idle = (cmp_used == 0) && !cmp_aw_valid && !(|cmp_tbl_valid);
  assign cmp_hdr_done = cmp_hdr_done_r;
  assign cmp_rec_valid = cmp_rec_valid_r;
  assign cmp_rec_data = cmp_rec_data_r;

  assign m_axi_awvalid = cmp_aw_valid;
  assign m_axi_awid = cmp_aw_id;
  assign m_axi_awaddr = {cmp_aw_block, {(`GBF_AXI_ADDR_W - BLOCK_W) {1'b0}}};
  assign m_axi_wvalid = cmp_w_valid;
  assign m_axi_wdata = cmp_w_keep ? cmp_buf_rd_data : {BEAT_W{1'b0}};
  assign m_axi_wlast = cmp_w_beat == LAST_BEAT;
  assign m_axi_bready = 1'b1;

endmodule
