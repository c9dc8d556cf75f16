// Derived build constants
localparam integer GBF_ROWS = `GBF_ARRAY_ROWS;
localparam integer GBF_COLS = `GBF_ARRAY_COLS;
localparam integer GBF_N_CH = GBF_ROWS * GBF_COLS;
localparam integer GBF_CH_PER_PORT = `GBF_CH_PER_PORT;
localparam integer GBF_PORTS = GBF_N_CH / GBF_CH_PER_PORT;
localparam integer GBF_SMP_PER_WORD = `GBF_SMP_PER_WORD;
localparam integer GBF_GROUPS = GBF_CH_PER_PORT / GBF_SMP_PER_WORD;
localparam integer GBF_CH_W = (GBF_N_CH > 1) ? $clog2(GBF_N_CH) : 1;
localparam integer GBF_PORT_W = (GBF_PORTS > 1) ? $clog2(GBF_PORTS) : 1;

// Quadrant of the reference table
localparam integer GBF_QCOLS = (GBF_COLS + 1) / 2;
localparam integer GBF_QROWS = (GBF_ROWS + 1) / 2;
localparam integer GBF_QUAD = GBF_QCOLS * GBF_QROWS;
localparam integer GBF_QUAD_W = (GBF_QUAD > 1) ? $clog2(GBF_QUAD) : 1;
localparam integer GBF_MAX_COLS = 64;
localparam integer GBF_CX_W = $clog2(2 * GBF_MAX_COLS) + 1;

// Window
localparam integer GBF_D = `GBF_WIN_DEPTH;
localparam integer GBF_D_W = $clog2(GBF_D);
localparam integer GBF_SLOTS_MAP = 2 * GBF_D / 16;
localparam integer GBF_SLOTS_MAP_W = $clog2(GBF_SLOTS_MAP);

// Event limits
localparam integer GBF_MAX_SAMPLES = 8192;
localparam integer GBF_IDX_W = `GBF_IDX_W;
localparam integer GBF_SLOT_W = `GBF_SLOT_W;
localparam integer GBF_MAX_LINES = 128;
localparam integer GBF_LINE_W = `GBF_LINE_W;
localparam integer GBF_MAX_NAPPES = 512;
localparam integer GBF_NAPPE_W = `GBF_NAPPE_W;
localparam integer GBF_MAX_ORIGINS = 64;
localparam integer GBF_ORIGIN_W = `GBF_ORIGIN_W;
localparam integer GBF_MAX_EVENTS = `GBF_MAX_EVENTS;
localparam integer GBF_EVENT_W = `GBF_EVENT_W;
localparam integer GBF_MAX_GROUPS = `GBF_MAX_GROUPS;
localparam integer GBF_GROUP_W = `GBF_GROUP_W;
localparam integer GBF_ANGLE_W = `GBF_ANGLE_W;
localparam integer GBF_EVT_ID_W = `GBF_EVT_ID_W;
localparam integer GBF_VOL_W = `GBF_VOL_W;

// Fixed pipeline latencies shared between units
localparam integer GBF_WGT_LATENCY = 6;
localparam integer GBF_WIN_RD_LATENCY = 2;
localparam integer GBF_CMP_FIFO_DEPTH = 1024;
localparam integer GBF_RXD_LATENCY = 8;
localparam integer GBF_CMP_ROOM_W = `GBF_CMP_ROOM_W;
localparam integer GBF_ROOM_LINE_VOXELS = 4;
localparam integer GBF_ROOM_MARGIN = 64;
