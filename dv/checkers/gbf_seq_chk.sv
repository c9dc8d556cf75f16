// Sequencer checker

module gbf_seq_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       tx_trigger,
    input logic       txr_valid,
    input logic       txr_ready,
    input logic [7:0] txr_event_id,
    input logic [5:0] txr_origin,
    input logic       txd_fp_valid,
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
    input logic [1:0] seq_attempt,
    input logic [3:0] seq_state,
    input logic [2:0] seq_fetch_step,
    input logic [23:0] cfg_trig_timeout,
    input logic [31:0] cfg_evt_timeout,
    input logic       seq_rec_valid,
    input logic       seq_rec_ready,
    input logic [43:0] seq_rec_data,
    input logic       fsm_rec,
    input logic [1:0] fsm_rec_count,
    input logic       trig_rec,
    input logic       trig_pending,
    input logic [1:0] cfg_mode,
    input logic [1:0] cfg_zone,
    input logic       grp_rd,
    input logic       evt_rd_valid,
    input logic       evt_rd_dbe
);

  localparam logic [3:0] ST_FETCH = 4'd4;
  localparam logic [3:0] ST_REQ = 4'd5;
  localparam logic [3:0] ST_RUN = 4'd7;

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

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

  // Nothing is requested or started while in reset, from its first clock
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_taken |-> !txr_valid && !seq_evt_start && !seq_evt_active)
  else $error("gbf_seq: transmit request or event in reset");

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

  // At most three attempts per event, and no request after the third
  logic [2:0] attempts;
  wire        fetch_begin = seq_state == ST_FETCH && seq_fetch_step == 3'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) attempts <= 3'd0;
    else if (fetch_begin) attempts <= 3'd0;
    else if (txr_valid && txr_ready && attempts != 3'd7) attempts <= attempts + 3'd1;
  end

  a_attempts_per_event :
  assert property (@(posedge clk) disable iff (!rst_n) attempts <= 3'd3)
  else $error("gbf_seq: %0d attempts of one event", attempts);
  a_no_fourth_request :
  assert property (@(posedge clk) disable iff (!rst_n) seq_state == ST_REQ |-> attempts <= 3'd2)
  else $error("gbf_seq: request after the third attempt");

  // Every attempt ends: the trigger wait within TRIG_TIMEOUT, the event one
  // clock after EVT_TIMEOUT
  logic [32:0] armed_clocks;
  logic [32:0] run_clocks;
  wire  [32:0] armed_limit = (cfg_trig_timeout == 24'd0) ? 33'd1 : {9'd0, cfg_trig_timeout};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_clocks <= 33'd0;
      run_clocks <= 33'd0;
    end else begin
      armed_clocks <= seq_armed ? armed_clocks + 33'd1 : 33'd0;
      run_clocks <= (seq_state == ST_RUN) ? run_clocks + 33'd1 : 33'd0;
    end
  end

  a_trigger_wait_ends :
  assert property (@(posedge clk) disable iff (!rst_n) seq_armed |-> armed_clocks < armed_limit)
  else $error("gbf_seq: trigger wait past %0d clocks", armed_limit);
  a_event_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_state == ST_RUN |-> run_clocks < {1'b0, cfg_evt_timeout} + 33'd1)
  else $error("gbf_seq: event past %0d clocks", cfg_evt_timeout);

  // The transmit request is held until taken
  a_txr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   txr_valid && !txr_ready |=> txr_valid && $stable(
      txr_event_id
  ) && $stable(
      txr_origin
  ));

  // No request while a focal point has yet to read the window. A point
  // issued in clock t has its read results out of gbf_win in clock t + 10.
  localparam int READ_CLOCKS = 10;
  logic [READ_CLOCKS-1:0] issued_recently;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issued_recently <= '0;
    else issued_recently <= {issued_recently[READ_CLOCKS-2:0], txd_fp_valid};
  end

  a_txr_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(txr_valid) |-> ~|issued_recently)
  else $error("gbf_seq: transmit request while a window read is pending");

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

  // Records are held until taken. An engine record always finds room, so
  // none is lost, and a record waits behind two others at most, which
  // bounds its detection-to-offer time at two grants of the register file.
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_rec_valid && !seq_rec_ready |=> seq_rec_valid && $stable(
      seq_rec_data
  ));
  a_fsm_rec_room :
  assert property (@(posedge clk) disable iff (!rst_n) fsm_rec |-> fsm_rec_count < 2'd2 ||
                   (seq_rec_valid && seq_rec_ready))
  else $error("seq: engine record pushed into a full queue");
  a_rec_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, fsm_rec_count} + {1'b0, trig_pending} <= 3'd3)
  else $error("seq: more than three records waiting");

  // No line group is read through an event entry with a double-bit error,
  // in the configuration check or in a volume's event fetch
  a_no_group_after_event_dbe :
  assert property (@(posedge clk) disable iff (!rst_n) !(grp_rd && evt_rd_valid && evt_rd_dbe));

  // An unexpected trigger is offered in the next clock, or counted
  a_trig_offer :
  assert property (@(posedge clk) disable iff (!rst_n) trig_rec |=> seq_rec_valid)
  else $error("seq: unexpected trigger neither offered nor waiting");

  // A retried event that completes, and a line group that runs out of retries
  cp_seq_retry_success :
  cover property (@(posedge clk) disable iff (!rst_n)
                  $fell(seq_evt_active) && !seq_evt_abort && $past(seq_attempt) != 2'd0);

  cp_seq_retry_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n)
                  seq_rec_valid && seq_rec_ready && seq_rec_data[43:36] == 8'h33);

  // A zone volume on each grid
  cp_seq_zone_2x2 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  seq_vol_end && cfg_mode == 2'd1 && cfg_zone == 2'd0);
  cp_seq_zone_4x4 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  seq_vol_end && cfg_mode == 2'd1 && cfg_zone == 2'd1);
  cp_seq_zone_8x8 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  seq_vol_end && cfg_mode == 2'd1 && cfg_zone == 2'd2);

  /* verilator lint_on SYNCASYNCNET */

endmodule
