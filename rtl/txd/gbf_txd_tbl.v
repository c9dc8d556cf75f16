// Origin and line tables
`include "gbf_build.vh"

module gbf_txd_tbl (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          tbl_ld_en,
    input  wire [    `GBF_TBL_SEL_W-1:0] tbl_ld_sel,
    input  wire [   `GBF_TBL_ADDR_W-1:0] tbl_ld_addr,
    input  wire [   `GBF_TBL_DATA_W-1:0] tbl_ld_data,
    input  wire                          org_rd_en,
    input  wire [`GBF_ORIGIN_ADDR_W-1:0] org_rd_addr,
    output wire                          org_rd_valid,
    output wire [`GBF_ORIGIN_WORD_W-1:0] org_rd_data,
    input  wire                          line_rd_en,
    input  wire [      `GBF_ANGLE_W-1:0] az_rd_addr,
    input  wire [      `GBF_ANGLE_W-1:0] el_rd_addr,
    output wire                          line_rd_valid,
    output wire [ `GBF_ANGLE_WORD_W-1:0] az_rd_data,
    output wire [ `GBF_ANGLE_WORD_W-1:0] el_rd_data,
    output reg  [    `GBF_TBL_ERR_W-1:0] tbl_sbe,
    output reg  [    `GBF_TBL_ERR_W-1:0] tbl_dbe,
    output reg  [    `GBF_TBL_ERR_W-1:0] tbl_err_addr
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer ORIGIN_WORDS = 4 * GBF_MAX_ORIGINS;
  localparam integer ORIGIN_W = 31;
  localparam integer LINE_W = 32;
  localparam integer LINE_WORDS = 64;

  wire       txd_org_ld;
  wire       txd_az_ld;
  wire       txd_el_ld;
  wire       txd_az_valid;
  wire       txd_el_valid;
  wire       txd_org_sbe;
  wire       txd_org_dbe;
  wire       txd_az_sbe;
  wire       txd_az_dbe;
  wire       txd_el_sbe;
  wire       txd_el_dbe;
  reg  [7:0] txd_org_addr_s1;
  reg  [7:0] txd_org_addr_s2;
  reg  [5:0] txd_az_addr_s1;
  reg  [5:0] txd_az_addr_s2;
  reg  [5:0] txd_el_addr_s1;
  reg  [5:0] txd_el_addr_s2;
  wire       txd_org_err;
  wire       txd_az_err;
  wire       txd_el_err;

  // The wrappers write back corrected words on their own, so the pulse is
  // not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       txd_org_wb;
  wire       txd_az_wb;
  wire       txd_el_wb;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the load port
  assign txd_org_ld = tbl_ld_en && tbl_ld_sel == GBF_TBL_ORIGIN && tbl_ld_addr[17:8] == 10'd0;
  assign txd_az_ld  = tbl_ld_en && tbl_ld_sel == GBF_TBL_AZ && tbl_ld_addr[17:6] == 12'd0;
  assign txd_el_ld  = tbl_ld_en && tbl_ld_sel == GBF_TBL_EL && tbl_ld_addr[17:6] == 12'd0;

  // Origin words, one entry per loaded word
  gbf_tbl_ram #(
      .DATA_W(ORIGIN_W),
      .DEPTH (ORIGIN_WORDS)
  ) u_origin (
      .clk     (clk),
      .rst_n   (rst_n),
      .ld_en   (txd_org_ld),
      .ld_addr (tbl_ld_addr[7:0]),
      .ld_data (tbl_ld_data[ORIGIN_W-1:0]),
      .rd_en   (org_rd_en),
      .rd_addr (org_rd_addr),
      .rd_valid(org_rd_valid),
      .rd_data (org_rd_data),
      .rd_sbe  (txd_org_sbe),
      .rd_dbe  (txd_org_dbe),
      .wb_done (txd_org_wb)
  );

  // Azimuth sines and cosines
  gbf_tbl_ram #(
      .DATA_W(LINE_W),
      .DEPTH (LINE_WORDS)
  ) u_az (
      .clk     (clk),
      .rst_n   (rst_n),
      .ld_en   (txd_az_ld),
      .ld_addr (tbl_ld_addr[5:0]),
      .ld_data (tbl_ld_data),
      .rd_en   (line_rd_en),
      .rd_addr (az_rd_addr),
      .rd_valid(txd_az_valid),
      .rd_data (az_rd_data),
      .rd_sbe  (txd_az_sbe),
      .rd_dbe  (txd_az_dbe),
      .wb_done (txd_az_wb)
  );

  // Elevation sines and cosines
  gbf_tbl_ram #(
      .DATA_W(LINE_W),
      .DEPTH (LINE_WORDS)
  ) u_el (
      .clk     (clk),
      .rst_n   (rst_n),
      .ld_en   (txd_el_ld),
      .ld_addr (tbl_ld_addr[5:0]),
      .ld_data (tbl_ld_data),
      .rd_en   (line_rd_en),
      .rd_addr (el_rd_addr),
      .rd_valid(txd_el_valid),
      .rd_data (el_rd_data),
      .rd_sbe  (txd_el_sbe),
      .rd_dbe  (txd_el_dbe),
      .wb_done (txd_el_wb)
  );

  assign line_rd_valid = txd_az_valid;

  // Follow each read address to its result
  always @(posedge clk) begin
    txd_org_addr_s1 <= org_rd_addr;
    txd_org_addr_s2 <= txd_org_addr_s1;
    txd_az_addr_s1  <= az_rd_addr;
    txd_az_addr_s2  <= txd_az_addr_s1;
    txd_el_addr_s1  <= el_rd_addr;
    txd_el_addr_s2  <= txd_el_addr_s1;
  end

  // Report errors, the origin table first
  // The flags of the wrapper hold between reads, so only a result clock counts.
  assign txd_org_err = org_rd_valid && (txd_org_sbe || txd_org_dbe);
  assign txd_az_err  = txd_az_valid && (txd_az_sbe || txd_az_dbe);
  assign txd_el_err  = txd_el_valid && (txd_el_sbe || txd_el_dbe);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_sbe      <= 16'd0;
      tbl_dbe      <= 16'd0;
      tbl_err_addr <= 16'd0;
    end else begin
      tbl_sbe <= 16'd0;
      tbl_dbe <= 16'd0;
      tbl_sbe[GBF_TBL_ORIGIN] <= org_rd_valid && txd_org_sbe;
      tbl_dbe[GBF_TBL_ORIGIN] <= org_rd_valid && txd_org_dbe;
      tbl_sbe[GBF_TBL_AZ] <= txd_az_valid && txd_az_sbe;
      tbl_dbe[GBF_TBL_AZ] <= txd_az_valid && txd_az_dbe;
      tbl_sbe[GBF_TBL_EL] <= txd_el_valid && txd_el_sbe;
      tbl_dbe[GBF_TBL_EL] <= txd_el_valid && txd_el_dbe;
      if (txd_org_err) tbl_err_addr <= {8'd0, txd_org_addr_s2};
      else if (txd_az_err) tbl_err_addr <= {10'd0, txd_az_addr_s2};
      else if (txd_el_err) tbl_err_addr <= {10'd0, txd_el_addr_s2};
      else tbl_err_addr <= 16'd0;
    end
  end

endmodule
