// Memory writer
`include "gbf_build.vh"

module gbf_cmp (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [      `GBF_MODE_W-1:0] cfg_mode,
    input  wire [        `GBF_OP_W-1:0] cfg_op,
    input  wire [      `GBF_PASS_W-1:0] cfg_passes,
    input  wire [    `GBF_EVENTS_W-1:0] cfg_events,
    input  wire [     `GBF_LINES_W-1:0] cfg_lines,
    input  wire [    `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire [  `GBF_AXI_ADDR_W-1:0] cfg_vol_base,
    input  wire [  `GBF_AXI_ADDR_W-1:0] cfg_vol_stride,
    input  wire [  `GBF_VOL_RING_W-1:0] cfg_vol_ring,
    input  wire                         seq_vol_start,
    input  wire [       `GBF_VOL_W-1:0] seq_vol_number,
    input  wire                         seq_vol_end,
    input  wire                         seq_vol_aborted,
    input  wire [  `GBF_MAX_GROUPS-1:0] seq_group_valid,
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
    output wire                         cmp_axi_err,
    output wire                         cmp_vol_done,
    output wire                         cmp_rec_valid,
    input  wire                         cmp_rec_ready,
    output wire [       `GBF_REC_W-1:0] cmp_rec_data,
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [    `GBF_AXI_ID_W-1:0] m_axi_awid,
    output wire [  `GBF_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [   `GBF_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [  `GBF_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [ `GBF_AXI_BURST_W-1:0] m_axi_awburst,
    output wire [ `GBF_AXI_CACHE_W-1:0] m_axi_awcache,
    output wire [  `GBF_AXI_PROT_W-1:0] m_axi_awprot,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    output wire [  `GBF_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`GBF_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                         m_axi_wlast,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,
    input  wire [    `GBF_AXI_ID_W-1:0] m_axi_bid,
    input  wire [  `GBF_AXI_RESP_W-1:0] m_axi_bresp,
    output wire                         m_axi_arvalid,
    input  wire                         m_axi_arready,
    output wire [    `GBF_AXI_ID_W-1:0] m_axi_arid,
    output wire [  `GBF_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [   `GBF_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [  `GBF_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [ `GBF_AXI_BURST_W-1:0] m_axi_arburst,
    output wire [ `GBF_AXI_CACHE_W-1:0] m_axi_arcache,
    output wire [  `GBF_AXI_PROT_W-1:0] m_axi_arprot,
    input  wire                         m_axi_rvalid,
    output wire                         m_axi_rready,
    input  wire [    `GBF_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `GBF_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [  `GBF_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                         m_axi_rlast,
    output wire                         cmp_fin_valid,
    output wire [     `GBF_GROUP_W-1:0] cmp_fin_group,
    output wire [     `GBF_NAPPE_W-1:0] cmp_fin_nappe,
    output wire [      `GBF_LINE_W-1:0] cmp_fin_line,
    output wire [       `GBF_VOX_W-1:0] cmp_fin_voxel
);


  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_regs.vh"

  localparam integer ADDR_W = `GBF_AXI_ADDR_W;
  localparam integer BLOCK_W = `GBF_CMP_BLOCK_W;
  localparam integer RING_W = `GBF_VOL_RING_W;
  localparam integer VOL_W = `GBF_VOL_W;
  localparam integer MOD_STEPS = VOL_W;
  localparam integer STEP_W = $clog2(MOD_STEPS);
  localparam [RING_W-1:0] RING_ONE = 1;
  localparam [RING_W-1:0] RING_MIN = GBF_MIN_VOL_RING[RING_W-1:0];
  localparam integer LAST_STEP_INDEX = MOD_STEPS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_INDEX[STEP_W-1:0];

  // Buffer base of the volume
  localparam integer BASE_STATE_W = 3;
  localparam [BASE_STATE_W-1:0] BASE_IDLE = 0;
  localparam [BASE_STATE_W-1:0] BASE_MOD = 1;
  localparam [BASE_STATE_W-1:0] BASE_ADD0 = 2;
  localparam [BASE_STATE_W-1:0] BASE_ADD1 = 3;
  localparam [BASE_STATE_W-1:0] BASE_ADD2 = 4;
  localparam [BASE_STATE_W-1:0] BASE_READY = 5;

  reg  [       BASE_STATE_W-1:0] cmp_base_state;
  reg  [             STEP_W-1:0] cmp_base_step;
  reg  [              VOL_W-1:0] cmp_base_number;
  reg  [             RING_W-1:0] cmp_base_rem;
  reg  [             ADDR_W-1:0] cmp_base_addr;
  wire [             RING_W-1:0] cmp_ring_size;
  wire [               RING_W:0] cmp_rem_shift;
  wire [             RING_W-1:0] cmp_rem_diff;

  // Volume state
  reg  [              VOL_W-1:0] cmp_vol_number;
  reg                            cmp_vol_ending;
  reg                            cmp_vol_aborted;
  reg  [    `GBF_MAX_GROUPS-1:0] cmp_vol_valid;
  reg                            cmp_hdr_sent;
  reg                            cmp_vol_done_r;
  wire                           cmp_hdr_go;

  // Between the stages
  wire [    `GBF_MAX_EVENTS-1:0] cmp_in_aborted;
  wire                           cmp_in_pending;
  wire                           cmp_in_busy;
  wire                           cmp_in_head_valid;
  wire                           cmp_in_pop;
  wire [         `GBF_VOX_W-1:0] cmp_in_head_data;
  wire [      `GBF_EVT_ID_W-1:0] cmp_in_head_id;
  wire                           cmp_in_head_last;
  wire [        `GBF_PASS_W-1:0] cmp_in_head_pass;
  wire [  `GBF_CMP_OFFSET_W-1:0] cmp_in_head_block;
  wire [    `GBF_CMP_BYTE_W-1:0] cmp_in_head_byte;
  wire [       `GBF_GROUP_W-1:0] cmp_in_head_group;
  wire [       `GBF_NAPPE_W-1:0] cmp_in_head_nappe;
  wire [        `GBF_LINE_W-1:0] cmp_in_head_line;
  wire                           cmp_hdr_busy;
  wire                           cmp_slot_free;
  wire [    `GBF_CMP_SLOT_W-1:0] cmp_slot_fill;
  wire                           cmp_slot_open;
  wire                           cmp_slot_close;
  wire                           cmp_slot_header;
  wire [  `GBF_CMP_OFFSET_W-1:0] cmp_slot_block;
  wire [      `GBF_EVT_ID_W-1:0] cmp_slot_id;
  wire [     `GBF_CMP_BEATS-1:0] cmp_slot_mask;
  wire                           cmp_buf_wr_en;
  wire [`GBF_CMP_BUF_ADDR_W-1:0] cmp_buf_wr_addr;
  wire [    `GBF_AXI_DATA_W-1:0] cmp_buf_wr_data;
  wire                           cmp_err;
  wire                           cmp_err_pulse;
  wire                           cmp_axi_idle;
  wire                           cmp_hdr_done;

  // Compounding engine
  wire                           cmp_cpd_select;
  wire                           cmp_cpd_pop;
  wire                           cmp_wr_pop;
  wire                           cmp_cpd_idle;
  wire                           cmp_cpd_err;
  wire                           cmp_cpd_err_pulse;
  wire                           cmp_cpd_rec_valid;
  wire [         `GBF_REC_W-1:0] cmp_cpd_rec_data;
  wire                           cmp_sp_rec_valid;
  wire [         `GBF_REC_W-1:0] cmp_sp_rec_data;
  wire                           cmp_sp_awvalid;
  wire [      `GBF_AXI_ID_W-1:0] cmp_sp_awid;
  wire [             ADDR_W-1:0] cmp_sp_awaddr;
  wire                           cmp_sp_wvalid;
  wire [    `GBF_AXI_DATA_W-1:0] cmp_sp_wdata;
  wire                           cmp_sp_wlast;
  wire                           cmp_cpd_awvalid;
  wire [      `GBF_AXI_ID_W-1:0] cmp_cpd_awid;
  wire [             ADDR_W-1:0] cmp_cpd_awaddr;
  wire                           cmp_cpd_wvalid;
  wire [    `GBF_AXI_DATA_W-1:0] cmp_cpd_wdata;
  wire                           cmp_cpd_wlast;

  // Final voxel tap
  wire                           cmp_wr_fin_valid;
  wire [       `GBF_GROUP_W-1:0] cmp_wr_fin_group;
  wire [       `GBF_NAPPE_W-1:0] cmp_wr_fin_nappe;
  wire [        `GBF_LINE_W-1:0] cmp_wr_fin_line;
  wire [         `GBF_VOX_W-1:0] cmp_wr_fin_voxel;
  wire                           cmp_cpd_fin_valid;
  wire [       `GBF_GROUP_W-1:0] cmp_cpd_fin_group;
  wire [       `GBF_NAPPE_W-1:0] cmp_cpd_fin_nappe;
  wire [        `GBF_LINE_W-1:0] cmp_cpd_fin_line;
  wire [         `GBF_VOX_W-1:0] cmp_cpd_fin_voxel;
  reg                            cmp_fin_valid_r;
  reg  [       `GBF_GROUP_W-1:0] cmp_fin_group_r;
  reg  [       `GBF_NAPPE_W-1:0] cmp_fin_nappe_r;
  reg  [        `GBF_LINE_W-1:0] cmp_fin_line_r;
  reg  [         `GBF_VOX_W-1:0] cmp_fin_voxel_r;

  // Two or more passes of a compound volume go through the compounding engine
  assign cmp_cpd_select = (cfg_mode == GBF_MODE_COMPOUND) && (cfg_passes > 1);

  // Buffer index by restoring remainder, then the stride added bit by bit
  assign cmp_ring_size  = (cfg_vol_ring < RING_MIN) ? RING_ONE : cfg_vol_ring;
  assign cmp_rem_shift  = {cmp_base_rem, cmp_base_number[VOL_W-1]};
  assign cmp_rem_diff   = cmp_rem_shift[RING_W-1:0] - cmp_ring_size;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_base_state <= BASE_IDLE;
      cmp_base_step <= {STEP_W{1'b0}};
      cmp_base_number <= {VOL_W{1'b0}};
      cmp_base_rem <= {RING_W{1'b0}};
      cmp_base_addr <= {ADDR_W{1'b0}};
    end else begin
      case (cmp_base_state)
        BASE_MOD: begin
          cmp_base_number <= {cmp_base_number[VOL_W-2:0], 1'b0};
          cmp_base_rem <= (cmp_rem_shift >= {1'b0, cmp_ring_size}) ?
              cmp_rem_diff : cmp_rem_shift[RING_W-1:0];
          cmp_base_step <= cmp_base_step + 1'b1;
          if (cmp_base_step == LAST_STEP) cmp_base_state <= BASE_ADD0;
        end
        BASE_ADD0: begin
          cmp_base_addr  <= cfg_vol_base + (cmp_base_rem[0] ? cfg_vol_stride : {ADDR_W{1'b0}});
          cmp_base_state <= BASE_ADD1;
        end
        BASE_ADD1: begin
          if (cmp_base_rem[1]) cmp_base_addr <= cmp_base_addr + {cfg_vol_stride[ADDR_W-2:0], 1'b0};
          cmp_base_state <= BASE_ADD2;
        end
        BASE_ADD2: begin
          if (cmp_base_rem[2]) cmp_base_addr <= cmp_base_addr + {cfg_vol_stride[ADDR_W-3:0], 2'b00};
          cmp_base_state <= BASE_READY;
        end
        default: ;
      endcase
      if (seq_vol_start) begin
        cmp_base_state <= BASE_MOD;
        cmp_base_step <= {STEP_W{1'b0}};
        cmp_base_number <= seq_vol_number;
        cmp_base_rem <= {RING_W{1'b0}};
      end
    end
  end

  // Header once the volume has ended and every write has its response
  assign cmp_hdr_go = cmp_vol_ending && !cmp_hdr_sent && (cmp_base_state == BASE_READY) &&
      !cmp_in_pending && !cmp_in_busy && !cmp_slot_open && !cmp_hdr_busy && cmp_axi_idle &&
      cmp_cpd_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_vol_number <= {VOL_W{1'b0}};
      cmp_vol_ending <= 1'b0;
      cmp_vol_aborted <= 1'b0;
      cmp_vol_valid <= {`GBF_MAX_GROUPS{1'b0}};
      cmp_hdr_sent <= 1'b0;
      cmp_vol_done_r <= 1'b0;
    end else begin
      cmp_vol_done_r <= 1'b0;
      if (seq_vol_start) begin
        cmp_vol_number <= seq_vol_number;
        cmp_vol_ending <= 1'b0;
        cmp_hdr_sent   <= 1'b0;
      end
      if (seq_vol_end) begin
        cmp_vol_ending  <= 1'b1;
        cmp_vol_aborted <= seq_vol_aborted;
        cmp_vol_valid   <= seq_group_valid;
      end
      if (cmp_hdr_go) cmp_hdr_sent <= 1'b1;
      if (cmp_hdr_done) begin
        cmp_vol_done_r <= 1'b1;
        cmp_vol_ending <= 1'b0;
      end
    end
  end

  gbf_cmp_in u_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_lines        (cfg_lines),
      .cfg_nappes       (cfg_nappes),
      .seq_vol_start    (seq_vol_start),
      .seq_evt_start    (seq_evt_start),
      .seq_evt_abort    (seq_evt_abort),
      .seq_evt_id       (seq_evt_id),
      .seq_evt_brick    (seq_evt_brick),
      .seq_evt_pass     (seq_evt_pass),
      .env_vox_valid    (env_vox_valid),
      .env_vox_data     (env_vox_data),
      .env_vox_nappe    (env_vox_nappe),
      .env_vox_line     (env_vox_line),
      .env_vox_evt_id   (env_vox_evt_id),
      .env_vox_last     (env_vox_last),
      .cmp_room         (cmp_room),
      .cmp_in_aborted   (cmp_in_aborted),
      .cmp_in_pending   (cmp_in_pending),
      .cmp_in_busy      (cmp_in_busy),
      .cmp_in_head_valid(cmp_in_head_valid),
      .cmp_in_pop       (cmp_in_pop),
      .cmp_in_head_data (cmp_in_head_data),
      .cmp_in_head_id   (cmp_in_head_id),
      .cmp_in_head_last (cmp_in_head_last),
      .cmp_in_head_pass (cmp_in_head_pass),
      .cmp_in_head_block(cmp_in_head_block),
      .cmp_in_head_byte (cmp_in_head_byte),
      .cmp_in_head_group(cmp_in_head_group),
      .cmp_in_head_nappe(cmp_in_head_nappe),
      .cmp_in_head_line (cmp_in_head_line)
  );

  gbf_cmp_wr u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmp_wr_enable    (cmp_base_state == BASE_READY),
      .cmp_wr_drop      (cmp_err),
      .cmp_wr_aborted   (cmp_in_aborted),
      .cmp_in_head_valid(cmp_in_head_valid && !cmp_cpd_select),
      .cmp_in_pop       (cmp_wr_pop),
      .cmp_in_head_data (cmp_in_head_data),
      .cmp_in_head_id   (cmp_in_head_id),
      .cmp_in_head_last (cmp_in_head_last),
      .cmp_in_head_block(cmp_in_head_block),
      .cmp_in_head_byte (cmp_in_head_byte),
      .cmp_in_head_group(cmp_in_head_group),
      .cmp_in_head_nappe(cmp_in_head_nappe),
      .cmp_in_head_line (cmp_in_head_line),
      .cmp_hdr_go       (cmp_hdr_go),
      .cmp_hdr_volume   (cmp_vol_number),
      .cmp_hdr_complete (!cmp_vol_aborted && !cmp_err && !cmp_cpd_err),
      .cmp_hdr_mode     (cfg_mode),
      .cmp_hdr_events   (cfg_events),
      .cmp_hdr_lines    (cfg_lines),
      .cmp_hdr_nappes   (cfg_nappes),
      .cmp_hdr_valid    (cmp_vol_valid),
      .cmp_hdr_busy     (cmp_hdr_busy),
      .cmp_slot_free    (cmp_slot_free),
      .cmp_slot_fill    (cmp_slot_fill),
      .cmp_slot_open    (cmp_slot_open),
      .cmp_slot_close   (cmp_slot_close),
      .cmp_slot_header  (cmp_slot_header),
      .cmp_slot_block   (cmp_slot_block),
      .cmp_slot_id      (cmp_slot_id),
      .cmp_slot_mask    (cmp_slot_mask),
      .cmp_buf_wr_en    (cmp_buf_wr_en),
      .cmp_buf_wr_addr  (cmp_buf_wr_addr),
      .cmp_buf_wr_data  (cmp_buf_wr_data),
      .cmp_wr_fin_valid (cmp_wr_fin_valid),
      .cmp_wr_fin_group (cmp_wr_fin_group),
      .cmp_wr_fin_nappe (cmp_wr_fin_nappe),
      .cmp_wr_fin_line  (cmp_wr_fin_line),
      .cmp_wr_fin_voxel (cmp_wr_fin_voxel)
  );

  gbf_cmp_axi u_axi (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmp_vol_block  (cmp_base_addr[ADDR_W-1:ADDR_W-BLOCK_W]),
      .cmp_vol_clear  (cmp_vol_done_r),
      .cmp_slot_free  (cmp_slot_free),
      .cmp_slot_fill  (cmp_slot_fill),
      .cmp_slot_close (cmp_slot_close),
      .cmp_slot_header(cmp_slot_header),
      .cmp_slot_block (cmp_slot_block),
      .cmp_slot_id    (cmp_slot_id),
      .cmp_slot_mask  (cmp_slot_mask),
      .cmp_buf_wr_en  (cmp_buf_wr_en),
      .cmp_buf_wr_addr(cmp_buf_wr_addr),
      .cmp_buf_wr_data(cmp_buf_wr_data),
      .cmp_err_ext    (cmp_cpd_err),
      .cmp_err        (cmp_err),
      .cmp_err_pulse  (cmp_err_pulse),
      .cmp_axi_idle   (cmp_axi_idle),
      .cmp_hdr_done   (cmp_hdr_done),
      .cmp_rec_valid  (cmp_sp_rec_valid),
      .cmp_rec_ready  (cmp_rec_ready),
      .cmp_rec_data   (cmp_sp_rec_data),
      .m_axi_awvalid  (cmp_sp_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (cmp_sp_awid),
      .m_axi_awaddr   (cmp_sp_awaddr),
      .m_axi_wvalid   (cmp_sp_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (cmp_sp_wdata),
      .m_axi_wlast    (cmp_sp_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp)
  );

  gbf_cmp_cpd u_cpd (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_op           (cfg_op),
      .cfg_passes       (cfg_passes),
      .cfg_lines        (cfg_lines),
      .cfg_nappes       (cfg_nappes),
      .cpd_select       (cmp_cpd_select),
      .cpd_enable       (cmp_cpd_select && (cmp_base_state == BASE_READY)),
      .cpd_vol_block    (cmp_base_addr[ADDR_W-1:ADDR_W-BLOCK_W]),
      .cpd_vol_clear    (cmp_vol_done_r),
      .seq_evt_start    (seq_evt_start),
      .seq_evt_abort    (seq_evt_abort),
      .seq_evt_id       (seq_evt_id),
      .seq_evt_brick    (seq_evt_brick),
      .seq_evt_pass     (seq_evt_pass),
      .cmp_in_aborted   (cmp_in_aborted),
      .cmp_in_head_valid(cmp_in_head_valid && cmp_cpd_select),
      .cpd_in_pop       (cmp_cpd_pop),
      .cmp_in_head_data (cmp_in_head_data),
      .cmp_in_head_id   (cmp_in_head_id),
      .cmp_in_head_last (cmp_in_head_last),
      .cmp_in_head_pass (cmp_in_head_pass),
      .cmp_in_head_byte (cmp_in_head_byte),
      .cmp_in_head_group(cmp_in_head_group),
      .cmp_in_head_nappe(cmp_in_head_nappe),
      .cmp_in_head_line (cmp_in_head_line),
      .cpd_idle         (cmp_cpd_idle),
      .cpd_err          (cmp_cpd_err),
      .cpd_err_pulse    (cmp_cpd_err_pulse),
      .cpd_rec_valid    (cmp_cpd_rec_valid),
      .cpd_rec_ready    (cmp_rec_ready),
      .cpd_rec_data     (cmp_cpd_rec_data),
      .cpd_awvalid      (cmp_cpd_awvalid),
      .m_axi_awready    (m_axi_awready),
      .cpd_awid         (cmp_cpd_awid),
      .cpd_awaddr       (cmp_cpd_awaddr),
      .cpd_wvalid       (cmp_cpd_wvalid),
      .m_axi_wready     (m_axi_wready),
      .cpd_wdata        (cmp_cpd_wdata),
      .cpd_wlast        (cmp_cpd_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .cpd_fin_valid    (cmp_cpd_fin_valid),
      .cpd_fin_group    (cmp_cpd_fin_group),
      .cpd_fin_nappe    (cmp_cpd_fin_nappe),
      .cpd_fin_line     (cmp_cpd_fin_line),
      .cpd_fin_voxel    (cmp_cpd_fin_voxel)
  );

  assign cmp_in_pop = cmp_wr_pop || cmp_cpd_pop;

  // The two engines never write at once: the header waits for the compounding engine to idle
  assign m_axi_awvalid = cmp_sp_awvalid || cmp_cpd_awvalid;
  assign m_axi_awid = cmp_sp_awvalid ? cmp_sp_awid : cmp_cpd_awid;
  assign m_axi_awaddr = cmp_sp_awvalid ? cmp_sp_awaddr : cmp_cpd_awaddr;
  assign m_axi_wvalid = cmp_sp_wvalid || cmp_cpd_wvalid;
  assign m_axi_wdata = cmp_sp_wvalid ? cmp_sp_wdata : cmp_cpd_wdata;
  assign m_axi_wlast = cmp_sp_wvalid ? cmp_sp_wlast : cmp_cpd_wlast;
  assign cmp_rec_valid = cmp_sp_rec_valid || cmp_cpd_rec_valid;
  assign cmp_rec_data = cmp_sp_rec_valid ? cmp_sp_rec_data : cmp_cpd_rec_data;

  // Register the final voxel of whichever engine runs the volume
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_fin_valid_r <= 1'b0;
      cmp_fin_group_r <= {`GBF_GROUP_W{1'b0}};
      cmp_fin_nappe_r <= {`GBF_NAPPE_W{1'b0}};
      cmp_fin_line_r  <= {`GBF_LINE_W{1'b0}};
      cmp_fin_voxel_r <= {`GBF_VOX_W{1'b0}};
    end else begin
      cmp_fin_valid_r <= cmp_cpd_select ? cmp_cpd_fin_valid : cmp_wr_fin_valid;
      cmp_fin_group_r <= cmp_cpd_select ? cmp_cpd_fin_group : cmp_wr_fin_group;
      cmp_fin_nappe_r <= cmp_cpd_select ? cmp_cpd_fin_nappe : cmp_wr_fin_nappe;
      cmp_fin_line_r  <= cmp_cpd_select ? cmp_cpd_fin_line : cmp_wr_fin_line;
      cmp_fin_voxel_r <= cmp_cpd_select ? cmp_cpd_fin_voxel : cmp_wr_fin_voxel;
    end
  end

  assign cmp_fin_valid = cmp_fin_valid_r;
  assign cmp_fin_group = cmp_fin_group_r;
  assign cmp_fin_nappe = cmp_fin_nappe_r;
  assign cmp_fin_line  = cmp_fin_line_r;
  assign cmp_fin_voxel = cmp_fin_voxel_r;

  assign cmp_axi_err   = cmp_err_pulse || cmp_cpd_err_pulse;
  assign cmp_vol_done  = cmp_vol_done_r;

  // Fixed burst shape: 16 beats of 16 bytes, INCR, full strobes
  assign m_axi_awlen   = GBF_AXI_LEN_16;
  assign m_axi_awsize  = GBF_AXI_SIZE_16B;
  assign m_axi_awburst = GBF_AXI_BURST_INCR;
  assign m_axi_awcache = GBF_AXI_CACHE_BUFFERABLE;
  assign m_axi_awprot  = GBF_AXI_PROT_DATA;
  assign m_axi_wstrb   = {(`GBF_AXI_DATA_W / 8) {1'b1}};

  assign m_axi_arlen   = GBF_AXI_LEN_16;
  assign m_axi_arsize  = GBF_AXI_SIZE_16B;
  assign m_axi_arburst = GBF_AXI_BURST_INCR;
  assign m_axi_arcache = GBF_AXI_CACHE_BUFFERABLE;
  assign m_axi_arprot  = GBF_AXI_PROT_DATA;

endmodule
