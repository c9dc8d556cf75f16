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

  localparam integer QUEUE_DEPTH = 32;
  localparam integer QUEUE_AW = 5;
  localparam integer ENTRY_W = 18 + 16 + 16;
  localparam integer ACC_W = 22;
  localparam integer LO_W = 20;
  localparam integer READ_STAGES = GBF_RXD_LATENCY;
  localparam [QUEUE_AW:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_AW:0];

  // Table ports
  wire                             txd_org_rd_en;
  wire    [                   7:0] txd_org_rd_addr;
  wire                             txd_org_rd_valid;
  wire    [`GBF_ORIGIN_WORD_W-1:0] txd_org_rd_data;
  wire                             txd_line_rd_en;
  wire    [                   5:0] txd_az_rd_addr;
  wire    [                   5:0] txd_el_rd_addr;
  wire    [ `GBF_ANGLE_WORD_W-1:0] txd_az_rd_data;
  wire    [ `GBF_ANGLE_WORD_W-1:0] txd_el_rd_data;

  // The line tables answer together, so one valid flag is enough.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             txd_line_rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Generator
  wire                             txd_gen_take;
  wire                             txd_setup_done;
  wire    [        `GBF_LO0_W-1:0] txd_setup_lo0;
  wire                             txd_pt_valid;
  wire    [         `GBF_Q4_W-1:0] txd_pt_tx;
  wire    [      `GBF_STEER_W-1:0] txd_pt_kt;
  wire    [      `GBF_STEER_W-1:0] txd_pt_kp;

  // Queue
  reg     [           ENTRY_W-1:0] txd_queue         [0:QUEUE_DEPTH-1];
  reg     [          QUEUE_AW-1:0] txd_q_wr;
  reg     [          QUEUE_AW-1:0] txd_q_rd;
  reg     [            QUEUE_AW:0] txd_q_count;
  reg     [            QUEUE_AW:0] txd_q_space;
  wire                             txd_push;
  wire    [           ENTRY_W-1:0] txd_q_head;
  wire                             txd_flush;

  // Issue state
  reg                              txd_running;
  reg     [                   7:0] txd_evt_id;
  reg     [                   9:0] txd_iss_nappe;
  reg     [                   7:0] txd_iss_line;
  reg     [              LO_W-1:0] txd_iss_lo;
  reg     [              LO_W-1:0] txd_iss_lim;
  reg     [     `GBF_RADIUS_W-1:0] txd_iss_r;
  reg     [             ACC_W-1:0] txd_nxt_acc;
  reg     [              LO_W-1:0] txd_nxt_lo;
  reg     [              LO_W-1:0] txd_nxt_lim;
  reg     [     `GBF_RADIUS_W-1:0] txd_nxt_r;
  reg     [              LO_W-1:0] txd_base_lo;
  reg     [              LO_W-1:0] txd_base_lim;
  reg     [                   9:0] txd_room_need;
  wire    [             ACC_W-1:0] txd_acc_step;
  wire                             txd_last_line;
  wire                             txd_last_nappe;
  wire                             txd_committed;
  wire                             txd_room_ok;
  wire                             txd_issue;
  wire    [                  13:0] txd_iss_lo14;

  // Window read tracking
  reg     [         READ_STAGES:1] txd_rd_valid;
  reg     [         READ_STAGES:1] txd_rd_last;
  reg     [    14*READ_STAGES-1:0] txd_rd_lo;
  reg     [         GBF_IDX_W-1:0] txd_pending_next;

  // Cycle counts
  reg     [      `GBF_COUNT_W-1:0] txd_busy_count;
  reg     [      `GBF_COUNT_W-1:0] txd_budget_count;
  reg                              txd_count_done;
  integer                          stage;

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
  assign txd_push   = txd_pt_valid && !txd_flush;
  assign txd_q_head = txd_queue[txd_q_rd];

  always @(posedge clk) begin
    if (txd_push) txd_queue[txd_q_wr] <= {txd_pt_tx, txd_pt_kt, txd_pt_kp};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_q_wr    <= {QUEUE_AW{1'b0}};
      txd_q_rd    <= {QUEUE_AW{1'b0}};
      txd_q_count <= {(QUEUE_AW + 1) {1'b0}};
      txd_q_space <= QUEUE_FULL;
    end else if (txd_flush) begin
      txd_q_wr    <= {QUEUE_AW{1'b0}};
      txd_q_rd    <= {QUEUE_AW{1'b0}};
      txd_q_count <= {(QUEUE_AW + 1) {1'b0}};
      txd_q_space <= QUEUE_FULL;
    end else begin
      if (txd_push) txd_q_wr <= txd_q_wr + 1'b1;
      if (txd_issue) txd_q_rd <= txd_q_rd + 1'b1;
      txd_q_count <= txd_q_count + {{QUEUE_AW{1'b0}}, txd_push} - {{QUEUE_AW{1'b0}}, txd_issue};
      txd_q_space <= txd_q_space - {{QUEUE_AW{1'b0}}, txd_gen_take} + {{QUEUE_AW{1'b0}}, txd_issue};
    end
  end

  // Issue gate
  assign txd_committed = ({{(LO_W - 15) {1'b0}}, win_commit} >= txd_iss_lim) ||
      (win_commit == {1'b0, cfg_samples});
  assign txd_room_ok = cmp_room >= {1'b0, txd_room_need};
  assign txd_issue = txd_running && txd_q_count != {(QUEUE_AW + 1) {1'b0}} && txd_committed &&
      rxd_row_ready && txd_room_ok && !txd_flush;
  assign txd_last_line = txd_iss_line == cfg_lines - 8'd1;
  assign txd_last_nappe = txd_iss_nappe == cfg_nappes - 10'd1;
  assign txd_next_nappe = txd_iss_nappe[8:0];
  assign txd_iss_lo14 = sat14(txd_iss_lo);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) txd_room_need <= 10'd0;
    else txd_room_need <= {cfg_lines[7:0], 2'b00} + 10'd64;
  end

  // Event and nappe state
  // The next nappe's limits are kept ready, so a group of one line can
  // change nappe in every clock with at most two additions per clock.
  assign txd_acc_step = txd_nxt_acc + {{(ACC_W - 13) {1'b0}}, cfg_step};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_running   <= 1'b0;
      txd_evt_id    <= 8'd0;
      txd_iss_nappe <= 10'd0;
      txd_iss_line  <= 8'd0;
      txd_iss_lo    <= {LO_W{1'b0}};
      txd_iss_lim   <= {LO_W{1'b1}};
      txd_iss_r     <= 16'd0;
      txd_nxt_acc   <= {ACC_W{1'b0}};
      txd_nxt_lo    <= {LO_W{1'b0}};
      txd_nxt_lim   <= {LO_W{1'b1}};
      txd_nxt_r     <= 16'd0;
      txd_base_lo   <= {LO_W{1'b0}};
      txd_base_lim  <= {LO_W{1'b1}};
    end else if (seq_evt_start) begin
      txd_running   <= 1'b0;
      txd_evt_id    <= seq_evt_id;
      txd_iss_nappe <= 10'd0;
      txd_iss_line  <= 8'd0;
      txd_iss_lo    <= {LO_W{1'b0}};
      txd_iss_lim   <= {LO_W{1'b1}};
    end else if (seq_evt_abort) begin
      txd_running <= 1'b0;
    end else if (txd_setup_done) begin
      txd_running  <= 1'b1;
      txd_iss_lo   <= {7'd0, txd_setup_lo0};
      txd_iss_lim  <= {7'd0, txd_setup_lo0} + {9'd0, cfg_span};
      txd_iss_r    <= cfg_r0;
      txd_nxt_acc  <= {{(ACC_W - 13) {1'b0}}, cfg_step};
      txd_nxt_lo   <= {7'd0, txd_setup_lo0} + {11'd0, cfg_step[12:4]};
      txd_nxt_lim  <= {7'd0, txd_setup_lo0} + {9'd0, cfg_span} + {11'd0, cfg_step[12:4]};
      txd_nxt_r    <= cfg_r0 + {4'd0, cfg_dr};
      txd_base_lo  <= {7'd0, txd_setup_lo0};
      txd_base_lim <= {7'd0, txd_setup_lo0} + {9'd0, cfg_span};
    end else if (txd_issue) begin
      if (!txd_last_line) begin
        txd_iss_line <= txd_iss_line + 8'd1;
      end else if (txd_last_nappe) begin
        txd_running <= 1'b0;
      end else begin
        txd_iss_line  <= 8'd0;
        txd_iss_nappe <= txd_iss_nappe + 10'd1;
        txd_iss_lo    <= txd_nxt_lo;
        txd_iss_lim   <= txd_nxt_lim;
        txd_iss_r     <= txd_nxt_r;
        txd_nxt_acc   <= txd_acc_step;
        txd_nxt_lo    <= txd_base_lo + {{(LO_W - ACC_W + 4) {1'b0}}, txd_acc_step[ACC_W-1:4]};
        txd_nxt_lim   <= txd_base_lim + {{(LO_W - ACC_W + 4) {1'b0}}, txd_acc_step[ACC_W-1:4]};
        txd_nxt_r     <= txd_nxt_r + {4'd0, cfg_dr};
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
      txd_fp_nappe  <= txd_iss_nappe[8:0];
      txd_fp_line   <= txd_iss_line[6:0];
      txd_fp_evt_id <= txd_evt_id;
      txd_fp_first  <= txd_iss_nappe == 10'd0 && txd_iss_line == 8'd0;
      txd_fp_last   <= txd_last_nappe && txd_last_line;
      txd_fp_tx     <= txd_q_head[ENTRY_W-1-:18];
      txd_fp_kt     <= txd_q_head[31:16];
      txd_fp_kp     <= txd_q_head[15:0];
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
      if (txd_rd_valid[stage]) txd_pending_next = txd_rd_lo[14*(stage-1)+:14];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_rd_valid   <= {READ_STAGES{1'b0}};
      txd_rd_last    <= {READ_STAGES{1'b0}};
      txd_lo_pending <= 14'd0;
      txd_reads_done <= 1'b0;
    end else if (seq_evt_start) begin
      txd_rd_valid   <= {READ_STAGES{1'b0}};
      txd_rd_last    <= {READ_STAGES{1'b0}};
      txd_lo_pending <= 14'd0;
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
    txd_rd_lo <= {txd_rd_lo[14*(READ_STAGES-1)-1:0], txd_fp_lo};
  end

  // Count busy and budgeted cycles, and hold the last event's counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_busy_count    <= 32'd0;
      txd_budget_count  <= 32'd0;
      txd_count_done    <= 1'b0;
      txd_busy_cycles   <= 32'd0;
      txd_budget_cycles <= 32'd0;
    end else if (seq_evt_start) begin
      txd_busy_count   <= 32'd0;
      txd_budget_count <= 32'd0;
      txd_count_done   <= 1'b0;
    end else begin
      if (txd_running && txd_committed) txd_budget_count <= txd_budget_count + 32'd1;
      if (txd_issue) txd_busy_count <= txd_busy_count + 32'd1;
      txd_count_done <= seq_evt_abort || (txd_issue && txd_last_line && txd_last_nappe);
      if (txd_count_done) begin
        txd_busy_cycles   <= txd_busy_count;
        txd_budget_cycles <= txd_budget_count;
      end
    end
  end

  // Clamp a window index to the port width
  function automatic [13:0] sat14;
    input [LO_W-1:0] value;
    begin
      if (value[LO_W-1:14] != {(LO_W - 14) {1'b0}}) sat14 = 14'h3fff;
      else sat14 = value[13:0];
    end
  endfunction

endmodule
