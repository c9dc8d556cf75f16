// In-flight write table harness
`include "gbf_build.vh"

module gbf_cmp_axi_formal (
    input wire        clk,
    input wire        rst_n,
    input wire [23:0] cmp_vol_block,
    input wire        cmp_vol_clear,
    input wire        cmp_slot_close,
    input wire        cmp_slot_header,
    input wire [15:0] cmp_slot_block,
    input wire [15:0] cmp_slot_mask,
    input wire        cmp_err_ext,
    input wire        cmp_rec_ready,
    input wire        awready_free,
    input wire        wready_free,
    input wire        bvalid_free,
    input wire [ 3:0] bid_free,
    input wire [ 1:0] bresp_free,
    input wire        pick,
    input wire [ 3:0] pair_first,
    input wire [ 3:0] pair_second
);

  localparam [4:0] MAX_BURSTS = 5'd16;
  localparam [7:0] DRAIN_LIMIT = 8'd70;

  wire        m_axi_awvalid;
  wire        m_axi_awready;
  wire [ 3:0] m_axi_awid;
  wire [31:0] m_axi_awaddr;
  wire        m_axi_wvalid;
  wire        m_axi_wready;
  wire        m_axi_wlast;
  wire        m_axi_bvalid;
  wire [ 3:0] m_axi_bid;
  wire [ 1:0] m_axi_bresp;
  wire        cmp_slot_free;
  wire [ 1:0] cmp_slot_fill;
  wire        cmp_err;
  wire        cmp_axi_idle;

  // Unit under proof, slot RAM never written
  gbf_cmp_axi u_axi (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmp_vol_block  (cmp_vol_block),
      .cmp_vol_clear  (cmp_vol_clear),
      .cmp_slot_free  (cmp_slot_free),
      .cmp_slot_fill  (cmp_slot_fill),
      .cmp_slot_close (cmp_slot_close),
      .cmp_slot_header(cmp_slot_header),
      .cmp_slot_block (cmp_slot_block),
      .cmp_slot_id    (8'd0),
      .cmp_slot_mask  (cmp_slot_mask),
      .cmp_buf_wr_en  (1'b0),
      .cmp_buf_wr_addr(6'd0),
      .cmp_buf_wr_data(128'd0),
      .cmp_err_ext    (cmp_err_ext),
      .cmp_err        (cmp_err),
      .cmp_err_pulse  (),
      .cmp_axi_idle   (cmp_axi_idle),
      .cmp_hdr_done   (),
      .cmp_rec_valid  (),
      .cmp_rec_ready  (cmp_rec_ready),
      .cmp_rec_data   (),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp)
  );

  // Reset in the first clock only
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    assume (rst_n == started);
  end

  // Chunks close only into a free slot, and all of them lie in a few blocks
  always @(*) begin
    if (cmp_slot_close) assume (cmp_slot_free);
    assume (cmp_vol_block < 24'd4);
    assume (cmp_slot_block < 16'd4);
  end

  // Bursts accepted and not yet answered
  wire        aw_fire = m_axi_awvalid && m_axi_awready;
  wire        w_fire = m_axi_wvalid && m_axi_wready;
  reg  [15:0] accepted;
  reg  [ 4:0] outstanding;

  always @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 16'd0;
      outstanding <= 5'd0;
    end else begin
      if (m_axi_bvalid) accepted[m_axi_bid] <= 1'b0;
      if (aw_fire) accepted[m_axi_awid] <= 1'b1;
      outstanding <= outstanding + {4'd0, aw_fire} - {4'd0, m_axi_bvalid};
    end
  end

`ifdef CMP_DRAIN
  // In-order slave: AW and W always ready, B in burst order, at most one
  // stall clock before each response
  reg  [3:0] order_id   [0:15];
  reg  [4:0] order_wr;
  reg  [4:0] order_w;
  reg  [4:0] order_b;
  reg        b_stalled;
  wire       b_ready_id = order_b != order_w;
  wire       b_go = b_ready_id && (b_stalled || !bvalid_free);

  assign m_axi_awready = 1'b1;
  assign m_axi_wready  = 1'b1;
  assign m_axi_bvalid  = b_go;
  assign m_axi_bid     = order_id[order_b[3:0]];
  assign m_axi_bresp   = bresp_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      order_wr  <= 5'd0;
      order_w   <= 5'd0;
      order_b   <= 5'd0;
      b_stalled <= 1'b0;
    end else begin
      if (aw_fire) begin
        order_id[order_wr[3:0]] <= m_axi_awid;
        order_wr <= order_wr + 5'd1;
      end
      if (w_fire && m_axi_wlast) order_w <= order_w + 5'd1;
      if (b_go) order_b <= order_b + 5'd1;
      b_stalled <= b_ready_id && !b_go;
    end
  end

  // The slave answers only bursts whose AW it has taken, and only after
  // their last W beat
  always @(*) begin
    if (rst_n) begin
      assert (order_w - order_b <= 5'd16 && order_wr - order_b <= 5'd16);
      assert (order_wr - order_w <= 5'd4);
      if (b_stalled) assert (b_ready_id);
    end
  end

  // Count the bursts of the W stage, which are the slots between the W and
  // the AW pointers that were not killed
  integer   slot_index;
  reg [2:0] w_region;
  reg [2:0] w_region_live;

  always @(*) begin
    w_region = 3'd0;
    w_region_live = 3'd0;
    for (slot_index = 0; slot_index < 4; slot_index = slot_index + 1) begin
      if (slot_index[2:0] < u_axi.cmp_wait_w) begin
        w_region = w_region + 3'd1;
        if (!u_axi.cmp_slot_kill[u_axi.cmp_w_ptr+slot_index[1:0]]) w_region_live = w_region_live + 3'd1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (u_axi.cmp_used <= 3'd4 && u_axi.cmp_wait_aw <= u_axi.cmp_used);
      assert (u_axi.cmp_fill_ptr == u_axi.cmp_w_ptr + u_axi.cmp_used[1:0]);
      assert (u_axi.cmp_fill_ptr == u_axi.cmp_aw_ptr + u_axi.cmp_wait_aw[1:0]);
      assert ({2'd0, w_region_live} == order_wr - order_w + {4'd0, m_axi_awvalid});
      for (slot_index = 0; slot_index < 4; slot_index = slot_index + 1) begin
        if (slot_index[2:0] < u_axi.cmp_wait_w && u_axi.cmp_slot_kill[u_axi.cmp_w_ptr+slot_index[1:0]])
          assert (u_axi.cmp_err_r);
        if (slot_index[2:0] < u_axi.cmp_wait_aw)
          assert (!u_axi.cmp_slot_kill[u_axi.cmp_aw_ptr+slot_index[1:0]]);
      end
      if (u_axi.cmp_w_valid) begin
        assert (u_axi.cmp_w_slot == u_axi.cmp_w_ptr && u_axi.cmp_wait_w != 3'd0);
        assert (!u_axi.cmp_slot_kill[u_axi.cmp_w_slot]);
      end
    end
  end

  // The volume ends only once every write has its response, as gbf_cmp
  // sends the header. From the clock the error flag rises, the bursts
  // accepted up to then are
  // answered within DRAIN_LIMIT clocks. Each clock takes at least one off a
  // bound of the time left: 17 clocks for each burst still in the W stage
  // less the beats already sent, plus 2, and 2 clocks for each burst still
  // to be answered.
  reg        past_err;
  reg        draining;
  reg  [4:0] drain_last;
  reg  [7:0] drain_clocks;
  wire [4:0] drain_b = drain_last - order_b;
  wire [4:0] written_ahead = order_w - order_b;
  wire [4:0] drain_w = (drain_b > written_ahead) ? drain_b - written_ahead : 5'd0;
  wire [4:0] drain_sent = (drain_w != 5'd0 && u_axi.cmp_w_valid) ? {1'b0, u_axi.cmp_w_beat} + 5'd1 : 5'd0;
  wire [8:0] drain_w_time = (drain_w == 5'd0) ? 9'd0 :
      9'd17 * {4'd0, drain_w} - {4'd0, drain_sent} + 9'd2;
  wire [8:0] drain_b_time = {3'd0, drain_b, 1'b0} - {8'd0, b_stalled};
  wire [8:0] drain_time = (drain_w_time > drain_b_time) ? drain_w_time : drain_b_time;
  integer    ahead;

  always @(posedge clk) begin
    if (!rst_n) begin
      past_err <= 1'b0;
      draining <= 1'b0;
      drain_last <= 5'd0;
      drain_clocks <= 8'd0;
    end else begin
      past_err <= cmp_err;
      if (cmp_err && !past_err) begin
        draining <= 1'b1;
        drain_last <= order_wr + {4'd0, m_axi_awvalid};
        drain_clocks <= 8'd1;
      end else if (draining && drain_b == 5'd0) begin
        draining <= 1'b0;
      end else if (draining && drain_clocks != 8'hFF) begin
        drain_clocks <= drain_clocks + 8'd1;
      end
    end
  end

  always @(*) begin
    if (cmp_vol_clear) assume (cmp_axi_idle);
    if (rst_n && draining && drain_b != 5'd0) begin
      assert (drain_b <= order_wr - order_b && drain_w <= order_wr - order_w + {4'd0, m_axi_awvalid});
      assert (drain_b >= drain_w);
      assert ({1'b0, drain_clocks} + drain_time <= {1'b0, DRAIN_LIMIT});
      for (ahead = 0; ahead < 4; ahead = ahead + 1) begin
        if (ahead < drain_w) assert (!u_axi.cmp_slot_kill[u_axi.cmp_w_ptr+ahead[1:0]]);
      end
    end
    if (rst_n && draining && drain_clocks >= DRAIN_LIMIT) assert (drain_b == 5'd0);
  end
`else
  // Any slave: handshakes free, each B for one accepted burst
  assign m_axi_awready = awready_free;
  assign m_axi_wready  = wready_free;
  assign m_axi_bvalid  = bvalid_free;
  assign m_axi_bid     = bid_free;
  assign m_axi_bresp   = bresp_free;

  always @(*) begin
    if (m_axi_bvalid) assume (accepted[m_axi_bid]);
  end
`endif

  integer i;
  reg [4:0] count;

`ifdef CMP_TABLE
  // Count the accepted IDs in a balanced tree. With a chain of 16 adds the
  // induction took about three times the CPU time.
  wire [1:0] count_pair[0:7];
  wire [2:0] count_quad[0:3];
  genvar id_group;

  for (id_group = 0; id_group < 8; id_group = id_group + 1) begin : g_count_pair
    assign count_pair[id_group] = {1'b0, accepted[2*id_group]} + {1'b0, accepted[2*id_group+1]};
  end

  for (id_group = 0; id_group < 4; id_group = id_group + 1) begin : g_count_quad
    assign count_quad[id_group] = {1'b0, count_pair[2*id_group]} + {1'b0, count_pair[2*id_group+1]};
  end

  always @(*) begin
    count = ({2'd0, count_quad[0]} + {2'd0, count_quad[1]}) +
        ({2'd0, count_quad[2]} + {2'd0, count_quad[3]});
  end

  // At most 16 bursts outstanding, each holding its own table entry
  always @(*) begin
    if (rst_n) begin
      assert (outstanding <= MAX_BURSTS);
      assert (outstanding == count);
      for (i = 0; i < 16; i = i + 1) begin
        if (accepted[i]) assert (u_axi.cmp_tbl_valid[i]);
      end
      if (m_axi_awvalid) assert (u_axi.cmp_tbl_valid[m_axi_awid] && !accepted[m_axi_awid]);
    end
  end

  // No two writes of one chunk in flight, for any fixed pair of entries
  reg [3:0] past_first;
  reg [3:0] past_second;

  always @(posedge clk) begin
    past_first  <= pair_first;
    past_second <= pair_second;
  end

  always @(*) begin
    assume (pair_first != pair_second);
    if (started) assume (pair_first == past_first && pair_second == past_second);
    if (rst_n) begin
      assert (!(u_axi.cmp_tbl_valid[pair_first] && u_axi.cmp_tbl_valid[pair_second] &&
                u_axi.cmp_tbl_addr[pair_first] == u_axi.cmp_tbl_addr[pair_second]));
      if (m_axi_awvalid) assert (u_axi.cmp_tbl_addr[m_axi_awid] == m_axi_awaddr[31:8]);
    end
  end

  // Keep every slot and entry in the eight blocks of the input rules, which
  // lets the induction drop the upper address bits
  always @(*) begin
    if (rst_n) begin
      for (i = 0; i < 4; i = i + 1) assert (u_axi.cmp_slot_addr[i] < 24'd8);
      for (i = 0; i < 16; i = i + 1) assert (u_axi.cmp_tbl_addr[i] < 24'd8);
    end
  end

`endif

`ifdef CMP_CHUNK
  // Follow one accepted chunk from its close to its last W beat or its kill
  localparam [1:0] TRACK_IDLE = 2'd0;
  localparam [1:0] TRACK_AW = 2'd1;
  localparam [1:0] TRACK_W = 2'd2;
  localparam [1:0] TRACK_KILLED = 2'd3;

  reg  [ 1:0] track;
  reg  [ 1:0] track_slot;
  reg  [23:0] track_block;
  reg         track_header;
  reg  [ 4:0] track_beats;
  reg         track_presented;
  wire [23:0] close_block = cmp_slot_header ? cmp_vol_block :
      cmp_vol_block + 24'd1 + {8'd0, cmp_slot_block};
  wire        at_aw = u_axi.cmp_aw_ptr == track_slot;
  wire        at_w = u_axi.cmp_w_ptr == track_slot;
  wire        beat = w_fire && u_axi.cmp_w_slot == track_slot;
  wire        aw_new = track == TRACK_W && m_axi_awvalid && !track_presented;
  reg         past_any_err;

  always @(posedge clk) past_any_err <= rst_n && (cmp_err || cmp_err_ext);

  always @(posedge clk) begin
    if (!rst_n) begin
      track <= TRACK_IDLE;
      track_slot <= 2'd0;
      track_block <= 24'd0;
      track_header <= 1'b0;
      track_beats <= 5'd0;
      track_presented <= 1'b0;
    end else begin
      case (track)
        TRACK_IDLE:
        if (cmp_slot_close && pick) begin
          track <= TRACK_AW;
          track_slot <= cmp_slot_fill;
          track_block <= close_block;
          track_header <= cmp_slot_header;
          track_beats <= 5'd0;
          track_presented <= 1'b0;
        end
        TRACK_AW: begin
          if (at_aw && u_axi.cmp_aw_issue) track <= TRACK_W;
          if (at_aw && u_axi.cmp_aw_skip) track <= TRACK_KILLED;
        end
        TRACK_W: begin
          if (aw_new) track_presented <= 1'b1;
          if (beat) track_beats <= track_beats + 5'd1;
          if (beat && m_axi_wlast) begin
            track <= TRACK_IDLE;
            track_beats <= 5'd0;
            track_presented <= 1'b0;
          end
        end
        default: if (at_w && u_axi.cmp_w_kill_free) track <= TRACK_IDLE;
      endcase
    end
  end

  always @(*) begin
    if (rst_n && track != TRACK_IDLE) begin
      // The slot is not refilled while its chunk waits
      assert (!(cmp_slot_close && cmp_slot_fill == track_slot));

      // One AW for the chunk, with its own block, or a kill after an error
      if (track != TRACK_AW) assert (!(at_aw && (u_axi.cmp_aw_issue || u_axi.cmp_aw_skip)));
      if (track == TRACK_AW && at_aw && u_axi.cmp_aw_skip) assert ((u_axi.cmp_err_r || cmp_err_ext) && !track_header);
      if (aw_new) assert (m_axi_awaddr[31:8] == track_block);

      // No AW but the header's after an error of either engine
      if (aw_new && !track_header) assert (!past_any_err);

      // Sixteen W beats after the AW, WLAST on the last, none for a killed chunk
      if (track != TRACK_W) assert (!beat);
      if (beat) assert (m_axi_wlast == (track_beats == 5'd15));
      if (beat) assert (track_presented || aw_new);
      if (track == TRACK_W) assert (!(at_w && u_axi.cmp_w_kill_free));
    end
  end

  // Where the chunk is held, as the induction needs it
  wire [1:0] from_aw = track_slot - u_axi.cmp_aw_ptr;
  wire [1:0] from_w = track_slot - u_axi.cmp_w_ptr;

  always @(*) begin
    if (rst_n) begin
      assert (u_axi.cmp_used <= 3'd4 && u_axi.cmp_wait_aw <= u_axi.cmp_used);
      assert (u_axi.cmp_fill_ptr == u_axi.cmp_w_ptr + u_axi.cmp_used[1:0]);
      assert (u_axi.cmp_fill_ptr == u_axi.cmp_aw_ptr + u_axi.cmp_wait_aw[1:0]);
      if (u_axi.cmp_w_valid) begin
        assert (u_axi.cmp_w_slot == u_axi.cmp_w_ptr && u_axi.cmp_wait_w != 3'd0);
        assert (!u_axi.cmp_slot_kill[u_axi.cmp_w_slot]);
      end
      if (track == TRACK_AW) begin
        assert ({1'b0, from_aw} < u_axi.cmp_wait_aw);
        assert (u_axi.cmp_slot_addr[track_slot] == track_block);
        assert (u_axi.cmp_slot_hdr[track_slot] == track_header && !u_axi.cmp_slot_kill[track_slot]);
        assert (track_beats == 5'd0 && !track_presented);
      end
      if (track == TRACK_W || track == TRACK_KILLED) begin
        assert ({1'b0, from_w} < u_axi.cmp_wait_w);
        assert (u_axi.cmp_slot_kill[track_slot] == (track == TRACK_KILLED));
      end
      if (track == TRACK_W && !track_presented) begin
        assert (m_axi_awvalid && m_axi_awaddr[31:8] == track_block && track_beats == 5'd0);
      end
      if (track == TRACK_W && u_axi.cmp_w_valid && u_axi.cmp_w_slot == track_slot) begin
        assert ({1'b0, u_axi.cmp_w_beat} == track_beats);
      end
      if (track == TRACK_W && track_beats != 5'd0) begin
        assert (u_axi.cmp_w_valid && u_axi.cmp_w_slot == track_slot);
      end
      if (track == TRACK_KILLED) assert (track_beats == 5'd0 && !track_presented);
      if (track == TRACK_IDLE) assert (track_beats == 5'd0 && !track_presented);
    end
  end
`endif

  // Reach a burst in flight from every slot, a table hit and a killed chunk
  always @(*) begin
    if (rst_n) begin
      cover (outstanding == 5'd4);
      cover (u_axi.cmp_tbl_hit && u_axi.cmp_wait_aw != 3'd0 && !u_axi.cmp_aw_valid);
`ifdef CMP_CHUNK
      cover (track == TRACK_KILLED && at_w && u_axi.cmp_w_kill_free);
`endif
    end
  end

endmodule
