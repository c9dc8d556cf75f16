// Volume and event sequencer
`include "gbf_build.vh"

module gbf_seq (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           tbl_ld_en,
    input  wire [     `GBF_TBL_SEL_W-1:0] tbl_ld_sel,
    input  wire [    `GBF_TBL_ADDR_W-1:0] tbl_ld_addr,
    input  wire [    `GBF_TBL_DATA_W-1:0] tbl_ld_data,
    input  wire                           reg_start,
    input  wire                           reg_stop,
    input  wire                           reg_commit,
    input  wire [        `GBF_TABLES-1:0] reg_tbl_valid,
    input  wire                           reg_tbl_dbe,
    output wire                           seq_swap,
    input  wire [        `GBF_MODE_W-1:0] cfg_mode,
    input  wire [          `GBF_OP_W-1:0] cfg_op,
    input  wire [        `GBF_ZONE_W-1:0] cfg_zone,
    input  wire [        `GBF_PASS_W-1:0] cfg_passes,
    input  wire [      `GBF_EVENTS_W-1:0] cfg_events,
    input  wire [       `GBF_LINES_W-1:0] cfg_lines,
    input  wire [      `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire [         `GBF_IDX_W-1:0] cfg_samples,
    input  wire [        `GBF_STEP_W-1:0] cfg_step,
    input  wire [        `GBF_SPAN_W-1:0] cfg_span,
    input  wire [      `GBF_RADIUS_W-1:0] cfg_r0,
    input  wire [ `GBF_RADIUS_STEP_W-1:0] cfg_dr,
    input  wire [        `GBF_SKEW_W-1:0] cfg_skew,
    input  wire [    `GBF_VOL_RING_W-1:0] cfg_vol_ring,
    input  wire [`GBF_TRIG_TIMEOUT_W-1:0] cfg_trig_timeout,
    input  wire [ `GBF_EVT_TIMEOUT_W-1:0] cfg_evt_timeout,
    input  wire [        `GBF_GRID_W-1:0] cfg_grid,
    input  wire [      `GBF_PLANES_W-1:0] cfg_planes,
    input  wire [   `GBF_ENV_SHIFT_W-1:0] cfg_env_shift,
    input  wire [    `GBF_AXI_ADDR_W-1:0] cfg_vol_base,
    input  wire [    `GBF_AXI_ADDR_W-1:0] cfg_vol_stride,
    input  wire                           tx_trigger,
    output wire                           txr_valid,
    input  wire                           txr_ready,
    output wire [      `GBF_EVT_ID_W-1:0] txr_event_id,
    output wire [      `GBF_ORIGIN_W-1:0] txr_origin,
    input  wire                           txd_fp_valid,
    input  wire                           txd_reads_done,
    input  wire                           lnk_lost,
    input  wire                           win_overrun,
    input  wire                           cmp_axi_err,
    input  wire                           cmp_vol_done,
    output wire                           seq_evt_start,
    output wire                           seq_evt_active,
    output wire                           seq_evt_abort,
    output wire [      `GBF_EVT_ID_W-1:0] seq_evt_id,
    output wire [      `GBF_ORIGIN_W-1:0] seq_evt_origin,
    output wire [       `GBF_ANGLE_W-1:0] seq_evt_az0,
    output wire [       `GBF_ANGLE_W-1:0] seq_evt_el0,
    output wire [        `GBF_LINE_W-1:0] seq_evt_width,
    output wire [        `GBF_LINE_W-1:0] seq_evt_height,
    output wire [       `GBF_GROUP_W-1:0] seq_evt_brick,
    output wire [        `GBF_PASS_W-1:0] seq_evt_pass,
    output wire [       `GBF_EVENT_W-1:0] seq_evt_index,
    output wire                           seq_vol_start,
    output wire [         `GBF_VOL_W-1:0] seq_vol_number,
    output wire                           seq_vol_end,
    output wire                           seq_vol_aborted,
    output wire [    `GBF_MAX_GROUPS-1:0] seq_group_valid,
    output wire                           seq_running,
    output wire                           seq_stopping,
    output wire                           seq_cfg_error,
    output wire                           seq_table_fault,
    output wire [         `GBF_VOL_W-1:0] seq_vol_count,
    output wire                           seq_irq_vol_done,
    output wire                           seq_irq_stopped,
    output wire                           seq_rec_valid,
    input  wire                           seq_rec_ready,
    output wire [         `GBF_REC_W-1:0] seq_rec_data,
    output wire [       `GBF_COUNT_W-1:0] seq_rec_lost,
    output wire [     `GBF_TBL_ERR_W-1:0] seq_tbl_sbe,
    output wire [     `GBF_TBL_ERR_W-1:0] seq_tbl_dbe,
    output wire [     `GBF_TBL_ERR_W-1:0] seq_tbl_err_addr
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"
  `include "gbf_regs.vh"

  localparam integer EVT_W = GBF_EVENT_ENTRY_W;
  localparam integer GRP_W = `GBF_GROUP_ROW_W + 1;
  localparam integer QUIET_W = `GBF_IDX_W + 4;
  localparam integer TIMER_W = `GBF_EVT_TIMEOUT_W;
  localparam integer READ_CLOCKS = GBF_RXD_LATENCY + GBF_WIN_RD_LATENCY;
  localparam integer DRAIN_W = $clog2(READ_CLOCKS + 1);
  localparam [1:0] LAST_ATTEMPT = 2'd2;

  // Unit steps of the counters
  localparam [`GBF_EVENTS_W-1:0] ONE_EVENT = 1;
  localparam [`GBF_EVENT_W-1:0] ONE_ENTRY = 1;
  localparam [`GBF_PASS_W-1:0] ONE_PASS = 1;
  localparam [`GBF_EVT_ID_W-1:0] ONE_ID = 1;
  localparam [`GBF_VOL_W-1:0] ONE_VOLUME = 1;
  localparam [TIMER_W-1:0] ONE_CLOCK = 1;
  localparam [QUIET_W-1:0] ONE_QUIET = 1;
  localparam [DRAIN_W-1:0] ONE_DRAIN = 1;
  localparam [DRAIN_W-1:0] DRAIN_FULL = READ_CLOCKS[DRAIN_W-1:0];
  localparam [1:0] ONE_ATTEMPT = 1;

  // Engine states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SWAP = 4'd1;
  localparam [3:0] ST_CHECK = 4'd2;
  localparam [3:0] ST_VSTART = 4'd3;
  localparam [3:0] ST_FETCH = 4'd4;
  localparam [3:0] ST_REQ = 4'd5;
  localparam [3:0] ST_ARMED = 4'd6;
  localparam [3:0] ST_RUN = 4'd7;
  localparam [3:0] ST_RESOLVE = 4'd8;
  localparam [3:0] ST_VEND = 4'd9;
  localparam [3:0] ST_VWAIT = 4'd10;

  reg [3:0] seq_state;

  // Event list and line group tables
  wire seq_evt_ld = tbl_ld_en && tbl_ld_sel == GBF_TBL_EVENT &&
      ~|tbl_ld_addr[`GBF_TBL_ADDR_W-1:`GBF_EVENT_W];
  wire seq_grp_ld = tbl_ld_en && tbl_ld_sel == GBF_TBL_GROUP &&
      ~|tbl_ld_addr[`GBF_TBL_ADDR_W-1:`GBF_GROUP_W];
  wire seq_chk_evt_rd;
  wire [`GBF_EVENT_W-1:0] seq_chk_evt_addr;
  wire seq_chk_grp_rd;
  wire [`GBF_GROUP_W-1:0] seq_chk_grp_addr;
  reg seq_fetch_evt_rd;
  reg [`GBF_EVENT_W-1:0] seq_event;
  reg [2:0] seq_fetch_step;
  wire seq_fetch_grp_rd;
  wire seq_checking = seq_state == ST_CHECK;
  wire seq_evt_rd = seq_checking ? seq_chk_evt_rd : seq_fetch_evt_rd;
  wire [`GBF_EVENT_W-1:0] seq_evt_addr = seq_checking ? seq_chk_evt_addr : seq_event;
  wire seq_grp_rd = seq_checking ? seq_chk_grp_rd : seq_fetch_grp_rd;
  wire [`GBF_GROUP_W-1:0] seq_grp_addr;
  wire seq_evt_rd_valid;
  wire [EVT_W-1:0] seq_evt_rd_data;
  wire seq_evt_rd_sbe;
  wire seq_evt_rd_dbe;
  wire seq_grp_rd_valid;
  wire [GRP_W-1:0] seq_grp_rd_data;
  wire seq_grp_rd_sbe;
  wire seq_grp_rd_dbe;

  // Corrected words are written back inside the wrapper and counted by gbf_reg.
  /* verilator lint_off PINCONNECTEMPTY */
  gbf_tbl_ram #(
      .DATA_W(EVT_W),
      .DEPTH (GBF_MAX_EVENTS)
  ) u_event (
      .clk     (clk),
      .rst_n   (rst_n),
      .ld_en   (seq_evt_ld),
      .ld_addr (tbl_ld_addr[`GBF_EVENT_W-1:0]),
      .ld_data (tbl_ld_data[EVT_W-1:0]),
      .rd_en   (seq_evt_rd),
      .rd_addr (seq_evt_addr),
      .rd_valid(seq_evt_rd_valid),
      .rd_data (seq_evt_rd_data),
      .rd_sbe  (seq_evt_rd_sbe),
      .rd_dbe  (seq_evt_rd_dbe),
      .wb_done ()
  );

  // Pad the group entry to 27 bits, because at the perfect Hamming length of
  // 26 the decoder's range compare is constant and fails lint.
  gbf_tbl_ram #(
      .DATA_W(GRP_W),
      .DEPTH (GBF_MAX_GROUPS)
  ) u_group (
      .clk(clk),
      .rst_n(rst_n),
      .ld_en(seq_grp_ld),
      .ld_addr(tbl_ld_addr[`GBF_GROUP_W-1:0]),
      .ld_data({
        1'b0,
        tbl_ld_data[GBF_GROUP_WORD_HEIGHT_LSB+:`GBF_LINE_W],
        tbl_ld_data[GBF_GROUP_WORD_WIDTH_LSB+:`GBF_LINE_W],
        tbl_ld_data[GBF_GROUP_WORD_EL0_LSB+:`GBF_ANGLE_W],
        tbl_ld_data[GBF_GROUP_WORD_AZ0_LSB+:`GBF_ANGLE_W]
      }),
      .rd_en(seq_grp_rd),
      .rd_addr(seq_grp_addr),
      .rd_valid(seq_grp_rd_valid),
      .rd_data(seq_grp_rd_data),
      .rd_sbe(seq_grp_rd_sbe),
      .rd_dbe(seq_grp_rd_dbe),
      .wb_done()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A table error during a volume aborts it
  wire seq_own_dbe = (seq_evt_rd_valid && seq_evt_rd_dbe) || (seq_grp_rd_valid && seq_grp_rd_dbe);

  // Configuration check
  reg seq_chk_start;
  wire seq_chk_done;
  wire [`GBF_CE_W-1:0] seq_chk_detail;
  wire seq_chk_dbe;

  gbf_seq_cfg u_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .seq_chk_start(seq_chk_start),
      .cfg_mode(cfg_mode),
      .cfg_op(cfg_op),
      .cfg_zone(cfg_zone),
      .cfg_passes(cfg_passes),
      .cfg_events(cfg_events),
      .cfg_lines(cfg_lines),
      .cfg_nappes(cfg_nappes),
      .cfg_samples(cfg_samples),
      .cfg_step(cfg_step),
      .cfg_span(cfg_span),
      .cfg_r0(cfg_r0),
      .cfg_dr(cfg_dr),
      .cfg_skew(cfg_skew),
      .cfg_vol_ring(cfg_vol_ring),
      .cfg_grid(cfg_grid),
      .cfg_env_shift(cfg_env_shift),
      .cfg_trig_timeout(cfg_trig_timeout),
      .cfg_evt_timeout(cfg_evt_timeout),
      .cfg_vol_low(cfg_vol_base[`GBF_VOL_LOW_W-1:0] | cfg_vol_stride[`GBF_VOL_LOW_W-1:0]),
      .cfg_planes({
        cfg_planes[GBF_PLANES_EL_LSB+:`GBF_LV_LINE_W], cfg_planes[GBF_PLANES_AZ_LSB+:`GBF_LV_LINE_W]
      }),
      .reg_tbl_valid(reg_tbl_valid),
      .seq_chk_evt_rd(seq_chk_evt_rd),
      .seq_chk_evt_addr(seq_chk_evt_addr),
      .seq_evt_rd_data(seq_evt_rd_data[GBF_EVENT_GROUP_LSB+:`GBF_GROUP_W]),
      .seq_evt_rd_dbe(seq_evt_rd_dbe),
      .seq_chk_grp_rd(seq_chk_grp_rd),
      .seq_chk_grp_addr(seq_chk_grp_addr),
      .seq_grp_rd_data(seq_grp_rd_data[`GBF_GROUP_ROW_W-1:0]),
      .seq_grp_rd_dbe(seq_grp_rd_dbe),
      .seq_chk_done(seq_chk_done),
      .seq_chk_detail(seq_chk_detail),
      .seq_chk_dbe(seq_chk_dbe)
  );

  // Fetch the entry of the next event. Read no group through an entry with a
  // double-bit error, because the volume aborts on it and its group field may
  // name a word that the configuration never loaded.
  assign seq_fetch_grp_rd = seq_state == ST_FETCH && seq_fetch_step == 3'd2 && !seq_evt_rd_dbe;
  assign seq_grp_addr     = seq_checking ? seq_chk_grp_addr : seq_evt_rd_data[GBF_EVENT_GROUP_LSB+:`GBF_GROUP_W];

  // Engine state and event fields
  reg seq_swap_r;
  reg seq_running_r;
  reg seq_stop_req;
  reg seq_cfg_error_r;
  reg seq_table_fault_r;
  reg seq_abort_req;
  reg seq_dbe_stop;
  reg [`GBF_PASS_W-1:0] seq_pass;
  reg [1:0] seq_attempt;
  reg seq_failed;
  reg [`GBF_EVT_ID_W-1:0] seq_next_id;
  reg [`GBF_EVT_ID_W-1:0] seq_att_id;
  reg [TIMER_W-1:0] seq_timer;
  reg seq_txr_valid_r;
  reg [`GBF_GROUP_W-1:0] seq_nxt_group;
  reg [`GBF_ORIGIN_W-1:0] seq_nxt_origin;
  reg [`GBF_ANGLE_W-1:0] seq_nxt_az0;
  reg [`GBF_ANGLE_W-1:0] seq_nxt_el0;
  reg [`GBF_LINE_W-1:0] seq_nxt_width;
  reg [`GBF_LINE_W-1:0] seq_nxt_height;
  reg seq_evt_start_r;
  reg seq_evt_active_r;
  reg seq_evt_abort_r;
  reg [`GBF_EVT_ID_W-1:0] seq_evt_id_r;
  reg [`GBF_ORIGIN_W-1:0] seq_evt_origin_r;
  reg [`GBF_ANGLE_W-1:0] seq_evt_az0_r;
  reg [`GBF_ANGLE_W-1:0] seq_evt_el0_r;
  reg [`GBF_LINE_W-1:0] seq_evt_width_r;
  reg [`GBF_LINE_W-1:0] seq_evt_height_r;
  reg [`GBF_GROUP_W-1:0] seq_evt_brick_r;
  reg [`GBF_PASS_W-1:0] seq_evt_pass_r;
  reg [`GBF_EVENT_W-1:0] seq_evt_index_r;
  reg seq_vol_start_r;
  reg [`GBF_VOL_W-1:0] seq_vol_number_r;
  reg [`GBF_VOL_W-1:0] seq_vol_next;
  reg seq_vol_end_r;
  reg seq_vol_aborted_r;
  reg [`GBF_MAX_GROUPS-1:0] seq_valid_groups;
  reg [`GBF_MAX_GROUPS-1:0] seq_failed_groups;
  reg [`GBF_VOL_W-1:0] seq_vol_count_r;
  reg seq_irq_vol_done_r;
  reg seq_irq_stopped_r;
  reg seq_chk_held;
  wire seq_armed = seq_state == ST_ARMED;
  wire seq_trig_ok = seq_armed && tx_trigger && |seq_timer;
  wire seq_volume_open = seq_state >= ST_VSTART && seq_state <= ST_RESOLVE;
  wire seq_last_event = {1'b0, seq_event} + ONE_EVENT >= cfg_events;
  wire seq_last_pass = seq_pass + ONE_PASS >= cfg_passes;
  wire seq_fail_now = lnk_lost || win_overrun || (~|seq_timer && !txd_reads_done);
  wire [`GBF_ORIGIN_W-1:0] seq_pass_origin = {{`GBF_ORIGIN_W - `GBF_PASS_W{1'b0}}, seq_pass};
  wire [`GBF_ORIGIN_W-1:0] seq_entry_origin = seq_evt_rd_data[GBF_EVENT_ORIGIN_LSB+:`GBF_ORIGIN_W];

  // Hold the next request until the echoes of the last transmit are in,
  // which is the deadline of its last frame. An aborted event ends early,
  // and the probe must not fire again while it still receives.
  reg [QUIET_W-1:0] seq_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_quiet <= {QUIET_W{1'b0}};
    end else if (seq_trig_ok) begin
      seq_quiet <= {1'b0, cfg_samples, 3'b000} + {{QUIET_W - `GBF_SKEW_W{1'b0}}, cfg_skew};
    end else if (|seq_quiet) begin
      seq_quiet <= seq_quiet - ONE_QUIET;
    end
  end

  // Hold the next request until every issued focal point has read the
  // window. An event that ends early leaves points in gbf_rxd, and the next
  // start would clear the erasure map under their reads.
  reg [DRAIN_W-1:0] seq_drain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_drain <= {DRAIN_W{1'b0}};
    end else if (txd_fp_valid) begin
      seq_drain <= DRAIN_FULL;
    end else if (|seq_drain) begin
      seq_drain <= seq_drain - ONE_DRAIN;
    end
  end

  // Records and table error reports. The checker reads the queue fill, the
  // trigger record and its waiting flag.
  reg seq_fsm_rec;
  reg [GBF_REC_W-1:0] seq_fsm_rec_data;
  wire seq_fsm_room;
  /* verilator lint_off UNUSEDSIGNAL */
  wire seq_trig_rec;
  wire [`GBF_SEQ_REC_COUNT_W-1:0] seq_rec_count;
  wire seq_trig_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  gbf_seq_rec u_rec (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_fsm_rec     (seq_fsm_rec),
      .seq_fsm_rec_data(seq_fsm_rec_data),
      .seq_fsm_room    (seq_fsm_room),
      .tx_trigger      (tx_trigger),
      .seq_trig_ok     (seq_trig_ok),
      .seq_evt_id      (seq_evt_id_r),
      .seq_trig_rec    (seq_trig_rec),
      .seq_rec_count   (seq_rec_count),
      .seq_trig_pending(seq_trig_pending),
      .seq_rec_valid   (seq_rec_valid),
      .seq_rec_ready   (seq_rec_ready),
      .seq_rec_data    (seq_rec_data),
      .seq_rec_lost    (seq_rec_lost),
      .seq_evt_addr    (seq_evt_addr),
      .seq_evt_rd_valid(seq_evt_rd_valid),
      .seq_evt_rd_sbe  (seq_evt_rd_sbe),
      .seq_evt_rd_dbe  (seq_evt_rd_dbe),
      .seq_grp_addr    (seq_grp_addr),
      .seq_grp_rd_valid(seq_grp_rd_valid),
      .seq_grp_rd_sbe  (seq_grp_rd_sbe),
      .seq_grp_rd_dbe  (seq_grp_rd_dbe),
      .seq_tbl_sbe     (seq_tbl_sbe),
      .seq_tbl_dbe     (seq_tbl_dbe),
      .seq_tbl_err_addr(seq_tbl_err_addr)
  );

  // Fetch the event entry
  always @(*) begin
    seq_fetch_evt_rd = seq_state == ST_FETCH && seq_fetch_step == 3'd0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= ST_IDLE;
      seq_swap_r <= 1'b0;
      seq_chk_start <= 1'b0;
      seq_running_r <= 1'b0;
      seq_stop_req <= 1'b0;
      seq_cfg_error_r <= 1'b0;
      seq_table_fault_r <= 1'b0;
      seq_abort_req <= 1'b0;
      seq_dbe_stop <= 1'b0;
      seq_pass <= {`GBF_PASS_W{1'b0}};
      seq_event <= {`GBF_EVENT_W{1'b0}};
      seq_fetch_step <= 3'd0;
      seq_attempt <= 2'd0;
      seq_failed <= 1'b0;
      seq_next_id <= {`GBF_EVT_ID_W{1'b0}};
      seq_att_id <= {`GBF_EVT_ID_W{1'b0}};
      seq_timer <= {TIMER_W{1'b0}};
      seq_txr_valid_r <= 1'b0;
      seq_nxt_group <= {`GBF_GROUP_W{1'b0}};
      seq_nxt_origin <= {`GBF_ORIGIN_W{1'b0}};
      seq_nxt_az0 <= {`GBF_ANGLE_W{1'b0}};
      seq_nxt_el0 <= {`GBF_ANGLE_W{1'b0}};
      seq_nxt_width <= {`GBF_LINE_W{1'b0}};
      seq_nxt_height <= {`GBF_LINE_W{1'b0}};
      seq_evt_start_r <= 1'b0;
      seq_evt_active_r <= 1'b0;
      seq_evt_abort_r <= 1'b0;
      seq_evt_id_r <= {`GBF_EVT_ID_W{1'b0}};
      seq_evt_origin_r <= {`GBF_ORIGIN_W{1'b0}};
      seq_evt_az0_r <= {`GBF_ANGLE_W{1'b0}};
      seq_evt_el0_r <= {`GBF_ANGLE_W{1'b0}};
      seq_evt_width_r <= {`GBF_LINE_W{1'b0}};
      seq_evt_height_r <= {`GBF_LINE_W{1'b0}};
      seq_evt_brick_r <= {`GBF_GROUP_W{1'b0}};
      seq_evt_pass_r <= {`GBF_PASS_W{1'b0}};
      seq_evt_index_r <= {`GBF_EVENT_W{1'b0}};
      seq_vol_start_r <= 1'b0;
      seq_vol_number_r <= {`GBF_VOL_W{1'b0}};
      seq_vol_next <= {`GBF_VOL_W{1'b0}};
      seq_vol_end_r <= 1'b0;
      seq_vol_aborted_r <= 1'b0;
      seq_valid_groups <= {`GBF_MAX_GROUPS{1'b0}};
      seq_failed_groups <= {`GBF_MAX_GROUPS{1'b0}};
      seq_vol_count_r <= {`GBF_VOL_W{1'b0}};
      seq_irq_vol_done_r <= 1'b0;
      seq_irq_stopped_r <= 1'b0;
      seq_fsm_rec <= 1'b0;
      seq_fsm_rec_data <= {GBF_REC_W{1'b0}};
      seq_chk_held <= 1'b0;
    end else begin
      seq_swap_r <= 1'b0;
      seq_chk_start <= 1'b0;
      seq_evt_start_r <= 1'b0;
      seq_evt_abort_r <= 1'b0;
      seq_vol_start_r <= 1'b0;
      seq_vol_end_r <= 1'b0;
      seq_irq_vol_done_r <= 1'b0;
      seq_irq_stopped_r <= 1'b0;
      seq_fsm_rec <= 1'b0;

      // Take stop and abort requests
      if (reg_stop && seq_state != ST_IDLE) seq_stop_req <= 1'b1;
      if (seq_volume_open && cmp_axi_err) seq_abort_req <= 1'b1;
      if (seq_volume_open && (reg_tbl_dbe || seq_own_dbe)) begin
        seq_abort_req <= 1'b1;
        seq_dbe_stop  <= 1'b1;
      end
      if ((seq_state == ST_VEND || seq_state == ST_VWAIT) && reg_tbl_dbe) seq_dbe_stop <= 1'b1;

      case (seq_state)
        ST_IDLE: begin
          if (reg_start) begin
            seq_state <= ST_SWAP;
            seq_swap_r <= 1'b1;
            seq_running_r <= 1'b1;
            seq_stop_req <= 1'b0;
            seq_cfg_error_r <= 1'b0;
            seq_table_fault_r <= 1'b0;
            seq_abort_req <= 1'b0;
            seq_dbe_stop <= 1'b0;
          end
        end

        // Check the working set in the clock after the copy
        ST_SWAP: begin
          seq_state <= ST_CHECK;
          seq_chk_start <= 1'b1;
        end

        // Keep a failed check until its record has room
        ST_CHECK: begin
          if (seq_chk_done) seq_chk_held <= 1'b1;
          if ((seq_chk_done || seq_chk_held) && (seq_fsm_room || seq_chk_dbe || ~|seq_chk_detail)) begin
            seq_chk_held <= 1'b0;
            if (seq_chk_dbe) begin
              seq_table_fault_r <= 1'b1;
              seq_state <= ST_IDLE;
              seq_running_r <= 1'b0;
              seq_irq_stopped_r <= 1'b1;
            end else if (|seq_chk_detail) begin
              seq_cfg_error_r <= 1'b1;
              seq_fsm_rec <= 1'b1;
              seq_fsm_rec_data <= {
                GBF_FT_CONFIG,
                {GBF_REC_INDEX_W{1'b0}},
                seq_evt_id_r,
                {GBF_REC_DETAIL_W - `GBF_CE_W{1'b0}},
                seq_chk_detail
              };
              seq_state <= ST_IDLE;
              seq_running_r <= 1'b0;
              seq_irq_stopped_r <= 1'b1;
            end else begin
              seq_cfg_error_r <= 1'b0;
              seq_state <= ST_VSTART;
            end
          end
        end

        ST_VSTART: begin
          seq_vol_start_r <= 1'b1;
          seq_vol_number_r <= seq_vol_next;
          seq_vol_next <= seq_vol_next + ONE_VOLUME;
          seq_vol_aborted_r <= 1'b0;
          seq_valid_groups <= {`GBF_MAX_GROUPS{1'b0}};
          seq_failed_groups <= {`GBF_MAX_GROUPS{1'b0}};
          seq_pass <= {`GBF_PASS_W{1'b0}};
          seq_event <= {`GBF_EVENT_W{1'b0}};
          seq_fetch_step <= 3'd0;
          seq_state <= ST_FETCH;
        end

        // Read the event entry, then its line group
        ST_FETCH: begin
          seq_fetch_step <= seq_fetch_step + 3'd1;
          if (seq_abort_req || seq_own_dbe) begin
            seq_state <= ST_VEND;
          end else if (seq_fetch_step == 3'd2) begin
            seq_nxt_group <= seq_evt_rd_data[GBF_EVENT_GROUP_LSB+:`GBF_GROUP_W];
            case (cfg_mode)
              GBF_MODE_ZONE: seq_nxt_origin <= seq_entry_origin;
              GBF_MODE_COMPOUND: seq_nxt_origin <= seq_pass_origin;
              default: seq_nxt_origin <= {`GBF_ORIGIN_W{1'b0}};
            endcase
          end else if (seq_fetch_step == 3'd4) begin
            seq_nxt_az0 <= seq_grp_rd_data[GBF_GROUP_AZ0_LSB+:`GBF_ANGLE_W];
            seq_nxt_el0 <= seq_grp_rd_data[GBF_GROUP_EL0_LSB+:`GBF_ANGLE_W];
            seq_nxt_width <= seq_grp_rd_data[GBF_GROUP_WIDTH_LSB+:`GBF_LINE_W];
            seq_nxt_height <= seq_grp_rd_data[GBF_GROUP_HEIGHT_LSB+:`GBF_LINE_W];
            seq_attempt <= 2'd0;
            seq_att_id <= seq_next_id;
            seq_state <= ST_REQ;
          end
        end

        // Request the transmit, and hold the request until it is taken
        ST_REQ: begin
          if (!seq_txr_valid_r) begin
            if (seq_abort_req) seq_state <= ST_VEND;
            else if (~|seq_quiet && ~|seq_drain) seq_txr_valid_r <= 1'b1;
          end else if (txr_ready) begin
            seq_txr_valid_r <= 1'b0;
            seq_next_id <= seq_next_id + ONE_ID;
            seq_timer <= {{TIMER_W - `GBF_TRIG_TIMEOUT_W{1'b0}}, cfg_trig_timeout};
            seq_state <= ST_ARMED;
          end
        end

        // Wait for the trigger, and drop it silently when the volume is ending
        ST_ARMED: begin
          if (seq_trig_ok) begin
            if (seq_abort_req) begin
              seq_state <= ST_VEND;
            end else begin
              seq_evt_start_r <= 1'b1;
              seq_evt_active_r <= 1'b1;
              seq_evt_id_r <= seq_att_id;
              seq_evt_origin_r <= seq_nxt_origin;
              seq_evt_az0_r <= seq_nxt_az0;
              seq_evt_el0_r <= seq_nxt_el0;
              seq_evt_width_r <= seq_nxt_width;
              seq_evt_height_r <= seq_nxt_height;
              seq_evt_brick_r <= seq_nxt_group;
              seq_evt_pass_r <= seq_pass;
              seq_evt_index_r <= seq_event;
              seq_timer <= cfg_evt_timeout;
              seq_state <= ST_RUN;
            end
          end else if (seq_timer <= ONE_CLOCK) begin
            if (seq_fsm_room) begin
              seq_fsm_rec <= 1'b1;
              seq_fsm_rec_data <= {
                GBF_FT_TRIG_LOST,
                {GBF_REC_INDEX_W{1'b0}},
                seq_att_id,
                {GBF_REC_DETAIL_W - `GBF_EVENT_W{1'b0}},
                seq_event
              };
              seq_failed <= 1'b1;
              seq_state <= seq_abort_req ? ST_VEND : ST_RESOLVE;
            end
          end else begin
            seq_timer <= seq_timer - ONE_CLOCK;
          end
        end

        // Run the event until its last window read or a failure
        ST_RUN: begin
          if (|seq_timer) seq_timer <= seq_timer - ONE_CLOCK;
          if (seq_abort_req) begin
            seq_evt_abort_r <= 1'b1;
            seq_evt_active_r <= 1'b0;
            seq_state <= ST_VEND;
          end else if (seq_fail_now && (lnk_lost || win_overrun || seq_fsm_room)) begin
            seq_evt_abort_r <= 1'b1;
            seq_evt_active_r <= 1'b0;
            seq_failed <= 1'b1;
            seq_state <= ST_RESOLVE;
            if (!lnk_lost && !win_overrun) begin
              seq_fsm_rec <= 1'b1;
              seq_fsm_rec_data <= {
                GBF_FT_EVT_WDOG,
                {GBF_REC_INDEX_W - `GBF_GROUP_W{1'b0}},
                seq_nxt_group,
                seq_att_id,
                {GBF_REC_DETAIL_W - `GBF_EVENT_W{1'b0}},
                seq_event
              };
            end
          end else if (txd_reads_done) begin
            seq_evt_active_r <= 1'b0;
            seq_failed <= 1'b0;
            seq_state <= ST_RESOLVE;
          end
        end

        // Retry a failed event, or go on to the next one
        ST_RESOLVE: begin
          if (seq_abort_req) begin
            seq_state <= ST_VEND;
          end else if (seq_failed && seq_attempt == LAST_ATTEMPT && !seq_fsm_room) begin
            seq_state <= ST_RESOLVE;
          end else if (seq_failed && seq_attempt != LAST_ATTEMPT) begin
            seq_attempt <= seq_attempt + ONE_ATTEMPT;
            seq_att_id  <= seq_next_id;
            seq_state   <= ST_REQ;
          end else begin
            if (seq_failed) begin
              seq_fsm_rec <= 1'b1;
              seq_fsm_rec_data <= {
                GBF_FT_EVT_FAILED,
                {GBF_REC_INDEX_W - `GBF_GROUP_W{1'b0}},
                seq_nxt_group,
                seq_att_id,
                {GBF_REC_DETAIL_W - `GBF_EVENT_W{1'b0}},
                seq_event
              };
              seq_failed_groups[seq_nxt_group] <= 1'b1;
              seq_valid_groups[seq_nxt_group] <= 1'b0;
            end else if (seq_last_pass) begin
              seq_valid_groups[seq_nxt_group] <= !seq_failed_groups[seq_nxt_group];
            end
            seq_fetch_step <= 3'd0;
            if (!seq_last_event) begin
              seq_event <= seq_event + ONE_ENTRY;
              seq_state <= ST_FETCH;
            end else if (!seq_last_pass) begin
              seq_event <= {`GBF_EVENT_W{1'b0}};
              seq_pass  <= seq_pass + ONE_PASS;
              seq_state <= ST_FETCH;
            end else begin
              seq_state <= ST_VEND;
            end
          end
        end

        ST_VEND: begin
          seq_vol_end_r <= 1'b1;
          seq_vol_aborted_r <= seq_abort_req;
          seq_state <= ST_VWAIT;
        end

        // Wait for the header, then stop or start the next volume
        ST_VWAIT: begin
          if (cmp_vol_done) begin
            seq_abort_req <= 1'b0;
            seq_dbe_stop <= 1'b0;
            seq_vol_count_r <= seq_vol_count_r + ONE_VOLUME;
            seq_irq_vol_done_r <= 1'b1;
            if (seq_stop_req || seq_dbe_stop || reg_tbl_dbe) begin
              seq_table_fault_r <= seq_dbe_stop || reg_tbl_dbe;
              seq_state <= ST_IDLE;
              seq_running_r <= 1'b0;
              seq_stop_req <= 1'b0;
              seq_irq_stopped_r <= 1'b1;
            end else if (reg_commit) begin
              seq_swap_r <= 1'b1;
              seq_state  <= ST_SWAP;
            end else begin
              seq_chk_start <= 1'b1;
              seq_state <= ST_CHECK;
            end
          end
        end

        default: seq_state <= ST_IDLE;
      endcase
    end
  end

  assign seq_swap         = seq_swap_r;
  assign txr_valid        = seq_txr_valid_r;
  assign txr_event_id     = seq_att_id;
  assign txr_origin       = seq_nxt_origin;
  assign seq_evt_start    = seq_evt_start_r;
  assign seq_evt_active   = seq_evt_active_r;
  assign seq_evt_abort    = seq_evt_abort_r;
  assign seq_evt_id       = seq_evt_id_r;
  assign seq_evt_origin   = seq_evt_origin_r;
  assign seq_evt_az0      = seq_evt_az0_r;
  assign seq_evt_el0      = seq_evt_el0_r;
  assign seq_evt_width    = seq_evt_width_r;
  assign seq_evt_height   = seq_evt_height_r;
  assign seq_evt_brick    = seq_evt_brick_r;
  assign seq_evt_pass     = seq_evt_pass_r;
  assign seq_evt_index    = seq_evt_index_r;
  assign seq_vol_start    = seq_vol_start_r;
  assign seq_vol_number   = seq_vol_number_r;
  assign seq_vol_end      = seq_vol_end_r;
  assign seq_vol_aborted  = seq_vol_aborted_r;
  assign seq_group_valid  = seq_valid_groups;
  assign seq_running      = seq_running_r;
  assign seq_stopping     = seq_stop_req;
  assign seq_cfg_error    = seq_cfg_error_r;
  assign seq_table_fault  = seq_table_fault_r;
  assign seq_vol_count    = seq_vol_count_r;
  assign seq_irq_vol_done = seq_irq_vol_done_r;
  assign seq_irq_stopped  = seq_irq_stopped_r;

  // The table words have spare bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire seq_unused = &{
    1'b0,
    cfg_vol_base[`GBF_AXI_ADDR_W-1:`GBF_VOL_LOW_W],
    cfg_planes[GBF_PLANES_EL_LSB-1:GBF_PLANES_AZ_LSB+`GBF_LV_LINE_W],
    cfg_vol_stride[`GBF_AXI_ADDR_W-1:`GBF_VOL_LOW_W],
    tbl_ld_data[GBF_GROUP_WORD_HEIGHT_LSB+`GBF_LINE_W],
    tbl_ld_data[GBF_GROUP_WORD_WIDTH_LSB+`GBF_LINE_W],
    tbl_ld_data[GBF_GROUP_WORD_WIDTH_LSB-1:GBF_EVENT_ENTRY_W],
    seq_grp_rd_data[GRP_W-1]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
