// Fault types
localparam [7:0] GBF_FT_CRC = 8'h01;
localparam [7:0] GBF_FT_MALFORMED = 8'h02;
localparam [7:0] GBF_FT_LENGTH = 8'h03;
localparam [7:0] GBF_FT_SEQ_GAP = 8'h04;
localparam [7:0] GBF_FT_DEADLINE = 8'h05;
localparam [7:0] GBF_FT_PORTS_LOST = 8'h06;
localparam [7:0] GBF_FT_OVERRUN = 8'h10;
localparam [7:0] GBF_FT_WIN_DBE = 8'h11;
localparam [7:0] GBF_FT_TBL_DBE = 8'h20;
localparam [7:0] GBF_FT_TBL_CRC = 8'h21;
localparam [7:0] GBF_FT_CONFIG = 8'h22;
localparam [7:0] GBF_FT_TRIG_LOST = 8'h30;
localparam [7:0] GBF_FT_TRIG_UNEXP = 8'h31;
localparam [7:0] GBF_FT_EVT_WDOG = 8'h32;
localparam [7:0] GBF_FT_EVT_FAILED = 8'h33;
localparam [7:0] GBF_FT_AXI_SLVERR = 8'h40;
localparam [7:0] GBF_FT_AXI_DECERR = 8'h41;
localparam [7:0] GBF_FT_HLTH = 8'h50;

// Reporting units
localparam [3:0] GBF_UNIT_LNK = 4'd1;
localparam [3:0] GBF_UNIT_WIN = 4'd2;
localparam [3:0] GBF_UNIT_DAS = 4'd3;
localparam [3:0] GBF_UNIT_SEQ = 4'd4;
localparam [3:0] GBF_UNIT_CMP = 4'd5;
localparam [3:0] GBF_UNIT_REG = 4'd6;
localparam [3:0] GBF_UNIT_HLTH = 4'd7;
localparam [3:0] GBF_UNIT_SCV = 4'd8;

// Configuration error details
localparam [15:0] GBF_CE_ISSUE = 16'h0001;
localparam [15:0] GBF_CE_WINDOW = 16'h0002;
localparam [15:0] GBF_CE_ZONES = 16'h0004;
localparam [15:0] GBF_CE_TABLES = 16'h0008;
localparam [15:0] GBF_CE_RANGE = 16'h0010;
