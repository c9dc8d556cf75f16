// Link word and frame
localparam integer GBF_LNK_W = 112;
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

// Datapath words
localparam integer GBF_WSMP_W = 18;
localparam integer GBF_WCODE_W = 24;
localparam integer GBF_APOD_W = 16;
localparam integer GBF_TGC_W = 16;
localparam integer GBF_REF_W = 16;
localparam integer GBF_Q4_W = 18;
localparam integer GBF_TRIG_W = 16;
localparam integer GBF_SUM_W = 28;
localparam integer GBF_WSUM_W = 26;
localparam integer GBF_VOX_W = 8;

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
localparam integer GBF_TBL_ADDR_W = 18;

// Record bus from a unit: {type, index, event ID, detail}
localparam integer GBF_REC_W = 44;

// Channel health statistics, one lane of a main word
localparam integer GBF_HS_SUM_W = 27;
localparam integer GBF_HS_ENERGY_W = 28;
localparam integer GBF_HS_SAT_W = 14;
localparam integer GBF_HS_SUM_LSB = 0;
localparam integer GBF_HS_ENERGY_LSB = GBF_HS_SUM_LSB + GBF_HS_SUM_W;
localparam integer GBF_HS_SAT_LSB = GBF_HS_ENERGY_LSB + GBF_HS_ENERGY_W;
localparam integer GBF_HS_ZERO_LSB = GBF_HS_SAT_LSB + GBF_HS_SAT_W;
localparam integer GBF_HS_ONE_LSB = GBF_HS_ZERO_LSB + GBF_RAW_W;
localparam integer GBF_HS_W = GBF_HS_ONE_LSB + GBF_RAW_W;

// Channel health statistics of one frame, one lane of a partial word
localparam integer GBF_HP_SUM_W = 18;
localparam integer GBF_HP_ENERGY_W = 19;
localparam integer GBF_HP_SAT_W = 5;
localparam integer GBF_HP_SUM_LSB = 0;
localparam integer GBF_HP_ENERGY_LSB = GBF_HP_SUM_LSB + GBF_HP_SUM_W;
localparam integer GBF_HP_SAT_LSB = GBF_HP_ENERGY_LSB + GBF_HP_ENERGY_W;
localparam integer GBF_HP_ZERO_LSB = GBF_HP_SAT_LSB + GBF_HP_SAT_W;
localparam integer GBF_HP_ONE_LSB = GBF_HP_ZERO_LSB + GBF_RAW_W;
localparam integer GBF_HP_W = GBF_HP_ONE_LSB + GBF_RAW_W;

// Channel health thresholds, working set bus
localparam integer GBF_HC_K_LSB = 0;
localparam integer GBF_HC_START_LSB = 4;
localparam integer GBF_HC_MEAN_LSB = 13;
localparam integer GBF_HC_EMIN_LSB = 31;
localparam integer GBF_HC_EMAX_LSB = 50;
localparam integer GBF_HC_SAT_LSB = 69;
localparam integer GBF_HC_STUCK_LSB = 83;
localparam integer GBF_HC_W = 97;
localparam integer GBF_HC_MEAN_W = 18;
localparam integer GBF_HC_ENERGY_W = 19;

// Channel health limits, scaled by the window length
localparam integer GBF_HL_MEAN_LSB = 0;
localparam integer GBF_HL_EMIN_LSB = GBF_HL_MEAN_LSB + GBF_HS_SUM_W;
localparam integer GBF_HL_EMAX_LSB = GBF_HL_EMIN_LSB + GBF_HS_ENERGY_W;
localparam integer GBF_HL_SAT_LSB = GBF_HL_EMAX_LSB + GBF_HS_ENERGY_W;
localparam integer GBF_HL_STUCK_LSB = GBF_HL_SAT_LSB + GBF_HS_SAT_W;
localparam integer GBF_HL_W = GBF_HL_STUCK_LSB + GBF_RAW_W;
