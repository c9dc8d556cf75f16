// Fault queue harness
`include "gbf_build.vh"

module gbf_reg_fault_formal (
    input wire        clk,
    input wire        rst_n,
    input wire [ 5:0] rec_valid,
    input wire [43:0] lnk_rec_data,
    input wire [43:0] win_rec_data,
    input wire [43:0] das_rec_data,
    input wire [43:0] seq_rec_data,
    input wire [43:0] cmp_rec_data,
    input wire [43:0] hlth_rec_data,
    input wire        reg_crc_fail,
    input wire [ 3:0] reg_crc_table,
    input wire [ 7:0] reg_dbe,
    input wire [15:0] reg_dbe_addr,
    input wire [ 7:0] reg_dbe_rearm,
    input wire        reg_pop,
    input wire        reg_clear_lost,
    input wire        reg_head_rd,
    input wire        pick
);

  localparam [5:0] DEPTH = 6'd32;
  localparam [15:0] LOST_MAX = 16'hFFFF;

  wire [ 5:0] rec_ready;
  wire [ 5:0] reg_count;
  wire [15:0] reg_lost;
  wire        reg_pushed;
  wire        reg_dropped;
  wire [31:0] reg_own_lost;

  // Unit under proof, sources in the order link, window, delay-and-sum,
  // sequencer, memory writer, health
  gbf_reg_fault u_fault (
      .clk           (clk),
      .rst_n         (rst_n),
      .lnk_rec_valid (rec_valid[0]),
      .lnk_rec_ready (rec_ready[0]),
      .lnk_rec_data  (lnk_rec_data),
      .win_rec_valid (rec_valid[1]),
      .win_rec_ready (rec_ready[1]),
      .win_rec_data  (win_rec_data),
      .das_rec_valid (rec_valid[2]),
      .das_rec_ready (rec_ready[2]),
      .das_rec_data  (das_rec_data),
      .seq_rec_valid (rec_valid[3]),
      .seq_rec_ready (rec_ready[3]),
      .seq_rec_data  (seq_rec_data),
      .cmp_rec_valid (rec_valid[4]),
      .cmp_rec_ready (rec_ready[4]),
      .cmp_rec_data  (cmp_rec_data),
      .hlth_rec_valid(rec_valid[5]),
      .hlth_rec_ready(rec_ready[5]),
      .hlth_rec_data (hlth_rec_data),
      .reg_crc_fail  (reg_crc_fail),
      .reg_crc_table (reg_crc_table),
      .reg_dbe       (reg_dbe),
      .reg_dbe_addr  (reg_dbe_addr),
      .reg_dbe_rearm (reg_dbe_rearm),
      .reg_evt_id    (8'd0),
      .reg_vol_number(16'd0),
      .reg_pop       (reg_pop),
      .reg_clear_lost(reg_clear_lost),
      .reg_head_rd   (reg_head_rd),
      .reg_head      (),
      .reg_count     (reg_count),
      .reg_lost      (reg_lost),
      .reg_pushed    (reg_pushed),
      .reg_dropped   (reg_dropped),
      .reg_own_lost  (reg_own_lost)
  );

  // Reset in the first clock only
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    assume (rst_n == started);
  end

  // Sources hold an offer until it is taken
  reg [5:0] past_valid;
  reg [5:0] past_ready;

  always @(posedge clk) begin
    past_valid <= rst_n ? rec_valid : 6'd0;
    past_ready <= rec_ready;
  end

  always @(*) begin
    if (started) assume ((past_valid & ~past_ready & ~rec_valid) == 6'd0);
  end

  // Every grant goes to one valid offer and reaches the queue stage next
  wire       grant_any = (rec_valid & rec_ready) != 6'd0 || u_fault.reg_crc_take ||
      u_fault.reg_dbe_take;
  wire [7:0] grants = u_fault.reg_grant;
  reg        past_grant;
  reg        past_drop;
  reg        past_clear;
  reg        past_crc_lost;
  reg [15:0] past_lost;
  reg [31:0] past_own_lost;

  always @(posedge clk) begin
    past_grant <= rst_n && grant_any;
    past_drop <= rst_n && u_fault.reg_drop_go;
    past_clear <= reg_clear_lost;
    past_crc_lost <= rst_n && u_fault.reg_crc_lost;
    past_lost <= reg_lost;
    past_own_lost <= reg_own_lost;
  end

  always @(*) begin
    if (rst_n) begin
      assert ((rec_ready & ~rec_valid) == 6'd0);
      assert ((grants & (grants - 8'd1)) == 8'd0);
      assert (u_fault.reg_push_s1 == past_grant);
      assert (!(u_fault.reg_push_go && u_fault.reg_drop_go));
      assert (u_fault.reg_push_s1 == (u_fault.reg_push_go || u_fault.reg_drop_go));
      assert (reg_count <= DEPTH);
    end
  end

  // A dropped record is counted once in the loss total, and a table CRC
  // mismatch that meets a pending one once in the unit's own count
  always @(*) begin
    if (rst_n) begin
      if (past_clear) assert (reg_lost == {15'd0, past_drop});
      else if (past_drop && past_lost != LOST_MAX) assert (reg_lost == past_lost + 16'd1);
      else assert (reg_lost == past_lost);
      assert (reg_dropped == past_drop);
      if (past_crc_lost && past_own_lost != 32'hFFFF_FFFF)
        assert (reg_own_lost == past_own_lost + 32'd1);
      else assert (reg_own_lost == past_own_lost);
    end
  end

  // Follow one queued record from its push to its pop
  reg       track;
  reg [4:0] track_ptr;
  reg [5:0] track_ahead;
  wire      pop_go = u_fault.reg_pop_go;
  wire      pop_track = track && pop_go && track_ahead == 6'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      track <= 1'b0;
      track_ptr <= 5'd0;
      track_ahead <= 6'd0;
    end else if (!track) begin
      if (u_fault.reg_push_go && pick) begin
        track <= 1'b1;
        track_ptr <= u_fault.reg_wr_ptr;
        track_ahead <= reg_count - {5'd0, pop_go};
      end
    end else if (pop_go) begin
      if (track_ahead == 6'd0) track <= 1'b0;
      else track_ahead <= track_ahead - 6'd1;
    end
  end

  always @(*) begin
    if (rst_n && track) begin
      assert (track_ahead < reg_count);
      assert (u_fault.reg_rd_ptr + track_ahead[4:0] == track_ptr);
      if (u_fault.reg_push_go && u_fault.reg_wr_ptr == track_ptr) assert (pop_track);
    end
    if (rst_n) assert (u_fault.reg_wr_ptr - u_fault.reg_rd_ptr == reg_count[4:0]);
  end

  // Reach a full queue that drops, every source at once, and a link record
  // that waits while every other source waits
  wire [7:0] requests = {
    u_fault.reg_dbe_req, rec_valid[5], u_fault.reg_crc_pending, rec_valid[4:1], rec_valid[0]
  };

  always @(*) begin
    if (rst_n) begin
      cover (reg_count == DEPTH && u_fault.reg_drop_go);
      cover (requests == 8'hFF);
      cover (requests[6:0] == 7'h7F && !rec_ready[0]);
      cover (pop_track && reg_count == DEPTH);
    end
  end

endmodule
