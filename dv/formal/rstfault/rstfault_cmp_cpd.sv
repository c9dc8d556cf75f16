// Reset fault miter of gbf_cmp_cpd
`include "gbf_build.vh"

module rstfault_cmp_cpd (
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

  wire good_cpd_in_pop;
  wire fault_cpd_in_pop;
  wire good_cpd_idle;
  wire fault_cpd_idle;
  wire good_cpd_err;
  wire fault_cpd_err;
  wire good_cpd_err_pulse;
  wire fault_cpd_err_pulse;
  wire good_cpd_rec_valid;
  wire fault_cpd_rec_valid;
  wire [`GBF_REC_W-1:0] good_cpd_rec_data;
  wire [`GBF_REC_W-1:0] fault_cpd_rec_data;
  wire good_cpd_awvalid;
  wire fault_cpd_awvalid;
  wire [`GBF_AXI_ID_W-1:0] good_cpd_awid;
  wire [`GBF_AXI_ID_W-1:0] fault_cpd_awid;
  wire [`GBF_AXI_ADDR_W-1:0] good_cpd_awaddr;
  wire [`GBF_AXI_ADDR_W-1:0] fault_cpd_awaddr;
  wire good_cpd_wvalid;
  wire fault_cpd_wvalid;
  wire [`GBF_AXI_DATA_W-1:0] good_cpd_wdata;
  wire [`GBF_AXI_DATA_W-1:0] fault_cpd_wdata;
  wire good_cpd_wlast;
  wire fault_cpd_wlast;
  wire good_m_axi_arvalid;
  wire fault_m_axi_arvalid;
  wire [`GBF_AXI_ID_W-1:0] good_m_axi_arid;
  wire [`GBF_AXI_ID_W-1:0] fault_m_axi_arid;
  wire [`GBF_AXI_ADDR_W-1:0] good_m_axi_araddr;
  wire [`GBF_AXI_ADDR_W-1:0] fault_m_axi_araddr;
  wire good_m_axi_rready;
  wire fault_m_axi_rready;
  wire good_cpd_fin_valid;
  wire fault_cpd_fin_valid;
  wire [`GBF_GROUP_W-1:0] good_cpd_fin_group;
  wire [`GBF_GROUP_W-1:0] fault_cpd_fin_group;
  wire [`GBF_NAPPE_W-1:0] good_cpd_fin_nappe;
  wire [`GBF_NAPPE_W-1:0] fault_cpd_fin_nappe;
  wire [`GBF_LINE_W-1:0] good_cpd_fin_line;
  wire [`GBF_LINE_W-1:0] fault_cpd_fin_line;
  wire [`GBF_VOX_W-1:0] good_cpd_fin_voxel;
  wire [`GBF_VOX_W-1:0] fault_cpd_fin_voxel;

  // Unit as built
  gbf_cmp_cpd good (
      .*,
      .cpd_in_pop(good_cpd_in_pop),
      .cpd_idle(good_cpd_idle),
      .cpd_err(good_cpd_err),
      .cpd_err_pulse(good_cpd_err_pulse),
      .cpd_rec_valid(good_cpd_rec_valid),
      .cpd_rec_data(good_cpd_rec_data),
      .cpd_awvalid(good_cpd_awvalid),
      .cpd_awid(good_cpd_awid),
      .cpd_awaddr(good_cpd_awaddr),
      .cpd_wvalid(good_cpd_wvalid),
      .cpd_wdata(good_cpd_wdata),
      .cpd_wlast(good_cpd_wlast),
      .m_axi_arvalid(good_m_axi_arvalid),
      .m_axi_arid(good_m_axi_arid),
      .m_axi_araddr(good_m_axi_araddr),
      .m_axi_rready(good_m_axi_rready),
      .cpd_fin_valid(good_cpd_fin_valid),
      .cpd_fin_group(good_cpd_fin_group),
      .cpd_fin_nappe(good_cpd_fin_nappe),
      .cpd_fin_line(good_cpd_fin_line),
      .cpd_fin_voxel(good_cpd_fin_voxel)
  );

  // Planted copy
  gbf_cmp_cpd_fault fault (
      .*,
      .cpd_in_pop(fault_cpd_in_pop),
      .cpd_idle(fault_cpd_idle),
      .cpd_err(fault_cpd_err),
      .cpd_err_pulse(fault_cpd_err_pulse),
      .cpd_rec_valid(fault_cpd_rec_valid),
      .cpd_rec_data(fault_cpd_rec_data),
      .cpd_awvalid(fault_cpd_awvalid),
      .cpd_awid(fault_cpd_awid),
      .cpd_awaddr(fault_cpd_awaddr),
      .cpd_wvalid(fault_cpd_wvalid),
      .cpd_wdata(fault_cpd_wdata),
      .cpd_wlast(fault_cpd_wlast),
      .m_axi_arvalid(fault_m_axi_arvalid),
      .m_axi_arid(fault_m_axi_arid),
      .m_axi_araddr(fault_m_axi_araddr),
      .m_axi_rready(fault_m_axi_rready),
      .cpd_fin_valid(fault_cpd_fin_valid),
      .cpd_fin_group(fault_cpd_fin_group),
      .cpd_fin_nappe(fault_cpd_fin_nappe),
      .cpd_fin_line(fault_cpd_fin_line),
      .cpd_fin_voxel(fault_cpd_fin_voxel)
  );

  // Start in reset, then reset at will
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Compare the ports
  always @(*) begin
    assert (good_cpd_in_pop == fault_cpd_in_pop);
    assert (good_cpd_idle == fault_cpd_idle);
    assert (good_cpd_err == fault_cpd_err);
    assert (good_cpd_err_pulse == fault_cpd_err_pulse);
    assert (good_cpd_rec_valid == fault_cpd_rec_valid);
    assert (good_cpd_rec_data == fault_cpd_rec_data);
    assert (good_cpd_awvalid == fault_cpd_awvalid);
    assert (good_cpd_awid == fault_cpd_awid);
    assert (good_cpd_awaddr == fault_cpd_awaddr);
    assert (good_cpd_wvalid == fault_cpd_wvalid);
    assert (good_cpd_wdata == fault_cpd_wdata);
    assert (good_cpd_wlast == fault_cpd_wlast);
    assert (good_m_axi_arvalid == fault_m_axi_arvalid);
    assert (good_m_axi_arid == fault_m_axi_arid);
    assert (good_m_axi_araddr == fault_m_axi_araddr);
    assert (good_m_axi_rready == fault_m_axi_rready);
    assert (good_cpd_fin_valid == fault_cpd_fin_valid);
    assert (good_cpd_fin_group == fault_cpd_fin_group);
    assert (good_cpd_fin_nappe == fault_cpd_fin_nappe);
    assert (good_cpd_fin_line == fault_cpd_fin_line);
    assert (good_cpd_fin_voxel == fault_cpd_fin_voxel);
  end

  // Mark the entries opened since the last reset
  localparam integer ENTRIES = 1 << `GBF_CMP_ENTRY_W;

  reg [ENTRIES-1:0] opened;
  integer entry;
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened <= {ENTRIES{1'b0}};
    end else if (good.cpd_iss_open) begin
      opened[good.cpd_free_low] <= 1'b1;
      if (good.cpd_iss_pair) opened[good.cpd_free_high] <= 1'b1;
    end
  end

  // Compare the planted counts of opened entries, and check that every read
  // in flight belongs to one
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (opened[entry]) assert (good.cpd_tbl_rbeat[entry] == fault.cpd_tbl_rbeat[entry]);
    end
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

`ifndef RSTFAULT_LIST
  `include "rstfault_state.vh"
`endif

endmodule
