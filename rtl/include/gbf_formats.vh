// Link word and frame
localparam integer GBF_LNK_W = `GBF_LNK_W;
localparam integer GBF_RAW_W = 14;
localparam integer GBF_FRAME_SMP = 16;
localparam integer GBF_FRAME_WORDS = GBF_FRAME_SMP * GBF_GROUPS;
localparam [3:0] GBF_WT_HEADER = 4'h1;
localparam [3:0] GBF_WT_TRAILER = 4'h2;

// Header word fields (bit positions)
localparam integer GBF_HDR_TYPE_LSB = 108;
localparam integer GBF_HDR_SEQ_LSB = 92;
localparam integer GBF_HDR_EVT_LSB = 84;
localparam integer GBF_HDR_PORT_LSB = 76;
localparam integer GBF_HDR_INDEX_LSB = 60;
localparam integer GBF_HDR_LEN_LSB = 48;
localparam integer GBF_HDR_SEQ_W = 16;
localparam integer GBF_HDR_INDEX_W = 16;
localparam integer GBF_HDR_LEN_W = 12;

// Datapath words
localparam integer GBF_WSMP_W = `GBF_WSMP_W;
localparam integer GBF_WCODE_W = `GBF_WCODE_W;
localparam integer GBF_APOD_W = 16;
localparam integer GBF_TGC_W = `GBF_TGC_W;
localparam integer GBF_REF_W = `GBF_REF_W;
localparam integer GBF_Q4_W = `GBF_Q4_W;
localparam integer GBF_TRIG_W = 16;
localparam integer GBF_SUM_W = `GBF_SUM_W;
localparam integer GBF_WSUM_W = `GBF_WSUM_W;
localparam integer GBF_VOX_W = `GBF_VOX_W;

// Table identifiers of the load port
localparam [3:0] GBF_TBL_APOD = 4'd0;
localparam [3:0] GBF_TBL_TGC = 4'd1;
localparam [3:0] GBF_TBL_REF = 4'd2;
localparam [3:0] GBF_TBL_ORIGIN = 4'd3;
localparam [3:0] GBF_TBL_AZ = 4'd4;
localparam [3:0] GBF_TBL_EL = 4'd5;
localparam [3:0] GBF_TBL_GROUP = 4'd6;
localparam [3:0] GBF_TBL_EVENT = 4'd7;
localparam integer GBF_TABLES = 8;
localparam integer GBF_TBL_ADDR_W = `GBF_TBL_ADDR_W;

// Record bus from a unit: {type, index, event ID, detail}
localparam integer GBF_REC_W = `GBF_REC_W;
