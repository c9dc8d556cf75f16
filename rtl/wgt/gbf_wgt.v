// Apodization and time-gain weighting
`include "gbf_build.vh"

module gbf_wgt (
    input  wire                                                clk,
    input  wire                                                rst_n,
    input  wire                                                tbl_ld_en,
    input  wire [                          `GBF_TBL_SEL_W-1:0] tbl_ld_sel,
    input  wire [                         `GBF_TBL_ADDR_W-1:0] tbl_ld_addr,
    input  wire [                         `GBF_TBL_DATA_W-1:0] tbl_ld_data,
    input  wire [                              `GBF_PORTS-1:0] lnk_wr_valid,
    input  wire [                              `GBF_PORTS-1:0] lnk_wr_first,
    input  wire [                   `GBF_PORTS*`GBF_IDX_W-1:0] lnk_wr_index,
    input  wire [            `GBF_PORTS*`GBF_WORD_GROUP_W-1:0] lnk_wr_group,
    input  wire [                   `GBF_PORTS*`GBF_LNK_W-1:0] lnk_wr_data,
    output wire [                              `GBF_PORTS-1:0] wgt_wr_valid,
    output wire [                              `GBF_PORTS-1:0] wgt_wr_first,
    output wire [                   `GBF_PORTS*`GBF_IDX_W-1:0] wgt_wr_index,
    output wire [            `GBF_PORTS*`GBF_WORD_GROUP_W-1:0] wgt_wr_group,
    output wire [`GBF_PORTS*`GBF_SMP_PER_WORD*`GBF_WSMP_W-1:0] wgt_wr_data,
    output wire [                          `GBF_TBL_ERR_W-1:0] wgt_tbl_sbe,
    output reg  [                        `GBF_SBE_COUNT_W-1:0] wgt_tbl_sbe_count,
    output wire [                          `GBF_TBL_ERR_W-1:0] wgt_tbl_dbe,
    output wire [                          `GBF_TBL_ERR_W-1:0] wgt_tbl_err_addr
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer P = GBF_PORTS;
  localparam integer ADDR_W = GBF_TBL_ADDR_W;
  localparam integer DATA_W = `GBF_TBL_DATA_W;
  localparam integer CH_W = `GBF_PORT_CH_W;
  localparam integer TGC_ADDR_W = `GBF_TGC_ADDR_W;
  localparam integer APOD_SBE_W = `GBF_APOD_SBE_W;
  localparam integer GROUP_W = `GBF_WORD_GROUP_W;
  localparam integer OUT_W = GBF_SMP_PER_WORD * GBF_WSMP_W;
  localparam integer ERR_W = `GBF_TBL_ERR_W;
  localparam integer ERR_PORT_W = ERR_W - CH_W;
  localparam integer SBE_COUNT_W = `GBF_SBE_COUNT_W;
  localparam [ADDR_W-1:0] ADDR_ONE = 1;
  localparam [ADDR_W-1:0] APOD_WORDS = GBF_N_CH[ADDR_W-1:0];
  localparam [ADDR_W-1:0] TGC_WORDS = ADDR_ONE << TGC_ADDR_W;

  // Registered load port
  reg                      wgt_ld_apod;
  reg                      wgt_ld_tgc;
  reg [GBF_TBL_ADDR_W-1:0] wgt_ld_addr;
  reg [     GBF_TGC_W-1:0] wgt_ld_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_ld_apod <= 1'b0;
      wgt_ld_tgc  <= 1'b0;
    end else begin
      wgt_ld_apod <= tbl_ld_en && (tbl_ld_sel == GBF_TBL_APOD) && (tbl_ld_addr < APOD_WORDS);
      wgt_ld_tgc  <= tbl_ld_en && (tbl_ld_sel == GBF_TBL_TGC) && (tbl_ld_addr < TGC_WORDS);
    end
  end

  always @(posedge clk) begin
    wgt_ld_addr <= tbl_ld_addr;
    wgt_ld_data <= tbl_ld_data[GBF_TGC_W-1:0];
  end

  // Only the low half of a table word carries a weight.
  /* verilator lint_off UNUSEDSIGNAL */
  wire wgt_ld_unused = &{1'b0, tbl_ld_data[DATA_W-1:GBF_TGC_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-port errors
  wire [P-1:0] wgt_apod_sbe;
  wire [P*APOD_SBE_W-1:0] wgt_apod_sbe_count;
  wire [P-1:0] wgt_apod_dbe;
  wire [P*CH_W-1:0] wgt_apod_addr;
  wire [P-1:0] wgt_tgc_sbe;
  wire [P-1:0] wgt_tgc_dbe;
  wire [P*TGC_ADDR_W-1:0] wgt_tgc_addr;

  // Port datapaths
  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port
      gbf_wgt_port u_port (
          .clk           (clk),
          .rst_n         (rst_n),
          .ld_apod_en    (wgt_ld_apod && (wgt_ld_addr[ADDR_W-1:CH_W] == p)),
          .ld_apod_addr  (wgt_ld_addr[CH_W-1:0]),
          .ld_tgc_en     (wgt_ld_tgc),
          .ld_tgc_addr   (wgt_ld_addr[TGC_ADDR_W-1:0]),
          .ld_data       (wgt_ld_data),
          .in_valid      (lnk_wr_valid[p]),
          .in_first      (lnk_wr_first[p]),
          .in_index      (lnk_wr_index[p*GBF_IDX_W+:GBF_IDX_W]),
          .in_group      (lnk_wr_group[p*GROUP_W+:GROUP_W]),
          .in_data       (lnk_wr_data[p*GBF_LNK_W+:GBF_LNK_W]),
          .out_valid     (wgt_wr_valid[p]),
          .out_first     (wgt_wr_first[p]),
          .out_index     (wgt_wr_index[p*GBF_IDX_W+:GBF_IDX_W]),
          .out_group     (wgt_wr_group[p*GROUP_W+:GROUP_W]),
          .out_data      (wgt_wr_data[p*OUT_W+:OUT_W]),
          .apod_sbe      (wgt_apod_sbe[p]),
          .apod_sbe_count(wgt_apod_sbe_count[p*APOD_SBE_W+:APOD_SBE_W]),
          .apod_dbe      (wgt_apod_dbe[p]),
          .apod_err_addr (wgt_apod_addr[p*CH_W+:CH_W]),
          .tgc_sbe       (wgt_tgc_sbe[p]),
          .tgc_dbe       (wgt_tgc_dbe[p]),
          .tgc_err_addr  (wgt_tgc_addr[p*TGC_ADDR_W+:TGC_ADDR_W])
      );
    end
  endgenerate

  // Pick one failing word per clock, double-bit errors and the lowest port first
  reg [ERR_W-1:0] wgt_apod_sel;
  reg [ERR_W-1:0] wgt_tgc_sel;
  integer    q;

  always @(*) begin
    wgt_apod_sel = {ERR_W{1'b0}};
    wgt_tgc_sel  = {ERR_W{1'b0}};
    for (q = P - 1; q >= 0; q = q - 1) begin
      if (wgt_apod_sbe[q] && !(|wgt_apod_dbe))
        wgt_apod_sel = {q[ERR_PORT_W-1:0], wgt_apod_addr[q*CH_W+:CH_W]};
      if (wgt_tgc_sbe[q] && !(|wgt_tgc_dbe))
        wgt_tgc_sel = {{(ERR_W - TGC_ADDR_W) {1'b0}}, wgt_tgc_addr[q*TGC_ADDR_W+:TGC_ADDR_W]};
    end
    for (q = P - 1; q >= 0; q = q - 1) begin
      if (wgt_apod_dbe[q]) wgt_apod_sel = {q[ERR_PORT_W-1:0], wgt_apod_addr[q*CH_W+:CH_W]};
      if (wgt_tgc_dbe[q])
        wgt_tgc_sel = {{(ERR_W - TGC_ADDR_W) {1'b0}}, wgt_tgc_addr[q*TGC_ADDR_W+:TGC_ADDR_W]};
    end
  end

  // Drive the error buses, zero when idle
  reg [ERR_W-1:0] wgt_sbe_r;
  reg [ERR_W-1:0] wgt_dbe_r;
  reg [ERR_W-1:0] wgt_addr_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_sbe_r  <= {ERR_W{1'b0}};
      wgt_dbe_r  <= {ERR_W{1'b0}};
      wgt_addr_r <= {ERR_W{1'b0}};
    end else begin
      wgt_sbe_r <= {ERR_W{1'b0}};
      wgt_dbe_r <= {ERR_W{1'b0}};
      wgt_sbe_r[GBF_TBL_APOD] <= |wgt_apod_sbe;
      wgt_sbe_r[GBF_TBL_TGC] <= |wgt_tgc_sbe;
      wgt_dbe_r[GBF_TBL_APOD] <= |wgt_apod_dbe;
      wgt_dbe_r[GBF_TBL_TGC] <= |wgt_tgc_dbe;
      if (|wgt_apod_dbe) begin
        wgt_addr_r <= wgt_apod_sel;
      end else if (|wgt_tgc_dbe) begin
        wgt_addr_r <= wgt_tgc_sel;
      end else if (|wgt_apod_sbe) begin
        wgt_addr_r <= wgt_apod_sel;
      end else if (|wgt_tgc_sbe) begin
        wgt_addr_r <= wgt_tgc_sel;
      end else begin
        wgt_addr_r <= {ERR_W{1'b0}};
      end
    end
  end

  assign wgt_tbl_sbe = wgt_sbe_r;

  // Count every corrected copy, because several ports and lanes can correct
  // words in one clock
  reg [SBE_COUNT_W-1:0] wgt_sbe_sum;
  integer r;

  always @(*) begin
    wgt_sbe_sum = {SBE_COUNT_W{1'b0}};
    for (r = 0; r < P; r = r + 1) begin
      wgt_sbe_sum = wgt_sbe_sum +
          {{(SBE_COUNT_W - APOD_SBE_W) {1'b0}}, wgt_apod_sbe_count[r*APOD_SBE_W+:APOD_SBE_W]} +
          {{(SBE_COUNT_W - 1) {1'b0}}, wgt_tgc_sbe[r]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wgt_tbl_sbe_count <= {SBE_COUNT_W{1'b0}};
    else wgt_tbl_sbe_count <= wgt_sbe_sum;
  end
  assign wgt_tbl_dbe = wgt_dbe_r;
  assign wgt_tbl_err_addr = wgt_addr_r;

endmodule
