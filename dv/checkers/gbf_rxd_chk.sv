// Receive delay checker
`include "gbf_build.vh"

module gbf_rxd_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        seq_evt_start,
    input wire        txd_fp_valid,
    input wire [ 8:0] txd_fp_nappe,
    input wire [ 6:0] txd_fp_line,
    input wire [ 7:0] txd_fp_evt_id,
    input wire        txd_fp_first,
    input wire        txd_fp_last,
    input wire [ 8:0] txd_next_nappe,
    input wire        rxd_row_ready,
    input wire        rxd_rd_valid,
    input wire [ 8:0] rxd_fp_nappe,
    input wire [ 6:0] rxd_fp_line,
    input wire [ 7:0] rxd_fp_evt_id,
    input wire        rxd_fp_first,
    input wire        rxd_fp_last,
    input wire [ 2:0] fp_hit,
    input wire [ 5:0] v_early,
    input wire [11:0] slot_early,
    input wire        ret_valid,
    input wire [ 1:0] ret_slot,
    input wire [15:0] lane_valid,
    input wire [15:0] txd_fp_kt,
    input wire [15:0] txd_fp_r,
    input wire [15:0] cfg_pitch,
    input wire        rxd_outwin_any
);

  `include "gbf_params.vh"

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  reg       chk_seen;
  reg [8:0] chk_nappe;

  // Remember the nappe of the last point that entered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_seen  <= 1'b0;
      chk_nappe <= 9'd0;
    end else begin
      if (seq_evt_start) chk_seen <= 1'b0;
      else if (txd_fp_valid) chk_seen <= 1'b1;
      if (txd_fp_valid) chk_nappe <= txd_fp_nappe;
    end
  end

  // A nappe's first point enters only after its row was ready
  a_first_point_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      txd_fp_valid && (txd_fp_first || !chk_seen || txd_fp_nappe != chk_nappe) |->
      $past(
      rxd_row_ready
  ) && $past(
      txd_next_nappe
  ) == txd_fp_nappe)
  else $error("gbf_rxd: first point of nappe %0d entered without its row", txd_fp_nappe);

  // Every entering point finds exactly one ready slot with its row
  a_point_finds_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      txd_fp_valid |-> fp_hit != 3'd0 && (fp_hit & (fp_hit - 3'd1)) == 3'd0)
  else $error("gbf_rxd: point of nappe %0d finds slots %b", txd_fp_nappe, fp_hit);

  // A new row is written only into a slot that no point in stages 1 to 6
  // still has to read (a point at stage 7 reads the old row in that clock)
  reg chk_slot_busy;
  integer stage;

  always @(*) begin
    chk_slot_busy = 1'b0;
    for (stage = 0; stage < 6; stage = stage + 1) begin
      if (v_early[stage] && slot_early[2*stage+:2] == ret_slot) chk_slot_busy = 1'b1;
    end
  end

  a_row_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> !chk_slot_busy)
  else $error("gbf_rxd: row written into slot %0d while a point still needs it", ret_slot);

  // Fixed latency and aligned sideband
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      txd_fp_valid |-> ##GBF_RXD_LATENCY rxd_rd_valid)
  else $error("gbf_rxd: point without a read %0d clocks later", GBF_RXD_LATENCY);

  a_no_extra_read :
  assert property (@(posedge clk) disable iff (!rst_n) rxd_rd_valid |-> $past(
      txd_fp_valid, GBF_RXD_LATENCY
  ))
  else $error("gbf_rxd: read without a point %0d clocks earlier", GBF_RXD_LATENCY);

  a_sideband :
  assert property (@(posedge clk) disable iff (!rst_n) rxd_rd_valid |-> rxd_fp_nappe == $past(
      txd_fp_nappe, GBF_RXD_LATENCY
  ) && rxd_fp_line == $past(
      txd_fp_line, GBF_RXD_LATENCY
  ) && rxd_fp_evt_id == $past(
      txd_fp_evt_id, GBF_RXD_LATENCY
  ) && rxd_fp_first == $past(
      txd_fp_first, GBF_RXD_LATENCY
  ) && rxd_fp_last == $past(
      txd_fp_last, GBF_RXD_LATENCY
  ))
  else $error("gbf_rxd: sideband of nappe %0d line %0d out of step", rxd_fp_nappe, rxd_fp_line);

  // Every table lane answers with the fetch engine
  a_lanes_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_valid == 16'h0000 || lane_valid == 16'hffff) &&
      (!ret_valid || lane_valid == 16'hffff))
  else $error("gbf_rxd: reference lanes out of step with the fetch");

  // Mark the lines steered past 30 degrees and the nappes closer than the
  // array is wide, as the points enter
  localparam [31:0] COLS = `GBF_ARRAY_COLS;

  reg  [127:0] line_wide;
  reg  [511:0] nappe_near;
  wire [ 15:0] kt_size = txd_fp_kt[15] ? -txd_fp_kt : txd_fp_kt;
  wire         wide = {kt_size, 2'b00} >= {2'b00, cfg_pitch};
  wire         near = {txd_fp_r, 8'd0} < COLS[7:0] * {8'd0, cfg_pitch};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_wide  <= '0;
      nappe_near <= '0;
    end else if (seq_evt_start) begin
      line_wide  <= '0;
      nappe_near <= '0;
    end else if (txd_fp_valid) begin
      line_wide[txd_fp_line]   <= wide;
      nappe_near[txd_fp_nappe] <= near;
    end
  end

  // An index out of window at wide steering in the near field
  cp_rxd_outwin_near_wide :
  cover property (@(posedge clk) disable iff (!rst_n)
      rxd_rd_valid && rxd_outwin_any && line_wide[rxd_fp_line] && nappe_near[rxd_fp_nappe]);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_rxd gbf_rxd_chk u_gbf_rxd_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_evt_start (seq_evt_start),
    .txd_fp_valid  (txd_fp_valid),
    .txd_fp_nappe  (txd_fp_nappe),
    .txd_fp_line   (txd_fp_line),
    .txd_fp_evt_id (txd_fp_evt_id),
    .txd_fp_first  (txd_fp_first),
    .txd_fp_last   (txd_fp_last),
    .txd_next_nappe(txd_next_nappe),
    .rxd_row_ready (rxd_row_ready),
    .rxd_rd_valid  (rxd_rd_valid),
    .rxd_fp_nappe  (rxd_fp_nappe),
    .rxd_fp_line   (rxd_fp_line),
    .rxd_fp_evt_id (rxd_fp_evt_id),
    .rxd_fp_first  (rxd_fp_first),
    .rxd_fp_last   (rxd_fp_last),
    .fp_hit        (u_ref.rxd_fp_hit),
    .v_early       ({rxd_v_s6, rxd_v_s5, rxd_v_s4, rxd_v_s3, rxd_v_s2, rxd_v_s1}),
    .slot_early    ({rxd_slot_s6, rxd_slot_s5, rxd_slot_s4, rxd_slot_s3, rxd_slot_s2, rxd_slot_s1}),
    .ret_valid     (u_ref.rxd_ret_valid_s2),
    .ret_slot      (u_ref.rxd_ret_slot_s2),
    .lane_valid    (u_ref.rxd_lane_valid),
    .txd_fp_kt     (txd_fp_kt),
    .txd_fp_r      (txd_fp_r),
    .cfg_pitch     (cfg_pitch),
    .rxd_outwin_any(|rxd_rd_outwin)
);
