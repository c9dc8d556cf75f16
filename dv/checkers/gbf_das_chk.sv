// Delay-and-sum checker
`include "gbf_build.vh"

// Properties are disabled by the asynchronous reset on purpose
/* verilator lint_off SYNCASYNCNET */

module gbf_das_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_evt_start,
    input logic        rxd_rd_valid,
    input logic [ 8:0] rxd_fp_nappe,
    input logic [ 6:0] rxd_fp_line,
    input logic [ 7:0] rxd_fp_evt_id,
    input logic        rxd_fp_first,
    input logic        rxd_fp_last,
    input logic        das_fp_valid,
    input logic [27:0] das_fp_value,
    input logic        das_fp_empty,
    input logic [10:0] das_fp_ninc,
    input logic [ 8:0] das_fp_nappe,
    input logic [ 6:0] das_fp_line,
    input logic [ 7:0] das_fp_evt_id,
    input logic        das_fp_first,
    input logic        das_fp_last,
    input logic        das_rec_valid,
    input logic        das_rec_ready,
    input logic [43:0] das_rec_data,
    input logic        rec_detect,
    input logic        rec_waiting,
    input logic [31:0] das_win_sbe_count,
    input logic [31:0] das_win_dbe_count,
    input logic [31:0] das_empty_count,
    input logic        outwin_any,
    input logic        outap_any,
    input logic        chmask_any,
    input logic        hlth_any,
    input logic        erased_any,
    input logic        dbe_any
);

  localparam int N_CH = `GBF_N_CH;
  localparam int LATENCY = 16 + ($clog2(N_CH) + 1) / 2;
  localparam int CH_W = $clog2(N_CH);
  localparam logic [7:0] REC_WIN_DBE = 8'h11;
  localparam logic [11:0] CHANNELS = 12'(N_CH);
  localparam logic [10:0] CHANNEL_COUNT = 11'(N_CH);

  logic [LATENCY:0] issued;
  logic [LATENCY:0][25:0] sideband;
  logic [N_CH-1:0] recorded;
  logic [7:0] recorded_evt[N_CH];
  logic [CH_W-1:0] rec_channel;

  assign rec_channel = das_rec_data[24+:CH_W];

  // Keep the issue history independently of the design
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued <= '0;
    end else begin
      issued <= {issued[LATENCY-1:0], rxd_rd_valid};
    end
  end

  always_ff @(posedge clk) begin
    sideband <= {
      sideband[LATENCY-1:0], {rxd_fp_nappe, rxd_fp_line, rxd_fp_evt_id, rxd_fp_first, rxd_fp_last}
    };
  end

  // Every focal point comes out exactly LATENCY clocks after it went in
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) das_fp_valid == issued[LATENCY-1])
  else
    $error(
        "das: output valid %0b does not match the input of %0d clocks before", das_fp_valid, LATENCY
    );

  a_sideband :
  assert property (@(posedge clk) disable iff (!rst_n)
    das_fp_valid |-> {das_fp_nappe, das_fp_line, das_fp_evt_id, das_fp_first, das_fp_last}
        == sideband[LATENCY-1])
  else $error("das: sideband of the output does not match its input");

  // Empty focal points are zero, and the count is in range
  a_empty_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    das_fp_valid && das_fp_empty |-> das_fp_value == '0)
  else $error("das: empty focal point with a nonzero value");

  a_ninc_range :
  assert property (@(posedge clk) disable iff (!rst_n) das_fp_valid |-> das_fp_ninc <= CHANNEL_COUNT)
  else $error("das: N_inc %0d above the channel count", das_fp_ninc);

  // Records are held until taken and are window double-bit errors
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    das_rec_valid && !das_rec_ready |=> das_rec_valid && $stable(
      das_rec_data
  ))
  else $error("das: record dropped or changed before it was taken");

  a_rec_type :
  assert property (@(posedge clk) disable iff (!rst_n)
    das_rec_valid |-> das_rec_data[43:36] == REC_WIN_DBE && das_rec_data[35:24] < CHANNELS)
  else $error("das: record of a wrong type or channel");

  // A first error is offered, or waits behind the offered record, five
  // clocks after its detection. At most one record waits, and it is offered
  // in the clock after the offered one is taken.
  localparam int SUMMARY_CLOCKS = 5;

  a_rec_detect_to_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_detect |-> ##SUMMARY_CLOCKS (das_rec_valid || rec_waiting))
  else $error("das: first error neither offered nor waiting %0d clocks after it", SUMMARY_CLOCKS);

  a_rec_one_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) rec_waiting |-> das_rec_valid)
  else $error("das: a record waits while the offer is free");

  a_rec_waiting_next :
  assert property (@(posedge clk) disable iff (!rst_n) rec_waiting |=> das_rec_valid)
  else $error("das: the waiting record was not offered next");

  // One record per bank per event. Late records of the event before carry
  // its own ID, so the ID is kept with each mark.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recorded <= '0;
    end else if (seq_evt_start) begin
      recorded <= '0;
    end else if (das_rec_valid && das_rec_ready) begin
      recorded[rec_channel] <= 1'b1;
      recorded_evt[rec_channel] <= das_rec_data[23:16];
    end
  end

  a_rec_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    das_rec_valid && das_rec_ready && !seq_evt_start |->
        !(recorded[rec_channel] && recorded_evt[rec_channel] == das_rec_data[23:16]))
  else $error("das: second record for channel %0d in one event", das_rec_data[35:24]);

  // Statistics never go back
  a_counts_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 das_win_sbe_count >= $past(
      das_win_sbe_count
  ) && das_win_dbe_count >= $past(
      das_win_dbe_count
  ) && das_empty_count >= $past(
      das_empty_count
  ))
  else $error("das: a statistics counter went down");

  // One focal point with elements excluded for every reason: out of window,
  // outside the aperture, masked by CHMASK and by health, erased, and a
  // double-bit error. The last two arrive two clocks after the point.
  cp_das_all_reasons :
  cover property (@(posedge clk) disable iff (!rst_n)
    rxd_rd_valid && outwin_any && outap_any && chmask_any && hlth_any ##2 erased_any && dbe_any);

endmodule
