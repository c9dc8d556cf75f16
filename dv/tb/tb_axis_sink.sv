// AXI4-Stream sink
`timescale 1ps / 1ps

module tb_axis_sink #(
    parameter bit DESIGN = 1'b1
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [7:0] tdata,
    input  wire       tvalid,
    output reg        tready,
    input  wire       tlast,
    input  wire       tuser,
    input  wire       tid
);
  import tb_pkg::*;

  // Knobs
  int ready_percent = 70;
  bit expect_idle = 1'b1;

  // What arrived
  int transfers;
  int valid_cycles;
  int rows_seen;
  int planes;

  function automatic void complain(string message);
    if (!(DESIGN && design_idle)) error(message);
  endfunction

  initial begin
    void'($urandom(plusarg_seed() * 37 + 5));
    tready = 1'b0;
    transfers = 0;
    valid_cycles = 0;
    rows_seen = 0;
    planes = 0;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        if (tvalid === 1'b1) complain("m_axis_tvalid asserted during core reset");
        #1;
        tready = 1'b0;
        continue;
      end
      if (tvalid === 1'b1) begin
        if (valid_cycles == 0 && expect_idle)
          complain("m_axis_tvalid asserted, but the scan converter is not built in this release");
        valid_cycles++;
      end
      if (tvalid === 1'b1 && tready === 1'b1) begin
        transfers++;
        if (tlast) rows_seen++;
        if (tuser) planes++;
      end
      #1;
      tready = $urandom_range(0, 99) < ready_percent;
    end
  end

  property beat_held;
    @(posedge clk) disable iff (rst_n !== 1'b1)
    (tvalid && !tready) |=> tvalid && $stable({tdata, tlast, tuser, tid});
  endproperty
  assert property (beat_held)
  else complain("AXI4-Stream beat changed before tready");

endmodule
