// Register offsets
localparam [11:0] GBF_R_ID = 12'h000;
localparam [11:0] GBF_R_BUILD = 12'h004;
localparam [11:0] GBF_R_CTRL = 12'h008;
localparam [11:0] GBF_R_STATUS = 12'h00C;
localparam [11:0] GBF_R_COMMIT = 12'h010;
localparam [11:0] GBF_R_IRQ_STATUS = 12'h014;
localparam [11:0] GBF_R_IRQ_ENABLE = 12'h018;
localparam [11:0] GBF_R_FAULT_STATUS = 12'h020;
localparam [11:0] GBF_R_FAULT_WORD0 = 12'h024;
localparam [11:0] GBF_R_FAULT_WORD1 = 12'h028;
localparam [11:0] GBF_R_FAULT_POP = 12'h02C;
localparam [11:0] GBF_R_TBL_SEL = 12'h030;
localparam [11:0] GBF_R_TBL_ADDR = 12'h034;
localparam [11:0] GBF_R_TBL_DATA = 12'h038;
localparam [11:0] GBF_R_TBL_CRC = 12'h03C;
localparam [11:0] GBF_R_TBL_VALID = 12'h040;
localparam [11:0] GBF_R_TBL_SBE_COUNT = 12'h044;
localparam [11:0] GBF_R_WIN_SBE_COUNT = 12'h048;
localparam [11:0] GBF_R_WIN_DBE_COUNT = 12'h04C;
localparam [11:0] GBF_R_LINK_SEL = 12'h050;
localparam [11:0] GBF_R_LINK_GOOD = 12'h054;
localparam [11:0] GBF_R_LINK_ERASED = 12'h058;
localparam [11:0] GBF_R_LINK_DROPPED = 12'h05C;
localparam [11:0] GBF_R_LINK_LATE = 12'h060;
localparam [11:0] GBF_R_LINK_FIFO_HWM = 12'h064;
localparam [11:0] GBF_R_BUSY_CYCLES = 12'h068;
localparam [11:0] GBF_R_BUDGET_CYCLES = 12'h06C;
localparam [11:0] GBF_R_EVT_STATUS = 12'h070;
localparam [11:0] GBF_R_VOL_STATUS = 12'h074;
localparam [11:0] GBF_R_EMPTY_COUNT = 12'h078;

// Channel health, 0x080 to 0x0BC
localparam [11:0] GBF_R_HLTH_BASE = 12'h080;
localparam [11:0] GBF_R_HLTH_LAST = 12'h0BC;
localparam [11:0] GBF_R_HLTH_CTRL = 12'h080;
localparam [11:0] GBF_R_HLTH_CLEAR = 12'h084;
localparam [11:0] GBF_R_HLTH_STATUS = 12'h088;
localparam [11:0] GBF_R_HLTH_LOST = 12'h08C;
localparam [11:0] GBF_R_HLTH_SEL = 12'h090;
localparam [11:0] GBF_R_HLTH_SUM = 12'h094;
localparam [11:0] GBF_R_HLTH_ENERGY = 12'h098;
localparam [11:0] GBF_R_HLTH_SAT = 12'h09C;
localparam [11:0] GBF_R_HLTH_STUCK = 12'h0A0;
localparam [11:0] GBF_R_HLTH_EVENT = 12'h0A4;

// Record loss counters, 0x0C0 to 0x0DC
localparam [11:0] GBF_R_DROP_BASE = 12'h0C0;
localparam [11:0] GBF_R_DROP_LAST = 12'h0DC;
localparam [11:0] GBF_R_REC_LOST_LNK = 12'h0C0;
localparam [11:0] GBF_R_REC_MERGED_DAS = 12'h0C4;
localparam [11:0] GBF_R_REC_LOST_SEQ = 12'h0C8;
localparam [11:0] GBF_R_REC_LOST_REG = 12'h0CC;
localparam [11:0] GBF_R_REC_LOST_TOTAL = 12'h0D0;

// Live view status, 0x0E0 to 0x0FC
localparam [11:0] GBF_R_SCV_BASE = 12'h0E0;
localparam [11:0] GBF_R_SCV_LAST = 12'h0FC;
localparam [11:0] GBF_R_LV_STATUS = 12'h0E0;
localparam [11:0] GBF_R_LV_DROPPED = 12'h0E4;

// Shadow registers
localparam [11:0] GBF_R_MODE = 12'h100;
localparam [11:0] GBF_R_EVENTS = 12'h104;
localparam [11:0] GBF_R_LINES = 12'h108;
localparam [11:0] GBF_R_NAPPES = 12'h10C;
localparam [11:0] GBF_R_SAMPLES = 12'h110;
localparam [11:0] GBF_R_STEP = 12'h114;
localparam [11:0] GBF_R_SPAN = 12'h118;
localparam [11:0] GBF_R_NAPPE_R0 = 12'h11C;
localparam [11:0] GBF_R_NAPPE_DR = 12'h120;
localparam [11:0] GBF_R_PITCH = 12'h124;
localparam [11:0] GBF_R_FNUM = 12'h128;
localparam [11:0] GBF_R_SKEW = 12'h12C;
localparam [11:0] GBF_R_ENV_SHIFT = 12'h130;
localparam [11:0] GBF_R_LOG_GAIN = 12'h134;
localparam [11:0] GBF_R_LOG_OFFSET = 12'h138;
localparam [11:0] GBF_R_VOL_BASE = 12'h13C;
localparam [11:0] GBF_R_VOL_STRIDE = 12'h140;
localparam [11:0] GBF_R_VOL_RING = 12'h144;
localparam [11:0] GBF_R_TRIG_TIMEOUT = 12'h148;
localparam [11:0] GBF_R_EVT_TIMEOUT = 12'h14C;
localparam [11:0] GBF_R_GRID = 12'h150;
localparam [11:0] GBF_R_PLANES = 12'h154;

