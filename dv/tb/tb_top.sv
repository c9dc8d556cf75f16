// Gabardine-BF top-level testbench
`timescale 1ps / 1ps
`include "gbf_build.vh"

module tb_top;
  import tb_pkg::*;

`include "gbf_params.vh"

  localparam int P = GBF_PORTS;

  typedef struct {
    string command;
    bit [31:0] address;
    bit [31:0] data;
    bit [31:0] mask;
    int clocks;
    int line;
  } host_action_t;

  // Clocks and resets
  reg clk;
  reg lnk_clk;
  reg rst_n;
  reg lnk_rst_tb_n;
  wire lnk_rst_n;

  // The self-test stops the design clocks, so only the models run
  reg design_clocks_on;
  wire design_clk = clk & design_clocks_on;
  wire design_lnk_clk = lnk_clk & design_clocks_on;

  // Clock halves in ps for a 320 MHz core and a 340 MHz link
  localparam int CORE_LOW = 1562;
  localparam int CORE_HIGH = 1563;
  localparam int LINK_LOW = 1470;
  localparam int LINK_HIGH = 1471;
  localparam int FAST_LOW = 735;
  localparam int FAST_HIGH = 736;

  // The longest event is 8192 samples, 65536 clocks
  localparam longint STALL_LIMIT = 200000;

  // Design ports
  wire [P-1:0] lnk_valid;
  wire [P-1:0] lnk_ctrl;
  wire [112*P-1:0] lnk_data;
  // Only the port 0 model resets the link side, so the other ports leave their gap reset unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P-1:0] gap_rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
  wire txr_valid;
  wire txr_ready;
  wire [7:0] txr_event_id;
  wire [5:0] txr_origin;
  wire tx_trigger;
  wire s_axil_awvalid;
  wire s_axil_awready;
  wire [11:0] s_axil_awaddr;
  wire [2:0] s_axil_awprot;
  wire s_axil_wvalid;
  wire s_axil_wready;
  wire [31:0] s_axil_wdata;
  wire [3:0] s_axil_wstrb;
  wire s_axil_bvalid;
  wire s_axil_bready;
  wire [1:0] s_axil_bresp;
  wire s_axil_arvalid;
  wire s_axil_arready;
  wire [11:0] s_axil_araddr;
  wire [2:0] s_axil_arprot;
  wire s_axil_rvalid;
  wire s_axil_rready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire m_axi_awvalid;
  wire m_axi_awready;
  wire [3:0] m_axi_awid;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  wire m_axi_wready;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_bvalid;
  wire m_axi_bready;
  wire [3:0] m_axi_bid;
  wire [1:0] m_axi_bresp;
  wire m_axi_arvalid;
  wire m_axi_arready;
  wire [3:0] m_axi_arid;
  wire [31:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_rvalid;
  wire m_axi_rready;
  wire [3:0] m_axi_rid;
  wire [127:0] m_axi_rdata;
  wire [1:0] m_axi_rresp;
  wire m_axi_rlast;
  wire [7:0] m_axis_tdata;
  wire m_axis_tvalid;
  wire m_axis_tready;
  wire m_axis_tlast;
  wire m_axis_tuser;
  wire m_axis_tid;
  wire irq;

  // The port 0 model may reset the link side in an idle gap
  assign lnk_rst_n = lnk_rst_tb_n & gap_rst_n[0];

  gbf_top u_dut (
      .clk           (design_clk),
      .rst_n         (rst_n),
      .lnk_clk       (design_lnk_clk),
      .lnk_rst_n     (lnk_rst_n),
      .lnk_valid     (lnk_valid),
      .lnk_ctrl      (lnk_ctrl),
      .lnk_data      (lnk_data),
      .txr_valid     (txr_valid),
      .txr_ready     (txr_ready),
      .txr_event_id  (txr_event_id),
      .txr_origin    (txr_origin),
      .tx_trigger    (tx_trigger),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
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
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tid    (m_axis_tid),
      .irq           (irq)
  );

  // Bus-functional models
  for (genvar port = 0; port < P; port++) begin : g_phy
    tb_link_phy #(
        .PORT(port)
    ) u_phy (
        .clk       (clk),
        .rst_n     (rst_n),
        .lnk_clk   (lnk_clk),
        .tx_trigger(tx_trigger),
        .lnk_valid (lnk_valid[port]),
        .lnk_ctrl  (lnk_ctrl[port]),
        .lnk_data  (lnk_data[112*port+:112]),
        .gap_rst_n (gap_rst_n[port])
    );
  end

  tb_trigger u_trigger (
      .clk         (clk),
      .rst_n       (rst_n),
      .txr_valid   (txr_valid),
      .txr_ready   (txr_ready),
      .txr_event_id(txr_event_id),
      .txr_origin  (txr_origin),
      .tx_trigger  (tx_trigger)
  );

  tb_axil_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  tb_axis_sink u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tdata (m_axis_tdata),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tlast (m_axis_tlast),
      .tuser (m_axis_tuser),
      .tid   (m_axis_tid)
  );

  tb_ram_inject u_inject (
      .clk       (clk),
      .tx_trigger(tx_trigger)
  );

  tb_selftest u_selftest (
      .clk    (clk),
      .lnk_clk(lnk_clk)
  );

  // Case contents
  string config_values[string];
  host_action_t actions[$];
  bit [31:0] mem_address[$];
  string mem_digits[$];
  int volume_first[$];
  string record_word0[$];
  string record_word1[$];
  bit record_optional[$];
  bit record_taken[$];
  int record_window;

  // Scoreboard state
  bit running;
  longint max_cycles;
  string host_state = "reset";
  int volumes_compared;
  int mem_mismatches;
  int records_checked;
  int records_popped;
  int overrun_records;
  bit busy_measure;
  real busy_target;
  real busy_min;
  int busy_events;
  int busy_done;
  bit [31:0] vol_base;
  bit [31:0] vol_stride;
  int vol_ring;
  int irq_rises;
  int link_reset_accesses;
  longint last_activity;
  int activity_seen;

  // Every model samples at the rising edge and drives 1 ps later with blocking assignments,
  // because two nonblocking writes of one timed process can land in the wrong order in this
  // simulator release.

  // Count core clocks at the falling edge so every model reads one value per rising edge
  initial begin
    forever begin
      @(negedge clk);
      core_cycle++;
    end
  end

  initial begin
    clk = 1'b0;
    #1;
    forever begin
      #(CORE_LOW) clk = 1'b1;
      #(CORE_HIGH) clk = 1'b0;
    end
  end

  // Start the link clock at a random phase
  initial begin
    lnk_clk = 1'b0;
    #2;
    /* verilator lint_off ZERODLY */
    #($urandom_range(1, LINK_LOW + LINK_HIGH));
    /* verilator lint_on ZERODLY */
    forever begin
      if (link_fast || link_fast_ports > 0) #(FAST_LOW) lnk_clk = 1'b1;
      else #(LINK_LOW) lnk_clk = 1'b1;
      if (link_fast || link_fast_ports > 0) #(FAST_HIGH) lnk_clk = 1'b0;
      else #(LINK_HIGH) lnk_clk = 1'b0;
    end
  end

  // Where the run stood, for a failure report
  function automatic void report_state();
    int pending;
    pending = 0;
    foreach (detections[index]) if (!detections[index].matched) pending++;
    $display("state: %0d attempts, %0d of %0d volumes compared, %0d of %0d records checked, %0d faults without a record yet",
             history.size(), volumes_compared, volume_first.size(), records_checked,
             record_word0.size(), pending);
    if (busy_measure && busy_events > 0)
      $display("FIGURE busy_ratio %.4f target %.2f", busy_min, busy_target);
  endfunction

  // End the test
  function automatic void finish();
    string more;
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      more = "";
      if (errors > 1) more = $sformatf(" (and %0d more errors)", errors - 1);
      if (test_name != "tb_selftest") report_state();
      $display("FAIL %s: %s%s", test_name, first_error, more);
      $fatal(1, "%s failed", test_name);
    end
  endfunction

  function automatic void fail_now(string reason);
    error(reason);
    finish();
  endfunction

  // Watchdog
  initial begin
    forever begin
      @(posedge clk);
      if (running && core_cycle > max_cycles)
        fail_now($sformatf("watchdog: no end after %0d clocks, %s", max_cycles, host_state));
      if (running && errors > 100) fail_now("too many errors");
    end
  end

  // Interrupt activity for the log
  initial begin
    irq_rises = 0;
    link_reset_accesses = 0;
    forever begin
      @(posedge irq);
      irq_rises++;
    end
  end

  // Case files
  function automatic int config_int(string key, int fallback);
    int value;
    if (!config_values.exists(key)) return fallback;
    void'($sscanf(config_values[key], "%d", value));
    return value;
  endfunction

  function automatic bit [31:0] config_hex(string key, bit [31:0] fallback);
    bit [31:0] value;
    if (!config_values.exists(key)) return fallback;
    void'($sscanf(config_values[key], "%h", value));
    return value;
  endfunction

  function automatic int open_case_file(string name, bit required);
    int handle;
    handle = $fopen({case_dir, "/", name}, "r");
    if (handle == 0 && required) fail_now($sformatf("cannot open %s/%s", case_dir, name));
    return handle;
  endfunction

  function automatic void read_config();
    int handle;
    string line;
    handle = open_case_file("config.txt", 1'b1);
    while ($fgets(line, handle) != 0) begin
      int split;
      split = -1;
      for (int index = 0; index < line.len(); index++) begin
        if (line[index] == "=") begin
          split = index;
          break;
        end
      end
      if (split < 1) continue;
      config_values[line.substr(0, split-1)] = line.substr(split + 1, line.len() - 1);
    end
    $fclose(handle);

    rows = config_int("rows", 0);
    cols = config_int("cols", 0);
    depth = config_int("depth", 0);
    channels = config_int("channels", rows * cols);
    ports = config_int("ports", channels / 64);
    volumes = config_int("volumes", 1);
    passes = config_int("passes", 1);
    events = config_int("events", 1);
    samples = config_int("samples", 16);
    frames = config_int("frames", samples / 16);
    trig_delay = config_int("trig_delay", 32);
    frame_latency_max = config_int("frame_latency_max", 48);
    for (int port = 0; port < ports; port++)
      link_skew[port] = config_int($sformatf("link_skew_%0d", port), 0);
    vol_base = config_hex("vol_base", 0);
    vol_stride = config_hex("vol_stride", 0);
    vol_ring = config_int("vol_ring", 1);
    u_mem.header_base = vol_base;
    u_mem.header_stride = vol_stride;
    u_mem.header_ring = vol_ring;
    if (rows != GBF_ROWS || cols != GBF_COLS || depth != GBF_D)
      fail_now($sformatf("case is for a %0dx%0d build with D %0d, simulation is %0dx%0d with D %0d",
                         rows, cols, depth, GBF_ROWS, GBF_COLS, GBF_D));
    if (config_int("core_clk_mhz", 320) != 320 || config_int("link_clk_mhz", 340) != 340 ||
        samples > 8192 || frames * 16 != samples)
      fail_now("config.txt has a core clock or sample count the testbench does not support");
  endfunction

  function automatic void read_faults();
    int handle;
    string line;
    string words[$];
    handle = open_case_file("faults.txt", 1'b0);
    if (handle == 0) return;
    while ($fgets(line, handle) != 0) begin
      split_words(line, words);
      if ((words.size() == 8 || words.size() == 9) && words[0] == "LINK") begin
        link_fault_t link;
        link.volume = decimal_word(words[1]);
        link.pass = decimal_word(words[2]);
        link.event_index = decimal_word(words[3]);
        link.attempt = decimal_word(words[4]);
        link.port = decimal_word(words[5]);
        link.frame = (words[6] == "last") ? frames - 1 : decimal_word(words[6]);
        case (words[7])
          "crc": link.kind = LF_CRC;
          "index": link.kind = LF_INDEX;
          "drop": link.kind = LF_DROP;
          "malformed": link.kind = LF_MALFORMED;
          "stale": link.kind = LF_STALE;
          "short": link.kind = LF_SHORT;
          "long": link.kind = LF_LONG;
          "stop": link.kind = LF_STOP;
          "overflow": link.kind = LF_OVERFLOW;
          "type": link.kind = LF_TYPE;
          "lone": link.kind = LF_LONE;
          "pair": link.kind = LF_PAIR;
          "tail": link.kind = LF_TAIL;
          "sole": link.kind = LF_SOLE;
          "inner": link.kind = LF_INNER;
          "request": link.kind = LF_REQUEST;
          "overrate": link.kind = LF_OVERRATE;
          default: fail_now($sformatf("faults.txt: unknown link fault %s", words[7]));
        endcase

        // Take the control word type of a typed fault
        link.ctrl_type = 1;
        if ((words.size() == 9) != typed_kind(link.kind))
          fail_now($sformatf("faults.txt: %s needs a control word type for typed faults only",
                             line));
        if (words.size() == 9) begin
          link.ctrl_type = decimal_word(words[8]);
          if (link.ctrl_type < 0 || link.ctrl_type > 15 || link.ctrl_type == 1 ||
              link.ctrl_type == 2)
            fail_now($sformatf("faults.txt: %s gives a header, trailer or no control word type",
                               line));
        end
        if (link.kind == LF_OVERFLOW && ports != 1)
          fail_now("faults.txt: an overflow speeds up the shared link clock, so it needs one port");
        link_faults.push_back(link);
      end else if (words.size() == 8 && words[0] == "LEAD") begin
        lead_fault_t lead;
        lead.volume = decimal_word(words[1]);
        lead.pass = decimal_word(words[2]);
        lead.event_index = decimal_word(words[3]);
        lead.attempt = decimal_word(words[4]);
        lead.port = decimal_word(words[5]);
        lead.clocks = decimal_word(words[6]);
        lead.ctrl_type = decimal_word(words[7]);
        if (lead.ctrl_type < 0 || lead.ctrl_type > 15 || lead.ctrl_type == 1 ||
            lead.ctrl_type == 2 || lead.port >= ports)
          fail_now($sformatf("faults.txt: %s gives a header, trailer or missing port", line));
        lead_faults.push_back(lead);
      end else if (words.size() == 6 && words[0] == "TRIG" && words[5] == "lost") begin
        trig_fault_t trig;
        trig.volume = decimal_word(words[1]);
        trig.pass = decimal_word(words[2]);
        trig.event_index = decimal_word(words[3]);
        trig.attempt = decimal_word(words[4]);
        trig_faults.push_back(trig);
      end else if (words.size() == 8 && words[0] == "WIN") begin
        win_fault_t win;
        win.volume = decimal_word(words[1]);
        win.pass = decimal_word(words[2]);
        win.event_index = decimal_word(words[3]);
        win.attempt = decimal_word(words[4]);
        win.channel = decimal_word(words[5]);
        win.sample = decimal_word(words[6]);
        win.nappe = decimal_word(words[7]);
        win.done = 1'b0;
        win_faults.push_back(win);
`ifdef GBF_TB_INJECT
        if (!$test$plusargs("ram_inject"))
          fail_now("faults.txt has a window fault, which needs +ram_inject");
