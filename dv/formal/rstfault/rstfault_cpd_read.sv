// R beat count reads of gbf_cmp_cpd
`include "gbf_build.vh"

module rstfault_cpd_read (
    input wire clk,
    input wire rst_n,
    input wire [`GBF_OP_W-1:0] cfg_op,
    input wire [`GBF_PASS_W-1:0] cfg_passes,
    input wire [`GBF_LINES_W-1:0] cfg_lines,
    input wire [`GBF_NAPPES_W-1:0] cfg_nappes,
    input wire cpd_select,
    input wire cpd_enable,
    input wire [`GBF_CMP_BLOCK_W-1:0] cpd_vol_block,
    input wire cpd_vol_clear,
    input wire seq_evt_start,
    input wire seq_evt_abort,
    input wire [`GBF_EVT_ID_W-1:0] seq_evt_id,
    input wire [`GBF_GROUP_W-1:0] seq_evt_brick,
    input wire [`GBF_PASS_W-1:0] seq_evt_pass,
    input wire [`GBF_MAX_EVENTS-1:0] cmp_in_aborted,
    input wire cmp_in_head_valid,
    input wire [`GBF_VOX_W-1:0] cmp_in_head_data,
    input wire [`GBF_EVT_ID_W-1:0] cmp_in_head_id,
    input wire cmp_in_head_last,
    input wire [`GBF_PASS_W-1:0] cmp_in_head_pass,
    input wire [`GBF_CMP_BYTE_W-1:0] cmp_in_head_byte,
    input wire [`GBF_GROUP_W-1:0] cmp_in_head_group,
    input wire [`GBF_NAPPE_W-1:0] cmp_in_head_nappe,
    input wire [`GBF_LINE_W-1:0] cmp_in_head_line,
    input wire cpd_rec_ready,
    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire m_axi_bvalid,
    input wire [`GBF_AXI_ID_W-1:0] m_axi_bid,
    input wire [`GBF_AXI_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_arready,
    input wire m_axi_rvalid,
    input wire [`GBF_AXI_ID_W-1:0] m_axi_rid,
    input wire [`GBF_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [`GBF_AXI_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast
);

  wire cpd_in_pop;
  wire cpd_idle;
  wire cpd_err;
  wire cpd_err_pulse;
  wire cpd_rec_valid;
  wire [`GBF_REC_W-1:0] cpd_rec_data;
  wire cpd_awvalid;
  wire [`GBF_AXI_ID_W-1:0] cpd_awid;
  wire [`GBF_AXI_ADDR_W-1:0] cpd_awaddr;
  wire cpd_wvalid;
  wire [`GBF_AXI_DATA_W-1:0] cpd_wdata;
  wire cpd_wlast;
  wire m_axi_arvalid;
  wire [`GBF_AXI_ID_W-1:0] m_axi_arid;
  wire [`GBF_AXI_ADDR_W-1:0] m_axi_araddr;
  wire m_axi_rready;
  wire cpd_fin_valid;
  wire [`GBF_GROUP_W-1:0] cpd_fin_group;
  wire [`GBF_NAPPE_W-1:0] cpd_fin_nappe;
  wire [`GBF_LINE_W-1:0] cpd_fin_line;
  wire [`GBF_VOX_W-1:0] cpd_fin_voxel;

  // Unit as built
  gbf_cmp_cpd good (.*);

  // Start in reset, then reset at will
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Mark the entries opened since the last reset
  localparam integer ENTRIES = 1 << `GBF_CMP_ENTRY_W;

  reg [ENTRIES-1:0] opened;
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened <= {ENTRIES{1'b0}};
    end else if (good.cpd_iss_open) begin
      opened[good.cpd_free_low] <= 1'b1;
      if (good.cpd_iss_pair) opened[good.cpd_free_high] <= 1'b1;
    end
  end

  // Check that every R beat fills an opened entry, and that every read in
  // flight belongs to one
  always @(*) begin
    if (good.cpd_r_fire) assert (opened[good.cpd_r_entry]);
    if (good.cpd_ar_valid) assert (opened[good.cpd_ar_entry]);
    assert (good.u_read_queue.wr_ptr ==
            good.u_read_queue.rd_ptr + good.u_read_queue.level[`GBF_CMP_ENTRY_W-1:0]);
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin
      if (((slot[`GBF_CMP_ENTRY_W-1:0] - good.u_read_queue.rd_ptr) & (ENTRIES - 1)) <
          good.u_read_queue.level) begin
        assert (opened[good.u_read_queue.mem[slot]]);
      end
    end
  end

endmodule