// Channel health thresholds, shadow, 0x158 to 0x17C
localparam [11:0] GBF_R_HLTH_CFG_BASE = 12'h158;
localparam [11:0] GBF_R_HLTH_CFG_LAST = 12'h17C;
localparam [11:0] GBF_R_HLTH_WINDOW = 12'h158;
localparam [11:0] GBF_R_HLTH_START = 12'h15C;
localparam [11:0] GBF_R_HLTH_MEAN_MAX = 12'h160;
localparam [11:0] GBF_R_HLTH_ENERGY_MIN = 12'h164;
localparam [11:0] GBF_R_HLTH_ENERGY_MAX = 12'h168;
localparam [11:0] GBF_R_HLTH_SAT_MAX = 12'h16C;
localparam [11:0] GBF_R_HLTH_STUCK_CHECK = 12'h170;
localparam [11:0] GBF_R_FIR_I = 12'h180;
localparam [11:0] GBF_R_FIR_Q = 12'h190;

// Live view geometry, shadow, 0x1A0 to 0x1FC
localparam [11:0] GBF_R_SCV_CFG_BASE = 12'h1A0;
localparam [11:0] GBF_R_SCV_CFG_LAST = 12'h1FC;
localparam [11:0] GBF_R_LV_CTRL = 12'h1A0;
localparam [11:0] GBF_R_LV_NAPPE_SCALE = 12'h1A4;
localparam [11:0] GBF_R_LV_AZ_X0 = 12'h1A8;
localparam [11:0] GBF_R_LV_AZ_Z0 = 12'h1AC;
localparam [11:0] GBF_R_LV_AZ_PIXEL = 12'h1B0;
localparam [11:0] GBF_R_LV_AZ_A0 = 12'h1B4;
localparam [11:0] GBF_R_LV_AZ_LSCALE = 12'h1B8;
localparam [11:0] GBF_R_LV_EL_X0 = 12'h1BC;
localparam [11:0] GBF_R_LV_EL_Z0 = 12'h1C0;
localparam [11:0] GBF_R_LV_EL_PIXEL = 12'h1C4;
localparam [11:0] GBF_R_LV_EL_A0 = 12'h1C8;
localparam [11:0] GBF_R_LV_EL_LSCALE = 12'h1CC;
localparam [11:0] GBF_R_CHMASK = 12'h200;

// Health mask, 0x280 to 0x2FC
localparam [11:0] GBF_R_HMASK = 12'h280;

// Register values and fields
localparam [31:0] GBF_ID_VALUE = 32'h4742_4601;
localparam integer GBF_CTRL_START = 0;
localparam integer GBF_CTRL_STOP = 1;
localparam integer GBF_ST_RUNNING = 0;
localparam integer GBF_ST_STOPPING = 1;
localparam integer GBF_ST_CONFIG_ERROR = 2;
localparam integer GBF_ST_TABLE_FAULT = 3;
localparam integer GBF_ST_COMMIT_PENDING = 4;
localparam integer GBF_IRQ_VOLUME_DONE = 0;
localparam integer GBF_IRQ_FAULT = 1;
localparam integer GBF_IRQ_STOPPED = 2;
localparam integer GBF_IRQ_FAULT_OVERFLOW = 3;
localparam integer GBF_IRQ_TABLE_DBE = 4;
localparam integer GBF_IRQ_W = 5;
localparam integer GBF_FAULT_DEPTH = 32;

// Channel health fields and record detail bits
localparam integer GBF_HLTH_CTRL_ENABLE = 0;
localparam integer GBF_HLTH_CLEAR_MASK = 0;
localparam integer GBF_HLTH_CLEAR_LOST = 1;
localparam integer GBF_HLTH_ST_LOADING = 31;
localparam integer GBF_HLTH_FAIL_MEAN = 0;
localparam integer GBF_HLTH_FAIL_ENERGY_LOW = 1;
localparam integer GBF_HLTH_FAIL_ENERGY_HIGH = 2;
localparam integer GBF_HLTH_FAIL_SAT = 3;
localparam integer GBF_HLTH_FAIL_STUCK0 = 4;
localparam integer GBF_HLTH_FAIL_STUCK1 = 5;
localparam integer GBF_HLTH_REASONS = 6;

// Modes and operators
localparam [1:0] GBF_MODE_SIRI = 2'd0;
localparam [1:0] GBF_MODE_ZONE = 2'd1;
localparam [1:0] GBF_MODE_COMPOUND = 2'd2;
localparam [1:0] GBF_OP_AVG_EXCL_MAX = 2'd0;
localparam [1:0] GBF_OP_MAX = 2'd1;
localparam [1:0] GBF_OP_MIN = 2'd2;
localparam [1:0] GBF_ZONE_2X2 = 2'd0;
localparam [1:0] GBF_ZONE_4X4 = 2'd1;
localparam [1:0] GBF_ZONE_8X8 = 2'd2;

// Valid field values of the configuration check
localparam integer GBF_MAX_PASSES = 25;
localparam integer GBF_MAX_GRID_LINES = 64;
localparam integer GBF_MAX_ENV_SHIFT = 10;
localparam integer GBF_MIN_VOL_RING = 2;
localparam integer GBF_MAX_VOL_RING = 4;

// Volume header
localparam [31:0] GBF_VOL_MAGIC = 32'h4742_4656;
