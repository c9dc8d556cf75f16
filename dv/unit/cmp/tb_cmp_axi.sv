// Memory writer burst unit testbench

// The monitors keep their bookkeeping in variables updated at the clock edge
/* verilator lint_off BLKSEQ */

module tb_cmp_axi;

  localparam int WATCHDOG = 1_000_000;
  localparam int WAIT_LIMIT = 5_000;
  localparam int HOLD_LONG = 1_000_000;
  localparam int RUNS = 16;
  localparam int REC_LIMIT = 64;
  localparam int CLEAN_CHUNKS = 8;
  localparam int B_DELAYS = 8;
  localparam int B_EARLIEST = 12;
  localparam int AW_HOLD_MAX = 40;

  // Design ports
  logic clk;
  logic rst_n;
  logic [23:0] cmp_vol_block;
  logic cmp_vol_clear;
  logic cmp_slot_free;
  logic [1:0] cmp_slot_fill;
  logic cmp_slot_close;
  logic cmp_slot_header;
  logic [15:0] cmp_slot_block;
  logic [7:0] cmp_slot_id;
  logic [15:0] cmp_slot_mask;
  logic cmp_buf_wr_en;
  logic [5:0] cmp_buf_wr_addr;
  logic [127:0] cmp_buf_wr_data;
  logic cmp_err_ext;
  logic cmp_err;
  logic cmp_err_pulse;
  logic cmp_axi_idle;
  logic cmp_hdr_done;
  logic cmp_rec_valid;
  logic cmp_rec_ready;
  logic [43:0] cmp_rec_data;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [127:0] m_axi_wdata;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  // Memory model ports that this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic env_vox_valid;
  logic [7:0] env_vox_data;
  logic [8:0] env_vox_nappe;
  logic [6:0] env_vox_line;
  logic [7:0] env_vox_evt_id;
  logic env_vox_last;
  logic m_axi_arready;
  logic m_axi_rvalid;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .cmp_slot_id    (cmp_slot_id),
      .cmp_slot_mask  (cmp_slot_mask),
      .cmp_buf_wr_en  (cmp_buf_wr_en),
      .cmp_buf_wr_addr(cmp_buf_wr_addr),
      .cmp_buf_wr_data(cmp_buf_wr_data),
      .cmp_err_ext    (cmp_err_ext),
      .cmp_err        (cmp_err),
      .cmp_err_pulse  (cmp_err_pulse),
      .cmp_axi_idle   (cmp_axi_idle),
      .cmp_hdr_done   (cmp_hdr_done),
      .cmp_rec_valid  (cmp_rec_valid),
      .cmp_rec_ready  (cmp_rec_ready),
      .cmp_rec_data   (cmp_rec_data),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp)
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
      .cmp_axi_err   (cmp_err_pulse),
      .cmp_vol_done  (cmp_vol_clear),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (8'd15),
      .m_axi_awsize  (3'd4),
      .m_axi_awburst (2'b01),
      .m_axi_awcache (4'b0011),
      .m_axi_awprot  (3'b000),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (16'hffff),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (1'b0),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (4'd0),
      .m_axi_araddr  (32'd0),
      .m_axi_arlen   (8'd15),
      .m_axi_arsize  (3'd4),
      .m_axi_arburst (2'b01),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (1'b1),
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

  // The compounding engine's error flag, high from its first error to the volume's clear
  bit ext_flag;
  bit ext_on_b_error;
  assign cmp_err_ext = ext_flag || (ext_on_b_error && m_axi_bvalid && m_axi_bresp[1]);

  // Chunks of the volume being run: expected bytes, and whether their AW was presented
  bit [7:0] chunk_data[bit [31:0]][256];
  int chunk_closed[bit [31:0]];
  int chunk_shown[bit [31:0]];
  bit [31:0] hdr_addr;
  bit [23:0] next_block;

  // Error timing: the clock from which the unit must present no chunk's AW
  int ext_cycle;
  int own_err_cycle;
  int stop_cycle;
  int pulses;
  int hdr_done_count;
  logic [43:0] records[$];
  int rec_cycles[$];
  bit aw_pending;

  // Counts over the whole test
  int killed_total;
  int late_closed_total;
  int written_total;
  int aw_before_error;
  int aw_with_error;
  int aw_issued_at_error;
  int aw_dropped;

  // Nothing of its own to print on a failure
  task automatic show_state();
  endtask

  `include "tb_cmp_common.svh"

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  // The compounding engine's flag is seen in its first clock. The unit's own
  // error is seen in the clock after the B response, as its record is offered.
  function automatic void note_stop(int at);
    if (stop_cycle < 0 || at < stop_cycle) stop_cycle = at;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending = 0;
    end else begin
      if (cmp_err_ext && ext_cycle < 0) begin
        ext_cycle = cycle;
        note_stop(cycle);
      end
      if (m_axi_bvalid && m_axi_bresp[1] && own_err_cycle < 0) begin
        own_err_cycle = cycle;
        note_stop(cycle + 1);
      end

      // Every AW but the header's is presented before the stop, or never
      if (m_axi_awvalid && !aw_pending) begin
        if (!chunk_closed.exists(m_axi_awaddr)) begin
          fail($sformatf("AW to %08x, which no chunk was closed for", m_axi_awaddr));
        end else if (chunk_shown.exists(m_axi_awaddr)) begin
          fail($sformatf("second AW to %08x", m_axi_awaddr));
        end else begin
          chunk_shown[m_axi_awaddr] = cycle;
          if (m_axi_awaddr != hdr_addr && stop_cycle >= 0 && cycle > stop_cycle) begin
            fail($sformatf("AW to %08x presented at %0d, after the error seen at %0d", m_axi_awaddr,
                           cycle, stop_cycle));
          end
        end
      end
      aw_pending = m_axi_awvalid && !m_axi_awready;

      if (cmp_err_pulse) pulses++;
      if (cmp_rec_valid && cmp_rec_ready) begin
        records.push_back(cmp_rec_data);
        rec_cycles.push_back(cycle);
      end
      if (cmp_hdr_done) hdr_done_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // Writer model
  // ---------------------------------------------------------------------------

  task automatic clocks(int n);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic bit [31:0] chunk_addr(bit header, bit [15:0] block);
    bit [23:0] at;
    at = header ? cmp_vol_block : cmp_vol_block + 24'd1 + {8'd0, block};
    return {at, 8'd0};
  endfunction

  // Fill a free slot beat by beat and close it with the last beat
  task automatic close_chunk(bit header, bit [15:0] block, bit [15:0] mask, bit [7:0] id);
    bit [31:0] addr;
    bit [1:0] slot;
    int start;
    start = cycle;
    while (!cmp_slot_free) begin
      clocks(1);
      if (cycle - start > WAIT_LIMIT) fail("no free slot");
    end
    addr = chunk_addr(header, block);
    slot = cmp_slot_fill;
    for (int beat = 0; beat < 16; beat++) begin
      bit [127:0] data;
      data = {$urandom, $urandom, $urandom, $urandom};
      cmp_buf_wr_en = 1'b1;
      cmp_buf_wr_addr = {slot, 4'(beat)};
      cmp_buf_wr_data = data;
      for (int b = 0; b < 16; b++) chunk_data[addr][beat*16+b] = mask[beat] ? data[b*8+:8] : 8'd0;
      if (beat == 15) begin
        cmp_slot_close = 1'b1;
        cmp_slot_header = header;
        cmp_slot_block = block;
        cmp_slot_id = id;
        cmp_slot_mask = mask;
        chunk_closed[addr] = cycle;
      end
      clocks(1);
    end
    cmp_buf_wr_en = 1'b0;
    cmp_slot_close = 1'b0;
    cmp_slot_header = 1'b0;
  endtask

  task automatic wait_idle(string what);
    int start;
    start = cycle;
    while (!cmp_axi_idle) begin
      clocks(1);
      if (cycle - start > WAIT_LIMIT) fail($sformatf("unit not idle %0d clocks after %s", WAIT_LIMIT, what));
    end
  endtask

  task automatic release_bus();
    u_bfm.aw_hold_until = 0;
    u_bfm.w_hold_until = 0;
    u_bfm.aw_hold_left = 0;
    u_bfm.aw_hold_after_err = 0;
  endtask

  // Every volume in its own area, so that no chunk lands on an earlier one
  task automatic start_volume();
    cmp_vol_block = next_block;
    next_block += 24'h001000;
    hdr_addr = {cmp_vol_block, 8'd0};
    u_bfm.new_volume(hdr_addr);
    chunk_data.delete();
    chunk_closed.delete();
    chunk_shown.delete();
    ext_cycle = -1;
    own_err_cycle = -1;
    stop_cycle = -1;
    pulses = 0;
    hdr_done_count = 0;
    records.delete();
    rec_cycles.delete();
    clocks(2);
  endtask

  // Header last, then the clear that gbf_cmp gives a clock after the header's B
  task automatic end_volume();
    int start;
    close_chunk(1'b1, 16'd0, 16'h000d, 8'd0);
    start = cycle;
    while (hdr_done_count == 0) begin
      clocks(1);
      if (cycle - start > WAIT_LIMIT) fail("header never completed");
    end
    cmp_vol_clear = 1'b1;
    clocks(1);
    cmp_vol_clear = 1'b0;
    ext_flag = 1'b0;
    ext_on_b_error = 1'b0;
    clocks(1);
    if (cmp_err) fail("error flag still set after the clear");
    if (hdr_done_count != 1) fail($sformatf("%0d header completions", hdr_done_count));
    if (u_bfm.hdr_aw_count != 1) fail($sformatf("header written %0d times", u_bfm.hdr_aw_count));
    if (u_bfm.w_bursts != u_bfm.aw_count) fail($sformatf("%0d W bursts for %0d AWs", u_bfm.w_bursts, u_bfm.aw_count));
    if (u_bfm.b_count != u_bfm.aw_count) fail($sformatf("%0d B responses for %0d AWs", u_bfm.b_count, u_bfm.aw_count));
  endtask

  // Every presented chunk is in memory unless its own B failed, and no other chunk is
  task automatic check_memory(output int written, output int killed);
    written = 0;
    killed = 0;
    foreach (chunk_closed[addr]) begin
      if (chunk_shown.exists(addr)) begin
        if (own_err_cycle >= 0 && addr == u_bfm.err_addr) continue;
        for (int i = 0; i < 256; i++) begin
          if (!u_bfm.mem.exists(addr + i) || u_bfm.mem[addr+i] !== chunk_data[addr][i]) begin
            fail($sformatf("chunk %08x byte %0d: got %02x expected %02x", addr, i,
                           u_bfm.mem.exists(addr + i) ? u_bfm.mem[addr+i] : 8'hxx, chunk_data[addr][i]));
          end
        end
        if (addr != hdr_addr) written++;
      end else begin
        if (u_bfm.mem.exists(addr)) fail($sformatf("killed chunk %08x is in memory", addr));
        killed++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // The compounding engine raises its error while chunks wait here: for its
  // own read error with AW held or W held, in the clock of this unit's own
  // SLVERR, and after this unit's own error
  task automatic run_error_volume(int run);
    int variant;
    int first;
    int more;
    int written;
    int killed;
    int late;
    bit [15:0] block;
    bit [7:0] id;
    variant = run % 4;
    block = 16'd0;
    id = 8'($urandom);
    u_bfm.aw_ready_pct = urand(40, 100);
    u_bfm.w_ready_pct = urand(40, 100);
    u_bfm.b_lat_min = 1;
    u_bfm.b_lat_max = urand(2, 60);
    u_bfm.b_err_resp = (urand(0, 1) == 1) ? 2'b11 : 2'b10;
    start_volume();
    $display("[%0d] run %0d, variant %0d, volume block %06x", cycle, run, variant, cmp_vol_block);

    // Chunks written before the error
    first = urand(0, 3);
    for (int i = 0; i < first; i++) close_chunk(1'b0, block++, 16'($urandom), id);

    // Hold the bus so that chunks wait, and raise the error
    case (variant)
      0: u_bfm.aw_hold_until = HOLD_LONG;
      1: begin
        u_bfm.w_hold_until = HOLD_LONG;
        u_bfm.aw_ready_pct = urand(20, 60);
      end
      2: begin
        ext_on_b_error = 1'b1;
        u_bfm.b_err_index = u_bfm.aw_count;
        u_bfm.aw_hold_after_err = HOLD_LONG;
      end
      default: begin
        u_bfm.b_err_index = u_bfm.aw_count;
        u_bfm.aw_hold_after_err = HOLD_LONG;
      end
    endcase
    more = 0;
    for (int i = urand(2, 4); i > 0 && cmp_slot_free; i--) begin
      close_chunk(1'b0, block++, 16'($urandom), id);
      more++;
    end
    if (variant >= 2) begin
      while (own_err_cycle < 0) begin
        clocks(1);
        if (cycle > WATCHDOG) fail("no error response");
      end
    end
    if (variant != 2) clocks(urand(0, 20));
    ext_flag = 1'b1;

    // A chunk that closes as the error comes, and one after it, are killed too
    late = 0;
    clocks(urand(0, 2));
    for (int i = 0; i < 2 && cmp_slot_free; i++) begin
      close_chunk(1'b0, block++, 16'($urandom), id);
      late++;
    end
    clocks(urand(0, 30));
    if (!cmp_err) fail("error flag not raised");
    release_bus();
    if (urand(0, 1) == 1) begin
      close_chunk(1'b0, block++, 16'($urandom), id);
      late++;
    end
    wait_idle("the error");

    // One record and one pulse for the unit's own error only, when it came first
    if (variant == 3) begin
      bit [7:0] want_type;
      want_type = u_bfm.b_err_resp[0] ? 8'h41 : 8'h40;
      if (pulses != 1 || records.size() != 1) begin
        fail($sformatf("%0d pulses and %0d records for the unit's own error", pulses, records.size()));
      end else begin
        if (records[0][43:36] != want_type || records[0][15:0] != u_bfm.err_addr[23:8] ||
            records[0][23:16] != id) begin
          fail($sformatf("record %011x for the error at %08x", records[0], u_bfm.err_addr));
        end
        if (rec_cycles[0] - own_err_cycle > REC_LIMIT) fail("record later than 64 clocks");
        if (u_bfm.rec_last !== records[0] || u_bfm.rec_cycle != rec_cycles[0]) fail("the memory model saw another record");
      end
    end else if (pulses != 0 || records.size() != 0) begin
      fail($sformatf("%0d pulses and %0d records after the compounding engine's error", pulses,
                     records.size()));
    end

    end_volume();
    check_memory(written, killed);
    $display("[%0d] run %0d: %0d chunks written, %0d killed (%0d closed after the error), record count %0d",
             cycle, run, written, killed, late, records.size());
    if (variant == 0 && killed < more - 1 + late) fail("chunks waiting for AW were not killed");
    killed_total += killed;
    late_closed_total += late;
    written_total += written;
    u_bfm.b_err_index = -1;
  endtask

  // A volume with no error afterwards writes every chunk
  task automatic run_clean_volume(int run);
    int written;
    int killed;
    u_bfm.aw_ready_pct = urand(40, 100);
    u_bfm.w_ready_pct = urand(40, 100);
    u_bfm.b_lat_max = urand(2, 60);
    start_volume();
    for (int i = 0; i < CLEAN_CHUNKS; i++) close_chunk(1'b0, 16'(i), 16'($urandom), 8'($urandom));
    wait_idle("the last chunk");
    end_volume();
    check_memory(written, killed);
    if (killed != 0 || pulses != 0 || records.size() != 0) begin
      fail($sformatf("clean volume: %0d killed, %0d pulses, %0d records", killed, pulses, records.size()));
    end
    $display("[%0d] run %0d: clean volume of %0d chunks written, header done at %0d", cycle, run,
             written, u_bfm.done_cycle);
  endtask

  task automatic scenario_cpd_error();
    for (int run = 0; run < RUNS; run++) begin
      run_error_volume(run);
      run_clean_volume(run);
    end
    $display("cpd_error: %0d runs, %0d chunks written, %0d killed, %0d of them closed after the error",
             RUNS, written_total, killed_total, late_closed_total);
    if (killed_total == 0 || late_closed_total == 0) fail("no chunk was killed");
  endtask

  // The B error of one burst is released a set number of clocks after the next chunk starts to
  // fill, so that over the runs it falls before, in and after the clock in which that chunk's AW
  // is issued
  task automatic run_aw_at_error_volume(int run);
    int base;
    int start;
    int delay;
    int hold;
    int offset;
    bit [7:0] first_id;
    bit [7:0] late_id;
    bit [15:0] first_mask;
    bit [15:0] late_mask;
    bit [31:0] first_addr;
    bit [31:0] late_addr;
    bit [31:0] after_addr;
    bit [7:0] want_type;
    bit late_shown;

    // Set up a memory that answers at once
    u_bfm.aw_ready_pct = 100;
    u_bfm.w_ready_pct = 100;
    u_bfm.b_lat_min = 1;
    u_bfm.b_lat_max = 1;
    u_bfm.b_err_resp = (urand(0, 1) == 1) ? 2'b11 : 2'b10;
    case (urand(0, 2))
      0: u_bfm.b_next_resp = 2'b00;
      1: u_bfm.b_next_resp = 2'b10;
      default: u_bfm.b_next_resp = 2'b11;
    endcase
    delay = B_EARLIEST + run % B_DELAYS;
    start_volume();
    $display("[%0d] run %0d: B error %0d clocks after the next chunk starts, its own B response %0d", cycle,
             run, delay, u_bfm.b_next_resp);

    // Write the first chunk and keep its B error back
    base = u_bfm.aw_count;
    u_bfm.b_err_index = base;
    u_bfm.b_err_hold = 1;
    first_id = 8'($urandom);
    late_id = first_id + 8'd1;
    first_mask = 16'($urandom);
    late_mask = 16'($urandom);
    first_addr = chunk_addr(1'b0, 16'd0);
    late_addr = chunk_addr(1'b0, 16'd1);
    after_addr = chunk_addr(1'b0, 16'd2);
    close_chunk(1'b0, 16'd0, first_mask, first_id);
    start = cycle;
    while (u_bfm.aw_count <= base || u_bfm.w_bursts <= base) begin
      clocks(1);
      if (cycle - start > WAIT_LIMIT) fail("first chunk not written");
    end

    // Close the next chunk with AWREADY low, and release the error meanwhile
    u_bfm.aw_hold_until = HOLD_LONG;
    fork
      begin
        clocks(delay);
        u_bfm.b_err_hold = 0;
      end
    join_none
    close_chunk(1'b0, 16'd1, late_mask, late_id);
    while (own_err_cycle < 0) begin
      clocks(1);
      if (cycle > WATCHDOG) fail("no error response");
    end

    // Hold AWREADY low for a random time after the error
    hold = urand(1, AW_HOLD_MAX);
    u_bfm.aw_hold_until = cycle + hold;

    // Close one more chunk, which must be dropped
    clocks(urand(0, 2));
    if (cmp_slot_free) close_chunk(1'b0, 16'd2, 16'($urandom), late_id);
    wait_idle("the error");

    // Classify the chunk closed before the error
    late_shown = chunk_shown.exists(late_addr);
    offset = late_shown ? chunk_shown[late_addr] - own_err_cycle : 0;
    if (!late_shown) aw_dropped++;
    else if (offset < 0) aw_before_error++;
    else if (offset == 0) aw_with_error++;
    else aw_issued_at_error++;
    $display("[%0d] run %0d: error seen at %0d, next AW %s, AWREADY low for %0d clocks after the error", cycle,
             run, own_err_cycle, late_shown ? $sformatf("presented at %0d", chunk_shown[late_addr]) : "dropped", hold);

    // Check the drain: every presented burst accepted, written and answered
    if (u_bfm.aw_count != base + 1 + int'(late_shown)) begin
      fail($sformatf("%0d AWs accepted at idle, %0d presented", u_bfm.aw_count - base, 1 + int'(late_shown)));
    end
    if (u_bfm.w_bursts != u_bfm.aw_count) fail($sformatf("%0d W bursts for %0d AWs at idle", u_bfm.w_bursts, u_bfm.aw_count));
    if (u_bfm.b_count != u_bfm.aw_count) fail($sformatf("%0d B responses for %0d AWs at idle", u_bfm.b_count, u_bfm.aw_count));
    if (chunk_shown.exists(after_addr)) fail("AW presented for the chunk closed after the error");

    // Check one record, for the first error only
    want_type = u_bfm.b_err_resp[0] ? 8'h41 : 8'h40;
    if (u_bfm.err_addr != first_addr) fail($sformatf("first error at %08x, expected %08x", u_bfm.err_addr, first_addr));
    if (pulses != 1 || records.size() != 1) begin
      fail($sformatf("%0d pulses and %0d records for one error", pulses, records.size()));
    end else begin
      if (records[0][43:36] != want_type || records[0][15:0] != first_addr[23:8] || records[0][23:16] != first_id) begin
        fail($sformatf("record %011x, expected type %02x block %04x event %02x", records[0], want_type,
                       first_addr[23:8], first_id));
      end
      if (rec_cycles[0] - own_err_cycle > REC_LIMIT) fail("record later than 64 clocks");
    end

    // Check memory: the burst issued with the error holds its data when its B was OKAY
    end_volume();
    if (u_bfm.mem.exists(first_addr)) fail("chunk with the error response is in memory");
    if (late_shown && u_bfm.b_next_resp == 2'b00) begin
      for (int i = 0; i < 256; i++) begin
        if (!u_bfm.mem.exists(late_addr + i) || u_bfm.mem[late_addr+i] !== chunk_data[late_addr][i]) begin
          fail($sformatf("chunk %08x byte %0d: got %02x expected %02x", late_addr, i,
                         u_bfm.mem.exists(late_addr + i) ? u_bfm.mem[late_addr+i] : 8'hxx, chunk_data[late_addr][i]));
        end
      end
    end
    if (!late_shown && u_bfm.mem.exists(late_addr)) fail("dropped chunk is in memory");
    if (u_bfm.mem.exists(after_addr)) fail("chunk closed after the error is in memory");
    u_bfm.b_err_index = -1;
    u_bfm.b_next_resp = 2'b00;
    release_bus();
  endtask

  task automatic scenario_aw_at_b_error();
    for (int run = 0; run < RUNS; run++) begin
      run_aw_at_error_volume(run);
      run_clean_volume(run);
    end
    $display("aw_at_b_error: %0d runs, next AW presented before the error %0d, with it %0d, from the clock after it %0d, dropped %0d",
             RUNS, aw_before_error, aw_with_error, aw_issued_at_error, aw_dropped);
    if (aw_issued_at_error == 0) fail("no AW was issued in the clock of the B error");
    if (aw_with_error == 0) fail("no AW was presented in the clock of the B error");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "cpd_error";
    if (!$value$plusargs("test=%s", test_name)) test_name = {"cmp_axi_", scenario};
    void'($urandom(seed));
    $display("tb_cmp_axi: scenario %s, seed %0d", scenario, seed);
    u_bfm.seed_random(seed);
    u_bfm.set_defaults();
    u_bfm.test_name = test_name;
    u_bfm.check_shape = 1;

    failed = 0;
    cycle = 0;
    killed_total = 0;
    late_closed_total = 0;
    written_total = 0;
    aw_before_error = 0;
    aw_with_error = 0;
    aw_issued_at_error = 0;
    aw_dropped = 0;
    ext_flag = 1'b0;
    ext_on_b_error = 1'b0;
    cmp_vol_block = 24'd0;
    cmp_vol_clear = 1'b0;
    cmp_slot_close = 1'b0;
    cmp_slot_header = 1'b0;
    cmp_slot_block = 16'd0;
    cmp_slot_id = 8'd0;
    cmp_slot_mask = 16'd0;
    cmp_buf_wr_en = 1'b0;
    cmp_buf_wr_addr = 6'd0;
    cmp_buf_wr_data = 128'd0;
    ext_cycle = -1;
    own_err_cycle = -1;
    stop_cycle = -1;
    next_block = 24'h100000;
    rst_n = 1'b0;
    #23;
    rst_n = 1'b1;
    clocks(3);

    if (scenario == "cpd_error") scenario_cpd_error();
    else if (scenario == "aw_at_b_error") scenario_aw_at_b_error();
    else fail({"unknown scenario ", scenario});

    clocks(20);
    if (!failed) $display("PASS %s", test_name);
    $finish;
  end

endmodule
