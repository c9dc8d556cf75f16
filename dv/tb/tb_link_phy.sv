// Link PHY model of one port
`timescale 1ps / 1ps

module tb_link_phy #(
    parameter int PORT  = 0,
    parameter bit TRACK = 1'b1
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lnk_clk,
    input  wire         tx_trigger,
    output reg          lnk_valid,
    output reg          lnk_ctrl,
    output reg  [111:0] lnk_data,
    output reg          gap_rst_n
);
  import tb_pkg::*;

  localparam int CH_PER_PORT = 64;
  localparam int PAYLOAD_WORDS = 128;
  localparam int FRAME_CLOCKS = 128;
  localparam int MAX_SAMPLES = 8192;
  localparam int DRAIN_CLOCKS = 24;
  localparam int FIFO_WORDS = 32;
  localparam int OVERFLOW_MIN = 16;
  localparam int BURST_REST = 64;

  // Knobs
  int idle_max = 2;

  // Counters for the self-test and the log
  int frames_sent;
  int events_started;
  int gap_resets;
  int sending_frame;
  int sending_last;

  // Lone word before a trigger, by attempt serial
  int lead_serial;
  longint lead_cycle;
  int lead_clocks;

  // A frame that a control word of another type opened and no later word has
  // closed, as the link receiver sees it by the specification
  bit lone_open = 1'b0;

  // Triggered attempts, double-buffered so a new trigger never disturbs a frame in flight
  logic [13:0] port_samples[2][MAX_SAMPLES*CH_PER_PORT];
  attempt_t started[2];
  real start_time[2];
  longint start_cycle[2];
  int start_count;
  int start_epoch[2];
  bit start_late[2];

  // Take the trigger as the core samples it
  initial begin
    start_count = 0;
    forever begin
      @(posedge clk);
      if (rst_n === 1'b1 && tx_trigger === 1'b1 && armed.valid) begin
        bit slot;
        slot = 1'((start_count + 1) % 2);

        // The expected results assume every attempt ends after its last frame
        start_late[slot] = sending_frame >= 0;
        if (sending_frame >= 0)
          error($sformatf("port %0d: trigger of ID %0d while frame %0d of %0d of ID %0d is still to send",
                          PORT, armed.event_id, sending_frame, sending_last,
                          started[start_count % 2].event_id));

        // Check how far ahead of the trigger a lone word went out
        if (lead_serial == armed.serial) begin
          $display("[%0d] port %0d: lone word %0d clocks before the trigger of ID %0d, %0d asked",
                   core_cycle, PORT, core_cycle - lead_cycle, armed.event_id, lead_clocks);
          if (core_cycle - lead_cycle < longint'(lead_clocks) - 1)
            error($sformatf(
                  "port %0d: lone word only %0d clocks before the trigger of ID %0d",
                  PORT,
                  core_cycle - lead_cycle,
                  armed.event_id
                  ));
        end
        started[slot] = armed;
        start_time[slot] = $realtime;
        start_cycle[slot] = core_cycle;
        start_epoch[slot] = core_epoch;
        for (int index = 0; index < samples * CH_PER_PORT; index++) begin
          port_samples[slot][index] = echo_data[(index / CH_PER_PORT) * channels +
                                           PORT * CH_PER_PORT + index % CH_PER_PORT];
        end
        start_count++;
        events_started++;
      end
    end
  end

  // Drive one word 1 ps after this rising edge
  task automatic put(bit valid, bit ctrl, bit [111:0] data);
    #1;
    lnk_valid = valid;
    lnk_ctrl  = ctrl;
    lnk_data  = data;
  endtask

  // Drive an idle word with random contents
  task automatic put_idle();
    put(1'b0, 1'($urandom), 112'({$urandom, $urandom, $urandom, $urandom}));
  endtask

  function automatic bit aborted(int count, int epoch);
    return start_count != count || core_epoch != epoch;
  endfunction

  // Idle until the first link clock at or after a time
  task automatic wait_until(real moment, int count, int epoch);
    forever begin
      @(posedge lnk_clk);
      if ($realtime >= moment || aborted(count, epoch)) break;
      put_idle();
    end
  endtask

  // Header, payload and trailer of one frame with its fault applied
  task automatic build_frame(bit slot, int frame, link_fault_kind_t kind, ref bit [111:0] words[$]);
    bit [111:0] header;
    bit [111:0] word;
    bit [31:0] crc;
    int event_id;
    bit [11:0] length;
    event_id = started[slot].event_id;
    length = 12'(PAYLOAD_WORDS);
    if (kind == LF_STALE) event_id = event_id ^ 'h80;
    if (kind == LF_MALFORMED) length = 12'(PAYLOAD_WORDS - 1);
    header = '0;
    header[111:108] = 4'h1;
    if (kind == LF_TYPE) header[111:108] = 4'(link_ctrl_type_at(started[slot], PORT, frame));
    header[107:92] = 16'(frame);
    header[91:84] = 8'(event_id);
    header[83:76] = 8'(PORT);
    header[75:60] = 16'(16 * frame);
    header[59:48] = length;
    words.delete();
    words.push_back(header);
    for (int index = 0; index < PAYLOAD_WORDS; index++) begin
      int sample;
      sample = 16 * frame + index / 8;
      for (int lane = 0; lane < 8; lane++) begin
        word[14*lane+:14] = port_samples[slot][sample*CH_PER_PORT+8*(index%8)+lane];
      end
      words.push_back(word);
    end
    if (kind == LF_SHORT) void'(words.pop_back());
    if (kind == LF_LONG) words.push_back(words[$]);
    crc = crc32_frame(words);
    if (kind == LF_CRC) crc = crc ^ (32'd1 << $urandom_range(0, 31));
    if (kind == LF_INDEX) words[0][60+8] = ~words[0][60+8];
    word = '0;
    word[111:108] = 4'h2;
    word[31:0] = crc;
    words.push_back(word);
  endtask

  // Send words with a few idle clocks in between, and a control word of inner_type after word
  // inner_at when it is a payload word
  task automatic send_words(bit [111:0] words[$], bit release_reset, int inner_at = -1,
                            bit [3:0] inner_type = 4'h0);
    int gaps[$];
    int idle_count;
    idle_count = $urandom_range(0, idle_max);
    repeat (idle_count) gaps.push_back($urandom_range(1, words.size() - 1));
    foreach (words[index]) begin
      if (index > 0) begin
        foreach (gaps[gap]) begin
          if (gaps[gap] == index) begin
            @(posedge lnk_clk);
            put_idle();
          end
        end
        @(posedge lnk_clk);
      end
      put(1'b1, index == 0 || index == words.size() - 1, words[index]);
      if (index == 0 && release_reset) gap_rst_n = 1'b1;
      if (index == inner_at) begin
        bit [111:0] stray;
        stray = 112'({$urandom, $urandom, $urandom, $urandom});
        stray[111:108] = inner_type;
        @(posedge lnk_clk);
        put(1'b1, 1'b1, stray);
      end
    end
    @(posedge lnk_clk);
    put_idle();
    frames_sent++;
  endtask

  // Send the header and payload on consecutive clocks at twice the link rate, so the port FIFO
  // overflows, then the trailer once the FIFO has drained. A FIFO of 32 words that gives up one
  // word per core clock at most must drop the payload words counted in dropped_min.
  task automatic send_burst(bit [111:0] words[$], int frame);
    longint first_cycle;
    int dropped_min;
    link_fast = 1'b1;
    first_cycle = core_cycle;
    for (int index = 0; index < words.size() - 1; index++) begin
      if (index > 0) @(posedge lnk_clk);
      put(1'b1, index == 0, words[index]);
    end
    @(posedge lnk_clk);
    link_fast = 1'b0;
    put_idle();

    // Check that the burst outruns the FIFO by a margin
    dropped_min = PAYLOAD_WORDS - FIFO_WORDS - int'(core_cycle - first_cycle) - 1;
    $display("[%0d] port %0d frame %0d: %0d words in %0d core clocks, at least %0d payload words dropped",
             core_cycle, PORT, frame, words.size() - 1, core_cycle - first_cycle, dropped_min);
    if (dropped_min < OVERFLOW_MIN)
      error($sformatf("port %0d frame %0d: burst drops %0d words at least, fewer than %0d", PORT,
                      frame, dropped_min, OVERFLOW_MIN));

    // Rest, then close the frame
    repeat (BURST_REST) begin
      @(posedge lnk_clk);
      put_idle();
    end
    @(posedge lnk_clk);
    put(1'b1, 1'b1, words[words.size()-1]);
    @(posedge lnk_clk);
    put_idle();
    frames_sent++;
  endtask

  // Send a whole frame on consecutive clocks at twice the link rate, so the port FIFO drops payload
  // words, and go back to the nominal rate once the trailer is taken
  task automatic send_overrate(bit [111:0] words[$], int frame);
    longint first_cycle;
    int dropped_min;
    link_fast_ports++;
    first_cycle = core_cycle;
    foreach (words[index]) begin
      if (index > 0) @(posedge lnk_clk);
      put(1'b1, index == 0 || index == words.size() - 1, words[index]);
    end
    @(posedge lnk_clk);
    link_fast_ports--;

    // Check that the frame outruns the FIFO by a margin
    dropped_min = PAYLOAD_WORDS - FIFO_WORDS - int'(core_cycle - first_cycle) - 1;
    $display(
        "[%0d] port %0d frame %0d: %0d words in %0d core clocks, at least %0d payload words dropped",
        core_cycle, PORT, frame, words.size(), core_cycle - first_cycle, dropped_min);
    if (dropped_min < OVERFLOW_MIN)
      error($sformatf(
            "port %0d frame %0d: overrate frame drops %0d words at least, fewer than %0d",
            PORT,
            frame,
            dropped_min,
            OVERFLOW_MIN
            ));
    put_idle();
    frames_sent++;
  endtask

  // Send control words of another type with random other bits on consecutive clocks, then one idle
  // clock, so that the next word is the header of the frame that they precede. A second word takes
  // the next type that is neither a header nor a trailer.
  task automatic send_lone(bit [3:0] ctrl_type, int count = 1);
    bit [111:0] word;
    bit [3:0] word_type;
    word_type = ctrl_type;
    for (int index = 0; index < count; index++) begin
      if (index > 0) begin
        @(posedge lnk_clk);
        word_type = (word_type == 4'd15) ? 4'd0 : ((word_type == 4'd0) ? 4'd3 : word_type + 4'd1);
      end
      word = 112'({$urandom, $urandom, $urandom, $urandom});
      word[111:108] = word_type;
      put(1'b1, 1'b1, word);
    end
    @(posedge lnk_clk);
    put_idle();
    @(posedge lnk_clk);
  endtask

  // Tell whether the lone word of the armed attempt is due in this clock
  function automatic bit lead_due();
    int index;
    if (!TRACK || !armed.valid || armed.serial == lead_serial || trigger_due < 0) return 1'b0;
    index = lead_fault_at(armed, PORT);
    return index >= 0 && core_cycle >= trigger_due - longint'(lead_faults[index].clocks);
  endfunction

  // Send a control word of another type with the other fields of the good header of frame 0 of
  // the armed attempt
  task automatic put_lead();
    bit [111:0] word;
    lead_fault_t lead;
    lead = lead_faults[lead_fault_at(armed, PORT)];
    word = '0;
    word[111:108] = 4'(lead.ctrl_type);
    word[91:84] = 8'(armed.event_id);
    word[83:76] = 8'(PORT);
    word[59:48] = 12'(PAYLOAD_WORDS);
    put(1'b1, 1'b1, word);
    lone_open   = !lone_open;
    lead_serial = armed.serial;
    lead_cycle  = core_cycle;
    lead_clocks = lead.clocks;
    lead_words_sent++;
    $display("[%0d] port %0d: lone control word of type %0d for ID %0d, trigger due at %0d",
             core_cycle, PORT, lead.ctrl_type, armed.event_id, trigger_due);
    if (core_cycle > trigger_due - longint'(lead.clocks) + 2)
      error($sformatf(
            "port %0d: lone word for ID %0d sent %0d clocks late",
            PORT,
            armed.event_id,
            core_cycle - (trigger_due - longint'(lead.clocks))
            ));
  endtask

  // Send the header of frame 0 with another type, in the link clock after the request is accepted
  task automatic send_request_word(attempt_t run);
    bit [111:0] word;
    if (core_cycle > request_cycle + 1)
      error($sformatf(
            "port %0d: request word of ID %0d sent %0d clocks after its request",
            PORT,
            run.event_id,
            core_cycle - request_cycle
            ));
    word = '0;
    word[111:108] = 4'(link_ctrl_type_at(run, PORT, 0));
    word[91:84] = 8'(run.event_id);
    word[83:76] = 8'(PORT);
    word[59:48] = 12'(PAYLOAD_WORDS);
    put(1'b1, 1'b1, word);
    lone_open = !lone_open;
    $display("[%0d] port %0d: control word of type %0d with the request of ID %0d", core_cycle,
             PORT, word[111:108], run.event_id);
  endtask

  // Send the control word asked for in a core reset, with random other bits
  task automatic put_reset_word();
    bit [111:0] word;
    word = 112'({$urandom, $urandom, $urandom, $urandom});
    word[111:108] = 4'(reset_word_asked[PORT]);
    put(1'b1, 1'b1, word);
    reset_word_asked.delete(PORT);
    reset_word_sent[PORT] = core_cycle;
    $display("[%0d] port %0d: control word of type %0d with rst_n %b", core_cycle, PORT,
             word[111:108], rst_n);
  endtask

  // Reset the link side in the idle gap after a frame, up to the clock before the next header
  task automatic gap_reset(real header_time, int count, int epoch);
    real drained;
    drained = $realtime + DRAIN_CLOCKS * core_period;
    wait_until(drained, count, epoch);
    put_idle();
    /* verilator lint_off ZERODLY */
    #($urandom_range(1, int'(link_period) - 10));
    /* verilator lint_on ZERODLY */
    gap_rst_n = 1'b0;
    gap_resets++;
    $display("[%0d] link reset asserted in the gap after frame %0d", core_cycle, link_reset_frame);

    // Garbage words while in reset must be ignored
    forever begin
      @(posedge lnk_clk);
      if (aborted(count, epoch)) break;
      put(1'($urandom), 1'($urandom), 112'({$urandom, $urandom, $urandom, $urandom}));
      if ($realtime + link_period >= header_time) break;
    end
  endtask

  function automatic string gap_name(link_fault_kind_t kind);
    string name;
    if (kind == LF_DROP) name = "drop";
    else name = "stale";
    return name;
  endfunction

  // Send the frames of one triggered attempt
  task automatic send_event(bit slot, int count);
    attempt_t run;
    int epoch;
    int stop_frame;
    int shift;
    int skew;
    link_fault_kind_t pending_gap;
    int pending_frame;
    bit gap_next;
    int open_lone;
    int withheld;

    ports_sending++;
    run = started[slot];
    epoch = start_epoch[slot];
    stop_frame = stop_frame_of(run, PORT);
    skew = skew_of(PORT);
    shift = 0;
    pending_gap = LF_NONE;
    pending_frame = 0;
    gap_next = 1'b0;
    open_lone = -1;
    withheld = -2;

    // Ports lost at frame 0, or deadline erasures from the stop frame on
    if (stop_frame < frames) begin
      int skew_limit;
      int watchdog;
      int deadline;
      skew_limit = working_value(R_SKEW);
      if (every_port_lost(run)) begin
        if (PORT == 0)
          add_detection($sformatf("ports_lost_e%0d", run.event_index), 'h06, 'h06, 0, 0,
                        start_cycle[slot] + as_cycles(FRAME_CLOCKS + skew_limit), 1'b1);
        add_detection($sformatf("deadline_p%0d_f0", PORT), 'h05, 'h05, PORT, 0,
                      start_cycle[slot] + as_cycles(FRAME_CLOCKS + skew_limit), 1'b0);
      end else begin
        // Expect no deadline within a clock of the event watchdog or after it. A record that
        // comes for one in that clock is still compared with the model's optional record.
        watchdog = watchdog_clocks(run);
        for (int frame = stop_frame; frame < frames; frame++) begin
          deadline = (frame + 1) * FRAME_CLOCKS + skew_limit;
          if (watchdog >= 0 && deadline > watchdog - 2) break;
          add_detection($sformatf("deadline_p%0d_f%0d", PORT, frame), 'h05, 'h05, PORT, frame,
                        start_cycle[slot] + as_cycles(deadline), 1'b1);
        end
      end
    end

    for (int frame = 0; frame < frames; frame++) begin
      link_fault_kind_t kind;
      bit [111:0] words[$];
      real moment;
      longint limit;
      if (aborted(count, epoch) || frame >= stop_frame) break;
      sending_frame = frame;
      sending_last = stop_frame;
      kind = link_fault_at(run, PORT, frame);

      // Withhold the frame after an overrate frame, which leaves its slot to the deadline
      if (frame == withheld) begin
        add_detection($sformatf("withheld_p%0d_f%0d", PORT, frame), 'h05, 'h05, PORT, frame,
                      start_cycle[slot] +
                      as_cycles((frame + 1) * FRAME_CLOCKS + working_value(R_SKEW)), 1'b1);
        continue;
      end
      moment = start_time[slot] + real'(skew + FRAME_CLOCKS * frame + shift) * core_period;
      wait_until(moment, count, epoch);
      if (aborted(count, epoch)) break;

      // A link reset ends with this header
      if (kind == LF_DROP) begin
        lone_open = 1'b0;
        put_idle();
        pending_gap = kind;
        pending_frame = frame;
        continue;
      end

      // A lone word in place of the frame, which the next header closes
      if (kind == LF_SOLE) begin
        send_lone(4'(link_ctrl_type_at(run, PORT, frame)));
        lone_open = !lone_open;
        if (lone_open) open_lone = frame;
        continue;
      end
      build_frame(slot, frame, kind, words);

      // Close the frame of a lone control word with this header. A word that
      // meets a frame still open from before the trigger closes that one.
      if (kind == LF_LONE || kind == LF_PAIR) begin
        send_lone(4'(link_ctrl_type_at(run, PORT, frame)), (kind == LF_PAIR) ? 2 : 1);
        if (kind == LF_PAIR || !lone_open) open_lone = frame;
      end
      lone_open = 1'b0;
      if (open_lone >= 0) begin
        add_detection($sformatf("lone_p%0d_f%0d", PORT, open_lone), 'h02, 'h02, PORT, open_lone,
                      core_cycle, 1'b1);
        open_lone = -1;
      end
      if (gap_next)
        $display("[%0d] link reset released with the header of frame %0d", core_cycle, frame);
      if (kind == LF_OVERFLOW && !gap_next) send_burst(words, frame);
      else if (kind == LF_OVERRATE && !gap_next) send_overrate(words, frame);
      else if (kind == LF_INNER)
        send_words(words, gap_next, $urandom_range(1, PAYLOAD_WORDS - 1),
                   4'(link_ctrl_type_at(run, PORT, frame)));
      else send_words(words, gap_next);
      gap_next = 1'b0;

      // A lone word right after the trailer, which the next header closes
      if (kind == LF_TAIL) begin
        send_lone(4'(link_ctrl_type_at(run, PORT, frame)));
        lone_open = 1'b1;
        open_lone = frame + 1;
      end

      // Check the timing the expected results rely on
      limit = start_cycle[slot] + as_cycles((frame + 1) * FRAME_CLOCKS + frame_latency_max);
      if (core_cycle > limit && !start_late[slot])
        error($sformatf("port %0d frame %0d trailer at cycle %0d, after the latest arrival %0d",
                        PORT, frame, core_cycle, limit));

      // Record the fault as the link side sees it
      case (kind)
        LF_CRC:
        add_detection($sformatf("crc_p%0d_f%0d", PORT, frame), 'h01, 'h01, PORT, frame,
                      core_cycle, 1'b1);
        LF_INDEX:
        add_detection($sformatf("index_p%0d_f%0d", PORT, frame), 'h01, 'h02, PORT, frame,
                      core_cycle, 1'b1);
        LF_MALFORMED, LF_TYPE, LF_INNER:
        add_detection($sformatf("malformed_p%0d_f%0d", PORT, frame), 'h02, 'h02, PORT, frame,
                      core_cycle, 1'b1);
        LF_SHORT, LF_LONG, LF_OVERFLOW, LF_OVERRATE:
        add_detection($sformatf("length_p%0d_f%0d", PORT, frame), 'h03, 'h03, PORT, frame,
                      core_cycle, 1'b1);
        default: ;
      endcase
      if (kind == LF_OVERRATE) withheld = frame + 1;

      // The frame after the withheld one comes while the withheld slot is still expected
      if (withheld >= 0 && frame == withheld + 1)
        add_detection($sformatf("after_withheld_p%0d_f%0d", PORT, frame), 'h04, 'h04, PORT, frame,
                      core_cycle, 1'b1);
      if (pending_gap != LF_NONE) begin
        add_detection($sformatf("%s_p%0d_f%0d", gap_name(pending_gap), PORT, pending_frame), 'h04,
                      'h04, PORT, pending_frame, core_cycle, 1'b1);
        pending_gap = LF_NONE;
      end
      if (kind == LF_STALE) begin
        pending_gap = kind;
        pending_frame = frame;
      end

      // Reset the link side before the next frame
      if (PORT == 0 && run.serial == link_reset_serial && frame == link_reset_frame &&
          frame + 1 < stop_frame) begin
        shift = link_reset_shift;
        gap_reset(start_time[slot] + real'(skew + FRAME_CLOCKS * (frame + 1) + shift) * core_period,
                  count, epoch);
        gap_next = 1'b1;
      end
    end

    sending_frame = -1;
    ports_sending--;

    // A gap in the last frame is found by its deadline
    if (pending_gap != LF_NONE)
      add_detection($sformatf("%s_p%0d_f%0d", gap_name(pending_gap), PORT, pending_frame), 'h05,
                    'h04, PORT, pending_frame,
                    start_cycle[slot] +
                    as_cycles((pending_frame + 1) * FRAME_CLOCKS + working_value(R_SKEW)), 1'b1);
    gap_rst_n = 1'b1;
  endtask

  // Send every triggered attempt, the newest first
  initial begin
    int done_count;
    int request_serial;
    void'($urandom(plusarg_seed() * 131 + PORT + 7));
    lnk_valid = 1'b0;
    lnk_ctrl = 1'b0;
    lnk_data = '0;
    gap_rst_n = 1'b1;
    frames_sent = 0;
    events_started = 0;
    gap_resets = 0;
    sending_frame = -1;
    lead_serial = -1;
    lead_cycle = -1;
    lead_clocks = 0;
    done_count = 0;
    request_serial = 0;
    forever begin
      @(posedge lnk_clk);

      // Mark a new request, with a stray word when the case asks for one
      if (rst_n === 1'b1 && armed.valid && armed.serial != request_serial) begin
        request_serial = armed.serial;
        if (link_fault_at(armed, PORT, 0) == LF_REQUEST) send_request_word(armed);
        else if (lead_due()) put_lead();
        else put_idle();
      end else if (lead_due()) begin
        put_lead();
      end else if (TRACK && reset_word_asked.exists(PORT)) begin
        put_reset_word();
      end else begin
        put_idle();
      end
      if (start_count != done_count) begin
        done_count = start_count;
        send_event(1'(done_count % 2), done_count);
      end
    end
  end

endmodule
