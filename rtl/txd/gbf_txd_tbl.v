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

  localparam integer ORIGIN_ADDR_W = `GBF_ORIGIN_ADDR_W;
  localparam integer ORIGIN_WORDS = 1 << ORIGIN_ADDR_W;
  localparam integer ORIGIN_W = `GBF_ORIGIN_WORD_W;
  localparam integer LINE_W = `GBF_ANGLE_WORD_W;
  localparam integer LINE_WORDS = 1 << GBF_ANGLE_W;
  localparam integer ERR_W = `GBF_TBL_ERR_W;

  wire                     txd_org_ld;
  wire                     txd_az_ld;
  wire                     txd_el_ld;
  wire                     txd_az_valid;
  wire                     txd_el_valid;
  wire                     txd_org_sbe;
  wire                     txd_org_dbe;
  wire                     txd_az_sbe;
  wire                     txd_az_dbe;
  wire                     txd_el_sbe;
  wire                     txd_el_dbe;
  reg  [ORIGIN_ADDR_W-1:0] txd_org_addr_s1;
  reg  [ORIGIN_ADDR_W-1:0] txd_org_addr_s2;
  reg  [  GBF_ANGLE_W-1:0] txd_az_addr_s1;
  reg  [  GBF_ANGLE_W-1:0] txd_az_addr_s2;
  reg  [  GBF_ANGLE_W-1:0] txd_el_addr_s1;
  reg  [  GBF_ANGLE_W-1:0] txd_el_addr_s2;
  wire                     txd_org_err;
  wire                     txd_az_err;
  wire                     txd_el_err;

  // The wrappers write back corrected words on their own, so the pulse is
  // not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     txd_org_wb;
  wire                     txd_az_wb;
  wire                     txd_el_wb;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the load port
  assign txd_org_ld = tbl_ld_en && tbl_ld_sel == GBF_TBL_ORIGIN &&
      tbl_ld_addr[GBF_TBL_ADDR_W-1:ORIGIN_ADDR_W] == {(GBF_TBL_ADDR_W - ORIGIN_ADDR_W) {1'b0}};
  assign txd_az_ld = tbl_ld_en && tbl_ld_sel == GBF_TBL_AZ &&
      tbl_ld_addr[GBF_TBL_ADDR_W-1:GBF_ANGLE_W] == {(GBF_TBL_ADDR_W - GBF_ANGLE_W) {1'b0}};
  assign txd_el_ld = tbl_ld_en && tbl_ld_sel == GBF_TBL_EL &&
      tbl_ld_addr[GBF_TBL_ADDR_W-1:GBF_ANGLE_W] == {(GBF_TBL_ADDR_W - GBF_ANGLE_W) {1'b0}};

  // Origin words, one entry per loaded word
  gbf_tbl_ram #(
      .DATA_W(ORIGIN_W),
      .DEPTH (ORIGIN_WORDS)
  ) u_origin (
      .clk     (clk),
      .rst_n   (rst_n),
      .ld_en   (txd_org_ld),
      .ld_addr (tbl_ld_addr[ORIGIN_ADDR_W-1:0]),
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
      .ld_addr (tbl_ld_addr[GBF_ANGLE_W-1:0]),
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
      .ld_addr (tbl_ld_addr[GBF_ANGLE_W-1:0]),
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
      tbl_sbe      <= {ERR_W{1'b0}};
      tbl_dbe      <= {ERR_W{1'b0}};
      tbl_err_addr <= {ERR_W{1'b0}};
    end else begin
      tbl_sbe <= {ERR_W{1'b0}};
      tbl_dbe <= {ERR_W{1'b0}};
      tbl_sbe[GBF_TBL_ORIGIN] <= org_rd_valid && txd_org_sbe;
      tbl_dbe[GBF_TBL_ORIGIN] <= org_rd_valid && txd_org_dbe;
      tbl_sbe[GBF_TBL_AZ] <= txd_az_valid && txd_az_sbe;
      tbl_dbe[GBF_TBL_AZ] <= txd_az_valid && txd_az_dbe;
      tbl_sbe[GBF_TBL_EL] <= txd_el_valid && txd_el_sbe;
      tbl_dbe[GBF_TBL_EL] <= txd_el_valid && txd_el_dbe;
      if (txd_org_err) tbl_err_addr <= {{(ERR_W - ORIGIN_ADDR_W) {1'b0}}, txd_org_addr_s2};
      else if (txd_az_err) tbl_err_addr <= {{(ERR_W - GBF_ANGLE_W) {1'b0}}, txd_az_addr_s2};
      else if (txd_el_err) tbl_err_addr <= {{(ERR_W - GBF_ANGLE_W) {1'b0}}, txd_el_addr_s2};
      else tbl_err_addr <= {ERR_W{1'b0}};
    end
  end

endmodule
