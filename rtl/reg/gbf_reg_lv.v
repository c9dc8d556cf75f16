// Live view shadow and working registers
`include "gbf_build.vh"

module gbf_reg_lv (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        reg_shadow_we,
    input  wire [`GBF_AXIL_ADDR_W-1:0] reg_wr_addr,
    input  wire [`GBF_AXIL_DATA_W-1:0] reg_w_data,
    input  wire [`GBF_AXIL_DATA_W-1:0] reg_wr_mask,
    input  wire [`GBF_AXIL_ADDR_W-1:0] reg_rd_addr,
    output wire                        reg_lv_wr_hit,
    output wire                        reg_lv_rd_hit,
    output wire [`GBF_AXIL_DATA_W-1:0] reg_lv_value,
    input  wire                        seq_swap,
    output wire                        cfg_lv_enable,
    output wire [ `GBF_LV_SCALE_W-1:0] cfg_lv_nscale,
    output wire [   `GBF_LV_POS_W-1:0] cfg_lv_az_x0,
    output wire [   `GBF_LV_POS_W-1:0] cfg_lv_az_z0,
    output wire [ `GBF_LV_PIXEL_W-1:0] cfg_lv_az_pixel,
    output wire [ `GBF_LV_ANGLE_W-1:0] cfg_lv_az_a0,
    output wire [ `GBF_LV_SCALE_W-1:0] cfg_lv_az_lscale,
    output wire [   `GBF_LV_POS_W-1:0] cfg_lv_el_x0,
    output wire [   `GBF_LV_POS_W-1:0] cfg_lv_el_z0,
    output wire [ `GBF_LV_PIXEL_W-1:0] cfg_lv_el_pixel,
    output wire [ `GBF_LV_ANGLE_W-1:0] cfg_lv_el_a0,
    output wire [ `GBF_LV_SCALE_W-1:0] cfg_lv_el_lscale
);

  `include "gbf_regs.vh"

  localparam integer WORDS = 12;
  localparam [3:0] LAST_WORD = 4'd11;

  // Field masks by word
  function [31:0] field_mask;
    input [3:0] index;
    begin
      case (index)
        4'd0: field_mask = 32'h0000_0001;
        4'd2, 4'd3, 4'd7, 4'd8: field_mask = 32'h00FF_FFFF;
        4'd5, 4'd10: field_mask = 32'h0007_FFFF;
        default: field_mask = 32'h0000_FFFF;
      endcase
    end
  endfunction

  // Decode the words
  wire [9:0] reg_lv_base = GBF_R_LV_CTRL[11:2];
  wire [9:0] reg_lv_wr_offset = reg_wr_addr[11:2] - reg_lv_base;
  wire [9:0] reg_lv_rd_offset = reg_rd_addr[11:2] - reg_lv_base;
  wire [3:0] reg_lv_wr_index = reg_lv_wr_offset[3:0];
  wire [3:0] reg_lv_rd_index = reg_lv_rd_offset[3:0];

  assign reg_lv_wr_hit = reg_wr_addr[11:2] >= reg_lv_base && reg_lv_wr_offset <= {6'd0, LAST_WORD};
  assign reg_lv_rd_hit = reg_rd_addr[11:2] >= reg_lv_base && reg_lv_rd_offset <= {6'd0, LAST_WORD};

  // Shadow and working sets
  reg     [31:0] shd_lv[0:WORDS-1];
  reg     [31:0] wrk_lv[0:WORDS-1];
  integer        word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (word = 0; word < WORDS; word = word + 1) shd_lv[word] <= 32'd0;
    end else if (reg_shadow_we && reg_lv_wr_hit) begin
      shd_lv[reg_lv_wr_index] <= ((shd_lv[reg_lv_wr_index] & ~reg_wr_mask) |
          (reg_w_data & reg_wr_mask)) & field_mask(reg_lv_wr_index);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (word = 0; word < WORDS; word = word + 1) wrk_lv[word] <= 32'd0;
    end else if (seq_swap) begin
      for (word = 0; word < WORDS; word = word + 1) wrk_lv[word] <= shd_lv[word];
    end
  end

  wire reg_unused = &{1'b0, reg_wr_addr[1:0], reg_rd_addr[1:0]};

  assign reg_lv_value     = reg_lv_rd_hit ? shd_lv[reg_lv_rd_index] : 32'd0;

  assign cfg_lv_enable    = wrk_lv[0][0];
  assign cfg_lv_nscale    = wrk_lv[1][15:0];
  assign cfg_lv_az_x0     = wrk_lv[2][23:0];
  assign cfg_lv_az_z0     = wrk_lv[3][23:0];
  assign cfg_lv_az_pixel  = wrk_lv[4][15:0];
  assign cfg_lv_az_a0     = wrk_lv[5][18:0];
  assign cfg_lv_az_lscale = wrk_lv[6][15:0];
  assign cfg_lv_el_x0     = wrk_lv[7][23:0];
  assign cfg_lv_el_z0     = wrk_lv[8][23:0];
  assign cfg_lv_el_pixel  = wrk_lv[9][15:0];
  assign cfg_lv_el_a0     = wrk_lv[10][18:0];
  assign cfg_lv_el_lscale = wrk_lv[11][15:0];

endmodule