`else
        fail_now("faults.txt has a window fault, which needs a build with GBF_TB_INJECT");
`endif
      end else if (words.size() == 7 && words[0] == "EVT" && words[5] == "watchdog") begin
        watchdog_fault_t watchdog;
        watchdog.volume = decimal_word(words[1]);
        watchdog.pass = decimal_word(words[2]);
        watchdog.event_index = decimal_word(words[3]);
        watchdog.attempt = decimal_word(words[4]);
        watchdog.clocks = decimal_word(words[6]);
        watchdog_faults.push_back(watchdog);
      end else if (words.size() == 3 && words[0] == "AXI" &&
                   (words[2] == "slverr" || words[2] == "decerr")) begin
        axi_fault_t axi;
        axi.burst = decimal_word(words[1]);
        axi.resp = (words[2] == "slverr") ? 2 : 3;
        axi_faults.push_back(axi);
        u_mem.inject[axi.burst] = 2'(axi.resp);
      end else if (words.size() == 5 && words[0] == "AXIV" &&
                   (words[3] == "slverr" || words[3] == "decerr")) begin
        axi_fault_t axi;
        longint key;
        axi.burst = decimal_word(words[2]);
        axi.resp = (words[3] == "slverr") ? 2 : 3;
        axi_faults.push_back(axi);
        key = longint'(decimal_word(words[1])) * 65536 + longint'(axi.burst);
        u_mem.inject_volume[key] = 2'(axi.resp);
        u_mem.inject_delay[key] = decimal_word(words[4]);
      end else if (words.size() == 3 && words[0] == "AXIRD" &&
                   (words[2] == "slverr" || words[2] == "decerr")) begin
        axi_fault_t axi;
        axi.burst = decimal_word(words[1]);
        axi.resp = (words[2] == "slverr") ? 2 : 3;
        axi_faults.push_back(axi);
        u_mem.inject_read[axi.burst] = 2'(axi.resp);
      end else if (words.size() > 0) begin
        fail_now($sformatf("faults.txt: cannot read %s", line));
      end
    end
    $fclose(handle);
    $display(
        "case: %0d link, %0d lead, %0d trigger, %0d AXI and %0d window faults, %0d event watchdog ends",
        link_faults.size(), lead_faults.size(), trig_faults.size(), axi_faults.size(),
        win_faults.size(), watchdog_faults.size());
  endfunction

  function automatic bit is_header(bit [31:0] address);
    bit [31:0] offset;
    if (address < vol_base || vol_stride == 0) return 1'b0;
    offset = address - vol_base;
    return offset % vol_stride == 0 && offset / vol_stride < 32'(vol_ring);
  endfunction

  function automatic void read_expected();
    int handle;
    string line;
    string words[$];
    handle = open_case_file("expected_mem.txt", 1'b1);
    while ($fgets(line, handle) != 0) begin
      bit [31:0] address;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 2 || words[1].len() != 32)
        fail_now($sformatf("expected_mem.txt: bad line %s", line));
      address = hex_word(words[0]);
      if (is_header(address)) volume_first.push_back(mem_address.size());
      else if (volume_first.size() == 0)
        fail_now("expected_mem.txt does not begin with a volume header");
      mem_address.push_back(address);
      mem_digits.push_back(words[1]);
    end
    $fclose(handle);
    handle = open_case_file("expected_records.txt", 1'b1);
    while ($fgets(line, handle) != 0) begin
      split_words(line, words);
      if (words.size() == 0) continue;
      if (!(words.size() == 2 || (words.size() == 3 && words[2] == "optional")) ||
          words[0].len() != 8 || words[1].len() != 8)
        fail_now($sformatf("expected_records.txt: bad line %s", line));
      record_word0.push_back(words[0]);
      record_word1.push_back(words[1]);
      record_optional.push_back(words.size() == 3);
      record_taken.push_back(1'b0);
    end
    $fclose(handle);
    $display("case: %0d volumes with %0d memory words, %0d records expected", volume_first.size(),
             mem_address.size(), record_word0.size());
  endfunction

  function automatic void read_host();
    int handle;
    int line_number;
    string line;
    string words[$];
    handle = open_case_file("host.txt", 1'b1);
    line_number = 0;
    while ($fgets(line, handle) != 0) begin
      host_action_t action;
      line_number++;
      split_words(line, words);
      if (words.size() == 0) continue;
      action.command = words[0];
      action.address = (words.size() > 1) ? hex_word(words[1]) : 0;
      action.data = (words.size() > 2) ? hex_word(words[2]) : 0;
      action.mask = (words.size() > 3) ? hex_word(words[3]) : 0;
      action.clocks = (words.size() > 4) ? int'(hex_word(words[4])) : 0;
      action.line = line_number;
      if (!((action.command == "W" && words.size() == 3) ||
            (action.command == "WE" && words.size() == 3) ||
            (action.command == "R" && words.size() == 4) ||
            (action.command == "READ_AT" && words.size() == 5) ||
            (action.command == "WAIT_VOLUME" && words.size() == 2) ||
            (action.command == "WAIT_STOPPED" && words.size() == 1) ||
            (action.command == "DRAIN_STOPPED" && words.size() == 1) ||
            (action.command == "DRAIN_VOLUME" && words.size() == 2) ||
            (action.command == "RESTART_STOPPED" && words.size() == 1) ||
            (action.command == "INJECT_TBL" && words.size() == 3) ||
            (action.command == "PLANT_TBL" && words.size() == 3) ||
            (action.command == "INJECT_FETCH" && words.size() == 3) ||
            (action.command == "IRQ" && words.size() == 2) ||
            (action.command == "WAIT_STREAM" && words.size() == 2) ||
            (action.command == "STREAM_READY" && words.size() == 2) ||
            (action.command == "CHECK_RECORDS" && words.size() == 1)))
        fail_now($sformatf("host.txt line %0d: cannot read %s", line_number, line));
      actions.push_back(action);
    end
    $fclose(handle);
    $display("case: %0d host actions", actions.size());
  endfunction

  // Live view planes the model expects, in stream order
  function automatic void read_view();
    int handle;
    string line;
    string words[$];
    handle = open_case_file("view.txt", 1'b0);
    if (handle == 0) return;
    while ($fgets(line, handle) != 0) begin
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 3) fail_now($sformatf("view.txt: bad line %s", line));
      u_sink.expect_plane(decimal_word(words[0]), decimal_word(words[1]),
                          {case_dir, "/", words[2]});
    end
    $fclose(handle);
    u_sink.ready_percent = config_int("axis_ready", u_sink.ready_percent);
    u_sink.steady_from = config_int("axis_steady_from", -1);
    if (config_values.exists("axis_stalls")) begin
      split_words(config_values["axis_stalls"], words);
      if (words.size() == 0 || words.size() % 3 != 0)
        fail_now("config.txt: axis_stalls needs plane, pixel and clock triples");
      for (int index = 0; index + 2 < words.size(); index += 3)
        u_sink.add_stall(decimal_word(words[index]), decimal_word(words[index+1]),
                         decimal_word(words[index+2]));
    end
    $display("case: %0d live view planes expected, tready %0d%% random, held high from plane %0d",
             u_sink.plane_file.size(), u_sink.ready_percent, u_sink.steady_from);
  endfunction

  // Decode a memory word address for a mismatch report
  function automatic string describe(bit [31:0] address);
    bit [31:0] offset;
    int lines;
    int brick;
    int position;
    offset = (address - vol_base) % vol_stride;
    if (offset < 256) return $sformatf("header word %0d", offset / 4);
    lines = working_value('h108);
    brick = ((lines * working_value('h10C)) + 255) / 256 * 256;
    if (brick == 0 || lines == 0) return "output";
    position = int'(offset - 256) % brick;
    return $sformatf("brick %0d, nappe %0d, line %0d", int'(offset - 256) / brick, position / lines,
                     position % lines);
  endfunction

  // Compare one volume with the model after its header is written
  function automatic void compare_volume(bit [31:0] header_address);
    int first;
    int last;
    int differ;
    int volume;
    volume = volumes_compared;
    if (volume >= volume_first.size()) begin
      error($sformatf("header written at %08h, but the model expects only %0d volumes",
                      header_address, volume_first.size()));
      return;
    end
    first = volume_first[volume];
    last = (volume + 1 < volume_first.size()) ? volume_first[volume+1] : mem_address.size();
    if (mem_address[first] != header_address)
      error($sformatf("volume %0d header written at %08h, expected at %08h", volume, header_address,
                      mem_address[first]));
    differ = 0;
    for (int index = first; index < last; index++) begin
      bit [31:0] address;
      bit [127:0] value;
      bit written;
      address = mem_address[index];
      written = u_mem.memory.exists(address[31:4]);
      value = written ? u_mem.memory[address[31:4]] : '0;
      if (written && hex_matches(mem_digits[index], value, 32)) continue;
      differ++;
      if (differ <= 8)
        $display("  %08h (%s): expected %s, seen %s", address, describe(address), mem_digits[index],
                 written ? $sformatf("%032h", value) : "nothing written");
    end
    $display("[%0d] volume %0d compared: %0d words, %0d differ", core_cycle, volume, last - first,
             differ);
    if (differ > 0)
      error($sformatf("volume %0d: %0d of %0d memory words differ from the model", volume, differ,
                      last - first));
    mem_mismatches += differ;
    volumes_compared++;
  endfunction

  // Expect the watchdog record of a triggered attempt, and the group record after its last retry
  initial begin
    forever begin
      @(posedge clk);
      if (running && rst_n === 1'b1 && tx_trigger === 1'b1 && armed.valid &&
          watchdog_clocks(armed) >= 0) begin
        longint fired;
        fired = core_cycle + as_cycles(watchdog_clocks(armed));
        add_detection($sformatf("watchdog_id%0d", armed.event_id), 'h32, 'h32,
                      event_group[armed.event_index], armed.event_index, fired, 1'b1);
        if (armed.attempt == MAX_RETRIES)
          add_detection($sformatf("group_invalid_e%0d", armed.event_index), 'h33, 'h33,
                        event_group[armed.event_index], armed.event_index, fired, 1'b1);
      end
    end
  end

  // Expect the health records of a triggered attempt by its event ID
  function automatic void expect_health(int event_id, longint trigger);
    int max_skew;
    int offset;
    longint check_end;
    max_skew = 0;
    for (int port = 0; port < ports; port++) if (link_skew[port] > max_skew) max_skew = link_skew[port];

    // Latest end of the check, after the last trailer and the focal points that wait for it
    offset = 128 * frames + max_skew + frame_latency_max + config_int("hlth_check_allowance", 0);
    check_end = trigger + longint'(offset);
    foreach (record_word0[index]) begin
      string word0;
      string word1;
      word0 = record_word0[index];
      word1 = record_word1[index];
      if (word0.substr(0, 2) != "507") continue;
      if (word0.substr(6, 7) == "xx" || hex_word(word0.substr(6, 7)) != 32'(event_id)) continue;
      add_detection($sformatf("health_%s_id%0d", word0.substr(3, 5), event_id), 'h50, 'h50,
                    int'(hex_word(word0.substr(3, 5))), int'(hex_word(word1.substr(4, 7))), check_end,
                    1'b1);
    end
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (running && rst_n === 1'b1 && tx_trigger === 1'b1 && armed.valid &&
          config_values.exists("hlth_check_allowance"))
        expect_health(armed.event_id, core_cycle);
    end
  end

  // Volume headers as the memory model completes them
  initial begin
    forever begin
      @(posedge clk);
      while (running && u_mem.done.size() > 0) begin
        done_t entry;
        entry = u_mem.done.pop_front();
        if (entry.resp == 2'b00 && is_header(entry.address)) begin
          u_sink.volume_done_cycle = entry.cycle;
          compare_volume(entry.address);
        end
      end
    end
  end

  // Host helpers that keep the testbench view of the configuration
  task automatic host_write(host_action_t action, bit immediate);
    bit [1:0] response;
    bit [1:0] wanted;
    wanted = (action.command == "WE") ? 2'b10 : 2'b00;
    u_host.write(action.address[11:0], action.data, response, immediate);
    if (response != wanted) begin
      error($sformatf("host.txt line %0d: write %03h <- %08h got response %0d, expected %0d",
                      action.line, action.address, action.data, response, wanted));
      return;
    end
    if (wanted != 2'b00) return;
    if (action.address >= 'h100) shadow[int'(action.address)] = action.data;
    case (int'(action.address))
      R_CTRL: begin
        if (action.data[0]) begin
          working = shadow;
          $display("[%0d] host: START", core_cycle);
        end
        if (action.data[1]) $display("[%0d] host: STOP", core_cycle);
      end
      R_TBL_SEL: begin
        table_select = int'(action.data[3:0]);
        table_address = 0;
      end
      R_TBL_ADDR: table_address = int'(action.data);
      R_TBL_DATA: begin
        if (table_select == TBL_EVENT && table_address < 256) begin
          event_origin[table_address] = int'(action.data[13:8]);
          event_group[table_address] = int'(action.data[7:0]);
        end
        table_address++;
      end
      default: ;
    endcase
  endtask

  task automatic host_read(bit [11:0] address, output bit [31:0] data, input bit immediate,
                           input bit measured);
    bit [1:0] response;
    u_host.read(address, data, response, immediate);
    if (response != 2'b00)
      error($sformatf("read %03h got response %0d, expected OKAY", address, response));
    if (address == 12'(R_FAULT_STATUS)) note_fault_status(data[5:0], measured ? core_cycle : -1);
  endtask

  // Busy and budgeted cycles of each finished event
  task automatic read_busy();
    bit [31:0] busy;
    bit [31:0] budget;
    attempt_t run;
    longint started;
    run = history[busy_done];
    started = core_cycle;
    host_read(12'(R_BUSY_CYCLES), busy, 1'b0, 1'b0);
    host_read(12'(R_BUDGET_CYCLES), budget, 1'b0, 1'b0);
    busy_done++;
    if (budget == 0) begin
      error($sformatf("BUDGET_CYCLES is 0 after volume %0d event %0d", run.volume,
                      run.event_index));
      return;
    end
    busy_events++;
    if (real'(busy) / real'(budget) < busy_min) busy_min = real'(busy) / real'(budget);
    $display("[%0d] busy: volume %0d event %0d, BUSY_CYCLES %0d, BUDGET_CYCLES %0d, ratio %.4f (read in %0d clocks)",
             core_cycle, run.volume, run.event_index, busy, budget, real'(busy) / real'(budget),
             core_cycle - started);
  endtask

  // Poll STATUS until a volume count or the stop, watching the fault queue in between. The drain
  // commands pop the records as they come, and RESTART_STOPPED reads STATUS in every other access,
  // so that its START follows the stop closely.
  task automatic host_wait(host_action_t action);
    bit [31:0] data;
    bit volume_count;
    bit drain;
    int status_every;
    int poll;
    longint next_report;
    poll = 0;
    next_report = core_cycle + 20000;
    activity_seen = -1;
    volume_count = action.command == "WAIT_VOLUME" || action.command == "DRAIN_VOLUME";
    drain = action.command == "DRAIN_STOPPED" || action.command == "DRAIN_VOLUME" ||
        action.command == "RESTART_STOPPED";
    status_every = (action.command == "RESTART_STOPPED") ? 2 : 4;
    host_state = volume_count ?
        $sformatf("host waiting for volume count %0d", action.address) : "host waiting for the stop";
    if (drain) host_state = {host_state, ", popping records"};
    $display("[%0d] host: %s", core_cycle, host_state);
    forever begin
      if (busy_measure && busy_done + 1 < history.size()) read_busy();

      // Read STATUS in the first clock after a link reset ends
      if (link_reset_serial > 0 && lnk_rst_n === 1'b0 && rst_n === 1'b1) begin
        @(posedge lnk_rst_n);
        #1;
        host_read(12'(R_STATUS), data, 1'b1, 1'b0);
        link_reset_accesses++;
        $display("[%0d] host: STATUS %08h read in the first clock after the link reset", core_cycle,
                 data);
      end

      // Give up when neither a transmit request nor a memory write has come for a long time
      if (history.size() + u_mem.bursts_written != activity_seen) begin
        activity_seen = history.size() + u_mem.bursts_written;
        last_activity = core_cycle;
      end
      if (core_cycle - last_activity > STALL_LIMIT)
        fail_now($sformatf("no transmit request or memory write for %0d clocks, %s", STALL_LIMIT,
                           host_state));
      if (poll % status_every == 0) begin
        host_read(12'(R_STATUS), data, 1'b0, 1'b0);
        if (volume_count && data[31:16] >= action.address[15:0]) break;
        if (!volume_count && data[1:0] == 2'b00) break;
        if (core_cycle >= next_report) begin
          $display("[%0d] host: STATUS %08h, %0d attempts so far, %0d volumes compared", core_cycle,
                   data, history.size(), volumes_compared);
          next_report = core_cycle + 20000;
        end
      end else begin
        host_read(12'(R_FAULT_STATUS), data, 1'b0, 1'b1);
        if (drain && data[5:0] != 6'd0) check_records();
      end
      poll++;
    end
    host_state = "host replaying host.txt";
  endtask

  // Wait until the sink has compared a number of planes
  task automatic wait_stream(int count);
    longint last_change;
    int seen;
    host_state = $sformatf("host waiting for live view plane %0d", count);
    $display("[%0d] host: %s", core_cycle, host_state);
    seen = u_sink.transfers;
    last_change = core_cycle;
    while (u_sink.planes_done < count) begin
      @(posedge clk);
      if (u_sink.transfers != seen) begin
        seen = u_sink.transfers;
        last_change = core_cycle;
      end
      if (core_cycle - last_change > STALL_LIMIT)
        fail_now($sformatf("no live view transfer for %0d clocks, %0d of %0d planes done",
                           STALL_LIMIT, u_sink.planes_done, count));
    end
    #1;
    host_state = "host replaying host.txt";
  endtask

  // Find a popped record among the expected ones not yet seen. It may come up to record_window - 1
  // places early, and an optional record is passed over.
  function automatic int find_record(bit [31:0] word0, bit [31:0] word1);
    int required;
    required = 0;
    for (int index = records_checked; index < record_word0.size(); index++) begin
      if (record_taken[index]) continue;
      if (hex_matches(record_word0[index], 128'(word0), 8) &&
          hex_matches(record_word1[index], 128'(word1), 8))
        return index;
      if (!record_optional[index]) begin
        required++;
        if (required >= record_window) break;
      end
    end
    return -1;
  endfunction

  // Move past the records seen, and past an optional one once record_window later ones are seen
  function automatic void advance_records();
    forever begin
      int later;
      if (records_checked >= record_word0.size()) break;
      if (record_taken[records_checked]) begin
        records_checked++;
        continue;
      end
      if (!record_optional[records_checked]) break;
      later = 0;
      for (int index = records_checked + 1; index < record_word0.size(); index++)
        if (record_taken[index]) later++;
      if (later < record_window) break;
      $display("optional record %0d (%s %s) did not come", records_checked,
               record_word0[records_checked], record_word1[records_checked]);
      records_checked++;
    end
  endfunction

  // Expected records still missing, optional ones aside
  function automatic int records_missing();
    int missing;
    missing = 0;
    for (int index = records_checked; index < record_word0.size(); index++)
      if (!record_taken[index] && !record_optional[index]) missing++;
    return missing;
  endfunction

  // Pop every queued record and compare it with the model
  task automatic check_records();
    bit [31:0] status;
    int queued;
    host_read(12'(R_FAULT_STATUS), status, 1'b0, latency_strict);
    queued = int'(status[5:0]);
    $display("[%0d] host: FAULT_STATUS %08h, %0d records queued", core_cycle, status, queued);
    for (int index = 0; index < queued; index++) begin
      bit [31:0] words[2];
      longint appeared;
      bit [1:0] response;
      int found;
      host_read(12'(R_FAULT_WORD0), words[0], 1'b0, 1'b0);
      host_read(12'(R_FAULT_WORD1), words[1], 1'b0, 1'b0);
      u_host.write(12'(R_FAULT_POP), 32'h1, response);
      if (response != 2'b00) error("FAULT_POP write did not get OKAY");
      appeared = -1;
      if (appear_cycle.size() > 0) appeared = appear_cycle.pop_front();
      if (queued_seen > 0) queued_seen--;
      records_popped++;
      if (words[0][31:24] == 8'h10) overrun_records++;
      found = (records_checked < record_word0.size()) ? find_record(words[0], words[1]) : -1;
      if (records_checked >= record_word0.size() || (found < 0 && record_window > 1)) begin
        error($sformatf("record %08h %08h not expected by the model (next expected is record %0d)",
                        words[0], words[1], records_checked));
      end else begin
        string expected[2];
        expected[0] = record_word0[records_checked];
        expected[1] = record_word1[records_checked];
        if (found < 0) begin
          string note;
          note = "";
          for (int later = records_checked + 1; later < record_word0.size(); later++) begin
            if (hex_matches(record_word0[later], 128'(words[0]), 8) &&
                hex_matches(record_word1[later], 128'(words[1]), 8))
              note = $sformatf(", which the model expects as record %0d", later);
          end
          error($sformatf("record %0d is %08h %08h, expected %s %s%s", records_checked, words[0],
                          words[1], expected[0], expected[1], note));
          found = records_checked;
        end else begin
          $display("[%0d] record %0d: %08h %08h matches", core_cycle, found, words[0], words[1]);
        end
        record_taken[found] = 1'b1;
        advance_records();
      end
      match_record(words[0], words[1], appeared);

      // Time the records queued while this one was popped
      if (latency_strict) host_read(12'(R_FAULT_STATUS), status, 1'b0, 1'b1);
    end
  endtask

  // A trigger while nothing is armed must give an unexpected trigger record (sequencer, index 0,
  // detail 0) and nothing else
  task automatic check_stray_trigger();
    bit [31:0] data;
    longint deadline;
    host_read(12'(R_FAULT_STATUS), data, 1'b0, 1'b0);
    if (data[5:0] != 6'd0) error($sformatf("FAULT_STATUS %08h before the unexpected trigger", data));
    u_trigger.stray();
    add_detection("unexpected_trigger", 'h31, 'h31, 0, 0, core_cycle, 1'b1);
    #1;
    record_word0.push_back("314000xx");
    record_word1.push_back("xxxx0000");
    record_optional.push_back(1'b0);
    record_taken.push_back(1'b0);
    deadline = core_cycle + 400;
    do host_read(12'(R_FAULT_STATUS), data, 1'b0, 1'b1);
    while (data[5:0] == 6'd0 && core_cycle < deadline);
    check_records();
  endtask

  // Replay host.txt
  task automatic replay_host();
    int writes;
    writes = 0;
    host_state = "host replaying host.txt";
    foreach (actions[index]) begin
      host_action_t action;
      bit immediate;
      bit [31:0] data;
      action = actions[index];
      immediate = index == 0;
      case (action.command)
        "W", "WE": begin
          // Restart after a table stop at the volume count the engine reached
          if (table_abort && action.command == "W" && action.address == R_CTRL && action.data[0]) begin
            bit [1:0] response;
            u_host.read(12'(R_STATUS), data, response, immediate);
            if (response != 2'b00) error("STATUS read before the restart did not get OKAY");
            restart_at(int'(data[31:16]));
            $display("[%0d] host: restart after the table stop at volume %0d", core_cycle,
                     data[31:16]);
          end
          host_write(action, immediate);
          writes++;
          if (writes % 1000 == 0) $display("[%0d] host: %0d writes done", core_cycle, writes);
        end
        "R": begin
          bit [1:0] response;
          u_host.read(action.address[11:0], data, response, immediate);
          if (action.address == R_FAULT_STATUS)
            note_fault_status(data[5:0], latency_strict ? core_cycle : -1);
          if (response != 2'b00)
            error($sformatf("host.txt line %0d: read %03h got response %0d", action.line,
                            action.address, response));
          else if ((data & action.mask) != (action.data & action.mask))
            error($sformatf("host.txt line %0d: read %03h returned %08h, expected %08h under mask %08h",
                            action.line, action.address, data, action.data, action.mask));
        end
        "READ_AT": begin
          bit [1:0] response;
          longint wanted;
          wanted = u_host.b_valid_cycle + longint'(action.clocks);
          if (u_host.b_valid_cycle < 0 || core_cycle >= wanted)
            error($sformatf("host.txt line %0d: clock %0d after the B response is already past",
                            action.line, action.clocks));
          u_host.read_at(action.address[11:0], wanted, data, response);
          if (u_host.ar_taken_cycle != wanted)
            error($sformatf("host.txt line %0d: read %03h taken %0d clocks after the B response, not %0d",
                            action.line, action.address, u_host.ar_taken_cycle - u_host.b_valid_cycle,
                            action.clocks));
          else if (response != 2'b00)
            error($sformatf("host.txt line %0d: read %03h got response %0d", action.line,
                            action.address, response));
          else if ((data & action.mask) != (action.data & action.mask))
            error($sformatf("host.txt line %0d: read %03h taken %0d clocks after the B response returned %08h, expected %08h under mask %08h",
                            action.line, action.address, action.clocks, data, action.data,
                            action.mask));
          else
            $display("[%0d] host: %03h read %0d clocks after the B response, %08h as expected",
                     core_cycle, action.address, action.clocks, data);
        end
        "WAIT_VOLUME", "WAIT_STOPPED", "DRAIN_STOPPED", "DRAIN_VOLUME": host_wait(action);
        "RESTART_STOPPED": begin
          host_action_t start;
          host_wait(action);
          start = action;
          start.command = "W";
          start.address = R_CTRL;
          start.data = 32'h1;
          host_write(start, 1'b0);
        end
        "WAIT_STREAM": wait_stream(int'(action.address));
        "STREAM_READY": begin
          u_sink.ready_percent = int'(action.address);
          $display("[%0d] host: tready now %0d%% random", core_cycle, u_sink.ready_percent);
        end
        "CHECK_RECORDS": check_records();
        "INJECT_TBL": u_inject.arm_table(int'(action.address), int'(action.data));
        "PLANT_TBL": u_inject.plant_table(int'(action.address), int'(action.data));
        "INJECT_FETCH": u_inject.arm_fetch(int'(action.address), int'(action.data));
        "IRQ": begin
          if (irq !== action.address[0])
            error($sformatf("host.txt line %0d: irq is %b, expected %0d", action.line, irq,
                            action.address[0]));
          else $display("[%0d] host: irq %0d as expected", core_cycle, action.address[0]);
        end
        default: ;
      endcase
    end
    host_state = "host done";
  endtask

  // Release both resets, the core one 1 ps after an edge together with the first host access
  task automatic release_resets();
    repeat (8) @(posedge lnk_clk);
    /* verilator lint_off ZERODLY */
    #($urandom_range(1, LINK_LOW));
    /* verilator lint_on ZERODLY */
    lnk_rst_tb_n = 1'b1;
    repeat ($urandom_range(4, 12)) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Wait for the point of the core reset in mid-traffic
  task automatic wait_core_reset_point(int attempt, int frame);
    longint deadline;
    while (g_phy[0].u_phy.events_started < attempt) @(posedge clk);
    repeat (128 * frame) @(posedge clk);
    deadline = core_cycle + 4000;
    while (u_mem.writes_open == 0 && core_cycle < deadline) @(posedge clk);
  endtask

  // Wait for the point of the core reset in mid-stream
  task automatic wait_stream_reset_point(int plane, int pixel);
    while (!(u_sink.planes_done == plane && u_sink.pixel >= pixel)) @(posedge clk);
  endtask

  // Reset the core domain alone, asserted between clock edges
  task automatic core_reset(int hold);
    /* verilator lint_off ZERODLY */
    #($urandom_range(1, CORE_LOW + CORE_HIGH - 1));
    /* verilator lint_on ZERODLY */
    rst_n = 1'b0;
    $display("[%0d] core reset asserted in attempt %0d, %0d AXI writes and %0d reads open",
             core_cycle, history.size(), u_mem.writes_open, u_mem.reads.size());
    core_reset_state();
    u_host.idle();
    volumes_compared = 0;
    records_checked = 0;
    foreach (record_taken[index]) record_taken[index] = 1'b0;
    busy_done = 0;
    shadow.delete();
    working.delete();
    repeat (hold) @(posedge clk);

    // Keep the reset until the port models end their frames, so no frame tail follows it
    while (ports_sending > 0) @(posedge clk);
    #1;
    rst_n = 1'b1;
    $display("[%0d] core reset released, first access in the next clock", core_cycle);
  endtask

  // Registers that the core reset with link words reads back
  localparam bit [11:0] R_IRQ_STATUS = 12'h014;
  localparam bit [11:0] R_IRQ_ENABLE = 12'h018;
  localparam bit [11:0] R_LINK_SEL = 12'h050;
  localparam bit [11:0] R_LINK_GOOD = 12'h054;
  localparam bit [11:0] R_LINK_ERASED = 12'h058;
  localparam bit [11:0] R_LINK_DROPPED = 12'h05C;
  localparam bit [11:0] R_LINK_LATE = 12'h060;
  localparam bit [11:0] R_LINK_FIFO_HWM = 12'h064;
  localparam bit [11:0] R_HLTH_CTRL = 12'h080;
  localparam bit [11:0] R_REC_LOST_TOTAL = 12'h0D0;

  // Read one register and report a value other than the expected one
  task automatic expect_register(string name, bit [11:0] address, bit [31:0] expected);
    bit [31:0] data;
    host_read(address, data, 1'b0, 1'b0);
    if (data != expected) error($sformatf("%s reads %08h, expected %08h", name, data, expected));
    else $display("[%0d] host: %s %08h as expected", core_cycle, name, data);
  endtask

  task automatic write_register(bit [11:0] address, bit [31:0] data);
    bit [1:0] response;
    u_host.write(address, data, response);
    if (response != 2'b00)
      error($sformatf("write %03h <- %08h got response %0d", address, data, response));
  endtask

  // Hold rst_n low with the engine stopped while port 0 and about half of the other ports each
  // send one control word of another type, then check that the words left no trace
  task automatic core_reset_word();
    int hold;
    int offsets[int];
    int busy_clocks;
    longint fall_cycle;
    longint rise_cycle;
    bit [31:0] data;

    // Set registers that the reset must clear
    repeat (16) @(posedge clk);
    #1;
    write_register(R_IRQ_ENABLE, 32'h1F);
    write_register(R_HLTH_CTRL, 32'h1);
    write_register(R_LINK_SEL, 32'(ports - 1));
    host_read(R_IRQ_ENABLE, data, 1'b0, 1'b0);
    if (data != 32'h1F) error($sformatf("IRQ_ENABLE reads %08h before the core reset", data));

    // Draw the hold and the clock of each port's word
    hold = $urandom_range(24, 80);
    for (int port = 0; port < ports; port++)
      if (port == 0 || $urandom_range(0, 1) == 1) offsets[port] = $urandom_range(5, hold - 8);
    $display("[%0d] core reset of %0d clocks with a control word on %0d of %0d ports", core_cycle,
             hold, offsets.size(), ports);

    // Assert rst_n between clock edges
    /* verilator lint_off ZERODLY */
    #($urandom_range(1, CORE_LOW + CORE_HIGH - 2));
    /* verilator lint_on ZERODLY */
    rst_n = 1'b0;
    fall_cycle = core_cycle;
    busy_clocks = 0;
    for (int clock = 1; clock <= hold; clock++) begin
      @(posedge clk);
      if ({txr_valid, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axis_tvalid, s_axil_bvalid,
           s_axil_rvalid} !== 7'd0)
        busy_clocks++;
      #1;
      foreach (offsets[port]) begin
        if (offsets[port] == clock) reset_word_asked[port] = $urandom_range(3, 15);
      end
    end
    if (busy_clocks > 0)
      error($sformatf("%0d clocks of the core reset offered a transfer", busy_clocks));

    // Release rst_n 1 ps after an edge and read STATUS in the first clock
    rst_n = 1'b1;
    rise_cycle = core_cycle;
    $display("[%0d] core reset released after %0d clocks", core_cycle, rise_cycle - fall_cycle);
    foreach (offsets[port]) begin
      longint since_fall;
      longint to_rise;
      if (!reset_word_sent.exists(port)) begin
        error($sformatf("port %0d sent no control word in the core reset", port));
        continue;
      end
      since_fall = reset_word_sent[port] - fall_cycle;
      to_rise = rise_cycle - reset_word_sent[port];
      $display("port %0d: word %0d clocks after rst_n fell, %0d before it rose", port, since_fall,
               to_rise);
      if (since_fall < 4 || to_rise < 2) error($sformatf("port %0d word outside the reset", port));
    end
    host_read(12'(R_STATUS), data, 1'b1, 1'b0);
    if (data != 0)
      error($sformatf("STATUS reads %08h in the first clock after the core reset", data));

    // Read every register of the check, each on its own
    repeat (32) @(posedge clk);
    #1;
    expect_register("STATUS", 12'(R_STATUS), 0);
    expect_register("IRQ_STATUS", R_IRQ_STATUS, 0);
    expect_register("IRQ_ENABLE", R_IRQ_ENABLE, 0);
    expect_register("HLTH_CTRL", R_HLTH_CTRL, 0);
    expect_register("LINK_SEL", R_LINK_SEL, 0);
    expect_register("FAULT_STATUS", 12'(R_FAULT_STATUS), 0);
    expect_register("FAULT_WORD0", 12'(R_FAULT_WORD0), 0);
    expect_register("FAULT_WORD1", 12'(R_FAULT_WORD1), 0);
    expect_register("REC_LOST_TOTAL", R_REC_LOST_TOTAL, 0);
    for (int port = 0; port < ports; port++) begin
      write_register(R_LINK_SEL, 32'(port));
      expect_register($sformatf("LINK_FIFO_HWM of port %0d", port), R_LINK_FIFO_HWM, 0);
      expect_register($sformatf("LINK_DROPPED of port %0d", port), R_LINK_DROPPED, 0);
      expect_register($sformatf("LINK_ERASED of port %0d", port), R_LINK_ERASED, 0);
      expect_register($sformatf("LINK_LATE of port %0d", port), R_LINK_LATE, 0);
      expect_register($sformatf("LINK_GOOD of port %0d", port), R_LINK_GOOD, 0);
    end
    write_register(R_LINK_SEL, 32'h0);
    $display("[%0d] core reset check done, %0d errors so far", core_cycle, errors);
  endtask

  // Run one generated case
  task automatic run_case();
    string model_case;
    int core_reset_attempt;
    int core_reset_frame;
    int core_reset_hold;
    int backpressure;
    int link_reset_attempt;
    int stream_reset_plane;
    int stream_reset_pixel;
    int writes_outstanding;
    int reads_outstanding;
    int unmatched;
    int records_lost;

    // Generate the case with the model when asked
    if (!$value$plusargs("case=%s", case_dir)) fail_now("no +case=<folder> given");
    if ($value$plusargs("model=%s", model_case)) begin
      int status;
      $display("case: generating %s into %s", model_case, case_dir);
      status = $system($sformatf("mkdir -p %s && python3 dv/model/gbf_model.py gen %s %s > %s/gen.log 2>&1",
                                 case_dir, model_case, case_dir, case_dir));
      void'($system($sformatf("cat %s/gen.log", case_dir)));
      if (status != 0) fail_now($sformatf("model gen of %s failed with status %0d", model_case, status));
    end

    read_config();
    read_faults();
    read_expected();
    read_host();
    read_view();

    // Knobs
    u_trigger.delay = trig_delay;
    u_trigger.delay_max = config_int("trig_delay_max", trig_delay);
    record_window = config_int("record_window", 1);
    latency_strict = config_int("latency_strict", 0) != 0;
    backpressure = config_int("axi_backpressure", 0);
    void'($value$plusargs("axi_backpressure=%d", backpressure));
    u_mem.backpressure = backpressure;
    u_mem.interleave = $test$plusargs("axi_interleave");
    u_mem.b_latency_min = config_int("axi_b_latency_min", u_mem.b_latency_min);
    u_mem.b_latency_max = config_int("axi_b_latency_max", u_mem.b_latency_max);
    u_mem.r_latency_min = config_int("axi_r_latency_min", u_mem.r_latency_min);
    u_mem.r_latency_max = config_int("axi_r_latency_max", u_mem.r_latency_max);
    void'($value$plusargs("axi_b_latency_min=%d", u_mem.b_latency_min));
    void'($value$plusargs("axi_b_latency_max=%d", u_mem.b_latency_max));
    void'($value$plusargs("axi_r_latency_min=%d", u_mem.r_latency_min));
    void'($value$plusargs("axi_r_latency_max=%d", u_mem.r_latency_max));
    writes_outstanding = config_int("axi_writes_outstanding", 0);
    reads_outstanding = config_int("axi_reads_outstanding", 0);
    max_cycles = 3 * longint'(config_int("cycles_estimate", 200000)) + 50000;
    busy_measure = config_values.exists("busy_target");
    if (busy_measure) void'($sscanf(config_values["busy_target"], "%f", busy_target));
    busy_min = 1.0e9;
    if ($value$plusargs("link_reset_attempt=%d", link_reset_attempt)) begin
      link_reset_serial = link_reset_attempt;
      if (!$value$plusargs("link_reset_frame=%d", link_reset_frame)) link_reset_frame = frames / 2;
    end
    if (!$value$plusargs("core_reset_attempt=%d", core_reset_attempt)) core_reset_attempt = 0;
    if (!$value$plusargs("core_reset_frame=%d", core_reset_frame)) core_reset_frame = frames / 2;
    if (!$value$plusargs("core_reset_cycles=%d", core_reset_hold)) core_reset_hold = 40;
    if (!$value$plusargs("stream_reset_plane=%d", stream_reset_plane)) stream_reset_plane = -1;
    if (!$value$plusargs("stream_reset_pixel=%d", stream_reset_pixel)) stream_reset_pixel = 1000;
    if (core_reset_attempt > 0 || stream_reset_plane >= 0) max_cycles = 2 * max_cycles;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("case: %0dx%0d, D %0d, %0d volumes of %0d passes x %0d events, %0d samples",
             rows, cols, depth, volumes, passes, events, samples);
    $display("case: AXI backpressure %0d%%, read interleaving %0d, trigger delay %0d to %0d, watchdog %0d clocks",
             backpressure, u_mem.interleave, trig_delay, u_trigger.delay_max, max_cycles);
    $display("case: AXI B latency %0d to %0d clocks, R latency %0d to %0d clocks", u_mem.b_latency_min,
             u_mem.b_latency_max, u_mem.r_latency_min, u_mem.r_latency_max);

    running = 1'b1;
    release_resets();
    if ($test$plusargs("core_reset_word")) core_reset_word();

    // First run cut short by a core reset
    if (core_reset_attempt > 0 || stream_reset_plane >= 0) begin
      fork
        replay_host();
        begin
          if (stream_reset_plane >= 0) wait_stream_reset_point(stream_reset_plane, stream_reset_pixel);
          else wait_core_reset_point(core_reset_attempt, core_reset_frame);
        end
      join_any
      disable fork;
      if (host_state == "host done") fail_now("the run ended before the core reset");
      core_reset(core_reset_hold);
    end

    replay_host();
    if ($test$plusargs("stray_trigger")) check_stray_trigger();

    // Final checks, host accesses 1 ps after an edge like every other
    repeat (100) @(posedge clk);
    #1;
    if (volumes_compared < volume_first.size())
      error($sformatf("%0d of %0d volumes written", volumes_compared, volume_first.size()));
    if (records_missing() > 0)
      error($sformatf("%0d of %0d expected records seen, next %s %s", records_checked,
                      record_word0.size(), record_word0[records_checked],
                      record_word1[records_checked]));
    // Records the model expects lost to a full queue leave as many faults without a record
    records_lost = config_int("records_lost", 0);
    unmatched = 0;
    foreach (detections[index]) begin
      if (detections[index].required && !detections[index].matched) begin
        unmatched++;
        if (unmatched > records_lost)
          error($sformatf("no record for the fault %s (detected at cycle %0d)",
                          detections[index].name, detections[index].cycle));
        else
          $display("fault %s (detected at cycle %0d) has no record, %0d records lost to the full queue",
                   detections[index].name, detections[index].cycle, records_lost);
      end
    end
    if (link_reset_serial > 0 && g_phy[0].u_phy.gap_resets == 0)
      error($sformatf("no link reset made in attempt %0d", link_reset_serial));
    if (lead_words_sent < lead_faults.size())
      error($sformatf(
            "%0d of %0d lone words sent before a trigger", lead_words_sent, lead_faults.size()));
    if (link_reset_serial > 0 && link_reset_accesses == 0)
      error("no host access in the first clock after the link reset");
    if (writes_outstanding > 0) begin
      $display("FIGURE axi_writes_open_max %0d target %0d", u_mem.max_writes_open,
               writes_outstanding);
      if (u_mem.max_writes_open < writes_outstanding)
        error($sformatf("at most %0d writes outstanding, the case needs %0d", u_mem.max_writes_open,
                        writes_outstanding));
    end
    if (reads_outstanding > 0) begin
      $display("FIGURE axi_reads_open_max %0d target %0d", u_mem.max_reads_open, reads_outstanding);
      if (u_mem.max_reads_open < reads_outstanding)
        error($sformatf("at most %0d reads outstanding, the case needs %0d", u_mem.max_reads_open,
                        reads_outstanding));
    end
    if (u_sink.stall_plane.size() != u_sink.stalls_done)
      error($sformatf("%0d of %0d tready stalls made", u_sink.stalls_done,
                      u_sink.stall_plane.size()));
    if (busy_measure) begin
      if (busy_done < history.size()) read_busy();
      $display("FIGURE busy_ratio %.4f target %.2f", busy_events > 0 ? busy_min : 0.0,
               busy_target);
      if (busy_events == 0 || busy_min < busy_target)
        error($sformatf("busy ratio %.4f below the target %.2f", busy_events > 0 ? busy_min : 0.0,
                        busy_target));
    end
    if ($test$plusargs("overrun_figure"))
      $display("FIGURE overrun_records %0d target 0", overrun_records);
    if (u_sink.plane_file.size() > 0) begin
      wait_stream(u_sink.plane_file.size());
      repeat (100) @(posedge clk);
      #1;
      if (u_sink.planes_done != u_sink.plane_file.size())
        error($sformatf("%0d live view planes sent, the model expects %0d", u_sink.planes_done,
                        u_sink.plane_file.size()));
      $display("stream: %0d of %0d planes match the model, %0d pixels differ", u_sink.planes_matched,
               u_sink.plane_file.size(), u_sink.pixel_mismatches);
    end
    if (u_sink.steady_from >= 0) begin
      real ratio;
      ratio = u_sink.steady_planes > 0 ? u_sink.steady_ratio_min : 0.0;
      $display("FIGURE scv_tvalid_ratio %.4f target 0.99 (%0d planes with tready held high)", ratio,
               u_sink.steady_planes);
      $display("FIGURE scv_fill_clocks %0d limit 64", u_sink.fill_max);
      if (u_sink.fill_max > 64)
        error($sformatf("first pixel %0d clocks after the header response, the limit is 64",
                        u_sink.fill_max));
      if (u_sink.steady_planes == 0 || ratio < 0.99)
        error($sformatf("m_axis_tvalid high on %.4f of the clocks of a plane, target 0.99", ratio));
    end
    if (u_sink.valid_cycles == 0) $display("stream: m_axis_tvalid stayed low");
    else $display("stream: m_axis_tvalid was high in %0d clocks, %0d transfers", u_sink.valid_cycles,
                  u_sink.transfers);
    $display("summary: %0d attempts, %0d volumes compared, %0d memory words differ, %0d records popped, %0d protocol violations, irq rose %0d times",
             history.size(), volumes_compared, mem_mismatches, records_popped, u_mem.violations,
             irq_rises);
    finish();
  endtask

  // Self-test of the models, with the design held in reset
  task automatic run_selftest();
    max_cycles = 400000;
    running = 1'b1;
    u_selftest.run();
    $display("self-test: %0d errors", errors);
    finish();
  endtask

  initial begin
    rst_n = 1'b1;
    lnk_rst_tb_n = 1'b1;
    running = 1'b0;
    design_clocks_on = !$test$plusargs("test=tb_selftest");
    design_idle = !design_clocks_on;
    volumes_compared = 0;
    mem_mismatches = 0;
    records_checked = 0;
    records_popped = 0;
    overrun_records = 0;
    busy_events = 0;
    busy_done = 0;
    u_host.idle();
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_top";
    seed = plusarg_seed();
    void'($urandom(seed));
    core_period = real'(CORE_LOW + CORE_HIGH);
    link_period = real'(LINK_LOW + LINK_HIGH);

    // Assert both resets with a falling edge, whatever the random initial state
    #1;
    rst_n = 1'b0;
    lnk_rst_tb_n = 1'b0;
    $display("%s: seed %0d, core clock %0d ps, link clock %0d ps", test_name, seed,
             CORE_LOW + CORE_HIGH, LINK_LOW + LINK_HIGH);

    #1;
    if (test_name == "tb_selftest") run_selftest();
    else run_case();
  end

endmodule
