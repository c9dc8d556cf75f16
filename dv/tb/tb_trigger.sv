// Transmit request and trigger model
`timescale 1ps / 1ps

module tb_trigger #(
    parameter bit TRACK = 1'b1
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       txr_valid,
    output reg        txr_ready,
    input  wire [7:0] txr_event_id,
    input  wire [5:0] txr_origin,
    output reg        tx_trigger
);
  import tb_pkg::*;

  // Knobs
  int ready_delay_max = 6;
  int delay = 32;
  int delay_max = 0;
  bit lose_all = 1'b0;

  // Requests seen, for the self-test and the log
  int accepted;
  int fired;
  int stray_fired;

  // Fields of the last request, read by the self-test
  /* verilator lint_off UNUSEDSIGNAL */
  int last_event_id;
  int last_origin;
  int last_ready_delay;
  /* verilator lint_on UNUSEDSIGNAL */
  bit stray_request;

  function automatic void complain(string message);
    if (!(TRACK && design_idle)) error(message);
  endfunction

  // Fire a trigger that no request asked for
  task automatic stray();
    stray_request = 1'b1;
    while (stray_request) @(posedge clk);
  endtask

  // Accept requests and fire their triggers, sampling at the rising edge and driving 1 ps later
  initial begin
    int wait_left;
    int fire_left;
    bit lose;
    bit clear_armed;
    bit valid_now;
    bit ready_now;
    bit trigger_now;
    bit next_ready;
    bit next_trigger;
    bit valid_before;
    longint trigger_cycle;
    void'($urandom(plusarg_seed() * 17 + 3));
    txr_ready = 1'b0;
    tx_trigger = 1'b0;
    accepted = 0;
    fired = 0;
    stray_fired = 0;
    stray_request = 1'b0;
    wait_left = -1;
    fire_left = -1;
    lose = 1'b0;
    clear_armed = 1'b0;
    valid_before = 1'b0;
    trigger_cycle = -1;
    forever begin
      @(posedge clk);
      valid_now = txr_valid === 1'b1;
      ready_now = txr_ready;
      trigger_now = tx_trigger;
      next_ready = ready_now;
      next_trigger = 1'b0;
      if (rst_n !== 1'b1) begin
        wait_left = -1;
        fire_left = -1;
        valid_before = 1'b0;
        trigger_cycle = -1;
        #1;
        txr_ready = 1'b0;
        tx_trigger = 1'b0;
        continue;
      end

      // A request waits for the echoes of the previous trigger to end
      if (valid_now && !valid_before && trigger_cycle >= 0 && TRACK) begin
        longint spacing;
        spacing = as_cycles(8 * working_value(R_SAMPLES) + working_value(R_SKEW));
        if (core_cycle - trigger_cycle < spacing)
          error($sformatf("transmit request %0d clocks after the previous trigger, at least %0d expected",
                          core_cycle - trigger_cycle, spacing));
      end
      valid_before = valid_now;

      // Drop the armed attempt once every port model has seen the trigger
      if (clear_armed) begin
        if (TRACK) armed.valid = 1'b0;
        clear_armed = 1'b0;
      end
      if (trigger_now) clear_armed = 1'b1;

      // Handshake in this clock
      if (valid_now && ready_now) begin
        accepted++;
        last_event_id = int'(txr_event_id);
        last_origin = int'(txr_origin);
        lose = lose_all;
        if (TRACK) lose = on_request(last_event_id, last_origin, core_cycle);
        next_ready = 1'b0;
        fire_left = lose ? -1 : ((delay_max > delay) ? $urandom_range(delay, delay_max) : delay) - 1;
        if (TRACK) trigger_due = lose ? -1 : core_cycle + longint'(fire_left) + 1;
        wait_left = -1;
      end else if (valid_now) begin
        // Ready after a random delay
        if (wait_left < 0) begin
          wait_left = $urandom_range(0, ready_delay_max);
          last_ready_delay = wait_left;
        end
        if (wait_left == 0) next_ready = 1'b1;
        else wait_left--;
      end

      // Trigger, sampled by the design delay clocks after the handshake, or a random number of
      // clocks from delay to delay_max
      if (fire_left == 0) begin
        next_trigger = 1'b1;
        trigger_cycle = core_cycle + 1;
        fired++;
      end else if (stray_request && fire_left < 0) begin
        next_trigger = 1'b1;
        stray_fired++;
        stray_request = 1'b0;
        if (TRACK) $display("[%0d] unexpected trigger sent", core_cycle + 1);
      end
      if (fire_left >= 0) fire_left--;

      #1;
      txr_ready = next_ready;
      tx_trigger = next_trigger;
    end
  end

  // The request holds until accepted and never shows during reset
  property request_held;
    @(posedge clk) disable iff (rst_n !== 1'b1)
    (txr_valid && !txr_ready) |=> txr_valid && $stable(txr_event_id) && $stable(txr_origin);
  endproperty
  assert property (request_held)
  else complain("txr_valid or its fields changed before txr_ready");

  // Skip only the first clock of the first reset, where the design's flops may still
  // hold their random start values
  bit reset_clocked;
  initial begin
    reset_clocked = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) reset_clocked <= 1'b1;
    end
  end

  property quiet_in_reset;
    @(posedge clk) (rst_n !== 1'b1) && reset_clocked |-> !txr_valid;
  endproperty
  assert property (quiet_in_reset)
  else complain("txr_valid asserted during core reset");

endmodule
