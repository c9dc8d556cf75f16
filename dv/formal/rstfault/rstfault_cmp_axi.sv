// Reset fault miter of gbf_cmp_axi
`include "gbf_build.vh"

module rstfault_cmp_axi (
    input wire                           clk,
    input wire                           rst_n,
    input wire [   `GBF_CMP_BLOCK_W-1:0] cmp_vol_block,
    input wire                           cmp_vol_clear,
    input wire                           cmp_slot_close,
    input wire                           cmp_slot_header,
    input wire [  `GBF_CMP_OFFSET_W-1:0] cmp_slot_block,
    input wire [      `GBF_EVT_ID_W-1:0] cmp_slot_id,
    input wire [     `GBF_CMP_BEATS-1:0] cmp_slot_mask,
    input wire                           cmp_buf_wr_en,
    input wire [`GBF_CMP_BUF_ADDR_W-1:0] cmp_buf_wr_addr,
    input wire [    `GBF_AXI_DATA_W-1:0] cmp_buf_wr_data,
    input wire                           cmp_err_ext,
    input wire                           cmp_rec_ready,
    input wire                           m_axi_awready,
    input wire                           m_axi_wready,
    input wire                           m_axi_bvalid,
    input wire [      `GBF_AXI_ID_W-1:0] m_axi_bid,
    input wire [    `GBF_AXI_RESP_W-1:0] m_axi_bresp
);

  localparam integer OUT_W = 1 + `GBF_CMP_SLOT_W + 4 + 1 + `GBF_REC_W + 1 + `GBF_AXI_ID_W +
      `GBF_AXI_ADDR_W + 1 + `GBF_AXI_DATA_W + 1;

  wire [OUT_W-1:0] good_out;
  wire [OUT_W-1:0] fault_out;
  wire             good_wlast;
  wire             fault_wlast;

  // Unit as built
  gbf_cmp_axi good (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmp_vol_block  (cmp_vol_block),
      .cmp_vol_clear  (cmp_vol_clear),
      .cmp_slot_free  (good_out[0]),
      .cmp_slot_fill  (good_out[1+:`GBF_CMP_SLOT_W]),
      .cmp_slot_close (cmp_slot_close),
      .cmp_slot_header(cmp_slot_header),
      .cmp_slot_block (cmp_slot_block),
      .cmp_slot_id    (cmp_slot_id),
      .cmp_slot_mask  (cmp_slot_mask),
      .cmp_buf_wr_en  (cmp_buf_wr_en),
      .cmp_buf_wr_addr(cmp_buf_wr_addr),
      .cmp_buf_wr_data(cmp_buf_wr_data),
      .cmp_err_ext    (cmp_err_ext),
      .cmp_err        (good_out[`GBF_CMP_SLOT_W+1]),
      .cmp_err_pulse  (good_out[`GBF_CMP_SLOT_W+2]),
      .cmp_axi_idle   (good_out[`GBF_CMP_SLOT_W+3]),
      .cmp_hdr_done   (good_out[`GBF_CMP_SLOT_W+4]),
      .cmp_rec_valid  (good_out[`GBF_CMP_SLOT_W+5]),
      .cmp_rec_ready  (cmp_rec_ready),
      .cmp_rec_data   (good_out[`GBF_CMP_SLOT_W+6+:`GBF_REC_W]),
      .m_axi_awvalid  (good_out[`GBF_CMP_SLOT_W+6+`GBF_REC_W]),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (good_out[`GBF_CMP_SLOT_W+7+`GBF_REC_W+:`GBF_AXI_ID_W]),
      .m_axi_awaddr   (good_out[`GBF_CMP_SLOT_W+7+`GBF_REC_W+`GBF_AXI_ID_W+:`GBF_AXI_ADDR_W]),
      .m_axi_wvalid   (good_out[OUT_W-2-`GBF_AXI_DATA_W]),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (good_out[OUT_W-1-`GBF_AXI_DATA_W+:`GBF_AXI_DATA_W]),
      .m_axi_wlast    (good_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (good_out[OUT_W-1]),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp)
  );

  // Planted copy
  gbf_cmp_axi_fault fault (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmp_vol_block  (cmp_vol_block),
      .cmp_vol_clear  (cmp_vol_clear),
      .cmp_slot_free  (fault_out[0]),
      .cmp_slot_fill  (fault_out[1+:`GBF_CMP_SLOT_W]),
      .cmp_slot_close (cmp_slot_close),
      .cmp_slot_header(cmp_slot_header),
      .cmp_slot_block (cmp_slot_block),
      .cmp_slot_id    (cmp_slot_id),
      .cmp_slot_mask  (cmp_slot_mask),
      .cmp_buf_wr_en  (cmp_buf_wr_en),
      .cmp_buf_wr_addr(cmp_buf_wr_addr),
      .cmp_buf_wr_data(cmp_buf_wr_data),
      .cmp_err_ext    (cmp_err_ext),
      .cmp_err        (fault_out[`GBF_CMP_SLOT_W+1]),
      .cmp_err_pulse  (fault_out[`GBF_CMP_SLOT_W+2]),
      .cmp_axi_idle   (fault_out[`GBF_CMP_SLOT_W+3]),
      .cmp_hdr_done   (fault_out[`GBF_CMP_SLOT_W+4]),
      .cmp_rec_valid  (fault_out[`GBF_CMP_SLOT_W+5]),
      .cmp_rec_ready  (cmp_rec_ready),
      .cmp_rec_data   (fault_out[`GBF_CMP_SLOT_W+6+:`GBF_REC_W]),
      .m_axi_awvalid  (fault_out[`GBF_CMP_SLOT_W+6+`GBF_REC_W]),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (fault_out[`GBF_CMP_SLOT_W+7+`GBF_REC_W+:`GBF_AXI_ID_W]),
      .m_axi_awaddr   (fault_out[`GBF_CMP_SLOT_W+7+`GBF_REC_W+`GBF_AXI_ID_W+:`GBF_AXI_ADDR_W]),
      .m_axi_wvalid   (fault_out[OUT_W-2-`GBF_AXI_DATA_W]),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (fault_out[OUT_W-1-`GBF_AXI_DATA_W+:`GBF_AXI_DATA_W]),
      .m_axi_wlast    (fault_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (fault_out[OUT_W-1]),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp)
  );

  // Start in reset, then reset at will
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Compare the ports. gbf_cmp passes WLAST of this unit to its port only
  // while WVALID is high.
  wire good_wvalid = good_out[OUT_W-2-`GBF_AXI_DATA_W];

  always @(*) begin
    assert (good_out == fault_out);
    if (good_wvalid) assert (good_wlast == fault_wlast);
  end

  // Compare the planted register while W is valid
  always @(*) begin
    if (good.cmp_w_valid) assert (good.cmp_w_beat == fault.cmp_w_beat);
  end

`ifndef RSTFAULT_LIST
  `include "rstfault_state.vh"
`endif

`ifdef RSTFAULT_WLAST
  // WLAST of the unit itself, whatever WVALID
  always @(*) assert (good_wlast == fault_wlast);
`endif

endmodule
