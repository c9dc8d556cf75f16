// Memory writer checker
`include "gbf_build.vh"

module gbf_cmp_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [  3:0] m_axi_awid,
    input wire [ 31:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire [  2:0] m_axi_awsize,
    input wire [  1:0] m_axi_awburst,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [127:0] m_axi_wdata,
    input wire [ 15:0] m_axi_wstrb,
    input wire         m_axi_wlast,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire [  3:0] m_axi_bid,
    input wire         m_axi_arvalid,
    input wire         m_axi_arready,
    input wire [  3:0] m_axi_arid,
    input wire [ 31:0] m_axi_araddr,
    input wire [  7:0] m_axi_arlen,
    input wire [  2:0] m_axi_arsize,
    input wire [  1:0] m_axi_arburst,
    input wire         m_axi_rvalid,
    input wire         m_axi_rready,
    input wire [  3:0] m_axi_rid,
    input wire         m_axi_rlast,
    input wire         cmp_rec_valid,
    input wire         cmp_rec_ready,
    input wire [ 43:0] cmp_rec_data,
    input wire         cmp_axi_err,
    input wire         cmp_vol_done,
    input wire         seq_vol_end,
    input wire [  3:0] slot_kill,
    input wire [ 10:0] cmp_room,
    input wire         fifo_push_wanted,
    input wire [ 10:0] fifo_count,
    input wire         seq_evt_start,
    input wire         seq_evt_abort,
    input wire [  7:0] seq_evt_id,
    input wire         cpd_select,
    input wire [ 15:0] cpd_valid,
    input wire [ 15:0] cpd_rd_busy,
    input wire [383:0] cpd_addr,
    input wire         cpd_open,
    input wire         cpd_pair,
    input wire         cpd_first,
    input wire [  7:0] cpd_open_id,
    input wire [ 23:0] cpd_open_block,
    input wire [  3:0] cpd_free_low,
    input wire [  3:0] cpd_ar_entry,
    input wire         cpd_rq_push,
    input wire         cpd_rq_pop,
    input wire [  4:0] cpd_rq_level,
    input wire [  3:0] cpd_r_entry,
    input wire [  4:0] cpd_evq_count,
    input wire         cpd_take,
    input wire [  3:0] cpd_take_entry,
    input wire [ 23:0] cpd_rec_area,
    input wire [ 15:0] cpd_head_block,
    input wire [  1:0] cpd_head_quarter,
    input wire         cpd_push_rec,
    input wire         cpd_push_out,
    input wire [  1:0] m_axi_bresp,
    input wire [  1:0] m_axi_rresp,
    input wire [  1:0] cfg_mode,
    input wire [  1:0] cfg_op,
    input wire [  4:0] cfg_passes
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam [5:0] MAX_BURSTS = 6'd16;
  localparam [4:0] READ_QUEUE_DEPTH = 5'd16;

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Bookkeeping of presented writes, beats and reads
  reg     [ 5:0] writes_open;
  reg     [ 5:0] reads_open;
  reg     [ 4:0] w_beats;
  reg     [23:0] write_block [0:15];
  reg     [15:0] write_live;
  reg            err_seen;
  reg            aw_presented;
  wire           aw_fire = m_axi_awvalid && m_axi_awready;
  wire           w_fire = m_axi_wvalid && m_axi_wready;
  wire           b_fire = m_axi_bvalid && m_axi_bready;
  wire           ar_fire = m_axi_arvalid && m_axi_arready;
  wire           r_done = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  integer        id;

  // Events aborted since their start, and the last record chunk opened
  reg     [255:0] aborted_ids;
  reg     [ 23:0] last_open_block;
  reg             last_open_valid;
  reg     [  7:0] last_open_id;

  // Two valid entries holding one block
  function automatic duplicate_block(input [15:0] valid, input [383:0] addr);
    integer i;
    integer j;
    begin
      duplicate_block = 1'b0;
      for (i = 0; i < 16; i = i + 1) begin
        for (j = i + 1; j < 16; j = j + 1) begin
          if (valid[i] && valid[j] && addr[24*i+:24] == addr[24*j+:24]) duplicate_block = 1'b1;
        end
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_ids <= 256'd0;
      last_open_block <= 24'd0;
      last_open_valid <= 1'b0;
      last_open_id <= 8'd0;
    end else begin
      if (seq_evt_abort) aborted_ids[seq_evt_id] <= 1'b1;
      if (seq_evt_start) aborted_ids[seq_evt_id] <= 1'b0;
      if (cpd_open) begin
        last_open_valid <= 1'b1;
        last_open_block <= cpd_open_block;
        last_open_id <= cpd_open_id;
      end
    end
  end

  // A block is in flight from its AW presentation to its B response
  function automatic write_hit(input [23:0] block);
    integer i;
    begin
      write_hit = 1'b0;
      for (i = 0; i < 16; i = i + 1) begin
        if (write_live[i] && write_block[i] == block) write_hit = 1'b1;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= 6'd0;
      reads_open <= 6'd0;
      w_beats <= 5'd0;
      write_live <= 16'd0;
      err_seen <= 1'b0;
      aw_presented <= 1'b0;
      for (id = 0; id < 16; id = id + 1) write_block[id] <= 24'd0;
    end else begin
      writes_open <= writes_open + {5'd0, aw_fire} - {5'd0, b_fire};
      reads_open <= reads_open + {5'd0, ar_fire} - {5'd0, r_done};
      if (w_fire) w_beats <= m_axi_wlast ? 5'd0 : w_beats + 5'd1;
      aw_presented <= m_axi_awvalid && !m_axi_awready;
      if (b_fire) write_live[m_axi_bid] <= 1'b0;
      if (m_axi_awvalid && !aw_presented) begin
        write_live[m_axi_awid] <= 1'b1;
        write_block[m_axi_awid] <= m_axi_awaddr[31:8];
      end
      if (cmp_vol_done) err_seen <= 1'b0;
      else if (cmp_axi_err) err_seen <= 1'b1;
    end
  end

  // AW held and stable until accepted
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid) &&
      $stable(m_axi_awaddr) && $stable(m_axi_awlen) && $stable(m_axi_awsize) &&
      $stable(m_axi_awburst))
  else $error("gbf_cmp: AW dropped or changed before awready");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == 8'd15 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 &&
      m_axi_awaddr[7:0] == 8'd0)
  else $error("gbf_cmp: AW is not an aligned 16-beat INCR burst of 16 bytes");

  // W held and stable until accepted, full strobes, WLAST on beat 16 only
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
      $stable(m_axi_wlast) && $stable(m_axi_wstrb))
  else $error("gbf_cmp: W dropped or changed before wready");

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 16'hffff)
  else $error("gbf_cmp: partial write strobes");

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wlast == (w_beats == 5'd15))
  else $error("gbf_cmp: WLAST on beat %0d", w_beats + 5'd1);

  // AR held and stable until accepted
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid) &&
      $stable(m_axi_araddr) && $stable(m_axi_arlen))
  else $error("gbf_cmp: AR dropped or changed before arready");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 8'd15 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01 &&
      m_axi_araddr[7:0] == 8'd0)
  else $error("gbf_cmp: AR is not an aligned 16-beat INCR burst of 16 bytes");

  // At most 16 bursts outstanding each way
  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= MAX_BURSTS)
  else $error("gbf_cmp: %0d write bursts outstanding", writes_open);

  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= MAX_BURSTS)
  else $error("gbf_cmp: %0d read bursts outstanding", reads_open);

  // No read, and no second write, of a block with a write in flight
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> !write_hit(m_axi_araddr[31:8]))
  else $error("gbf_cmp: read of block 0x%06x with a write outstanding", m_axi_araddr[31:8]);

  a_write_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !aw_presented |-> !write_hit(m_axi_awaddr[31:8]))
  else $error("gbf_cmp: second write of block 0x%06x in flight", m_axi_awaddr[31:8]);

  // One AXI error report per volume, and records held until taken
  a_one_error :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_axi_err |-> !err_seen)
  else $error("gbf_cmp: second AXI error pulse in one volume");

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_rec_valid && !cmp_rec_ready |=> cmp_rec_valid && $stable(cmp_rec_data))
  else $error("gbf_cmp: record dropped or changed before it was taken");

  // No voxel is lost to a full input FIFO
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push_wanted |-> fifo_count < GBF_CMP_FIFO_DEPTH[10:0])
  else $error("gbf_cmp: input FIFO overflow");

  a_room_range :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_room <= GBF_CMP_FIFO_DEPTH[10:0])
  else $error("gbf_cmp: cmp_room %0d out of range", cmp_room);

  // Compounding: one chunk per block, reads only of open chunks, nothing opened for an aborted event
  a_cpd_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_block(cpd_valid, cpd_addr))
  else $error("gbf_cmp: two open chunks hold one block");

  a_cpd_read_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> cpd_valid[cpd_ar_entry] && cpd_rd_busy[cpd_ar_entry] &&
      cpd_addr[24*cpd_ar_entry+:24] == m_axi_araddr[31:8])
  else $error("gbf_cmp: read of block 0x%06x without its open chunk", m_axi_araddr[31:8]);

  // Every read carries one ID, and its entry waits in the read queue until RLAST
  a_cpd_read_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid == GBF_CMP_RD_ID)
  else $error("gbf_cmp: read issued with ARID %0d", m_axi_arid);

  a_cpd_read_rid :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rid == GBF_CMP_RD_ID)
  else $error("gbf_cmp: R beat returned with RID %0d", m_axi_rid);

  a_cpd_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpd_rq_push |-> cpd_rq_level < READ_QUEUE_DEPTH)
  else $error("gbf_cmp: read queue overflow");

  a_cpd_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) cpd_rq_pop |-> cpd_rq_level != 5'd0)
  else $error("gbf_cmp: read queue underflow");

  a_cpd_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpd_rq_level == reads_open[4:0] && reads_open <= MAX_BURSTS)
  else $error("gbf_cmp: read queue holds %0d entries for %0d reads", cpd_rq_level, reads_open);

  a_cpd_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> cpd_rq_level != 5'd0)
  else $error("gbf_cmp: R beat with no read outstanding");

  a_cpd_r_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && cpd_rq_level != 5'd0 |-> cpd_valid[cpd_r_entry] && cpd_rd_busy[cpd_r_entry])
  else $error("gbf_cmp: R beat for entry %0d, which is not reading", cpd_r_entry);

  a_cpd_no_aborted_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpd_open |-> !aborted_ids[cpd_open_id] && !(seq_evt_abort && seq_evt_id == cpd_open_id))
  else $error("gbf_cmp: chunk opened for aborted event %0d", cpd_open_id);

  // Record chunks of one event open in address order
  a_cpd_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpd_open && last_open_valid && last_open_id == cpd_open_id |->
      cpd_open_block == last_open_block + 24'd1)
  else $error("gbf_cmp: chunk 0x%06x opened out of stream order", cpd_open_block);

  // The output chunk opens in the clock of its first record read
  a_cpd_pair_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpd_open && cpd_pair |-> !cpd_first ##1 (m_axi_arvalid && cpd_ar_entry == $past(cpd_free_low)))
  else $error("gbf_cmp: output chunk opened without the read of its first record chunk");

  a_cpd_event_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_evt_start && cpd_select |-> cpd_evq_count < 5'd16)
  else $error("gbf_cmp: more than 16 compound events waiting for the issue stage");

  // Each voxel is merged into the record chunk of its own address
  a_cpd_merge_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpd_take |-> cpd_addr[24*cpd_take_entry+:24] ==
      cpd_rec_area + {6'd0, cpd_head_block, cpd_head_quarter})
  else $error("gbf_cmp: voxel merged into the wrong record chunk");

  a_cpd_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(cpd_push_rec && cpd_push_out))
  else $error("gbf_cmp: record and output chunks completed in one clock");

  // Error responses on a read, and on a write while other chunks of a
  // compound pass are between their read and their write
  wire rmw_open = cpd_select && cpd_valid != 16'd0;

  cp_cmp_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rresp == 2'b10);
  cp_cmp_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rresp == 2'b11);
  cp_cmp_write_slverr_rmw :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && m_axi_bresp == 2'b10 && rmw_open);
  cp_cmp_write_decerr_rmw :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && m_axi_bresp == 2'b11 && rmw_open);

  // A record chunk opened within two clocks of the end of the write of its
  // block, which it waited for
  reg  [23:0] freed_block;
  reg  [ 1:0] freed_age;
  reg  [15:0] past_cpd_valid;
  reg  [383:0] past_cpd_addr;
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_age <= 2'd3;
      past_cpd_valid <= 16'd0;
    end else begin
      past_cpd_valid <= cpd_valid;
      if (freed_age != 2'd3) freed_age <= freed_age + 2'd1;
      for (entry = 0; entry < 16; entry = entry + 1) begin
        if (past_cpd_valid[entry] && !cpd_valid[entry]) begin
          freed_block <= past_cpd_addr[24*entry+:24];
          freed_age <= 2'd0;
        end
      end
    end
  end

  always @(posedge clk) past_cpd_addr <= cpd_addr;

  cp_cmp_rmw_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpd_open && freed_age != 2'd3 && cpd_open_block == freed_block);

  // Each compound operator over one origin and over five
  wire compound_done = cmp_vol_done && cfg_mode == 2'd2;

  cp_cpd_avg_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      compound_done && cfg_op == 2'd0 && cfg_passes == 5'd1);
  cp_cpd_avg_five :
  cover property (@(posedge clk) disable iff (!rst_n)
      compound_done && cfg_op == 2'd0 && cfg_passes == 5'd5);
  cp_cpd_max_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      compound_done && cfg_op == 2'd1 && cfg_passes == 5'd1);
  cp_cpd_max_five :
  cover property (@(posedge clk) disable iff (!rst_n)
      compound_done && cfg_op == 2'd1 && cfg_passes == 5'd5);
  cp_cpd_min_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      compound_done && cfg_op == 2'd2 && cfg_passes == 5'd1);
  cp_cpd_min_five :
  cover property (@(posedge clk) disable iff (!rst_n)
      compound_done && cfg_op == 2'd2 && cfg_passes == 5'd5);

  /* verilator lint_on SYNCASYNCNET */


  // The burst slots come out of reset empty, with no slot marked killed
  a_slots_clear_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> slot_kill == 4'd0);

  // A volume is done only after the sequencer ended it
  logic vol_ended;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vol_ended <= 1'b0;
    else if (seq_vol_end) vol_ended <= 1'b1;
    else if (cmp_vol_done) vol_ended <= 1'b0;
  end

  a_vol_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_vol_done |-> vol_ended || seq_vol_end);

endmodule

bind gbf_cmp gbf_cmp_chk u_cmp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awsize    (m_axi_awsize),
    .m_axi_awburst   (m_axi_awburst),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .m_axi_bid       (m_axi_bid),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .m_axi_arsize    (m_axi_arsize),
    .m_axi_arburst   (m_axi_arburst),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .m_axi_rid       (m_axi_rid),
    .m_axi_rlast     (m_axi_rlast),
    .cmp_rec_valid   (cmp_rec_valid),
    .cmp_rec_ready   (cmp_rec_ready),
    .cmp_rec_data    (cmp_rec_data),
    .cmp_axi_err     (cmp_axi_err),
    .cmp_vol_done    (cmp_vol_done),
    .seq_vol_end     (seq_vol_end),
    .slot_kill       (u_axi.cmp_slot_kill),
    .cmp_room        (cmp_room),
    .fifo_push_wanted(u_in.cmp_vox_valid_s2),
    .fifo_count      (u_in.cmp_fifo_count),
    .seq_evt_start   (seq_evt_start),
    .seq_evt_abort   (seq_evt_abort),
    .seq_evt_id      (seq_evt_id),
    .cpd_select      (cmp_cpd_select),
    .cpd_valid       (u_cpd.cpd_tbl_valid),
    .cpd_rd_busy     (u_cpd.cpd_tbl_rd_busy),
    .cpd_addr        ({u_cpd.cpd_tbl_addr[15], u_cpd.cpd_tbl_addr[14], u_cpd.cpd_tbl_addr[13],
                       u_cpd.cpd_tbl_addr[12], u_cpd.cpd_tbl_addr[11], u_cpd.cpd_tbl_addr[10],
                       u_cpd.cpd_tbl_addr[9], u_cpd.cpd_tbl_addr[8], u_cpd.cpd_tbl_addr[7],
                       u_cpd.cpd_tbl_addr[6], u_cpd.cpd_tbl_addr[5], u_cpd.cpd_tbl_addr[4],
                       u_cpd.cpd_tbl_addr[3], u_cpd.cpd_tbl_addr[2], u_cpd.cpd_tbl_addr[1],
                       u_cpd.cpd_tbl_addr[0]}),
    .cpd_open        (u_cpd.cpd_iss_open),
    .cpd_pair        (u_cpd.cpd_iss_pair),
    .cpd_first       (u_cpd.cpd_iss_first),
    .cpd_open_id     (u_cpd.cpd_iss_id),
    .cpd_open_block  (u_cpd.cpd_iss_rec),
    .cpd_free_low    (u_cpd.cpd_free_low),
    .cpd_ar_entry    (u_cpd.cpd_ar_entry),
    .cpd_rq_push     (u_cpd.cpd_rq_push),
    .cpd_rq_pop      (u_cpd.cpd_rq_pop),
    .cpd_rq_level    (u_cpd.cpd_rq_level),
    .cpd_r_entry     (u_cpd.cpd_r_entry),
    .cpd_evq_count   (u_cpd.cpd_evq_count),
    .cpd_take        (u_cpd.cpd_merge_take),
    .cpd_take_entry  (u_cpd.cpd_ord_head),
    .cpd_rec_area    (u_cpd.cpd_rec_area),
    .cpd_head_block  (cmp_in_head_block),
    .cpd_head_quarter(cmp_in_head_byte[7:6]),
    .cpd_push_rec    (u_cpd.cpd_mrg_rec_done),
    .cpd_push_out    (u_cpd.cpd_mrg_out_done),
    .m_axi_bresp     (m_axi_bresp),
    .m_axi_rresp     (m_axi_rresp),
    .cfg_mode        (cfg_mode),
    .cfg_op          (cfg_op),
    .cfg_passes      (cfg_passes)
);

// In-flight write table checker
// Kept in the unit's checker file, so that the file lists stay the same
/* verilator lint_off DECLFILENAME */
module gbf_cmp_axi_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         slot_close,
    input wire         slot_free,
    input wire         slot_header,
    input wire [  1:0] slot_fill,
    input wire [  1:0] aw_ptr,
    input wire [  1:0] w_ptr,
    input wire [  1:0] w_slot,
    input wire         aw_issue,
    input wire         aw_skip,
    input wire         w_kill_free,
    input wire         err,
    input wire [ 15:0] tbl_valid,
    input wire [383:0] tbl_addr,
    input wire         tbl_hit,
    input wire [  2:0] wait_aw,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [  3:0] m_axi_awid,
    input wire [ 23:0] aw_block,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire         m_axi_wlast,
    input wire         m_axi_bvalid,
    input wire [  3:0] m_axi_bid
);

  localparam [4:0] MAX_BURSTS = 5'd16;
  localparam [7:0] DRAIN_LIMIT = 8'd70;
  localparam [1:0] SLOT_EMPTY = 2'd0;
  localparam [1:0] SLOT_AW = 2'd1;
  localparam [1:0] SLOT_W = 2'd2;
  localparam [1:0] SLOT_KILLED = 2'd3;

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_taken = m_axi_bvalid && tbl_valid[m_axi_bid];

  // Two valid entries holding one block
  function automatic duplicate_block(input [15:0] valid, input [383:0] addr);
    integer i;
    integer j;
    begin
      duplicate_block = 1'b0;
      for (i = 0; i < 16; i = i + 1) begin
        for (j = i + 1; j < 16; j = j + 1) begin
          if (valid[i] && valid[j] && addr[24*i+:24] == addr[24*j+:24]) duplicate_block = 1'b1;
        end
      end
    end
  endfunction

  // Count bursts accepted and not answered, and keep each slot's chunk state
  reg [4:0] outstanding;
  reg [1:0] slot_state [0:3];
  reg [3:0] slot_header_q;
  reg [4:0] slot_beats [0:3];
  integer   slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 5'd0;
      slot_header_q <= 4'd0;
      for (slot = 0; slot < 4; slot = slot + 1) begin
        slot_state[slot] <= SLOT_EMPTY;
        slot_beats[slot] <= 5'd0;
      end
    end else begin
      outstanding <= outstanding + {4'd0, aw_fire} - {4'd0, b_taken};
      if (slot_close) begin
        slot_state[slot_fill] <= SLOT_AW;
        slot_header_q[slot_fill] <= slot_header;
        slot_beats[slot_fill] <= 5'd0;
      end
      if (aw_issue) slot_state[aw_ptr] <= SLOT_W;
      if (aw_skip) slot_state[aw_ptr] <= SLOT_KILLED;
      if (w_fire) slot_beats[w_slot] <= slot_beats[w_slot] + 5'd1;
      if (w_fire && m_axi_wlast) slot_state[w_slot] <= SLOT_EMPTY;
      if (w_kill_free) slot_state[w_ptr] <= SLOT_EMPTY;
    end
  end

  // At most 16 bursts outstanding, each presented with its own entry
  a_axi_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding + {4'd0, m_axi_awvalid} <= MAX_BURSTS)
  else $error("gbf_cmp_axi: %0d write bursts outstanding", outstanding);

  a_axi_aw_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> tbl_valid[m_axi_awid] && tbl_addr[24*m_axi_awid+:24] == aw_block)
  else $error("gbf_cmp_axi: AW with ID %0d outside its table entry", m_axi_awid);

  // No two writes of one chunk in flight
  a_axi_block_once :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_block(tbl_valid, tbl_addr))
  else $error("gbf_cmp_axi: two writes of one block in flight");

  // Every accepted chunk gets one AW and 16 W beats, or is killed after an error
  a_axi_close_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_close |-> slot_free && slot_state[slot_fill] == SLOT_EMPTY)
  else $error("gbf_cmp_axi: chunk closed into busy slot %0d", slot_fill);

  a_axi_aw_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_issue || aw_skip |-> slot_state[aw_ptr] == SLOT_AW)
  else $error("gbf_cmp_axi: slot %0d passed the AW stage twice", aw_ptr);

  a_axi_kill_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) aw_skip |-> err && !slot_header_q[aw_ptr])
  else $error("gbf_cmp_axi: chunk of slot %0d killed without an error", aw_ptr);

  a_axi_w_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> slot_state[w_slot] == SLOT_W && m_axi_wlast == (slot_beats[w_slot] == 5'd15))
  else $error("gbf_cmp_axi: W beat %0d of slot %0d", slot_beats[w_slot] + 5'd1, w_slot);

  a_axi_kill_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_kill_free |-> slot_state[w_ptr] == SLOT_KILLED)
  else $error("gbf_cmp_axi: slot %0d freed without its W beats", w_ptr);

  // Bursts outstanding at the error are answered within DRAIN_LIMIT clocks in
  // which the memory holds no handshake and owes no response, or answers one
  // of those bursts
  reg        past_err;
  reg [15:0] drain_left;
  reg [ 7:0] drain_clocks;
  reg [ 4:0] answers_owed;
  wire       slave_stall = (m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready) ||
      (answers_owed != 5'd0 && !(m_axi_bvalid && drain_left[m_axi_bid]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_err <= 1'b0;
      drain_left <= 16'd0;
      drain_clocks <= 8'd0;
      answers_owed <= 5'd0;
    end else begin
      past_err <= err;
      answers_owed <= answers_owed + {4'd0, w_fire && m_axi_wlast} - {4'd0, b_taken};
      if (err && !past_err) begin
        drain_left <= tbl_valid & ~(m_axi_bvalid ? 16'd1 << m_axi_bid : 16'd0);
        drain_clocks <= 8'd1;
      end else begin
        if (m_axi_bvalid) drain_left[m_axi_bid] <= 1'b0;
        if (drain_left != 16'd0 && !slave_stall && drain_clocks != 8'hFF) begin
          drain_clocks <= drain_clocks + 8'd1;
        end
      end
    end
  end

  a_axi_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_clocks >= DRAIN_LIMIT |-> drain_left == 16'd0)
  else $error("gbf_cmp_axi: bursts %h not answered %0d clocks after the error", drain_left,
               DRAIN_LIMIT);

  // Full table, and a chunk held back by a write of its block in flight
  cp_cmp_bursts_16 : cover property (@(posedge clk) disable iff (!rst_n) outstanding == MAX_BURSTS);

  cp_cmp_write_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
      tbl_hit && wait_aw != 3'd0 && !err && !m_axi_awvalid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_cmp_axi gbf_cmp_axi_chk u_cmp_axi_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_close   (cmp_slot_close),
    .slot_free    (cmp_slot_free),
    .slot_header  (cmp_slot_header),
    .slot_fill    (cmp_fill_ptr),
    .aw_ptr       (cmp_aw_ptr),
    .w_ptr        (cmp_w_ptr),
    .w_slot       (cmp_w_slot),
    .aw_issue     (cmp_aw_issue),
    .aw_skip      (cmp_aw_skip),
    .w_kill_free  (cmp_w_kill_free),
    .err          (cmp_err_any),
    .tbl_valid    (cmp_tbl_valid),
    .tbl_addr     ({cmp_tbl_addr[15], cmp_tbl_addr[14], cmp_tbl_addr[13], cmp_tbl_addr[12],
                    cmp_tbl_addr[11], cmp_tbl_addr[10], cmp_tbl_addr[9], cmp_tbl_addr[8],
                    cmp_tbl_addr[7], cmp_tbl_addr[6], cmp_tbl_addr[5], cmp_tbl_addr[4],
                    cmp_tbl_addr[3], cmp_tbl_addr[2], cmp_tbl_addr[1], cmp_tbl_addr[0]}),
    .tbl_hit      (cmp_tbl_hit),
    .wait_aw      (cmp_wait_aw),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .aw_block     (m_axi_awaddr[31:8]),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bid    (m_axi_bid)
);
