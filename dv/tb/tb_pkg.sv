// Top-level testbench shared state
package tb_pkg;

  // Link fault kinds of faults.txt
  typedef enum int {
    LF_NONE,
    LF_CRC,
    LF_INDEX,
    LF_DROP,
    LF_MALFORMED,
    LF_STALE,
    LF_SHORT,
    LF_LONG,
    LF_STOP,
    LF_OVERFLOW,
    LF_TYPE,
    LF_LONE,
    LF_PAIR,
    LF_TAIL,
    LF_SOLE,
    LF_INNER,
    LF_REQUEST,
    LF_OVERRATE
  } link_fault_kind_t;

  typedef struct {
    int volume;
    int pass;
    int event_index;
    int attempt;
    int port;
    int frame;
    link_fault_kind_t kind;
    int ctrl_type;
  } link_fault_t;

  typedef struct {
    int volume;
    int pass;
    int event_index;
    int attempt;
  } trig_fault_t;

  // A lone control word sent a number of core clocks before the trigger of an attempt
  typedef struct {
    int volume;
    int pass;
    int event_index;
    int attempt;
    int port;
    int clocks;
    int ctrl_type;
  } lead_fault_t;

  typedef struct {
    int burst;
    int resp;
  } axi_fault_t;

  // An attempt that the event watchdog ends, with its EVT_TIMEOUT
  typedef struct {
    int volume;
    int pass;
    int event_index;
    int attempt;
    int clocks;
  } watchdog_fault_t;

  // A double-bit error written into one window word, and the nappe of its record
  typedef struct {
    int volume;
    int pass;
    int event_index;
    int attempt;
    int channel;
    int sample;
    int nappe;
    bit done;
  } win_fault_t;

  // One event attempt as the testbench expects it
  typedef struct {
    bit valid;
    int serial;
    int volume;
    int pass;
    int event_index;
    int attempt;
    int event_id;
  } attempt_t;

  // A write burst answered by the memory model
  typedef struct {
    bit [31:0] address;
    bit [1:0] resp;
    longint cycle;
  } done_t;

  // A fault seen by a model and the record it must cause
  typedef struct {
    string name;
    int rec_type;
    int rec_type_alt;
    int index;
    int detail;
    longint cycle;
    bit required;
    bit matched;
  } detection_t;

  localparam int REC_LATENCY_LIMIT = 64;
  localparam int MAX_RETRIES = 2;

  // Register offsets the testbench interprets
  localparam int R_STATUS = 'h00C;
  localparam int R_CTRL = 'h008;
  localparam int R_FAULT_STATUS = 'h020;
  localparam int R_FAULT_WORD0 = 'h024;
  localparam int R_FAULT_WORD1 = 'h028;
  localparam int R_FAULT_POP = 'h02C;
  localparam int R_TBL_SEL = 'h030;
  localparam int R_TBL_ADDR = 'h034;
  localparam int R_TBL_DATA = 'h038;
  localparam int R_BUSY_CYCLES = 'h068;
  localparam int R_BUDGET_CYCLES = 'h06C;
  localparam int R_MODE = 'h100;
  localparam int R_SAMPLES = 'h110;
  localparam int R_SKEW = 'h12C;
  localparam int R_TRIG_TIMEOUT = 'h148;
  localparam int TBL_EVENT = 7;

  // Run state
  string test_name = "tb_top";
  int seed = 1;
  longint core_cycle = 0;
  int core_epoch = 0;
  int errors = 0;
  string first_error = "";

  // Build and case
  string case_dir = "";
  int rows = 1;
  int cols = 64;
  int depth = 512;
  int channels = 64;
  int ports = 1;
  int volumes = 1;
  int passes = 1;
  int events = 1;
  int samples = 16;
  int frames = 1;
  int trig_delay = 32;
  int frame_latency_max = 48;
  int link_skew[int];
  real core_period = 3125.0;
  real link_period = 2942.0;

  // Set while a PHY model runs the link clock at twice its rate
  bit link_fast = 1'b0;

  // Port models sending an overrate frame, which also run the link clock at twice its rate
  int link_fast_ports = 0;

  // Fail a record whose latency the host polls could not measure
  bit latency_strict = 1'b0;

  // Host writes seen so far, and the working copy taken at START
  bit [31:0] shadow[int];
  bit [31:0] working[int];
  int table_select = 0;
  int table_address = 0;
  int event_origin[256];
  int event_group[256];

  // Faults to inject
  link_fault_t link_faults[$];
  trig_fault_t trig_faults[$];
  axi_fault_t axi_faults[$];
  win_fault_t win_faults[$];
  watchdog_fault_t watchdog_faults[$];
  lead_fault_t lead_faults[$];
  int lead_words_sent = 0;

  // Set when a table double-bit error stops the engine, until the next START
  bit table_abort = 1'b0;

  // Echo of the armed attempt, sample s of element e at s * channels + e
  logic [13:0] echo_data[];

  // Attempt tracking
  attempt_t armed;
  longint trigger_due = -1;
  attempt_t history[$];
  int position_volume = 0;
  int position_pass = 0;
  int position_event = 0;
  int position_attempt = 0;
  int attempt_serial = 0;
  longint request_cycle = -1;
  int expected_event_id = 0;
  bit axi_abort_pending = 1'b0;
  int axi_abort_volume = 0;
  int event_boundaries = 0;

  // Link reset in an idle gap (port 0 model)
  int link_reset_serial = -1;
  int link_reset_frame = -1;
  int link_reset_shift = 36;

  // Control word types asked of the port models in a core reset, and the clocks they went out
  int reset_word_asked[int];
  longint reset_word_sent[int];

  // Set during the self-test, when the design clocks are stopped
  bit design_idle = 1'b0;

  // Port models in the middle of an attempt
  int ports_sending = 0;

  // Fault latency bookkeeping
  detection_t detections[$];
  longint appear_cycle[$];
  int queued_seen = 0;

  // Report an error and keep going
  function automatic void error(string message);
    errors++;
    if (first_error == "") first_error = message;
    $display("ERROR at cycle %0d: %s", core_cycle, message);
  endfunction

  // Seed from +seed, 1 by default
  function automatic int plusarg_seed();
    int value;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    return value;
  endfunction

  // Widen a clock count
  function automatic longint as_cycles(int value);
    return longint'(value);
  endfunction

  // Reflected CRC-32, one byte
  function automatic bit [31:0] crc32_byte(bit [31:0] crc, bit [7:0] data);
    bit [31:0] value;
    value = crc ^ {24'd0, data};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = value[0] ? ((value >> 1) ^ 32'hEDB88320) : (value >> 1);
    end
    return value;
  endfunction

  // Add one 112-bit link word, bits 7:0 first
  function automatic bit [31:0] crc32_word(bit [31:0] crc, bit [111:0] word);
    bit [31:0] value;
    value = crc;
    for (int byte_index = 0; byte_index < 14; byte_index++) begin
      value = crc32_byte(value, word[8*byte_index+:8]);
    end
    return value;
  endfunction

  // CRC of a whole frame body (header and payload words)
  function automatic bit [31:0] crc32_frame(bit [111:0] words[$]);
    bit [31:0] value;
    value = 32'hFFFFFFFF;
    foreach (words[index]) value = crc32_word(value, words[index]);
    return ~value;
  endfunction

  // Split a line into words. Verilator's $sscanf returns -1 when a line has fewer fields than its
  // format.
  function automatic void split_words(string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int index = 0; index < line.len(); index++) begin
      byte character;
      character = line[index];
      if (character == " " || character == "\t" || character == "\n" || character == "\r") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(character)};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic bit [31:0] hex_word(string text);
    bit [31:0] value;
    value = '0;
    void'($sscanf(text, "%h", value));
    return value;
  endfunction

  function automatic int decimal_word(string text);
    int value;
    value = 0;
    void'($sscanf(text, "%d", value));
    return value;
  endfunction

  // Compare a 32-digit hex string with x digits against a word
  function automatic bit hex_matches(string expected, bit [127:0] value, int digits);
    for (int digit = 0; digit < digits; digit++) begin
      byte character;
      bit [3:0] nibble;
      character = expected[digit];
      if (character == "x" || character == "X") continue;
      if (character >= "0" && character <= "9") nibble = 4'(int'(character) - int'("0"));
      else if (character >= "a" && character <= "f") nibble = 4'(int'(character) - int'("a") + 10);
      else if (character >= "A" && character <= "F") nibble = 4'(int'(character) - int'("A") + 10);
      else return 1'b0;
      if (value[4*(digits-1-digit)+:4] != nibble) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int skew_of(int port);
    return link_skew.exists(port) ? link_skew[port] : 0;
  endfunction

  function automatic int working_value(int address);
    return working.exists(address) ? int'(working[address]) : 0;
  endfunction

  // Tell whether a link fault belongs to one port in an attempt
  function automatic bit link_fault_on(link_fault_t fault, attempt_t run, int port);
    return fault.volume == run.volume && fault.pass == run.pass &&
        fault.event_index == run.event_index && fault.attempt == run.attempt && fault.port == port;
  endfunction

  // Link fault of one frame of an attempt
  function automatic link_fault_kind_t link_fault_at(attempt_t run, int port, int frame);
    foreach (link_faults[index]) begin
      link_fault_t fault;
      fault = link_faults[index];
      if (link_fault_on(fault, run, port) && fault.frame == frame && fault.kind != LF_STOP)
        return fault.kind;
    end
    return LF_NONE;
  endfunction

  // Tell whether a link fault kind names a control word type
  function automatic bit typed_kind(link_fault_kind_t kind);
    return kind inside {LF_TYPE, LF_LONE, LF_PAIR, LF_TAIL, LF_SOLE, LF_INNER, LF_REQUEST};
  endfunction

  // Control word type of a typed fault on one frame of an attempt
  function automatic int link_ctrl_type_at(attempt_t run, int port, int frame);
    foreach (link_faults[index]) begin
      link_fault_t fault;
      fault = link_faults[index];
      if (link_fault_on(fault, run, port) && fault.frame == frame && typed_kind(fault.kind))
        return fault.ctrl_type;
    end
    return 1;
  endfunction

  // First silent frame of a port in an attempt, frames if none
  function automatic int stop_frame_of(attempt_t run, int port);
    int first;
    first = frames;
    foreach (link_faults[index]) begin
      link_fault_t fault;
      fault = link_faults[index];
      if (link_fault_on(fault, run, port) && fault.kind == LF_STOP && fault.frame < first)
        first = fault.frame;
    end
    return first;
  endfunction

  function automatic bit every_port_lost(attempt_t run);
    for (int port = 0; port < ports; port++) begin
      if (stop_frame_of(run, port) != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Lone word before the trigger of an attempt on one port, -1 if none
  function automatic int lead_fault_at(attempt_t run, int port);
    foreach (lead_faults[index]) begin
      lead_fault_t fault;
      fault = lead_faults[index];
      if (fault.volume == run.volume && fault.pass == run.pass &&
          fault.event_index == run.event_index && fault.attempt == run.attempt &&
          fault.port == port)
        return index;
    end
    return -1;
  endfunction

  function automatic bit trigger_lost(attempt_t run);
    foreach (trig_faults[index]) begin
      if (trig_faults[index].volume == run.volume && trig_faults[index].pass == run.pass &&
          trig_faults[index].event_index == run.event_index &&
          trig_faults[index].attempt == run.attempt)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // EVT_TIMEOUT of an attempt that the event watchdog ends, -1 if it does not
  function automatic int watchdog_clocks(attempt_t run);
    foreach (watchdog_faults[index]) begin
      if (watchdog_faults[index].volume == run.volume && watchdog_faults[index].pass == run.pass &&
          watchdog_faults[index].event_index == run.event_index &&
          watchdog_faults[index].attempt == run.attempt)
        return watchdog_faults[index].clocks;
    end
    return -1;
  endfunction

  // Register the point where the testbench sees a fault
  function automatic void add_detection(string name, int rec_type, int rec_type_alt, int index,
                                        int detail, longint cycle, bit required);
    detection_t entry;
    entry.name = name;
    entry.rec_type = rec_type;
    entry.rec_type_alt = rec_type_alt;
    entry.index = index;
    entry.detail = detail;
    entry.cycle = cycle;
    entry.required = required;
    entry.matched = 1'b0;

    // An attempt triggered after an AXI error is aborted with it, so retire its deadlines too
    if (axi_abort_pending && rec_type == 'h05) begin
      entry.required = 1'b0;
      entry.matched  = 1'b1;
    end
    detections.push_back(entry);
  endfunction

  // Load the echo of one event as the probe sends it
  function automatic void load_echo(int volume, int pass, int event_index);
    string path;
    int handle;
    bit [13:0] word;
    echo_data = new[samples * channels];
    if (case_dir == "") begin
      foreach (echo_data[index])
      echo_data[index] = 14'(((index / channels) * 131 + (index % channels) * 7 + 5));
      return;
    end
    path   = $sformatf("%s/echo_v%0d_p%0d_e%0d.hex", case_dir, volume, pass, event_index);
    handle = $fopen(path, "r");
    if (handle == 0) begin
      error($sformatf("cannot open %s", path));
      return;
    end
    foreach (echo_data[index]) begin
      if ($fscanf(handle, "%h", word) != 1) begin
        error($sformatf("%s ends early at word %0d", path, index));
        break;
      end
      echo_data[index] = word;
    end
    $fclose(handle);
  endfunction

  // Place the next transmit request in the volume, pass, event and attempt order
  function automatic bit on_request(int event_id, int origin, longint cycle);
    attempt_t run;
    bit lost;
    bit fails;
    int mode;
    int expected_origin;
    string note;

    // Check the event ID
    if (event_id != expected_event_id)
      error($sformatf(
            "transmit request with event ID %0d, expected %0d", event_id, expected_event_id));
    expected_event_id = (event_id + 1) % 256;

    // Move on after an AXI abort
    if (axi_abort_pending) begin
      axi_abort_pending = 1'b0;
      if (position_volume == axi_abort_volume) begin
        position_volume++;
        position_pass = 0;
        position_event = 0;
        position_attempt = 0;
        $display("[%0d] volume %0d ends at the AXI abort", cycle, axi_abort_volume);
      end
    end

    run.valid = 1'b1;
    run.serial = ++attempt_serial;
    run.volume = position_volume;
    run.pass = position_pass;
    run.event_index = position_event;
    run.attempt = position_attempt;
    run.event_id = event_id;
    if (run.volume >= volumes) begin
      error($sformatf("transmit request %0d after the last of %0d volumes", event_id, volumes));
      run.valid = 1'b0;
      armed = run;
      return 1'b1;
    end

    // Check the origin
    mode = working_value(R_MODE) & 3;
    expected_origin = (mode == 1) ? event_origin[run.event_index] : (mode == 2) ? run.pass : 0;
    if (origin != expected_origin)
      error($sformatf(
            "transmit request of volume %0d pass %0d event %0d has origin %0d, expected %0d",
            run.volume,
            run.pass,
            run.event_index,
            origin,
            expected_origin
            ));

    load_echo(run.volume, run.pass, run.event_index);
    request_cycle = cycle;
    armed = run;
    history.push_back(run);
    if (history.size() > 1) event_boundaries++;

    // Decide the outcome
    lost  = trigger_lost(run);
    fails = lost || every_port_lost(run) || watchdog_clocks(run) >= 0;
    if (lost)
      add_detection($sformatf("lost_trigger_e%0d", run.event_index), 'h30, 'h30, 0, run.event_index,
                    cycle + longint'(working_value(R_TRIG_TIMEOUT)), 1'b1);

    // A third lost trigger also marks the line group invalid
    if (lost && run.attempt == MAX_RETRIES)
      add_detection($sformatf("group_invalid_e%0d", run.event_index), 'h33, 'h33,
                    event_group[run.event_index], run.event_index, cycle + longint'(working_value(
                    R_TRIG_TIMEOUT)), 1'b1);
    note = "";
    if (lost) note = ", trigger withheld";
    else if (every_port_lost(run)) note = ", every port silent";
    else if (fails) note = ", ended by the event watchdog";
    $display("[%0d] request: volume %0d pass %0d event %0d attempt %0d, ID %0d%s", cycle,
             run.volume, run.pass, run.event_index, run.attempt, event_id, note);

    // Advance the expected position
    if (fails && position_attempt < MAX_RETRIES) begin
      position_attempt++;
    end else begin
      position_attempt = 0;
      position_event++;
      if (position_event == events) begin
        position_event = 0;
        position_pass++;
        if (position_pass == passes) begin
          position_pass = 0;
          position_volume++;
        end
      end
    end
    return lost;
  endfunction

  // Note an AXI error response to a write burst
  function automatic void on_axi_error(int response, bit [31:0] address, longint cycle);
    axi_abort_pending = 1'b1;
    axi_abort_volume  = (history.size() > 0) ? history[$].volume : 0;

    // The abort ends the frame handling of the running event, so its later deadlines may give
    // no record. Retire them, so that a deadline record of a later event with the same port and
    // slot is not taken for one of them.
    foreach (detections[index]) begin
      if (!detections[index].matched && detections[index].rec_type == 'h05 &&
          detections[index].cycle >= cycle - 1) begin
        detections[index].required = 1'b0;
        detections[index].matched  = 1'b1;
      end
    end
    add_detection($sformatf("axi_%s_%08h", response == 3 ? "decerr" : "slverr", address),
                  response == 3 ? 'h41 : 'h40, response == 3 ? 'h41 : 'h40, 0, int'(address[23:8]),
                  cycle, 1'b1);
  endfunction

  // The engine stops on a table double-bit error, and a restart begins a new volume
  function automatic void on_table_abort();
    table_abort = 1'b1;
  endfunction

  function automatic void restart_at(int volume);
    table_abort = 1'b0;
    axi_abort_pending = 1'b0;
    position_volume = volume;
    position_pass = 0;
    position_event = 0;
    position_attempt = 0;
  endfunction

  // Follow the queue depth seen in FAULT_STATUS
  function automatic void note_fault_status(bit [5:0] queued_field, longint cycle);
    int queued;
    queued = int'(queued_field);
    while (queued_seen < queued) begin
      appear_cycle.push_back(cycle);
      queued_seen++;
    end
  endfunction

  // Match a popped record with the fault that caused it
  function automatic void match_record(bit [31:0] word0, bit [31:0] word1, longint appeared);
    int rec_type;
    int index;
    int detail;
    rec_type = int'(word0[31:24]);
    index = int'(word0[19:8]);
    detail = int'(word1[15:0]);
    foreach (detections[entry]) begin
      if (detections[entry].matched) continue;
      if (detections[entry].rec_type != rec_type && detections[entry].rec_type_alt != rec_type)
        continue;
      if (detections[entry].index != index || detections[entry].detail != detail) continue;
      detections[entry].matched = 1'b1;
      if (detections[entry].cycle < 0) begin
        error($sformatf(
              "record %08h %08h for %s, but the testbench saw no detection",
              word0,
              word1,
              detections[entry].name
              ));
      end else if (appeared < 0) begin
        if (latency_strict)
          error(
              $sformatf(
              "record %08h %08h for %s: latency not measured", word0, word1, detections[entry].name
              ));
        $display("record %08h %08h: latency not measured (queued while the host was busy)", word0,
                 word1);
      end else begin
        longint latency;
        latency = appeared - detections[entry].cycle;
        $display("FIGURE fault_latency_%s %0d limit %0d", detections[entry].name, latency,
                 REC_LATENCY_LIMIT);
        if (latency > longint'(REC_LATENCY_LIMIT))
          error($sformatf(
                "record %08h %08h for %s seen %0d clocks after the fault",
                word0,
                word1,
                detections[entry].name,
                latency
                ));
      end
      return;
    end
  endfunction

  // Forget everything that a core reset clears
  function automatic void core_reset_state();
    core_epoch++;
    armed.valid = 1'b0;
    trigger_due = -1;
    history.delete();
    position_volume = 0;
    position_pass = 0;
    position_event = 0;
    position_attempt = 0;
    expected_event_id = 0;
    axi_abort_pending = 1'b0;
    event_boundaries = 0;
    detections.delete();
    appear_cycle.delete();
    queued_seen = 0;
  endfunction

endpackage
