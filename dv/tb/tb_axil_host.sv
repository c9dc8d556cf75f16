// AXI4-Lite host model
`timescale 1ps / 1ps

module tb_axil_host #(
    parameter bit DESIGN = 1'b1
) (
    input  wire        clk,
    input  wire        rst_n,
    output reg         awvalid,
    input  wire        awready,
    output reg  [11:0] awaddr,
    output reg  [ 2:0] awprot,
    output reg         wvalid,
    input  wire        wready,
    output reg  [31:0] wdata,
    output reg  [ 3:0] wstrb,
    input  wire        bvalid,
    output reg         bready,
    input  wire [ 1:0] bresp,
    output reg         arvalid,
    input  wire        arready,
    output reg  [11:0] araddr,
    output reg  [ 2:0] arprot,
    input  wire        rvalid,
    output reg         rready,
    input  wire [31:0] rdata,
    input  wire [ 1:0] rresp
);
  import tb_pkg::*;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  // Knobs
  int valid_delay_max = 2;
  int ready_delay_max = 2;

  // Transfers, for the log
  int writes;
  int reads;
  bit writes_open;
  bit reads_open;

  // Clocks of the last B response becoming valid and of the last read address taken
  /* verilator lint_off UNUSEDSIGNAL */
  longint b_valid_cycle;
  longint ar_taken_cycle;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic void complain(string message);
    if (!(DESIGN && design_idle)) error(message);
  endfunction

  // Drive every output idle
  task automatic idle();
    awvalid = 1'b0;
    awaddr = '0;
    awprot = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    arprot = '0;
    rready = 1'b0;
    writes_open = 1'b0;
    reads_open = 1'b0;
    b_valid_cycle = -1;
    ar_taken_cycle = -1;
  endtask

  // Wait some clocks, ending 1 ps after a rising edge where the outputs change
  task automatic pause(int clocks);
    repeat (clocks) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Write with the address and data channels in either order
  task automatic write(input bit [11:0] address, input bit [31:0] data, output bit [1:0] response,
                       input bit immediate = 1'b0);
    bit taken;
    writes_open = 1'b1;
    fork
      begin
        if (!immediate) pause($urandom_range(0, valid_delay_max));
        awvalid = 1'b1;
        awaddr  = address;
        awprot  = 3'b000;
        do begin
          @(posedge clk);
          taken = awready === 1'b1;
          #1;
        end while (!taken);
        awvalid = 1'b0;
        awaddr  = 12'($urandom);
      end
      begin
        bit data_taken;
        if (!immediate) pause($urandom_range(0, valid_delay_max));
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = 4'hF;
        do begin
          @(posedge clk);
          data_taken = wready === 1'b1;
          #1;
        end while (!data_taken);
        wvalid = 1'b0;
        wdata  = $urandom;
      end
    join
    pause($urandom_range(0, ready_delay_max));
    bready = 1'b1;
    do begin
      @(posedge clk);
      taken = bvalid === 1'b1;
      response = bresp;
      #1;
    end while (!taken);
    bready = 1'b0;
    writes_open = 1'b0;
    writes++;
  endtask

  // Read one register
  task automatic read(input bit [11:0] address, output bit [31:0] data, output bit [1:0] response,
                      input bit immediate = 1'b0);
    bit taken;
    reads_open = 1'b1;
    if (!immediate) pause($urandom_range(0, valid_delay_max));
    arvalid = 1'b1;
    araddr  = address;
    arprot  = 3'b000;
    do begin
      @(posedge clk);
      taken = arready === 1'b1;
      if (taken) ar_taken_cycle = core_cycle;
      #1;
    end while (!taken);
    arvalid = 1'b0;
    araddr  = 12'($urandom);
    pause($urandom_range(0, ready_delay_max));
    rready = 1'b1;
    do begin
      @(posedge clk);
      taken = rvalid === 1'b1;
      data = rdata;
      response = rresp;
      #1;
    end while (!taken);
    rready = 1'b0;
    reads_open = 1'b0;
    reads++;
  endtask

  // Read with the address offered so that it can be taken in a given clock
  task automatic read_at(input bit [11:0] address, input longint cycle, output bit [31:0] data,
                         output bit [1:0] response);
    while (core_cycle < cycle - 1) pause(1);
    read(address, data, response, 1'b1);
  endtask

  // Write that must get OKAY
  task automatic write_okay(input bit [11:0] address, input bit [31:0] data);
    bit [1:0] response;
    write(address, data, response);
    if (response != OKAY)
      error($sformatf("write %03h <- %08h got response %0d, expected OKAY", address, data,
                      response));
  endtask

  // Write that must get SLVERR
  task automatic write_slverr(input bit [11:0] address, input bit [31:0] data);
    bit [1:0] response;
    write(address, data, response);
    if (response != SLVERR)
      error($sformatf("write %03h <- %08h got response %0d, expected SLVERR", address, data,
                      response));
  endtask

  // Read and compare under a mask
  task automatic read_compare(input bit [11:0] address, input bit [31:0] expected,
                              input bit [31:0] mask, output bit [31:0] data);
    bit [1:0] response;
    read(address, data, response);
    if (response != OKAY)
      error($sformatf("read %03h got response %0d, expected OKAY", address, response));
    else if ((data & mask) != (expected & mask))
      error($sformatf("read %03h returned %08h, expected %08h under mask %08h", address, data,
                      expected, mask));
  endtask

  // Slave side rules
  property response_held(valid, ready, payload);
    @(posedge clk) disable iff (rst_n !== 1'b1)
    (valid && !ready) |=> valid && $stable(payload);
  endproperty
  assert property (response_held(bvalid, bready, bresp))
  else complain("AXI4-Lite bvalid or bresp changed before bready");
  assert property (response_held(rvalid, rready, {rdata, rresp}))
  else complain("AXI4-Lite rvalid, rdata or rresp changed before rready");

  // Responses only to open requests, and nothing accepted or offered in reset
  initial begin
    bit clocked;
    bit bvalid_before;
    clocked = 1'b0;
    bvalid_before = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n === 1'b1 && bvalid === 1'b1 && !bvalid_before) b_valid_cycle = core_cycle;
      bvalid_before = rst_n === 1'b1 && bvalid === 1'b1;
      if (rst_n === 1'b1) begin
        if (bvalid === 1'b1 && !writes_open) complain("AXI4-Lite bvalid with no write open");
        if (rvalid === 1'b1 && !reads_open) complain("AXI4-Lite rvalid with no read open");
      end else begin
        // Skip the response check at the first clock of the run. When the
        // synchronized core reset starts low, the simulation sees no falling
        // edge, so the response flops keep their random start values until
        // that clock resets them.
        if (clocked && (bvalid === 1'b1 || rvalid === 1'b1))
          complain("AXI4-Lite response during core reset");
        if ((awvalid && awready === 1'b1) || (wvalid && wready === 1'b1) ||
            (arvalid && arready === 1'b1))
          complain("AXI4-Lite request accepted during core reset");
      end
      clocked = 1'b1;
    end
  end

endmodule
