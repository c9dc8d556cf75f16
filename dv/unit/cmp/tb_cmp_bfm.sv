// Memory writer bus models

// The models keep their bookkeeping in variables updated at the clock edge
/* verilator lint_off BLKSEQ */

module tb_cmp_bfm (
    input  logic         clk,
    input  logic         rst_n,
    input  int           cycle,
    // Voxels and records
    output logic         env_vox_valid,
    output logic [  7:0] env_vox_data,
    output logic [  8:0] env_vox_nappe,
    output logic [  6:0] env_vox_line,
    output logic [  7:0] env_vox_evt_id,
    output logic         env_vox_last,
    input  logic         cmp_rec_valid,
    output logic         cmp_rec_ready,
    input  logic [ 43:0] cmp_rec_data,
    input  logic         cmp_axi_err,
    input  logic         cmp_vol_done,
    // AXI4 memory
    input  logic         m_axi_awvalid,
    output logic         m_axi_awready,
    input  logic [  3:0] m_axi_awid,
    input  logic [ 31:0] m_axi_awaddr,
    input  logic [  7:0] m_axi_awlen,
    input  logic [  2:0] m_axi_awsize,
    input  logic [  1:0] m_axi_awburst,
    input  logic [  3:0] m_axi_awcache,
    input  logic [  2:0] m_axi_awprot,
    input  logic         m_axi_wvalid,
    output logic         m_axi_wready,
    input  logic [127:0] m_axi_wdata,
    input  logic [ 15:0] m_axi_wstrb,
    input  logic         m_axi_wlast,
    output logic         m_axi_bvalid,
    input  logic         m_axi_bready,
    output logic [  3:0] m_axi_bid,
    output logic [  1:0] m_axi_bresp,
    input  logic         m_axi_arvalid,
    output logic         m_axi_arready,
    input  logic [  3:0] m_axi_arid,
    input  logic [ 31:0] m_axi_araddr,
    input  logic [  7:0] m_axi_arlen,
    input  logic [  2:0] m_axi_arsize,
    input  logic [  1:0] m_axi_arburst,
    output logic         m_axi_rvalid,
    input  logic         m_axi_rready,
    output logic [  3:0] m_axi_rid,
    output logic [127:0] m_axi_rdata,
    output logic [  1:0] m_axi_rresp,
    output logic         m_axi_rlast
);

  typedef struct {
    int due;
    bit [7:0] data;
    bit [8:0] nappe;
    bit [6:0] line;
    bit [7:0] id;
    bit last;
  } voxel_t;

  typedef struct {
    bit [3:0] id;
    bit [31:0] addr;
    int index;
  } aw_t;

  typedef struct {
    bit [3:0] id;
    bit [31:0] addr;
    bit [1:0] resp;
    int due;
    int index;
    bit [7:0] data[256];
  } job_t;

  typedef struct {
    bit [3:0] id;
    bit [31:0] addr;
    int index;
    int due;
    int beat;
  } rjob_t;

  // Settings, changed by the testbench between volumes
  string test_name;
  int aw_ready_pct;
  int w_ready_pct;
  int ar_ready_pct;
  int b_gap_pct;
  int b_lat_min;
  int b_lat_max;
  int r_lat_min;
  int r_lat_max;
  int r_beat_pct;
  int stall_pct;
  int stall_len;
  int aw_hold_until;
  int aw_hold_after_err;
  int w_hold_until;
  int w_hold_after_aw;
  int w_hold_len;
  int b_err_index;
  bit b_err_hold;
  bit [1:0] b_next_resp;
  bit [1:0] b_err_resp;
  int b_slow_index;
  int b_slow_latency;
  int r_err_index;
  int r_err_beat;
  bit [1:0] r_err_resp;
  int r_err_delay;
  int r_hold_index;
  bit check_shape;
  bit check_after_err;
  bit keep_bursts;

  // Memory and its queues
  bit [7:0] mem[bit [31:0]];
  aw_t aw_q[$];
  bit [7:0] w_data_q[$][256];
  bit [7:0] w_cur[256];
  int w_beat;
  job_t jobs[$];
  job_t bursts[$];
  rjob_t rjobs[$];
  job_t b_cur;
  bit b_busy;
  int r_cur;
  bit r_busy;
  int stall_left;
  int aw_hold_left;
  bit aw_waiting;

  // Requests seen valid and not taken at the last edge
  bit aw_pending;
  bit [3:0] aw_pending_id;
  bit [31:0] aw_pending_addr;
  bit w_pending;
  bit [127:0] w_pending_data;
  bit w_pending_last;
  bit ar_pending;
  bit [3:0] ar_pending_id;
  bit [31:0] ar_pending_addr;

  // Counts and the events the testbench looks at. Each testbench reads its own subset.
  /* verilator lint_off UNUSEDSIGNAL */
  int aw_count;
  int w_bursts;
  int ar_count;
  int b_count;
  int outstanding;
  int err_cycle;
  bit [31:0] err_addr;
  bit [1:0] err_resp;
  bit [31:0] hdr_addr;
  int hdr_aw_count;
  int hdr_b_cycle;
  int last_b_cycle;
  int r_hold_cycle;
  bit r_hold_seen;
  bit [31:0] written_blocks[$];
  bit [31:0] ar_blocks[$];
  bit [31:0] aw_after_err[$];
  /* verilator lint_on UNUSEDSIGNAL */

  // Voxel pipeline and record port
  voxel_t pipe_q[$];
  int axi_err_pulses;
  int rec_count;
  bit rec_hold;
  bit [43:0] rec_last;
  int rec_cycle;
  int done_count;
  int done_cycle;

  // Each clocked block draws from its own generator. $urandom is one stream shared by every
  // process, and the simulator runs the blocks of a clock edge in an order that changes with
  // the build (coverage), so the same seed would give another test.
  int unsigned axi_random;
  int unsigned vox_random;

  function automatic int unsigned xorshift(int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // Seed both generators from the test seed
  task automatic seed_random(int unsigned test_seed);
    axi_random = xorshift(test_seed ^ 32'h9e3779b9);
    vox_random = xorshift(axi_random ^ 32'h85ebca6b);
    if (axi_random == 0) axi_random = 1;
    if (vox_random == 0) vox_random = 1;
  endtask

  function automatic int random_in(int lo, int hi);
    axi_random = xorshift(axi_random);
    return lo + int'(axi_random % (hi - lo + 1));
  endfunction

  task automatic stop_test(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "FAIL %s: %s", test_name, reason);
  endtask

  // Neutral settings and cleared counts, set by the testbench before it changes any
  task automatic set_defaults();
    test_name = "cmp";
    aw_ready_pct = 100;
    rec_hold = 1'b0;
    w_ready_pct = 100;
    ar_ready_pct = 100;
    b_gap_pct = 0;
    b_lat_min = 1;
    b_lat_max = 1;
    r_lat_min = 1;
    r_lat_max = 1;
    r_beat_pct = 100;
    stall_pct = 0;
    stall_len = 0;
    aw_hold_until = 0;
    aw_hold_after_err = 0;
    w_hold_until = 0;
    w_hold_after_aw = -1;
    w_hold_len = 0;
    b_err_index = -1;
    b_err_hold = 0;
    b_next_resp = 2'b00;
    b_err_resp = 2'b10;
    b_slow_index = -1;
    b_slow_latency = 0;
    r_err_index = -1;
    r_err_beat = 0;
    r_err_resp = 2'b10;
    r_err_delay = 0;
    r_hold_index = -1;
    check_shape = 0;
    check_after_err = 0;
    keep_bursts = 0;
    aw_count = 0;
    w_bursts = 0;
    ar_count = 0;
    b_count = 0;
    err_cycle = -1;
    hdr_addr = 32'hffffffff;
    last_b_cycle = 0;
    r_hold_cycle = 0;
    r_hold_seen = 0;
    axi_err_pulses = 0;
    rec_count = 0;
    done_count = 0;
  endtask

  // Send a voxel into the pipeline, to leave it at cycle due
  task automatic push_voxel(int due, bit [7:0] data, bit [8:0] nappe, bit [6:0] line, bit [7:0] id,
                            bit last);
    voxel_t v;
    v.due = due;
    v.data = data;
    v.nappe = nappe;
    v.line = line;
    v.id = id;
    v.last = last;
    pipe_q.push_back(v);
  endtask

  // Forget the bookkeeping of the last volume
  task automatic new_volume(bit [31:0] header);
    hdr_addr = header;
    hdr_aw_count = 0;
    hdr_b_cycle = -1;
    err_cycle = -1;
    axi_err_pulses = 0;
    written_blocks.delete();
    ar_blocks.delete();
    aw_after_err.delete();
  endtask

  // Pair completed W bursts with their AW in order
  task automatic pair_bursts();
    while (aw_q.size() > 0 && w_data_q.size() > 0) begin
      job_t job;
      aw_t aw;
      aw = aw_q.pop_front();
      job.id = aw.id;
      job.addr = aw.addr;
      job.index = aw.index;
      job.resp = (aw.index == b_err_index) ? b_err_resp : (aw.index == b_err_index + 1) ? b_next_resp : 2'b00;
      job.due = cycle + ((aw.index == b_slow_index) ? b_slow_latency : random_in(b_lat_min, b_lat_max));
      job.data = w_data_q[0];
      w_data_q.delete(0);
      if (keep_bursts) bursts.push_back(job);
      jobs.push_back(job);
    end
  endtask

  // Pick a due B response, oldest first within an ID, any order across IDs
  function automatic int pick_job();
    int candidates[$];
    bit [15:0] seen;
    seen = 16'd0;
    foreach (jobs[i]) begin
      if (!seen[jobs[i].id]) begin
        seen[jobs[i].id] = 1'b1;
        if (jobs[i].due <= cycle && !(b_err_hold && jobs[i].index == b_err_index)) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[random_in(0, candidates.size() - 1)];
  endfunction

  // Pick a due read beat from the oldest read of each ID. A started read stays the oldest of its
  // ID, so reads of one ID complete in AR order without interleaving, while beats of different
  // IDs interleave at random.
  function automatic int pick_read();
    int candidates[$];
    bit [15:0] seen;
    seen = 16'd0;
    foreach (rjobs[i]) begin
      if (!seen[rjobs[i].id]) begin
        seen[rjobs[i].id] = 1'b1;
        if (rjobs[i].due <= cycle) begin
          if (!(rjobs[i].index == r_hold_index && rjobs[i].beat == 15 && cycle < r_hold_cycle)) begin
            candidates.push_back(i);
          end
        end
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[random_in(0, candidates.size() - 1)];
  endfunction

  // Memory is sampled at each beat; a byte never written reads as random data
  function automatic bit [127:0] read_beat(bit [31:0] addr);
    bit [127:0] d;
    for (int b = 0; b < 16; b++) d[b*8+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'(random_in(0, 255));
    return d;
  endfunction

  // Note the first error response of the volume
  task automatic note_error(bit [31:0] addr, bit [1:0] resp, string what);
    if (err_cycle < 0) begin
      err_cycle = cycle;
      err_addr  = addr;
      err_resp  = resp;
      $display("[%0d] error response on %s at %08x with %0d bursts outstanding", cycle, what, addr,
               outstanding);
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_bid <= 4'd0;
      m_axi_bresp <= 2'b00;
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_rid <= 4'd0;
      m_axi_rdata <= 128'd0;
      m_axi_rresp <= 2'b00;
      m_axi_rlast <= 1'b0;
      aw_q.delete();
      w_data_q.delete();
      jobs.delete();
      rjobs.delete();
      w_beat = 0;
      b_busy = 0;
      r_busy = 0;
      outstanding = 0;
      aw_waiting = 0;
      aw_pending = 0;
      w_pending = 0;
      ar_pending = 0;
      aw_hold_left = 0;
      stall_left = 0;
    end else begin
      // Check no new AW after an error response but the header. The AW issued in the clock of the
      // error is presented one clock later and is allowed.
      if (check_after_err && m_axi_awvalid && !aw_waiting && err_cycle >= 0 && cycle > err_cycle + 1 &&
          m_axi_awaddr != hdr_addr) begin
        stop_test($sformatf("AW to %08x presented after the error response", m_axi_awaddr));
      end
      aw_waiting = m_axi_awvalid && !m_axi_awready;

      // Check requests held and stable until taken
      if (aw_pending && !(m_axi_awvalid && m_axi_awid == aw_pending_id && m_axi_awaddr == aw_pending_addr)) begin
        stop_test($sformatf("AW to %08x withdrawn or changed before awready", aw_pending_addr));
      end
      if (w_pending && !(m_axi_wvalid && m_axi_wdata == w_pending_data && m_axi_wlast == w_pending_last)) begin
        stop_test($sformatf("W beat %0d withdrawn or changed before wready", w_beat));
      end
      if (ar_pending && !(m_axi_arvalid && m_axi_arid == ar_pending_id && m_axi_araddr == ar_pending_addr)) begin
        stop_test($sformatf("AR of %08x withdrawn or changed before arready", ar_pending_addr));
      end
      aw_pending = m_axi_awvalid && !m_axi_awready;
      aw_pending_id = m_axi_awid;
      aw_pending_addr = m_axi_awaddr;
      w_pending = m_axi_wvalid && !m_axi_wready;
      w_pending_data = m_axi_wdata;
      w_pending_last = m_axi_wlast;
      ar_pending = m_axi_arvalid && !m_axi_arready;
      ar_pending_id = m_axi_arid;
      ar_pending_addr = m_axi_araddr;

      // Check bursts cover one aligned block, which the memory assumes
      if (m_axi_awvalid && (m_axi_awlen != 8'd15 || m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01 ||
                            m_axi_awaddr[7:0] != 8'd0)) begin
        stop_test($sformatf("AW at %08x is not one INCR burst of 16 beats over a block", m_axi_awaddr));
      end
      if (m_axi_arvalid && (m_axi_arlen != 8'd15 || m_axi_arsize != 3'd4 || m_axi_arburst != 2'b01 ||
                            m_axi_araddr[7:0] != 8'd0)) begin
        stop_test($sformatf("AR at %08x is not one INCR burst of 16 beats over a block", m_axi_araddr));
      end

      // AW
      if (check_shape && m_axi_awvalid &&
          (m_axi_awlen != 8'd15 || m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01 ||
           m_axi_awcache != 4'b0011 || m_axi_awprot != 3'b000 || m_axi_awaddr[7:0] != 8'd0)) begin
        stop_test($sformatf("AW of the wrong shape at %08x", m_axi_awaddr));
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_t aw;
        aw.id = m_axi_awid;
        aw.addr = m_axi_awaddr;
        aw.index = aw_count;
        aw_count++;
        outstanding++;
        if (m_axi_awaddr == hdr_addr) begin
          hdr_aw_count++;
          if (outstanding != 1) begin
            stop_test($sformatf("header AW with %0d other bursts outstanding", outstanding - 1));
          end
        end else if (err_cycle >= 0) begin
          aw_after_err.push_back(m_axi_awaddr);
        end
        written_blocks.push_back(m_axi_awaddr);
        if (aw.index == b_err_index) aw_hold_left = aw_hold_after_err;
        if (aw.index == w_hold_after_aw) w_hold_until = cycle + w_hold_len;
        aw_q.push_back(aw);
      end

      // W
      if (m_axi_wvalid && m_axi_wready) begin
        for (int b = 0; b < 16; b++) w_cur[w_beat*16+b] = m_axi_wdata[b*8+:8];
        if (check_shape && m_axi_wstrb != 16'hffff) stop_test($sformatf("write strobes %04x", m_axi_wstrb));
        if (m_axi_wlast != (w_beat == 15)) stop_test($sformatf("wlast %0d on beat %0d", m_axi_wlast, w_beat));
        if (w_beat == 15) begin
          w_data_q.push_back(w_cur);
          w_bursts++;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      pair_bursts();

      // B, committed to memory at the handshake
      if (b_busy && m_axi_bready) begin
        b_busy = 0;
        b_count++;
        outstanding--;
        last_b_cycle = cycle;
        if (b_cur.resp == 2'b00) begin
          for (int i = 0; i < 256; i++) mem[b_cur.addr+i] = b_cur.data[i];
        end else begin
          note_error(b_cur.addr, b_cur.resp, $sformatf("B of burst %0d", b_cur.index));
        end
        if (b_cur.addr == hdr_addr) hdr_b_cycle = cycle;
      end
      if (!b_busy && random_in(1, 100) > b_gap_pct) begin
        int k;
        k = pick_job();
        if (k >= 0) begin
          b_cur  = jobs[k];
          b_busy = 1;
          jobs.delete(k);
        end
      end
      m_axi_bvalid <= b_busy;
      m_axi_bid <= b_cur.id;
      m_axi_bresp <= b_cur.resp;

      // AR
      if (m_axi_arvalid && m_axi_arready) begin
        rjob_t r;
        r.id = m_axi_arid;
        r.addr = m_axi_araddr;
        r.index = ar_count;
        r.due = cycle + ((ar_count == r_err_index && r_err_delay > 0) ? r_err_delay :
                         random_in(r_lat_min, r_lat_max));
        r.beat = 0;
        ar_count++;
        ar_blocks.push_back(m_axi_araddr);
        rjobs.push_back(r);
      end

      // R, one beat at a time, interleaved across IDs
      if (r_busy && m_axi_rready) begin
        r_busy = 0;
        if (rjobs[r_cur].index == r_hold_index && rjobs[r_cur].beat == 14) begin
          r_hold_cycle = cycle + 20;
          r_hold_seen  = 1;
        end
        if (m_axi_rresp != 2'b00) begin
          note_error(rjobs[r_cur].addr, m_axi_rresp, $sformatf("R beat %0d of read %0d", rjobs[r_cur].beat,
                                                  rjobs[r_cur].index));
        end
        if (rjobs[r_cur].index == r_hold_index && rjobs[r_cur].beat == 15) begin
          $display("[%0d] rlast of read %0d taken", cycle, r_hold_index);
        end
        rjobs[r_cur].beat++;
        if (rjobs[r_cur].beat == 16) rjobs.delete(r_cur);
      end
      if (!r_busy && random_in(1, 100) <= r_beat_pct) begin
        int k;
        k = pick_read();
        if (k >= 0) begin
          r_cur = k;
          r_busy = 1;
          m_axi_rid <= rjobs[k].id;
          m_axi_rdata <= read_beat(rjobs[k].addr + 32'(rjobs[k].beat * 16));
          m_axi_rresp <= (rjobs[k].index == r_err_index && rjobs[k].beat == r_err_beat) ? r_err_resp : 2'b00;
          m_axi_rlast <= rjobs[k].beat == 15;
        end
      end
      m_axi_rvalid <= r_busy;

      // Ready signals, with long stalls of AW and W when asked
      if (stall_left > 0) begin
        stall_left--;
      end else if (stall_pct > 0 && random_in(1, 1000) <= stall_pct) begin
        stall_left = stall_len;
      end
      if (aw_hold_left > 0) aw_hold_left--;
      m_axi_awready <= (stall_left == 0) && (aw_hold_left == 0) && (cycle >= aw_hold_until) &&
          (random_in(1, 100) <= aw_ready_pct);
      m_axi_wready <= (stall_left == 0) && (cycle >= w_hold_until) && (random_in(1, 100) <= w_ready_pct);
      m_axi_arready <= random_in(1, 100) <= ar_ready_pct;
    end
  end

  // Voxels leave the pipeline when due, and records are taken three clocks in four
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_vox_valid <= 1'b0;
      env_vox_data <= 8'd0;
      env_vox_nappe <= 9'd0;
      env_vox_line <= 7'd0;
      env_vox_evt_id <= 8'd0;
      env_vox_last <= 1'b0;
      cmp_rec_ready <= 1'b0;
    end else begin
      env_vox_valid <= 1'b0;
      if (pipe_q.size() > 0 && pipe_q[0].due <= cycle) begin
        voxel_t v;
        v = pipe_q.pop_front();
        env_vox_valid <= 1'b1;
        env_vox_data <= v.data;
        env_vox_nappe <= v.nappe;
        env_vox_line <= v.line;
        env_vox_evt_id <= v.id;
        env_vox_last <= v.last;
      end
      vox_random = xorshift(vox_random);
      cmp_rec_ready <= !rec_hold && vox_random[1:0] != 2'd0;
      if (cmp_rec_valid && cmp_rec_ready) begin
        rec_count++;
        rec_last  = cmp_rec_data;
        rec_cycle = cycle;
      end
      if (cmp_axi_err) axi_err_pulses++;
      if (cmp_vol_done) begin
        done_count++;
        done_cycle = cycle;
      end
    end
  end

endmodule
