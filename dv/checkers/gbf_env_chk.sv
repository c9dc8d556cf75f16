// Envelope checker

// Properties are disabled by the asynchronous reset on purpose
/* verilator lint_off SYNCASYNCNET */

module gbf_env_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] cfg_lines,
    input logic [9:0] cfg_nappes,
    input logic       seq_evt_abort,
    input logic [7:0] seq_evt_id,
    input logic       das_fp_valid,
    input logic [8:0] das_fp_nappe,
    input logic [6:0] das_fp_line,
    input logic [7:0] das_fp_evt_id,
    input logic       das_fp_last,
    input logic       env_vox_valid,
    input logic [8:0] env_vox_nappe,
    input logic [6:0] env_vox_line,
    input logic [7:0] env_vox_evt_id,
    input logic       env_vox_last,
    input logic       env_flush_active,
    input logic [7:0] env_flush_evt
);

  localparam int FLUSH_SLACK = 32;

  logic         have_prev;
  logic [  7:0] prev_evt;
  logic [  8:0] prev_nappe;
  logic [  6:0] prev_line;
  logic         prev_last;
  logic [  8:0] next_nappe;
  logic [  6:0] next_line;
  logic         starts_event;
  logic [ 19:0] out_count;
  logic [ 19:0] out_count_now;
  logic [ 19:0] in_count;
  logic [ 19:0] in_total;
  logic [  7:0] in_evt;
  logic [255:0] aborted;
  logic         waiting;
  logic [  7:0] waiting_evt;
  logic [ 15:0] waiting_clocks;
  int           total;

  assign total = int'(cfg_lines) * int'(cfg_nappes);

  // Successor of the previous voxel in [n][l] order
  always_comb begin
    if (32'(prev_line) + 1 < 32'(cfg_lines)) begin
      next_nappe = prev_nappe;
      next_line  = prev_line + 1'b1;
    end else begin
      next_nappe = prev_nappe + 1'b1;
      next_line  = '0;
    end
    starts_event  = !have_prev || prev_last || env_vox_evt_id != prev_evt;
    out_count_now = starts_event ? 20'd1 : out_count + 20'd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_prev  <= 1'b0;
      prev_evt   <= '0;
      prev_nappe <= '0;
      prev_line  <= '0;
      prev_last  <= 1'b0;
      out_count  <= '0;
    end else if (env_vox_valid) begin
      have_prev  <= 1'b1;
      prev_evt   <= env_vox_evt_id;
      prev_nappe <= env_vox_nappe;
      prev_line  <= env_vox_line;
      prev_last  <= env_vox_last;
      out_count  <= out_count_now;
    end
  end

  // Voxels of an event come in [n][l] order from (0, 0)
  a_first_voxel :
  assert property (@(posedge clk) disable iff (!rst_n)
    env_vox_valid && starts_event |-> env_vox_nappe == '0 && env_vox_line == '0)
  else
    $error(
        "env: event %0d starts at voxel (%0d, %0d)", env_vox_evt_id, env_vox_nappe, env_vox_line
    );

  a_voxel_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    env_vox_valid && !starts_event |-> env_vox_nappe == next_nappe && env_vox_line == next_line)
  else
    $error(
        "env: voxel (%0d, %0d) follows (%0d, %0d)",
        env_vox_nappe,
        env_vox_line,
        prev_nappe,
        prev_line
    );

  a_last_voxel :
  assert property (@(posedge clk) disable iff (!rst_n)
    env_vox_valid |-> env_vox_last == (32'(env_vox_nappe) == 32'(cfg_nappes) - 1 &&
        32'(env_vox_line) == 32'(cfg_lines) - 1))
  else $error("env: last flag %0b on voxel (%0d, %0d)", env_vox_last, env_vox_nappe, env_vox_line);

  // Count the focal points of the event coming in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count <= '0;
      in_total <= '0;
      in_evt   <= '0;
    end else if (das_fp_valid) begin
      in_count <= (das_fp_nappe == '0 && das_fp_line == '0) ? 20'd1 : in_count + 1'b1;
      if (das_fp_last) begin
        in_total <= (das_fp_nappe == '0 && das_fp_line == '0) ? 20'd1 : in_count + 1'b1;
        in_evt   <= das_fp_evt_id;
      end
    end
  end

  // Exactly one voxel per focal point of a completed event
  a_voxel_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    env_vox_valid && env_vox_last |-> 32'(out_count_now) == total &&
        (env_vox_evt_id != in_evt || 32'(in_total) == total))
  else
    $error(
        "env: event %0d ends after %0d voxels for %0d focal points",
        env_vox_evt_id,
        out_count_now,
        in_total
    );

  // Nothing of an aborted event leaves after the abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted <= '0;
    end else begin
      if (das_fp_valid && das_fp_nappe == '0 && das_fp_line == '0 &&
          !(seq_evt_abort && seq_evt_id == das_fp_evt_id)) begin
        aborted[das_fp_evt_id] <= 1'b0;
      end
      if (seq_evt_abort) aborted[seq_evt_id] <= 1'b1;
    end
  end

  a_abort_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
    env_vox_valid |-> !aborted[env_vox_evt_id] &&
        !(seq_evt_abort && seq_evt_id == env_vox_evt_id))
  else $error("env: voxel of aborted event %0d", env_vox_evt_id);

  // The flush ends in bounded time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting        <= 1'b0;
      waiting_evt    <= '0;
      waiting_clocks <= '0;
    end else if (das_fp_valid && das_fp_last && !aborted[das_fp_evt_id] &&
                 !(seq_evt_abort && seq_evt_id == das_fp_evt_id)) begin
      waiting        <= 1'b1;
      waiting_evt    <= das_fp_evt_id;
      waiting_clocks <= '0;
    end else if (waiting && ((env_vox_valid && env_vox_last && env_vox_evt_id == waiting_evt) ||
                             (seq_evt_abort && seq_evt_id == waiting_evt))) begin
      waiting <= 1'b0;
    end else if (waiting) begin
      waiting_clocks <= waiting_clocks + 1'b1;
    end
  end

  a_flush_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    waiting |-> 32'(waiting_clocks) <= 4 * 32'(cfg_lines) + FLUSH_SLACK)
  else
    $error(
        "env: no last voxel %0d clocks after the last focal point of event %0d",
        waiting_clocks,
        waiting_evt
    );

  // The next event must not reach the unit during the flush
  a_no_input_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    das_fp_valid && env_flush_active |-> das_fp_evt_id == env_flush_evt)
  else $error("env: event %0d arrives while event %0d is flushed", das_fp_evt_id, env_flush_evt);

endmodule
