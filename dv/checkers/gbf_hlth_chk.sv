// Channel health checker
`include "gbf_build.vh"

module gbf_hlth_chk (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  seq_evt_start,
    input wire [`GBF_N_CH-1:0]  hlth_mask,
    input wire                  hlth_wr,
    input wire                  hlth_rec_valid,
    input wire                  hlth_rec_ready,
    input wire [          43:0] hlth_rec_data,
    input wire [`GBF_N_CH-1:0]  fail_set,
    input wire                  evt_done,
    input wire                  check_busy,
    input wire                  check_end,
    input wire [`GBF_PORTS-1:0] scan_port,
    input wire [`GBF_PORTS-1:0] port_idle
);

  localparam int N_CH = `GBF_N_CH;
  localparam int CH_W = $clog2(N_CH);
  localparam int CHECK_BOUND = 96;
  localparam longint RECORD_BOUND = 64;
  localparam logic [7:0] REC_HLTH = 8'h50;

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Count clocks since the last event start and since the last completion
  int since_start;
  int since_done;
  longint cycle;
  longint check_cycle[N_CH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= CHECK_BOUND + 1;
      since_done <= 0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      since_start <= seq_evt_start ? 1 : (since_start > CHECK_BOUND ? since_start : since_start + 1);
      since_done <= evt_done ? 1 : since_done + 1;
      for (int e = 0; e < N_CH; e++) if (fail_set[e]) check_cycle[e] <= cycle;
    end
  end

  // Mark when the flops have taken the reset, at its falling edge or at its
  // first clock. A reset net that is low from time zero shows no falling edge,
  // so the flops keep their random start values until that clock.
  bit reset_taken;
  initial begin
    reset_taken = 1'b0;
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n && $time > 0) reset_taken <= 1'b1;
    end
  end

  // Nothing is masked or recorded in reset, from its first clock
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_taken |-> !hlth_rec_valid && hlth_mask == '0)
  else $error("gbf_hlth: record or mask in reset");

  // Records are held until taken, and are health records
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hlth_rec_valid && !hlth_rec_ready |=> hlth_rec_valid && $stable(hlth_rec_data));
  a_rec_type :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hlth_rec_valid |-> hlth_rec_data[43:36] == REC_HLTH);

  // A mask bit is set only in the first clocks of an event, before its first
  // focal point, and cleared only by a host write
  a_mask_set_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (hlth_mask & ~$past(hlth_mask)) != '0 |-> since_start >= 1 && since_start <= CHECK_BOUND)
  else $error("gbf_hlth: mask bit set %0d clocks after the event start", since_start);
  a_mask_clear_by_host :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ($past(hlth_mask) & ~hlth_mask) != '0 |-> $past(hlth_wr));

  // A check ends within its bound and never overlaps the next one
  a_check_bound :
  assert property (@(posedge clk) disable iff (!rst_n) check_end |-> since_done <= CHECK_BOUND)
  else $error("gbf_hlth: check ended %0d clocks after the event", since_done);
  a_check_alone :
  assert property (@(posedge clk) disable iff (!rst_n) evt_done |-> !check_busy);

  // Every fold of the event has landed before its port is checked
  a_scan_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (scan_port & ~port_idle) == '0);

  // A record leaves within 64 clocks of its channel's check
  wire [CH_W-1:0] rec_channel = hlth_rec_data[24+:CH_W];

  a_record_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hlth_rec_valid && hlth_rec_ready |-> cycle - check_cycle[rec_channel] <= RECORD_BOUND)
  else $error("gbf_hlth: record of channel %0d %0d clocks after its check", rec_channel,
              cycle - check_cycle[rec_channel]);

  // The mask grows at an event boundary, so the next event uses it
  cp_hlth_mask_at_start :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (hlth_mask & ~$past(hlth_mask)) != '0 && since_start <= CHECK_BOUND);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_hlth gbf_hlth_chk u_gbf_hlth_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_evt_start (seq_evt_start),
    .hlth_mask     (hlth_mask),
    .hlth_wr       (hlth_wr),
    .hlth_rec_valid(hlth_rec_valid),
    .hlth_rec_ready(hlth_rec_ready),
    .hlth_rec_data (hlth_rec_data),
    .fail_set      (fail_set),
    .evt_done      (evt_done),
    .check_busy    (check_busy),
    .check_end     (check_end),
    .scan_port     (scan_port),
    .port_idle     (port_idle)
);
