// Weighting checker
`include "gbf_build.vh"

module gbf_wgt_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`GBF_PORTS-1:0]     lnk_wr_valid,
    input wire [`GBF_PORTS-1:0]     lnk_wr_first,
    input wire [`GBF_PORTS*14-1:0]  lnk_wr_index,
    input wire [`GBF_PORTS*3-1:0]   lnk_wr_group,
    input wire [`GBF_PORTS-1:0]     wgt_wr_valid,
    input wire [`GBF_PORTS-1:0]     wgt_wr_first,
    input wire [`GBF_PORTS*14-1:0]  wgt_wr_index,
    input wire [`GBF_PORTS*3-1:0]   wgt_wr_group,
    input wire [15:0]               wgt_tbl_sbe,
    input wire [15:0]               wgt_tbl_dbe,
    input wire [15:0]               wgt_tbl_err_addr
);

`include "gbf_params.vh"
`include "gbf_formats.vh"

  localparam integer P = GBF_PORTS;
  localparam integer LAT = GBF_WGT_LATENCY;
  localparam [15:0] OWN = (16'd1 << GBF_TBL_APOD) | (16'd1 << GBF_TBL_TGC);

  // The checker samples the asynchronous reset only to disable its
  // properties, which is not a second flop on the reset net.
  /* verilator lint_off SYNCASYNCNET */

  // Count clocks out of reset until the pipeline is full
  reg [3:0] filled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) filled <= 4'd0;
    else if (filled != LAT[3:0]) filled <= filled + 4'd1;
  end

  // Fixed latency for every flag
  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port_chk
      a_valid_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          filled == LAT[3:0] |-> wgt_wr_valid[p] == $past(lnk_wr_valid[p], LAT))
      else $error("gbf_wgt: port %0d valid not delayed by %0d clocks", p, LAT);

      a_word_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          filled == LAT[3:0] && wgt_wr_valid[p] |->
          wgt_wr_first[p] == $past(lnk_wr_first[p], LAT) &&
          wgt_wr_index[p*14+:14] == $past(lnk_wr_index[p*14+:14], LAT) &&
          wgt_wr_group[p*3+:3] == $past(lnk_wr_group[p*3+:3], LAT))
      else $error("gbf_wgt: port %0d flags not delayed by %0d clocks", p, LAT);
    end
  endgenerate

  // Error buses carry only this unit's tables and are zero when idle
  a_own_tables :
  assert property (@(posedge clk) disable iff (!rst_n) ((wgt_tbl_sbe | wgt_tbl_dbe) & ~OWN) == 16'd0)
  else $error("gbf_wgt: error flag for a table it does not hold");

  a_idle_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      wgt_tbl_sbe == 16'd0 && wgt_tbl_dbe == 16'd0 |-> wgt_tbl_err_addr == 16'd0)
  else $error("gbf_wgt: error address %0h without an error", wgt_tbl_err_addr);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gbf_wgt gbf_wgt_chk u_gbf_wgt_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lnk_wr_valid    (lnk_wr_valid),
    .lnk_wr_first    (lnk_wr_first),
    .lnk_wr_index    (lnk_wr_index),
    .lnk_wr_group    (lnk_wr_group),
    .wgt_wr_valid    (wgt_wr_valid),
    .wgt_wr_first    (wgt_wr_first),
    .wgt_wr_index    (wgt_wr_index),
    .wgt_wr_group    (wgt_wr_group),
    .wgt_tbl_sbe     (wgt_tbl_sbe),
    .wgt_tbl_dbe     (wgt_tbl_dbe),
    .wgt_tbl_err_addr(wgt_tbl_err_addr)
);
