// Reset test of the top under traffic
`timescale 1ps / 1ps

// The gate-level top is the 64-channel build, so the array is 1x64 unless
// the command line sets its size
`ifndef GBF_ARRAY_ROWS
`define GBF_ARRAY_ROWS 1
`endif
`ifndef GBF_ARRAY_COLS
`define GBF_ARRAY_COLS 64
`endif
`include "rtl/include/gbf_build.vh"

module tb_gate_reset;

  `include "rtl/include/gbf_params.vh"
  `include "rtl/include/gbf_regs.vh"

  localparam integer CLK_PERIOD = 3125;
  localparam integer LNK_CLK_PERIOD = 2941;
  localparam integer MAX_CLOCKS = 9000;
  localparam integer LNK_W = `GBF_LNK_W;
  localparam integer FRAME_WORDS = 130;
  localparam integer TRAILER = FRAME_WORDS - 1;
  localparam integer PLANE_PIXELS = 512 * 512;
  localparam integer PLANES = (GBF_ROWS > 1) ? 2 : 1;

  // Acquisition, whose other registers come from the case folder
  localparam integer SAMPLES = 16;
  localparam integer FRAMES = SAMPLES / 16;
  localparam integer PASSES = 2;
  localparam integer TABLE_WORDS_MAX = 1024;
  localparam integer REGISTERS_MAX = 128;

  // Memory bursts
  localparam [`GBF_AXI_LEN_W-1:0] BURST_LEN = 8'd15;
  localparam [`GBF_AXI_SIZE_W-1:0] BURST_SIZE = 3'd4;
  localparam [`GBF_AXI_BURST_W-1:0] BURST_INCR = 2'd1;
  localparam integer MEM_WORDS = 4096;
  localparam integer MEM_BURSTS = 64;

  // Clocks and resets
  logic clk = 1'b0;
  logic lnk_clk = 1'b0;
  logic rst_n;
  logic lnk_rst_n;

  always #(CLK_PERIOD / 2) clk = ~clk;
  always #(LNK_CLK_PERIOD / 2) lnk_clk = ~lnk_clk;

  // Design ports
  logic [GBF_PORTS-1:0] lnk_valid;
  logic [GBF_PORTS-1:0] lnk_ctrl;
  logic [GBF_PORTS*LNK_W-1:0] lnk_data;
  wire txr_valid;
  logic txr_ready;
  wire [`GBF_EVT_ID_W-1:0] txr_event_id;
  wire [`GBF_ORIGIN_W-1:0] txr_origin;
  logic tx_trigger;
  logic s_axil_awvalid;
  wire s_axil_awready;
  logic [`GBF_AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic s_axil_wvalid;
  wire s_axil_wready;
  logic [`GBF_AXIL_DATA_W-1:0] s_axil_wdata;
  wire s_axil_bvalid;
  logic s_axil_bready;
  wire [`GBF_AXI_RESP_W-1:0] s_axil_bresp;
  logic s_axil_arvalid;
  wire s_axil_arready;
  logic [`GBF_AXIL_ADDR_W-1:0] s_axil_araddr;
  wire s_axil_rvalid;
  logic s_axil_rready;
  wire [`GBF_AXIL_DATA_W-1:0] s_axil_rdata;
  wire [`GBF_AXI_RESP_W-1:0] s_axil_rresp;
  wire m_axi_awvalid;
  logic m_axi_awready;
  wire [`GBF_AXI_ID_W-1:0] m_axi_awid;
  wire [`GBF_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [`GBF_AXI_LEN_W-1:0] m_axi_awlen;
  wire [`GBF_AXI_SIZE_W-1:0] m_axi_awsize;
  wire [`GBF_AXI_BURST_W-1:0] m_axi_awburst;
  wire [`GBF_AXI_CACHE_W-1:0] m_axi_awcache;
  wire [`GBF_AXI_PROT_W-1:0] m_axi_awprot;
  wire m_axi_wvalid;
  logic m_axi_wready;
  wire [`GBF_AXI_DATA_W-1:0] m_axi_wdata;
  wire [`GBF_AXI_DATA_W/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  logic m_axi_bvalid;
  wire m_axi_bready;
  logic [`GBF_AXI_ID_W-1:0] m_axi_bid;
  logic [`GBF_AXI_RESP_W-1:0] m_axi_bresp;
  wire m_axi_arvalid;
  logic m_axi_arready;
  wire [`GBF_AXI_ID_W-1:0] m_axi_arid;
  wire [`GBF_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [`GBF_AXI_LEN_W-1:0] m_axi_arlen;
  wire [`GBF_AXI_SIZE_W-1:0] m_axi_arsize;
  wire [`GBF_AXI_BURST_W-1:0] m_axi_arburst;
  wire [`GBF_AXI_CACHE_W-1:0] m_axi_arcache;
  wire [`GBF_AXI_PROT_W-1:0] m_axi_arprot;
  logic m_axi_rvalid;
  wire m_axi_rready;
  logic [`GBF_AXI_ID_W-1:0] m_axi_rid;
  logic [`GBF_AXI_DATA_W-1:0] m_axi_rdata;
  logic [`GBF_AXI_RESP_W-1:0] m_axi_rresp;
  logic m_axi_rlast;
  wire [`GBF_VOX_W-1:0] m_axis_tdata;
  wire m_axis_tvalid;
  logic m_axis_tready;
  wire m_axis_tlast;
  wire m_axis_tuser;
  wire m_axis_tid;
  wire irq;

  gbf_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lnk_clk       (lnk_clk),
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
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'b1111),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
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

  // Seeds
  int seed = 1;
  int seed_host;
  int seed_txr;
  int seed_link;
  int seed_memory;
  int seed_stream;

  // Clock count and results
  int clocks = 0;
  int errors = 0;
  int checks = 0;
  bit checking = 1'b0;
  bit reset_since_sample = 1'b0;

  bit stop_on_error = 1'b0;

  task automatic report_error(input string text);
    errors = errors + 1;
    if (errors <= 40) $display("ERROR %s at clock %0d", text, clocks);
    if (stop_on_error) fail_now("stopped at the first error (+stop_on_error)");
  endtask

  task automatic fail_now(input string text);
    $display("FAIL tb_gate_reset: %s at clock %0d (%0d errors in %0d checks)", text, clocks,
             errors, checks);
    $finish;
  endtask

  always @(posedge clk) begin
    clocks = clocks + 1;
    if (clocks > MAX_CLOCKS)
      fail_now($sformatf("cycle watchdog, the run passed %0d clocks", MAX_CLOCKS));
  end

  always @(negedge rst_n) reset_since_sample = 1'b1;

  // Case files
  //
  // The registers, the tables, the payload of every frame and the azimuth
  // plane of the single-pass volume come from dv/gate/reset_case.py, which
  // writes them into the folder given by +case
  string case_dir;
  logic [LNK_W-1:0] payload_words[FRAMES*128];
  logic [7:0] view_pixels[PLANE_PIXELS];
  logic [3:0] table_ids[TABLE_WORDS_MAX];
  logic [31:0] table_data[TABLE_WORDS_MAX];
  int table_entries = 0;
  logic [`GBF_AXIL_ADDR_W-1:0] register_addresses[REGISTERS_MAX];
  logic [31:0] register_values[REGISTERS_MAX];
  int register_entries = 0;
  logic [31:0] vol_base = '0;
  logic [31:0] vol_stride = '0;

  task automatic load_case();
    int file;
    logic [31:0] first;
    logic [31:0] second;
    if (!$value$plusargs("case=%s", case_dir)) fail_now("no case folder given with +case");
    $readmemh({case_dir, "/payload.hex"}, payload_words);
    $readmemh({case_dir, "/view_t0.hex"}, view_pixels);
    if (^payload_words[FRAMES*128-1] === 1'bx || ^view_pixels[PLANE_PIXELS-1] === 1'bx)
      fail_now($sformatf("%s/payload.hex or %s/view_t0.hex is missing or short", case_dir, case_dir
               ));

    // Read the table words in load order
    file = $fopen({case_dir, "/tables.txt"}, "r");
    if (file == 0) fail_now($sformatf("%s/tables.txt not found", case_dir));
    while (table_entries < TABLE_WORDS_MAX && $fscanf(
        file, "%h %h\n", first, second
    ) == 2) begin
      table_ids[table_entries] = first[3:0];
      table_data[table_entries] = second;
      table_entries = table_entries + 1;
    end
    if (!$feof(file) || table_entries == 0)
      fail_now($sformatf(
               "%s/tables.txt has an unparsed line after %0d words", case_dir, table_entries));
    $fclose(file);

    // Read the register writes
    file = $fopen({case_dir, "/registers.txt"}, "r");
    if (file == 0) fail_now($sformatf("%s/registers.txt not found", case_dir));
    while (register_entries < REGISTERS_MAX && $fscanf(
        file, "%h %h\n", first, second
    ) == 2) begin
      register_addresses[register_entries] = first[`GBF_AXIL_ADDR_W-1:0];
      register_values[register_entries] = second;
      register_entries = register_entries + 1;
      if (first == GBF_R_VOL_BASE) vol_base = second;
      if (first == GBF_R_VOL_STRIDE) vol_stride = second;
      if (first == GBF_R_SAMPLES && second != SAMPLES)
        fail_now($sformatf("the case sets SAMPLES to %0d, the testbench sends %0d", second, SAMPLES
                 ));
    end
    if (!$feof(file) || register_entries == 0)
      fail_now($sformatf(
               "%s/registers.txt has an unparsed line after %0d writes", case_dir, register_entries
               ));
    $fclose(file);
    if (vol_stride == 0) fail_now("the case sets no VOL_STRIDE");
    $display("case: %0d table words and %0d register writes from %s", table_entries,
             register_entries, case_dir);
  endtask

  // Control outputs, one bit each
  localparam integer CONTROLS = 19;
  wire [CONTROLS-1:0] control = {
    txr_valid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_arready,
    s_axil_rvalid,
    s_axil_rresp,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    m_axis_tvalid,
    m_axis_tlast,
    irq
  };

  function automatic string control_name(input int bit_index);
    case (bit_index)
      18: return "txr_valid";
      17: return "s_axil_awready";
      16: return "s_axil_wready";
      15: return "s_axil_bvalid";
      14: return "s_axil_bresp[1]";
      13: return "s_axil_bresp[0]";
      12: return "s_axil_arready";
      11: return "s_axil_rvalid";
      10: return "s_axil_rresp[1]";
      9: return "s_axil_rresp[0]";
      8: return "m_axi_awvalid";
      7: return "m_axi_wvalid";
      6: return "m_axi_wlast";
      5: return "m_axi_bready";
      4: return "m_axi_arvalid";
      3: return "m_axi_rready";
      2: return "m_axis_tvalid";
      1: return "m_axis_tlast";
      default: return "irq";
    endcase
  endfunction

  // Check one known condition and count it
  task automatic expect_known(input logic value, input string name);
    checks = checks + 1;
    if (value !== 1'b0 && value !== 1'b1) report_error($sformatf("%s is %b", name, value));
  endtask

  // Check every control bit at every falling edge from the first release,
  // where every output has settled. While rst_n is low no transfer may be
  // offered, so every valid output must also be 0 then. The fields that go
  // with a valid must be known while it is high.
  always @(negedge clk) begin
    if (checking) begin
      for (int bit_index = 0; bit_index < CONTROLS; bit_index++)
      expect_known(control[bit_index], control_name(bit_index));
      if (!rst_n) begin
        checks = checks + 7;
        if (txr_valid !== 1'b0) report_error("txr_valid is not 0 while rst_n is low");
        if (s_axil_bvalid !== 1'b0) report_error("s_axil_bvalid is not 0 while rst_n is low");
        if (s_axil_rvalid !== 1'b0) report_error("s_axil_rvalid is not 0 while rst_n is low");
        if (m_axi_awvalid !== 1'b0) report_error("m_axi_awvalid is not 0 while rst_n is low");
        if (m_axi_wvalid !== 1'b0) report_error("m_axi_wvalid is not 0 while rst_n is low");
        if (m_axi_arvalid !== 1'b0) report_error("m_axi_arvalid is not 0 while rst_n is low");
        if (m_axis_tvalid !== 1'b0) report_error("m_axis_tvalid is not 0 while rst_n is low");
      end
      if (txr_valid === 1'b1)
        expect_known(^{txr_event_id, txr_origin}, "txr_event_id or txr_origin");
      if (m_axi_awvalid === 1'b1)
        expect_known(^{m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst},
                     "an AW field");
      if (m_axi_wvalid === 1'b1) expect_known(^m_axi_wstrb, "m_axi_wstrb");
      if (m_axi_arvalid === 1'b1)
        expect_known(^{m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst},
                     "an AR field");
      if (m_axis_tvalid === 1'b1)
        expect_known(^{m_axis_tuser, m_axis_tid}, "m_axis_tuser or m_axis_tid");
      if (s_axil_rvalid === 1'b1) expect_known(^s_axil_rdata, "s_axil_rdata");
    end
  end

  // Hold checks: a valid output that was not taken must stay high with the
  // same fields until it is, unless rst_n fell in between
  logic held_txr;
  logic held_aw;
  logic held_w;
  logic held_ar;
  logic held_axis;
  logic held_b;
  logic held_r;
  logic [`GBF_EVT_ID_W+`GBF_ORIGIN_W-1:0] held_txr_fields;
  logic [`GBF_AXI_ID_W+`GBF_AXI_ADDR_W+`GBF_AXI_LEN_W-1:0] held_aw_fields;
  logic [`GBF_AXI_DATA_W+`GBF_AXI_DATA_W/8:0] held_w_fields;
  logic [`GBF_AXI_ID_W+`GBF_AXI_ADDR_W+`GBF_AXI_LEN_W-1:0] held_ar_fields;
  logic [`GBF_VOX_W+2:0] held_axis_fields;
  logic [`GBF_AXI_RESP_W-1:0] held_b_fields;
  logic [`GBF_AXIL_DATA_W+`GBF_AXI_RESP_W-1:0] held_r_fields;

  task automatic expect_held(input logic held, input logic valid, input logic [255:0] previous,
                             input logic [255:0] present, input string name);
    if (held) begin
      checks = checks + 1;
      if (valid !== 1'b1) report_error($sformatf("%s fell before it was taken", name));
      else if (present !== previous)
        report_error($sformatf("%s changed its fields before it was taken", name));
    end
  endtask

  always @(negedge clk) begin
    if (checking && rst_n && !reset_since_sample) begin
      expect_held(held_txr, txr_valid, 256'(held_txr_fields), 256'({txr_event_id, txr_origin}),
                  "txr_valid");
      expect_held(held_aw, m_axi_awvalid, 256'(held_aw_fields), 256'({
                  m_axi_awid, m_axi_awaddr, m_axi_awlen}), "m_axi_awvalid");
      expect_held(held_w, m_axi_wvalid, 256'(held_w_fields), 256'({
                  m_axi_wdata, m_axi_wstrb, m_axi_wlast}), "m_axi_wvalid");
      expect_held(held_ar, m_axi_arvalid, 256'(held_ar_fields), 256'({
                  m_axi_arid, m_axi_araddr, m_axi_arlen}), "m_axi_arvalid");
      expect_held(held_axis, m_axis_tvalid, 256'(held_axis_fields), 256'({
                  m_axis_tdata, m_axis_tlast, m_axis_tuser, m_axis_tid}), "m_axis_tvalid");
      expect_held(held_b, s_axil_bvalid, 256'(held_b_fields), 256'(s_axil_bresp), "s_axil_bvalid");
      expect_held(held_r, s_axil_rvalid, 256'(held_r_fields), 256'({s_axil_rdata, s_axil_rresp}),
                  "s_axil_rvalid");
    end
    held_txr = rst_n && txr_valid === 1'b1 && txr_ready !== 1'b1;
    held_aw = rst_n && m_axi_awvalid === 1'b1 && m_axi_awready !== 1'b1;
    held_w = rst_n && m_axi_wvalid === 1'b1 && m_axi_wready !== 1'b1;
    held_ar = rst_n && m_axi_arvalid === 1'b1 && m_axi_arready !== 1'b1;
    held_axis = rst_n && m_axis_tvalid === 1'b1 && m_axis_tready !== 1'b1;
    held_b = rst_n && s_axil_bvalid === 1'b1 && s_axil_bready !== 1'b1;
    held_r = rst_n && s_axil_rvalid === 1'b1 && s_axil_rready !== 1'b1;
    held_txr_fields = {txr_event_id, txr_origin};
    held_aw_fields = {m_axi_awid, m_axi_awaddr, m_axi_awlen};
    held_w_fields = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
    held_ar_fields = {m_axi_arid, m_axi_araddr, m_axi_arlen};
    held_axis_fields = {m_axis_tdata, m_axis_tlast, m_axis_tuser, m_axis_tid};
    held_b_fields = s_axil_bresp;
    held_r_fields = {s_axil_rdata, s_axil_rresp};
    reset_since_sample = 1'b0;
  end

  // Register host
  //
  // Writes are queued and issued back to back, with AW and W on their own
  // pointers. One read is outstanding at a time, after every queued write is
  // answered. The host samples at the falling edge and drives after the
  // rising edge, and drops everything while rst_n is low.
  localparam integer HOST_QUEUE = 512;
  logic [`GBF_AXIL_ADDR_W-1:0] write_address[HOST_QUEUE];
  logic [`GBF_AXIL_DATA_W-1:0] write_data[HOST_QUEUE];
  int writes_queued = 0;
  int aw_sent = 0;
  int w_sent = 0;
  int writes_answered = 0;
  bit read_request = 1'b0;
  bit ar_sent = 1'b0;
  bit read_done = 1'b0;
  logic [`GBF_AXIL_ADDR_W-1:0] read_address = '0;
  logic [`GBF_AXIL_DATA_W-1:0] read_data;
  logic [`GBF_AXI_RESP_W-1:0] read_resp;
  int reads_total = 0;
  int writes_total = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      writes_queued = 0;
      aw_sent = 0;
      w_sent = 0;
      writes_answered = 0;
      read_request = 1'b0;
      ar_sent = 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready === 1'b1) aw_sent = aw_sent + 1;
      if (s_axil_wvalid && s_axil_wready === 1'b1) w_sent = w_sent + 1;
      if (s_axil_bvalid === 1'b1 && s_axil_bready) begin
        checks = checks + 1;
        if (writes_answered >= aw_sent || writes_answered >= w_sent)
          report_error("s_axil_bvalid with no write outstanding");
        else if (s_axil_bresp !== 2'b00)
          report_error($sformatf(
                       "write of 0x%08h to 0x%03h answered with response %b",
                       write_data[writes_answered%HOST_QUEUE],
                       write_address[writes_answered%HOST_QUEUE],
                       s_axil_bresp
                       ));
        writes_answered = writes_answered + 1;
        writes_total = writes_total + 1;
      end
      if (s_axil_arvalid && s_axil_arready === 1'b1) ar_sent = 1'b1;
      if (s_axil_rvalid === 1'b1 && s_axil_rready) begin
        checks = checks + 1;
        if (!read_request || !ar_sent) report_error("s_axil_rvalid with no read outstanding");
        else begin
          read_data = s_axil_rdata;
          read_resp = s_axil_rresp;
          read_done = 1'b1;
          read_request = 1'b0;
          ar_sent = 1'b0;
          reads_total = reads_total + 1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;
      s_axil_arvalid <= 1'b0;
      s_axil_bready  <= 1'b0;
      s_axil_rready  <= 1'b0;
      s_axil_awaddr  <= '0;
      s_axil_wdata   <= '0;
      s_axil_araddr  <= '0;
    end else begin
      s_axil_awvalid <= aw_sent < writes_queued;
      s_axil_awaddr  <= write_address[aw_sent%HOST_QUEUE];
      s_axil_wvalid  <= w_sent < writes_queued;
      s_axil_wdata   <= write_data[w_sent%HOST_QUEUE];
      s_axil_arvalid <= read_request && !ar_sent;
      s_axil_araddr  <= read_address;
      s_axil_bready  <= 1'b1;
      s_axil_rready  <= 1'b1;
    end
  end

  // Queue one register write
  task automatic host_write(input logic [`GBF_AXIL_ADDR_W-1:0] address,
                            input logic [`GBF_AXIL_DATA_W-1:0] data);
    while (rst_n && writes_queued - writes_answered >= HOST_QUEUE) @(negedge clk);
    if (rst_n) begin
      write_address[writes_queued%HOST_QUEUE] = address;
      write_data[writes_queued%HOST_QUEUE] = data;
      writes_queued = writes_queued + 1;
    end
  endtask

  // Wait until every queued write is answered
  task automatic host_drain();
    while (rst_n && writes_answered < writes_queued) @(negedge clk);
  endtask

  // Issue a read without waiting for its data
  task automatic host_read_start(input logic [`GBF_AXIL_ADDR_W-1:0] address);
    read_address = address;
    read_done = 1'b0;
    read_request = 1'b1;
  endtask

  // Read one register, with ok clear when rst_n cut it or it was refused
  task automatic host_read(input logic [`GBF_AXIL_ADDR_W-1:0] address,
                           output logic [`GBF_AXIL_DATA_W-1:0] data, output bit ok);
    ok   = 1'b0;
    data = '0;
    host_drain();
    if (rst_n) begin
      host_read_start(address);
      while (rst_n && !read_done) @(negedge clk);
      ok = read_done && read_resp === 2'b00;
      data = read_data;
      read_done = 1'b0;
    end
  endtask

  // Transmitter and trigger
  //
  // A request is taken with random txr_ready, and its trigger follows 2 to 6
  // clocks later unless the test holds it. The trigger also starts the PHY
  // on the frames of the event.
  int requests_total = 0;
  logic [`GBF_ORIGIN_W-1:0] request_origins[64];
  logic [`GBF_EVT_ID_W-1:0] request_id;
  logic [`GBF_ORIGIN_W-1:0] request_origin;
  int trigger_countdown = 0;
  bit request_taken = 1'b0;
  bit hold_requests = 1'b0;
  bit hold_trigger = 1'b0;
  int triggers_total = 0;
  int trigger_clock = 0;
  int trigger_phy_word = 0;
  logic [`GBF_EVT_ID_W-1:0] trigger_phy_id;
  localparam integer PHY_QUEUE = 16;
  logic [`GBF_EVT_ID_W-1:0] phy_event_id[PHY_QUEUE];
  bit phy_event_blank[PHY_QUEUE];
  bit phy_event_bad_crc[PHY_QUEUE];
  int phy_events_queued = 0;
  int phy_word = -1;
  logic [`GBF_EVT_ID_W-1:0] phy_id;

  always @(negedge clk) begin
    request_taken = 1'b0;
    if (rst_n && txr_valid === 1'b1 && txr_ready) begin
      request_taken = 1'b1;
      request_id = txr_event_id;
      request_origin = txr_origin;
      request_origins[requests_total%64] = txr_origin;
      requests_total = requests_total + 1;
      $display("txr: request %0d, event %0d, origin %0d, at clock %0d", requests_total,
               txr_event_id, txr_origin, clocks);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txr_ready  <= 1'b0;
      tx_trigger <= 1'b0;
      trigger_countdown = 0;
    end else begin
      txr_ready  <= !hold_requests && ($unsigned($random(seed_txr)) % 2) == 0;
      tx_trigger <= 1'b0;
      if (request_taken) trigger_countdown = 2 + ($unsigned($random(seed_txr)) % 5);
      else if (trigger_countdown > 1 || (trigger_countdown == 1 && !hold_trigger)) begin
        trigger_countdown = trigger_countdown - 1;
        if (trigger_countdown == 0) begin
          tx_trigger <= 1'b1;
          triggers_total = triggers_total + 1;
          trigger_clock = clocks;
          trigger_phy_word = phy_word;
          trigger_phy_id = phy_id;
          phy_event_id[phy_events_queued%PHY_QUEUE] = request_id;
          phy_event_blank[phy_events_queued%PHY_QUEUE] = 1'b0;
          phy_event_bad_crc[phy_events_queued%PHY_QUEUE] = 1'b0;
          phy_events_queued = phy_events_queued + 1;
        end
      end
    end
  end

  // CRC-32 of the link frames and the table loads, least significant bit first
  function automatic logic [31:0] crc_update(input logic [31:0] crc, input logic [LNK_W-1:0] word,
                                             input int bits);
    logic [31:0] value;
    value = crc;
    for (int bit_index = 0; bit_index < bits; bit_index++) begin
      if (value[0] ^ word[bit_index]) value = (value >> 1) ^ 32'hEDB88320;
      else value = value >> 1;
    end
    return value;
  endfunction

  // Link PHY
  //
  // After each trigger every port sends the event's frames back to back, a
  // header, the 128 payload words of the case and a trailer with the CRC,
  // with rare idle cycles. The PHY keeps its schedule through a link reset,
  // as a far end that does not see the reset would. When a release is armed,
  // the link reset is released just after a rising edge, and the frame
  // header that was due follows one cycle later, so the header is the word
  // of the first lnk_clk cycle after the release.
  logic [LNK_W-1:0] frame_words[GBF_PORTS*FRAME_WORDS];
  int phy_events_started = 0;
  int phy_frames_left = 0;
  int phy_frame = 0;
  int phy_lead = 0;
  int headers_sent = 0;
  bit phy_blank = 1'b0;
  bit phy_bad_crc = 1'b0;
  bit lnk_release_armed = 1'b0;

  task automatic build_frame(input int port, input int frame);
    logic [LNK_W-1:0] word;
    logic [31:0] crc;
    crc = 32'hFFFFFFFF;
    word = {4'd1, 16'(frame), 8'(phy_id), 8'(port), 16'(16 * frame), 12'd128, 48'd0};
    frame_words[port*FRAME_WORDS] = word;
    crc = crc_update(crc, word, LNK_W);
    for (int payload = 1; payload < TRAILER; payload++) begin
      word = phy_blank ? '0 : payload_words[frame*128+payload-1];
      frame_words[port*FRAME_WORDS+payload] = word;
      crc = crc_update(crc, word, LNK_W);
    end
    frame_words[port*FRAME_WORDS+TRAILER] = {4'd2, 76'd0, ~crc ^ {31'd0, phy_bad_crc}};
  endtask

  initial begin
    lnk_valid = '0;
    lnk_ctrl  = '0;
    lnk_data  = '0;
  end

  always @(posedge lnk_clk) begin
    lnk_valid <= '0;
    lnk_ctrl  <= '0;

    // Take the next triggered event
    if (phy_word < 0 && phy_frames_left == 0 && phy_events_started < phy_events_queued) begin
      phy_id = phy_event_id[phy_events_started%PHY_QUEUE];
      phy_blank = phy_event_blank[phy_events_started%PHY_QUEUE];
      phy_bad_crc = phy_event_bad_crc[phy_events_started%PHY_QUEUE];
      phy_events_started = phy_events_started + 1;
      phy_frames_left = FRAMES;
      phy_frame = 0;
      phy_lead = 2;
    end

    // Open the next frame
    if (phy_word < 0 && phy_frames_left > 0) begin
      if (phy_lead > 0) phy_lead = phy_lead - 1;
      else begin
        for (int port = 0; port < GBF_PORTS; port++) build_frame(port, phy_frame);
        phy_word = 0;
      end
    end

    // Send one word of every port
    if (phy_word == 0 && lnk_release_armed && !lnk_rst_n) begin
      lnk_rst_n <= #(LNK_CLK_PERIOD / 4) 1'b1;
      lnk_release_armed = 1'b0;
    end else if (phy_word >= 0) begin
      if (phy_word == 0 || phy_word == TRAILER || ($unsigned($random(seed_link)) % 64) != 0) begin
        for (int port = 0; port < GBF_PORTS; port++) begin
          lnk_valid[port] <= 1'b1;
          lnk_ctrl[port] <= phy_word == 0 || phy_word == TRAILER;
          lnk_data[port*LNK_W+:LNK_W] <= frame_words[port*FRAME_WORDS+phy_word];
        end
        if (phy_word == 0) headers_sent = headers_sent + 1;
        phy_word = phy_word + 1;
        if (phy_word == FRAME_WORDS) begin
          phy_word = -1;
          phy_frame = phy_frame + 1;
          phy_frames_left = phy_frames_left - 1;
          phy_lead = ($unsigned($random(seed_link)) % 3);
        end
      end
    end
  end

  // Memory
  //
  // AW, W and AR are taken with random ready. W beats may come before their
  // AW. A burst is stored once its AW and its 16 beats are in, and its B
  // response, with the burst's ID, follows 2 to 9 clocks later in random
  // order between IDs. Reads are answered in order, with RLAST on the 16th
  // beat and random gaps. The memory is reset with the core. Every header
  // must show a complete volume with line group 0 valid, and it marks the
  // volume complete at its B response.
  logic [`GBF_AXI_DATA_W-1:0] memory_words[MEM_WORDS];
  logic [`GBF_AXI_ID_W-1:0] aw_id_queue[MEM_BURSTS];
  logic [`GBF_AXI_ADDR_W-1:0] aw_addr_queue[MEM_BURSTS];
  logic [`GBF_AXI_DATA_W-1:0] w_beat_queue[MEM_BURSTS*16];
  logic [`GBF_AXI_ID_W-1:0] ar_id_queue[MEM_BURSTS];
  logic [`GBF_AXI_ADDR_W-1:0] ar_addr_queue[MEM_BURSTS];
  bit b_waiting[MEM_BURSTS];
  bit b_header[MEM_BURSTS];
  logic [`GBF_AXI_ADDR_W-1:0] b_address[MEM_BURSTS];
  logic [`GBF_AXI_ID_W-1:0] b_id[MEM_BURSTS];
  int b_due[MEM_BURSTS];
  int b_order[MEM_BURSTS];
  int aw_taken = 0;
  int w_beat = 0;
  int w_bursts = 0;
  int bursts_stored = 0;
  int ar_taken = 0;
  int r_beat = 0;
  int r_bursts = 0;
  int r_due = 0;
  int b_slot = 0;
  bit b_fire = 1'b0;
  bit r_fire = 1'b0;
  int write_bursts_total = 0;
  int read_bursts_total = 0;
  int w_beats_total = 0;
  int headers_written = 0;
  bit volume_since_reset = 1'b0;
  logic [31:0] header_word[3];

  initial for (int index = 0; index < MEM_WORDS; index++) memory_words[index] = '0;

  task automatic memory_clear();
    aw_taken = 0;
    w_beat = 0;
    w_bursts = 0;
    bursts_stored = 0;
    ar_taken = 0;
    r_beat = 0;
    r_bursts = 0;
    b_fire = 1'b0;
    r_fire = 1'b0;
    volume_since_reset = 1'b0;
    for (int slot = 0; slot < MEM_BURSTS; slot++) b_waiting[slot] = 1'b0;
  endtask

  // Check the header of a volume whose B response came
  task automatic check_header(input logic [`GBF_AXI_ADDR_W-1:0] address);
    int row;
    row = (address >> 4) % MEM_WORDS;
    header_word[0] = memory_words[row][31:0];
    header_word[1] = memory_words[row][95:64];
    header_word[2] = memory_words[(row+2)%MEM_WORDS][31:0];
    checks = checks + 1;
    if (header_word[0] !== 32'h47424656 || header_word[1][0] !== 1'b1 || header_word[2][0] !== 1'b1)
      report_error($sformatf(
                   "header at 0x%08h has magic 0x%08h, status 0x%08h and group valid word 0x%08h",
                   address,
                   header_word[0],
                   header_word[1],
                   header_word[2]
                   ));
    headers_written = headers_written + 1;
    volume_since_reset = 1'b1;
  endtask

  always @(negedge clk) begin
    b_fire = 1'b0;
    r_fire = 1'b0;
    if (!rst_n) memory_clear();
    else begin

      // Take AW and AR
      if (m_axi_awvalid === 1'b1 && m_axi_awready) begin
        checks = checks + 1;
        if (m_axi_awlen !== BURST_LEN || m_axi_awsize !== BURST_SIZE || m_axi_awburst !== BURST_INCR ||
            m_axi_awaddr[7:0] !== 8'd0)
          report_error($sformatf(
                       "AW of len %0d, size %0d, burst %0d at 0x%08h",
                       m_axi_awlen,
                       m_axi_awsize,
                       m_axi_awburst,
                       m_axi_awaddr
                       ));
        aw_id_queue[aw_taken%MEM_BURSTS] = m_axi_awid;
        aw_addr_queue[aw_taken%MEM_BURSTS] = m_axi_awaddr;
        aw_taken = aw_taken + 1;
      end
      if (m_axi_arvalid === 1'b1 && m_axi_arready) begin
        checks = checks + 1;
        if (m_axi_arlen !== BURST_LEN || m_axi_arsize !== BURST_SIZE || m_axi_arburst !== BURST_INCR ||
            m_axi_araddr[7:0] !== 8'd0)
          report_error($sformatf(
                       "AR of len %0d, size %0d, burst %0d at 0x%08h",
                       m_axi_arlen,
                       m_axi_arsize,
                       m_axi_arburst,
                       m_axi_araddr
                       ));
        ar_id_queue[ar_taken%MEM_BURSTS] = m_axi_arid;
        ar_addr_queue[ar_taken%MEM_BURSTS] = m_axi_araddr;
        ar_taken = ar_taken + 1;
      end

      // Take a W beat and check WLAST against its place in the burst
      if (m_axi_wvalid === 1'b1 && m_axi_wready) begin
        checks = checks + 1;
        if (m_axi_wlast !== (w_beat == BURST_LEN))
          report_error($sformatf("m_axi_wlast is %b on beat %0d of a burst", m_axi_wlast, w_beat + 1
                       ));
        w_beat_queue[(w_bursts%MEM_BURSTS)*16+w_beat] = m_axi_wdata;
        w_beats_total = w_beats_total + 1;
        if (w_beat == BURST_LEN) begin
          w_beat   = 0;
          w_bursts = w_bursts + 1;
        end else w_beat = w_beat + 1;
      end

      // Store each complete burst and queue its response
      while (bursts_stored < aw_taken && bursts_stored < w_bursts) begin
        for (int beat = 0; beat < 16; beat++)
        memory_words[((aw_addr_queue[bursts_stored%MEM_BURSTS]>>4)+beat)%MEM_WORDS] =
              w_beat_queue[(bursts_stored%MEM_BURSTS)*16+beat];
        b_waiting[bursts_stored%MEM_BURSTS] = 1'b1;
        b_address[bursts_stored%MEM_BURSTS] = aw_addr_queue[bursts_stored%MEM_BURSTS];
        b_header[bursts_stored%MEM_BURSTS] = aw_addr_queue[bursts_stored%MEM_BURSTS] >= vol_base &&
            (aw_addr_queue[bursts_stored%MEM_BURSTS] - vol_base) % vol_stride == 0;
        b_id[bursts_stored%MEM_BURSTS] = aw_id_queue[bursts_stored%MEM_BURSTS];
        b_due[bursts_stored%MEM_BURSTS] = clocks + 2 + ($unsigned($random(seed_memory)) % 8);
        b_order[bursts_stored%MEM_BURSTS] = bursts_stored;
        bursts_stored = bursts_stored + 1;
      end

      // Retire B and R handshakes
      if (m_axi_bvalid && m_axi_bready === 1'b1) begin
        b_fire = 1'b1;
        b_waiting[b_slot] = 1'b0;
        write_bursts_total = write_bursts_total + 1;
        if (b_header[b_slot]) check_header(b_address[b_slot]);
      end
      if (m_axi_rvalid && m_axi_rready === 1'b1) begin
        r_fire = 1'b1;
        if (r_beat == BURST_LEN) begin
          r_beat = 0;
          r_bursts = r_bursts + 1;
          r_due = clocks + 1 + ($unsigned($random(seed_memory)) % 6);
          read_bursts_total = read_bursts_total + 1;
        end else r_beat = r_beat + 1;
      end
    end
  end

  // Pick a due response whose ID has no older response waiting
  function automatic int pick_response(input int start);
    int slot;
    bit older;
    for (int step = 0; step < MEM_BURSTS; step++) begin
      slot = (start + step) % MEM_BURSTS;
      if (b_waiting[slot] && b_due[slot] <= clocks) begin
        older = 1'b0;
        for (int other = 0; other < MEM_BURSTS; other++)
        if (b_waiting[other] && b_id[other] == b_id[slot] && b_order[other] < b_order[slot])
          older = 1'b1;
        if (!older) return slot;
      end
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int slot;
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_bid <= '0;
      m_axi_bresp <= '0;
      m_axi_rvalid <= 1'b0;
      m_axi_rid <= '0;
      m_axi_rdata <= '0;
      m_axi_rresp <= '0;
      m_axi_rlast <= 1'b0;
    end else begin
      m_axi_awready <= ($unsigned($random(seed_memory)) % 2) == 0;
      m_axi_wready  <= ($unsigned($random(seed_memory)) % 2) == 0;
      m_axi_arready <= ($unsigned($random(seed_memory)) % 2) == 0;

      // Write responses
      if (!m_axi_bvalid || b_fire) begin
        slot = pick_response(($unsigned($random(seed_memory)) % MEM_BURSTS));
        m_axi_bvalid <= slot >= 0;
        if (slot >= 0) begin
          b_slot = slot;
          m_axi_bid   <= b_id[slot];
          m_axi_bresp <= 2'b00;
        end
      end

      // Read beats
      if (!m_axi_rvalid || r_fire) begin
        if (r_bursts < ar_taken && r_due <= clocks && ($unsigned(
                $random(seed_memory)
            ) % 4) != 0) begin
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= ar_id_queue[r_bursts%MEM_BURSTS];
          m_axi_rdata <= memory_words[((ar_addr_queue[r_bursts%MEM_BURSTS]>>4)+r_beat)%MEM_WORDS];
          m_axi_rresp <= 2'b00;
          m_axi_rlast <= r_beat == BURST_LEN;
        end else begin
          m_axi_rvalid <= 1'b0;
          m_axi_rlast  <= 1'b0;
        end
      end
    end
  end

  // Stream sink
  //
  // TREADY is random. TLAST must mark pixel 511 of every row and TUSER the
  // first pixel of every plane, so the first pixel after a core reset must
  // carry TUSER. No pixel may be offered after a core reset before the B
  // response of a volume header, and once the volumes are single-pass every
  // pixel of the first plane after a core reset must match the model.
  int stream_pixel = 0;
  int stream_total = 0;
  int stream_x;
  int stream_y;
  int stream_plane;
  bit view_modeled = 1'b0;
  int view_checked = 0;
  int view_lit = 0;

  always @(negedge clk) begin
    if (!rst_n) stream_pixel = 0;
    else if (checking && m_axis_tvalid === 1'b1 && !volume_since_reset) begin
      checks = checks + 1;
      report_error($sformatf(
                   "m_axis_tvalid is high with pixel %0d before any volume completed after the rst_n release",
                   stream_pixel
                   ));
    end
    if (rst_n && m_axis_tvalid === 1'b1 && m_axis_tready) begin
      if (view_modeled && stream_pixel < PLANE_PIXELS) begin
        checks = checks + 1;
        view_checked = view_checked + 1;
        if (view_pixels[stream_pixel] != 0) view_lit = view_lit + 1;
        if (m_axis_tdata !== view_pixels[stream_pixel])
          report_error($sformatf(
                       "pixel %0d of row %0d after the rst_n release is 0x%02h, the model gives 0x%02h",
                       stream_pixel % 512,
                       stream_pixel / 512,
                       m_axis_tdata,
                       view_pixels[stream_pixel]
                       ));
      end
      stream_x = stream_pixel % 512;
      stream_y = (stream_pixel / 512) % 512;
      stream_plane = (stream_pixel / PLANE_PIXELS) % PLANES;
      checks = checks + 1;
      if (m_axis_tlast !== (stream_x == 511) || m_axis_tuser !== (stream_x == 0 && stream_y == 0) ||
          m_axis_tid !== 1'(stream_plane))
        report_error($sformatf(
                     "pixel %0d of row %0d of plane %0d has tlast %b, tuser %b and tid %b",
                     stream_x,
                     stream_y,
                     stream_plane,
                     m_axis_tlast,
                     m_axis_tuser,
                     m_axis_tid
                     ));
      stream_pixel = stream_pixel + 1;
      stream_total = stream_total + 1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axis_tready <= 1'b0;
    else m_axis_tready <= ($unsigned($random(seed_stream)) % 2) == 0;
  end

  // Configure the block and start it, loading the tables in full or, after
  // a core reset, validating them again with the CRC of an empty load,
  // because rst_n keeps their contents and a full load does not fit the
  // clock budget
  task automatic configure_and_start(input bit load_tables, input bit compound);
    logic [31:0] crc;
    logic [31:0] value;
    bit ok;
    int start;
    string mode_name;
    string load_name;
    start = clocks;
    for (int table_id = 0; table_id < `GBF_TABLES; table_id++) begin
      host_write(GBF_R_TBL_SEL, 32'(table_id));
      crc = 32'hFFFFFFFF;
      if (load_tables)
        for (int entry = 0; entry < table_entries; entry++)
        if (table_ids[entry] == table_id) begin
          host_write(GBF_R_TBL_DATA, table_data[entry]);
          crc = crc_update(crc, 112'(table_data[entry]), 32);
        end
      host_write(GBF_R_TBL_CRC, ~crc);
    end

    // Write the single-pass registers of the case, then the compound mode
    for (int entry = 0; entry < register_entries; entry++)
      host_write(register_addresses[entry], register_values[entry]);
    if (compound) host_write(GBF_R_MODE, 32'(GBF_MODE_COMPOUND | (PASSES << 8)));
    host_write(GBF_R_IRQ_ENABLE, 32'h1F);

    // Start once every table is valid
    host_read(GBF_R_TBL_VALID, value, ok);
    checks = checks + 1;
    if (!ok || value[`GBF_TABLES-1:0] !== {`GBF_TABLES{1'b1}})
      fail_now($sformatf("TBL_VALID reads 0x%08h after the table loads", value));
    host_write(GBF_R_CTRL, 32'(1 << GBF_CTRL_START));
    host_drain();
    repeat (16) @(negedge clk);
    host_read(GBF_R_STATUS, value, ok);
    checks = checks + 1;
    if (!ok || !value[GBF_ST_RUNNING] || value[GBF_ST_CONFIG_ERROR])
      fail_now($sformatf("the engine did not start, STATUS reads 0x%08h", value));
    mode_name = compound ? "compound with 2 passes" : "SIRI";
    load_name = load_tables ? "loaded" : "validated again";
    $display("config: %s, tables %s, started after %0d clocks at clock %0d", mode_name, load_name,
             clocks - start, clocks);
  endtask

  // Interrupts and polling
  //
  // While the test waits, the host serves the interrupt as a driver would,
  // by reading IRQ_STATUS, clearing it and popping the fault records, and
  // otherwise reads STATUS and LINK_GOOD every 16 clocks
  logic [31:0] link_good = '0;
  int link_good_reads = 0;
  int last_poll = 0;
  localparam integer RECORD_LOG = 256;
  logic [31:0] record_word0[RECORD_LOG];
  int records_popped = 0;

  task automatic serve_interrupt();
    logic [31:0] pending;
    logic [31:0] queued;
    logic [31:0] word0;
    logic [31:0] word1;
    bit ok;
    host_read(GBF_R_IRQ_STATUS, pending, ok);
    if (ok) begin
      host_write(GBF_R_IRQ_STATUS, pending);
      if (pending[GBF_IRQ_FAULT]) begin
        host_read(GBF_R_FAULT_STATUS, queued, ok);
        for (int record = 0; ok && record < queued[5:0] && record < 4; record++) begin
          host_read(GBF_R_FAULT_WORD0, word0, ok);
          if (ok) host_read(GBF_R_FAULT_WORD1, word1, ok);
          if (ok) host_write(GBF_R_FAULT_POP, 32'd1);
          if (ok && records_popped < RECORD_LOG) begin
            record_word0[records_popped] = word0;
            records_popped = records_popped + 1;
          end
          if (ok)
            $display(
                "fault: type 0x%02h, unit %0d, index %0d, event %0d, detail %0d, at clock %0d",
                word0[31:24],
                word0[23:20],
                word0[19:8],
                word0[7:0],
                word1[15:0],
                clocks
            );
        end
      end
      host_drain();
      repeat (2) @(negedge clk);
    end
  endtask

  task automatic poll();
    logic [31:0] value;
    bit ok;
    last_poll = clocks;
    host_read(GBF_R_STATUS, value, ok);
    host_read(GBF_R_LINK_GOOD, value, ok);
    if (ok) begin
      link_good = value;
      link_good_reads = link_good_reads + 1;
    end
  endtask

  // Read the link counters of port 0
  task automatic read_link_counters(output logic [31:0] good, output logic [31:0] erased,
                                    output logic [31:0] dropped, output logic [31:0] late,
                                    input string phase);
    bit ok;
    bit all_ok;
    host_read(GBF_R_LINK_GOOD, good, ok);
    all_ok = ok;
    host_read(GBF_R_LINK_ERASED, erased, ok);
    all_ok = all_ok && ok;
    host_read(GBF_R_LINK_DROPPED, dropped, ok);
    all_ok = all_ok && ok;
    host_read(GBF_R_LINK_LATE, late, ok);
    if (!all_ok || !ok) fail_now($sformatf("the link counters could not be read %s", phase));
    $display(
        "link: %s, LINK_GOOD %0d, LINK_ERASED %0d, LINK_DROPPED %0d, LINK_LATE %0d, at clock %0d",
        phase, good, erased, dropped, late, clocks);
  endtask

  // Count the link records popped since a given record with a type and event
  function automatic int link_records(input int first, input logic [7:0] kind,
                                      input logic [7:0] event_id, input bit any_type);
    int count;
    count = 0;
    for (int record = first; record < records_popped; record++)
    if (record_word0[record][23:20] == 4'd1 && (any_type || (record_word0[record][31:24] == kind &&
                                                record_word0[record][19:8] == 12'd0 &&
                                                record_word0[record][7:0] == event_id)))
      count = count + 1;
    return count;
  endfunction

  // Report the pixels of the plane checked against the model
  task automatic report_view(input string phase);
    $display(
        "view: %0d pixels of the first plane after the rst_n release match the model (%0d lit), %s",
        view_checked, view_lit, phase);
    view_checked = 0;
    view_lit = 0;
  endtask

  // Spend one clock, or serve the host when it has work
  task automatic step();
    if (rst_n && irq === 1'b1) serve_interrupt();
    else if (rst_n && clocks - last_poll >= 16) poll();
    else @(negedge clk);
  endtask

  // Restart evidence
  int since_reads;
  int since_write_bursts;
  int since_read_bursts;
  int since_pixels;
  int since_link_reads;
  logic [31:0] link_good_before;
  int release_clock;

  task automatic mark_release();
    since_reads = reads_total;
    since_write_bursts = write_bursts_total;
    since_read_bursts = read_bursts_total;
    since_pixels = stream_total;
    since_link_reads = link_good_reads;
    release_clock = clocks;
  endtask

  // Wait until register reads, memory bursts, stream pixels and verified
  // frames have come back after a release, so that a block that stays idle
  // fails
  task automatic expect_restart(input string phase, input bit reads_needed, input bit pixels_needed,
                                input int limit);
    bit reads_seen;
    bit writes_seen;
    bit bursts_seen;
    bit pixels_seen;
    bit frames_seen;
    int start;
    start = clocks;
    forever begin
      reads_seen  = reads_total > since_reads;
      writes_seen = write_bursts_total > since_write_bursts;
      bursts_seen = !reads_needed || read_bursts_total > since_read_bursts;
      pixels_seen = !pixels_needed || stream_total > since_pixels;
      frames_seen = link_good_reads > since_link_reads && link_good > link_good_before;
      if (reads_seen && writes_seen && bursts_seen && pixels_seen && frames_seen) break;
      if (clocks - start > limit)
        fail_now($sformatf(
                 "no restart after %s (register reads %0d, write bursts %0d, read bursts %0d, pixels %0d, LINK_GOOD %0d)",
                 phase,
                 reads_total - since_reads,
                 write_bursts_total - since_write_bursts,
                 read_bursts_total - since_read_bursts,
                 stream_total - since_pixels,
                 link_good
                 ));
      step();
    end
    checks = checks + 1;
    $display(
        "restart: %s, after %0d clocks %0d register reads, %0d write and %0d read bursts, %0d pixels, LINK_GOOD %0d",
        phase, clocks - release_clock, reads_total - since_reads,
        write_bursts_total - since_write_bursts, read_bursts_total - since_read_bursts,
        stream_total - since_pixels, link_good);
  endtask

  // Assert a reset a quarter clock after a rising edge
  task automatic assert_resets(input bit core, input bit link);
    @(posedge clk);
    #(CLK_PERIOD / 4);
    if (core) rst_n = 1'b0;
    if (link) lnk_rst_n = 1'b0;
  endtask

  logic [`GBF_AXIL_ADDR_W-1:0] cleared_registers[4];
  initial begin
    cleared_registers[0] = GBF_R_STATUS;
    cleared_registers[1] = GBF_R_IRQ_STATUS;
    cleared_registers[2] = GBF_R_FAULT_STATUS;
    cleared_registers[3] = GBF_R_LINK_GOOD;
  end

  // Release rst_n away from a clock edge, with a read of ID presented in the
  // first clock after the release
  task automatic release_core(input string phase);
    logic [31:0] value;
    bit ok;
    @(posedge clk);
    #(CLK_PERIOD / 3) rst_n = 1'b1;
    checking = 1'b1;
    link_good_before = '0;
    link_good = '0;
    mark_release();
    $display("reset: rst_n released, %s, at clock %0d", phase, clocks);
    host_read(GBF_R_ID, value, ok);
    checks = checks + 1;
    if (!ok || value !== GBF_ID_VALUE)
      report_error($sformatf("the first read after the rst_n release returned 0x%08h", value));

    // Read back registers that rst_n clears
    for (int index = 0; index < 4; index++) begin
      host_read(cleared_registers[index], value, ok);
      checks = checks + 1;
      if (!ok || value !== '0)
        report_error(
            $sformatf(
            "register 0x%03h reads 0x%08h after the rst_n release", cleared_registers[index], value
            ));
    end
  endtask

  int requests_before;
  logic [`GBF_ORIGIN_W-1:0] header_origin;
  int records_before;
  int headers_before;
  logic [`GBF_EVT_ID_W-1:0] cut_id;
  logic [`GBF_EVT_ID_W-1:0] stray_id;
  logic [31:0] good_before;
  logic [31:0] erased_before;
  logic [31:0] dropped_before;
  logic [31:0] late_before;
  logic [31:0] good_after;
  logic [31:0] erased_after;
  logic [31:0] dropped_after;
  logic [31:0] late_after;

  // Wait until the PHY has no frame left to send
  task automatic wait_phy_idle(input string phase);
    int start;
    start = clocks;
    while (!(phy_events_started == phy_events_queued && phy_word < 0 && phy_frames_left == 0)) begin
      if (clocks - start > 600) fail_now($sformatf("the PHY did not end its frames %s", phase));
      @(negedge clk);
    end
  endtask

  // Frame open at a trigger
  //
  // The PHY sends a frame with the ID and slot 0 of the next event, and the
  // trigger of that event is held until the frame is near its trailer. The
  // event's own frame follows at once and must still meet the deadline of
  // slot 0. The open frame with a good CRC carries zero samples, so that a
  // design that writes it in place of the event's own frame can show in the
  // pixels compared with the model.
  int skew_clocks = -1;

  task automatic frame_open_at_trigger(input logic [`GBF_EVT_ID_W-1:0] event_id, input bit bad_crc);
    logic [31:0] value;
    logic [31:0] queued_before;
    bit ok;
    int start;
    int requests_start;
    int triggers_start;
    int headers_start;
    int lateness;
    string frame_name;
    frame_name = bad_crc ? "bad CRC" : "good CRC";

    // Read the counters with the PHY idle. The rest of a frame cut by rst_n
    // arrives outside a frame, and no exact count is defined for its
    // trailer, so only the changes from here are checked.
    wait_phy_idle($sformatf("before the %s frame open at a trigger", frame_name));
    repeat (16) @(negedge clk);
    read_link_counters(good_before, erased_before, dropped_before, late_before, $sformatf(
                       "before a %s frame open at the trigger of event %0d", frame_name, event_id));
    host_read(GBF_R_FAULT_STATUS, queued_before, ok);
    if (!ok) fail_now("FAULT_STATUS could not be read before the frame open at a trigger");
    headers_start = headers_written;
    requests_start = requests_total;
    triggers_start = triggers_total;

    // Queue the open frame
    hold_trigger = 1'b1;
    phy_event_id[phy_events_queued%PHY_QUEUE] = event_id;
    phy_event_blank[phy_events_queued%PHY_QUEUE] = !bad_crc;
    phy_event_bad_crc[phy_events_queued%PHY_QUEUE] = bad_crc;
    phy_events_queued = phy_events_queued + 1;

    // Take the request late in the frame, so that TRIG_TIMEOUT does not run out
    start = clocks;
    while (!(phy_events_started == phy_events_queued && phy_word >= 90)) begin
      if (clocks - start > 400)
        fail_now($sformatf("the PHY did not send the %s frame", frame_name));
      @(negedge clk);
    end
    hold_requests = 1'b0;
    start = clocks;
    while (requests_total == requests_start) begin
      if (clocks - start > 24)
        fail_now($sformatf(
                 "no transmit request during the %s frame of event %0d", frame_name, event_id));
      @(negedge clk);
    end
    hold_requests = 1'b1;
    checks = checks + 1;
    if (request_id !== event_id)
      report_error($sformatf(
                   "the request carries event %0d, not event %0d, which is attempt %0d after the rst_n release",
                   request_id,
                   event_id,
                   event_id + 1
                   ));

    // Release the trigger a few words before the trailer
    while (phy_word >= 0 && phy_word < TRAILER - 14) @(negedge clk);
    hold_trigger = 1'b0;
    start = clocks;
    while (triggers_total == triggers_start) begin
      if (clocks - start > 8) fail_now("the held trigger did not come");
      @(negedge clk);
    end
    if (trigger_phy_id !== event_id || trigger_phy_word <= 0 || trigger_phy_word > TRAILER - 8)
      fail_now($sformatf(
               "the trigger came at link word %0d of event %0d, not inside the open frame",
               trigger_phy_word,
               trigger_phy_id
               ));
    $display("link: trigger of event %0d at payload word %0d of its %s frame, at clock %0d",
             event_id, trigger_phy_word - 1, frame_name, trigger_clock);

    // Wait for the event's own frame and for the deadline of slot 0 and its
    // record time
    wait_phy_idle($sformatf("after the %s frame open at a trigger", frame_name));
    lateness = clocks - trigger_clock;
    checks   = checks + 1;
    if (skew_clocks < 0 || lateness > 128 + skew_clocks - 8)
      fail_now($sformatf(
               "the frame of event %0d ended %0d clocks after its trigger, too late for SKEW %0d",
               event_id,
               lateness,
               skew_clocks
               ));
    while (clocks - trigger_clock < 128 + skew_clocks + 64) @(negedge clk);

    // The open frame is dropped and counted, and the event's own frame
    // verifies slot 0 with no record
    read_link_counters(good_after, erased_after, dropped_after, late_after, $sformatf(
                       "after a %s frame open at the trigger of event %0d", frame_name, event_id));
    host_read(GBF_R_FAULT_STATUS, value, ok);
    checks = checks + 4;
    if (dropped_after != dropped_before + 1)
      report_error($sformatf(
                   "LINK_DROPPED went from %0d to %0d over a %s frame open at the trigger, not up by 1",
                   dropped_before,
                   dropped_after,
                   frame_name
                   ));
    if (good_after != good_before + 1)
      report_error($sformatf(
                   "LINK_GOOD went from %0d to %0d over event %0d with a %s frame open at its trigger, not up by 1",
                   good_before,
                   good_after,
                   event_id,
                   frame_name
                   ));
    if (erased_after != erased_before || late_after != late_before)
      report_error($sformatf(
                   "LINK_ERASED went from %0d to %0d and LINK_LATE from %0d to %0d over a %s frame open at the trigger",
                   erased_before,
                   erased_after,
                   late_before,
                   late_after,
                   frame_name
                   ));
    if (!ok || value[5:0] !== queued_before[5:0])
      report_error($sformatf(
                   "FAULT_STATUS went from 0x%08h to 0x%08h over a %s frame open at the trigger",
                   queued_before,
                   value,
                   frame_name
                   ));

    // Wait for the header of the event's volume
    start = clocks;
    while (headers_written == headers_start) begin
      if (clocks - start > 900)
        fail_now($sformatf(
                 "no volume header after event %0d with a %s frame open at its trigger",
                 event_id,
                 frame_name
                 ));
      @(negedge clk);
    end
    checks = checks + 1;
    $display("memory: volume header of event %0d written, at clock %0d", event_id, clocks);
  endtask

  initial begin
    logic [31:0] value;
    bit ok;
    int start;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    stop_on_error = $test$plusargs("stop_on_error");
    seed_host = seed * 7 + 1;
    seed_txr = seed * 7 + 2;
    seed_link = seed * 7 + 3;
    seed_memory = seed * 7 + 4;
    seed_stream = seed * 7 + 5;
    load_case();
    for (int entry = 0; entry < register_entries; entry++)
    if (register_addresses[entry] == GBF_R_SKEW) skew_clocks = int'(register_values[entry]);
    if (skew_clocks < 0) fail_now("the case sets no SKEW");

    // Power up with both resets asserted, then release rst_n while the link
    // is held, and the link after it
    rst_n = 1'b0;
    lnk_rst_n = 1'b0;
    $display("reset: both resets asserted from unknown state");
    repeat (16) @(posedge clk);
    release_core("lnk_rst_n held");
    repeat (8) @(negedge clk);
    #(LNK_CLK_PERIOD / 5) lnk_rst_n = 1'b1;
    $display("reset: lnk_rst_n released at clock %0d", clocks);

    // Load, configure and start a compound volume. Cut the first frame with
    // a link reset and hold the reset until the header of the retried
    // event's frame. That frame must be verified, so the event completes and
    // the next request is of the other pass, not a retry.
    configure_and_start(1'b1, 1'b1);
    host_read(GBF_R_LINK_GOOD, link_good_before, ok);
    start = clocks;
    while (!(phy_word >= 40 && phy_word < 100)) begin
      if (clocks - start > 400) fail_now("no frame to cut with lnk_rst_n");
      step();
    end
    lnk_rst_n = 1'b0;
    $display("reset: lnk_rst_n asserted alone at payload word %0d of a frame, at clock %0d",
             phy_word - 1, clocks);
    lnk_release_armed = 1'b1;
    start = clocks;
    while (!lnk_rst_n) begin
      if (clocks - start > 600) fail_now("no frame header came to release lnk_rst_n");
      step();
    end
    header_origin   = request_origin;
    requests_before = requests_total;
    mark_release();
    $display("reset: lnk_rst_n released one cycle before a frame header, at clock %0d", clocks);
    expect_restart("lnk_rst_n alone in a frame", 1'b1, 1'b1, 1200);
    checks = checks + 1;
    if (requests_total == requests_before) fail_now("no transmit request after the link reset");
    if (request_origins[requests_before%64] == header_origin)
      report_error($sformatf(
                   "origin %0d was requested again, so the frame after the lnk_rst_n release was lost",
                   header_origin
                   ));

    // Assert the core reset in the middle of a write burst while the stream
    // runs and a register read is outstanding
    start = clocks;
    while (!(w_beat >= 4 && w_beat <= 12 && stream_pixel > 0)) begin
      if (clocks - start > 900) fail_now("no write burst to cut with rst_n");
      step();
    end
    host_drain();
    host_read_start(GBF_R_STATUS);
    assert_resets(1'b1, 1'b0);
    view_modeled = 1'b1;
    $display("reset: rst_n asserted alone at beat %0d of a write burst, pixel %0d, at clock %0d",
             w_beat, stream_pixel, clocks);
    repeat (8) @(posedge clk);
    release_core("lnk_rst_n high");
    configure_and_start(1'b0, 1'b0);
    expect_restart("rst_n alone in a write burst", 1'b0, 1'b1, 900);

    // Cut a later frame with lnk_rst_n while the core runs, and release the
    // link reset within the same frame. The rest of the frame lies outside a
    // frame and is dropped, so the slot misses its deadline, the event fails
    // with every port lost and is retried, and its volume completes.
    read_link_counters(good_before, erased_before, dropped_before, late_before,
                       "before the mid-frame link reset");
    records_before = records_popped;
    headers_before = headers_written;
    start = clocks;
    while (!(phy_word >= 20 && phy_word < 60)) begin
      if (clocks - start > 900) fail_now("no frame to cut with lnk_rst_n while the core runs");
      step();
    end
    cut_id = phy_id;
    lnk_rst_n = 1'b0;
    $display("reset: lnk_rst_n asserted alone at payload word %0d of event %0d, at clock %0d",
             phy_word - 1, cut_id, clocks);
    while (phy_word >= 0 && phy_word < 90) @(negedge clk);
    checks = checks + 1;
    if (phy_word < 0) fail_now("the frame ended before the mid-frame link release");
    lnk_rst_n = 1'b1;
    $display("reset: lnk_rst_n released at payload word %0d of the same frame, at clock %0d",
             phy_word - 1, clocks);

    // Wait for the retry, its verified frame and the header of its volume
    requests_before = requests_total;
    start = clocks;
    while (!(requests_total > requests_before && link_good > good_before &&
             headers_written > headers_before)) begin
      if (clocks - start > 1200)
        fail_now($sformatf(
                 "no retry, verified frame and header after the mid-frame link release (requests %0d, LINK_GOOD %0d, headers %0d)",
                 requests_total - requests_before,
                 link_good,
                 headers_written - headers_before
                 ));
      step();
    end
    repeat (16) step();
    read_link_counters(good_after, erased_after, dropped_after, late_after,
                       "after the mid-frame link reset");
    checks = checks + 6;
    if (erased_after != erased_before + 1 || late_after != late_before + 1)
      report_error($sformatf(
                   "LINK_ERASED went from %0d to %0d and LINK_LATE from %0d to %0d over the mid-frame link reset, not up by 1",
                   erased_before,
                   erased_after,
                   late_before,
                   late_after
                   ));
    if (good_after <= good_before)
      report_error("LINK_GOOD did not grow over the retry after the mid-frame link reset");
    if (dropped_after <= dropped_before)
      report_error("LINK_DROPPED did not count the payload words after the mid-frame link release");
    if (link_records(records_before, 8'h05, cut_id, 1'b0) != 1)
      report_error($sformatf(
                   "event %0d has %0d missed deadline records after the mid-frame link reset",
                   cut_id,
                   link_records(
                       records_before, 8'h05, cut_id, 1'b0
                   )
                   ));
    if (link_records(records_before, 8'h06, cut_id, 1'b0) != 1)
      report_error($sformatf(
                   "event %0d has %0d every port lost records after the mid-frame link reset",
                   cut_id,
                   link_records(
                       records_before, 8'h06, cut_id, 1'b0
                   )
                   ));
    if (link_records(records_before, 8'h00, 8'h00, 1'b1) != 2)
      report_error($sformatf(
                   "%0d link records after the mid-frame link reset, not the 2 of event %0d",
                   link_records(
                       records_before, 8'h00, 8'h00, 1'b1
                   ),
                   cut_id
                   ));

    // Assert both resets in the middle of a stream row, and release the link
    // first
    start = clocks;
    while (!(stream_pixel % 512 >= 64 && stream_pixel % 512 < 448)) begin
      if (clocks - start > 900) fail_now("no stream row to cut with both resets");
      step();
    end
    report_view("until both resets");
    host_drain();
    host_read_start(GBF_R_LINK_GOOD);
    stray_id = phy_id;
    assert_resets(1'b1, 1'b1);
    $display("reset: both resets asserted at pixel %0d of row %0d, link word %0d, at clock %0d",
             stream_pixel % 512, stream_pixel / 512, phy_word, clocks);
    repeat (8) @(posedge clk);
    #(LNK_CLK_PERIOD / 3) lnk_rst_n = 1'b1;
    $display("reset: lnk_rst_n released with rst_n held, at clock %0d", clocks);
    repeat (12) @(posedge clk);
    release_core("after lnk_rst_n");

    // Start the engine but hold its first transmit request, and send two
    // whole frames before the first event after the core reset, one with the
    // ID of the last event and one with ID 0, which the next event will
    // carry. No event is open until the trigger, so both must be dropped and
    // counted, with no slot verified or erased and no record. Wait for the
    // end of the frame cut by the resets first, because its rest also counts
    // as dropped.
    hold_requests = 1'b1;
    configure_and_start(1'b0, 1'b0);
    start = clocks;
    while (!(phy_events_started == phy_events_queued && phy_word < 0 && phy_frames_left == 0)) begin
      if (clocks - start > 600) fail_now("the PHY did not end the frame cut by both resets");
      @(negedge clk);
    end
    repeat (16) @(negedge clk);
    read_link_counters(good_before, erased_before, dropped_before, late_before,
                       "before two frames with no event");
    phy_event_id[phy_events_queued%PHY_QUEUE] = stray_id;
    phy_event_id[(phy_events_queued+1)%PHY_QUEUE] = '0;
    for (int index = 0; index < 2; index++) begin
      phy_event_blank[(phy_events_queued+index)%PHY_QUEUE]   = 1'b0;
      phy_event_bad_crc[(phy_events_queued+index)%PHY_QUEUE] = 1'b0;
    end
    phy_events_queued = phy_events_queued + 2;
    $display("link: frames of events %0d and 0 sent before the first event, at clock %0d",
             stray_id, clocks);
    start = clocks;
    while (!(phy_events_started == phy_events_queued && phy_word < 0 && phy_frames_left == 0)) begin
      if (clocks - start > 600) fail_now("the PHY did not send the frames before the first event");
      @(negedge clk);
    end
    repeat (64) @(negedge clk);
    read_link_counters(good_after, erased_after, dropped_after, late_after,
                       "after two frames with no event");
    host_read(GBF_R_FAULT_STATUS, value, ok);
    checks = checks + 5;
    if (good_after != 0 || erased_after != 0 || late_after != 0)
      report_error("a frame before the first event after the core reset was verified or erased");
    if (dropped_after != dropped_before + 2)
      report_error($sformatf(
                   "LINK_DROPPED went from %0d to %0d over two frames before the first event, not up by 2",
                   dropped_before,
                   dropped_after
                   ));
    if (!ok || value[5:0] !== 6'd0)
      report_error($sformatf(
                   "FAULT_STATUS reads 0x%08h after two frames before the first event", value));
    hold_requests = 1'b0;
    expect_restart("both resets in a stream row", 1'b0, 1'b1, 900);

    // Take the first row of the plane, which the model gives in full
    start = clocks;
    while (stream_pixel < 512) begin
      if (clocks - start > 2400)
        fail_now($sformatf("only %0d pixels of the first row came", stream_pixel));
      step();
    end
    report_view("first row");

    // Assert rst_n alone in the frame of a running event, then send a frame
    // open at the trigger of each of the first two events after the release
    start = clocks;
    while (!(phy_word >= 20 && phy_word < 80 && phy_events_started == phy_events_queued)) begin
      if (clocks - start > 900) fail_now("no frame of a running event to cut with rst_n");
      step();
    end
    host_drain();
    cut_id = phy_id;
    assert_resets(1'b1, 1'b0);
    if (phy_word < 0) fail_now("the frame ended before rst_n was asserted");
    $display("reset: rst_n asserted alone at payload word %0d of event %0d, at clock %0d",
             phy_word - 1, cut_id, clocks);
    repeat (8) @(posedge clk);
    release_core("in a frame of a running event");
    hold_requests = 1'b1;
    configure_and_start(1'b0, 1'b0);
    frame_open_at_trigger(8'd0, 1'b0);
    frame_open_at_trigger(8'd1, 1'b1);
    hold_requests = 1'b0;

    // Take the first row of the plane again
    start = clocks;
    while (stream_pixel < 512) begin
      if (clocks - start > 2400)
        fail_now($sformatf(
                 "only %0d pixels of the first row came after the last rst_n release", stream_pixel
                 ));
      step();
    end
    report_view("first row after frames open at a trigger");

    $display(
        "traffic: %0d register writes and %0d reads answered, %0d write and %0d read bursts, %0d volume headers, %0d pixels, %0d frame headers in %0d clocks",
        writes_total, reads_total, write_bursts_total, read_bursts_total, headers_written,
        stream_total, headers_sent, clocks);
    if (errors != 0) $display("FAIL tb_gate_reset: %0d errors in %0d checks", errors, checks);
    else $display("PASS tb_gate_reset (%0d checks)", checks);
    $finish;
  end

endmodule
