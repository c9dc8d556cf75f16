// Window checker
`include "gbf_build.vh"

module gbf_win_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        seq_evt_start,
    input wire [13:0] txd_lo_pending,
    input wire [14:0] win_commit,
    input wire        win_overrun,
    input wire        win_rec_valid,
    input wire        win_rec_ready,
    input wire [43:0] win_rec_data
);

`include "gbf_params.vh"
`include "gbf_formats.vh"
`include "gbf_faults.vh"

  localparam integer P = GBF_PORTS;
  localparam integer CH = GBF_CH_PER_PORT;
  localparam [14:0] DEPTH = GBF_D[14:0];

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Mark the first clock out of reset, where $past still sees reset values
  reg running;
  reg overrun_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      overrun_seen <= 1'b0;
    end else begin
      running <= 1'b1;
      if (seq_evt_start) overrun_seen <= 1'b0;
      else if (win_overrun) overrun_seen <= 1'b1;
    end
  end

  // No bank write at or past lo_pending + D
  genvar p;
  genvar c;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port_chk
      wire [13:0]   index = g_port[p].u_port.win_wr_index_s1;
      wire [CH-1:0] bank_write;

      for (c = 0; c < CH; c = c + 1) begin : g_bank_chk
        assign bank_write[c] = g_port[p].u_port.g_bank[c].u_bank.wr_en;
      end

      a_window_safety :
      assert property (@(posedge clk) disable iff (!rst_n)
          !seq_evt_start && (|bank_write) |-> {1'b0, index} < {1'b0, txd_lo_pending} + DEPTH)
      else $error("gbf_win: port %0d wrote index %0d with lo_pending %0d", p, index, txd_lo_pending);

      // No erasure of a slot that reaches lo_pending + D
      wire [8:0] slot = g_port[p].u_port.win_slot_index_s1;
      wire       map_set = g_port[p].u_port.win_slot_valid_s1 &&
          g_port[p].u_port.win_slot_erase_s1 && g_port[p].u_port.win_slot_ok_s1;

      a_erasure_safety :
      assert property (@(posedge clk) disable iff (!rst_n)
          !seq_evt_start && map_set |-> {2'b00, slot, 4'hF} < {1'b0, txd_lo_pending} + DEPTH)
      else $error("gbf_win: port %0d erased slot %0d with lo_pending %0d", p, slot, txd_lo_pending);

      // Pointer moves in whole slots, up only
      a_pointer_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          running && !$past(seq_evt_start) |->
          g_port[p].u_port.win_pointer == $past(g_port[p].u_port.win_pointer) ||
          g_port[p].u_port.win_pointer == $past(g_port[p].u_port.win_pointer) + 14'd16)
      else $error("gbf_win: port %0d pointer jumped", p);

      // Event start clears the erasure map
      a_map_cleared :
      assert property (@(posedge clk) disable iff (!rst_n)
          running && $past(seq_evt_start) |-> g_port[p].u_port.win_map == '0)
      else $error("gbf_win: port %0d erasure map not cleared at event start", p);
    end
  endgenerate

  // Commit never falls within an event
  a_commit_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && !$past(seq_evt_start) |-> win_commit >= $past(win_commit))
  else $error("gbf_win: commit fell from %0d to %0d", $past(win_commit), win_commit);

  // One overrun pulse per event, always with its record
  a_overrun_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(win_overrun && overrun_seen))
  else $error("gbf_win: second overrun pulse in one event");

  a_overrun_record :
  assert property (@(posedge clk) disable iff (!rst_n) win_overrun |-> win_rec_valid)
  else $error("gbf_win: overrun without a record");

  // Record held until taken
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_rec_valid && !win_rec_ready |=> win_rec_valid && $stable(win_rec_data))
  else $error("gbf_win: record dropped or changed before it was taken");

  a_record_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_rec_valid |-> win_rec_data[43:36] == GBF_FT_OVERRUN)
  else $error("gbf_win: record of type %0h", win_rec_data[43:36]);

  // A forced overrun
  cp_win_overrun : cover property (@(posedge clk) disable iff (!rst_n) win_overrun);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_win gbf_win_chk u_gbf_win_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_evt_start (seq_evt_start),
    .txd_lo_pending(txd_lo_pending),
    .win_commit    (win_commit),
    .win_overrun   (win_overrun),
    .win_rec_valid (win_rec_valid),
    .win_rec_ready (win_rec_ready),
    .win_rec_data  (win_rec_data)
);

// Window port checker
// Kept in the unit's checker file, so that the file lists stay the same
/* verilator lint_off DECLFILENAME */
module gbf_win_port_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        wr_do,
    input wire [13:0] wr_index,
    input wire [14:0] limit
);

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // A bank write at the last index of the window budget
  cp_win_budget_edge :
  cover property (@(posedge clk) disable iff (!rst_n) wr_do && {1'b0, wr_index} == limit - 15'd1);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_win_port gbf_win_port_chk u_gbf_win_port_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_do   (win_wr_do_s1),
    .wr_index(win_wr_index_s1),
    .limit   (limit)
);
