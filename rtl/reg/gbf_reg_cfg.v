// Shadow and working register sets
`include "gbf_build.vh"

module gbf_reg_cfg (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                reg_shadow_we,
    input  wire [        `GBF_AXIL_ADDR_W-1:0] reg_wr_addr,
    input  wire [        `GBF_AXIL_DATA_W-1:0] reg_w_data,
    input  wire [        `GBF_AXIL_DATA_W-1:0] reg_wr_mask,
    input  wire [        `GBF_AXIL_ADDR_W-1:0] reg_rd_addr,
    output reg  [        `GBF_AXIL_DATA_W-1:0] reg_shadow_value,
    input  wire                                seq_swap,
    output wire [             `GBF_MODE_W-1:0] cfg_mode,
    output wire [               `GBF_OP_W-1:0] cfg_op,
    output wire [             `GBF_ZONE_W-1:0] cfg_zone,
    output wire [             `GBF_PASS_W-1:0] cfg_passes,
    output wire [           `GBF_EVENTS_W-1:0] cfg_events,
    output wire [            `GBF_LINES_W-1:0] cfg_lines,
    output wire [           `GBF_NAPPES_W-1:0] cfg_nappes,
    output wire [              `GBF_IDX_W-1:0] cfg_samples,
    output wire [             `GBF_STEP_W-1:0] cfg_step,
    output wire [             `GBF_SPAN_W-1:0] cfg_span,
    output wire [           `GBF_RADIUS_W-1:0] cfg_r0,
    output wire [      `GBF_RADIUS_STEP_W-1:0] cfg_dr,
    output wire [            `GBF_PITCH_W-1:0] cfg_pitch,
    output wire [             `GBF_FNUM_W-1:0] cfg_fnum,
    output wire [             `GBF_SKEW_W-1:0] cfg_skew,
    output wire [        `GBF_ENV_SHIFT_W-1:0] cfg_env_shift,
    output wire [         `GBF_LOG_GAIN_W-1:0] cfg_log_gain,
    output wire [       `GBF_LOG_OFFSET_W-1:0] cfg_log_offset,
    output wire [         `GBF_AXI_ADDR_W-1:0] cfg_vol_base,
    output wire [         `GBF_AXI_ADDR_W-1:0] cfg_vol_stride,
    output wire [         `GBF_VOL_RING_W-1:0] cfg_vol_ring,
    output wire [     `GBF_TRIG_TIMEOUT_W-1:0] cfg_trig_timeout,
    output wire [      `GBF_EVT_TIMEOUT_W-1:0] cfg_evt_timeout,
    output wire [             `GBF_GRID_W-1:0] cfg_grid,
    output wire [           `GBF_PLANES_W-1:0] cfg_planes,
    output wire [`GBF_FIR_TAPS*`GBF_TAP_W-1:0] cfg_fir_i,
    output wire [`GBF_FIR_TAPS*`GBF_TAP_W-1:0] cfg_fir_q,
    output wire [               `GBF_N_CH-1:0] cfg_chmask,
    output wire [         `GBF_HLTH_CFG_W-1:0] cfg_hlth
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_regs.vh"

  localparam integer DATA_W = `GBF_AXIL_DATA_W;
  localparam integer ADDR_W = `GBF_AXIL_ADDR_W;
  localparam integer FIR_W = `GBF_FIR_TAPS * `GBF_TAP_W;
  localparam integer FIR_WORDS = FIR_W / DATA_W;
  localparam integer FIR_PAGE_LSB = 4;
  localparam integer FIR_WORD_W = 2;
  localparam integer WORD_LSB = 2;
  localparam integer MASK_WORD_W = 5;
  localparam integer MASK_PAGE_LSB = WORD_LSB + MASK_WORD_W;
  localparam integer CHMASK_WORDS = GBF_N_CH / DATA_W;
  localparam integer MODE_OP_LSB = `GBF_MODE_W;
  localparam integer MODE_ZONE_LSB = MODE_OP_LSB + `GBF_OP_W;
  localparam integer MODE_LOW_W = MODE_ZONE_LSB + `GBF_ZONE_W;
  localparam integer MODE_PASS_LSB = 8;
  localparam integer GRID_EL_LSB = 8;
  localparam integer HLTH_START_LSB = 4;
  localparam [DATA_W-1:0] ONES = {DATA_W{1'b1}};

  // Field masks of the shadow registers
  localparam [DATA_W-1:0] MASK_MODE = (~(ONES << `GBF_PASS_W) << MODE_PASS_LSB) |
      ~(ONES << MODE_LOW_W);
  localparam [DATA_W-1:0] MASK_EVENTS = ~(ONES << `GBF_EVENTS_W);
  localparam [DATA_W-1:0] MASK_LINES = ~(ONES << `GBF_LINES_W);
  localparam [DATA_W-1:0] MASK_NAPPES = ~(ONES << `GBF_NAPPES_W);
  localparam [DATA_W-1:0] MASK_SAMPLES = ~(ONES << `GBF_IDX_W);
  localparam [DATA_W-1:0] MASK_STEP = ~(ONES << `GBF_STEP_W);
  localparam [DATA_W-1:0] MASK_SPAN = ~(ONES << `GBF_SPAN_W);
  localparam [DATA_W-1:0] MASK_R0 = ~(ONES << `GBF_RADIUS_W);
  localparam [DATA_W-1:0] MASK_DR = ~(ONES << `GBF_RADIUS_STEP_W);
  localparam [DATA_W-1:0] MASK_PITCH = ~(ONES << `GBF_PITCH_W);
  localparam [DATA_W-1:0] MASK_FNUM = ~(ONES << `GBF_FNUM_W);
  localparam [DATA_W-1:0] MASK_SKEW = ~(ONES << `GBF_SKEW_W);
  localparam [DATA_W-1:0] MASK_ENV_SHIFT = ~(ONES << `GBF_ENV_SHIFT_W);
  localparam [DATA_W-1:0] MASK_LOG_GAIN = ~(ONES << `GBF_LOG_GAIN_W);
  localparam [DATA_W-1:0] MASK_ALL = ONES;
  localparam [DATA_W-1:0] MASK_RING = ~(ONES << `GBF_VOL_RING_W);
  localparam [DATA_W-1:0] MASK_TRIG = ~(ONES << `GBF_TRIG_TIMEOUT_W);
  localparam [DATA_W-1:0] MASK_GRID = (~(ONES << `GBF_LINE_W) << GRID_EL_LSB) |
      ~(ONES << `GBF_LINE_W);
  localparam [DATA_W-1:0] MASK_PLANES = (~(ONES << `GBF_LV_LINE_W) << GBF_PLANES_EL_LSB) |
      (~(ONES << `GBF_LV_LINE_W) << GBF_PLANES_AZ_LSB);
  localparam [DATA_W-1:0] MASK_HLTH_WINDOW = ~(ONES << GBF_HC_K_W);
  localparam [DATA_W-1:0] MASK_HLTH_START = ~(ONES << GBF_SLOT_W) << HLTH_START_LSB;
  localparam [DATA_W-1:0] MASK_HLTH_MEAN = ~(ONES << GBF_HC_MEAN_W);
  localparam [DATA_W-1:0] MASK_HLTH_ENERGY = ~(ONES << GBF_HC_ENERGY_W);
  localparam [DATA_W-1:0] MASK_HLTH_SAT = ~(ONES << GBF_HS_SAT_W);
  localparam [DATA_W-1:0] MASK_HLTH_STUCK = ~(ONES << GBF_RAW_W);

  integer word;
  integer read_word;

  // Merge the written bytes into a register value
  function [`GBF_AXIL_DATA_W-1:0] merge;
    input [`GBF_AXIL_DATA_W-1:0] old;
    input [`GBF_AXIL_DATA_W-1:0] data;
    input [`GBF_AXIL_DATA_W-1:0] mask;
    input [`GBF_AXIL_DATA_W-1:0] field;
    begin
      merge = ((old & ~mask) | (data & mask)) & field;
    end
  endfunction

  // Find the filter and channel mask words
  wire reg_wr_fir_i = reg_wr_addr[ADDR_W-1:FIR_PAGE_LSB] == GBF_R_FIR_I[ADDR_W-1:FIR_PAGE_LSB];
  wire reg_wr_fir_q = reg_wr_addr[ADDR_W-1:FIR_PAGE_LSB] == GBF_R_FIR_Q[ADDR_W-1:FIR_PAGE_LSB];
  wire reg_wr_chmask = reg_wr_addr[ADDR_W-1:MASK_PAGE_LSB] == GBF_R_CHMASK[ADDR_W-1:MASK_PAGE_LSB];
  wire reg_rd_fir_i = reg_rd_addr[ADDR_W-1:FIR_PAGE_LSB] == GBF_R_FIR_I[ADDR_W-1:FIR_PAGE_LSB];
  wire reg_rd_fir_q = reg_rd_addr[ADDR_W-1:FIR_PAGE_LSB] == GBF_R_FIR_Q[ADDR_W-1:FIR_PAGE_LSB];
  wire reg_rd_chmask = reg_rd_addr[ADDR_W-1:MASK_PAGE_LSB] == GBF_R_CHMASK[ADDR_W-1:MASK_PAGE_LSB];

  // Shadow set
  reg [DATA_W-1:0] shd_mode;
  reg [DATA_W-1:0] shd_events;
  reg [DATA_W-1:0] shd_lines;
  reg [DATA_W-1:0] shd_nappes;
  reg [DATA_W-1:0] shd_samples;
  reg [DATA_W-1:0] shd_step;
  reg [DATA_W-1:0] shd_span;
  reg [DATA_W-1:0] shd_r0;
  reg [DATA_W-1:0] shd_dr;
  reg [DATA_W-1:0] shd_pitch;
  reg [DATA_W-1:0] shd_fnum;
  reg [DATA_W-1:0] shd_skew;
  reg [DATA_W-1:0] shd_env_shift;
  reg [DATA_W-1:0] shd_log_gain;
  reg [DATA_W-1:0] shd_log_offset;
  reg [DATA_W-1:0] shd_vol_base;
  reg [DATA_W-1:0] shd_vol_stride;
  reg [DATA_W-1:0] shd_vol_ring;
  reg [DATA_W-1:0] shd_trig_timeout;
  reg [DATA_W-1:0] shd_evt_timeout;
  reg [DATA_W-1:0] shd_grid;
  reg [DATA_W-1:0] shd_planes;
  reg [FIR_W-1:0] shd_fir_i;
  reg [FIR_W-1:0] shd_fir_q;
  reg [GBF_N_CH-1:0] shd_chmask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_mode <= {DATA_W{1'b0}};
      shd_events <= {DATA_W{1'b0}};
      shd_lines <= {DATA_W{1'b0}};
      shd_nappes <= {DATA_W{1'b0}};
      shd_samples <= {DATA_W{1'b0}};
      shd_step <= {DATA_W{1'b0}};
      shd_span <= {DATA_W{1'b0}};
      shd_r0 <= {DATA_W{1'b0}};
      shd_dr <= {DATA_W{1'b0}};
      shd_pitch <= {DATA_W{1'b0}};
      shd_fnum <= {DATA_W{1'b0}};
      shd_skew <= {DATA_W{1'b0}};
      shd_env_shift <= {DATA_W{1'b0}};
      shd_log_gain <= {DATA_W{1'b0}};
      shd_log_offset <= {DATA_W{1'b0}};
      shd_vol_base <= {DATA_W{1'b0}};
      shd_vol_stride <= {DATA_W{1'b0}};
      shd_vol_ring <= {DATA_W{1'b0}};
      shd_trig_timeout <= {DATA_W{1'b0}};
      shd_evt_timeout <= {DATA_W{1'b0}};
      shd_grid <= {DATA_W{1'b0}};
      shd_planes <= {DATA_W{1'b0}};
      shd_fir_i <= {FIR_W{1'b0}};
      shd_fir_q <= {FIR_W{1'b0}};
      shd_chmask <= {GBF_N_CH{1'b0}};
    end else if (reg_shadow_we) begin
      case (reg_wr_addr)
        GBF_R_MODE: shd_mode <= merge(shd_mode, reg_w_data, reg_wr_mask, MASK_MODE);
        GBF_R_EVENTS: shd_events <= merge(shd_events, reg_w_data, reg_wr_mask, MASK_EVENTS);
        GBF_R_LINES: shd_lines <= merge(shd_lines, reg_w_data, reg_wr_mask, MASK_LINES);
        GBF_R_NAPPES: shd_nappes <= merge(shd_nappes, reg_w_data, reg_wr_mask, MASK_NAPPES);
        GBF_R_SAMPLES: shd_samples <= merge(shd_samples, reg_w_data, reg_wr_mask, MASK_SAMPLES);
        GBF_R_STEP: shd_step <= merge(shd_step, reg_w_data, reg_wr_mask, MASK_STEP);
        GBF_R_SPAN: shd_span <= merge(shd_span, reg_w_data, reg_wr_mask, MASK_SPAN);
        GBF_R_NAPPE_R0: shd_r0 <= merge(shd_r0, reg_w_data, reg_wr_mask, MASK_R0);
        GBF_R_NAPPE_DR: shd_dr <= merge(shd_dr, reg_w_data, reg_wr_mask, MASK_DR);
        GBF_R_PITCH: shd_pitch <= merge(shd_pitch, reg_w_data, reg_wr_mask, MASK_PITCH);
        GBF_R_FNUM: shd_fnum <= merge(shd_fnum, reg_w_data, reg_wr_mask, MASK_FNUM);
        GBF_R_SKEW: shd_skew <= merge(shd_skew, reg_w_data, reg_wr_mask, MASK_SKEW);
        GBF_R_ENV_SHIFT:
        shd_env_shift <= merge(shd_env_shift, reg_w_data, reg_wr_mask, MASK_ENV_SHIFT);
        GBF_R_LOG_GAIN: shd_log_gain <= merge(shd_log_gain, reg_w_data, reg_wr_mask, MASK_LOG_GAIN);
        GBF_R_LOG_OFFSET:
        shd_log_offset <= merge(shd_log_offset, reg_w_data, reg_wr_mask, MASK_ALL);
        GBF_R_VOL_BASE: shd_vol_base <= merge(shd_vol_base, reg_w_data, reg_wr_mask, MASK_ALL);
        GBF_R_VOL_STRIDE:
        shd_vol_stride <= merge(shd_vol_stride, reg_w_data, reg_wr_mask, MASK_ALL);
        GBF_R_VOL_RING: shd_vol_ring <= merge(shd_vol_ring, reg_w_data, reg_wr_mask, MASK_RING);
        GBF_R_TRIG_TIMEOUT:
        shd_trig_timeout <= merge(shd_trig_timeout, reg_w_data, reg_wr_mask, MASK_TRIG);
        GBF_R_EVT_TIMEOUT:
        shd_evt_timeout <= merge(shd_evt_timeout, reg_w_data, reg_wr_mask, MASK_ALL);
        GBF_R_GRID: shd_grid <= merge(shd_grid, reg_w_data, reg_wr_mask, MASK_GRID);
        GBF_R_PLANES: shd_planes <= merge(shd_planes, reg_w_data, reg_wr_mask, MASK_PLANES);
        default: begin
          for (word = 0; word < FIR_WORDS; word = word + 1) begin
            if (reg_wr_fir_i && reg_wr_addr[WORD_LSB+:FIR_WORD_W] == word[FIR_WORD_W-1:0]) begin
              shd_fir_i[DATA_W*word+:DATA_W] <=
                  merge(shd_fir_i[DATA_W*word+:DATA_W], reg_w_data, reg_wr_mask, MASK_ALL);
            end
            if (reg_wr_fir_q && reg_wr_addr[WORD_LSB+:FIR_WORD_W] == word[FIR_WORD_W-1:0]) begin
              shd_fir_q[DATA_W*word+:DATA_W] <=
                  merge(shd_fir_q[DATA_W*word+:DATA_W], reg_w_data, reg_wr_mask, MASK_ALL);
            end
          end
          for (word = 0; word < CHMASK_WORDS; word = word + 1) begin
            if (reg_wr_chmask && reg_wr_addr[WORD_LSB+:MASK_WORD_W] == word[MASK_WORD_W-1:0]) begin
              shd_chmask[DATA_W*word+:DATA_W] <=
                  merge(shd_chmask[DATA_W*word+:DATA_W], reg_w_data, reg_wr_mask, MASK_ALL);
            end
          end
        end
      endcase
    end
  end

  // Channel health thresholds, shadow and working copies
  reg [  DATA_W-1:0] shd_hlth_window;
  reg [  DATA_W-1:0] shd_hlth_start;
  reg [  DATA_W-1:0] shd_hlth_mean_max;
  reg [  DATA_W-1:0] shd_hlth_energy_min;
  reg [  DATA_W-1:0] shd_hlth_energy_max;
  reg [  DATA_W-1:0] shd_hlth_sat_max;
  reg [  DATA_W-1:0] shd_hlth_stuck_check;
  reg [GBF_HC_W-1:0] wrk_hlth;
  reg [  DATA_W-1:0] hlth_shadow_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_hlth_window <= {DATA_W{1'b0}};
      shd_hlth_start <= {DATA_W{1'b0}};
      shd_hlth_mean_max <= {DATA_W{1'b0}};
      shd_hlth_energy_min <= {DATA_W{1'b0}};
      shd_hlth_energy_max <= {DATA_W{1'b0}};
      shd_hlth_sat_max <= {DATA_W{1'b0}};
      shd_hlth_stuck_check <= {DATA_W{1'b0}};
    end else if (reg_shadow_we) begin
      case (reg_wr_addr)
        GBF_R_HLTH_WINDOW:
        shd_hlth_window <= merge(shd_hlth_window, reg_w_data, reg_wr_mask, MASK_HLTH_WINDOW);
        GBF_R_HLTH_START:
        shd_hlth_start <= merge(shd_hlth_start, reg_w_data, reg_wr_mask, MASK_HLTH_START);
        GBF_R_HLTH_MEAN_MAX:
        shd_hlth_mean_max <= merge(shd_hlth_mean_max, reg_w_data, reg_wr_mask, MASK_HLTH_MEAN);
        GBF_R_HLTH_ENERGY_MIN:
        shd_hlth_energy_min <= merge(
            shd_hlth_energy_min, reg_w_data, reg_wr_mask, MASK_HLTH_ENERGY
        );
        GBF_R_HLTH_ENERGY_MAX:
        shd_hlth_energy_max <= merge(
            shd_hlth_energy_max, reg_w_data, reg_wr_mask, MASK_HLTH_ENERGY
        );
        GBF_R_HLTH_SAT_MAX:
        shd_hlth_sat_max <= merge(shd_hlth_sat_max, reg_w_data, reg_wr_mask, MASK_HLTH_SAT);
        GBF_R_HLTH_STUCK_CHECK:
        shd_hlth_stuck_check <= merge(
            shd_hlth_stuck_check, reg_w_data, reg_wr_mask, MASK_HLTH_STUCK
        );
        default: ;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrk_hlth <= {GBF_HC_W{1'b0}};
    end else if (seq_swap) begin
      wrk_hlth <= {
        shd_hlth_stuck_check[GBF_RAW_W-1:0],
        shd_hlth_sat_max[GBF_HS_SAT_W-1:0],
        shd_hlth_energy_max[GBF_HC_ENERGY_W-1:0],
        shd_hlth_energy_min[GBF_HC_ENERGY_W-1:0],
        shd_hlth_mean_max[GBF_HC_MEAN_W-1:0],
        shd_hlth_start[HLTH_START_LSB+:GBF_SLOT_W],
        shd_hlth_window[GBF_HC_K_W-1:0]
      };
    end
  end

  always @(*) begin
    case (reg_rd_addr)
      GBF_R_HLTH_WINDOW: hlth_shadow_value = shd_hlth_window;
      GBF_R_HLTH_START: hlth_shadow_value = shd_hlth_start;
      GBF_R_HLTH_MEAN_MAX: hlth_shadow_value = shd_hlth_mean_max;
      GBF_R_HLTH_ENERGY_MIN: hlth_shadow_value = shd_hlth_energy_min;
      GBF_R_HLTH_ENERGY_MAX: hlth_shadow_value = shd_hlth_energy_max;
      GBF_R_HLTH_SAT_MAX: hlth_shadow_value = shd_hlth_sat_max;
      GBF_R_HLTH_STUCK_CHECK: hlth_shadow_value = shd_hlth_stuck_check;
      default: hlth_shadow_value = {DATA_W{1'b0}};
    endcase
  end

  assign cfg_hlth = wrk_hlth;

  // Working set, copied in the clock after the swap
  reg [`GBF_MODE_W-1:0] wrk_mode;
  reg [`GBF_OP_W-1:0] wrk_op;
  reg [`GBF_ZONE_W-1:0] wrk_zone;
  reg [`GBF_PASS_W-1:0] wrk_passes;
  reg [`GBF_EVENTS_W-1:0] wrk_events;
  reg [`GBF_LINES_W-1:0] wrk_lines;
  reg [`GBF_NAPPES_W-1:0] wrk_nappes;
  reg [`GBF_IDX_W-1:0] wrk_samples;
  reg [`GBF_STEP_W-1:0] wrk_step;
  reg [`GBF_SPAN_W-1:0] wrk_span;
  reg [`GBF_RADIUS_W-1:0] wrk_r0;
  reg [`GBF_RADIUS_STEP_W-1:0] wrk_dr;
  reg [`GBF_PITCH_W-1:0] wrk_pitch;
  reg [`GBF_FNUM_W-1:0] wrk_fnum;
  reg [`GBF_SKEW_W-1:0] wrk_skew;
  reg [`GBF_ENV_SHIFT_W-1:0] wrk_env_shift;
  reg [`GBF_LOG_GAIN_W-1:0] wrk_log_gain;
  reg [`GBF_LOG_OFFSET_W-1:0] wrk_log_offset;
  reg [`GBF_AXI_ADDR_W-1:0] wrk_vol_base;
  reg [`GBF_AXI_ADDR_W-1:0] wrk_vol_stride;
  reg [`GBF_VOL_RING_W-1:0] wrk_vol_ring;
  reg [`GBF_TRIG_TIMEOUT_W-1:0] wrk_trig_timeout;
  reg [`GBF_EVT_TIMEOUT_W-1:0] wrk_evt_timeout;
  reg [`GBF_GRID_W-1:0] wrk_grid;
  reg [`GBF_PLANES_W-1:0] wrk_planes;
  reg [FIR_W-1:0] wrk_fir_i;
  reg [FIR_W-1:0] wrk_fir_q;
  reg [GBF_N_CH-1:0] wrk_chmask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrk_mode <= {`GBF_MODE_W{1'b0}};
      wrk_op <= {`GBF_OP_W{1'b0}};
      wrk_zone <= {`GBF_ZONE_W{1'b0}};
      wrk_passes <= {`GBF_PASS_W{1'b0}};
      wrk_events <= {`GBF_EVENTS_W{1'b0}};
      wrk_lines <= {`GBF_LINES_W{1'b0}};
      wrk_nappes <= {`GBF_NAPPES_W{1'b0}};
      wrk_samples <= {`GBF_IDX_W{1'b0}};
      wrk_step <= {`GBF_STEP_W{1'b0}};
      wrk_span <= {`GBF_SPAN_W{1'b0}};
      wrk_r0 <= {`GBF_RADIUS_W{1'b0}};
      wrk_dr <= {`GBF_RADIUS_STEP_W{1'b0}};
      wrk_pitch <= {`GBF_PITCH_W{1'b0}};
      wrk_fnum <= {`GBF_FNUM_W{1'b0}};
      wrk_skew <= {`GBF_SKEW_W{1'b0}};
      wrk_env_shift <= {`GBF_ENV_SHIFT_W{1'b0}};
      wrk_log_gain <= {`GBF_LOG_GAIN_W{1'b0}};
      wrk_log_offset <= {`GBF_LOG_OFFSET_W{1'b0}};
      wrk_vol_base <= {`GBF_AXI_ADDR_W{1'b0}};
      wrk_vol_stride <= {`GBF_AXI_ADDR_W{1'b0}};
      wrk_vol_ring <= {`GBF_VOL_RING_W{1'b0}};
      wrk_trig_timeout <= {`GBF_TRIG_TIMEOUT_W{1'b0}};
      wrk_evt_timeout <= {`GBF_EVT_TIMEOUT_W{1'b0}};
      wrk_grid <= {`GBF_GRID_W{1'b0}};
      wrk_planes <= {`GBF_PLANES_W{1'b0}};
      wrk_fir_i <= {FIR_W{1'b0}};
      wrk_fir_q <= {FIR_W{1'b0}};
      wrk_chmask <= {GBF_N_CH{1'b0}};
    end else if (seq_swap) begin
      wrk_mode <= shd_mode[0+:`GBF_MODE_W];
      wrk_op <= shd_mode[MODE_OP_LSB+:`GBF_OP_W];
      wrk_zone <= shd_mode[MODE_ZONE_LSB+:`GBF_ZONE_W];
      wrk_passes <= shd_mode[MODE_PASS_LSB+:`GBF_PASS_W];
      wrk_events <= shd_events[`GBF_EVENTS_W-1:0];
      wrk_lines <= shd_lines[`GBF_LINES_W-1:0];
      wrk_nappes <= shd_nappes[`GBF_NAPPES_W-1:0];
      wrk_samples <= shd_samples[`GBF_IDX_W-1:0];
      wrk_step <= shd_step[`GBF_STEP_W-1:0];
      wrk_span <= shd_span[`GBF_SPAN_W-1:0];
      wrk_r0 <= shd_r0[`GBF_RADIUS_W-1:0];
      wrk_dr <= shd_dr[`GBF_RADIUS_STEP_W-1:0];
      wrk_pitch <= shd_pitch[`GBF_PITCH_W-1:0];
      wrk_fnum <= shd_fnum[`GBF_FNUM_W-1:0];
      wrk_skew <= shd_skew[`GBF_SKEW_W-1:0];
      wrk_env_shift <= shd_env_shift[`GBF_ENV_SHIFT_W-1:0];
      wrk_log_gain <= shd_log_gain[`GBF_LOG_GAIN_W-1:0];
      wrk_log_offset <= shd_log_offset;
      wrk_vol_base <= shd_vol_base;
      wrk_vol_stride <= shd_vol_stride;
      wrk_vol_ring <= shd_vol_ring[`GBF_VOL_RING_W-1:0];
      wrk_trig_timeout <= shd_trig_timeout[`GBF_TRIG_TIMEOUT_W-1:0];
      wrk_evt_timeout <= shd_evt_timeout;
      wrk_grid <= {shd_grid[GRID_EL_LSB+:`GBF_LINE_W], shd_grid[0+:`GBF_LINE_W]};
      wrk_planes <= shd_planes[`GBF_PLANES_W-1:0];
      wrk_fir_i <= shd_fir_i;
      wrk_fir_q <= shd_fir_q;
      wrk_chmask <= shd_chmask;
    end
  end

  assign cfg_mode         = wrk_mode;
  assign cfg_op           = wrk_op;
  assign cfg_zone         = wrk_zone;
  assign cfg_passes       = wrk_passes;
  assign cfg_events       = wrk_events;
  assign cfg_lines        = wrk_lines;
  assign cfg_nappes       = wrk_nappes;
  assign cfg_samples      = wrk_samples;
  assign cfg_step         = wrk_step;
  assign cfg_span         = wrk_span;
  assign cfg_r0           = wrk_r0;
  assign cfg_dr           = wrk_dr;
  assign cfg_pitch        = wrk_pitch;
  assign cfg_fnum         = wrk_fnum;
  assign cfg_skew         = wrk_skew;
  assign cfg_env_shift    = wrk_env_shift;
  assign cfg_log_gain     = wrk_log_gain;
  assign cfg_log_offset   = wrk_log_offset;
  assign cfg_vol_base     = wrk_vol_base;
  assign cfg_vol_stride   = wrk_vol_stride;
  assign cfg_vol_ring     = wrk_vol_ring;
  assign cfg_trig_timeout = wrk_trig_timeout;
  assign cfg_evt_timeout  = wrk_evt_timeout;
  assign cfg_grid         = wrk_grid;
  assign cfg_planes       = wrk_planes;
  assign cfg_fir_i        = wrk_fir_i;
  assign cfg_fir_q        = wrk_fir_q;
  assign cfg_chmask       = wrk_chmask;


  // Read back the shadow set
  always @(*) begin
    reg_shadow_value = {DATA_W{1'b0}};
    read_word = 0;
    case (reg_rd_addr)
      GBF_R_MODE: reg_shadow_value = shd_mode;
      GBF_R_EVENTS: reg_shadow_value = shd_events;
      GBF_R_LINES: reg_shadow_value = shd_lines;
      GBF_R_NAPPES: reg_shadow_value = shd_nappes;
      GBF_R_SAMPLES: reg_shadow_value = shd_samples;
      GBF_R_STEP: reg_shadow_value = shd_step;
      GBF_R_SPAN: reg_shadow_value = shd_span;
      GBF_R_NAPPE_R0: reg_shadow_value = shd_r0;
      GBF_R_NAPPE_DR: reg_shadow_value = shd_dr;
      GBF_R_PITCH: reg_shadow_value = shd_pitch;
      GBF_R_FNUM: reg_shadow_value = shd_fnum;
      GBF_R_SKEW: reg_shadow_value = shd_skew;
      GBF_R_ENV_SHIFT: reg_shadow_value = shd_env_shift;
      GBF_R_LOG_GAIN: reg_shadow_value = shd_log_gain;
      GBF_R_LOG_OFFSET: reg_shadow_value = shd_log_offset;
      GBF_R_VOL_BASE: reg_shadow_value = shd_vol_base;
      GBF_R_VOL_STRIDE: reg_shadow_value = shd_vol_stride;
      GBF_R_VOL_RING: reg_shadow_value = shd_vol_ring;
      GBF_R_TRIG_TIMEOUT: reg_shadow_value = shd_trig_timeout;
      GBF_R_EVT_TIMEOUT: reg_shadow_value = shd_evt_timeout;
      GBF_R_GRID: reg_shadow_value = shd_grid;
      GBF_R_PLANES: reg_shadow_value = shd_planes;
      GBF_R_HLTH_WINDOW, GBF_R_HLTH_START, GBF_R_HLTH_MEAN_MAX, GBF_R_HLTH_ENERGY_MIN,
      GBF_R_HLTH_ENERGY_MAX, GBF_R_HLTH_SAT_MAX, GBF_R_HLTH_STUCK_CHECK:
      reg_shadow_value = hlth_shadow_value;
      default: begin
        for (read_word = 0; read_word < FIR_WORDS; read_word = read_word + 1) begin
          if (reg_rd_fir_i && reg_rd_addr[WORD_LSB+:FIR_WORD_W] == read_word[FIR_WORD_W-1:0])
            reg_shadow_value = shd_fir_i[DATA_W*read_word+:DATA_W];
          if (reg_rd_fir_q && reg_rd_addr[WORD_LSB+:FIR_WORD_W] == read_word[FIR_WORD_W-1:0])
            reg_shadow_value = shd_fir_q[DATA_W*read_word+:DATA_W];
        end
        for (read_word = 0; read_word < CHMASK_WORDS; read_word = read_word + 1) begin
          if (reg_rd_chmask && reg_rd_addr[WORD_LSB+:MASK_WORD_W] == read_word[MASK_WORD_W-1:0])
            reg_shadow_value = shd_chmask[DATA_W*read_word+:DATA_W];
        end
      end
    endcase
  end

endmodule
