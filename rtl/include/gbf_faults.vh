// Fault types
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_CRC = 8'h01;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_MALFORMED = 8'h02;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_LENGTH = 8'h03;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_SEQ_GAP = 8'h04;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_DEADLINE = 8'h05;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_PORTS_LOST = 8'h06;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_OVERRUN = 8'h10;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_WIN_DBE = 8'h11;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_TBL_DBE = 8'h20;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_TBL_CRC = 8'h21;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_CONFIG = 8'h22;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_TRIG_LOST = 8'h30;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_TRIG_UNEXP = 8'h31;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_EVT_WDOG = 8'h32;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_EVT_FAILED = 8'h33;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_AXI_SLVERR = 8'h40;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_AXI_DECERR = 8'h41;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_VOX_LOST = 8'h42;
localparam [`GBF_REC_TYPE_W-1:0] GBF_FT_HLTH = 8'h50;

// Reporting units
localparam [`GBF_UNIT_W-1:0] GBF_UNIT_LNK = 4'd1;
localparam [`GBF_UNIT_W-1:0] GBF_UNIT_WIN = 4'd2;
localparam [`GBF_UNIT_W-1:0] GBF_UNIT_DAS = 4'd3;
localparam [`GBF_UNIT_W-1:0] GBF_UNIT_SEQ = 4'd4;
localparam [`GBF_UNIT_W-1:0] GBF_UNIT_CMP = 4'd5;
localparam [`GBF_UNIT_W-1:0] GBF_UNIT_REG = 4'd6;
localparam [`GBF_UNIT_W-1:0] GBF_UNIT_HLTH = 4'd7;
localparam [`GBF_UNIT_W-1:0] GBF_UNIT_SCV = 4'd8;

// Configuration error details
localparam [`GBF_REC_DETAIL_W-1:0] GBF_CE_ISSUE = 16'h0001;
localparam [`GBF_REC_DETAIL_W-1:0] GBF_CE_WINDOW = 16'h0002;
localparam [`GBF_REC_DETAIL_W-1:0] GBF_CE_ZONES = 16'h0004;
localparam [`GBF_REC_DETAIL_W-1:0] GBF_CE_TABLES = 16'h0008;
localparam [`GBF_REC_DETAIL_W-1:0] GBF_CE_RANGE = 16'h0010;
