// Memory writer compounding testbench

// The bus models keep their bookkeeping in variables updated at the clock edge
/* verilator lint_off BLKSEQ */

module tb_cmp_cpd;

  localparam int PIPE = 24;
  localparam int MARGIN = 64;
  localparam int WATCHDOG = 2_000_000;
  localparam int VOL_TIMEOUT = 300_000;
  localparam int REC_LIMIT = 64;
  // Event starts are spaced as the sequencer spaces transmit requests (8 x 16 samples at least)
  localparam int EVENT_GAP = 128;
  localparam bit [31:0] MAGIC = 32'h47424656;

  // Abort triggers of an event attempt
  localparam int ABORT_NONE = 0;
  localparam int ABORT_VOXEL = 1;
  localparam int ABORT_CYCLE = 2;
  localparam int ABORT_AW = 3;
  localparam int ABORT_AR = 4;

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
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [15:0] m_axi_wstrb;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [127:0] m_axi_wdata;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic m_axi_rvalid;
  logic m_axi_rready;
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
  int r_hold_offset;

  // Final voxel tap: the last value seen at each voxel of each brick
  bit [7:0] tap_img[int][int];
  int tap_count;
  int tap_late;
  int tap_err_cycle;
  bit tap_last_pass;

  // Stimulus state
  int vox_pipe;
  int vox_rate;
  bit [7:0] next_id;
  int abort_mode;
  int abort_value;
  int hold_at;
  int lose_at;
  int last_start;

  // Voxel rate per pass: takes, clocks offered before the first take and after it
  bit trace_rate;
  int rate_takes[int];
  int rate_wait[int];
  int rate_lost[int];

  // Valid line groups of the volume being run
  bit [255:0] vol_valid;

  // Reference: the values of the attempt that completed, per pass and brick
  bit [7:0] pass_values[int][int][$];

  // Print the compounding state before a failure
  task automatic show_state();
    $display("[%0d] table valid %04x drop %04x read %04x open %04x queued %04x, issue state %0d, events %0d, open order %0d, writes %0d",
             cycle, u_cmp.u_cpd.cpd_tbl_valid, u_cmp.u_cpd.cpd_tbl_drop, u_cmp.u_cpd.cpd_tbl_rd_busy,
             u_cmp.u_cpd.cpd_tbl_in_open, u_cmp.u_cpd.cpd_tbl_in_wq, u_cmp.u_cpd.cpd_iss_state,
             u_cmp.u_cpd.cpd_evq_count, u_cmp.u_cpd.cpd_ord_count, u_cmp.u_cpd.cpd_wq_count);
    for (int e = 0; e < 16; e++) begin
      $display("  entry %0d: phase %0d addr %06x event %0d out %0d", e, u_cmp.u_cpd.cpd_tbl_phase[e],
               u_cmp.u_cpd.cpd_tbl_addr[e], u_cmp.u_cpd.cpd_tbl_evt[e], u_cmp.u_cpd.cpd_tbl_out[e]);
    end
    $display("  head valid %0d id %0d byte %0d pass %0d, order head %0d", u_cmp.cmp_in_head_valid,
             u_cmp.cmp_in_head_id, u_cmp.cmp_in_head_byte, u_cmp.cmp_in_head_pass,
             u_cmp.u_cpd.cpd_ord_head);
  endtask

  `include "tb_cmp_common.svh"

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
        // Only the last pass presents voxels
        if (!tap_last_pass) fail($sformatf("tap voxel at brick %0d before the last pass", cmp_fin_group));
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
  // Voxel rate
  // ---------------------------------------------------------------------------

  // Count the clocks in which the compounding engine is offered a live voxel and takes none
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_takes.delete();
    end else if (u_cmp.cmp_cpd_select && u_cmp.cmp_in_head_valid && !u_cmp.u_cpd.cpd_head_kill) begin
      int k;
      k = int'(u_cmp.cmp_in_head_pass);
      if (!rate_takes.exists(k)) begin
        rate_takes[k] = 0;
        rate_wait[k] = 0;
        rate_lost[k] = 0;
      end
      if (u_cmp.u_cpd.cpd_merge_take) rate_takes[k]++;
      else if (rate_takes[k] == 0) rate_wait[k]++;
      else begin
        rate_lost[k]++;
        if (trace_rate) show_lost(k);
      end
    end
  end

  // Print the state of the merge in a clock that takes no offered voxel (+trace_rate)
  task automatic show_lost(int pass);
    int head;
    head = int'(u_cmp.u_cpd.cpd_ord_head);
    $display("[%0d] pass %0d byte %0d not taken: order count %0d head %0d phase %0d read busy %0d beat %0d, R valid %0d id %0d, merge write %0d",
             cycle, pass, u_cmp.cmp_in_head_byte, u_cmp.u_cpd.cpd_ord_count, head,
             u_cmp.u_cpd.cpd_tbl_phase[head], u_cmp.u_cpd.cpd_tbl_rd_busy[head],
             u_cmp.u_cpd.cpd_tbl_rbeat[head], m_axi_rvalid, m_axi_rid, u_cmp.u_cpd.cpd_merge_wr);
  endtask

  // ---------------------------------------------------------------------------
  // Sequencer model
  // ---------------------------------------------------------------------------

  task automatic clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int voxels();
    return int'(cfg_lines) * int'(cfg_nappes);
  endfunction

  function automatic int brick_bytes();
    return (voxels() + 255) / 256 * 256;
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
    pass_values.delete();
    vol_valid = '1;
    u_bfm.new_volume(buffer_base(volume));
    u_bfm.rec_count = 0;
    tap_img.delete();
    tap_late = 0;
    tap_err_cycle = -1;
    tap_last_pass = 0;
    clocks(urand(2, 30));
  endtask

  function automatic bit abort_due(int issued, int ar_base, int aw_base);
    case (abort_mode)
      ABORT_VOXEL: return issued == abort_value;
      ABORT_CYCLE: return u_bfm.r_hold_seen && cycle >= u_bfm.r_hold_cycle + r_hold_offset;
      ABORT_AW: return u_bfm.aw_count >= aw_base + abort_value;
      ABORT_AR: return u_bfm.ar_count >= ar_base + abort_value;
      default: return 0;
    endcase
  endfunction

  // Run one event attempt; the abort trigger applies when abort_mode is set
  task automatic run_event(int brick, int pass, output bit aborted);
    bit [7:0] id;
    bit [7:0] values[$];
    int total;
    int issued;
    int ar_base;
    int aw_base;
    id = next_id;
    next_id++;
    total = voxels();
    aborted = 0;
    while (cycle < last_start + EVENT_GAP) @(posedge clk);
    ar_base = u_bfm.ar_count;
    aw_base = u_bfm.aw_count;
    @(posedge clk);
    last_start = cycle;
    seq_evt_start <= 1'b1;
    seq_evt_id <= id;
    seq_evt_brick <= 8'(brick);
    seq_evt_pass <= 5'(pass);
    if (pass == int'(cfg_passes) - 1) tap_last_pass = 1;
    @(posedge clk);
    seq_evt_start <= 1'b0;
    clocks(urand(1, 8));
    issued = 0;
    while (issued < total || (abort_mode != ABORT_NONE && hold_at >= total)) begin
      @(posedge clk);
      if (u_bfm.axi_err_pulses > 0 || abort_due(issued, ar_base, aw_base)) begin
        $display("[%0d] abort of event id %0d", cycle, id);
        seq_evt_abort <= 1'b1;
        @(posedge clk);
        seq_evt_abort <= 1'b0;
        aborted = 1;
        break;
      end
      if (issued < total && issued != hold_at && urand(1, 100) <= vox_rate &&
          int'(cmp_room) >= 4 * int'(cfg_lines) + MARGIN) begin
        bit [7:0] data;
        data = 8'($urandom);
        if (lose_at < 0 || issued < lose_at) begin
          u_bfm.push_voxel(cycle + vox_pipe, data, 9'(issued / int'(cfg_lines)),
                           7'(issued % int'(cfg_lines)), id, issued == total - 1);
        end
        values.push_back(data);
        issued++;
      end
      if (cycle > WATCHDOG) break;
    end
    if (!aborted) pass_values[pass][brick] = values;
    abort_mode = ABORT_NONE;
    hold_at = -1;
    lose_at = -1;
    $display("[%0d] event id %0d pass %0d brick %0d %s after %0d of %0d voxels", cycle, id, pass,
             brick, aborted ? "aborted" : "done", issued, total);
  endtask

  task automatic end_volume(bit aborted);
    @(posedge clk);
    seq_vol_end <= 1'b1;
    seq_vol_aborted <= aborted;
    seq_group_valid <= vol_valid;
    @(posedge clk);
    seq_vol_end <= 1'b0;
  endtask

  task automatic wait_done(int volume);
    int start;
    int done_before;
    start = cycle;
    done_before = u_bfm.done_count;
    while (u_bfm.done_count == done_before) begin
      @(posedge clk);
      if (cycle - start > VOL_TIMEOUT) fail($sformatf("volume %0d never completed", volume));
    end
    if (u_bfm.hdr_b_cycle < 0 || u_bfm.done_cycle <= u_bfm.hdr_b_cycle) begin
      fail($sformatf("cmp_vol_done at %0d is not after the header B at %0d", u_bfm.done_cycle, u_bfm.hdr_b_cycle));
    end
    if (u_bfm.hdr_aw_count != 1) fail($sformatf("header written %0d times", u_bfm.hdr_aw_count));
    if (u_cmp.u_cpd.cpd_tbl_valid != 16'd0) fail("in-flight table not empty after the volume");
    if (u_bfm.w_bursts != u_bfm.aw_count) fail($sformatf("%0d W bursts for %0d AWs", u_bfm.w_bursts, u_bfm.aw_count));
    if (u_bfm.b_count != u_bfm.aw_count) fail($sformatf("%0d B responses for %0d AWs", u_bfm.b_count, u_bfm.aw_count));
  endtask

  function automatic bit [31:0] mem_word(bit [31:0] addr);
    bit [31:0] w;
    for (int i = 0; i < 4; i++) begin
      if (!u_bfm.mem.exists(addr + i)) return 32'hxxxxxxxx;
      w[i*8+:8] = u_bfm.mem[addr+i];
    end
    return w;
  endfunction

  function automatic bit [7:0] fold(bit [7:0] a, bit [7:0] b);
    if (cfg_op == 2'd2) return (a < b) ? a : b;
    return (a > b) ? a : b;
  endfunction

  // Output byte and record straight from the formulas, over the completed attempts
  task automatic expect_voxel(int brick, int i, output bit [7:0] out, output bit [31:0] record);
    int c;
    int sum;
    int rc;
    longint scaled;
    bit [7:0] ext;
    bit [7:0] m;
    bit [12:0] acc_sum;
    c = int'(cfg_passes);
    sum = 0;
    m = (cfg_op == 2'd2) ? 8'hff : 8'h00;
    for (int k = 0; k < c; k++) begin
      sum += int'(pass_values[k][brick][i]);
      m = fold(m, pass_values[k][brick][i]);
    end
    if (c == 1) begin
      out = pass_values[0][brick][i];
    end else if (cfg_op == 2'd0) begin
      rc = ((1 << 17) + (c - 1)) / (2 * (c - 1));
      sum = sum - int'(m);
      scaled = longint'(sum);
      scaled = (scaled * longint'(rc) + 64'd32768) >>> 16;
      out = (scaled > 255) ? 8'hff : 8'(scaled);
    end else begin
      out = m;
    end
    acc_sum = 13'd0;
    ext = (cfg_op == 2'd2) ? 8'hff : 8'h00;
    for (int k = 0; k + 2 < c; k++) begin
      acc_sum += 13'(pass_values[k][brick][i]);
      ext = fold(ext, pass_values[k][brick][i]);
    end
    record = (c < 2) ? 32'd0 :
        {2'b00, acc_sum, ext, pass_values[c-2][brick][i], 1'((c - 2) % 2)};
  endtask

  // Compare the header and, for a complete volume, every output byte and record
  task automatic check_volume(int volume, bit complete, int events);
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
    for (int g = 0; g < 256; g++) expect_word[8+g/32][g%32] = vol_valid[g];
    for (int i = 0; i < 64; i++) begin
      bit [31:0] got;
      got = mem_word(base + 4 * i);
      if (got !== expect_word[i]) begin
        if (errors < 8) $display("header word %0d: got %08x expected %08x", i, got, expect_word[i]);
        errors++;
      end
    end
    if (complete) begin
      foreach (pass_values[0][b]) begin
        bit [31:0] out_start;
        bit [31:0] rec_start;
        if (!vol_valid[b]) continue;
        out_start = base + 256 + b * brick_bytes();
        rec_start = base + 256 + 256 * brick_bytes() + 4 * b * brick_bytes();
        for (int i = 0; i < brick_bytes(); i++) begin
          bit [7:0] want;
          bit [31:0] want_rec;
          bit [31:0] got_rec;
          want = 8'd0;
          want_rec = 32'd0;
          if (i < voxels()) expect_voxel(b, i, want, want_rec);
          if (!u_bfm.mem.exists(out_start + i) || u_bfm.mem[out_start+i] !== want) begin
            if (errors < 8) begin
              $display("brick %0d byte %0d: got %02x expected %02x", b, i,
                       u_bfm.mem.exists(out_start + i) ? u_bfm.mem[out_start+i] : 8'hxx, want);
            end
            errors++;
          end
          if (i < voxels()) check_tap(b, i, want, errors);
          if (cfg_passes > 5'd1 && i < voxels()) begin
            got_rec = mem_word(rec_start + 4 * i);
            if (got_rec !== want_rec) begin
              if (errors < 8) begin
                $display("brick %0d record %0d: got %08x expected %08x", b, i, got_rec, want_rec);
              end
              errors++;
            end
          end
        end
      end
    end
    if (tap_late != 0) begin
      $display("%0d tap voxels later than two clocks after the error response", tap_late);
      errors++;
    end
    if (errors != 0) fail($sformatf("volume %0d: %0d mismatches", volume, errors));
    $display("[%0d] volume %0d checked: C = %0d, operator %0d, %s, %0d events, %0d tap voxels", cycle,
             volume, cfg_passes, cfg_op, complete ? "complete" : "aborted", events, tap_count);
    tap_count = 0;
  endtask

  // A whole compound volume: every event once per pass
  task automatic run_volume(int volume, int passes, bit [1:0] op, int events);
    int bricks[$];
    // Whole volumes run without aborts
    /* verilator lint_off UNUSEDSIGNAL */
    bit aborted;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int i = 0; i < 256; i++) bricks.push_back(i);
    bricks.shuffle();
    cfg_mode = 2'd2;
    cfg_op = op;
    cfg_passes = 5'(passes);
    cfg_events = 9'(events);
    clocks(4);
    start_volume(volume);
    for (int k = 0; k < passes; k++) begin
      for (int e = 0; e < events; e++) begin
        run_event(bricks[e], k, aborted);
      end
    end
    clocks(urand(0, 4));
    end_volume(0);
    wait_done(volume);
    check_volume(volume, 1, events);
    if (passes == 1 && u_bfm.ar_blocks.size() != 0) fail("read issued with a single pass");
  endtask

  // Memory model settings
  task automatic set_traffic(int aw_pct, int w_pct, int ar_pct, int bmin, int bmax, int rmin, int rmax);
    u_bfm.aw_ready_pct = aw_pct;
    u_bfm.w_ready_pct = w_pct;
    u_bfm.ar_ready_pct = ar_pct;
    u_bfm.b_lat_min = bmin;
    u_bfm.b_lat_max = bmax;
    u_bfm.r_lat_min = rmin;
    u_bfm.r_lat_max = rmax;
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

  // Fault record of an error response, and its timing
  task automatic check_error_record();
    int limit;
    if (u_bfm.axi_err_pulses != 1) fail($sformatf("%0d cmp_axi_err pulses", u_bfm.axi_err_pulses));
    if (u_bfm.rec_count != 1) fail($sformatf("%0d fault records", u_bfm.rec_count));
    if (u_bfm.rec_last[43:36] != (u_bfm.err_resp[0] ? 8'h41 : 8'h40)) begin
      fail($sformatf("record type %02x for response %0d", u_bfm.rec_last[43:36], u_bfm.err_resp));
    end
    if (u_bfm.rec_last[15:0] != u_bfm.err_addr[23:8]) fail($sformatf("record detail %04x, address %08x",
                                                          u_bfm.rec_last[15:0], u_bfm.err_addr));
    limit = u_bfm.rec_cycle - u_bfm.err_cycle;
    if (limit > REC_LIMIT) fail($sformatf("record %0d clocks after the error", limit));
    if (u_bfm.hdr_b_cycle < u_bfm.last_b_cycle) fail("header B is not the last B of the volume");
    $display("[%0d] fault record %011x, %0d clocks after the response", cycle, u_bfm.rec_last, limit);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // Every operator at C = 2, 3 and 25, and one origin under the average
  task automatic scenario_operators();
    int v;
    set_traffic(70, 70, 60, 2, 80, 5, 80);
    v = 0;
    for (int op = 0; op < 3; op++) begin
      set_shape(16, 8);
      run_volume(v++, 2, 2'(op), 2);
      set_shape(24, 11);
      run_volume(v++, 3, 2'(op), 2);
      set_shape(16, 8);
      run_volume(v++, 25, 2'(op), 1);
    end
    set_shape(16, 8);
    run_volume(v++, 1, 0, 2);
    set_shape(40, 13);
    run_volume(v++, 4, 0, 3);
  endtask

  // Random shapes, operators and pass counts, with aborts and retries in any pass
  task automatic scenario_retries();
    for (int v = 0; v < 12; v++) begin
      int bricks[$];
      int events;
      int passes;
      bit aborted;
      set_traffic(urand(30, 100), urand(30, 100), urand(30, 100), 1, urand(2, 300), 1, urand(2, 300));
      set_shape(8'(urand(1, 48)), 10'(urand(1, 24)));
      for (int i = 0; i < 256; i++) bricks.push_back(i);
      bricks.shuffle();
      events = urand(1, 3);
      passes = urand(2, 6);
      cfg_mode = 2'd2;
      cfg_op = 2'(urand(0, 2));
      cfg_passes = 5'(passes);
      cfg_events = 9'(events);
      clocks(4);
      start_volume(v);
      for (int k = 0; k < passes; k++) begin
        for (int e = 0; e < events; e++) begin
          int tries;
          tries = 0;
          do begin
            if (tries < 2 && urand(1, 100) <= 30) begin
              abort_mode = ABORT_VOXEL;
              abort_value = urand(0, voxels() - 1);
            end
            run_event(bricks[e], k, aborted);
            tries++;
          end while (aborted && tries < 3);
          if (aborted) fail("third attempt aborted");
        end
      end
      clocks(urand(0, 4));
      end_volume(0);
      wait_done(v);
      check_volume(v, 1, events);
    end
  endtask

  // Run one event until it completes or has failed three times
  task automatic run_group(int brick, int pass, int fail_at, output bit failed_all);
    bit aborted;
    int tries;
    tries = 0;
    failed_all = 0;
    do begin
      if (u_bfm.axi_err_pulses > 0) return;
      if (fail_at >= 0) begin
        abort_mode = ABORT_VOXEL;
        abort_value = fail_at;
      end
      run_event(brick, pass, aborted);
      tries++;
    end while (aborted && tries < 3);
    failed_all = aborted && u_bfm.axi_err_pulses == 0;
  endtask

  // The last line group fails every attempt, in every pass or only in the last one
  task automatic scenario_last_group_fails();
    int v;
    bit failed_all;
    set_traffic(70, 70, 60, 2, 80, 5, 80);
    v = 0;
    for (int variant = 0; variant < 4; variant++) begin
      int bricks[$];
      int events;
      int passes;
      for (int i = 0; i < 256; i++) bricks.push_back(i);
      bricks.shuffle();
      set_shape(variant[0] ? 8'd24 : 8'd16, variant[0] ? 10'd11 : 10'd8);
      events = 3;
      passes = variant[1] ? 4 : 3;
      cfg_mode = 2'd2;
      cfg_op = 2'(variant % 3);
      cfg_passes = 5'(passes);
      cfg_events = 9'(events);
      clocks(4);
      start_volume(v);
      for (int k = 0; k < passes; k++) begin
        for (int e = 0; e < events; e++) begin
          int fail_at;
          fail_at = -1;
          if (e == events - 1 && (variant < 2 || k == passes - 1)) begin
            // The abort comes with every voxel but the last delivered, or early in the event
            fail_at = variant[0] ? urand(0, voxels() - 1) : voxels() - 1;
          end
          run_group(bricks[e], k, fail_at, failed_all);
          if (failed_all) vol_valid[bricks[e]] = 1'b0;
        end
      end
      $display("[%0d] volume %0d: line group %0d failed every attempt", cycle, v, bricks[events-1]);
      clocks(urand(0, 4));
      end_volume(0);
      wait_done(v);
      check_volume(v, 1, events);
      v++;
      run_volume(v++, passes, 2'(variant % 3), events);
    end
  endtask

  // An event that the sequencer ends without an abort loses its last voxels on the way
  task automatic scenario_lost_voxels();
    int v;
    bit failed_all;
    set_traffic(70, 70, 60, 2, 80, 5, 80);
    v = 0;
    for (int variant = 0; variant < 6; variant++) begin
      int bricks[$];
      int lose_pass;
      int lose_event;
      for (int i = 0; i < 256; i++) bricks.push_back(i);
      bricks.shuffle();
      set_shape(variant[0] ? 8'd24 : 8'd16, variant[0] ? 10'd11 : 10'd8);
      lose_pass = variant / 2;
      lose_event = variant % 2;
      cfg_mode = 2'd2;
      cfg_op = 2'(variant % 3);
      cfg_passes = 5'd3;
      cfg_events = 9'd3;
      clocks(4);
      start_volume(v);
      for (int k = 0; k < 3; k++) begin
        for (int e = 0; e < 3; e++) begin
          if (k == lose_pass && e == lose_event) begin
            lose_at = variant[0] ? urand(1, voxels() - 1) : voxels() - 1;
            $display("[%0d] pass %0d brick %0d loses voxels %0d on", cycle, k, bricks[e], lose_at);
            vol_valid[bricks[e]] = 1'b0;
          end
          run_group(bricks[e], k, -1, failed_all);
          if (failed_all) fail("an event without a planned abort failed");
        end
      end
      clocks(urand(0, 4));
      end_volume(0);
      wait_done(v);
      check_volume(v, 1, 3);
      v++;
      run_volume(v++, 3, 2'(variant % 3), 3);
    end
  endtask

  // Chunks waiting for their AW when the compounding engine sees its first error
  int queued_at_err;

  always @(posedge clk) begin
    if (u_cmp.u_cpd.cpd_err_now && !u_cmp.u_cpd.cpd_err_r && queued_at_err < 0) begin
      queued_at_err = int'(u_cmp.u_cpd.cpd_wq_count);
    end
  end

  // Records as the register file takes them
  logic [43:0] taken_records[$];

  always @(posedge clk) begin
    if (cmp_rec_valid && cmp_rec_ready) taken_records.push_back(cmp_rec_data);
  end

  // Open chunks of an event whose voxels stop at lose_from, from the chunk sizes of the layout
  function automatic int open_chunks(int pass, int lose_from);
    int count;
    count = (voxels() + 63) / 64 - lose_from / 64;
    if (pass == int'(cfg_passes) - 1) count += (voxels() + 255) / 256 - lose_from / 256;
    return count;
  endfunction

  // Events ended by a later event's voxel write a lost-voxel record each, and
  // records that come while one waits merge into the next
  task automatic scenario_lost_voxel_record();
    int v;
    bit failed_all;
    set_traffic(70, 70, 60, 2, 80, 5, 80);
    v = 0;
    for (int variant = 0; variant < 6; variant++) begin
      int bricks[$];
      bit lossy[3][3];
      int lose_from[3][3];
      logic [43:0] want[$];
      bit held;
      int merge_id;
      int merge_count;
      for (int i = 0; i < 256; i++) bricks.push_back(i);
      bricks.shuffle();
      set_shape(variant[0] ? 8'd24 : 8'd16, variant[0] ? 10'd11 : 10'd8);
      cfg_mode = 2'd2;
      cfg_op = 2'(variant % 3);
      cfg_passes = 5'd3;
      cfg_events = 9'd3;
      clocks(4);
      foreach (lossy[k, e]) begin
        lossy[k][e] = 1'b0;
        lose_from[k][e] = urand(1, voxels() - 1);
      end
      held = variant >= 4;
      case (variant)
        0: begin
          lossy[0][0] = 1'b1;
          lose_from[0][0] = voxels() - 1;
        end
        1: lossy[1][1] = 1'b1;
        2: lossy[2][0] = 1'b1;
        3: begin
          lossy[2][1] = 1'b1;
          lose_from[2][1] = 256;
        end
        default: for (int e = 0; e < 3; e++) lossy[variant-4][e] = 1'b1;
      endcase
      $display("[%0d] lost-voxel records: variant %0d, %0d voxels per event, records held %0d", cycle,
               variant, voxels(), held);
      start_volume(v);
      taken_records.delete();
      u_bfm.rec_hold = held;
      merge_count = 0;
      merge_id = -1;
      for (int k = 0; k < 3; k++) begin
        for (int e = 0; e < 3; e++) begin
          if (lossy[k][e]) begin
            lose_at = lose_from[k][e];
            vol_valid[bricks[e]] = 1'b0;
            $display("[%0d] pass %0d brick %0d id %0d loses voxels %0d on, %0d chunks open", cycle, k,
                     bricks[e], next_id, lose_at, open_chunks(k, lose_at));
            // With records held, the first waits in the offer and the others merge behind it
            if (!held || want.size() == 0) begin
              want.push_back({8'h42, 12'd0, next_id, 16'(open_chunks(k, lose_at))});
            end else begin
              if (merge_id < 0) merge_id = int'(next_id);
              merge_count += open_chunks(k, lose_at);
            end
          end
          run_group(bricks[e], k, -1, failed_all);
          if (failed_all) fail("an event without a planned abort failed");

          // Let the merge take every voxel that came, so that a later event's
          // voxel finds open only the chunks past the loss
          if (lossy[k][e]) begin
            while (u_bfm.pipe_q.size() != 0 || u_cmp.cmp_in_head_valid) @(posedge clk);
            clocks(16);
          end
        end
      end
      if (merge_id >= 0) want.push_back({8'h42, 12'd0, 8'(merge_id), 16'(merge_count)});
      clocks(urand(0, 4));
      u_bfm.rec_hold = 1'b0;
      end_volume(0);
      wait_done(v);
      check_volume(v, 1, 3);
      clocks(8);
      if (taken_records.size() != want.size())
        fail($sformatf("%0d lost-voxel records, expected %0d", taken_records.size(), want.size()));
      foreach (want[i]) begin
        if (i < taken_records.size() && taken_records[i] !== want[i])
          fail($sformatf("record %0d is %011x, expected %011x", i, taken_records[i], want[i]));
        $display("[%0d] record %0d: %011x", cycle, i, want[i]);
      end
      v++;
      taken_records.delete();
      run_volume(v++, 3, 2'(variant % 3), 3);
      if (taken_records.size() != 0) fail("record written in a volume without lost voxels");
    end
  endtask

  // One large event per pass with every AXI ready high: the rate at which voxels are taken
  task automatic scenario_rate();
    bit failed_all;
    int turnarounds;
    set_traffic(100, 100, 100, 2, 4, 4, 8);
    u_bfm.r_beat_pct = 100;
    vox_rate = 100;
    for (int variant = 0; variant < 2; variant++) begin
      int passes;
      passes = variant == 0 ? 3 : 4;
      set_shape(8'd64, 10'd64);
      cfg_mode = 2'd2;
      cfg_op = 2'(variant);
      cfg_passes = 5'(passes);
      cfg_events = 9'd1;
      clocks(4);
      rate_takes.delete();
      start_volume(variant);
      for (int k = 0; k < passes; k++) begin
        run_group(7, k, -1, failed_all);
        if (failed_all) fail("an event without a planned abort failed");
      end
      clocks(4);
      end_volume(0);
      wait_done(variant);
      check_volume(variant, 1, 1);
      for (int k = 0; k < passes; k++) begin
        real rate;
        rate = real'(rate_takes[k]) / real'(rate_takes[k] + rate_lost[k]);
        $display("rate: C = %0d pass %0d: first voxel taken after %0d clocks, then %0d voxels in %0d clocks, %.4f voxel per clock",
                 passes, k, rate_wait[k], rate_takes[k], rate_takes[k] + rate_lost[k], rate);
        // The last pass gives up one clock per output chunk to open it
        turnarounds = (k == passes - 1) ? voxels() / 256 : 0;
        if (rate_lost[k] > turnarounds + 2) begin
          fail($sformatf("pass %0d lost %0d clocks with a voxel offered, more than %0d turnarounds", k,
                         rate_lost[k], turnarounds));
        end
      end
    end
  endtask

  // An SLVERR on a B response, then on an R beat, of a middle pass
  task automatic scenario_slverr_middle_pass();
    int v;
    bit failed_all;
    set_traffic(70, 70, 60, 2, 80, 5, 80);
    set_shape(16, 16);
    v = 0;
    for (int variant = 0; variant < 2; variant++) begin
      int bricks[$];
      for (int i = 0; i < 256; i++) bricks.push_back(i);
      bricks.shuffle();
      cfg_mode = 2'd2;
      cfg_op = 2'd0;
      cfg_passes = 5'd4;
      cfg_events = 9'd3;
      clocks(4);
      start_volume(v);
      for (int k = 0; k < 4 && u_bfm.axi_err_pulses == 0; k++) begin
        if (k == 1 && variant == 0) u_bfm.b_err_index = u_bfm.aw_count + 5;
        if (k == 2 && variant == 1) begin
          u_bfm.r_err_index = u_bfm.ar_count + 5;
          u_bfm.r_err_beat = 3;
        end
        for (int e = 0; e < 3 && u_bfm.axi_err_pulses == 0; e++) begin
          run_group(bricks[e], k, -1, failed_all);
          if (failed_all) fail("an event without a planned abort failed");
        end
      end
      if (u_bfm.axi_err_pulses == 0) fail("no AXI error in the middle passes");
      clocks(urand(0, 4));
      end_volume(1);
      wait_done(v);
      check_volume(v, 0, 3);
      check_error_record();
      u_bfm.b_err_index = -1;
      u_bfm.r_err_index = -1;
      v++;
      run_volume(v++, 4, 2'd0, 3);
      run_volume(v++, 3, 2'd1, 2);
    end
  endtask

  // C = 3, one event per pass, with the pass-specific stimulus of one protocol case
  task automatic run_case(int volume, string name);
    // The attempts' outcomes are checked through the data
    /* verilator lint_off UNUSEDSIGNAL */
    bit aborted;
    /* verilator lint_on UNUSEDSIGNAL */
    cfg_mode = 2'd2;
    cfg_op = 2'd0;
    cfg_passes = 5'd3;
    cfg_events = 9'd1;
    clocks(4);
    start_volume(volume);
    case (name)
      "abort_wdata": begin
        u_bfm.b_err_index = u_bfm.aw_count;
        u_bfm.b_slow_index = u_bfm.aw_count;
        u_bfm.b_slow_latency = 150;
        u_bfm.w_hold_after_aw = u_bfm.aw_count + 1;
        u_bfm.w_hold_len = 40;
        run_event(5, 0, aborted);
      end
      "read_before_aw": begin
        abort_mode = ABORT_VOXEL;
        abort_value = 65;
        run_event(5, 0, aborted);
        u_bfm.aw_hold_until = cycle + 200;
        run_event(5, 0, aborted);
        run_event(5, 1, aborted);
        run_event(5, 2, aborted);
      end
      "last_pass_table_full": begin
        run_event(5, 0, aborted);
        run_event(5, 1, aborted);
        set_traffic(70, 70, 100, 2, 80, 300, 300);
        run_event(5, 2, aborted);
      end
      "retry_first_pass": begin
        u_bfm.b_slow_index = u_bfm.aw_count;
        u_bfm.b_slow_latency = 500;
        abort_mode = ABORT_AW;
        abort_value = 1;
        hold_at = 100;
        run_event(5, 0, aborted);
        run_event(5, 0, aborted);
        run_event(5, 1, aborted);
        run_event(5, 2, aborted);
      end
      "abort_at_rlast": begin
        run_event(5, 0, aborted);
        u_bfm.r_hold_index = u_bfm.ar_count + 1;
        u_bfm.r_hold_seen = 0;
        abort_mode = ABORT_CYCLE;
        hold_at = 100;
        run_event(5, 1, aborted);
        run_event(5, 1, aborted);
        run_event(5, 2, aborted);
      end
      "abort_during_issue": begin
        set_traffic(70, 70, 50, 2, 80, 5, 80);
        run_event(5, 0, aborted);
        abort_mode = ABORT_AR;
        abort_value = 3;
        hold_at = 20;
        run_event(5, 1, aborted);
        run_event(5, 1, aborted);
        run_event(5, 2, aborted);
      end
      "early_event_start": begin
        abort_mode = ABORT_VOXEL;
        abort_value = 0;
        run_event(5, 0, aborted);
        vox_pipe = 2000;
        run_event(5, 0, aborted);
        vox_pipe = PIPE;
        run_event(5, 1, aborted);
        run_event(5, 2, aborted);
      end
      "slverr_mid_rmw": begin
        run_event(5, 0, aborted);
        u_bfm.r_err_index = u_bfm.ar_count + 1;
        u_bfm.r_err_beat = 8;
        run_event(5, 1, aborted);
      end
      "read_error_queued": begin
        run_event(5, 0, aborted);
        if (volume % 4 == 2) run_event(5, 1, aborted);
        u_bfm.r_err_index = u_bfm.ar_count + urand(3, 6);
        u_bfm.r_err_delay = 600;
        u_bfm.r_err_beat = urand(0, 15);
        u_bfm.r_err_resp = (volume % 8 < 4) ? 2'b10 : 2'b11;
        u_bfm.aw_hold_until = cycle + 100_000;
        u_bfm.check_after_err = 1;
        queued_at_err = -1;
        run_event(5, (volume % 4 == 2) ? 2 : 1, aborted);
        u_bfm.aw_hold_until = 0;
        u_bfm.r_err_delay = 0;
        $display("[%0d] %0d chunks waited for their AW at the read error", cycle, queued_at_err);
        if (queued_at_err <= 0) fail("no chunk waited for its AW at the read error");
      end
      default: fail({"unknown case ", name});
    endcase
    clocks(urand(0, 4));
    end_volume(u_bfm.axi_err_pulses != 0);
    wait_done(volume);
    check_volume(volume, u_bfm.axi_err_pulses == 0, 1);
  endtask

  task automatic scenario_case(string name);
    int runs;
    set_traffic(70, 70, 60, 2, 80, 5, 80);
    if (name == "last_pass_table_full" || name == "abort_during_issue") set_shape(16, 64);
    else set_shape(16, 8);
    if (name == "read_error_queued") set_shape(16, 64);
    runs = (name == "abort_at_rlast") ? 7 : ((name == "read_error_queued") ? 4 : 1);
    for (int r = 0; r < runs; r++) begin
      r_hold_offset = r - 3;
      run_case(2 * r, name);
      u_bfm.r_hold_index = -1;
      if (name == "abort_wdata" || name == "slverr_mid_rmw" || name == "read_error_queued") begin
        check_error_record();
        foreach (u_bfm.aw_after_err[i]) begin
          if (u_bfm.aw_after_err[i] == u_bfm.err_addr) fail($sformatf("AW to %08x after its read error", u_bfm.err_addr));
        end
        u_bfm.b_err_index = -1;
        u_bfm.b_slow_index = -1;
        u_bfm.r_err_index = -1;
        u_bfm.w_hold_after_aw = -1;
        u_bfm.check_after_err = 0;
      end
      set_traffic(70, 70, 60, 2, 80, 5, 80);
      run_volume(2 * r + 1, 3, 0, 1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "operators";
    if (!$value$plusargs("test=%s", test_name)) test_name = {"cmp_", scenario};
    trace_rate = $test$plusargs("trace_rate");
    void'($urandom(seed));
    $display("tb_cmp_cpd: scenario %s, seed %0d", scenario, seed);
    u_bfm.set_defaults();
    u_bfm.seed_random(seed);
    u_bfm.test_name = test_name;

    failed = 0;
    cycle = 0;
    u_bfm.aw_count = 0;
    u_bfm.w_bursts = 0;
    u_bfm.ar_count = 0;
    u_bfm.b_count = 0;
    u_bfm.r_beat_pct = 80;
    u_bfm.aw_hold_until = 0;
    u_bfm.w_hold_until = 0;
    u_bfm.w_hold_after_aw = -1;
    u_bfm.w_hold_len = 0;
    u_bfm.b_err_index = -1;
    u_bfm.b_slow_index = -1;
    u_bfm.b_slow_latency = 0;
    u_bfm.r_err_index = -1;
    u_bfm.r_err_beat = 0;
    u_bfm.r_hold_index = -1;
    u_bfm.r_hold_cycle = 0;
    r_hold_offset = 0;
    vox_pipe = PIPE;
    vox_rate = 85;
    abort_mode = ABORT_NONE;
    abort_value = 0;
    hold_at = -1;
    lose_at = -1;
    last_start = 0;
    next_id = 8'($urandom);
    u_bfm.rec_count = 0;
    tap_count = 0;
    tap_late = 0;
    tap_err_cycle = -1;
    tap_last_pass = 0;
    u_bfm.done_count = 0;
    u_bfm.hdr_addr = 32'hffffffff;
    u_bfm.err_cycle = -1;
    u_bfm.last_b_cycle = 0;
    cfg_mode = 2'd2;
    cfg_op = 2'd0;
    cfg_passes = 5'd3;
    cfg_events = 9'd1;
    cfg_lines = 8'd16;
    cfg_nappes = 10'd8;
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

    if (scenario == "operators") scenario_operators();
    else if (scenario == "retries") scenario_retries();
    else if (scenario == "last_group_fails") scenario_last_group_fails();
    else if (scenario == "slverr_middle_pass") scenario_slverr_middle_pass();
    else if (scenario == "lost_voxels") scenario_lost_voxels();
    else if (scenario == "lost_voxel_record") scenario_lost_voxel_record();
    else if (scenario == "rate") scenario_rate();
    else scenario_case(scenario);

    clocks(20);
    if (!failed) $display("PASS %s", test_name);
    $finish;
  end

endmodule
