// Memory writer unit testbench

// The bus models keep their bookkeeping in variables updated at the clock edge
/* verilator lint_off BLKSEQ */

module tb_cmp;

  localparam int PIPE = 24;
  localparam int MARGIN = 64;
  localparam int WATCHDOG = 3_000_000;
  localparam int VOL_TIMEOUT = 400_000;
  localparam int REC_LIMIT = 64;
  localparam bit [31:0] MAGIC = 32'h47424656;

  // Design ports
  logic clk;
  logic rst_n;
  logic [1:0] cfg_mode;
  logic [1:0] cfg_op;
  logic [4:0] cfg_passes;
  logic [8:0] cfg_events;
  logic [7:0] cfg_lines;
  logic [9:0] cfg_nappes;
  logic [31:0] cfg_vol_base;
  logic [31:0] cfg_vol_stride;
  logic [2:0] cfg_vol_ring;
  logic seq_vol_start;
  logic [15:0] seq_vol_number;
  logic seq_vol_end;
  logic seq_vol_aborted;
  logic [255:0] seq_group_valid;
  logic seq_evt_start;
  logic seq_evt_abort;
  logic [7:0] seq_evt_id;
  logic [7:0] seq_evt_brick;
  logic [4:0] seq_evt_pass;
  logic env_vox_valid;
  logic [7:0] env_vox_data;
  logic [8:0] env_vox_nappe;
  logic [6:0] env_vox_line;
  logic [7:0] env_vox_evt_id;
  logic env_vox_last;
  logic [10:0] cmp_room;
  logic cmp_axi_err;
  logic cmp_vol_done;
  logic cmp_rec_valid;
  logic cmp_rec_ready;
  logic [43:0] cmp_rec_data;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  // Single-pass volumes issue no reads, so only arvalid is looked at
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic m_axi_rvalid;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic cmp_fin_valid;
  logic [7:0] cmp_fin_group;
  logic [8:0] cmp_fin_nappe;
  logic [6:0] cmp_fin_line;
  logic [7:0] cmp_fin_voxel;

  gbf_cmp u_cmp (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_mode       (cfg_mode),
      .cfg_op         (cfg_op),
      .cfg_passes     (cfg_passes),
      .cfg_events     (cfg_events),
      .cfg_lines      (cfg_lines),
      .cfg_nappes     (cfg_nappes),
      .cfg_vol_base   (cfg_vol_base),
      .cfg_vol_stride (cfg_vol_stride),
      .cfg_vol_ring   (cfg_vol_ring),
      .seq_vol_start  (seq_vol_start),
      .seq_vol_number (seq_vol_number),
      .seq_vol_end    (seq_vol_end),
      .seq_vol_aborted(seq_vol_aborted),
      .seq_group_valid(seq_group_valid),
      .seq_evt_start  (seq_evt_start),
      .seq_evt_abort  (seq_evt_abort),
      .seq_evt_id     (seq_evt_id),
      .seq_evt_brick  (seq_evt_brick),
      .seq_evt_pass   (seq_evt_pass),
      .env_vox_valid  (env_vox_valid),
      .env_vox_data   (env_vox_data),
      .env_vox_nappe  (env_vox_nappe),
      .env_vox_line   (env_vox_line),
      .env_vox_evt_id (env_vox_evt_id),
      .env_vox_last   (env_vox_last),
      .cmp_room       (cmp_room),
      .cmp_axi_err    (cmp_axi_err),
      .cmp_vol_done   (cmp_vol_done),
      .cmp_rec_valid  (cmp_rec_valid),
      .cmp_rec_ready  (cmp_rec_ready),
      .cmp_rec_data   (cmp_rec_data),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .cmp_fin_valid  (cmp_fin_valid),
      .cmp_fin_group  (cmp_fin_group),
      .cmp_fin_nappe  (cmp_fin_nappe),
      .cmp_fin_line   (cmp_fin_line),
      .cmp_fin_voxel  (cmp_fin_voxel)
  );

  tb_cmp_bfm u_bfm (
      .clk           (clk),
      .rst_n         (rst_n),
      .cycle         (cycle),
      .env_vox_valid (env_vox_valid),
      .env_vox_data  (env_vox_data),
      .env_vox_nappe (env_vox_nappe),
      .env_vox_line  (env_vox_line),
      .env_vox_evt_id(env_vox_evt_id),
      .env_vox_last  (env_vox_last),
      .cmp_rec_valid (cmp_rec_valid),
      .cmp_rec_ready (cmp_rec_ready),
      .cmp_rec_data  (cmp_rec_data),
      .cmp_axi_err   (cmp_axi_err),
      .cmp_vol_done  (cmp_vol_done),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast)
  );

  // Test controls
  string scenario;
  string test_name;
  int unsigned seed;
  int cycle;
  bit failed;

  // Final voxel tap: the last value seen at each voxel of each brick
  bit [7:0] tap_img[int][int];
  int tap_count;
  int tap_late;
  int tap_err_cycle;

  // Stimulus state
  int vox_rate;
  bit [7:0] next_id;

  // Expected contents of the volume being run, and every attempt's voxels so far
  bit [7:0] exp_brick[int][$];
  bit [7:0] evt_of_brick[int];
  bit [7:0] att_values[int][$];
  int att_brick[int];
  int att_count;
  bit [31:0] vol_base;
  int room_min;
  int gate_stalls;

  // Nothing of its own to print on a failure
  task automatic show_state();
  endtask

  `include "tb_cmp_common.svh"

  // ---------------------------------------------------------------------------
  // AXI4 write checks
  // ---------------------------------------------------------------------------

  // A chunk goes out whole: every byte from one attempt that had issued all of it
  task automatic check_chunk(bit [31:0] addr, bit [7:0] data[256]);
    int offset;
    int brick;
    int block;
    int total;
    bit match;
    if (addr == u_bfm.hdr_addr) return;
    offset = int'(addr - vol_base) - 256;
    if (offset < 0) begin
      fail($sformatf("write to %08x below the output area", addr));
      return;
    end
    brick = offset / brick_bytes();
    block = (offset % brick_bytes()) / 256;
    total = int'(cfg_lines) * int'(cfg_nappes);
    match = 0;
    foreach (att_brick[a]) begin
      if (att_brick[a] == brick && !match) begin
        bit same;
        same = 1;
        for (int j = 0; j < 256; j++) begin
          int i;
          i = block * 256 + j;
          if (i < total) begin
            if (i >= att_values[a].size() || att_values[a][i] != data[j]) same = 0;
          end else if (data[j] != 8'd0) begin
            same = 0;
          end
        end
        match = same;
      end
    end
    if (!match) fail($sformatf("chunk at %08x (brick %0d block %0d) is partial or not from one attempt",
                               addr, brick, block));
  endtask

  // Check every write burst as the memory model pairs it with its AW
  task automatic check_bursts();
    while (u_bfm.bursts.size() > 0) begin
      check_chunk(u_bfm.bursts[0].addr, u_bfm.bursts[0].data);
      u_bfm.bursts.delete(0);
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_bursts();
    end else begin
      check_bursts();
      if (m_axi_arvalid) fail("read issued in a single-pass volume");
    end
  end

  // ---------------------------------------------------------------------------
  // Final voxel tap
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_err_cycle = -1;
    end else begin
      if (cmp_fin_valid) begin
        int index;
        index = int'(cmp_fin_nappe) * int'(cfg_lines) + int'(cmp_fin_line);
        if (int'(cmp_fin_line) >= int'(cfg_lines) || int'(cmp_fin_nappe) >= int'(cfg_nappes)) begin
          fail($sformatf("tap voxel at nappe %0d line %0d is outside the brick", cmp_fin_nappe, cmp_fin_line));
        end
        // A single-pass voxel comes from an attempt at that brick
        begin
          bit known;
          known = 0;
          foreach (att_brick[a]) begin
            if (att_brick[a] == int'(cmp_fin_group) && index < att_values[a].size() &&
                att_values[a][index] == cmp_fin_voxel) known = 1;
          end
          if (!known) fail($sformatf("tap voxel %02x at brick %0d voxel %0d was never sent", cmp_fin_voxel,
                                     cmp_fin_group, index));
        end
        tap_img[int'(cmp_fin_group)][index] = cmp_fin_voxel;
        tap_count++;
        if (tap_err_cycle >= 0 && cycle > tap_err_cycle + 2) tap_late++;
      end
      if (cmp_axi_err && tap_err_cycle < 0) tap_err_cycle = cycle;
    end
  end

  // Compare the tap image of every brick with the bytes expected in memory
  task automatic check_tap(int brick, int index, bit [7:0] want, inout int errors);
    if (!tap_img.exists(brick) || !tap_img[brick].exists(index) || tap_img[brick][index] !== want) begin
      if (errors < 8) begin
        $display("tap brick %0d voxel %0d: got %02x expected %02x", brick, index,
                 (tap_img.exists(brick) && tap_img[brick].exists(index)) ? tap_img[brick][index] : 8'hxx,
                 want);
      end
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequencer model
  // ---------------------------------------------------------------------------

  task automatic clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int brick_bytes();
    int b;
    b = int'(cfg_lines) * int'(cfg_nappes);
    return (b + 255) / 256 * 256;
  endfunction

  function automatic bit [31:0] buffer_base(int volume);
    return cfg_vol_base + (volume % int'(cfg_vol_ring)) * cfg_vol_stride;
  endfunction

  task automatic start_volume(int volume);
    @(posedge clk);
    seq_vol_start <= 1'b1;
    seq_vol_number <= 16'(volume);
    @(posedge clk);
    seq_vol_start <= 1'b0;
    exp_brick.delete();
    evt_of_brick.delete();
    att_values.delete();
    att_brick.delete();
    att_count = 0;
    vol_base = buffer_base(volume);
    u_bfm.new_volume(buffer_base(volume));
    tap_img.delete();
    tap_late = 0;
    tap_err_cycle = -1;
    clocks(urand(2, 30));
  endtask

  // Run one event attempt; abort_at < 0 runs it to the end
  task automatic run_event(int brick, int abort_at, output bit aborted);
    bit [7:0] id;
    bit [7:0] values[$];
    int total;
    int issued;
    int attempt;
    attempt = att_count;
    att_count++;
    att_brick[attempt] = brick;
    att_values[attempt] = {};
    id = next_id;
    next_id++;
    total = int'(cfg_lines) * int'(cfg_nappes);
    aborted = 0;
    @(posedge clk);
    seq_evt_start <= 1'b1;
    seq_evt_id <= id;
    seq_evt_brick <= 8'(brick);
    seq_evt_pass <= 5'd0;
    @(posedge clk);
    seq_evt_start <= 1'b0;
    clocks(urand(1, 8));
    issued = 0;
    while (issued < total) begin
      @(posedge clk);
      if (u_bfm.axi_err_pulses > 0 || issued == abort_at) begin
        seq_evt_abort <= 1'b1;
        @(posedge clk);
        seq_evt_abort <= 1'b0;
        aborted = 1;
        break;
      end
      if (int'(cmp_room) < room_min) room_min = int'(cmp_room);
      if (int'(cmp_room) < 4 * int'(cfg_lines) + MARGIN) gate_stalls++;
      if (urand(1, 100) <= vox_rate && int'(cmp_room) >= 4 * int'(cfg_lines) + MARGIN) begin
        bit [7:0] data;
        data = 8'($urandom);
        u_bfm.push_voxel(cycle + PIPE, data, 9'(issued / int'(cfg_lines)), 7'(issued % int'(cfg_lines)),
                         id, issued == total - 1);
        values.push_back(data);
        att_values[attempt].push_back(data);
        issued++;
      end
    end
    if (!aborted) begin
      exp_brick[brick] = values;
      evt_of_brick[brick] = id;
    end
    $display("[%0d] event id %0d brick %0d %s after %0d of %0d voxels", cycle, id, brick,
             aborted ? "aborted" : "done", issued, total);
  endtask

  task automatic end_volume(bit aborted, bit [255:0] valid);
    @(posedge clk);
    seq_vol_end <= 1'b1;
    seq_vol_aborted <= aborted;
    seq_group_valid <= valid;
    @(posedge clk);
    seq_vol_end <= 1'b0;
  endtask

  task automatic wait_done(int volume);
    int start;
    int done_before;
    start  = cycle;
    done_before = u_bfm.done_count;
    while (u_bfm.done_count == done_before) begin
      @(posedge clk);
      if (cycle - start > VOL_TIMEOUT) fail($sformatf("volume %0d never completed", volume));
    end
    if (u_bfm.hdr_b_cycle < 0 || u_bfm.done_cycle <= u_bfm.hdr_b_cycle) begin
      fail($sformatf("cmp_vol_done at %0d is not after the header B at %0d", u_bfm.done_cycle, u_bfm.hdr_b_cycle));
    end
    if (u_bfm.hdr_aw_count != 1) fail($sformatf("header written %0d times", u_bfm.hdr_aw_count));
  endtask

  function automatic bit [31:0] mem_word(bit [31:0] addr);
    bit [31:0] w;
    for (int i = 0; i < 4; i++) begin
      if (!u_bfm.mem.exists(addr + i)) return 32'hxxxxxxxx;
      w[i*8+:8] = u_bfm.mem[addr+i];
    end
    return w;
  endfunction

  // Compare the header and, for a complete volume, every brick
  task automatic check_volume(int volume, bit complete, bit [255:0] valid, int events);
    bit [31:0] base;
    bit [31:0] expect_word[64];
    int errors;
    base = buffer_base(volume);
    errors = 0;
    foreach (expect_word[i]) expect_word[i] = 32'd0;
    expect_word[0] = MAGIC;
    expect_word[1] = 32'(volume);
    expect_word[2] = {7'd0, cfg_events, 6'd0, cfg_mode, 7'd0, complete};
    expect_word[3] = {6'd0, cfg_nappes, 8'd0, cfg_lines};
    for (int g = 0; g < 256; g++) expect_word[8+g/32][g%32] = valid[g];
    for (int i = 0; i < 64; i++) begin
      bit [31:0] got;
      got = mem_word(base + 4 * i);
      if (got !== expect_word[i]) begin
        if (errors < 8) $display("header word %0d: got %08x expected %08x", i, got, expect_word[i]);
        errors++;
      end
    end
    if (complete) begin
      foreach (exp_brick[b]) begin
        bit [31:0] start;
        start = base + 256 + b * brick_bytes();
        for (int i = 0; i < brick_bytes(); i++) begin
          bit [7:0] want;
          want = (i < exp_brick[b].size()) ? exp_brick[b][i] : 8'd0;
          if (!u_bfm.mem.exists(start + i) || u_bfm.mem[start+i] !== want) begin
            if (errors < 8) begin
              $display("brick %0d byte %0d: got %02x expected %02x", b, i,
                       u_bfm.mem.exists(start + i) ? u_bfm.mem[start+i] : 8'hxx, want);
            end
            errors++;
          end
          if (i < exp_brick[b].size()) check_tap(b, i, want, errors);
        end
      end
    end

    // Every write lands in the header or a brick of this volume
    foreach (u_bfm.written_blocks[i]) begin
      bit [31:0] a;
      bit in_volume;
      a = u_bfm.written_blocks[i];
      in_volume = (a == base);
      foreach (evt_of_brick[b]) begin
        if (a >= base + 256 + b * brick_bytes() && a < base + 256 + (b + 1) * brick_bytes()) in_volume = 1;
      end
      if (!in_volume && complete) begin
        if (errors < 8) $display("write to block %08x outside the volume's bricks", a);
        errors++;
      end
    end
    if (tap_late != 0) begin
      $display("%0d tap voxels later than two clocks after the error response", tap_late);
      errors++;
    end
    if (errors != 0) fail($sformatf("volume %0d: %0d mismatches", volume, errors));
    $display("[%0d] volume %0d checked: %s, %0d events, %0d bricks, %0d tap voxels", cycle, volume,
             complete ? "complete" : "aborted", events, exp_brick.size(), tap_count);
    tap_count = 0;
  endtask

  // Run a whole volume of distinct bricks, with optional event aborts and retries
  task automatic run_volume(int volume, int events, int abort_pct, bit seq_abort);
    int bricks[$];
    bit [255:0] valid;
    bit aborted;
    bit vol_aborted;
    for (int i = 0; i < 256; i++) bricks.push_back(i);
    bricks.shuffle();
    valid = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    cfg_events = 9'(events);
    start_volume(volume);
    vol_aborted = 0;
    for (int e = 0; e < events; e++) begin
      int tries;
      tries = 0;
      do begin
        int total;
        int abort_at;
        total = int'(cfg_lines) * int'(cfg_nappes);
        abort_at = (tries < 2 && urand(1, 100) <= abort_pct) ? urand(0, total - 1) : -1;
        run_event(bricks[e], abort_at, aborted);
        tries++;
      end while (aborted && tries < 3 && u_bfm.axi_err_pulses == 0);
      if (u_bfm.axi_err_pulses > 0) begin
        vol_aborted = 1;
        break;
      end
      if (seq_abort && e == events / 2) begin
        vol_aborted = 1;
        break;
      end
    end
    clocks(urand(0, 4));
    end_volume(vol_aborted, valid);
    wait_done(volume);
    check_volume(volume, !vol_aborted && u_bfm.axi_err_pulses == 0, valid, events);
  endtask

  // Memory model settings
  task automatic set_traffic(int aw_pct, int w_pct, int gap_pct, int lmin, int lmax);
    u_bfm.aw_ready_pct = aw_pct;
    u_bfm.w_ready_pct = w_pct;
    u_bfm.b_gap_pct = gap_pct;
    u_bfm.b_lat_min = lmin;
    u_bfm.b_lat_max = lmax;
  endtask

  task automatic set_shape(bit [7:0] lines, bit [9:0] nappes);
    cfg_lines  = lines;
    cfg_nappes = nappes;
    clocks(4);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    seq_vol_start = 1'b0;
    seq_vol_end = 1'b0;
    seq_evt_start = 1'b0;
    seq_evt_abort = 1'b0;
    u_bfm.pipe_q.delete();
    #23;
    rst_n = 1'b1;
    clocks(3);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  task automatic scenario_volume();
    set_traffic(70, 70, 30, 2, 60);
    set_shape(16, 24);
    run_volume(0, 6, 0, 0);
    set_shape(40, 13);
    cfg_mode = 2'd1;
    run_volume(1, 5, 0, 0);
    cfg_mode = 2'd0;
    set_shape(128, 2);
    run_volume(2, 3, 0, 0);
    set_shape(3, 5);
    run_volume(3, 8, 0, 0);
    set_shape(16, 16);
    run_volume(4, 4, 0, 1);
    run_volume(5, 4, 0, 0);
  endtask

  task automatic scenario_abort_retry();
    bit aborted;
    bit [255:0] valid;
    set_traffic(60, 60, 30, 20, 200);
    set_shape(32, 40);

    // An abort late in the event, after full bursts have gone out, then the retry
    valid = '1;
    cfg_events = 9'd2;
    start_volume(0);
    run_event(7, 1000, aborted);
    if (!aborted) fail("first attempt of brick 7 was not aborted");
    run_event(7, -1, aborted);
    run_event(2, 300, aborted);
    run_event(2, 5, aborted);
    run_event(2, -1, aborted);
    if (aborted) fail("last attempt of brick 2 was aborted");
    end_volume(0, valid);
    wait_done(0);
    check_volume(0, 1, valid, 2);

    // The retry rewrites a block whose first write still waits for its B
    valid = '1;
    cfg_events = 9'd1;
    start_volume(1);
    u_bfm.b_slow_index = u_bfm.aw_count;
    u_bfm.b_slow_latency = 1500;
    run_event(9, 300, aborted);
    run_event(9, -1, aborted);
    end_volume(0, valid);
    wait_done(1);
    check_volume(1, 1, valid, 1);
    u_bfm.b_slow_index = -1;

    // Random aborts and retries over several volumes
    for (int v = 2; v < 6; v++) begin
      set_shape(8'(urand(1, 64)), 10'(urand(1, 40)));
      run_volume(v, urand(2, 6), 40, 0);
    end
  endtask

  task automatic scenario_axi_error(bit [1:0] resp);
    int limit;
    set_traffic(70, 70, 20, 10, 150);
    set_shape(32, 40);
    u_bfm.b_err_resp = resp;

    // A clean volume first, then an error midway through the next one
    run_volume(0, 3, 0, 0);
    u_bfm.b_err_index = u_bfm.aw_count + 9;
    u_bfm.b_slow_index = u_bfm.b_err_index;
    u_bfm.b_slow_latency = 800;
    u_bfm.rec_count = 0;
    run_volume(1, 6, 0, 0);
    if (u_bfm.axi_err_pulses != 1) fail($sformatf("%0d cmp_axi_err pulses", u_bfm.axi_err_pulses));
    if (u_bfm.rec_count != 1) fail($sformatf("%0d fault records", u_bfm.rec_count));
    if (u_bfm.rec_last[43:36] != (resp[0] ? 8'h41 : 8'h40)) fail($sformatf("record type %02x", u_bfm.rec_last[43:36]));
    if (u_bfm.rec_last[35:24] != 12'd0) fail("record index not 0");
    if (u_bfm.rec_last[15:0] != u_bfm.err_addr[23:8]) begin
      fail($sformatf("record detail %04x, address %08x", u_bfm.rec_last[15:0], u_bfm.err_addr));
    end
    limit = u_bfm.rec_cycle - u_bfm.err_cycle;
    if (limit > REC_LIMIT) fail($sformatf("record %0d clocks after the error", limit));
    $display("[%0d] error record %011x, %0d clocks after the response", cycle, u_bfm.rec_last, limit);

    // The next volume bit for bit
    u_bfm.b_err_index = -1;
    u_bfm.b_slow_index = -1;
    run_volume(2, 6, 0, 0);
    if (u_bfm.axi_err_pulses != 0) fail("cmp_axi_err after the error volume");
    run_volume(3, 4, 0, 0);
  endtask

  task automatic scenario_backpressure();
    set_traffic(50, 50, 50, 1, 300);
    u_bfm.stall_pct = 2;
    u_bfm.stall_len = 1500;
    vox_rate = 100;
    set_shape(64, 40);
    run_volume(0, 4, 0, 0);
    set_shape(128, 24);
    run_volume(1, 3, 20, 0);
    set_shape(7, 9);
    run_volume(2, 6, 0, 0);
    u_bfm.stall_pct = 0;
    $display("[%0d] lowest cmp_room %0d, %0d clocks held by the room gate", cycle, room_min, gate_stalls);
    if (gate_stalls == 0) fail("the room gate never closed");
  endtask

  task automatic scenario_reset();
    bit aborted;
    int settle;
    set_traffic(60, 60, 30, 20, 200);
    set_shape(32, 40);
    run_volume(0, 2, 0, 0);

    // Reset in the middle of the next volume's traffic. Draw the delay before the fork, because
    // the branches wake at the same clock edge in an order that the simulator picks.
    set_traffic(60, 60, 30, 400, 900);
    settle = urand(0, 20);
    fork
      begin
        cfg_events = 9'd4;
        start_volume(1);
        run_event(3, -1, aborted);
        run_event(4, aborted ? 0 : -1, aborted);
      end
      begin
        wait (u_bfm.outstanding >= 3);
        clocks(settle);
      end
    join_any
    disable fork;
    $display("[%0d] reset with %0d bursts u_bfm.outstanding and %0d voxels in flight", cycle, u_bfm.outstanding,
             u_bfm.pipe_q.size());
    if (u_bfm.outstanding < 3) fail("reset found too little traffic in flight");
    apply_reset();
    next_id = 8'd0;

    // The first access after reset
    set_traffic(60, 60, 30, 20, 200);
    set_shape(24, 30);
    run_volume(0, 3, 0, 0);
    run_volume(1, 3, 0, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "volume";
    if (!$value$plusargs("test=%s", test_name)) test_name = {"cmp_", scenario};
    void'($urandom(seed));
    $display("tb_cmp: scenario %s, seed %0d", scenario, seed);
    u_bfm.set_defaults();
    u_bfm.seed_random(seed);
    u_bfm.test_name = test_name;
    u_bfm.check_shape = 1;
    u_bfm.check_after_err = 1;
    u_bfm.keep_bursts = 1;
    u_bfm.aw_hold_after_err = 900;
    u_bfm.ar_ready_pct = 50;

    failed = 0;
    cycle = 0;
    u_bfm.aw_count = 0;
    u_bfm.b_count = 0;
    u_bfm.b_err_index = -1;
    u_bfm.b_err_resp = 2'b10;
    u_bfm.b_slow_index = -1;
    u_bfm.b_slow_latency = 0;
    u_bfm.stall_pct = 0;
    u_bfm.stall_len = 0;
    vox_rate = 85;
    room_min = 1 << 20;
    gate_stalls = 0;
    att_count = 0;
    vol_base = 32'd0;
    next_id = 8'($urandom);
    u_bfm.rec_count = 0;
    tap_count = 0;
    tap_late = 0;
    tap_err_cycle = -1;
    u_bfm.done_count = 0;
    u_bfm.hdr_addr = 32'hffffffff;
    u_bfm.err_cycle = -1;
    cfg_mode = 2'd0;
    cfg_op = 2'd0;
    cfg_passes = 5'd1;
    cfg_events = 9'd1;
    cfg_lines = 8'd16;
    cfg_nappes = 10'd16;
    cfg_vol_base = 32'h1000_0000 + (($urandom % 256) << 16);
    cfg_vol_stride = 32'h0100_0000;
    cfg_vol_ring = 3'(urand(2, 4));
    seq_vol_number = 16'd0;
    seq_vol_aborted = 1'b0;
    seq_group_valid = '0;
    seq_evt_id = 8'd0;
    seq_evt_brick = 8'd0;
    seq_evt_pass = 5'd0;
    apply_reset();

    case (scenario)
      "volume": scenario_volume();
      "abort_retry": scenario_abort_retry();
      "slverr": scenario_axi_error(2'b10);
      "decerr": scenario_axi_error(2'b11);
      "backpressure": scenario_backpressure();
      "reset": scenario_reset();
      default: fail({"unknown scenario ", scenario});
    endcase

    clocks(20);
    if (!failed) $display("PASS %s", test_name);
    $finish;
  end

endmodule
