// Table load port
`include "gbf_build.vh"

module gbf_reg_tbl (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       reg_sel_wr,
    input  wire [ `GBF_TBL_SEL_W-1:0] reg_sel_value,
    input  wire                       reg_addr_wr,
    input  wire [`GBF_TBL_ADDR_W-1:0] reg_addr_value,
    input  wire                       reg_data_wr,
    input  wire [`GBF_TBL_DATA_W-1:0] reg_data_value,
    input  wire                       reg_crc_wr,
    input  wire [     `GBF_CRC_W-1:0] reg_crc_value,
    output reg  [ `GBF_TBL_SEL_W-1:0] reg_tbl_sel,
    output reg  [`GBF_TBL_ADDR_W-1:0] reg_tbl_addr,
    output wire                       reg_tbl_in_range,
    output reg  [    `GBF_TABLES-1:0] reg_tbl_valid_flags,
    output reg                        reg_crc_fail,
    output reg  [ `GBF_TBL_SEL_W-1:0] reg_crc_table,
    output reg                        tbl_ld_en,
    output reg  [ `GBF_TBL_SEL_W-1:0] tbl_ld_sel,
    output reg  [`GBF_TBL_ADDR_W-1:0] tbl_ld_addr,
    output reg  [`GBF_TBL_DATA_W-1:0] tbl_ld_data
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer CRC_W = `GBF_CRC_W;
  localparam integer ADDR_W = `GBF_TBL_ADDR_W;
  localparam integer SIZE_W = ADDR_W + 1;
  localparam integer TABLE_ID_W = $clog2(`GBF_TABLES);
  localparam [CRC_W-1:0] CRC_INIT = {CRC_W{1'b1}};
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam [ADDR_W-1:0] ADDR_ONE = 1;
  localparam [SIZE_W-1:0] SIZE_ONE = 1;
  localparam [SIZE_W-1:0] SIZE_APOD = GBF_N_CH[SIZE_W-1:0];
  localparam [SIZE_W-1:0] SIZE_TGC = SIZE_ONE << `GBF_TGC_ADDR_W;
  localparam integer REF_WORDS = GBF_MAX_NAPPES * GBF_QUAD;
  localparam [SIZE_W-1:0] SIZE_REF = REF_WORDS[SIZE_W-1:0];
  localparam [SIZE_W-1:0] SIZE_ORIGIN = SIZE_ONE << `GBF_ORIGIN_ADDR_W;
  localparam [SIZE_W-1:0] SIZE_AZ = SIZE_ONE << `GBF_ANGLE_W;
  localparam [SIZE_W-1:0] SIZE_EL = SIZE_ONE << `GBF_ANGLE_W;
  localparam [SIZE_W-1:0] SIZE_GROUP = `GBF_MAX_GROUPS;
  localparam [SIZE_W-1:0] SIZE_EVENT = `GBF_MAX_EVENTS;

  reg [ CRC_W-1:0] reg_crc;
  reg [SIZE_W-1:0] reg_tbl_size;

  // Advance the reflected CRC-32 by one word, least significant byte first
  function [`GBF_CRC_W-1:0] crc_word;
    input [`GBF_CRC_W-1:0] crc;
    input [`GBF_TBL_DATA_W-1:0] data;
    integer bit_index;
    reg [CRC_W-1:0] state;
    begin
      state = crc ^ data;
      for (bit_index = 0; bit_index < CRC_W; bit_index = bit_index + 1) begin
        state = state[0] ? ((state >> 1) ^ CRC_POLY) : (state >> 1);
      end
      crc_word = state;
    end
  endfunction

  // Size of the selected table
  always @(*) begin
    case (reg_tbl_sel)
      GBF_TBL_APOD:   reg_tbl_size = SIZE_APOD;
      GBF_TBL_TGC:    reg_tbl_size = SIZE_TGC;
      GBF_TBL_REF:    reg_tbl_size = SIZE_REF;
      GBF_TBL_ORIGIN: reg_tbl_size = SIZE_ORIGIN;
      GBF_TBL_AZ:     reg_tbl_size = SIZE_AZ;
      GBF_TBL_EL:     reg_tbl_size = SIZE_EL;
      GBF_TBL_GROUP:  reg_tbl_size = SIZE_GROUP;
      GBF_TBL_EVENT:  reg_tbl_size = SIZE_EVENT;
      default:        reg_tbl_size = {SIZE_W{1'b0}};
    endcase
  end

  assign reg_tbl_in_range = {1'b0, reg_tbl_addr} < reg_tbl_size;

  // Select, address and CRC
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_tbl_sel <= {`GBF_TBL_SEL_W{1'b0}};
      reg_tbl_addr <= {ADDR_W{1'b0}};
      reg_crc <= CRC_INIT;
      reg_tbl_valid_flags <= {`GBF_TABLES{1'b0}};
      reg_crc_fail <= 1'b0;
      reg_crc_table <= {`GBF_TBL_SEL_W{1'b0}};
    end else begin
      reg_crc_fail <= 1'b0;
      if (reg_sel_wr) begin
        reg_tbl_sel <= reg_sel_value;
        reg_tbl_addr <= {ADDR_W{1'b0}};
        reg_crc <= CRC_INIT;
        reg_tbl_valid_flags[reg_sel_value[TABLE_ID_W-1:0]] <= 1'b0;
      end else if (reg_addr_wr) begin
        reg_tbl_addr <= reg_addr_value;
      end else if (reg_data_wr) begin
        reg_tbl_addr <= reg_tbl_addr + ADDR_ONE;
        reg_crc <= crc_word(reg_crc, reg_data_value);
        reg_tbl_valid_flags[reg_tbl_sel[TABLE_ID_W-1:0]] <= 1'b0;
      end else if (reg_crc_wr) begin
        if ((reg_crc ^ CRC_INIT) == reg_crc_value) begin
          reg_tbl_valid_flags[reg_tbl_sel[TABLE_ID_W-1:0]] <= 1'b1;
        end else begin
          reg_crc_fail  <= 1'b1;
          reg_crc_table <= reg_tbl_sel;
        end
      end
    end
  end

  // Drive the load port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_ld_en   <= 1'b0;
      tbl_ld_sel  <= {`GBF_TBL_SEL_W{1'b0}};
      tbl_ld_addr <= {ADDR_W{1'b0}};
      tbl_ld_data <= {`GBF_TBL_DATA_W{1'b0}};
    end else begin
      tbl_ld_en <= reg_data_wr;
      if (reg_data_wr) begin
        tbl_ld_sel  <= reg_tbl_sel;
        tbl_ld_addr <= reg_tbl_addr;
        tbl_ld_data <= reg_data_value;
      end
    end
  end

endmodule
