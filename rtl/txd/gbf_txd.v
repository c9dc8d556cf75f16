// Focal point issue and transmit delay
`include "gbf_build.vh"

module gbf_txd (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          tbl_ld_en,
    input  wire [    `GBF_TBL_SEL_W-1:0] tbl_ld_sel,
    input  wire [   `GBF_TBL_ADDR_W-1:0] tbl_ld_addr,
    input  wire [   `GBF_TBL_DATA_W-1:0] tbl_ld_data,
    input  wire                          seq_evt_start,
    input  wire                          seq_evt_abort,
    input  wire [     `GBF_EVT_ID_W-1:0] seq_evt_id,
    input  wire [     `GBF_ORIGIN_W-1:0] seq_evt_origin,
    input  wire [      `GBF_ANGLE_W-1:0] seq_evt_az0,
    input  wire [      `GBF_ANGLE_W-1:0] seq_evt_el0,
    input  wire [       `GBF_LINE_W-1:0] seq_evt_width,
    input  wire [       `GBF_LINE_W-1:0] seq_evt_height,
    input  wire [      `GBF_LINES_W-1:0] cfg_lines,
    input  wire [     `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire [        `GBF_IDX_W-1:0] cfg_samples,
    input  wire [       `GBF_STEP_W-1:0] cfg_step,
    input  wire [       `GBF_SPAN_W-1:0] cfg_span,
    input  wire [     `GBF_RADIUS_W-1:0] cfg_r0,
    input  wire [`GBF_RADIUS_STEP_W-1:0] cfg_dr,
    input  wire [      `GBF_PITCH_W-1:0] cfg_pitch,
    input  wire [     `GBF_COMMIT_W-1:0] win_commit,
    input  wire                          rxd_row_ready,
    input  wire [   `GBF_CMP_ROOM_W-1:0] cmp_room,
    output reg                           txd_fp_valid,
    output reg  [      `GBF_NAPPE_W-1:0] txd_fp_nappe,
    output reg  [       `GBF_LINE_W-1:0] txd_fp_line,
    output reg  [     `GBF_EVT_ID_W-1:0] txd_fp_evt_id,
    output reg                           txd_fp_first,
    output reg                           txd_fp_last,
    output reg  [         `GBF_Q4_W-1:0] txd_fp_tx,
    output reg  [        `GBF_IDX_W-1:0] txd_fp_lo,
    output reg  [      `GBF_STEER_W-1:0] txd_fp_kt,
    output reg  [      `GBF_STEER_W-1:0] txd_fp_kp,
    output reg  [     `GBF_RADIUS_W-1:0] txd_fp_r,
    output wire [      `GBF_NAPPE_W-1:0] txd_next_nappe,
    output reg  [        `GBF_IDX_W-1:0] txd_lo_pending,
    output reg                           txd_reads_done,
    output reg  [      `GBF_COUNT_W-1:0] txd_busy_cycles,
    output reg  [      `GBF_COUNT_W-1:0] txd_budget_cycles,
    output wire [    `GBF_TBL_ERR_W-1:0] txd_tbl_sbe,
    output wire [    `GBF_TBL_ERR_W-1:0] txd_tbl_dbe,
    output wire [    `GBF_TBL_ERR_W-1:0] txd_tbl_err_addr
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer QUEUE_AW = 5;
  localparam integer QUEUE_DEPTH = 1 << QUEUE_AW;
  localparam integer STEER_W = `GBF_STEER_W;
  localparam integer ENTRY_W = GBF_Q4_W + 2 * STEER_W;
  localparam integer ENTRY_KT_LSB = STEER_W;
  localparam integer ENTRY_KP_LSB = 0;
  localparam integer FRAC_W = GBF_Q4_FRAC_W;
  localparam integer STEP_W = `GBF_STEP_W;
  localparam integer ACC_W = GBF_NAPPE_W + STEP_W;
  // Keep two carry bits for the sums with lo_0 and SPAN
  localparam integer LO_W = ACC_W - FRAC_W + 2;
  localparam integer LO0_W = `GBF_LO0_W;
  localparam integer SPAN_W = `GBF_SPAN_W;
  localparam integer RADIUS_W = `GBF_RADIUS_W;
  localparam integer RADIUS_STEP_W = `GBF_RADIUS_STEP_W;
  localparam integer COMMIT_W = `GBF_COMMIT_W;
  localparam integer LINES_W = `GBF_LINES_W;
  localparam integer NAPPES_W = `GBF_NAPPES_W;
  localparam integer COUNT_W = `GBF_COUNT_W;
  localparam integer ROOM_LINE_SHIFT = $clog2(GBF_ROOM_LINE_VOXELS);
  localparam integer ROOM_NEED_W = LINES_W + ROOM_LINE_SHIFT;
  localparam integer READ_STAGES = GBF_RXD_LATENCY;
  localparam [QUEUE_AW:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_AW:0];
  localparam [ROOM_NEED_W-1:0] ROOM_MARGIN = GBF_ROOM_MARGIN[ROOM_NEED_W-1:0];
  localparam [LINES_W-1:0] LINES_ONE = 1;
  localparam [NAPPES_W-1:0] NAPPES_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  // Table ports
  wire                                txd_org_rd_en;
  wire    [   `GBF_ORIGIN_ADDR_W-1:0] txd_org_rd_addr;
  wire                                txd_org_rd_valid;
  wire    [   `GBF_ORIGIN_WORD_W-1:0] txd_org_rd_data;
  wire                                txd_line_rd_en;
  wire    [          GBF_ANGLE_W-1:0] txd_az_rd_addr;
  wire    [          GBF_ANGLE_W-1:0] txd_el_rd_addr;
  wire    [    `GBF_ANGLE_WORD_W-1:0] txd_az_rd_data;
  wire    [    `GBF_ANGLE_WORD_W-1:0] txd_el_rd_data;

  // The line tables answer together, so one valid flag is enough.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                txd_line_rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Generator
  wire                                txd_gen_take;
  wire                                txd_setup_done;
  wire    [           `GBF_LO0_W-1:0] txd_setup_lo0;
  wire                                txd_pt_valid;
  wire    [            `GBF_Q4_W-1:0] txd_pt_tx;
  wire    [         `GBF_STEER_W-1:0] txd_pt_kt;
  wire    [         `GBF_STEER_W-1:0] txd_pt_kp;

  // Queue
  wire    [               QUEUE_AW:0] txd_q_count;
  reg     [               QUEUE_AW:0] txd_q_space;
  wire                                txd_push;
  wire    [              ENTRY_W-1:0] txd_q_head;
  wire                                txd_flush;

  // Issue state
  reg                                 txd_running;
  reg     [         GBF_EVT_ID_W-1:0] txd_evt_id;
  reg     [             NAPPES_W-1:0] txd_iss_nappe;
  reg     [              LINES_W-1:0] txd_iss_line;
  reg     [                 LO_W-1:0] txd_iss_lo;
  reg     [                 LO_W-1:0] txd_iss_lim;
  reg     [             RADIUS_W-1:0] txd_iss_r;
  reg     [                ACC_W-1:0] txd_nxt_acc;
  reg     [                 LO_W-1:0] txd_nxt_lo;
  reg     [                 LO_W-1:0] txd_nxt_lim;
  reg     [             RADIUS_W-1:0] txd_nxt_r;
  reg     [                 LO_W-1:0] txd_base_lo;
  reg     [                 LO_W-1:0] txd_base_lim;
  reg     [          ROOM_NEED_W-1:0] txd_room_need;
  wire    [                ACC_W-1:0] txd_acc_step;
  wire    [                 LO_W-1:0] txd_acc_lo;
  wire    [                 LO_W-1:0] txd_setup_lo;
  wire    [                 LO_W-1:0] txd_span;
  wire    [                 LO_W-1:0] txd_first_step;
  wire    [             RADIUS_W-1:0] txd_dr;
  wire                                txd_last_line;
  wire                                txd_last_nappe;
  wire                                txd_committed;
  wire                                txd_room_ok;
  wire                                txd_issue;
  wire    [            GBF_IDX_W-1:0] txd_iss_lo14;

  // Window read tracking
  reg     [            READ_STAGES:1] txd_rd_valid;
  reg     [            READ_STAGES:1] txd_rd_last;
  reg     [GBF_IDX_W*READ_STAGES-1:0] txd_rd_lo;
  reg     [            GBF_IDX_W-1:0] txd_pending_next;

  // Cycle counts
  reg     [              COUNT_W-1:0] txd_busy_count;
  reg     [              COUNT_W-1:0] txd_budget_count;
  reg                                 txd_count_done;
  integer                             stage;

  assign txd_flush = seq_evt_start || seq_evt_abort;

  // Tables
  gbf_txd_tbl u_tbl (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbl_ld_en    (tbl_ld_en),
      .tbl_ld_sel   (tbl_ld_sel),
      .tbl_ld_addr  (tbl_ld_addr),
      .tbl_ld_data  (tbl_ld_data),
      .org_rd_en    (txd_org_rd_en),
      .org_rd_addr  (txd_org_rd_addr),
      .org_rd_valid (txd_org_rd_valid),
      .org_rd_data  (txd_org_rd_data),
      .line_rd_en   (txd_line_rd_en),
      .az_rd_addr   (txd_az_rd_addr),
      .el_rd_addr   (txd_el_rd_addr),
      .line_rd_valid(txd_line_rd_valid),
      .az_rd_data   (txd_az_rd_data),
      .el_rd_data   (txd_el_rd_data),
      .tbl_sbe      (txd_tbl_sbe),
      .tbl_dbe      (txd_tbl_dbe),
      .tbl_err_addr (txd_tbl_err_addr)
  );

  // Delays ahead of issue
  gbf_txd_gen u_gen (
      .clk         (clk),
      .rst_n       (rst_n),
      .evt_start   (seq_evt_start),
      .evt_abort   (seq_evt_abort),
      .evt_origin  (seq_evt_origin),
      .evt_az0     (seq_evt_az0),
      .evt_el0     (seq_evt_el0),
      .evt_width   (seq_evt_width),
      .evt_height  (seq_evt_height),
      .cfg_lines   (cfg_lines),
      .cfg_nappes  (cfg_nappes),
      .cfg_r0      (cfg_r0),
      .cfg_dr      (cfg_dr),
      .cfg_pitch   (cfg_pitch),
      .gen_credit  (txd_q_space != {(QUEUE_AW + 1) {1'b0}}),
      .gen_take    (txd_gen_take),
      .org_rd_en   (txd_org_rd_en),
      .org_rd_addr (txd_org_rd_addr),
      .org_rd_valid(txd_org_rd_valid),
      .org_rd_data (txd_org_rd_data),
      .line_rd_en  (txd_line_rd_en),
      .az_rd_addr  (txd_az_rd_addr),
      .el_rd_addr  (txd_el_rd_addr),
      .az_rd_data  (txd_az_rd_data),
      .el_rd_data  (txd_el_rd_data),
      .setup_done  (txd_setup_done),
      .setup_lo0   (txd_setup_lo0),
      .pt_valid    (txd_pt_valid),
      .pt_tx       (txd_pt_tx),
      .pt_kt       (txd_pt_kt),
      .pt_kp       (txd_pt_kp)
  );

  // Queue of computed points
  // A place is reserved when the generator takes a point, so the queue never
  // overflows and a full queue covers the whole generator latency.
  assign txd_push = txd_pt_valid && !txd_flush;

  gbf_fifo #(
      .WIDTH (ENTRY_W),
      .ADDR_W(QUEUE_AW)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (txd_flush),
      .wr_en  (txd_push),
      .wr_data({txd_pt_tx, txd_pt_kt, txd_pt_kp}),
      .rd_en  (txd_issue),
      .rd_data(txd_q_head),
      .level  (txd_q_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_q_space <= QUEUE_FULL;
    end else if (txd_flush) begin
      txd_q_space <= QUEUE_FULL;
    end else begin
      txd_q_space <= txd_q_space - {{QUEUE_AW{1'b0}}, txd_gen_take} + {{QUEUE_AW{1'b0}}, txd_issue};
    end
  end

  // Issue gate
  assign txd_committed = ({{(LO_W - COMMIT_W) {1'b0}}, win_commit} >= txd_iss_lim) ||
      (win_commit == {{(COMMIT_W - GBF_IDX_W) {1'b0}}, cfg_samples});
  assign txd_room_ok = cmp_room >= {{(GBF_CMP_ROOM_W - ROOM_NEED_W) {1'b0}}, txd_room_need};
  assign txd_issue = txd_running && txd_q_count != {(QUEUE_AW + 1) {1'b0}} && txd_committed &&
      rxd_row_ready && txd_room_ok && !txd_flush;
  assign txd_last_line = txd_iss_line == cfg_lines - LINES_ONE;
  assign txd_last_nappe = txd_iss_nappe == cfg_nappes - NAPPES_ONE;
  assign txd_next_nappe = txd_iss_nappe[GBF_NAPPE_W-1:0];
  assign txd_iss_lo14 = sat_index(txd_iss_lo);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) txd_room_need <= {ROOM_NEED_W{1'b0}};
    else txd_room_need <= {cfg_lines, {ROOM_LINE_SHIFT{1'b0}}} + ROOM_MARGIN;
  end

  // Event and nappe state
  // The next nappe's limits are kept ready, so a group of one line can
  // change nappe in every clock with at most two additions per clock.
  assign txd_acc_step = txd_nxt_acc + {{(ACC_W - STEP_W) {1'b0}}, cfg_step};
  assign txd_acc_lo = {{(LO_W - ACC_W + FRAC_W) {1'b0}}, txd_acc_step[ACC_W-1:FRAC_W]};
  assign txd_setup_lo = {{(LO_W - LO0_W) {1'b0}}, txd_setup_lo0};
  assign txd_span = {{(LO_W - SPAN_W) {1'b0}}, cfg_span};
  assign txd_first_step = {{(LO_W - STEP_W + FRAC_W) {1'b0}}, cfg_step[STEP_W-1:FRAC_W]};
  assign txd_dr = {{(RADIUS_W - RADIUS_STEP_W) {1'b0}}, cfg_dr};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_running   <= 1'b0;
      txd_evt_id    <= {GBF_EVT_ID_W{1'b0}};
      txd_iss_nappe <= {NAPPES_W{1'b0}};
      txd_iss_line  <= {LINES_W{1'b0}};
      txd_iss_lo    <= {LO_W{1'b0}};
      txd_iss_lim   <= {LO_W{1'b1}};
      txd_iss_r     <= {RADIUS_W{1'b0}};
      txd_nxt_acc   <= {ACC_W{1'b0}};
      txd_nxt_lo    <= {LO_W{1'b0}};
      txd_nxt_lim   <= {LO_W{1'b1}};
      txd_nxt_r     <= {RADIUS_W{1'b0}};
      txd_base_lo   <= {LO_W{1'b0}};
      txd_base_lim  <= {LO_W{1'b1}};
    end else if (seq_evt_start) begin
      txd_running   <= 1'b0;
      txd_evt_id    <= seq_evt_id;
      txd_iss_nappe <= {NAPPES_W{1'b0}};
      txd_iss_line  <= {LINES_W{1'b0}};
      txd_iss_lo    <= {LO_W{1'b0}};
      txd_iss_lim   <= {LO_W{1'b1}};
    end else if (seq_evt_abort) begin
      txd_running <= 1'b0;
    end else if (txd_setup_done) begin
      txd_running  <= 1'b1;
      txd_iss_lo   <= txd_setup_lo;
      txd_iss_lim  <= txd_setup_lo + txd_span;
      txd_iss_r    <= cfg_r0;
      txd_nxt_acc  <= {{(ACC_W - STEP_W) {1'b0}}, cfg_step};
      txd_nxt_lo   <= txd_setup_lo + txd_first_step;
      txd_nxt_lim  <= txd_setup_lo + txd_span + txd_first_step;
      txd_nxt_r    <= cfg_r0 + txd_dr;
      txd_base_lo  <= txd_setup_lo;
      txd_base_lim <= txd_setup_lo + txd_span;
    end else if (txd_issue) begin
      if (!txd_last_line) begin
        txd_iss_line <= txd_iss_line + LINES_ONE;
      end else if (txd_last_nappe) begin
        txd_running <= 1'b0;
      end else begin
        txd_iss_line  <= {LINES_W{1'b0}};
        txd_iss_nappe <= txd_iss_nappe + NAPPES_ONE;
        txd_iss_lo    <= txd_nxt_lo;
        txd_iss_lim   <= txd_nxt_lim;
        txd_iss_r     <= txd_nxt_r;
        txd_nxt_acc   <= txd_acc_step;
        txd_nxt_lo    <= txd_base_lo + txd_acc_lo;
        txd_nxt_lim   <= txd_base_lim + txd_acc_lo;
        txd_nxt_r     <= txd_nxt_r + txd_dr;
      end
    end
  end

  // Issued point
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_fp_valid <= 1'b0;
    end else begin
      txd_fp_valid <= txd_issue;
    end
  end

  always @(posedge clk) begin
    if (txd_issue) begin
      txd_fp_nappe  <= txd_iss_nappe[GBF_NAPPE_W-1:0];
      txd_fp_line   <= txd_iss_line[GBF_LINE_W-1:0];
      txd_fp_evt_id <= txd_evt_id;
      txd_fp_first  <= txd_iss_nappe == {NAPPES_W{1'b0}} && txd_iss_line == {LINES_W{1'b0}};
      txd_fp_last   <= txd_last_nappe && txd_last_line;
      txd_fp_tx     <= txd_q_head[ENTRY_W-1-:GBF_Q4_W];
      txd_fp_kt     <= txd_q_head[ENTRY_KT_LSB+:STEER_W];
      txd_fp_kp     <= txd_q_head[ENTRY_KP_LSB+:STEER_W];
      txd_fp_lo     <= txd_iss_lo14;
      txd_fp_r      <= txd_iss_r;
    end
  end

  // Follow issued points to their window read
  // A point counts as pending up to and including the clock of its read,
  // so the register below already holds the value for the next clock.
  always @(*) begin
    txd_pending_next = txd_fp_valid ? txd_fp_lo : txd_iss_lo14;
    for (stage = 1; stage < READ_STAGES; stage = stage + 1) begin
      if (txd_rd_valid[stage]) txd_pending_next = txd_rd_lo[GBF_IDX_W*(stage-1)+:GBF_IDX_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_rd_valid   <= {READ_STAGES{1'b0}};
      txd_rd_last    <= {READ_STAGES{1'b0}};
      txd_lo_pending <= {GBF_IDX_W{1'b0}};
      txd_reads_done <= 1'b0;
    end else if (seq_evt_start) begin
      txd_rd_valid   <= {READ_STAGES{1'b0}};
      txd_rd_last    <= {READ_STAGES{1'b0}};
      txd_lo_pending <= {GBF_IDX_W{1'b0}};
      txd_reads_done <= 1'b0;
    end else begin
      txd_rd_valid <= {txd_rd_valid[READ_STAGES-1:1], txd_fp_valid};
      txd_rd_last    <= seq_evt_abort ? {READ_STAGES{1'b0}} :
          {txd_rd_last[READ_STAGES-1:1], txd_fp_valid && txd_fp_last};
      txd_lo_pending <= txd_pending_next;
      txd_reads_done <= txd_rd_valid[READ_STAGES] && txd_rd_last[READ_STAGES] && !seq_evt_abort;
    end
  end

  always @(posedge clk) begin
    txd_rd_lo <= {txd_rd_lo[GBF_IDX_W*(READ_STAGES-1)-1:0], txd_fp_lo};
  end

  // Count busy and budgeted cycles, and hold the last event's counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_busy_count    <= {COUNT_W{1'b0}};
      txd_budget_count  <= {COUNT_W{1'b0}};
      txd_count_done    <= 1'b0;
      txd_busy_cycles   <= {COUNT_W{1'b0}};
      txd_budget_cycles <= {COUNT_W{1'b0}};
    end else if (seq_evt_start) begin
      txd_busy_count   <= {COUNT_W{1'b0}};
      txd_budget_count <= {COUNT_W{1'b0}};
      txd_count_done   <= 1'b0;
    end else begin
      if (txd_running && txd_committed) txd_budget_count <= txd_budget_count + COUNT_ONE;
      if (txd_issue) txd_busy_count <= txd_busy_count + COUNT_ONE;
      txd_count_done <= seq_evt_abort || (txd_issue && txd_last_line && txd_last_nappe);
      if (txd_count_done) begin
        txd_busy_cycles   <= txd_busy_count;
        txd_budget_cycles <= txd_budget_count;
      end
    end
  end

  // Clamp a window index to the port width
  function automatic [GBF_IDX_W-1:0] sat_index;
    input [LO_W-1:0] value;
    begin
      if (value[LO_W-1:GBF_IDX_W] != {(LO_W - GBF_IDX_W) {1'b0}}) sat_index = {GBF_IDX_W{1'b1}};
      else sat_index = value[GBF_IDX_W-1:0];
    end
  endfunction

endmodule
