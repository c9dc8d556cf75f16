// AXI4-Lite register slave for the self-test
`timescale 1ps / 1ps

module tb_axil_regs (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        awvalid,
    output reg         awready,
    input  wire [11:0] awaddr,
    input  wire [ 2:0] awprot,
    input  wire        wvalid,
    output reg         wready,
    input  wire [31:0] wdata,
    input  wire [ 3:0] wstrb,
    output reg         bvalid,
    input  wire        bready,
    output reg  [ 1:0] bresp,
    input  wire        arvalid,
    output reg         arready,
    input  wire [11:0] araddr,
    input  wire [ 2:0] arprot,
    output reg         rvalid,
    input  wire        rready,
    output reg  [31:0] rdata,
    output reg  [ 1:0] rresp
);
  import tb_pkg::*;

  localparam int WORDS = 16;

  bit [31:0] registers[WORDS];

  // Write side, answering once address and data are in
  initial begin
    bit have_address;
    bit have_data;
    bit [11:0] address;
    bit [31:0] data;
    bit [3:0] strobes;
    bit next_bvalid;
    bit [1:0] next_bresp;
    void'($urandom(plusarg_seed() * 41 + 9));
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = '0;
    have_address = 1'b0;
    have_data = 1'b0;
    forever begin
      @(posedge clk);
      next_bvalid = bvalid;
      next_bresp = bresp;
      if (rst_n !== 1'b1) begin
        have_address = 1'b0;
        have_data = 1'b0;
        #1;
        awready = 1'b0;
        wready = 1'b0;
        bvalid = 1'b0;
        continue;
      end
      if (awvalid && awready) begin
        if (awprot != 3'b000) error("self-test: host write with awprot set");
        address = awaddr;
        have_address = 1'b1;
      end
      if (wvalid && wready) begin
        data = wdata;
        strobes = wstrb;
        have_data = 1'b1;
      end
      if (bvalid && bready) next_bvalid = 1'b0;
      if (have_address && have_data && !next_bvalid) begin
        next_bvalid = 1'b1;
        if (address < 12'(4 * WORDS) && address[1:0] == 2'b00) begin
          for (int lane = 0; lane < 4; lane++) begin
            if (strobes[lane]) registers[address[5:2]][8*lane+:8] = data[8*lane+:8];
          end
          next_bresp = 2'b00;
        end else begin
          next_bresp = 2'b10;
        end
        have_address = 1'b0;
        have_data = 1'b0;
      end
      #1;
      bvalid = next_bvalid;
      bresp = next_bresp;
      awready = !have_address && $urandom_range(0, 2) == 0;
      wready = !have_data && $urandom_range(0, 2) == 0;
    end
  end

  // Read side
  initial begin
    bit next_rvalid;
    bit next_arready;
    bit [31:0] next_rdata;
    bit [1:0] next_rresp;
    arready = 1'b0;
    rvalid = 1'b0;
    rdata = '0;
    rresp = '0;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        #1;
        arready = 1'b0;
        rvalid = 1'b0;
        continue;
      end
      next_rvalid = rvalid;
      next_rdata = rdata;
      next_rresp = rresp;
      if (rvalid && rready) next_rvalid = 1'b0;
      if (arvalid && arready) begin
        if (arprot != 3'b000) error("self-test: host read with arprot set");
        next_rvalid = 1'b1;
        if (araddr < 12'(4 * WORDS) && araddr[1:0] == 2'b00) begin
          next_rdata = registers[araddr[5:2]];
          next_rresp = 2'b00;
        end else begin
          next_rdata = '0;
          next_rresp = 2'b10;
        end
        next_arready = 1'b0;
      end else begin
        next_arready = !next_rvalid && $urandom_range(0, 2) == 0;
      end
      #1;
      rvalid = next_rvalid;
      rdata = next_rdata;
      rresp = next_rresp;
      arready = next_arready;
    end
  end

endmodule
