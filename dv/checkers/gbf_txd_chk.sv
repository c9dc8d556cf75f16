// Issue gate checker

module gbf_txd_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        seq_evt_start,
    input wire        seq_evt_abort,
    input wire [ 7:0] seq_evt_id,
    input wire [ 7:0] cfg_lines,
    input wire [ 9:0] cfg_nappes,
    input wire [13:0] cfg_samples,
    input wire [10:0] cfg_span,
    input wire [14:0] win_commit,
    input wire        rxd_row_ready,
    input wire [10:0] cmp_room,
    input wire        txd_fp_valid,
    input wire [ 8:0] txd_fp_nappe,
    input wire [ 6:0] txd_fp_line,
    input wire        txd_fp_first,
    input wire        txd_fp_last,
    input wire [ 7:0] txd_fp_evt_id,
    input wire [13:0] txd_fp_lo,
    input wire [ 8:0] txd_next_nappe,
    input wire [13:0] txd_lo_pending,
    input wire        txd_reads_done,
    input wire [31:0] txd_busy_cycles,
    input wire [31:0] txd_budget_cycles,
    input wire [ 5:0] txd_q_count,
    input wire [ 5:0] txd_q_space,
    input wire        txd_push,
    input wire        txd_issue
);

  localparam [6:0] QUEUE_DEPTH = 7'd32;

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  reg       chk_stopped;
  reg       chk_seen;
  reg [8:0] chk_nappe;
  reg [6:0] chk_line;
  reg       chk_all;
  reg [7:0] chk_id;

  // Track the abort and the last issued point
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_stopped <= 1'b1;
      chk_seen    <= 1'b0;
      chk_nappe   <= 9'd0;
      chk_line    <= 7'd0;
      chk_all     <= 1'b0;
      chk_id      <= 8'd0;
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
  )} >= {2'b00, txd_fp_lo} + {5'd0, cfg_span} || $past(
      win_commit
  ) == {1'b0, cfg_samples})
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
  ) >= {1'b0, cfg_lines, 2'b00} + 11'd64)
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
      ((txd_fp_nappe == chk_nappe && txd_fp_line == chk_line + 7'd1) ||
       (txd_fp_nappe == chk_nappe + 9'd1 && txd_fp_line == 7'd0 &&
        {1'b0, chk_line} == cfg_lines - 8'd1)))
  else
    $error(
        "gbf_txd: point %0d/%0d follows %0d/%0d", txd_fp_nappe, txd_fp_line, chk_nappe, chk_line
    );

  a_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      txd_fp_valid && txd_fp_first |-> txd_fp_nappe == 9'd0 && txd_fp_line == 7'd0)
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
      txd_fp_valid |-> txd_fp_last == ({1'b0, txd_fp_nappe} == cfg_nappes - 10'd1 &&
                                       {1'b0, txd_fp_line} == cfg_lines - 8'd1))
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
  assert property (@(posedge clk) disable iff (!rst_n) txd_issue |-> txd_q_count != 6'd0)
  else $error("gbf_txd: issue from an empty queue");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_txd gbf_txd_chk u_gbf_txd_chk (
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
