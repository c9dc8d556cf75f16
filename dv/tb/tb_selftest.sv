// Self-test of the bus-functional models
`timescale 1ps / 1ps

module tb_selftest (
    input wire clk,
    input wire lnk_clk
);
  import tb_pkg::*;

  // Known answers of zlib.crc32 for the check string and for frames 0 and 3 of the synthetic echo
  // with event ID 5A on port 0
  localparam bit [31:0] CHECK_CRC = 32'hCBF43926;
  localparam bit [31:0] FRAME0_CRC = 32'h27D793E3;
  localparam bit [31:0] FRAME3_CRC = 32'h523D8BE0;
  localparam int FRAME_CLOCKS = 128;
  localparam int SKEW = 9;
  localparam int LATENCY_MAX = 48;

  reg rst_n;
  reg trigger;
  int failures;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      failures++;
      error({"self-test: ", message});
    end
  endfunction

  // Link model and a monitor that parses what it sends
  wire lnk_valid;
  wire lnk_ctrl;
  wire [111:0] lnk_data;
  wire gap_rst_n;

  tb_link_phy #(
      .PORT (0),
      .TRACK(1'b0)
  ) u_phy (
      .clk       (clk),
      .rst_n     (rst_n),
      .lnk_clk   (lnk_clk),
      .tx_trigger(trigger),
      .lnk_valid (lnk_valid),
      .lnk_ctrl  (lnk_ctrl),
      .lnk_data  (lnk_data),
      .gap_rst_n (gap_rst_n)
  );

  typedef struct {
    bit [111:0] header;
    int payload;
    bit [31:0] crc_sent;
    bit [31:0] crc_seen;
    bit [31:0] crc_index_restored;
    longint header_cycle;
    longint trailer_cycle;
    bit payload_ok;
  } frame_seen_t;

  frame_seen_t frames_seen[$];
  int resets_seen;
  int releases_with_header;

  initial begin
    bit open;
    bit was_reset;
    bit [111:0] words[$];
    frame_seen_t frame;
    open = 1'b0;
    was_reset = 1'b0;
    resets_seen = 0;
    releases_with_header = 0;
    forever begin
      @(posedge lnk_clk);

      // Words in reset are ignored, and the first word after it is noted
      if (gap_rst_n !== 1'b1) begin
        if (!was_reset) resets_seen++;
        was_reset = 1'b1;
        open = 1'b0;
        continue;
      end
      if (was_reset && lnk_valid === 1'b1 && lnk_ctrl && lnk_data[111:108] == 4'h1)
        releases_with_header++;
      was_reset = 1'b0;
      if (lnk_valid !== 1'b1) continue;

      // Header, payload and trailer
      if (lnk_ctrl && lnk_data[111:108] == 4'h1) begin
        open = 1'b1;
        words.delete();
        words.push_back(lnk_data);
        frame.header_cycle = core_cycle;
      end else if (lnk_ctrl && lnk_data[111:108] == 4'h2 && open) begin
        bit [111:0] restored[$];
        int first;
        frame.header = words[0];
        frame.payload = words.size() - 1;
        frame.crc_sent = lnk_data[31:0];
        frame.crc_seen = crc32_frame(words);
        restored = words;
        restored[0][68] = ~restored[0][68];
        frame.crc_index_restored = crc32_frame(restored);
        frame.trailer_cycle = core_cycle;
        frame.payload_ok = 1'b1;
        first = 16 * int'(words[0][107:92]);
        for (int index = 1; index < words.size() && index <= 128; index++) begin
          for (int lane = 0; lane < 8; lane++) begin
            int sample;
            int element;
            sample = first + (index - 1) / 8;
            element = 8 * ((index - 1) % 8) + lane;
            if (words[index][14*lane+:14] != 14'(sample * 131 + element * 7 + 5))
              frame.payload_ok = 1'b0;
          end
        end
        frames_seen.push_back(frame);
        open = 1'b0;
      end else if (open) begin
        words.push_back(lnk_data);
      end
    end
  end

  // Transmit request model and a requester
  reg txr_valid;
  reg [7:0] txr_event_id;
  reg [5:0] txr_origin;
  wire txr_ready;
  wire txr_trigger;

  tb_trigger #(
      .TRACK(1'b0)
  ) u_trigger (
      .clk         (clk),
      .rst_n       (rst_n),
      .txr_valid   (txr_valid),
      .txr_ready   (txr_ready),
      .txr_event_id(txr_event_id),
      .txr_origin  (txr_origin),
      .tx_trigger  (txr_trigger)
  );

  // Memory model and a master
  reg m_awvalid;
  wire m_awready;
  reg [3:0] m_awid;
  reg [31:0] m_awaddr;
  reg [7:0] m_awlen;
  reg m_wvalid;
  wire m_wready;
  reg [127:0] m_wdata;
  reg m_wlast;
  wire m_bvalid;
  reg m_bready;
  wire [3:0] m_bid;
  wire [1:0] m_bresp;
  reg m_arvalid;
  wire m_arready;
  reg [3:0] m_arid;
  reg [31:0] m_araddr;
  wire m_rvalid;
  reg m_rready;
  wire [3:0] m_rid;
  wire [127:0] m_rdata;
  wire [1:0] m_rresp;
  wire m_rlast;

  tb_axi_mem #(
      .TRACK(1'b0)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .awid   (m_awid),
      .awaddr (m_awaddr),
      .awlen  (m_awlen),
      .awsize (3'd4),
      .awburst(2'b01),
      .awcache(4'd0),
      .awprot (3'd0),
      .wvalid (m_wvalid),
      .wready (m_wready),
      .wdata  (m_wdata),
      .wstrb  (16'hFFFF),
      .wlast  (m_wlast),
      .bvalid (m_bvalid),
      .bready (m_bready),
      .bid    (m_bid),
      .bresp  (m_bresp),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .arid   (m_arid),
      .araddr (m_araddr),
      .arlen  (8'd15),
      .arsize (3'd4),
      .arburst(2'b01),
      .arcache(4'd0),
      .arprot (3'd0),
      .rvalid (m_rvalid),
      .rready (m_rready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast)
  );

  // Host model and a register slave
  wire h_awvalid;
  wire h_awready;
  wire [11:0] h_awaddr;
  wire [2:0] h_awprot;
  wire h_wvalid;
  wire h_wready;
  wire [31:0] h_wdata;
  wire [3:0] h_wstrb;
  wire h_bvalid;
  wire h_bready;
  wire [1:0] h_bresp;
  wire h_arvalid;
  wire h_arready;
  wire [11:0] h_araddr;
  wire [2:0] h_arprot;
  wire h_rvalid;
  wire h_rready;
  wire [31:0] h_rdata;
  wire [1:0] h_rresp;

  tb_axil_host #(
      .DESIGN(1'b0)
  ) u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(h_awvalid),
      .awready(h_awready),
      .awaddr (h_awaddr),
      .awprot (h_awprot),
      .wvalid (h_wvalid),
      .wready (h_wready),
      .wdata  (h_wdata),
      .wstrb  (h_wstrb),
      .bvalid (h_bvalid),
      .bready (h_bready),
      .bresp  (h_bresp),
      .arvalid(h_arvalid),
      .arready(h_arready),
      .araddr (h_araddr),
      .arprot (h_arprot),
      .rvalid (h_rvalid),
      .rready (h_rready),
      .rdata  (h_rdata),
      .rresp  (h_rresp)
  );

  tb_axil_regs u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(h_awvalid),
      .awready(h_awready),
      .awaddr (h_awaddr),
      .awprot (h_awprot),
      .wvalid (h_wvalid),
      .wready (h_wready),
      .wdata  (h_wdata),
      .wstrb  (h_wstrb),
      .bvalid (h_bvalid),
      .bready (h_bready),
      .bresp  (h_bresp),
      .arvalid(h_arvalid),
      .arready(h_arready),
      .araddr (h_araddr),
      .arprot (h_arprot),
      .rvalid (h_rvalid),
      .rready (h_rready),
      .rdata  (h_rdata),
      .rresp  (h_rresp)
  );

  // Stream sink and a source
  reg s_tvalid;
  reg [7:0] s_tdata;
  reg s_tlast;
  wire s_tready;

  tb_axis_sink #(
      .DESIGN(1'b0)
  ) u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tdata (s_tdata),
      .tvalid(s_tvalid),
      .tready(s_tready),
      .tlast (s_tlast),
      .tuser (1'b0),
      .tid   (1'b0)
  );

  initial begin
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    trigger = 1'b0;
    txr_valid = 1'b0;
    txr_event_id = '0;
    txr_origin = '0;
    m_awvalid = 1'b0;
    m_awid = '0;
    m_awaddr = '0;
    m_awlen = '0;
    m_wvalid = 1'b0;
    m_wdata = '0;
    m_wlast = 1'b0;
    m_bready = 1'b0;
    m_arvalid = 1'b0;
    m_arid = '0;
    m_araddr = '0;
    m_rready = 1'b0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tlast = 1'b0;
    failures = 0;
    u_host.idle();
  end

  // CRC-32 against the zlib check value
  task automatic test_crc();
    bit [31:0] value;
    string text;
    text = "123456789";
    value = 32'hFFFFFFFF;
    for (int index = 0; index < text.len(); index++) value = crc32_byte(value, text[index]);
    check(~value == CHECK_CRC, $sformatf("CRC-32 of the check string is %08h", ~value));
    $display("self-test: CRC-32 check value %08h", ~value);
  endtask

  // Sample at the rising edge, drive 1 ps later
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // Ready signals the local masters wait for
  localparam int AWREADY = 0;
  localparam int WREADY = 1;
  localparam int ARREADY = 2;
  localparam int TXR_READY = 3;
  localparam int TREADY = 4;

  // Wait for a ready at the rising edge, then move 1 ps past it
  task automatic wait_ready(int which);
    bit seen;
    do begin
      @(posedge clk);
      case (which)
        AWREADY: seen = m_awready === 1'b1;
        WREADY: seen = m_wready === 1'b1;
        ARREADY: seen = m_arready === 1'b1;
        TXR_READY: seen = txr_ready === 1'b1;
        default: seen = s_tready === 1'b1;
      endcase
      #1;
    end while (!seen);
  endtask

  // Pulse the trigger as the core samples it, and return that cycle
  task automatic pulse_trigger(output longint cycle);
    tick();
    trigger = 1'b1;
    @(posedge clk);
    cycle = core_cycle;
    #1;
    trigger = 1'b0;
  endtask

  function automatic int frame_index(int sequence_number);
    foreach (frames_seen[index]) begin
      if (int'(frames_seen[index].header[107:92]) == sequence_number) return index;
    end
    return -1;
  endfunction

  function automatic bit detected(string name);
    foreach (detections[index]) begin
      if (detections[index].name == name) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Frames, faults and timing of the link model
  task automatic test_link();
    longint start;
    link_fault_t fault;
    link_fault_kind_t kinds[int];
    case_dir = "";
    channels = 64;
    ports = 1;
    frames = 12;
    samples = 16 * frames;
    link_skew[0] = SKEW;
    frame_latency_max = LATENCY_MAX;
    working[R_SKEW] = 96;
    link_faults.delete();
    detections.delete();
    rst_n = 1'b1;
    kinds[1] = LF_CRC;
    kinds[2] = LF_INDEX;
    kinds[4] = LF_STALE;
    kinds[5] = LF_SHORT;
    kinds[6] = LF_LONG;
    kinds[7] = LF_DROP;
    kinds[8] = LF_MALFORMED;
    kinds[10] = LF_STOP;
    foreach (kinds[frame]) begin
      fault = '{0, 0, 0, 0, 0, frame, kinds[frame], 1};
      link_faults.push_back(fault);
    end
    load_echo(0, 0, 0);
    armed = '{1'b1, 1, 0, 0, 0, 0, 'h5A};
    frames_seen.delete();
    pulse_trigger(start);
    armed.valid = 1'b0;
    repeat (frames * FRAME_CLOCKS + 200) tick();

    // Frames 7, 10 and 11 are not sent
    check(frames_seen.size() == 9, $sformatf("%0d frames seen, expected 9", frames_seen.size()));
    for (int frame = 0; frame < frames; frame++) begin
      int index;
      frame_seen_t seen;
      bit sent;
      index = frame_index(frame);
      sent = !(frame == 7 || frame >= 10);
      check((index >= 0) == sent, $sformatf("frame %0d sent %0d, expected %0d", frame, index >= 0,
                                           sent));
      if (index < 0) continue;
      seen = frames_seen[index];
      check(seen.header[83:76] == 8'd0 && seen.header[47:0] == '0,
            $sformatf("frame %0d header %028h", frame, seen.header));
      check(seen.header[91:84] == (frame == 4 ? 8'hDA : 8'h5A),
            $sformatf("frame %0d event ID %02h", frame, seen.header[91:84]));
      check(seen.header[75:60] == 16'(16 * frame ^ (frame == 2 ? 256 : 0)),
            $sformatf("frame %0d first index %0d", frame, seen.header[75:60]));
      check(seen.header[59:48] == (frame == 8 ? 12'd127 : 12'd128),
            $sformatf("frame %0d length %0d", frame, seen.header[59:48]));
      check(seen.payload == (frame == 5 ? 127 : frame == 6 ? 129 : 128),
            $sformatf("frame %0d has %0d payload words", frame, seen.payload));
      check(seen.payload_ok || frame == 2, $sformatf("frame %0d payload differs", frame));
      if (frame == 1) begin
        check($countones(seen.crc_sent ^ seen.crc_seen) == 1,
              $sformatf("frame 1 CRC %08h, computed %08h", seen.crc_sent, seen.crc_seen));
      end else if (frame == 2) begin
        check(seen.crc_sent != seen.crc_seen && seen.crc_sent == seen.crc_index_restored,
              $sformatf("frame 2 CRC %08h is not the CRC before the index flip", seen.crc_sent));
      end else begin
        check(seen.crc_sent == seen.crc_seen,
              $sformatf("frame %0d CRC %08h, computed %08h", frame, seen.crc_sent, seen.crc_seen));
      end
      if (frame == 0)
        check(seen.crc_sent == FRAME0_CRC, $sformatf("frame 0 CRC %08h", seen.crc_sent));
      if (frame == 3)
        check(seen.crc_sent == FRAME3_CRC, $sformatf("frame 3 CRC %08h", seen.crc_sent));

      // Start at trigger plus skew, trailer within the latest arrival
      check(seen.header_cycle >= start + as_cycles(SKEW + FRAME_CLOCKS * frame) &&
            seen.header_cycle <= start + as_cycles(SKEW + FRAME_CLOCKS * frame + 3),
            $sformatf("frame %0d header at %0d, trigger at %0d", frame, seen.header_cycle, start));
      check(seen.trailer_cycle <= start + as_cycles(FRAME_CLOCKS * (frame + 1) + LATENCY_MAX),
            $sformatf("frame %0d trailer at %0d, trigger at %0d", frame, seen.trailer_cycle, start));
    end
    check(detected("crc_p0_f1") && detected("index_p0_f2") && detected("stale_p0_f4") &&
          detected("length_p0_f5") && detected("length_p0_f6") && detected("drop_p0_f7") &&
          detected("malformed_p0_f8") && detected("deadline_p0_f10") &&
          detected("deadline_p0_f11") && detections.size() == 9,
          $sformatf("%0d fault detections noted, expected 9", detections.size()));
    foreach (detections[index])
      $display("self-test: detection %s, type %02h, detail %0d, cycle %0d", detections[index].name,
               detections[index].rec_type, detections[index].detail, detections[index].cycle - start);
    $display("self-test: link model sent %0d frames with CRC, index, stale, length, drop, malformed and stop faults",
             frames_seen.size());

    // Link reset in the gap after frame 2, with the header of frame 3 in the first clock after it
    link_faults.delete();
    detections.delete();
    frames = 6;
    samples = 16 * frames;
    link_reset_serial = 2;
    link_reset_frame = 2;
    armed = '{1'b1, 2, 0, 0, 0, 0, 'h21};
    frames_seen.delete();
    pulse_trigger(start);
    armed.valid = 1'b0;
    repeat (frames * FRAME_CLOCKS + 200) tick();
    link_reset_serial = -1;
    check(frames_seen.size() == 6, $sformatf("%0d frames around a link reset", frames_seen.size()));
    foreach (frames_seen[index])
      check(frames_seen[index].crc_sent == frames_seen[index].crc_seen && frames_seen[index].payload_ok,
            $sformatf("frame %0d around a link reset is damaged", index));
    check(resets_seen == 1 && releases_with_header == 1,
          $sformatf("%0d link resets, %0d released with a header", resets_seen, releases_with_header));
    $display("self-test: link reset in an idle gap, header in the first clock after it");
  endtask

  // Ready delay, trigger delay, lost and unexpected triggers
  task automatic test_trigger();
    int triggers;
    int longest;
    rst_n = 1'b1;
    longest = 0;
    for (int request = 0; request < 24; request++) begin
      longint accepted;
      int waited;
      bit seen;
      tick();
      txr_valid = 1'b1;
      txr_event_id = 8'(request + 3);
      txr_origin = 6'(request);
      do begin
        @(posedge clk);
        seen = txr_ready === 1'b1;
        accepted = core_cycle;
        #1;
      end while (!seen);
      txr_valid = 1'b0;
      if (u_trigger.last_ready_delay > longest) longest = u_trigger.last_ready_delay;
      waited = 0;
      do begin
        @(posedge clk);
        seen = txr_trigger === 1'b1;
        waited++;
      end while (!seen && waited < 100);
      #1;
      check(core_cycle - accepted == longint'(u_trigger.delay),
            $sformatf("trigger %0d clocks after the handshake, expected %0d",
                      core_cycle - accepted, u_trigger.delay));
      check(u_trigger.last_event_id == request + 3 && u_trigger.last_origin == request,
            "trigger model took the wrong request fields");
    end
    check(longest > 0 && longest <= u_trigger.ready_delay_max,
          $sformatf("longest ready delay %0d", longest));

    // Lost trigger
    u_trigger.lose_all = 1'b1;
    triggers = 0;
    tick();
    txr_valid = 1'b1;
    wait_ready(TXR_READY);
    txr_valid = 1'b0;
    repeat (u_trigger.delay + 20) begin
      @(posedge clk);
      if (txr_trigger === 1'b1) triggers++;
      #1;
    end
    check(triggers == 0, "a lost trigger was sent");
    u_trigger.lose_all = 1'b0;

    // Unexpected trigger
    fork
      u_trigger.stray();
      repeat (10) begin
        @(posedge clk);
        if (txr_trigger === 1'b1) triggers++;
        #1;
      end
    join
    check(triggers == 1 && u_trigger.stray_fired == 1,
          $sformatf("%0d pulses for one unexpected trigger", triggers));
    rst_n = 1'b0;
    $display("self-test: trigger model, ready delays up to %0d, trigger after %0d clocks", longest,
             u_trigger.delay);
  endtask

  function automatic bit [127:0] pattern(bit [31:0] address, int beat);
    return {address + 32'(16 * beat), ~address, 32'hC0DE0000 + 32'(beat), address ^ 32'h5A5A5A5A};
  endfunction

  // Master side of the memory test
  task automatic send_aw(bit [3:0] id, bit [31:0] address, bit [7:0] length);
    m_awvalid = 1'b1;
    m_awid = id;
    m_awaddr = address;
    m_awlen = length;
    wait_ready(AWREADY);
    m_awvalid = 1'b0;
  endtask

  task automatic send_w(bit [31:0] address, int beats, int last_beat);
    for (int beat = 0; beat < beats; beat++) begin
      m_wvalid = 1'b1;
      m_wdata = pattern(address, beat);
      m_wlast = beat == last_beat;
      wait_ready(WREADY);
    end
    m_wvalid = 1'b0;
    m_wlast = 1'b0;
  endtask

  task automatic send_ar(bit [3:0] id, bit [31:0] address);
    m_arvalid = 1'b1;
    m_arid = id;
    m_araddr = address;
    wait_ready(ARREADY);
    m_arvalid = 1'b0;
  endtask

  task automatic local_reset();
    tick();
    rst_n = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    tick();
  endtask

  // Data, ordering, errors, backpressure and the protocol checks of the memory model
  task automatic test_memory();
    localparam int BURSTS = 16;
    bit [31:0] order[16][$];
    int responses;
    int bad;
    int count_before;
    u_mem.backpressure = 50;
    u_mem.b_latency_min = 10;
    u_mem.b_latency_max = 150;
    local_reset();
    u_mem.ready_low = 0;
    u_mem.ready_total = 0;

    // Writes on four IDs
    fork
      for (int burst = 0; burst < BURSTS; burst++) begin
        send_aw(4'(burst % 4), 32'h1000 + 32'(burst * 256), 8'd15);
        order[burst%4].push_back(32'h1000 + 32'(burst * 256));
      end
      for (int burst = 0; burst < BURSTS; burst++) send_w(32'h1000 + 32'(burst * 256), 16, 15);
      begin
        int per_id[4];
        per_id = '{0, 0, 0, 0};
        m_bready = 1'b1;
        responses = 0;
        bad = 0;
        while (responses < BURSTS) begin
          @(posedge clk);
          if (m_bvalid === 1'b1 && m_bready) begin
            responses++;
            if (m_bresp != 2'b00 || m_bid > 4'd3) bad++;
            else per_id[m_bid[1:0]]++;
          end
          #1;
        end
        if (per_id != '{4, 4, 4, 4}) bad++;
        m_bready = 1'b0;
      end
    join
    check(bad == 0, $sformatf("%0d write bursts not OKAY", bad));
    check(u_mem.b_reordered > 0, "no write response came out of order");

    // Reads on four IDs, data checked beat by beat, first whole bursts and then interleaved
    // beats. A burst of one ID must never be cut by another burst of that ID.
    for (int interleave = 0; interleave < 2; interleave++) begin
      bit [31:0] pending[16][$];
      int switches;
      pending = order;
      switches = 0;
      u_mem.interleave = interleave[0];
      fork
        for (int burst = 0; burst < BURSTS; burst++)
          send_ar(4'(burst % 4), 32'h1000 + 32'(burst * 256));
        begin
          int beats[16];
          int bursts_done;
          int last_id;
          foreach (beats[index]) beats[index] = 0;
          m_rready = 1'b1;
          bursts_done = 0;
          last_id = -1;
          while (bursts_done < BURSTS) begin
            @(posedge clk);
            if (m_rvalid === 1'b1 && m_rready) begin
              bit [31:0] address;
              if (last_id >= 0 && last_id != int'(m_rid) && beats[last_id] != 0) switches++;
              last_id = int'(m_rid);
              address = pending[m_rid][0];
              if (m_rdata != pattern(address, beats[m_rid]) || m_rresp != 2'b00 ||
                  m_rlast != (beats[m_rid] == 15))
                bad++;
              beats[m_rid]++;
              if (beats[m_rid] == 16) begin
                beats[m_rid] = 0;
                void'(pending[m_rid].pop_front());
                bursts_done++;
              end
            end
            #1;
            m_rready = $urandom_range(0, 3) != 0;
          end
          m_rready = 1'b0;
        end
      join
      if (interleave == 0)
        check(switches == 0, $sformatf("%0d bursts cut by another ID without interleaving", switches));
      else check(switches > 0, "no read beats of different IDs interleaved");
      $display("self-test: memory model, reads with interleaving %0d, %0d bursts cut by another ID",
               interleave, switches);
    end
    u_mem.interleave = 1'b0;
    check(bad == 0, $sformatf("%0d read beats differ from what was written", bad));
    check(u_mem.r_reordered > 0, "no read burst came out of order");
    u_mem.b_latency_min = 1;
    u_mem.b_latency_max = 24;
    check(u_mem.ready_low * 100 >= 40 * u_mem.ready_total &&
          u_mem.ready_low * 100 <= 60 * u_mem.ready_total,
          $sformatf("awready low in %0d of %0d clocks at 50%% backpressure", u_mem.ready_low,
                    u_mem.ready_total));
    $display("self-test: memory model, %0d of %0d write responses and %0d read bursts reordered",
             u_mem.b_reordered, BURSTS, u_mem.r_reordered);

    // SLVERR and DECERR on chosen bursts
    u_mem.inject[u_mem.bursts_written + 1] = 2'b10;
    u_mem.inject[u_mem.bursts_written + 2] = 2'b11;
    fork
      for (int burst = 0; burst < 3; burst++) send_aw(4'd2, 32'h8000 + 32'(burst * 256), 8'd15);
      for (int burst = 0; burst < 3; burst++) send_w(32'h8000 + 32'(burst * 256), 16, 15);
      begin
        bit [1:0] seen[$];
        m_bready = 1'b1;
        while (seen.size() < 3) begin
          @(posedge clk);
          if (m_bvalid === 1'b1 && m_bready) seen.push_back(m_bresp);
          #1;
        end
        m_bready = 1'b0;
        check(seen[0] == 2'b00 && seen[1] == 2'b10 && seen[2] == 2'b11,
              $sformatf("responses %0d %0d %0d, expected OKAY SLVERR DECERR", seen[0], seen[1],
                        seen[2]));
      end
    join
    check(u_mem.memory.exists(28'h800) && !u_mem.memory.exists(28'h810) &&
          !u_mem.memory.exists(28'h820), "a burst answered with an error was written");

    // Each protocol rule must be flagged
    u_mem.expect_violations = 1'b1;
    u_mem.backpressure = 100;
    repeat (2) tick();
    count_before = u_mem.violations;
    m_awvalid = 1'b1;
    m_awaddr = 32'h9000;
    m_awlen = 8'd15;
    tick();
    m_awaddr = 32'h9100;
    repeat (2) tick();
    m_awvalid = 1'b0;
    tick();
    check(u_mem.violations > count_before, "AW change count_before awready not flagged");
    u_mem.backpressure = 0;
    local_reset();

    count_before = u_mem.violations;
    send_aw(4'd0, 32'h9000, 8'd7);
    tick();
    check(u_mem.violations > count_before, "burst length 8 not flagged");
    local_reset();

    count_before = u_mem.violations;
    send_aw(4'd0, 32'h9010, 8'd15);
    tick();
    check(u_mem.violations > count_before, "unaligned burst not flagged");
    local_reset();

    count_before = u_mem.violations;
    fork
      send_aw(4'd0, 32'h9000, 8'd15);
      send_w(32'h9000, 16, 3);
    join
    repeat (2) tick();
    check(u_mem.violations > count_before, "early wlast not flagged");
    local_reset();

    count_before = u_mem.violations;
    u_mem.b_latency_min = 60;
    u_mem.b_latency_max = 60;
    fork
      send_aw(4'd0, 32'h9000, 8'd15);
      send_w(32'h9000, 16, 15);
    join
    send_ar(4'd1, 32'h9000);
    tick();
    check(u_mem.violations > count_before, "read count_before the write response not flagged");
    u_mem.b_latency_min = 1;
    u_mem.b_latency_max = 24;
    local_reset();

    count_before = u_mem.violations;
    rst_n = 1'b0;
    m_arvalid = 1'b1;
    repeat (2) tick();
    m_arvalid = 1'b0;
    tick();
    check(u_mem.violations > count_before, "request during reset not flagged");
    local_reset();

    // Offer a request in the first clock of a later reset only
    count_before = u_mem.violations;
    rst_n = 1'b0;
    m_arvalid = 1'b1;
    tick();
    m_arvalid = 1'b0;
    tick();
    check(u_mem.violations > count_before, "request in the first clock of a reset not flagged");
    u_mem.expect_violations = 1'b0;
    $display("self-test: memory protocol checks flagged %0d injected violations", u_mem.violations);
  endtask

  // Host model against the register slave
  task automatic test_host();
    bit [31:0] values[16];
    bit [31:0] data;
    bit [1:0] response;
    int bad;
    local_reset();
    bad = 0;
    foreach (values[index]) begin
      values[index] = $urandom;
      u_host.write_okay(12'(4 * index), values[index]);
    end
    for (int pass = 0; pass < 3; pass++) begin
      foreach (values[index]) begin
        u_host.read(12'(4 * index), data, response);
        if (data != values[index] || response != 2'b00) bad++;
      end
    end
    u_host.write(12'h100, 32'h1234, response);
    check(response == 2'b10, "write to an unmapped address did not get SLVERR");
    u_host.read(12'h100, data, response);
    check(response == 2'b10, "read of an unmapped address did not get SLVERR");
    u_host.write_slverr(12'h104, 32'h1);
    check(bad == 0, $sformatf("%0d register reads differ", bad));
    $display("self-test: host model, %0d writes and %0d reads", u_host.writes, u_host.reads);
  endtask

  // Stream sink idle and with traffic
  task automatic test_stream();
    local_reset();
    repeat (50) tick();
    check(u_sink.transfers == 0 && u_sink.valid_cycles == 0, "stream sink saw traffic");
    u_sink.expect_idle = 1'b0;
    for (int beat = 0; beat < 20; beat++) begin
      s_tvalid = 1'b1;
      s_tdata = 8'(beat);
      s_tlast = beat % 5 == 4;
      wait_ready(TREADY);
    end
    s_tvalid = 1'b0;
    repeat (3) tick();
    check(u_sink.transfers == 20 && u_sink.rows_seen == 4,
          $sformatf("stream sink took %0d beats and %0d rows", u_sink.transfers, u_sink.rows_seen));
    rst_n = 1'b0;
    $display("self-test: stream sink took %0d beats", u_sink.transfers);
  endtask

  task automatic run();
    test_crc();
    test_link();
    test_trigger();
    test_memory();
    test_host();
    test_stream();
  endtask

endmodule
