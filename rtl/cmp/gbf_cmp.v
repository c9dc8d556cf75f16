// STUB of gbf_cmp: port list only, replaced by the unit design
`include "gbf_build.vh"

module gbf_cmp (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [1:0]                        cfg_mode,
    input  wire [1:0]                        cfg_op,
    input  wire [4:0]                        cfg_passes,
    input  wire [8:0]                        cfg_events,
    input  wire [7:0]                        cfg_lines,
    input  wire [9:0]                        cfg_nappes,
    input  wire [31:0]                       cfg_vol_base,
    input  wire [31:0]                       cfg_vol_stride,
    input  wire [2:0]                        cfg_vol_ring,
    input  wire                              seq_vol_start,
    input  wire [15:0]                       seq_vol_number,
    input  wire                              seq_vol_end,
    input  wire                              seq_vol_aborted,
    input  wire [255:0]                      seq_group_valid,
    input  wire                              seq_evt_start,
    input  wire                              seq_evt_abort,
    input  wire [7:0]                        seq_evt_id,
    input  wire [7:0]                        seq_evt_brick,
    input  wire [4:0]                        seq_evt_pass,
    input  wire                              env_vox_valid,
    input  wire [7:0]                        env_vox_data,
    input  wire [8:0]                        env_vox_nappe,
    input  wire [6:0]                        env_vox_line,
    input  wire [7:0]                        env_vox_evt_id,
    input  wire                              env_vox_last,
    output wire [11-1:0]                     cmp_room,
    output wire                              cmp_axi_err,
    output wire                              cmp_vol_done,
    output wire                              cmp_rec_valid,
    input  wire                              cmp_rec_ready,
    output wire [44-1:0]                     cmp_rec_data,
    output wire                              m_axi_awvalid,
    input  wire                              m_axi_awready,
    output wire [3:0]                        m_axi_awid,
    output wire [31:0]                       m_axi_awaddr,
    output wire [7:0]                        m_axi_awlen,
    output wire [2:0]                        m_axi_awsize,
    output wire [1:0]                        m_axi_awburst,
    output wire [3:0]                        m_axi_awcache,
    output wire [2:0]                        m_axi_awprot,
    output wire                              m_axi_wvalid,
    input  wire                              m_axi_wready,
    output wire [127:0]                      m_axi_wdata,
    output wire [15:0]                       m_axi_wstrb,
    output wire                              m_axi_wlast,
    input  wire                              m_axi_bvalid,
    output wire                              m_axi_bready,
    input  wire [3:0]                        m_axi_bid,
    input  wire [1:0]                        m_axi_bresp,
    output wire                              m_axi_arvalid,
    input  wire                              m_axi_arready,
    output wire [3:0]                        m_axi_arid,
    output wire [31:0]                       m_axi_araddr,
    output wire [7:0]                        m_axi_arlen,
    output wire [2:0]                        m_axi_arsize,
    output wire [1:0]                        m_axi_arburst,
    output wire [3:0]                        m_axi_arcache,
    output wire [2:0]                        m_axi_arprot,
    input  wire                              m_axi_rvalid,
    output wire                              m_axi_rready,
    input  wire [3:0]                        m_axi_rid,
    input  wire [127:0]                      m_axi_rdata,
    input  wire [1:0]                        m_axi_rresp,
    input  wire                              m_axi_rlast
);

  assign cmp_room = '0;
  assign cmp_axi_err = '0;
  assign cmp_vol_done = '0;
  assign cmp_rec_valid = '0;
  assign cmp_rec_data = '0;
  assign m_axi_awvalid = '0;
  assign m_axi_awid = '0;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = '0;
  assign m_axi_awburst = '0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;
  assign m_axi_wvalid = '0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = '0;
  assign m_axi_bready = '0;
  assign m_axi_arvalid = '0;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_rready = '0;

endmodule
