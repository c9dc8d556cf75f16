// Issue gate checker
`include "gbf_build.vh"

module gbf_txd_chk #(
    parameter integer QUEUE_AW = 5
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       seq_evt_start,
    input wire                       seq_evt_abort,
    input wire [  `GBF_EVT_ID_W-1:0] seq_evt_id,
    input wire [   `GBF_LINES_W-1:0] cfg_lines,
    input wire [  `GBF_NAPPES_W-1:0] cfg_nappes,
    input wire [     `GBF_IDX_W-1:0] cfg_samples,
    input wire [    `GBF_SPAN_W-1:0] cfg_span,
    input wire [  `GBF_COMMIT_W-1:0] win_commit,
    input wire                       rxd_row_ready,
    input wire [`GBF_CMP_ROOM_W-1:0] cmp_room,
    input wire                       txd_fp_valid,
    input wire [   `GBF_NAPPE_W-1:0] txd_fp_nappe,
    input wire [    `GBF_LINE_W-1:0] txd_fp_line,
    input wire                       txd_fp_first,
    input wire                       txd_fp_last,
    input wire [  `GBF_EVT_ID_W-1:0] txd_fp_evt_id,
    input wire [     `GBF_IDX_W-1:0] txd_fp_lo,
    input wire [   `GBF_NAPPE_W-1:0] txd_next_nappe,
    input wire [     `GBF_IDX_W-1:0] txd_lo_pending,
    input wire                       txd_reads_done,
    input wire [   `GBF_COUNT_W-1:0] txd_busy_cycles,
    input wire [   `GBF_COUNT_W-1:0] txd_budget_cycles,
    input wire [         QUEUE_AW:0] txd_q_count,
    input wire [         QUEUE_AW:0] txd_q_space,
    input wire                       txd_push,
    input wire                       txd_issue
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer LINES_W = `GBF_LINES_W;
  localparam integer NAPPES_W = `GBF_NAPPES_W;
  localparam integer COMMIT_W = `GBF_COMMIT_W;
  localparam integer SPAN_W = `GBF_SPAN_W;
  localparam integer LIMIT_W = COMMIT_W + 1;
  localparam integer ROOM_LINE_SHIFT = $clog2(GBF_ROOM_LINE_VOXELS);
  localparam [QUEUE_AW+1:0] QUEUE_DEPTH = 1 << QUEUE_AW;
  localparam [GBF_CMP_ROOM_W-1:0] ROOM_MARGIN = GBF_ROOM_MARGIN[GBF_CMP_ROOM_W-1:0];
  localparam [GBF_LINE_W-1:0] LINE_ONE = 1;
  localparam [GBF_NAPPE_W-1:0] NAPPE_ONE = 1;
  localparam [LINES_W-1:0] LINES_ONE = 1;
  localparam [NAPPES_W-1:0] NAPPES_ONE = 1;

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  reg                    chk_stopped;
  reg                    chk_seen;
  reg [ GBF_NAPPE_W-1:0] chk_nappe;
  reg [  GBF_LINE_W-1:0] chk_line;
  reg                    chk_all;
  reg [GBF_EVT_ID_W-1:0] chk_id;

  // Track the abort and the last issued point
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_stopped <= 1'b1;
      chk_seen    <= 1'b0;
      chk_nappe   <= {GBF_NAPPE_W{1'b0}};
      chk_line    <= {GBF_LINE_W{1'b0}};
      chk_all     <= 1'b0;
      chk_id      <= {GBF_EVT_ID_W{1'b0}};
    end else begin
      if (seq_evt_start) chk_id <= seq_evt_id;
      if (seq_evt_start) chk_all <= 1'b0;
      else if (txd_fp_valid && txd_fp_last) chk_all <= 1'b1;
      if (seq_evt_start) chk_stopped <= 1'b0;
      else if (seq_evt_abort) chk_stopped <= 1'b1;
      if (seq_evt_start) chk_seen <= 1'b0;
      else if (txd_fp_valid) chk_seen <= 1'b1;
      if (txd_fp_valid) begin
        chk_nappe <= txd_fp_nappe;
        chk_line  <= txd_fp_line;
      end
    end
  end

  // Commit rule: above hi(n), or every sample committed
  a_commit_rule :
  assert property (@(posedge clk) disable iff (!rst_n) txd_fp_valid |-> {1'b0, $past(
      win_commit
  )} >= {{(LIMIT_W - GBF_IDX_W) {1'b0}}, txd_fp_lo} + {{(LIMIT_W - SPAN_W) {1'b0}}, cfg_span} ||
      $past(
      win_commit
  ) == {{(COMMIT_W - GBF_IDX_W) {1'b0}}, cfg_samples})
  else
    $error(
        "gbf_txd: nappe %0d issued with commit %0d below lo %0d + SPAN",
        txd_fp_nappe,
        $past(
            win_commit
        ),
        txd_fp_lo
    );

  // Row of the nappe ready in the clock of the decision
  a_row_rule :
  assert property (@(posedge clk) disable iff (!rst_n) txd_fp_valid |-> $past(
      rxd_row_ready
  ) && $past(
      txd_next_nappe
  ) == txd_fp_nappe)
  else $error("gbf_txd: nappe %0d issued without its row", txd_fp_nappe);

  // Room for everything in flight
  a_room_rule :
  assert property (@(posedge clk) disable iff (!rst_n) txd_fp_valid |-> $past(
      cmp_room
  ) >= {{(GBF_CMP_ROOM_W - LINES_W - ROOM_LINE_SHIFT) {1'b0}}, cfg_lines, {ROOM_LINE_SHIFT{1'b0}}} +
      ROOM_MARGIN)
  else $error("gbf_txd: point issued with room %0d", $past(cmp_room));

  // Nothing after an abort
  a_abort_stops :
  assert property (@(posedge clk) disable iff (!rst_n) txd_fp_valid |-> !$past(
      seq_evt_abort
  ) && !$past(
      chk_stopped
  ))
  else $error("gbf_txd: point issued after an abort");

  // Nappe by nappe, line by line
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      txd_fp_valid && !txd_fp_first |-> chk_seen &&
      ((txd_fp_nappe == chk_nappe && txd_fp_line == chk_line + LINE_ONE) ||
       (txd_fp_nappe == chk_nappe + NAPPE_ONE && txd_fp_line == {GBF_LINE_W{1'b0}} &&
        {1'b0, chk_line} == cfg_lines - LINES_ONE)))
  else
    $error(
        "gbf_txd: point %0d/%0d follows %0d/%0d", txd_fp_nappe, txd_fp_line, chk_nappe, chk_line
    );

  a_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      txd_fp_valid && txd_fp_first |-> txd_fp_nappe == {GBF_NAPPE_W{1'b0}} && txd_fp_line == {GBF_LINE_W{1'b0}})
  else $error("gbf_txd: first flag on point %0d/%0d", txd_fp_nappe, txd_fp_line);

  // Each point once: first after the start, none after the last, last flag on N-1/L-1
  a_first_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) txd_fp_valid && !chk_seen |-> txd_fp_first)
  else $error("gbf_txd: point %0d/%0d opens the event", txd_fp_nappe, txd_fp_line);

  a_none_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) txd_fp_valid |-> !chk_all)
  else $error("gbf_txd: point %0d/%0d after the last", txd_fp_nappe, txd_fp_line);

  a_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      txd_fp_valid |-> txd_fp_last == ({1'b0, txd_fp_nappe} == cfg_nappes - NAPPES_ONE &&
                                       {1'b0, txd_fp_line} == cfg_lines - LINES_ONE))
  else $error("gbf_txd: last flag %0d on point %0d/%0d", txd_fp_last, txd_fp_nappe, txd_fp_line);

  a_event_id :
  assert property (@(posedge clk) disable iff (!rst_n) txd_fp_valid |-> txd_fp_evt_id == chk_id)
  else $error("gbf_txd: point of event %0d in event %0d", txd_fp_evt_id, chk_id);

  // Reads done only for a whole event that was not aborted
  a_reads_done_whole :
  assert property (@(posedge clk) disable iff (!rst_n) txd_reads_done |-> chk_all && !chk_stopped)
  else $error("gbf_txd: reads done before the last point or after an abort");

  // The pending lo covers every issued point and only grows within an event
  a_pending_below :
  assert property (@(posedge clk) disable iff (!rst_n) txd_fp_valid |-> txd_lo_pending <= txd_fp_lo)
  else $error("gbf_txd: lo_pending %0d above the issued lo %0d", txd_lo_pending, txd_fp_lo);

  a_pending_grows :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      seq_evt_start
  ) |-> txd_lo_pending >= $past(
      txd_lo_pending
  ))
  else $error("gbf_txd: lo_pending fell from %0d to %0d", $past(txd_lo_pending), txd_lo_pending);

  a_reads_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) txd_reads_done |=> !txd_reads_done)
  else $error("gbf_txd: reads_done longer than one clock");

  // Counts and queue
  a_busy_in_budget :
  assert property (@(posedge clk) disable iff (!rst_n) txd_busy_cycles <= txd_budget_cycles)
  else $error("gbf_txd: busy cycles above budgeted cycles");

  a_queue_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, txd_q_count} + {1'b0, txd_q_space} <= QUEUE_DEPTH)
  else $error("gbf_txd: queue holds %0d with %0d free places", txd_q_count, txd_q_space);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      txd_push && !txd_issue |-> {1'b0, txd_q_count} < QUEUE_DEPTH)
  else $error("gbf_txd: push into a full queue");

  a_issue_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n) txd_issue |-> txd_q_count != {(QUEUE_AW + 1) {1'b0}})
  else $error("gbf_txd: issue from an empty queue");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_txd gbf_txd_chk #(
    .QUEUE_AW(QUEUE_AW)
) u_gbf_txd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_evt_start    (seq_evt_start),
    .seq_evt_abort    (seq_evt_abort),
    .seq_evt_id       (seq_evt_id),
    .cfg_lines        (cfg_lines),
    .cfg_nappes       (cfg_nappes),
    .cfg_samples      (cfg_samples),
    .cfg_span         (cfg_span),
    .win_commit       (win_commit),
    .rxd_row_ready    (rxd_row_ready),
    .cmp_room         (cmp_room),
    .txd_fp_valid     (txd_fp_valid),
    .txd_fp_nappe     (txd_fp_nappe),
    .txd_fp_line      (txd_fp_line),
    .txd_fp_first     (txd_fp_first),
    .txd_fp_last      (txd_fp_last),
    .txd_fp_evt_id    (txd_fp_evt_id),
    .txd_fp_lo        (txd_fp_lo),
    .txd_next_nappe   (txd_next_nappe),
    .txd_lo_pending   (txd_lo_pending),
    .txd_reads_done   (txd_reads_done),
    .txd_busy_cycles  (txd_busy_cycles),
    .txd_budget_cycles(txd_budget_cycles),
    .txd_q_count      (txd_q_count),
    .txd_q_space      (txd_q_space),
    .txd_push         (txd_push),
    .txd_issue        (txd_issue)
);
