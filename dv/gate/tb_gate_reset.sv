// Gate-level reset test from unknown state
`timescale 1ps / 1ps

module tb_gate_reset;

  localparam int CLK_PERIOD = 3125;
  localparam int LNK_CLK_PERIOD = 2941;
  localparam int PORTS = 1;
  localparam int LNK_W = 112;
  localparam int CHECK_CLOCKS = 48;

  // Clocks and resets
  logic clk = 1'b0;
  logic lnk_clk = 1'b0;
  logic rst_n = 1'b0;
  logic lnk_rst_n = 1'b0;

  always #(CLK_PERIOD / 2) clk = ~clk;
  always #(LNK_CLK_PERIOD / 2) lnk_clk = ~lnk_clk;

  // Design ports
  logic [PORTS-1:0] lnk_valid;
  logic [PORTS-1:0] lnk_ctrl;
  logic [PORTS*LNK_W-1:0] lnk_data;
  wire txr_valid;
  logic txr_ready;
  wire [7:0] txr_event_id;
  wire [5:0] txr_origin;
  logic tx_trigger;
  logic s_axil_awvalid;
  wire s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic s_axil_wvalid;
  wire s_axil_wready;
  logic [31:0] s_axil_wdata;
  wire s_axil_bvalid;
  logic s_axil_bready;
  wire [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  wire s_axil_arready;
  logic [11:0] s_axil_araddr;
  wire s_axil_rvalid;
  logic s_axil_rready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire m_axi_awvalid;
  logic m_axi_awready;
  wire [3:0] m_axi_awid;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  logic m_axi_wready;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  logic m_axi_bvalid;
  wire m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  wire m_axi_arvalid;
  logic m_axi_arready;
  wire [3:0] m_axi_arid;
  wire [31:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  wire m_axi_rready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  wire [7:0] m_axis_tdata;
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

  // Control outputs under check, one bit each
  localparam int CONTROLS = 19;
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

  function automatic string control_name(int bit_index);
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

  // Check state
  int errors = 0;
  int checks = 0;
  int check_left = 0;
  int check_clock = 0;
  string check_phase = "";
  bit traffic = 1'b0;
  int seed = 1;

  // Check every control bit for 0 or 1 in the clocks after a reset ends. The
  // check samples at the falling edge, where every output has settled.
  always @(negedge clk) begin
    if (check_left > 0) begin
      check_clock = check_clock + 1;
      for (int bit_index = 0; bit_index < CONTROLS; bit_index++) begin
        checks = checks + 1;
        if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
          errors = errors + 1;
          $display("ERROR %s is %b at clock %0d after %s", control_name(bit_index), control[bit_index],
                   check_clock, check_phase);
        end
      end
      check_left = check_left - 1;
    end
  end

  // Count the answered register accesses, to show that traffic reached the design
  int writes = 0;
  int reads = 0;
  int irq_clocks = 0;
  always @(negedge clk) begin
    if (rst_n && s_axil_bvalid === 1'b1 && s_axil_bready) writes = writes + 1;
    if (rst_n && s_axil_rvalid === 1'b1 && s_axil_rready) reads = reads + 1;
    if (rst_n && irq === 1'b1) irq_clocks = irq_clocks + 1;
  end

  task automatic show_traffic();
    $display("traffic: %0d writes and %0d reads answered, irq high for %0d clocks", writes, reads,
             irq_clocks);
  endtask

  // Sample the ready outputs at the falling edge, because the netlist
  // changes them in the same time step as the rising edge
  logic awready_sampled;
  logic wready_sampled;
  logic arready_sampled;
  always @(negedge clk) begin
    awready_sampled <= s_axil_awready;
    wready_sampled <= s_axil_wready;
    arready_sampled <= s_axil_arready;
  end

  // Register host, which drops its requests while the core is in reset
  logic [11:0] host_addresses[8];
  initial begin
    host_addresses[0] = 12'h000;  // ID
    host_addresses[1] = 12'h00C;  // STATUS
    host_addresses[2] = 12'h018;  // IRQ_ENABLE
    host_addresses[3] = 12'h008;  // CTRL
    host_addresses[4] = 12'h020;  // FAULT_STATUS
    host_addresses[5] = 12'h02C;  // FAULT_POP
    host_addresses[6] = 12'h014;  // IRQ_STATUS
    host_addresses[7] = 12'hFFC;  // unmapped
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid <= 1'b0;
      s_axil_arvalid <= 1'b0;
      s_axil_bready <= 1'b0;
      s_axil_rready <= 1'b0;
      s_axil_awaddr <= '0;
      s_axil_wdata <= '0;
      s_axil_araddr <= '0;
    end else begin
      if (s_axil_awvalid && awready_sampled) s_axil_awvalid <= 1'b0;
      else if (!s_axil_awvalid && traffic && $random(seed) % 4 == 0) begin
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr <= host_addresses[$unsigned($random(seed)) % 8];
      end
      if (s_axil_wvalid && wready_sampled) s_axil_wvalid <= 1'b0;
      else if (!s_axil_wvalid && traffic && $random(seed) % 4 == 0) begin
        s_axil_wvalid <= 1'b1;
        s_axil_wdata <= $random(seed);
      end
      if (s_axil_arvalid && arready_sampled) s_axil_arvalid <= 1'b0;
      else if (!s_axil_arvalid && traffic && $random(seed) % 4 == 0) begin
        s_axil_arvalid <= 1'b1;
        s_axil_araddr <= host_addresses[$unsigned($random(seed)) % 8];
      end
      s_axil_bready <= traffic && $random(seed) % 2 == 0;
      s_axil_rready <= traffic && $random(seed) % 2 == 0;
    end
  end

  // Memory, stream sink, transmitter and trigger. The memory answers no
  // request, so every burst stays outstanding.
  always @(posedge clk) begin
    txr_ready <= traffic && $random(seed) % 2 == 0;
    tx_trigger <= traffic && $random(seed) % 64 == 0;
    m_axi_awready <= traffic && $random(seed) % 2 == 0;
    m_axi_wready <= traffic && $random(seed) % 2 == 0;
    m_axi_arready <= traffic && $random(seed) % 2 == 0;
    m_axis_tready <= traffic && $random(seed) % 2 == 0;
  end

  // Link words of random control flags and data
  always @(posedge lnk_clk) begin
    lnk_valid <= {PORTS{traffic}} & PORTS'($random(seed));
    lnk_ctrl <= PORTS'($unsigned($random(seed)) % 16 == 0);
    for (int word = 0; word < PORTS * LNK_W; word += 32) lnk_data[word+:32] <= $random(seed);
  end

  // Release a reset and check the next clocks
  task automatic check_after(string phase);
    check_phase = phase;
    check_clock = 0;
    check_left = CHECK_CLOCKS;
    $display("check: %s, %0d clocks", phase, CHECK_CLOCKS);
    wait (check_left == 0);
  endtask

  initial begin
    lnk_valid = '0;
    lnk_ctrl = '0;
    lnk_data = '0;
    txr_ready = 1'b0;
    tx_trigger = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_rvalid = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axis_tready = 1'b0;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);

    // Hold both resets, then release the core alone and the link after it
    $display("reset: both resets asserted from unknown state");
    repeat (16) @(posedge clk);
    #(CLK_PERIOD / 3) rst_n = 1'b1;
    check_after("rst_n release with lnk_rst_n held");
    #(LNK_CLK_PERIOD / 5) lnk_rst_n = 1'b1;
    check_after("lnk_rst_n release");

    // Assert the core reset in mid-traffic
    traffic = 1'b1;
    $display("traffic: host, link, memory and stream");
    repeat (400) @(posedge clk);
    show_traffic();
    #(CLK_PERIOD / 4) rst_n = 1'b0;
    $display("reset: rst_n asserted in mid-traffic");
    repeat (8) @(posedge clk);
    #(CLK_PERIOD / 3) rst_n = 1'b1;
    check_after("rst_n release in mid-traffic");

    // Assert the link reset in mid-traffic
    repeat (300) @(posedge clk);
    show_traffic();
    #(LNK_CLK_PERIOD / 7) lnk_rst_n = 1'b0;
    $display("reset: lnk_rst_n asserted in mid-traffic");
    repeat (8) @(posedge lnk_clk);
    #(LNK_CLK_PERIOD / 3) lnk_rst_n = 1'b1;
    check_after("lnk_rst_n release in mid-traffic");

    // Assert both in mid-traffic and release the link first
    repeat (300) @(posedge clk);
    show_traffic();
    #(CLK_PERIOD / 5) rst_n = 1'b0;
    lnk_rst_n = 1'b0;
    $display("reset: both resets asserted in mid-traffic");
    repeat (8) @(posedge clk);
    #(LNK_CLK_PERIOD / 3) lnk_rst_n = 1'b1;
    check_after("lnk_rst_n release with rst_n held");
    #(CLK_PERIOD / 3) rst_n = 1'b1;
    check_after("rst_n release after lnk_rst_n");

    show_traffic();
    if (errors != 0) $display("FAIL tb_gate_reset: %0d unknown control bits in %0d checks", errors, checks);
    else if (writes == 0 || reads == 0) $display("FAIL tb_gate_reset: no register access was answered");
    else $display("PASS tb_gate_reset (%0d checks)", checks);
    $finish;
  end

endmodule
