// Pixel column reads of gbf_scv
`include "gbf_build.vh"

module rstfault_scv_tag (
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

  wire [`GBF_VOX_W-1:0] m_axis_tdata;
  wire m_axis_tvalid;
  wire m_axis_tlast;
  wire m_axis_tuser;
  wire m_axis_tid;
  wire [`GBF_AXIL_DATA_W-1:0] scv_status;
  wire [`GBF_LV_COUNT_W-1:0] scv_dropped;

  // Unit as built
  gbf_scv good (.*);

  // Start in reset, then reset at will
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Mark the pixel column loaded since the last reset, and the tags built
  // from a column that was not
  localparam integer STEPS = 16;
  localparam integer STAGES = STEPS + 10;

  reg loaded;
  reg [STAGES-1:0] stale;
  wire [STAGES-1:0] valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded <= 1'b0;
    else if (good.scv_take) loaded <= 1'b1;
  end

  always @(posedge clk) begin
    stale <= {stale[STAGES-2:0], !loaded};
  end

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      assign valid[step] = good.u_map.g_iter[step].valid;
    end
  endgenerate

  assign valid[STAGES-1:STEPS] = {
    good.u_interp.scv_valid_p,
    good.u_interp.scv_valid_l,
    good.u_interp.scv_valid_v,
    good.u_interp.scv_valid_r,
    good.u_map.scv_valid_f,
    good.u_map.scv_valid_e,
    good.u_map.scv_valid_d,
    good.u_map.scv_valid_c2,
    good.u_map.scv_valid_b,
    good.u_map.scv_valid_a
  };

  // Check that pixels issue only from a loaded column, and that no stage
  // holding a pixel carries a tag built before it
  always @(*) begin
    if (good.scv_issuing) assert (loaded);
    assert ((valid & stale) == {STAGES{1'b0}});
    assert (good.u_interp.pix_valid == valid[STAGES-1]);
  end

endmodule
