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
localparam integer GBF_Q4_FRAC_W = 4;
localparam integer GBF_TRIG_W = 16;
localparam integer GBF_TRIG_FRAC_W = 14;
localparam integer GBF_PITCH_FRAC_W = 12;
localparam integer GBF_STEER_FRAC_W = 11;
localparam integer GBF_AP_G_FRAC_W = 20;
localparam integer GBF_AP_SHIFT = 18;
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
localparam integer GBF_TABLES = `GBF_TABLES;
localparam integer GBF_TBL_ADDR_W = `GBF_TBL_ADDR_W;

// Record bus from a unit: {type, index, event ID, detail}
localparam integer GBF_REC_W = `GBF_REC_W;
localparam integer GBF_REC_TYPE_W = `GBF_REC_TYPE_W;
localparam integer GBF_REC_INDEX_W = `GBF_REC_INDEX_W;
localparam integer GBF_REC_EVT_W = `GBF_EVT_ID_W;
localparam integer GBF_REC_DETAIL_W = `GBF_REC_DETAIL_W;
localparam integer GBF_REC_DETAIL_LSB = 0;
localparam integer GBF_REC_EVT_LSB = GBF_REC_DETAIL_LSB + GBF_REC_DETAIL_W;
localparam integer GBF_REC_INDEX_LSB = GBF_REC_EVT_LSB + GBF_REC_EVT_W;
localparam integer GBF_REC_TYPE_LSB = GBF_REC_INDEX_LSB + GBF_REC_INDEX_W;

// AXI4 burst fields and response bits
localparam [`GBF_AXI_LEN_W-1:0] GBF_AXI_LEN_16 = 8'd15;
localparam [`GBF_AXI_SIZE_W-1:0] GBF_AXI_SIZE_16B = 3'd4;
localparam [`GBF_AXI_BURST_W-1:0] GBF_AXI_BURST_INCR = 2'b01;
localparam [`GBF_AXI_CACHE_W-1:0] GBF_AXI_CACHE_BUFFERABLE = 4'b0011;
localparam [`GBF_AXI_PROT_W-1:0] GBF_AXI_PROT_DATA = 3'b000;
localparam integer GBF_AXI_RESP_ERR = 1;
localparam integer GBF_AXI_RESP_DEC = 0;
localparam [`GBF_AXI_ID_W-1:0] GBF_CMP_RD_ID = 4'd0;

// Memory writer: volume header words and compounding record
localparam integer GBF_CMP_HDR_WORD_W = 32;
localparam integer GBF_CMP_HDR_MODE_LSB = 8;
localparam integer GBF_CMP_HDR_EVENTS_LSB = 16;
localparam integer GBF_CMP_HDR_NAPPES_LSB = 16;
localparam integer GBF_CMP_HDR_VALID_BEAT = 2;
localparam integer GBF_CMP_RECORD_W = 32;
localparam integer GBF_CMP_RECORD_SUM_W = 13;
localparam integer GBF_CMP_RECORD_LAST_LSB = 1;
localparam integer GBF_CMP_RECORD_EXT_LSB = GBF_CMP_RECORD_LAST_LSB + GBF_VOX_W;
localparam integer GBF_CMP_RECORD_SUM_LSB = GBF_CMP_RECORD_EXT_LSB + GBF_VOX_W;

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
localparam integer GBF_HC_K_W = 4;
localparam integer GBF_HC_K_LSB = 0;
localparam integer GBF_HC_START_LSB = 4;
localparam integer GBF_HC_MEAN_LSB = 13;
localparam integer GBF_HC_EMIN_LSB = 31;
localparam integer GBF_HC_EMAX_LSB = 50;
localparam integer GBF_HC_SAT_LSB = 69;
localparam integer GBF_HC_STUCK_LSB = 83;
localparam integer GBF_HC_W = `GBF_HLTH_CFG_W;
localparam integer GBF_HC_MEAN_W = 18;
localparam integer GBF_HC_ENERGY_W = 19;

// Channel health limits, scaled by the window length
localparam integer GBF_HL_MEAN_LSB = 0;
localparam integer GBF_HL_EMIN_LSB = GBF_HL_MEAN_LSB + GBF_HS_SUM_W;
localparam integer GBF_HL_EMAX_LSB = GBF_HL_EMIN_LSB + GBF_HS_ENERGY_W;
localparam integer GBF_HL_SAT_LSB = GBF_HL_EMAX_LSB + GBF_HS_ENERGY_W;
localparam integer GBF_HL_STUCK_LSB = GBF_HL_SAT_LSB + GBF_HS_SAT_W;
localparam integer GBF_HL_W = GBF_HL_STUCK_LSB + GBF_RAW_W;

// Live view and register file fields
localparam integer GBF_LV_LINE_W = `GBF_LV_LINE_W;
localparam integer GBF_LV_LINES_W = `GBF_LV_LINES_W;
localparam integer GBF_LV_MAX_LINES = `GBF_LV_MAX_LINES;
localparam integer GBF_LV_FRAC_W = `GBF_LV_FRAC_W;
localparam integer GBF_LV_TAG_W = `GBF_LV_TAG_W;
localparam integer GBF_LV_COORD_W = `GBF_LV_COORD_W;
localparam integer GBF_LV_COUNT_W = `GBF_LV_COUNT_W;
localparam integer GBF_LV_POS_FRAC_W = 12;
localparam integer GBF_LV_ANGLE_FRAC_W = 16;
localparam integer GBF_LV_LSCALE_FRAC_W = 8;
localparam integer GBF_LV_NSCALE_FRAC_W = 14;
localparam integer GBF_LV_CORDIC_STEPS = 16;
localparam integer GBF_LV_GAIN_INV = 39797;
localparam integer GBF_LV_GAIN_FRAC_W = 16;
localparam integer GBF_LV_WORD_W = 64;
localparam integer GBF_LV_GEOM_W = 2 * `GBF_ANGLE_W + 2 * `GBF_LINE_W;
localparam integer GBF_LV_GEOM_AZ0_LSB = 0;
localparam integer GBF_LV_GEOM_EL0_LSB = GBF_LV_GEOM_AZ0_LSB + `GBF_ANGLE_W;
localparam integer GBF_LV_GEOM_WIDTH_LSB = GBF_LV_GEOM_EL0_LSB + `GBF_ANGLE_W;
localparam integer GBF_LV_GEOM_HEIGHT_LSB = GBF_LV_GEOM_WIDTH_LSB + `GBF_LINE_W;
localparam integer GBF_LV_ENTRY_W = `GBF_LV_TAG_W + `GBF_VOX_W;
localparam integer GBF_GRID_AZ_LSB = 0;
localparam integer GBF_GRID_EL_LSB = GBF_GRID_AZ_LSB + `GBF_LINE_W;
localparam integer GBF_PLANES_AZ_LSB = 0;
localparam integer GBF_PLANES_EL_LSB = 8;
localparam integer GBF_FAULT_W = `GBF_FAULT_W;
localparam integer GBF_FAULT_COUNT_W = `GBF_FAULT_COUNT_W;
localparam integer GBF_FAULT_LOST_W = `GBF_FAULT_LOST_W;
localparam integer GBF_REG_WORD_W = `GBF_AXIL_ADDR_W - 2;
// Link unit fields
localparam integer GBF_LNK_SLOTS_W = `GBF_SLOTS_W;
localparam integer GBF_LNK_STAT_W = `GBF_LINK_STAT_W;
localparam integer GBF_LNK_SEL_W = `GBF_LINK_SEL_W;
localparam integer GBF_LNK_COUNT_W = `GBF_COUNT_W;
localparam integer GBF_LNK_GROUP_W = `GBF_WORD_GROUP_W;
localparam integer GBF_LNK_SMP_W = 4;
localparam integer GBF_LNK_WORD_W = 8;
localparam integer GBF_LNK_TYPE_W = 4;
localparam integer GBF_LNK_PORT_ID_W = 8;
localparam integer GBF_LNK_CRC_W = 32;
localparam integer GBF_LNK_DL_W = `GBF_SKEW_W + 1;
localparam integer GBF_LNK_REC_TYPE_W = 8;
localparam integer GBF_LNK_REC_INDEX_W = 12;
localparam integer GBF_LNK_REC_DETAIL_W = 16;

// Sequencer tables: load word, stored entry and check bus fields
localparam integer GBF_EVENT_GROUP_LSB = 0;
localparam integer GBF_EVENT_ORIGIN_LSB = 8;
localparam integer GBF_EVENT_ENTRY_W = GBF_EVENT_ORIGIN_LSB + `GBF_ORIGIN_W;
localparam integer GBF_GROUP_WORD_AZ0_LSB = 0;
localparam integer GBF_GROUP_WORD_EL0_LSB = 8;
localparam integer GBF_GROUP_WORD_WIDTH_LSB = 16;
localparam integer GBF_GROUP_WORD_HEIGHT_LSB = 24;
localparam integer GBF_GROUP_AZ0_LSB = 0;
localparam integer GBF_GROUP_EL0_LSB = GBF_GROUP_AZ0_LSB + `GBF_ANGLE_W;
localparam integer GBF_GROUP_WIDTH_LSB = GBF_GROUP_EL0_LSB + `GBF_ANGLE_W;
localparam integer GBF_GROUP_HEIGHT_LSB = GBF_GROUP_WIDTH_LSB + `GBF_LINE_W;
localparam integer GBF_PLANES_CHECK_AZ_LSB = 0;
localparam integer GBF_PLANES_CHECK_EL_LSB = GBF_PLANES_CHECK_AZ_LSB + `GBF_LV_LINE_W;
