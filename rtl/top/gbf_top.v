// Gabardine-BF top level
`include "gbf_build.vh"

module gbf_top (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             lnk_clk,
    input  wire                             lnk_rst_n,
    input  wire [           `GBF_PORTS-1:0] lnk_valid,
    input  wire [           `GBF_PORTS-1:0] lnk_ctrl,
    input  wire [`GBF_PORTS*`GBF_LNK_W-1:0] lnk_data,
    output wire                             txr_valid,
    input  wire                             txr_ready,
    output wire [        `GBF_EVT_ID_W-1:0] txr_event_id,
    output wire [        `GBF_ORIGIN_W-1:0] txr_origin,
    input  wire                             tx_trigger,
    input  wire                             s_axil_awvalid,
    output wire                             s_axil_awready,
    input  wire [     `GBF_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [      `GBF_AXI_PROT_W-1:0] s_axil_awprot,
    input  wire                             s_axil_wvalid,
    output wire                             s_axil_wready,
    input  wire [     `GBF_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [   `GBF_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output wire                             s_axil_bvalid,
    input  wire                             s_axil_bready,
    output wire [      `GBF_AXI_RESP_W-1:0] s_axil_bresp,
    input  wire                             s_axil_arvalid,
    output wire                             s_axil_arready,
    input  wire [     `GBF_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [      `GBF_AXI_PROT_W-1:0] s_axil_arprot,
    output wire                             s_axil_rvalid,
    input  wire                             s_axil_rready,
    output wire [     `GBF_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [      `GBF_AXI_RESP_W-1:0] s_axil_rresp,
    output wire                             m_axi_awvalid,
    input  wire                             m_axi_awready,
    output wire [        `GBF_AXI_ID_W-1:0] m_axi_awid,
    output wire [      `GBF_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [       `GBF_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [      `GBF_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [     `GBF_AXI_BURST_W-1:0] m_axi_awburst,
    output wire [     `GBF_AXI_CACHE_W-1:0] m_axi_awcache,
    output wire [      `GBF_AXI_PROT_W-1:0] m_axi_awprot,
    output wire                             m_axi_wvalid,
    input  wire                             m_axi_wready,
    output wire [      `GBF_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [    `GBF_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                             m_axi_wlast,
    input  wire                             m_axi_bvalid,
    output wire                             m_axi_bready,
    input  wire [        `GBF_AXI_ID_W-1:0] m_axi_bid,
    input  wire [      `GBF_AXI_RESP_W-1:0] m_axi_bresp,
    output wire                             m_axi_arvalid,
    input  wire                             m_axi_arready,
    output wire [        `GBF_AXI_ID_W-1:0] m_axi_arid,
    output wire [      `GBF_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [       `GBF_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [      `GBF_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [     `GBF_AXI_BURST_W-1:0] m_axi_arburst,
    output wire [     `GBF_AXI_CACHE_W-1:0] m_axi_arcache,
    output wire [      `GBF_AXI_PROT_W-1:0] m_axi_arprot,
    input  wire                             m_axi_rvalid,
    output wire                             m_axi_rready,
    input  wire [        `GBF_AXI_ID_W-1:0] m_axi_rid,
    input  wire [      `GBF_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [      `GBF_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                             m_axi_rlast,
    output wire [           `GBF_VOX_W-1:0] m_axis_tdata,
    output wire                             m_axis_tvalid,
    input  wire                             m_axis_tready,
    output wire                             m_axis_tlast,
    output wire                             m_axis_tuser,
    output wire                             m_axis_tid,
    output wire                             irq
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer P = GBF_PORTS;
  localparam integer NCH = GBF_N_CH;
  localparam integer IW = GBF_D_W + 1;

  // Working configuration
  wire [             `GBF_MODE_W-1:0] cfg_mode;
  wire [               `GBF_OP_W-1:0] cfg_op;
  wire [             `GBF_ZONE_W-1:0] cfg_zone;
  wire [             `GBF_PASS_W-1:0] cfg_passes;
  wire [           `GBF_EVENTS_W-1:0] cfg_events;
  wire [            `GBF_LINES_W-1:0] cfg_lines;
  wire [           `GBF_NAPPES_W-1:0] cfg_nappes;
  wire [              `GBF_IDX_W-1:0] cfg_samples;
  wire [             `GBF_STEP_W-1:0] cfg_step;
  wire [             `GBF_SPAN_W-1:0] cfg_span;
  wire [           `GBF_RADIUS_W-1:0] cfg_r0;
  wire [      `GBF_RADIUS_STEP_W-1:0] cfg_dr;
  wire [            `GBF_PITCH_W-1:0] cfg_pitch;
  wire [             `GBF_FNUM_W-1:0] cfg_fnum;
  wire [             `GBF_SKEW_W-1:0] cfg_skew;
  wire [        `GBF_ENV_SHIFT_W-1:0] cfg_env_shift;
  wire [         `GBF_LOG_GAIN_W-1:0] cfg_log_gain;
  wire [       `GBF_LOG_OFFSET_W-1:0] cfg_log_offset;
  wire [         `GBF_AXI_ADDR_W-1:0] cfg_vol_base;
  wire [         `GBF_AXI_ADDR_W-1:0] cfg_vol_stride;
  wire [         `GBF_VOL_RING_W-1:0] cfg_vol_ring;
  wire [     `GBF_TRIG_TIMEOUT_W-1:0] cfg_trig_timeout;
  wire [      `GBF_EVT_TIMEOUT_W-1:0] cfg_evt_timeout;
  wire [             `GBF_GRID_W-1:0] cfg_grid;
  wire [           `GBF_PLANES_W-1:0] cfg_planes;
  wire [`GBF_FIR_TAPS*`GBF_TAP_W-1:0] cfg_fir_i;
  wire [`GBF_FIR_TAPS*`GBF_TAP_W-1:0] cfg_fir_q;
  wire [                     NCH-1:0] cfg_chmask;

  // Live view geometry and status
  wire                                cfg_lv_enable;
  wire [         `GBF_LV_SCALE_W-1:0] cfg_lv_nscale;
  wire [           `GBF_LV_POS_W-1:0] cfg_lv_az_x0;
  wire [           `GBF_LV_POS_W-1:0] cfg_lv_az_z0;
  wire [         `GBF_LV_PIXEL_W-1:0] cfg_lv_az_pixel;
  wire [         `GBF_LV_ANGLE_W-1:0] cfg_lv_az_a0;
  wire [         `GBF_LV_SCALE_W-1:0] cfg_lv_az_lscale;
  wire [           `GBF_LV_POS_W-1:0] cfg_lv_el_x0;
  wire [           `GBF_LV_POS_W-1:0] cfg_lv_el_z0;
  wire [         `GBF_LV_PIXEL_W-1:0] cfg_lv_el_pixel;
  wire [         `GBF_LV_ANGLE_W-1:0] cfg_lv_el_a0;
  wire [         `GBF_LV_SCALE_W-1:0] cfg_lv_el_lscale;
  wire [        `GBF_AXIL_DATA_W-1:0] scv_status;
  wire [                        15:0] scv_dropped;

  // Table load port
  wire                                tbl_ld_en;
  wire [          `GBF_TBL_SEL_W-1:0] tbl_ld_sel;
  wire [         `GBF_TBL_ADDR_W-1:0] tbl_ld_addr;
  wire [         `GBF_TBL_DATA_W-1:0] tbl_ld_data;

  // Register and sequencer control
  wire                                reg_start;
  wire                                reg_stop;
  wire                                reg_commit;
  wire [             `GBF_TABLES-1:0] reg_tbl_valid;
  wire                                reg_tbl_dbe;
  wire [         `GBF_LINK_SEL_W-1:0] reg_link_sel;
  wire                                seq_swap;

  // Event and volume control
  wire                                seq_evt_start;
  wire                                seq_evt_active;
  wire                                seq_evt_abort;
  wire [           `GBF_EVT_ID_W-1:0] seq_evt_id;
  wire [           `GBF_ORIGIN_W-1:0] seq_evt_origin;
  wire [            `GBF_ANGLE_W-1:0] seq_evt_az0;
  wire [            `GBF_ANGLE_W-1:0] seq_evt_el0;
  wire [             `GBF_LINE_W-1:0] seq_evt_width;
  wire [             `GBF_LINE_W-1:0] seq_evt_height;
  wire [            `GBF_GROUP_W-1:0] seq_evt_brick;
  wire [             `GBF_PASS_W-1:0] seq_evt_pass;
  wire [            `GBF_EVENT_W-1:0] seq_evt_index;
  wire                                seq_vol_start;
  wire [              `GBF_VOL_W-1:0] seq_vol_number;
  wire                                seq_vol_end;
  wire                                seq_vol_aborted;
  wire [         `GBF_MAX_GROUPS-1:0] seq_group_valid;
  wire                                seq_running;
  wire                                seq_stopping;
  wire                                seq_cfg_error;
  wire                                seq_table_fault;
  wire [              `GBF_VOL_W-1:0] seq_vol_count;
  wire                                seq_irq_vol_done;
  wire                                seq_irq_stopped;

  // Link to weighting
  wire [                       P-1:0] lnk_wr_valid;
  wire [                       P-1:0] lnk_wr_first;
  wire [                    P*14-1:0] lnk_wr_index;
  wire [                     P*3-1:0] lnk_wr_group;
  wire [                   P*112-1:0] lnk_wr_data;
  wire [                       P-1:0] lnk_slot_valid;
  wire [                       P-1:0] lnk_slot_erase;
  wire [                     P*9-1:0] lnk_slot_index;
  wire                                lnk_lost;
  wire [        `GBF_LINK_STAT_W-1:0] lnk_stat_good;
  wire [        `GBF_LINK_STAT_W-1:0] lnk_stat_erased;
  wire [        `GBF_LINK_STAT_W-1:0] lnk_stat_dropped;
  wire [        `GBF_LINK_STAT_W-1:0] lnk_stat_late;
  wire [        `GBF_LINK_STAT_W-1:0] lnk_stat_hwm;

  // Weighting to window
  wire [                       P-1:0] wgt_wr_valid;
  wire [                       P-1:0] wgt_wr_first;
  wire [                    P*14-1:0] wgt_wr_index;
  wire [                     P*3-1:0] wgt_wr_group;
  wire [                  P*8*18-1:0] wgt_wr_data;

  // Window
  wire [                  NCH*24-1:0] win_rd_data;
  wire [                     NCH-1:0] win_rd_erased;
  wire [           `GBF_COMMIT_W-1:0] win_commit;
  wire                                win_overrun;

  // Focal point stream from the transmit unit
  wire                                txd_fp_valid;
  wire [            `GBF_NAPPE_W-1:0] txd_fp_nappe;
  wire [             `GBF_LINE_W-1:0] txd_fp_line;
  wire [           `GBF_EVT_ID_W-1:0] txd_fp_evt_id;
  wire                                txd_fp_first;
  wire                                txd_fp_last;
  wire [               `GBF_Q4_W-1:0] txd_fp_tx;
  wire [              `GBF_IDX_W-1:0] txd_fp_lo;
  wire [            `GBF_STEER_W-1:0] txd_fp_kt;
  wire [            `GBF_STEER_W-1:0] txd_fp_kp;
  wire [           `GBF_RADIUS_W-1:0] txd_fp_r;
  wire [            `GBF_NAPPE_W-1:0] txd_next_nappe;
  wire [              `GBF_IDX_W-1:0] txd_lo_pending;
  wire                                txd_reads_done;
  wire [            `GBF_COUNT_W-1:0] txd_busy_cycles;
  wire [            `GBF_COUNT_W-1:0] txd_budget_cycles;

  // Receive delays
  wire                                rxd_row_ready;
  wire                                rxd_rd_valid;
  wire [                  NCH*IW-1:0] rxd_rd_index;
  wire [                     NCH-1:0] rxd_rd_outwin;
  wire [                     NCH-1:0] rxd_rd_outap;
  wire [            `GBF_NAPPE_W-1:0] rxd_fp_nappe;
  wire [             `GBF_LINE_W-1:0] rxd_fp_line;
  wire [           `GBF_EVT_ID_W-1:0] rxd_fp_evt_id;
  wire                                rxd_fp_first;
  wire                                rxd_fp_last;

  // Beamformed focal points
  wire                                das_fp_valid;
  wire [              `GBF_SUM_W-1:0] das_fp_value;
  wire                                das_fp_empty;
  wire [             `GBF_NINC_W-1:0] das_fp_ninc;
  wire [            `GBF_NAPPE_W-1:0] das_fp_nappe;
  wire [             `GBF_LINE_W-1:0] das_fp_line;
  wire [           `GBF_EVT_ID_W-1:0] das_fp_evt_id;
  wire                                das_fp_first;
  wire                                das_fp_last;
  wire [            `GBF_COUNT_W-1:0] das_win_sbe_count;
  wire [            `GBF_COUNT_W-1:0] das_win_dbe_count;
  wire [            `GBF_COUNT_W-1:0] das_empty_count;
  wire [            `GBF_COUNT_W-1:0] das_rec_merged;
  wire [            `GBF_COUNT_W-1:0] lnk_rec_lost;
  wire [            `GBF_COUNT_W-1:0] seq_rec_lost;

  // Voxels
  wire                                env_vox_valid;
  wire [              `GBF_VOX_W-1:0] env_vox_data;
  wire [            `GBF_NAPPE_W-1:0] env_vox_nappe;
  wire [             `GBF_LINE_W-1:0] env_vox_line;
  wire [           `GBF_EVT_ID_W-1:0] env_vox_evt_id;
  wire                                env_vox_last;

  // Memory writer
  wire [          GBF_CMP_ROOM_W-1:0] cmp_room;
  wire                                cmp_axi_err;
  wire                                cmp_vol_done;
  wire                                cmp_fin_valid;
  wire [             GBF_GROUP_W-1:0] cmp_fin_group;
  wire [             GBF_NAPPE_W-1:0] cmp_fin_nappe;
  wire [              GBF_LINE_W-1:0] cmp_fin_line;
  wire [              `GBF_VOX_W-1:0] cmp_fin_voxel;

  // Fault records
  wire                                lnk_rec_valid;
  wire                                lnk_rec_ready;
  wire [               GBF_REC_W-1:0] lnk_rec_data;
  wire                                win_rec_valid;
  wire                                win_rec_ready;
  wire [               GBF_REC_W-1:0] win_rec_data;
  wire                                das_rec_valid;
  wire                                das_rec_ready;
  wire [               GBF_REC_W-1:0] das_rec_data;
  wire                                seq_rec_valid;
  wire                                seq_rec_ready;
  wire [               GBF_REC_W-1:0] seq_rec_data;
  wire                                cmp_rec_valid;
  wire                                cmp_rec_ready;
  wire [               GBF_REC_W-1:0] cmp_rec_data;

  // Channel health
  wire [         `GBF_HLTH_CFG_W-1:0] cfg_hlth;
  wire                                hlth_wr;
  wire [        `GBF_AXIL_ADDR_W-1:0] hlth_wr_addr;
  wire [        `GBF_AXIL_DATA_W-1:0] hlth_wr_data;
  wire [        `GBF_AXIL_DATA_W-1:0] hlth_wr_mask;
  wire [        `GBF_AXIL_ADDR_W-1:0] hlth_rd_addr;
  wire [        `GBF_AXIL_DATA_W-1:0] hlth_rd_value;
  wire                                hlth_rec_valid;
  wire                                hlth_rec_ready;
  wire [               GBF_REC_W-1:0] hlth_rec_data;
  wire [        `GBF_HLTH_LOST_W-1:0] hlth_rec_lost;
  wire [                     NCH-1:0] hlth_mask;

  // Table errors, one bit per table
  wire [          `GBF_TBL_ERR_W-1:0] wgt_tbl_sbe;
  wire [        `GBF_SBE_COUNT_W-1:0] wgt_tbl_sbe_count;
  wire [        `GBF_SBE_COUNT_W-1:0] rxd_tbl_sbe_count;
  wire [          `GBF_TBL_ERR_W-1:0] wgt_tbl_dbe;
  wire [          `GBF_TBL_ERR_W-1:0] wgt_tbl_err_addr;
  wire [          `GBF_TBL_ERR_W-1:0] txd_tbl_sbe;
  wire [          `GBF_TBL_ERR_W-1:0] txd_tbl_dbe;
  wire [          `GBF_TBL_ERR_W-1:0] txd_tbl_err_addr;
  wire [          `GBF_TBL_ERR_W-1:0] rxd_tbl_sbe;
  wire [          `GBF_TBL_ERR_W-1:0] rxd_tbl_dbe;
  wire [          `GBF_TBL_ERR_W-1:0] rxd_tbl_err_addr;
  wire [          `GBF_TBL_ERR_W-1:0] seq_tbl_sbe;
  wire [          `GBF_TBL_ERR_W-1:0] seq_tbl_dbe;
  wire [          `GBF_TBL_ERR_W-1:0] seq_tbl_err_addr;

  // Core reset, released synchronously
  wire                                core_rst_n;

  gbf_rst_sync u_core_rst_sync (
      .clk   (clk),
      .arst_n(rst_n),
      .rst_n (core_rst_n)
  );


  // The included count is kept for probing
  /* verilator lint_off UNUSEDSIGNAL */
  wire top_unused = &{1'b0, das_fp_ninc};
  /* verilator lint_on UNUSEDSIGNAL */

  gbf_reg u_reg (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .irq             (irq),
      .cfg_mode        (cfg_mode),
      .cfg_op          (cfg_op),
      .cfg_zone        (cfg_zone),
      .cfg_passes      (cfg_passes),
      .cfg_events      (cfg_events),
      .cfg_lines       (cfg_lines),
      .cfg_nappes      (cfg_nappes),
      .cfg_samples     (cfg_samples),
      .cfg_step        (cfg_step),
      .cfg_span        (cfg_span),
      .cfg_r0          (cfg_r0),
      .cfg_dr          (cfg_dr),
      .cfg_pitch       (cfg_pitch),
      .cfg_fnum        (cfg_fnum),
      .cfg_skew        (cfg_skew),
      .cfg_env_shift   (cfg_env_shift),
      .cfg_log_gain    (cfg_log_gain),
      .cfg_log_offset  (cfg_log_offset),
      .cfg_vol_base    (cfg_vol_base),
      .cfg_vol_stride  (cfg_vol_stride),
      .cfg_vol_ring    (cfg_vol_ring),
      .cfg_trig_timeout(cfg_trig_timeout),
      .cfg_evt_timeout (cfg_evt_timeout),
      .cfg_grid        (cfg_grid),
      .cfg_planes      (cfg_planes),
      .cfg_fir_i       (cfg_fir_i),
      .cfg_fir_q       (cfg_fir_q),
      .cfg_chmask      (cfg_chmask),
      .tbl_ld_en       (tbl_ld_en),
      .tbl_ld_sel      (tbl_ld_sel),
      .tbl_ld_addr     (tbl_ld_addr),
      .tbl_ld_data     (tbl_ld_data),
      .reg_start       (reg_start),
      .reg_stop        (reg_stop),
      .reg_commit      (reg_commit),
      .reg_tbl_valid   (reg_tbl_valid),
      .reg_tbl_dbe     (reg_tbl_dbe),
      .reg_link_sel    (reg_link_sel),
      .seq_swap        (seq_swap),
      .seq_running     (seq_running),
      .seq_stopping    (seq_stopping),
      .seq_cfg_error   (seq_cfg_error),
      .seq_table_fault (seq_table_fault),
      .seq_vol_count   (seq_vol_count),
      .seq_vol_number  (seq_vol_number),
      .seq_vol_aborted (seq_vol_aborted),
      .seq_evt_id      (seq_evt_id),
      .seq_evt_index   (seq_evt_index),
      .seq_evt_pass    (seq_evt_pass),
      .seq_irq_vol_done(seq_irq_vol_done),
      .seq_irq_stopped (seq_irq_stopped),
      .lnk_rec_valid   (lnk_rec_valid),
      .lnk_rec_ready   (lnk_rec_ready),
      .lnk_rec_data    (lnk_rec_data),
      .win_rec_valid   (win_rec_valid),
      .win_rec_ready   (win_rec_ready),
      .win_rec_data    (win_rec_data),
      .das_rec_valid   (das_rec_valid),
      .das_rec_ready   (das_rec_ready),
      .das_rec_data    (das_rec_data),
      .seq_rec_valid   (seq_rec_valid),
      .seq_rec_ready   (seq_rec_ready),
      .seq_rec_data    (seq_rec_data),
      .cmp_rec_valid   (cmp_rec_valid),
      .cmp_rec_ready   (cmp_rec_ready),
      .cmp_rec_data    (cmp_rec_data),
      .tbl_sbe         (wgt_tbl_sbe | txd_tbl_sbe | rxd_tbl_sbe | seq_tbl_sbe),
      .wgt_sbe_count   (wgt_tbl_sbe_count),
      .rxd_sbe_count   (rxd_tbl_sbe_count),
      .tbl_dbe         (wgt_tbl_dbe | txd_tbl_dbe | rxd_tbl_dbe | seq_tbl_dbe),
      .tbl_err_addr    (wgt_tbl_err_addr | txd_tbl_err_addr | rxd_tbl_err_addr | seq_tbl_err_addr),
      .lnk_stat_good   (lnk_stat_good),
      .lnk_stat_erased (lnk_stat_erased),
      .lnk_stat_dropped(lnk_stat_dropped),
      .lnk_stat_late   (lnk_stat_late),
      .lnk_stat_hwm    (lnk_stat_hwm),
      .win_sbe_count   (das_win_sbe_count),
      .win_dbe_count   (das_win_dbe_count),
      .lnk_rec_lost    (lnk_rec_lost),
      .das_rec_merged  (das_rec_merged),
      .seq_rec_lost    (seq_rec_lost),
      .empty_count     (das_empty_count),
      .busy_cycles     (txd_busy_cycles),
      .budget_cycles   (txd_budget_cycles),
      .cfg_hlth        (cfg_hlth),
      .hlth_wr         (hlth_wr),
      .hlth_wr_addr    (hlth_wr_addr),
      .hlth_wr_data    (hlth_wr_data),
      .hlth_wr_mask    (hlth_wr_mask),
      .hlth_rd_addr    (hlth_rd_addr),
      .hlth_rd_value   (hlth_rd_value),
      .hlth_rec_valid  (hlth_rec_valid),
      .hlth_rec_ready  (hlth_rec_ready),
      .hlth_rec_data   (hlth_rec_data),
      .hlth_rec_lost   (hlth_rec_lost),
      .cfg_lv_enable   (cfg_lv_enable),
      .cfg_lv_nscale   (cfg_lv_nscale),
      .cfg_lv_az_x0    (cfg_lv_az_x0),
      .cfg_lv_az_z0    (cfg_lv_az_z0),
      .cfg_lv_az_pixel (cfg_lv_az_pixel),
      .cfg_lv_az_a0    (cfg_lv_az_a0),
      .cfg_lv_az_lscale(cfg_lv_az_lscale),
      .cfg_lv_el_x0    (cfg_lv_el_x0),
      .cfg_lv_el_z0    (cfg_lv_el_z0),
      .cfg_lv_el_pixel (cfg_lv_el_pixel),
      .cfg_lv_el_a0    (cfg_lv_el_a0),
      .cfg_lv_el_lscale(cfg_lv_el_lscale),
      .scv_status      (scv_status),
      .scv_dropped     (scv_dropped)
  );

  gbf_seq u_seq (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .tbl_ld_en       (tbl_ld_en),
      .tbl_ld_sel      (tbl_ld_sel),
      .tbl_ld_addr     (tbl_ld_addr),
      .tbl_ld_data     (tbl_ld_data),
      .reg_start       (reg_start),
      .reg_stop        (reg_stop),
      .reg_commit      (reg_commit),
      .reg_tbl_valid   (reg_tbl_valid),
      .reg_tbl_dbe     (reg_tbl_dbe),
      .seq_swap        (seq_swap),
      .cfg_mode        (cfg_mode),
      .cfg_op          (cfg_op),
      .cfg_zone        (cfg_zone),
      .cfg_passes      (cfg_passes),
      .cfg_events      (cfg_events),
      .cfg_lines       (cfg_lines),
      .cfg_nappes      (cfg_nappes),
      .cfg_samples     (cfg_samples),
      .cfg_step        (cfg_step),
      .cfg_span        (cfg_span),
      .cfg_r0          (cfg_r0),
      .cfg_dr          (cfg_dr),
      .cfg_skew        (cfg_skew),
      .cfg_vol_ring    (cfg_vol_ring),
      .cfg_trig_timeout(cfg_trig_timeout),
      .cfg_evt_timeout (cfg_evt_timeout),
      .cfg_grid        (cfg_grid),
      .cfg_planes      (cfg_planes),
      .cfg_env_shift   (cfg_env_shift),
      .cfg_vol_base    (cfg_vol_base),
      .cfg_vol_stride  (cfg_vol_stride),
      .tx_trigger      (tx_trigger),
      .txr_valid       (txr_valid),
      .txr_ready       (txr_ready),
      .txr_event_id    (txr_event_id),
      .txr_origin      (txr_origin),
      .txd_fp_valid    (txd_fp_valid),
      .txd_reads_done  (txd_reads_done),
      .lnk_lost        (lnk_lost),
      .win_overrun     (win_overrun),
      .cmp_axi_err     (cmp_axi_err),
      .cmp_vol_done    (cmp_vol_done),
      .seq_evt_start   (seq_evt_start),
      .seq_evt_active  (seq_evt_active),
      .seq_evt_abort   (seq_evt_abort),
      .seq_evt_id      (seq_evt_id),
      .seq_evt_origin  (seq_evt_origin),
      .seq_evt_az0     (seq_evt_az0),
      .seq_evt_el0     (seq_evt_el0),
      .seq_evt_width   (seq_evt_width),
      .seq_evt_height  (seq_evt_height),
      .seq_evt_brick   (seq_evt_brick),
      .seq_evt_pass    (seq_evt_pass),
      .seq_evt_index   (seq_evt_index),
      .seq_vol_start   (seq_vol_start),
      .seq_vol_number  (seq_vol_number),
      .seq_vol_end     (seq_vol_end),
      .seq_vol_aborted (seq_vol_aborted),
      .seq_group_valid (seq_group_valid),
      .seq_running     (seq_running),
      .seq_stopping    (seq_stopping),
      .seq_cfg_error   (seq_cfg_error),
      .seq_table_fault (seq_table_fault),
      .seq_vol_count   (seq_vol_count),
      .seq_irq_vol_done(seq_irq_vol_done),
      .seq_irq_stopped (seq_irq_stopped),
      .seq_rec_valid   (seq_rec_valid),
      .seq_rec_ready   (seq_rec_ready),
      .seq_rec_data    (seq_rec_data),
      .seq_rec_lost    (seq_rec_lost),
      .seq_tbl_sbe     (seq_tbl_sbe),
      .seq_tbl_dbe     (seq_tbl_dbe),
      .seq_tbl_err_addr(seq_tbl_err_addr)
  );

  gbf_lnk u_lnk (
      .lnk_clk         (lnk_clk),
      .lnk_rst_n       (lnk_rst_n),
      .lnk_valid       (lnk_valid),
      .lnk_ctrl        (lnk_ctrl),
      .lnk_data        (lnk_data),
      .clk             (clk),
      .rst_n           (core_rst_n),
      .seq_evt_start   (seq_evt_start),
      .seq_evt_active  (seq_evt_active),
      .seq_evt_abort   (seq_evt_abort),
      .seq_evt_id      (seq_evt_id),
      .cfg_samples     (cfg_samples),
      .cfg_skew        (cfg_skew),
      .lnk_wr_valid    (lnk_wr_valid),
      .lnk_wr_first    (lnk_wr_first),
      .lnk_wr_index    (lnk_wr_index),
      .lnk_wr_group    (lnk_wr_group),
      .lnk_wr_data     (lnk_wr_data),
      .lnk_slot_valid  (lnk_slot_valid),
      .lnk_slot_erase  (lnk_slot_erase),
      .lnk_slot_index  (lnk_slot_index),
      .lnk_lost        (lnk_lost),
      .lnk_rec_valid   (lnk_rec_valid),
      .lnk_rec_ready   (lnk_rec_ready),
      .lnk_rec_data    (lnk_rec_data),
      .lnk_rec_lost    (lnk_rec_lost),
      .reg_link_sel    (reg_link_sel),
      .lnk_stat_good   (lnk_stat_good),
      .lnk_stat_erased (lnk_stat_erased),
      .lnk_stat_dropped(lnk_stat_dropped),
      .lnk_stat_late   (lnk_stat_late),
      .lnk_stat_hwm    (lnk_stat_hwm)
  );

  gbf_hlth u_hlth (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .seq_evt_start (seq_evt_start),
      .seq_evt_active(seq_evt_active),
      .seq_evt_abort (seq_evt_abort),
      .seq_evt_id    (seq_evt_id),
      .cfg_hlth      (cfg_hlth),
      .lnk_wr_valid  (lnk_wr_valid),
      .lnk_wr_index  (lnk_wr_index),
      .lnk_wr_group  (lnk_wr_group),
      .lnk_wr_data   (lnk_wr_data),
      .lnk_slot_valid(lnk_slot_valid),
      .lnk_slot_erase(lnk_slot_erase),
      .lnk_slot_index(lnk_slot_index),
      .hlth_wr       (hlth_wr),
      .hlth_wr_addr  (hlth_wr_addr),
      .hlth_wr_data  (hlth_wr_data),
      .hlth_wr_mask  (hlth_wr_mask),
      .hlth_rd_addr  (hlth_rd_addr),
      .hlth_rd_value (hlth_rd_value),
      .hlth_rec_valid(hlth_rec_valid),
      .hlth_rec_ready(hlth_rec_ready),
      .hlth_rec_data (hlth_rec_data),
      .hlth_rec_lost (hlth_rec_lost),
      .hlth_mask     (hlth_mask)
  );

  gbf_wgt u_wgt (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .tbl_ld_en        (tbl_ld_en),
      .tbl_ld_sel       (tbl_ld_sel),
      .tbl_ld_addr      (tbl_ld_addr),
      .tbl_ld_data      (tbl_ld_data),
      .lnk_wr_valid     (lnk_wr_valid),
      .lnk_wr_first     (lnk_wr_first),
      .lnk_wr_index     (lnk_wr_index),
      .lnk_wr_group     (lnk_wr_group),
      .lnk_wr_data      (lnk_wr_data),
      .wgt_wr_valid     (wgt_wr_valid),
      .wgt_wr_first     (wgt_wr_first),
      .wgt_wr_index     (wgt_wr_index),
      .wgt_wr_group     (wgt_wr_group),
      .wgt_wr_data      (wgt_wr_data),
      .wgt_tbl_sbe      (wgt_tbl_sbe),
      .wgt_tbl_sbe_count(wgt_tbl_sbe_count),
      .wgt_tbl_dbe      (wgt_tbl_dbe),
      .wgt_tbl_err_addr (wgt_tbl_err_addr)
  );

  gbf_win u_win (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .seq_evt_start (seq_evt_start),
      .seq_evt_id    (seq_evt_id),
      .cfg_samples   (cfg_samples),
      .wgt_wr_valid  (wgt_wr_valid),
      .wgt_wr_first  (wgt_wr_first),
      .wgt_wr_index  (wgt_wr_index),
      .wgt_wr_group  (wgt_wr_group),
      .wgt_wr_data   (wgt_wr_data),
      .lnk_slot_valid(lnk_slot_valid),
      .lnk_slot_erase(lnk_slot_erase),
      .lnk_slot_index(lnk_slot_index),
      .txd_lo_pending(txd_lo_pending),
      .rxd_rd_valid  (rxd_rd_valid),
      .rxd_rd_index  (rxd_rd_index),
      .win_rd_data   (win_rd_data),
      .win_rd_erased (win_rd_erased),
      .win_commit    (win_commit),
      .win_overrun   (win_overrun),
      .win_rec_valid (win_rec_valid),
      .win_rec_ready (win_rec_ready),
      .win_rec_data  (win_rec_data)
  );

  gbf_txd u_txd (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .tbl_ld_en        (tbl_ld_en),
      .tbl_ld_sel       (tbl_ld_sel),
      .tbl_ld_addr      (tbl_ld_addr),
      .tbl_ld_data      (tbl_ld_data),
      .seq_evt_start    (seq_evt_start),
      .seq_evt_abort    (seq_evt_abort),
      .seq_evt_id       (seq_evt_id),
      .seq_evt_origin   (seq_evt_origin),
      .seq_evt_az0      (seq_evt_az0),
      .seq_evt_el0      (seq_evt_el0),
      .seq_evt_width    (seq_evt_width),
      .seq_evt_height   (seq_evt_height),
      .cfg_lines        (cfg_lines),
      .cfg_nappes       (cfg_nappes),
      .cfg_samples      (cfg_samples),
      .cfg_step         (cfg_step),
      .cfg_span         (cfg_span),
      .cfg_r0           (cfg_r0),
      .cfg_dr           (cfg_dr),
      .cfg_pitch        (cfg_pitch),
      .win_commit       (win_commit),
      .rxd_row_ready    (rxd_row_ready),
      .cmp_room         (cmp_room),
      .txd_fp_valid     (txd_fp_valid),
      .txd_fp_nappe     (txd_fp_nappe),
      .txd_fp_line      (txd_fp_line),
      .txd_fp_evt_id    (txd_fp_evt_id),
      .txd_fp_first     (txd_fp_first),
      .txd_fp_last      (txd_fp_last),
      .txd_fp_tx        (txd_fp_tx),
      .txd_fp_lo        (txd_fp_lo),
      .txd_fp_kt        (txd_fp_kt),
      .txd_fp_kp        (txd_fp_kp),
      .txd_fp_r         (txd_fp_r),
      .txd_next_nappe   (txd_next_nappe),
      .txd_lo_pending   (txd_lo_pending),
      .txd_reads_done   (txd_reads_done),
      .txd_busy_cycles  (txd_busy_cycles),
      .txd_budget_cycles(txd_budget_cycles),
      .txd_tbl_sbe      (txd_tbl_sbe),
      .txd_tbl_dbe      (txd_tbl_dbe),
      .txd_tbl_err_addr (txd_tbl_err_addr)
  );

  gbf_rxd u_rxd (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .tbl_ld_en        (tbl_ld_en),
      .tbl_ld_sel       (tbl_ld_sel),
      .tbl_ld_addr      (tbl_ld_addr),
      .tbl_ld_data      (tbl_ld_data),
      .seq_evt_start    (seq_evt_start),
      .seq_evt_abort    (seq_evt_abort),
      .cfg_nappes       (cfg_nappes),
      .cfg_span         (cfg_span),
      .cfg_samples      (cfg_samples),
      .cfg_pitch        (cfg_pitch),
      .cfg_fnum         (cfg_fnum),
      .txd_fp_valid     (txd_fp_valid),
      .txd_fp_nappe     (txd_fp_nappe),
      .txd_fp_line      (txd_fp_line),
      .txd_fp_evt_id    (txd_fp_evt_id),
      .txd_fp_first     (txd_fp_first),
      .txd_fp_last      (txd_fp_last),
      .txd_fp_tx        (txd_fp_tx),
      .txd_fp_lo        (txd_fp_lo),
      .txd_fp_kt        (txd_fp_kt),
      .txd_fp_kp        (txd_fp_kp),
      .txd_fp_r         (txd_fp_r),
      .txd_next_nappe   (txd_next_nappe),
      .rxd_row_ready    (rxd_row_ready),
      .rxd_rd_valid     (rxd_rd_valid),
      .rxd_rd_index     (rxd_rd_index),
      .rxd_rd_outwin    (rxd_rd_outwin),
      .rxd_rd_outap     (rxd_rd_outap),
      .rxd_fp_nappe     (rxd_fp_nappe),
      .rxd_fp_line      (rxd_fp_line),
      .rxd_fp_evt_id    (rxd_fp_evt_id),
      .rxd_fp_first     (rxd_fp_first),
      .rxd_fp_last      (rxd_fp_last),
      .rxd_tbl_sbe      (rxd_tbl_sbe),
      .rxd_tbl_sbe_count(rxd_tbl_sbe_count),
      .rxd_tbl_dbe      (rxd_tbl_dbe),
      .rxd_tbl_err_addr (rxd_tbl_err_addr)
  );

  gbf_das u_das (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .tbl_ld_en        (tbl_ld_en),
      .tbl_ld_sel       (tbl_ld_sel),
      .tbl_ld_addr      (tbl_ld_addr),
      .tbl_ld_data      (tbl_ld_data),
      .seq_evt_start    (seq_evt_start),
      .cfg_chmask       (cfg_chmask),
      .hlth_mask        (hlth_mask),
      .rxd_rd_valid     (rxd_rd_valid),
      .rxd_rd_outwin    (rxd_rd_outwin),
      .rxd_rd_outap     (rxd_rd_outap),
      .rxd_fp_nappe     (rxd_fp_nappe),
      .rxd_fp_line      (rxd_fp_line),
      .rxd_fp_evt_id    (rxd_fp_evt_id),
      .rxd_fp_first     (rxd_fp_first),
      .rxd_fp_last      (rxd_fp_last),
      .win_rd_data      (win_rd_data),
      .win_rd_erased    (win_rd_erased),
      .das_fp_valid     (das_fp_valid),
      .das_fp_value     (das_fp_value),
      .das_fp_empty     (das_fp_empty),
      .das_fp_ninc      (das_fp_ninc),
      .das_fp_nappe     (das_fp_nappe),
      .das_fp_line      (das_fp_line),
      .das_fp_evt_id    (das_fp_evt_id),
      .das_fp_first     (das_fp_first),
      .das_fp_last      (das_fp_last),
      .das_rec_valid    (das_rec_valid),
      .das_rec_ready    (das_rec_ready),
      .das_rec_data     (das_rec_data),
      .das_rec_merged   (das_rec_merged),
      .das_win_sbe_count(das_win_sbe_count),
      .das_win_dbe_count(das_win_dbe_count),
      .das_empty_count  (das_empty_count)
  );

  gbf_env u_env (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .cfg_lines     (cfg_lines),
      .cfg_nappes    (cfg_nappes),
      .cfg_env_shift (cfg_env_shift),
      .cfg_fir_i     (cfg_fir_i),
      .cfg_fir_q     (cfg_fir_q),
      .cfg_log_gain  (cfg_log_gain),
      .cfg_log_offset(cfg_log_offset),
      .seq_evt_abort (seq_evt_abort),
      .seq_evt_id    (seq_evt_id),
      .das_fp_valid  (das_fp_valid),
      .das_fp_value  (das_fp_value),
      .das_fp_empty  (das_fp_empty),
      .das_fp_nappe  (das_fp_nappe),
      .das_fp_line   (das_fp_line),
      .das_fp_evt_id (das_fp_evt_id),
      .das_fp_first  (das_fp_first),
      .das_fp_last   (das_fp_last),
      .env_vox_valid (env_vox_valid),
      .env_vox_data  (env_vox_data),
      .env_vox_nappe (env_vox_nappe),
      .env_vox_line  (env_vox_line),
      .env_vox_evt_id(env_vox_evt_id),
      .env_vox_last  (env_vox_last)
  );

  gbf_cmp u_cmp (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .cfg_mode       (cfg_mode),
      .cfg_op         (cfg_op),
      .cfg_passes     (cfg_passes),
      .cfg_events     (cfg_events),
      .cfg_lines      (cfg_lines),
      .cfg_nappes     (cfg_nappes),
      .cfg_vol_base   (cfg_vol_base),
      .cfg_vol_stride (cfg_vol_stride),
      .cfg_vol_ring   (cfg_vol_ring),
      .seq_vol_start  (seq_vol_start),
      .seq_vol_number (seq_vol_number),
      .seq_vol_end    (seq_vol_end),
      .seq_vol_aborted(seq_vol_aborted),
      .seq_group_valid(seq_group_valid),
      .seq_evt_start  (seq_evt_start),
      .seq_evt_abort  (seq_evt_abort),
      .seq_evt_id     (seq_evt_id),
      .seq_evt_brick  (seq_evt_brick),
      .seq_evt_pass   (seq_evt_pass),
      .env_vox_valid  (env_vox_valid),
      .env_vox_data   (env_vox_data),
      .env_vox_nappe  (env_vox_nappe),
      .env_vox_line   (env_vox_line),
      .env_vox_evt_id (env_vox_evt_id),
      .env_vox_last   (env_vox_last),
      .cmp_room       (cmp_room),
      .cmp_axi_err    (cmp_axi_err),
      .cmp_vol_done   (cmp_vol_done),
      .cmp_rec_valid  (cmp_rec_valid),
      .cmp_rec_ready  (cmp_rec_ready),
      .cmp_rec_data   (cmp_rec_data),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .cmp_fin_valid  (cmp_fin_valid),
      .cmp_fin_group  (cmp_fin_group),
      .cmp_fin_nappe  (cmp_fin_nappe),
      .cmp_fin_line   (cmp_fin_line),
      .cmp_fin_voxel  (cmp_fin_voxel)
  );

  gbf_scv u_scv (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .cfg_grid        (cfg_grid),
      .cfg_planes      (cfg_planes),
      .cfg_nappes      (cfg_nappes),
      .cfg_r0          (cfg_r0),
      .cfg_lv_enable   (cfg_lv_enable),
      .cfg_lv_nscale   (cfg_lv_nscale),
      .cfg_lv_az_x0    (cfg_lv_az_x0),
      .cfg_lv_az_z0    (cfg_lv_az_z0),
      .cfg_lv_az_pixel (cfg_lv_az_pixel),
      .cfg_lv_az_a0    (cfg_lv_az_a0),
      .cfg_lv_az_lscale(cfg_lv_az_lscale),
      .cfg_lv_el_x0    (cfg_lv_el_x0),
      .cfg_lv_el_z0    (cfg_lv_el_z0),
      .cfg_lv_el_pixel (cfg_lv_el_pixel),
      .cfg_lv_el_a0    (cfg_lv_el_a0),
      .cfg_lv_el_lscale(cfg_lv_el_lscale),
      .seq_vol_start   (seq_vol_start),
      .seq_vol_aborted (seq_vol_aborted),
      .seq_evt_start   (seq_evt_start),
      .seq_evt_brick   (seq_evt_brick),
      .seq_evt_az0     (seq_evt_az0),
      .seq_evt_el0     (seq_evt_el0),
      .seq_evt_width   (seq_evt_width),
      .seq_evt_height  (seq_evt_height),
      .seq_group_valid (seq_group_valid),
      .cmp_vol_done    (cmp_vol_done),
      .cmp_fin_valid   (cmp_fin_valid),
      .cmp_fin_group   (cmp_fin_group),
      .cmp_fin_nappe   (cmp_fin_nappe),
      .cmp_fin_line    (cmp_fin_line),
      .cmp_fin_voxel   (cmp_fin_voxel),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tid      (m_axis_tid),
      .scv_status      (scv_status),
      .scv_dropped     (scv_dropped)
  );

endmodule
