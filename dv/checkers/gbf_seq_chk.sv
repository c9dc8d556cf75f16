// Sequencer checker

module gbf_seq_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       tx_trigger,
    input logic       txr_valid,
    input logic       txr_ready,
    input logic [7:0] txr_event_id,
    input logic [5:0] txr_origin,
    input logic       seq_evt_start,
    input logic       seq_evt_active,
    input logic       seq_evt_abort,
    input logic [7:0] seq_evt_id,
    input logic [5:0] seq_evt_origin,
    input logic [7:0] seq_evt_brick,
    input logic [4:0] seq_evt_pass,
    input logic [7:0] seq_evt_index,
    input logic       seq_swap,
    input logic       seq_vol_start,
    input logic       seq_vol_end,
    input logic       seq_running,
    input logic       seq_armed,
    input logic [1:0] seq_attempt
);

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Nothing is requested or started while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !txr_valid && !seq_evt_start && !seq_evt_active);

  // At most one event is active, and it starts only from an armed trigger
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) seq_evt_start |-> !$past(
      seq_evt_active
  ) && seq_evt_active);
  a_active_from_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(seq_evt_active) |-> seq_evt_start);
  a_start_armed :
  assert property (@(posedge clk) disable iff (!rst_n) seq_evt_start |-> $past(
      seq_armed && tx_trigger
  ));
  a_abort_active :
  assert property (@(posedge clk) disable iff (!rst_n) seq_evt_abort |-> $past(
      seq_evt_active
  ) && !seq_evt_active);

  // Retries stay within two
  a_retry_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq_attempt <= 2'd2);

  // The transmit request is held until taken
  a_txr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txr_valid && !txr_ready |=> txr_valid && $stable(
      txr_event_id
  ) && $stable(
      txr_origin
  ));

  // Every attempt takes the next event ID
  logic       id_seen;
  logic [7:0] id_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_seen <= 1'b0;
      id_last <= 8'd0;
    end else if (txr_valid && txr_ready) begin
      id_seen <= 1'b1;
      id_last <= txr_event_id;
    end
  end

  a_id_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txr_valid && txr_ready |-> (id_seen ? txr_event_id == id_last + 8'd1 : txr_event_id == 8'd0));

  // Event fields are stable from one start to the next
  a_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_evt_start |-> $stable(
      seq_evt_id
  ) && $stable(
      seq_evt_origin
  ) && $stable(
      seq_evt_brick
  ) && $stable(
      seq_evt_pass
  ) && $stable(
      seq_evt_index
  ));

  // The working set changes only between volumes
  logic vol_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vol_open <= 1'b0;
    else if (seq_vol_start) vol_open <= 1'b1;
    else if (seq_vol_end) vol_open <= 1'b0;
  end

  a_swap_between :
  assert property (@(posedge clk) disable iff (!rst_n) seq_swap |-> !vol_open && !seq_evt_active);
  a_vol_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) seq_vol_start |-> !vol_open);
  a_vol_end_open :
  assert property (@(posedge clk) disable iff (!rst_n) seq_vol_end |-> vol_open);
  a_event_in_volume :
  assert property (@(posedge clk) disable iff (!rst_n) seq_evt_active |-> vol_open && seq_running);

  /* verilator lint_on SYNCASYNCNET */

endmodule
