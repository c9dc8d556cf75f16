// Reset fault miter of gbf_scv
`include "gbf_build.vh"

module rstfault_scv (
    input wire clk,
    input wire rst_n,
    input wire [`GBF_GRID_W-1:0] cfg_grid,
    input wire [`GBF_PLANES_W-1:0] cfg_planes,
    input wire [`GBF_NAPPES_W-1:0] cfg_nappes,
    input wire [`GBF_RADIUS_W-1:0] cfg_r0,
    input wire cfg_lv_enable,
    input wire [`GBF_LV_SCALE_W-1:0] cfg_lv_nscale,
    input wire [`GBF_LV_POS_W-1:0] cfg_lv_az_x0,
    input wire [`GBF_LV_POS_W-1:0] cfg_lv_az_z0,
    input wire [`GBF_LV_PIXEL_W-1:0] cfg_lv_az_pixel,
    input wire [`GBF_LV_ANGLE_W-1:0] cfg_lv_az_a0,
    input wire [`GBF_LV_SCALE_W-1:0] cfg_lv_az_lscale,
    input wire [`GBF_LV_POS_W-1:0] cfg_lv_el_x0,
    input wire [`GBF_LV_POS_W-1:0] cfg_lv_el_z0,
    input wire [`GBF_LV_PIXEL_W-1:0] cfg_lv_el_pixel,
    input wire [`GBF_LV_ANGLE_W-1:0] cfg_lv_el_a0,
    input wire [`GBF_LV_SCALE_W-1:0] cfg_lv_el_lscale,
    input wire seq_vol_start,
    input wire seq_vol_aborted,
    input wire seq_evt_start,
    input wire [`GBF_GROUP_W-1:0] seq_evt_brick,
    input wire [`GBF_ANGLE_W-1:0] seq_evt_az0,
    input wire [`GBF_ANGLE_W-1:0] seq_evt_el0,
    input wire [`GBF_LINE_W-1:0] seq_evt_width,
    input wire [`GBF_LINE_W-1:0] seq_evt_height,
    input wire [`GBF_MAX_GROUPS-1:0] seq_group_valid,
    input wire cmp_vol_done,
    input wire cmp_fin_valid,
    input wire [`GBF_GROUP_W-1:0] cmp_fin_group,
    input wire [`GBF_NAPPE_W-1:0] cmp_fin_nappe,
    input wire [`GBF_LINE_W-1:0] cmp_fin_line,
    input wire [`GBF_VOX_W-1:0] cmp_fin_voxel,
    input wire m_axis_tready
);

  wire [`GBF_VOX_W-1:0] good_m_axis_tdata;
  wire [`GBF_VOX_W-1:0] fault_m_axis_tdata;
  wire good_m_axis_tvalid;
  wire fault_m_axis_tvalid;
  wire good_m_axis_tlast;
  wire fault_m_axis_tlast;
  wire good_m_axis_tuser;
  wire fault_m_axis_tuser;
  wire good_m_axis_tid;
  wire fault_m_axis_tid;
  wire [`GBF_AXIL_DATA_W-1:0] good_scv_status;
  wire [`GBF_AXIL_DATA_W-1:0] fault_scv_status;
  wire [`GBF_LV_COUNT_W-1:0] good_scv_dropped;
  wire [`GBF_LV_COUNT_W-1:0] fault_scv_dropped;

  // Unit as built
  gbf_scv good (
      .*,
      .m_axis_tdata(good_m_axis_tdata),
      .m_axis_tvalid(good_m_axis_tvalid),
      .m_axis_tlast(good_m_axis_tlast),
      .m_axis_tuser(good_m_axis_tuser),
      .m_axis_tid(good_m_axis_tid),
      .scv_status(good_scv_status),
      .scv_dropped(good_scv_dropped)
  );

  // Planted copy
  gbf_scv_fault fault (
      .*,
      .m_axis_tdata(fault_m_axis_tdata),
      .m_axis_tvalid(fault_m_axis_tvalid),
      .m_axis_tlast(fault_m_axis_tlast),
      .m_axis_tuser(fault_m_axis_tuser),
      .m_axis_tid(fault_m_axis_tid),
      .scv_status(fault_scv_status),
      .scv_dropped(fault_scv_dropped)
  );

  // Start in reset, then reset at will
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Compare the ports
  always @(*) begin
    assert (good_m_axis_tdata == fault_m_axis_tdata);
    assert (good_m_axis_tvalid == fault_m_axis_tvalid);
    assert (good_m_axis_tlast == fault_m_axis_tlast);
    assert (good_m_axis_tuser == fault_m_axis_tuser);
    assert (good_m_axis_tid == fault_m_axis_tid);
    assert (good_scv_status == fault_scv_status);
    assert (good_scv_dropped == fault_scv_dropped);
  end

  // Compare the planted column while pixels issue
  always @(*) begin
    if (good.scv_issuing) assert (good.scv_px == fault.scv_px);
  end

  // Compare the pixel tags in the map and interpolation stages. A tag is
  // loaded in every clock, so one that carries no pixel can differ, except
  // in its plane bit, which selects the configuration in every clock.
  localparam integer TAG_PLANE = 0;
  localparam integer STEPS = 16;

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      always @(*) begin
        assert (good.u_map.g_iter[step].tag[TAG_PLANE] == fault.u_map.g_iter[step].tag[TAG_PLANE]);
        if (good.u_map.g_iter[step].valid) begin
          assert (good.u_map.g_iter[step].tag == fault.u_map.g_iter[step].tag);
        end
      end
    end
  endgenerate

  `define RSTFAULT_TAG(unit, valid, tag) \
    always @(*) begin \
      assert (good.unit.tag[TAG_PLANE] == fault.unit.tag[TAG_PLANE]); \
      if (good.unit.valid) assert (good.unit.tag == fault.unit.tag); \
    end

  `RSTFAULT_TAG(u_map, scv_valid_a, scv_tag_a)
  `RSTFAULT_TAG(u_map, scv_valid_b, scv_tag_b)
  `RSTFAULT_TAG(u_map, scv_valid_c2, scv_tag_c2)
  `RSTFAULT_TAG(u_map, scv_valid_d, scv_tag_d)
  `RSTFAULT_TAG(u_map, scv_valid_e, scv_tag_e)
  `RSTFAULT_TAG(u_map, scv_valid_f, scv_tag_f)
  `RSTFAULT_TAG(u_interp, scv_valid_r, scv_tag_r)
  `RSTFAULT_TAG(u_interp, scv_valid_v, scv_tag_v)
  `RSTFAULT_TAG(u_interp, scv_valid_l, scv_tag_l)
  `RSTFAULT_TAG(u_interp, scv_valid_p, scv_tag_p)

`ifndef RSTFAULT_LIST
  `include "rstfault_state.vh"
`endif

endmodule
