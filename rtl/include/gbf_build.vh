// Build parameters
`ifndef GBF_BUILD_VH
`define GBF_BUILD_VH

`ifndef GBF_ARRAY_ROWS
`define GBF_ARRAY_ROWS 32
`endif
`ifndef GBF_ARRAY_COLS
`define GBF_ARRAY_COLS 32
`endif
`ifndef GBF_WIN_DEPTH
`define GBF_WIN_DEPTH 512
`endif

// Sizes usable in port declarations
`define GBF_N_CH (`GBF_ARRAY_ROWS * `GBF_ARRAY_COLS)
`define GBF_PORTS (`GBF_N_CH / 64)
`define GBF_D_W ($clog2(`GBF_WIN_DEPTH))
`define GBF_RD_INDEX_W (`GBF_D_W + 1)

// Link words and window
`define GBF_CH_PER_PORT 64
`define GBF_SMP_PER_WORD 8
`define GBF_LNK_W 112
`define GBF_WORD_GROUP_W 3
`define GBF_IDX_W 14
`define GBF_COMMIT_W 15
`define GBF_SLOT_W 9
`define GBF_SLOTS_W 10
`define GBF_SKEW_W 8
`define GBF_EVT_ID_W 8
`define GBF_REC_W 44
`define GBF_REC_TYPE_W 8
`define GBF_REC_INDEX_W 12
`define GBF_REC_DETAIL_W 16
`define GBF_UNIT_W 4
`define GBF_LINK_SEL_W 4
`define GBF_LINK_STAT_W 16
`define GBF_LANE_W 3

// Table load port and table errors
`define GBF_TBL_SEL_W 4
`define GBF_TBL_ADDR_W 18
`define GBF_TBL_DATA_W 32
`define GBF_TBL_ERR_W 16
`define GBF_PORT_CH_W 6
`define GBF_TGC_ADDR_W 9
`define GBF_TGC_W 16
`define GBF_TABLES 8
`define GBF_CRC_W 32
`define GBF_SBE_COUNT_W 8
`define GBF_APOD_SBE_W 4

// Events, lines and focal points
`define GBF_ORIGIN_W 6
`define GBF_ORIGIN_ADDR_W 8
`define GBF_ORIGIN_WORD_W 31
`define GBF_ANGLE_W 6
`define GBF_ANGLE_WORD_W 32
`define GBF_LINE_W 7
`define GBF_LINES_W 8
`define GBF_NAPPE_W 9
`define GBF_NAPPES_W 10
`define GBF_STEP_W 13
`define GBF_SPAN_W 11
`define GBF_LO0_W 13
`define GBF_RADIUS_W 16
`define GBF_RADIUS_STEP_W 12
`define GBF_PITCH_W 16
`define GBF_FNUM_W 8
`define GBF_Q4_W 18
`define GBF_STEER_W 16
`define GBF_REF_W 16
`define GBF_ROW_SLOT_W 2
`define GBF_CMP_ROOM_W 11
`define GBF_COUNT_W 32

// Volume configuration
`define GBF_MODE_W 2
`define GBF_OP_W 2
`define GBF_ZONE_W 2
`define GBF_PASS_W 5
`define GBF_EVENTS_W 9
`define GBF_EVENT_W 8
`define GBF_MAX_EVENTS 256
`define GBF_GROUP_W 8
`define GBF_MAX_GROUPS 256
`define GBF_GROUP_ROW_W 26
`define GBF_VOL_W 16
`define GBF_VOL_RING_W 3
`define GBF_VOL_LOW_W 8
`define GBF_GRID_W 14
`define GBF_PLANES_W 14
`define GBF_PLANES_CHECK_W 12
`define GBF_TRIG_TIMEOUT_W 24
`define GBF_EVT_TIMEOUT_W 32
`define GBF_CE_W 5
`define GBF_SEQ_REC_COUNT_W 2

// Live view geometry
`define GBF_LV_SCALE_W 16
`define GBF_LV_POS_W 24
`define GBF_LV_PIXEL_W 16
`define GBF_LV_ANGLE_W 19

// Channel health
`define GBF_HLTH_CFG_W 97
`define GBF_HLTH_LIMITS_W 111
`define GBF_HLTH_STAT_W 97
`define GBF_HLTH_REASONS 6
`define GBF_HLTH_MAIN_ADDR_W 4
`define GBF_HLTH_PAIR_LANES (2 * `GBF_SMP_PER_WORD)
`define GBF_HLTH_LOST_W 5

// Memory writer
`define GBF_CMP_BLOCK_W 24
`define GBF_CMP_OFFSET_W 16
`define GBF_CMP_BYTE_W 8
`define GBF_CMP_SLOT_W 2
`define GBF_CMP_BEATS 16
`define GBF_CMP_BEAT_W 4
`define GBF_CMP_BUF_ADDR_W 6
`define GBF_CMP_ENTRY_W 4
`define GBF_CMP_QUEUE_W 4
`define GBF_CMP_ISSUE_STATE_W 2
`define GBF_CMP_KIND_W 2
`define GBF_CMP_MRG_ADDR_W 8
`define GBF_CMP_PHASE_W 2
`define GBF_CMP_RECORD_SEL_W 2

// Sum, envelope and voxels
`define GBF_WSMP_W 18
`define GBF_WCODE_W 24
`define GBF_SUM_W 28
`define GBF_WSUM_W 26
`define GBF_NINC_W 11
`define GBF_RECIP_INDEX_W 9
`define GBF_RECIP_W 11
`define GBF_ENV_SHIFT_W 4
`define GBF_FIR_TAPS 8
`define GBF_TAP_W 16
`define GBF_ENV_IN_W 18
`define GBF_LOG2_INDEX_W 6
`define GBF_LOG2_W 7
`define GBF_IQ_W 20
`define GBF_LOG_GAIN_W 16
`define GBF_LOG_OFFSET_W 32
`define GBF_VOX_W 8

// Bus interfaces
`define GBF_AXIL_ADDR_W 12
`define GBF_AXIL_DATA_W 32
`define GBF_AXI_ID_W 4
`define GBF_AXI_ADDR_W 32
`define GBF_AXI_DATA_W 128
`define GBF_AXI_LEN_W 8
`define GBF_AXI_SIZE_W 3
`define GBF_AXI_BURST_W 2
`define GBF_AXI_CACHE_W 4
`define GBF_AXI_PROT_W 3
`define GBF_AXI_RESP_W 2

// Live view and register file ports
`define GBF_LV_LINE_W 6
`define GBF_LV_LINES_W 7
`define GBF_LV_MAX_LINES 64
`define GBF_LV_FRAC_W 8
`define GBF_LV_TAG_W 4
`define GBF_LV_COORD_W 27
`define GBF_LV_COUNT_W 16
`define GBF_FAULT_W 64
`define GBF_FAULT_COUNT_W 6
`define GBF_FAULT_LOST_W 16

`endif
