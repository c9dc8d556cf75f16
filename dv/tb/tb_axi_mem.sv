// AXI4 memory model
`timescale 1ps / 1ps

module tb_axi_mem #(
    parameter bit TRACK = 1'b1
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         awvalid,
    output reg          awready,
    input  wire [  3:0] awid,
    input  wire [ 31:0] awaddr,
    input  wire [  7:0] awlen,
    input  wire [  2:0] awsize,
    input  wire [  1:0] awburst,
    input  wire [  3:0] awcache,
    input  wire [  2:0] awprot,
    input  wire         wvalid,
    output reg          wready,
    input  wire [127:0] wdata,
    input  wire [ 15:0] wstrb,
    input  wire         wlast,
    output reg          bvalid,
    input  wire         bready,
    output reg  [  3:0] bid,
    output reg  [  1:0] bresp,
    input  wire         arvalid,
    output reg          arready,
    input  wire [  3:0] arid,
    input  wire [ 31:0] araddr,
    input  wire [  7:0] arlen,
    input  wire [  2:0] arsize,
    input  wire [  1:0] arburst,
    input  wire [  3:0] arcache,
    input  wire [  2:0] arprot,
    output reg          rvalid,
    input  wire         rready,
    output reg  [  3:0] rid,
    output reg  [127:0] rdata,
    output reg  [  1:0] rresp,
    output reg          rlast
);
  import tb_pkg::*;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [7:0] BURST_LEN = 8'd15;
  localparam bit [2:0] BURST_SIZE = 3'd4;
  localparam bit [1:0] INCR = 2'b01;

  typedef struct {
    bit [3:0] id;
    bit [31:0] address;
    int beats;
    int index;
    bit [1:0] resp;
    int delay;
  } write_t;

  typedef struct {
    bit [127:0] data;
    bit [15:0] strobe;
    bit last;
  } beat_t;

  typedef struct {
    bit [3:0] id;
    bit [31:0] address;
    bit [1:0] resp;
    int index;
    longint due;
  } response_t;

  typedef struct {
    bit [3:0] id;
    bit [31:0] address;
    int beats;
    int next_beat;
    longint due;
    int index;
    bit [1:0] resp;
  } read_t;

  // Knobs
  int backpressure = 0;
  int b_latency_min = 1;
  int b_latency_max = 24;
  int r_latency_min = 2;
  int r_latency_max = 40;
  int max_outstanding = 16;
  bit interleave = 1'b0;
  bit clear_on_reset = 1'b1;
  bit expect_violations = 1'b0;
  bit [1:0] inject[int];
  bit [1:0] inject_read[int];

  // Error responses by volume and write burst within it, with extra B latency, and the volume
  // buffers whose header write ends the count of a volume
  bit [1:0] inject_volume[longint];
  int inject_delay[longint];
  bit [31:0] header_base = 0;
  bit [31:0] header_stride = 0;
  int header_ring = 0;
  int volume_index;
  int volume_burst;

  // Sparse memory of 16-byte words
  bit [127:0] memory[bit [27:0]];

  // Channel state
  write_t write_wait[$];
  beat_t write_beats[$];
  response_t responses[$];
  response_t response_now;
  read_t reads[$];
  int read_now;
  int block_writes[bit [23:0]];
  int writes_open;
  int bursts_written;
  int bursts_read;

  // Completed write bursts for the scoreboard, and statistics
  done_t done[$];
  int violations;
  int ready_low;
  int ready_total;
  int b_reordered;
  int r_reordered;
  int reads_done;
  int max_writes_open;
  int max_reads_open;

  function automatic void violation(string message);
    if (TRACK && design_idle) return;
    violations++;
    if (!expect_violations) error({"AXI4 ", message});
  endfunction

  function automatic bit pick_ready();
    return $urandom_range(0, 99) >= backpressure;
  endfunction

  // Oldest entry of each ID that is due, one of them at random
  function automatic int pick_response();
    int candidates[$];
    bit [15:0] seen;
    seen = '0;
    foreach (responses[index]) begin
      if (seen[responses[index].id]) continue;
      seen[responses[index].id] = 1'b1;
      if (responses[index].due <= core_cycle) candidates.push_back(index);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size() - 1)];
  endfunction

  function automatic int pick_read();
    int candidates[$];
    bit [15:0] seen;
    seen = '0;
    foreach (reads[index]) begin
      if (seen[reads[index].id]) continue;
      seen[reads[index].id] = 1'b1;
      if (reads[index].due <= core_cycle) candidates.push_back(index);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size() - 1)];
  endfunction

  function automatic bit [127:0] read_word(bit [27:0] word_address);
    if (memory.exists(word_address)) return memory[word_address];
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Forget every transaction
  function automatic void clear();
    write_wait.delete();
    write_beats.delete();
    responses.delete();
    reads.delete();
    block_writes.delete();
    done.delete();
    writes_open = 0;
    bursts_written = 0;
    bursts_read = 0;
    read_now = -1;
    volume_index = 0;
    volume_burst = 0;
    response_now.id = 0;
    if (clear_on_reset) memory.delete();
  endfunction

  function automatic bit header_address(bit [31:0] address);
    bit [31:0] offset;
    if (header_stride == 0 || address < header_base) return 1'b0;
    offset = address - header_base;
    return offset % header_stride == 0 && offset / header_stride < 32'(header_ring);
  endfunction

  // Check the fields every burst of the design must have
  function automatic void check_burst(string channel, bit [31:0] address, bit [7:0] length,
                                      bit [2:0] size, bit [1:0] burst);
    if (length != BURST_LEN || size != BURST_SIZE || burst != INCR)
      violation($sformatf("%s burst at %08h has len %0d size %0d burst %0d, expected 15, 4, INCR",
                          channel, address, length, size, burst));
    if (address[7:0] != 8'h00)
      violation($sformatf("%s burst at %08h is not 256-byte aligned", channel, address));
  endfunction

  // Sample every channel at the rising edge and drive 1 ps later
  initial begin
    bit b_busy;
    bit r_busy;
    bit aw_taken;
    bit w_taken;
    bit b_taken;
    bit ar_taken;
    bit r_taken;
    bit next_bvalid;
    bit [3:0] next_bid;
    bit [1:0] next_bresp;
    bit next_rvalid;
    bit [3:0] next_rid;
    bit [127:0] next_rdata;
    bit [1:0] next_rresp;
    bit next_rlast;
    void'($urandom(plusarg_seed() * 7 + 1));
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    b_busy = 1'b0;
    r_busy = 1'b0;
    violations = 0;
    clear();
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        if (write_wait.size() + responses.size() + reads.size() + writes_open > 0 || b_busy)
          $display("[%0d] memory: %0d writes and %0d reads abandoned by reset", core_cycle,
                   writes_open, reads.size());
        clear();
        b_busy = 1'b0;
        r_busy = 1'b0;
        #1;
        awready = 1'b0;
        wready = 1'b0;
        bvalid = 1'b0;
        arready = 1'b0;
        rvalid = 1'b0;
        rlast = 1'b0;
        continue;
      end
      aw_taken = awvalid === 1'b1 && awready;
      w_taken = wvalid === 1'b1 && wready;
      b_taken = b_busy && bready === 1'b1;
      ar_taken = arvalid === 1'b1 && arready;
      r_taken = r_busy && rready === 1'b1;

      // Read address, checked against writes still open on the block
      if (ar_taken) begin
        read_t request;
        check_burst("read", araddr, arlen, arsize, arburst);
        if (block_writes.exists(araddr[31:8]) && block_writes[araddr[31:8]] > 0)
          violation($sformatf("read of %08h issued before the B response of a write to it",
                              araddr));
        request.id = arid;
        request.address = araddr;
        request.beats = int'(arlen) + 1;
        request.next_beat = 0;
        request.due = core_cycle + as_cycles($urandom_range(r_latency_min, r_latency_max));
        request.index = bursts_read++;
        request.resp = inject_read.exists(request.index) ? inject_read[request.index] : OKAY;
        reads.push_back(request);
        if (reads.size() > max_reads_open) max_reads_open = reads.size();
        if (reads.size() > max_outstanding)
          violation($sformatf("%0d reads outstanding, at most %0d allowed", reads.size(),
                              max_outstanding));
      end

      // Write address
      if (aw_taken) begin
        write_t request;
        check_burst("write", awaddr, awlen, awsize, awburst);
        request.id = awid;
        request.address = awaddr;
        request.beats = int'(awlen) + 1;
        request.index = bursts_written++;
        request.resp = inject.exists(request.index) ? inject[request.index] : OKAY;
        request.delay = 0;

        // Count the bursts of each volume up to its header
        if (header_address(awaddr)) begin
          volume_index++;
          volume_burst = 0;
        end else begin
          longint key;
          key = longint'(volume_index) * 65536 + longint'(volume_burst);
          if (inject_volume.exists(key)) begin
            request.resp = inject_volume[key];
            request.delay = inject_delay[key];
            $display("[%0d] memory: write burst %0d of volume %0d at %08h will get %s %0d clocks late",
                     core_cycle, volume_burst, volume_index, awaddr,
                     request.resp == 2'b11 ? "DECERR" : "SLVERR", request.delay);
          end
          volume_burst++;
        end
        write_wait.push_back(request);
        if (block_writes.exists(awaddr[31:8])) block_writes[awaddr[31:8]]++;
        else block_writes[awaddr[31:8]] = 1;
        writes_open++;
        if (writes_open > max_writes_open) max_writes_open = writes_open;
        if (writes_open > max_outstanding)
          violation($sformatf("%0d writes outstanding, at most %0d allowed", writes_open,
                              max_outstanding));
      end

      // Write data
      if (w_taken) begin
        beat_t beat;
        beat.data = wdata;
        beat.strobe = wstrb;
        beat.last = wlast;
        if (wstrb != 16'hFFFF) violation($sformatf("write strobes %04h are not full", wstrb));
        write_beats.push_back(beat);
      end

      // Write response
      if (b_taken) begin
        done_t entry;
        b_busy = 1'b0;
        block_writes[response_now.address[31:8]]--;
        writes_open--;
        entry.address = response_now.address;
        entry.resp = response_now.resp;
        entry.cycle = core_cycle;
        done.push_back(entry);
        if (TRACK && response_now.resp != OKAY) begin
          $display("[%0d] memory: write burst %0d at %08h answered with %s", core_cycle,
                   response_now.index, response_now.address,
                   response_now.resp == 2'b11 ? "DECERR" : "SLVERR");
          on_axi_error(int'(response_now.resp), response_now.address, core_cycle);
        end
      end

      // Read data, with an error response noted at its first beat
      if (r_taken) begin
        r_busy = 1'b0;
        if (TRACK && reads[read_now].resp != OKAY && reads[read_now].next_beat == 0) begin
          $display("[%0d] memory: read burst %0d at %08h answered with %s", core_cycle,
                   reads[read_now].index, reads[read_now].address,
                   reads[read_now].resp == 2'b11 ? "DECERR" : "SLVERR");
          on_axi_error(int'(reads[read_now].resp), reads[read_now].address, core_cycle);
        end
        reads[read_now].next_beat++;
        if (reads[read_now].next_beat == reads[read_now].beats) begin
          reads.delete(read_now);
          reads_done++;
          read_now = -1;
        end else if (interleave) begin
          read_now = -1;
        end
      end

      // Bursts whose data is complete
      while (write_wait.size() > 0 && write_beats.size() >= write_wait[0].beats) begin
        write_t request;
        response_t response;
        request = write_wait.pop_front();
        for (int beat = 0; beat < request.beats; beat++) begin
          beat_t data;
          data = write_beats.pop_front();
          if (data.last != (beat == request.beats - 1))
            violation($sformatf("wlast %0d on beat %0d of the burst at %08h", data.last, beat,
                                request.address));
          if (request.resp == OKAY) memory[request.address[31:4]+28'(beat)] = data.data;
        end
        response.id = request.id;
        response.address = request.address;
        response.resp = request.resp;
        response.index = request.index;
        response.due = core_cycle + as_cycles($urandom_range(b_latency_min, b_latency_max) +
                                              request.delay);
        responses.push_back(response);
      end
      ready_total++;
      if (!awready) ready_low++;

      // Next write response, held until taken
      next_bvalid = bvalid;
      next_bid = bid;
      next_bresp = bresp;
      if (!b_busy) begin
        int choice;
        choice = pick_ready() ? pick_response() : -1;
        if (choice >= 0) begin
          if (choice != 0) b_reordered++;
          response_now = responses[choice];
          responses.delete(choice);
          b_busy = 1'b1;
          next_bvalid = 1'b1;
          next_bid = response_now.id;
          next_bresp = response_now.resp;
        end else begin
          next_bvalid = 1'b0;
          next_bid = 4'($urandom);
          next_bresp = 2'($urandom);
        end
      end

      // Next read beat, held until taken
      next_rvalid = rvalid;
      next_rid = rid;
      next_rdata = rdata;
      next_rresp = rresp;
      next_rlast = rlast;
      if (!r_busy) begin
        if (read_now < 0) begin
          read_now = pick_ready() ? pick_read() : -1;
          if (read_now > 0) r_reordered++;
        end
        if (read_now >= 0 && pick_ready()) begin
          bit [27:0] word_address;
          word_address = reads[read_now].address[31:4] + 28'(reads[read_now].next_beat);
          r_busy = 1'b1;
          next_rvalid = 1'b1;
          next_rid = reads[read_now].id;
          next_rdata = read_word(word_address);
          next_rresp = reads[read_now].resp;
          next_rlast = reads[read_now].next_beat == reads[read_now].beats - 1;
        end else begin
          next_rvalid = 1'b0;
          next_rid = 4'($urandom);
          next_rdata = {$urandom, $urandom, $urandom, $urandom};
          next_rresp = 2'($urandom);
          next_rlast = 1'($urandom);
        end
      end

      #1;
      awready = pick_ready();
      wready = pick_ready();
      arready = pick_ready();
      bvalid = next_bvalid;
      bid = next_bid;
      bresp = next_bresp;
      rvalid = next_rvalid;
      rid = next_rid;
      rdata = next_rdata;
      rresp = next_rresp;
      rlast = next_rlast;
    end
  end

  // Requests hold until accepted
  property request_held(valid, ready, payload);
    @(posedge clk) disable iff (rst_n !== 1'b1)
    (valid && !ready) |=> valid && $stable(payload);
  endproperty
  assert property (request_held(awvalid, awready, {awid, awaddr, awlen, awsize, awburst, awcache, awprot}))
  else violation("AW request changed before awready");
  assert property (request_held(wvalid, wready, {wdata, wstrb, wlast}))
  else violation("W beat changed before wready");
  assert property (request_held(arvalid, arready, {arid, araddr, arlen, arsize, arburst, arcache, arprot}))
  else violation("AR request changed before arready");

  // Nothing offered while the core is in reset. Skip only the first clock of the
  // first reset, because the design's flops hold their random start values until
  // that edge when the synchronized reset starts low and shows no falling edge.
  bit reset_clocked;
  initial begin
    reset_clocked = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) reset_clocked <= 1'b1;
    end
  end

  property quiet_in_reset;
    @(posedge clk) (rst_n !== 1'b1) && reset_clocked |-> !(awvalid || wvalid || arvalid);
  endproperty
  assert property (quiet_in_reset)
  else violation("request offered during core reset");

endmodule
