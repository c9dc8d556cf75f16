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

  localparam integer DATA_W = `GBF_AXIL_DATA_W;
  localparam integer ADDR_W = `GBF_AXIL_ADDR_W;
  localparam integer BYTE_OFFSET_W = 2;
  localparam integer WORD_W = ADDR_W - BYTE_OFFSET_W;
  localparam integer INDEX_W = 4;
  localparam integer WORDS = 12;
  localparam [INDEX_W-1:0] LAST_WORD = WORDS[INDEX_W-1:0] - 1'b1;
  localparam [DATA_W-1:0] ONES = {DATA_W{1'b1}};

  // Words of the block
  localparam [INDEX_W-1:0] W_CTRL = 0;
  localparam [INDEX_W-1:0] W_NSCALE = 1;
  localparam [INDEX_W-1:0] W_AZ_X0 = 2;
  localparam [INDEX_W-1:0] W_AZ_Z0 = 3;
  localparam [INDEX_W-1:0] W_AZ_PIXEL = 4;
  localparam [INDEX_W-1:0] W_AZ_A0 = 5;
  localparam [INDEX_W-1:0] W_AZ_LSCALE = 6;
  localparam [INDEX_W-1:0] W_EL_X0 = 7;
  localparam [INDEX_W-1:0] W_EL_Z0 = 8;
  localparam [INDEX_W-1:0] W_EL_PIXEL = 9;
  localparam [INDEX_W-1:0] W_EL_A0 = 10;
  localparam [INDEX_W-1:0] W_EL_LSCALE = 11;

  // Field masks by word
  function [DATA_W-1:0] field_mask;
    input [INDEX_W-1:0] index;
    begin
      case (index)
        W_CTRL: field_mask = ~(ONES << 1);
        W_AZ_X0, W_AZ_Z0, W_EL_X0, W_EL_Z0: field_mask = ~(ONES << `GBF_LV_POS_W);
        W_AZ_A0, W_EL_A0: field_mask = ~(ONES << `GBF_LV_ANGLE_W);
        W_AZ_PIXEL, W_EL_PIXEL: field_mask = ~(ONES << `GBF_LV_PIXEL_W);
        default: field_mask = ~(ONES << `GBF_LV_SCALE_W);
      endcase
    end
  endfunction

  // Decode the words
  wire [ WORD_W-1:0] reg_lv_base = GBF_R_LV_CTRL[ADDR_W-1:BYTE_OFFSET_W];
  wire [ WORD_W-1:0] reg_lv_wr_word = reg_wr_addr[ADDR_W-1:BYTE_OFFSET_W];
  wire [ WORD_W-1:0] reg_lv_rd_word = reg_rd_addr[ADDR_W-1:BYTE_OFFSET_W];
  wire [ WORD_W-1:0] reg_lv_wr_offset = reg_lv_wr_word - reg_lv_base;
  wire [ WORD_W-1:0] reg_lv_rd_offset = reg_lv_rd_word - reg_lv_base;
  wire [INDEX_W-1:0] reg_lv_wr_index = reg_lv_wr_offset[INDEX_W-1:0];
  wire [INDEX_W-1:0] reg_lv_rd_index = reg_lv_rd_offset[INDEX_W-1:0];

  assign reg_lv_wr_hit = reg_lv_wr_word >= reg_lv_base &&
      reg_lv_wr_offset <= {{(WORD_W - INDEX_W) {1'b0}}, LAST_WORD};
  assign reg_lv_rd_hit = reg_lv_rd_word >= reg_lv_base &&
      reg_lv_rd_offset <= {{(WORD_W - INDEX_W) {1'b0}}, LAST_WORD};

  // Shadow and working sets
  reg     [DATA_W-1:0] shd_lv[0:WORDS-1];
  reg     [DATA_W-1:0] wrk_lv[0:WORDS-1];
  integer              word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (word = 0; word < WORDS; word = word + 1) shd_lv[word] <= {DATA_W{1'b0}};
    end else if (reg_shadow_we && reg_lv_wr_hit) begin
      shd_lv[reg_lv_wr_index] <= ((shd_lv[reg_lv_wr_index] & ~reg_wr_mask) |
          (reg_w_data & reg_wr_mask)) & field_mask(reg_lv_wr_index);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (word = 0; word < WORDS; word = word + 1) wrk_lv[word] <= {DATA_W{1'b0}};
    end else if (seq_swap) begin
      for (word = 0; word < WORDS; word = word + 1) wrk_lv[word] <= shd_lv[word];
    end
  end

  wire reg_unused = &{1'b0, reg_wr_addr[BYTE_OFFSET_W-1:0], reg_rd_addr[BYTE_OFFSET_W-1:0]};

  assign reg_lv_value     = reg_lv_rd_hit ? shd_lv[reg_lv_rd_index] : {DATA_W{1'b0}};

  assign cfg_lv_enable    = wrk_lv[W_CTRL][0];
  assign cfg_lv_nscale    = wrk_lv[W_NSCALE][`GBF_LV_SCALE_W-1:0];
  assign cfg_lv_az_x0     = wrk_lv[W_AZ_X0][`GBF_LV_POS_W-1:0];
  assign cfg_lv_az_z0     = wrk_lv[W_AZ_Z0][`GBF_LV_POS_W-1:0];
  assign cfg_lv_az_pixel  = wrk_lv[W_AZ_PIXEL][`GBF_LV_PIXEL_W-1:0];
  assign cfg_lv_az_a0     = wrk_lv[W_AZ_A0][`GBF_LV_ANGLE_W-1:0];
  assign cfg_lv_az_lscale = wrk_lv[W_AZ_LSCALE][`GBF_LV_SCALE_W-1:0];
  assign cfg_lv_el_x0     = wrk_lv[W_EL_X0][`GBF_LV_POS_W-1:0];
  assign cfg_lv_el_z0     = wrk_lv[W_EL_Z0][`GBF_LV_POS_W-1:0];
  assign cfg_lv_el_pixel  = wrk_lv[W_EL_PIXEL][`GBF_LV_PIXEL_W-1:0];
  assign cfg_lv_el_a0     = wrk_lv[W_EL_A0][`GBF_LV_ANGLE_W-1:0];
  assign cfg_lv_el_lscale = wrk_lv[W_EL_LSCALE][`GBF_LV_SCALE_W-1:0];

endmodule
