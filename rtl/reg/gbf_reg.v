// Register file and host port
`include "gbf_build.vh"

module gbf_reg (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                s_axil_awvalid,
    output wire                                s_axil_awready,
    input  wire [        `GBF_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [         `GBF_AXI_PROT_W-1:0] s_axil_awprot,
    input  wire                                s_axil_wvalid,
    output wire                                s_axil_wready,
    input  wire [        `GBF_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [      `GBF_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output wire                                s_axil_bvalid,
    input  wire                                s_axil_bready,
    output wire [         `GBF_AXI_RESP_W-1:0] s_axil_bresp,
    input  wire                                s_axil_arvalid,
    output wire                                s_axil_arready,
    input  wire [        `GBF_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [         `GBF_AXI_PROT_W-1:0] s_axil_arprot,
    output wire                                s_axil_rvalid,
    input  wire                                s_axil_rready,
    output wire [        `GBF_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [         `GBF_AXI_RESP_W-1:0] s_axil_rresp,
    output wire                                irq,
    output wire [             `GBF_MODE_W-1:0] cfg_mode,
    output wire [               `GBF_OP_W-1:0] cfg_op,
    output wire [             `GBF_ZONE_W-1:0] cfg_zone,
    output wire [             `GBF_PASS_W-1:0] cfg_passes,
    output wire [           `GBF_EVENTS_W-1:0] cfg_events,
    output wire [            `GBF_LINES_W-1:0] cfg_lines,
    output wire [           `GBF_NAPPES_W-1:0] cfg_nappes,
    output wire [              `GBF_IDX_W-1:0] cfg_samples,
    output wire [             `GBF_STEP_W-1:0] cfg_step,
    output wire [             `GBF_SPAN_W-1:0] cfg_span,
    output wire [           `GBF_RADIUS_W-1:0] cfg_r0,
    output wire [      `GBF_RADIUS_STEP_W-1:0] cfg_dr,
    output wire [            `GBF_PITCH_W-1:0] cfg_pitch,
    output wire [             `GBF_FNUM_W-1:0] cfg_fnum,
    output wire [             `GBF_SKEW_W-1:0] cfg_skew,
    output wire [        `GBF_ENV_SHIFT_W-1:0] cfg_env_shift,
    output wire [         `GBF_LOG_GAIN_W-1:0] cfg_log_gain,
    output wire [       `GBF_LOG_OFFSET_W-1:0] cfg_log_offset,
    output wire [         `GBF_AXI_ADDR_W-1:0] cfg_vol_base,
    output wire [         `GBF_AXI_ADDR_W-1:0] cfg_vol_stride,
    output wire [         `GBF_VOL_RING_W-1:0] cfg_vol_ring,
    output wire [     `GBF_TRIG_TIMEOUT_W-1:0] cfg_trig_timeout,
    output wire [      `GBF_EVT_TIMEOUT_W-1:0] cfg_evt_timeout,
    output wire [             `GBF_GRID_W-1:0] cfg_grid,
    output wire [           `GBF_PLANES_W-1:0] cfg_planes,
    output wire [`GBF_FIR_TAPS*`GBF_TAP_W-1:0] cfg_fir_i,
    output wire [`GBF_FIR_TAPS*`GBF_TAP_W-1:0] cfg_fir_q,
    output wire [               `GBF_N_CH-1:0] cfg_chmask,
    output wire                                tbl_ld_en,
    output wire [          `GBF_TBL_SEL_W-1:0] tbl_ld_sel,
    output wire [         `GBF_TBL_ADDR_W-1:0] tbl_ld_addr,
    output wire [         `GBF_TBL_DATA_W-1:0] tbl_ld_data,
    output wire                                reg_start,
    output wire                                reg_stop,
    output wire                                reg_commit,
    output wire [             `GBF_TABLES-1:0] reg_tbl_valid,
    output wire                                reg_tbl_dbe,
    output wire [         `GBF_LINK_SEL_W-1:0] reg_link_sel,
    input  wire                                seq_swap,
    input  wire                                seq_running,
    input  wire                                seq_stopping,
    input  wire                                seq_cfg_error,
    input  wire                                seq_table_fault,
    input  wire [              `GBF_VOL_W-1:0] seq_vol_count,
    input  wire [              `GBF_VOL_W-1:0] seq_vol_number,
    input  wire                                seq_vol_aborted,
    input  wire [           `GBF_EVT_ID_W-1:0] seq_evt_id,
    input  wire [            `GBF_EVENT_W-1:0] seq_evt_index,
    input  wire [             `GBF_PASS_W-1:0] seq_evt_pass,
    input  wire                                seq_irq_vol_done,
    input  wire                                seq_irq_stopped,
    input  wire                                lnk_rec_valid,
    output wire                                lnk_rec_ready,
    input  wire [              `GBF_REC_W-1:0] lnk_rec_data,
    input  wire                                win_rec_valid,
    output wire                                win_rec_ready,
    input  wire [              `GBF_REC_W-1:0] win_rec_data,
    input  wire                                das_rec_valid,
    output wire                                das_rec_ready,
    input  wire [              `GBF_REC_W-1:0] das_rec_data,
    input  wire                                seq_rec_valid,
    output wire                                seq_rec_ready,
    input  wire [              `GBF_REC_W-1:0] seq_rec_data,
    input  wire                                cmp_rec_valid,
    output wire                                cmp_rec_ready,
    input  wire [              `GBF_REC_W-1:0] cmp_rec_data,
    input  wire [          `GBF_TBL_ERR_W-1:0] tbl_sbe,
    input  wire [        `GBF_SBE_COUNT_W-1:0] wgt_sbe_count,
    input  wire [        `GBF_SBE_COUNT_W-1:0] rxd_sbe_count,
    input  wire [          `GBF_TBL_ERR_W-1:0] tbl_dbe,
    input  wire [          `GBF_TBL_ERR_W-1:0] tbl_err_addr,
    input  wire [        `GBF_LINK_STAT_W-1:0] lnk_stat_good,
    input  wire [        `GBF_LINK_STAT_W-1:0] lnk_stat_erased,
    input  wire [        `GBF_LINK_STAT_W-1:0] lnk_stat_dropped,
    input  wire [        `GBF_LINK_STAT_W-1:0] lnk_stat_late,
    input  wire [        `GBF_LINK_STAT_W-1:0] lnk_stat_hwm,
    input  wire [            `GBF_COUNT_W-1:0] win_sbe_count,
    input  wire [            `GBF_COUNT_W-1:0] win_dbe_count,
    input  wire [            `GBF_COUNT_W-1:0] lnk_rec_lost,
    input  wire [            `GBF_COUNT_W-1:0] das_rec_merged,
    input  wire [            `GBF_COUNT_W-1:0] seq_rec_lost,
    input  wire [            `GBF_COUNT_W-1:0] empty_count,
    input  wire [            `GBF_COUNT_W-1:0] busy_cycles,
    input  wire [            `GBF_COUNT_W-1:0] budget_cycles,
    output wire [         `GBF_HLTH_CFG_W-1:0] cfg_hlth,
    output wire                                hlth_wr,
    output wire [        `GBF_AXIL_ADDR_W-1:0] hlth_wr_addr,
    output wire [        `GBF_AXIL_DATA_W-1:0] hlth_wr_data,
    output wire [        `GBF_AXIL_DATA_W-1:0] hlth_wr_mask,
    output wire [        `GBF_AXIL_ADDR_W-1:0] hlth_rd_addr,
    input  wire [        `GBF_AXIL_DATA_W-1:0] hlth_rd_value,
    input  wire                                hlth_rec_valid,
    output wire                                hlth_rec_ready,
    input  wire [              `GBF_REC_W-1:0] hlth_rec_data,
    input  wire [        `GBF_HLTH_LOST_W-1:0] hlth_rec_lost,
    output wire                                cfg_lv_enable,
    output wire [         `GBF_LV_SCALE_W-1:0] cfg_lv_nscale,
    output wire [           `GBF_LV_POS_W-1:0] cfg_lv_az_x0,
    output wire [           `GBF_LV_POS_W-1:0] cfg_lv_az_z0,
    output wire [         `GBF_LV_PIXEL_W-1:0] cfg_lv_az_pixel,
    output wire [         `GBF_LV_ANGLE_W-1:0] cfg_lv_az_a0,
    output wire [         `GBF_LV_SCALE_W-1:0] cfg_lv_az_lscale,
    output wire [           `GBF_LV_POS_W-1:0] cfg_lv_el_x0,
    output wire [           `GBF_LV_POS_W-1:0] cfg_lv_el_z0,
    output wire [         `GBF_LV_PIXEL_W-1:0] cfg_lv_el_pixel,
    output wire [         `GBF_LV_ANGLE_W-1:0] cfg_lv_el_a0,
    output wire [         `GBF_LV_SCALE_W-1:0] cfg_lv_el_lscale,
    input  wire [        `GBF_AXIL_DATA_W-1:0] scv_status,
    input  wire [         `GBF_LV_COUNT_W-1:0] scv_dropped
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_regs.vh"

  localparam integer DATA_W = `GBF_AXIL_DATA_W;
  localparam integer ADDR_W = `GBF_AXIL_ADDR_W;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer BYTE_OFFSET_W = 2;
  localparam integer FIR_PAGE_LSB = 4;
  localparam integer MASK_WORD_LSB = BYTE_OFFSET_W;
  localparam integer MASK_WORD_W = 5;
  localparam integer MASK_PAGE_LSB = MASK_WORD_LSB + MASK_WORD_W;
  localparam integer CHMASK_WORDS = GBF_N_CH / DATA_W;
  localparam [MASK_WORD_W:0] CHMASK_LIMIT = CHMASK_WORDS[MASK_WORD_W:0];
  localparam [`GBF_AXI_RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam [`GBF_AXI_RESP_W-1:0] RESP_SLVERR = 2'b10;
  localparam integer BUILD_SIZE_W = 8;
  localparam integer BUILD_DEPTH_W = 16;
  localparam [BUILD_SIZE_W-1:0] BUILD_COLS = GBF_COLS[BUILD_SIZE_W-1:0];
  localparam [BUILD_SIZE_W-1:0] BUILD_ROWS = GBF_ROWS[BUILD_SIZE_W-1:0];
  localparam [BUILD_DEPTH_W-1:0] BUILD_DEPTH = GBF_D[BUILD_DEPTH_W-1:0];
  localparam [DATA_W-1:0] BUILD_VALUE = {BUILD_DEPTH, BUILD_ROWS, BUILD_COLS};
  localparam integer COUNT_W = `GBF_COUNT_W;
  localparam integer TABLE_ID_W = $clog2(`GBF_TABLES);
  localparam integer TBL_SEL_W = `GBF_TBL_SEL_W;
  localparam integer TBL_ADDR_W = `GBF_TBL_ADDR_W;
  localparam integer LINK_SEL_W = `GBF_LINK_SEL_W;
  localparam integer EVT_STATUS_W = `GBF_PASS_W + `GBF_EVENT_W + `GBF_EVT_ID_W;
  localparam integer COMMIT_BIT = 0;
  localparam integer FAULT_POP_BIT = 0;
  localparam integer FAULT_CLEAR_BIT = 1;
  localparam [DATA_W-1:0] TBL_SEL_FIELD = {{(DATA_W - TBL_SEL_W) {1'b0}}, {TBL_SEL_W{1'b1}}};
  localparam [DATA_W-1:0] TBL_ADDR_FIELD = {{(DATA_W - TBL_ADDR_W) {1'b0}}, {TBL_ADDR_W{1'b1}}};
  localparam [DATA_W-1:0] IRQ_FIELD = {{(DATA_W - GBF_IRQ_W) {1'b0}}, {GBF_IRQ_W{1'b1}}};
  localparam [DATA_W-1:0] LINK_SEL_FIELD = {{(DATA_W - LINK_SEL_W) {1'b0}}, {LINK_SEL_W{1'b1}}};

  // Leave reset
  reg reg_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reg_live <= 1'b0;
    else reg_live <= 1'b1;
  end

  // Capture the write address and data in any order
  reg                         reg_aw_full;
  reg  [  GBF_REG_WORD_W-1:0] reg_aw_word;
  reg                         reg_w_full;
  reg  [`GBF_AXIL_DATA_W-1:0] reg_w_data;
  reg  [          STRB_W-1:0] reg_w_strb;
  reg                         reg_bvalid;
  reg  [ `GBF_AXI_RESP_W-1:0] reg_bresp;
  wire                        reg_aw_take = s_axil_awvalid && s_axil_awready;
  wire                        reg_w_take = s_axil_wvalid && s_axil_wready;
  wire                        reg_wr_go = reg_aw_full && reg_w_full;
  wire                        reg_wr_error;

  assign s_axil_awready = reg_live && !reg_aw_full && !reg_bvalid;
  assign s_axil_wready  = reg_live && !reg_w_full && !reg_bvalid;
  assign s_axil_bvalid  = reg_bvalid;
  assign s_axil_bresp   = reg_bresp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_aw_full <= 1'b0;
      reg_aw_word <= {GBF_REG_WORD_W{1'b0}};
      reg_w_full  <= 1'b0;
      reg_w_data  <= {DATA_W{1'b0}};
      reg_w_strb  <= {STRB_W{1'b0}};
      reg_bvalid  <= 1'b0;
      reg_bresp   <= RESP_OKAY;
    end else begin
      if (reg_aw_take) begin
        reg_aw_full <= 1'b1;
        reg_aw_word <= s_axil_awaddr[ADDR_W-1:BYTE_OFFSET_W];
      end else if (reg_wr_go) begin
        reg_aw_full <= 1'b0;
      end
      if (reg_w_take) begin
        reg_w_full <= 1'b1;
        reg_w_data <= s_axil_wdata;
        reg_w_strb <= s_axil_wstrb;
      end else if (reg_wr_go) begin
        reg_w_full <= 1'b0;
      end
      if (reg_wr_go) begin
        reg_bvalid <= 1'b1;
        reg_bresp  <= reg_wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        reg_bvalid <= 1'b0;
      end
    end
  end

  // Capture the read address, and hold it while a write goes first
  reg                         reg_ar_full;
  reg  [  GBF_REG_WORD_W-1:0] reg_ar_word;
  reg                         reg_rd_s1;
  reg                         reg_rvalid;
  reg  [`GBF_AXIL_DATA_W-1:0] reg_rdata;
  reg  [ `GBF_AXI_RESP_W-1:0] reg_rresp;
  wire                        reg_ar_take = s_axil_arvalid && s_axil_arready;
  wire                        reg_rd_go = reg_ar_full && !reg_wr_go;

  assign s_axil_arready = reg_live && !reg_ar_full && !reg_rd_s1 && !reg_rvalid;
  assign s_axil_rvalid  = reg_rvalid;
  assign s_axil_rdata   = reg_rdata;
  assign s_axil_rresp   = reg_rresp;

  // Decode the write
  wire    [`GBF_AXIL_ADDR_W-1:0] reg_wr_addr = {reg_aw_word, {BYTE_OFFSET_W{1'b0}}};
  reg     [`GBF_AXIL_DATA_W-1:0] reg_wr_mask;
  integer                        strb_index;

  always @(*) begin
    for (strb_index = 0; strb_index < STRB_W; strb_index = strb_index + 1) begin
      reg_wr_mask[8*strb_index+:8] = {8{reg_w_strb[strb_index]}};
    end
  end

  wire [`GBF_AXIL_DATA_W-1:0] reg_wr_bits = reg_w_data & reg_wr_mask;
  wire reg_busy;
  reg reg_start_pulse;
  reg reg_commit_pending;
  wire reg_tbl_in_range;
  wire [`GBF_TBL_SEL_W-1:0] reg_tbl_sel;
  wire [`GBF_TBL_ADDR_W-1:0] reg_tbl_addr;
  reg reg_wr_mapped;
  reg reg_wr_refused;
  reg reg_wr_shadow;
  wire reg_lv_wr_hit;
  wire reg_lv_rd_hit;
  wire [`GBF_AXIL_DATA_W-1:0] reg_lv_value;

  // Find the filter and channel mask words
  wire reg_wr_fir_i = reg_wr_addr[ADDR_W-1:FIR_PAGE_LSB] == GBF_R_FIR_I[ADDR_W-1:FIR_PAGE_LSB];
  wire reg_wr_fir_q = reg_wr_addr[ADDR_W-1:FIR_PAGE_LSB] == GBF_R_FIR_Q[ADDR_W-1:FIR_PAGE_LSB];
  wire reg_wr_in_mask = {1'b0, reg_wr_addr[MASK_WORD_LSB+:MASK_WORD_W]} < CHMASK_LIMIT;
  wire reg_wr_chmask = reg_wr_addr[ADDR_W-1:MASK_PAGE_LSB] == GBF_R_CHMASK[ADDR_W-1:MASK_PAGE_LSB] &&
      reg_wr_in_mask;
  wire reg_wr_hmask = reg_wr_addr[ADDR_W-1:MASK_PAGE_LSB] == GBF_R_HMASK[ADDR_W-1:MASK_PAGE_LSB] &&
      reg_wr_in_mask;

  // Merge the written bytes into a register value
  function [`GBF_AXIL_DATA_W-1:0] merge;
    input [`GBF_AXIL_DATA_W-1:0] old;
    input [`GBF_AXIL_DATA_W-1:0] data;
    input [`GBF_AXIL_DATA_W-1:0] mask;
    input [`GBF_AXIL_DATA_W-1:0] field;
    begin
      merge = ((old & ~mask) | (data & mask)) & field;
    end
  endfunction

  // Table selection and address after the written bytes
  wire [`GBF_AXIL_DATA_W-1:0] reg_sel_next = merge(
      {{(DATA_W - TBL_SEL_W) {1'b0}}, reg_tbl_sel}, reg_w_data, reg_wr_mask, TBL_SEL_FIELD
  );
  wire [`GBF_AXIL_DATA_W-1:0] reg_addr_next = merge(
      {{(DATA_W - TBL_ADDR_W) {1'b0}}, reg_tbl_addr}, reg_w_data, reg_wr_mask, TBL_ADDR_FIELD
  );

  always @(*) begin
    reg_wr_mapped  = 1'b1;
    reg_wr_refused = 1'b0;
    reg_wr_shadow  = 1'b0;
    case (reg_wr_addr)
      GBF_R_CTRL, GBF_R_COMMIT, GBF_R_IRQ_STATUS, GBF_R_IRQ_ENABLE, GBF_R_FAULT_POP, GBF_R_LINK_SEL:
      ;
      GBF_R_TBL_SEL: begin
        reg_wr_refused = reg_busy || reg_sel_next[TBL_SEL_W-1:TABLE_ID_W] != {(TBL_SEL_W - TABLE_ID_W) {1'b0}};
      end
      GBF_R_TBL_ADDR, GBF_R_TBL_CRC: reg_wr_refused = reg_busy;
      GBF_R_TBL_DATA: reg_wr_refused = reg_busy || !reg_tbl_in_range;
      GBF_R_MODE, GBF_R_EVENTS, GBF_R_LINES, GBF_R_NAPPES, GBF_R_SAMPLES, GBF_R_STEP, GBF_R_SPAN,
      GBF_R_NAPPE_R0, GBF_R_NAPPE_DR, GBF_R_PITCH, GBF_R_FNUM, GBF_R_SKEW, GBF_R_ENV_SHIFT,
      GBF_R_LOG_GAIN, GBF_R_LOG_OFFSET, GBF_R_VOL_BASE, GBF_R_VOL_STRIDE, GBF_R_VOL_RING,
      GBF_R_TRIG_TIMEOUT, GBF_R_EVT_TIMEOUT, GBF_R_GRID, GBF_R_PLANES:
      reg_wr_shadow = 1'b1;
      GBF_R_HLTH_CTRL, GBF_R_HLTH_CLEAR, GBF_R_HLTH_SEL: ;
      GBF_R_HLTH_WINDOW, GBF_R_HLTH_START, GBF_R_HLTH_MEAN_MAX, GBF_R_HLTH_ENERGY_MIN,
      GBF_R_HLTH_ENERGY_MAX, GBF_R_HLTH_SAT_MAX, GBF_R_HLTH_STUCK_CHECK:
      reg_wr_shadow = 1'b1;
      default: begin
        reg_wr_shadow = reg_wr_fir_i || reg_wr_fir_q || reg_wr_chmask;
        reg_wr_mapped = reg_wr_shadow || reg_wr_hmask;
      end
    endcase

    // Live view geometry
    if (reg_lv_wr_hit) begin
      reg_wr_mapped = 1'b1;
      reg_wr_shadow = 1'b1;
    end

    if (reg_wr_shadow) reg_wr_refused = reg_commit_pending;
  end

  assign reg_wr_error = !reg_wr_mapped || reg_wr_refused;

  // Qualify the accepted writes
  wire reg_wr_ok = reg_wr_go && !reg_wr_error;
  wire reg_shadow_we = reg_wr_ok && reg_wr_shadow;

  // Control, commit, interrupts and link selection
  reg reg_stop_pulse;
  reg [GBF_IRQ_W-1:0] reg_irq_status;
  reg [GBF_IRQ_W-1:0] reg_irq_enable;
  reg reg_irq;
  reg [`GBF_LINK_SEL_W-1:0] reg_link_select;
  reg reg_dbe_pulse;
  wire reg_fault_pushed;
  wire reg_fault_dropped;
  wire reg_tbl_dbe_any = tbl_dbe[`GBF_TABLES-1:0] != {`GBF_TABLES{1'b0}};
  wire [GBF_IRQ_W-1:0] reg_irq_set = {
    reg_tbl_dbe_any, reg_fault_dropped, seq_irq_stopped, reg_fault_pushed, seq_irq_vol_done
  };
  wire [GBF_IRQ_W-1:0] reg_irq_clear = (reg_wr_ok && reg_wr_addr == GBF_R_IRQ_STATUS) ?
      reg_wr_bits[GBF_IRQ_W-1:0] : {GBF_IRQ_W{1'b0}};
  wire reg_commit_set = reg_wr_ok && reg_wr_addr == GBF_R_COMMIT && reg_wr_bits[COMMIT_BIT];

  wire [`GBF_AXIL_DATA_W-1:0] reg_irq_enable_next = merge(
      {{(DATA_W - GBF_IRQ_W) {1'b0}}, reg_irq_enable}, reg_w_data, reg_wr_mask, IRQ_FIELD
  );
  wire [`GBF_AXIL_DATA_W-1:0] reg_link_select_next = merge(
      {{(DATA_W - LINK_SEL_W) {1'b0}}, reg_link_select}, reg_w_data, reg_wr_mask, LINK_SEL_FIELD
  );

  assign reg_busy = seq_running || reg_start_pulse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_start_pulse <= 1'b0;
      reg_stop_pulse <= 1'b0;
      reg_commit_pending <= 1'b0;
      reg_irq_status <= {GBF_IRQ_W{1'b0}};
      reg_irq_enable <= {GBF_IRQ_W{1'b0}};
      reg_irq <= 1'b0;
      reg_link_select <= {LINK_SEL_W{1'b0}};
      reg_dbe_pulse <= 1'b0;
    end else begin
      reg_start_pulse <= reg_wr_ok && reg_wr_addr == GBF_R_CTRL && reg_wr_bits[GBF_CTRL_START];
      reg_stop_pulse  <= reg_wr_ok && reg_wr_addr == GBF_R_CTRL && reg_wr_bits[GBF_CTRL_STOP];

      // A COMMIT write in the clock of the copy sets the flag again
      if (reg_commit_set) reg_commit_pending <= 1'b1;
      else if (seq_swap) reg_commit_pending <= 1'b0;

      // A new event wins over a clear in the same clock
      reg_irq_status <= (reg_irq_status & ~reg_irq_clear) | reg_irq_set;
      if (reg_wr_ok && reg_wr_addr == GBF_R_IRQ_ENABLE) begin
        reg_irq_enable <= reg_irq_enable_next[GBF_IRQ_W-1:0];
      end
      reg_irq <= (reg_irq_status & reg_irq_enable) != {GBF_IRQ_W{1'b0}};
      if (reg_wr_ok && reg_wr_addr == GBF_R_LINK_SEL) begin
        reg_link_select <= reg_link_select_next[LINK_SEL_W-1:0];
      end
      reg_dbe_pulse <= reg_tbl_dbe_any;
    end
  end

  assign irq          = reg_irq;
  assign reg_start    = reg_start_pulse;
  assign reg_stop     = reg_stop_pulse;
  assign reg_commit   = reg_commit_pending;
  assign reg_tbl_dbe  = reg_dbe_pulse;
  assign reg_link_sel = reg_link_select;

  // Shadow and working sets
  wire [`GBF_AXIL_DATA_W-1:0] reg_shadow_value;
  wire [`GBF_AXIL_ADDR_W-1:0] reg_rd_addr = {reg_ar_word, {BYTE_OFFSET_W{1'b0}}};

  gbf_reg_cfg u_cfg (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_shadow_we   (reg_shadow_we),
      .reg_wr_addr     (reg_wr_addr),
      .reg_w_data      (reg_w_data),
      .reg_wr_mask     (reg_wr_mask),
      .reg_rd_addr     (reg_rd_addr),
      .reg_shadow_value(reg_shadow_value),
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
      .cfg_hlth        (cfg_hlth)
  );

  gbf_reg_lv u_lv (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_shadow_we   (reg_shadow_we),
      .reg_wr_addr     (reg_wr_addr),
      .reg_w_data      (reg_w_data),
      .reg_wr_mask     (reg_wr_mask),
      .reg_rd_addr     (reg_rd_addr),
      .reg_lv_wr_hit   (reg_lv_wr_hit),
      .reg_lv_rd_hit   (reg_lv_rd_hit),
      .reg_lv_value    (reg_lv_value),
      .seq_swap        (seq_swap),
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
      .cfg_lv_el_lscale(cfg_lv_el_lscale)
  );

  // Table load port
  wire                      reg_crc_fail;
  wire [`GBF_TBL_SEL_W-1:0] reg_crc_table;

  gbf_reg_tbl u_tbl (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_sel_wr         (reg_wr_ok && reg_wr_addr == GBF_R_TBL_SEL),
      .reg_sel_value      (reg_sel_next[TBL_SEL_W-1:0]),
      .reg_addr_wr        (reg_wr_ok && reg_wr_addr == GBF_R_TBL_ADDR),
      .reg_addr_value     (reg_addr_next[TBL_ADDR_W-1:0]),
      .reg_data_wr        (reg_wr_ok && reg_wr_addr == GBF_R_TBL_DATA),
      .reg_data_value     (reg_wr_bits),
      .reg_crc_wr         (reg_wr_ok && reg_wr_addr == GBF_R_TBL_CRC),
      .reg_crc_value      (reg_wr_bits),
      .reg_tbl_sel        (reg_tbl_sel),
      .reg_tbl_addr       (reg_tbl_addr),
      .reg_tbl_in_range   (reg_tbl_in_range),
      .reg_tbl_valid_flags(reg_tbl_valid),
      .reg_crc_fail       (reg_crc_fail),
      .reg_crc_table      (reg_crc_table),
      .tbl_ld_en          (tbl_ld_en),
      .tbl_ld_sel         (tbl_ld_sel),
      .tbl_ld_addr        (tbl_ld_addr),
      .tbl_ld_data        (tbl_ld_data)
  );

  // Re-arm the double-bit records of a table at a start or a reload
  wire [`GBF_TABLES-1:0] reg_dbe_rearm;
  wire reg_sel_write = reg_wr_ok && reg_wr_addr == GBF_R_TBL_SEL;
  wire       reg_start_stopped = reg_wr_ok && reg_wr_addr == GBF_R_CTRL && reg_wr_bits[GBF_CTRL_START] && !reg_busy;

  assign reg_dbe_rearm = {`GBF_TABLES{reg_start_stopped}} |
      ({{(`GBF_TABLES - 1) {1'b0}}, reg_sel_write} << reg_sel_next[TABLE_ID_W-1:0]);

  // Fault records
  wire [GBF_FAULT_W-1:0] reg_fault_head;
  wire [GBF_FAULT_COUNT_W-1:0] reg_fault_count;
  wire [GBF_FAULT_LOST_W-1:0] reg_fault_lost;
  wire reg_head_rd;
  wire [`GBF_COUNT_W-1:0] reg_rec_lost_own;
  wire reg_fault_pop = reg_wr_ok && reg_wr_addr == GBF_R_FAULT_POP && reg_wr_bits[FAULT_POP_BIT];
  wire reg_fault_clear = reg_wr_ok && reg_wr_addr == GBF_R_FAULT_POP && reg_wr_bits[FAULT_CLEAR_BIT];
  assign reg_head_rd = reg_rd_go && (reg_rd_addr == GBF_R_FAULT_WORD0 || reg_rd_addr == GBF_R_FAULT_WORD1);

  gbf_reg_fault u_fault (
      .clk           (clk),
      .rst_n         (rst_n),
      .lnk_rec_valid (lnk_rec_valid),
      .lnk_rec_ready (lnk_rec_ready),
      .lnk_rec_data  (lnk_rec_data),
      .win_rec_valid (win_rec_valid),
      .win_rec_ready (win_rec_ready),
      .win_rec_data  (win_rec_data),
      .das_rec_valid (das_rec_valid),
      .das_rec_ready (das_rec_ready),
      .das_rec_data  (das_rec_data),
      .seq_rec_valid (seq_rec_valid),
      .seq_rec_ready (seq_rec_ready),
      .seq_rec_data  (seq_rec_data),
      .cmp_rec_valid (cmp_rec_valid),
      .cmp_rec_ready (cmp_rec_ready),
      .cmp_rec_data  (cmp_rec_data),
      .hlth_rec_valid(hlth_rec_valid),
      .hlth_rec_ready(hlth_rec_ready),
      .hlth_rec_data (hlth_rec_data),
      .reg_crc_fail  (reg_crc_fail),
      .reg_crc_table (reg_crc_table),
      .reg_dbe       (tbl_dbe[`GBF_TABLES-1:0]),
      .reg_dbe_addr  (tbl_err_addr),
      .reg_dbe_rearm (reg_dbe_rearm),
      .reg_evt_id    (seq_evt_id),
      .reg_vol_number(seq_vol_number),
      .reg_pop       (reg_fault_pop),
      .reg_clear_lost(reg_fault_clear),
      .reg_head_rd   (reg_head_rd),
      .reg_head      (reg_fault_head),
      .reg_count     (reg_fault_count),
      .reg_lost      (reg_fault_lost),
      .reg_pushed    (reg_fault_pushed),
      .reg_dropped   (reg_fault_dropped),
      .reg_own_lost  (reg_rec_lost_own)
  );

  // Channel health registers live in the health unit
  assign hlth_wr      = reg_wr_ok && !reg_wr_shadow;
  assign hlth_wr_addr = reg_wr_addr;
  assign hlth_wr_data = reg_wr_bits;
  assign hlth_wr_mask = reg_wr_mask;
  assign hlth_rd_addr = reg_rd_addr;

  // Loss and correction counters
  wire [COUNT_W-1:0] reg_rec_lost_total;
  wire [COUNT_W-1:0] reg_tbl_sbe_count;

  gbf_reg_count u_count (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_fault_dropped (reg_fault_dropped),
      .reg_rec_lost_own  (reg_rec_lost_own),
      .hlth_rec_lost     (hlth_rec_lost),
      .lnk_rec_lost      (lnk_rec_lost),
      .seq_rec_lost      (seq_rec_lost),
      .tbl_sbe           (tbl_sbe),
      .wgt_sbe_count     (wgt_sbe_count),
      .rxd_sbe_count     (rxd_sbe_count),
      .reg_rec_lost_total(reg_rec_lost_total),
      .reg_tbl_sbe_count (reg_tbl_sbe_count)
  );

  // Latch the status of the last volume
  reg [`GBF_VOL_W-1:0] reg_last_volume;
  reg                  reg_last_complete;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_last_volume   <= {`GBF_VOL_W{1'b0}};
      reg_last_complete <= 1'b0;
    end else if (seq_irq_vol_done) begin
      reg_last_volume   <= seq_vol_number;
      reg_last_complete <= !seq_vol_aborted;
    end
  end

  // Select the read value
  reg [`GBF_AXIL_DATA_W-1:0] reg_rd_value;
  reg reg_rd_mapped;
  wire reg_rd_fir_i = reg_rd_addr[ADDR_W-1:FIR_PAGE_LSB] == GBF_R_FIR_I[ADDR_W-1:FIR_PAGE_LSB];
  wire reg_rd_fir_q = reg_rd_addr[ADDR_W-1:FIR_PAGE_LSB] == GBF_R_FIR_Q[ADDR_W-1:FIR_PAGE_LSB];
  wire reg_rd_in_mask = {1'b0, reg_rd_addr[MASK_WORD_LSB+:MASK_WORD_W]} < CHMASK_LIMIT;
  wire reg_rd_chmask = reg_rd_addr[ADDR_W-1:MASK_PAGE_LSB] == GBF_R_CHMASK[ADDR_W-1:MASK_PAGE_LSB] &&
      reg_rd_in_mask;
  wire reg_rd_hmask = reg_rd_addr[ADDR_W-1:MASK_PAGE_LSB] == GBF_R_HMASK[ADDR_W-1:MASK_PAGE_LSB] &&
      reg_rd_in_mask;

  always @(*) begin
    reg_rd_value  = {DATA_W{1'b0}};
    reg_rd_mapped = 1'b1;
    case (reg_rd_addr)
      GBF_R_ID: reg_rd_value = GBF_ID_VALUE;
      GBF_R_BUILD: reg_rd_value = BUILD_VALUE;
      GBF_R_CTRL, GBF_R_FAULT_WORD0, GBF_R_FAULT_WORD1, GBF_R_FAULT_POP, GBF_R_TBL_DATA, GBF_R_TBL_CRC:
      ;
      GBF_R_STATUS: begin
        reg_rd_value[DATA_W-`GBF_VOL_W+:`GBF_VOL_W] = seq_vol_count;
        reg_rd_value[GBF_ST_COMMIT_PENDING] = reg_commit_pending;
        reg_rd_value[GBF_ST_TABLE_FAULT] = seq_table_fault;
        reg_rd_value[GBF_ST_CONFIG_ERROR] = seq_cfg_error;
        reg_rd_value[GBF_ST_STOPPING] = seq_stopping;
        reg_rd_value[GBF_ST_RUNNING] = seq_running;
      end
      GBF_R_COMMIT: reg_rd_value[COMMIT_BIT] = reg_commit_pending;
      GBF_R_IRQ_STATUS: reg_rd_value[0+:GBF_IRQ_W] = reg_irq_status;
      GBF_R_IRQ_ENABLE: reg_rd_value[0+:GBF_IRQ_W] = reg_irq_enable;
      GBF_R_FAULT_STATUS: begin
        reg_rd_value[DATA_W-GBF_FAULT_LOST_W+:GBF_FAULT_LOST_W] = reg_fault_lost;
        reg_rd_value[0+:GBF_FAULT_COUNT_W] = reg_fault_count;
      end
      GBF_R_TBL_SEL: reg_rd_value[0+:TBL_SEL_W] = reg_tbl_sel;
      GBF_R_TBL_ADDR: reg_rd_value[0+:TBL_ADDR_W] = reg_tbl_addr;
      GBF_R_TBL_VALID: reg_rd_value[0+:`GBF_TABLES] = reg_tbl_valid;
      GBF_R_TBL_SBE_COUNT: reg_rd_value = reg_tbl_sbe_count;
      GBF_R_WIN_SBE_COUNT: reg_rd_value = win_sbe_count;
      GBF_R_WIN_DBE_COUNT: reg_rd_value = win_dbe_count;
      GBF_R_LINK_SEL: reg_rd_value[0+:LINK_SEL_W] = reg_link_select;
      GBF_R_LINK_GOOD: reg_rd_value[0+:`GBF_LINK_STAT_W] = lnk_stat_good;
      GBF_R_LINK_ERASED: reg_rd_value[0+:`GBF_LINK_STAT_W] = lnk_stat_erased;
      GBF_R_LINK_DROPPED: reg_rd_value[0+:`GBF_LINK_STAT_W] = lnk_stat_dropped;
      GBF_R_LINK_LATE: reg_rd_value[0+:`GBF_LINK_STAT_W] = lnk_stat_late;
      GBF_R_LINK_FIFO_HWM: reg_rd_value[0+:`GBF_LINK_STAT_W] = lnk_stat_hwm;
      GBF_R_BUSY_CYCLES: reg_rd_value = busy_cycles;
      GBF_R_BUDGET_CYCLES: reg_rd_value = budget_cycles;
      GBF_R_EVT_STATUS: reg_rd_value[0+:EVT_STATUS_W] = {seq_evt_pass, seq_evt_index, seq_evt_id};
      GBF_R_VOL_STATUS: reg_rd_value[0+:`GBF_VOL_W+1] = {reg_last_complete, reg_last_volume};
      GBF_R_EMPTY_COUNT: reg_rd_value = empty_count;
      GBF_R_REC_LOST_LNK: reg_rd_value = lnk_rec_lost;
      GBF_R_REC_MERGED_DAS: reg_rd_value = das_rec_merged;
      GBF_R_REC_LOST_SEQ: reg_rd_value = seq_rec_lost;
      GBF_R_REC_LOST_REG: reg_rd_value = reg_rec_lost_own;
      GBF_R_REC_LOST_TOTAL: reg_rd_value = reg_rec_lost_total;
      GBF_R_MODE, GBF_R_EVENTS, GBF_R_LINES, GBF_R_NAPPES, GBF_R_SAMPLES, GBF_R_STEP, GBF_R_SPAN,
      GBF_R_NAPPE_R0, GBF_R_NAPPE_DR, GBF_R_PITCH, GBF_R_FNUM, GBF_R_SKEW, GBF_R_ENV_SHIFT,
      GBF_R_LOG_GAIN, GBF_R_LOG_OFFSET, GBF_R_VOL_BASE, GBF_R_VOL_STRIDE, GBF_R_VOL_RING,
      GBF_R_TRIG_TIMEOUT, GBF_R_EVT_TIMEOUT, GBF_R_GRID, GBF_R_PLANES:
      reg_rd_value = reg_shadow_value;
      GBF_R_HLTH_CTRL, GBF_R_HLTH_CLEAR, GBF_R_HLTH_STATUS, GBF_R_HLTH_LOST, GBF_R_HLTH_SEL,
      GBF_R_HLTH_SUM, GBF_R_HLTH_ENERGY, GBF_R_HLTH_SAT, GBF_R_HLTH_STUCK, GBF_R_HLTH_EVENT:
      reg_rd_value = hlth_rd_value;
      GBF_R_HLTH_WINDOW, GBF_R_HLTH_START, GBF_R_HLTH_MEAN_MAX, GBF_R_HLTH_ENERGY_MIN,
      GBF_R_HLTH_ENERGY_MAX, GBF_R_HLTH_SAT_MAX, GBF_R_HLTH_STUCK_CHECK:
      reg_rd_value = reg_shadow_value;
      default: begin
        reg_rd_mapped = reg_rd_fir_i || reg_rd_fir_q || reg_rd_chmask || reg_rd_hmask;
        reg_rd_value  = reg_rd_hmask ? hlth_rd_value : reg_rd_mapped ? reg_shadow_value : {DATA_W{1'b0}};
      end
    endcase

    // Live view status and geometry
    if (reg_lv_rd_hit) begin
      reg_rd_mapped = 1'b1;
      reg_rd_value  = reg_lv_value;
    end else if (reg_rd_addr == GBF_R_LV_STATUS) begin
      reg_rd_mapped = 1'b1;
      reg_rd_value  = scv_status;
    end else if (reg_rd_addr == GBF_R_LV_DROPPED) begin
      reg_rd_mapped = 1'b1;
      reg_rd_value  = {{(DATA_W - `GBF_LV_COUNT_W) {1'b0}}, scv_dropped};
    end
  end

  // Read in two clocks, the second one for the fault queue RAM
  reg                        reg_rd_head_s1;
  reg                        reg_rd_word1_s1;
  reg                        reg_rd_empty_s1;
  reg [`GBF_AXIL_DATA_W-1:0] reg_rd_value_s1;
  reg [ `GBF_AXI_RESP_W-1:0] reg_rd_resp_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ar_full <= 1'b0;
      reg_ar_word <= {GBF_REG_WORD_W{1'b0}};
      reg_rd_s1 <= 1'b0;
      reg_rd_head_s1 <= 1'b0;
      reg_rd_word1_s1 <= 1'b0;
      reg_rd_empty_s1 <= 1'b0;
      reg_rd_value_s1 <= {DATA_W{1'b0}};
      reg_rd_resp_s1 <= RESP_OKAY;
      reg_rvalid <= 1'b0;
      reg_rdata <= {DATA_W{1'b0}};
      reg_rresp <= RESP_OKAY;
    end else begin
      if (reg_ar_take) begin
        reg_ar_full <= 1'b1;
        reg_ar_word <= s_axil_araddr[ADDR_W-1:BYTE_OFFSET_W];
      end else if (reg_rd_go) begin
        reg_ar_full <= 1'b0;
      end
      reg_rd_s1 <= reg_rd_go;
      if (reg_rd_go) begin
        reg_rd_head_s1  <= reg_head_rd;
        reg_rd_word1_s1 <= reg_rd_addr == GBF_R_FAULT_WORD1;
        reg_rd_empty_s1 <= reg_fault_count == {GBF_FAULT_COUNT_W{1'b0}};
        reg_rd_value_s1 <= reg_rd_mapped ? reg_rd_value : {DATA_W{1'b0}};
        reg_rd_resp_s1  <= reg_rd_mapped ? RESP_OKAY : RESP_SLVERR;
      end
      if (reg_rd_s1) begin
        reg_rvalid <= 1'b1;
        reg_rresp  <= reg_rd_resp_s1;
        if (reg_rd_head_s1 && !reg_rd_empty_s1) begin
          reg_rdata <= reg_rd_word1_s1 ? reg_fault_head[0+:DATA_W] : reg_fault_head[DATA_W+:DATA_W];
        end else begin
          reg_rdata <= reg_rd_value_s1;
        end
      end else if (s_axil_rready) begin
        reg_rvalid <= 1'b0;
      end
    end
  end

  // Protection bits and byte offsets carry nothing here
  /* verilator lint_off UNUSEDSIGNAL */
  wire reg_unused = &{
    1'b0,
    s_axil_awprot,
    s_axil_arprot,
    s_axil_awaddr[BYTE_OFFSET_W-1:0],
    s_axil_araddr[BYTE_OFFSET_W-1:0],
    tbl_dbe[`GBF_TBL_ERR_W-1:`GBF_TABLES],
    reg_sel_next[DATA_W-1:TBL_SEL_W],
    reg_addr_next[DATA_W-1:TBL_ADDR_W],
    reg_irq_enable_next[DATA_W-1:GBF_IRQ_W],
    reg_link_select_next[DATA_W-1:LINK_SEL_W]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
