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

  localparam integer CHMASK_WORDS = GBF_N_CH / 32;
  localparam integer FIR_WORDS = 4;

  // Field masks of the shadow registers
  localparam [31:0] MASK_MODE = 32'h0000_1F3F;
  localparam [31:0] MASK_EVENTS = 32'h0000_01FF;
  localparam [31:0] MASK_LINES = 32'h0000_00FF;
  localparam [31:0] MASK_NAPPES = 32'h0000_03FF;
  localparam [31:0] MASK_SAMPLES = 32'h0000_3FFF;
  localparam [31:0] MASK_STEP = 32'h0000_1FFF;
  localparam [31:0] MASK_SPAN = 32'h0000_07FF;
  localparam [31:0] MASK_16 = 32'h0000_FFFF;
  localparam [31:0] MASK_DR = 32'h0000_0FFF;
  localparam [31:0] MASK_8 = 32'h0000_00FF;
  localparam [31:0] MASK_ENV_SHIFT = 32'h0000_000F;
  localparam [31:0] MASK_ALL = 32'hFFFF_FFFF;
  localparam [31:0] MASK_RING = 32'h0000_0007;
  localparam [31:0] MASK_TRIG = 32'h00FF_FFFF;
  localparam [31:0] MASK_GRID = 32'h0000_7F7F;
  localparam [31:0] MASK_PLANES = 32'h0000_3F3F;
  localparam [31:0] MASK_HLTH_WINDOW = 32'h0000_000F;
  localparam [31:0] MASK_HLTH_START = 32'h0000_1FF0;
  localparam [31:0] MASK_HLTH_MEAN = 32'h0003_FFFF;
  localparam [31:0] MASK_HLTH_ENERGY = 32'h0007_FFFF;
  localparam [31:0] MASK_HLTH_14 = 32'h0000_3FFF;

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
  wire reg_wr_fir_i = reg_wr_addr[11:4] == GBF_R_FIR_I[11:4];
  wire reg_wr_fir_q = reg_wr_addr[11:4] == GBF_R_FIR_Q[11:4];
  wire reg_wr_chmask = reg_wr_addr[11:7] == GBF_R_CHMASK[11:7];
  wire reg_rd_fir_i = reg_rd_addr[11:4] == GBF_R_FIR_I[11:4];
  wire reg_rd_fir_q = reg_rd_addr[11:4] == GBF_R_FIR_Q[11:4];
  wire reg_rd_chmask = reg_rd_addr[11:7] == GBF_R_CHMASK[11:7];

  // Shadow set
  reg [31:0] shd_mode;
  reg [31:0] shd_events;
  reg [31:0] shd_lines;
  reg [31:0] shd_nappes;
  reg [31:0] shd_samples;
  reg [31:0] shd_step;
  reg [31:0] shd_span;
  reg [31:0] shd_r0;
  reg [31:0] shd_dr;
  reg [31:0] shd_pitch;
  reg [31:0] shd_fnum;
  reg [31:0] shd_skew;
  reg [31:0] shd_env_shift;
  reg [31:0] shd_log_gain;
  reg [31:0] shd_log_offset;
  reg [31:0] shd_vol_base;
  reg [31:0] shd_vol_stride;
  reg [31:0] shd_vol_ring;
  reg [31:0] shd_trig_timeout;
  reg [31:0] shd_evt_timeout;
  reg [31:0] shd_grid;
  reg [31:0] shd_planes;
  reg [127:0] shd_fir_i;
  reg [127:0] shd_fir_q;
  reg [GBF_N_CH-1:0] shd_chmask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_mode <= 32'd0;
      shd_events <= 32'd0;
      shd_lines <= 32'd0;
      shd_nappes <= 32'd0;
      shd_samples <= 32'd0;
      shd_step <= 32'd0;
      shd_span <= 32'd0;
      shd_r0 <= 32'd0;
      shd_dr <= 32'd0;
      shd_pitch <= 32'd0;
      shd_fnum <= 32'd0;
      shd_skew <= 32'd0;
      shd_env_shift <= 32'd0;
      shd_log_gain <= 32'd0;
      shd_log_offset <= 32'd0;
      shd_vol_base <= 32'd0;
      shd_vol_stride <= 32'd0;
      shd_vol_ring <= 32'd0;
      shd_trig_timeout <= 32'd0;
      shd_evt_timeout <= 32'd0;
      shd_grid <= 32'd0;
      shd_planes <= 32'd0;
      shd_fir_i <= 128'd0;
      shd_fir_q <= 128'd0;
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
        GBF_R_NAPPE_R0: shd_r0 <= merge(shd_r0, reg_w_data, reg_wr_mask, MASK_16);
        GBF_R_NAPPE_DR: shd_dr <= merge(shd_dr, reg_w_data, reg_wr_mask, MASK_DR);
        GBF_R_PITCH: shd_pitch <= merge(shd_pitch, reg_w_data, reg_wr_mask, MASK_16);
        GBF_R_FNUM: shd_fnum <= merge(shd_fnum, reg_w_data, reg_wr_mask, MASK_8);
        GBF_R_SKEW: shd_skew <= merge(shd_skew, reg_w_data, reg_wr_mask, MASK_8);
        GBF_R_ENV_SHIFT:
        shd_env_shift <= merge(shd_env_shift, reg_w_data, reg_wr_mask, MASK_ENV_SHIFT);
        GBF_R_LOG_GAIN: shd_log_gain <= merge(shd_log_gain, reg_w_data, reg_wr_mask, MASK_16);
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
            if (reg_wr_fir_i && reg_wr_addr[3:2] == word[1:0]) begin
              shd_fir_i[32*word+:32] <=
                  merge(shd_fir_i[32*word+:32], reg_w_data, reg_wr_mask, MASK_ALL);
            end
            if (reg_wr_fir_q && reg_wr_addr[3:2] == word[1:0]) begin
              shd_fir_q[32*word+:32] <=
                  merge(shd_fir_q[32*word+:32], reg_w_data, reg_wr_mask, MASK_ALL);
            end
          end
          for (word = 0; word < CHMASK_WORDS; word = word + 1) begin
            if (reg_wr_chmask && reg_wr_addr[6:2] == word[4:0]) begin
              shd_chmask[32*word+:32] <=
                  merge(shd_chmask[32*word+:32], reg_w_data, reg_wr_mask, MASK_ALL);
            end
          end
        end
      endcase
    end
  end

  // Channel health thresholds, shadow and working copies
  reg [31:0] shd_hlth_window;
  reg [31:0] shd_hlth_start;
  reg [31:0] shd_hlth_mean_max;
  reg [31:0] shd_hlth_energy_min;
  reg [31:0] shd_hlth_energy_max;
  reg [31:0] shd_hlth_sat_max;
  reg [31:0] shd_hlth_stuck_check;
  reg [GBF_HC_W-1:0] wrk_hlth;
  reg [31:0] hlth_shadow_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shd_hlth_window <= 32'd0;
      shd_hlth_start <= 32'd0;
      shd_hlth_mean_max <= 32'd0;
      shd_hlth_energy_min <= 32'd0;
      shd_hlth_energy_max <= 32'd0;
      shd_hlth_sat_max <= 32'd0;
      shd_hlth_stuck_check <= 32'd0;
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
        shd_hlth_sat_max <= merge(shd_hlth_sat_max, reg_w_data, reg_wr_mask, MASK_HLTH_14);
        GBF_R_HLTH_STUCK_CHECK:
        shd_hlth_stuck_check <= merge(shd_hlth_stuck_check, reg_w_data, reg_wr_mask, MASK_HLTH_14);
        default: ;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrk_hlth <= {GBF_HC_W{1'b0}};
    end else if (seq_swap) begin
      wrk_hlth <= {
        shd_hlth_stuck_check[13:0],
        shd_hlth_sat_max[13:0],
        shd_hlth_energy_max[18:0],
        shd_hlth_energy_min[18:0],
        shd_hlth_mean_max[17:0],
        shd_hlth_start[12:4],
        shd_hlth_window[3:0]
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
      default: hlth_shadow_value = 32'd0;
    endcase
  end

  assign cfg_hlth = wrk_hlth;

  // Working set, copied in the clock after the swap
  reg [1:0] wrk_mode;
  reg [1:0] wrk_op;
  reg [1:0] wrk_zone;
  reg [4:0] wrk_passes;
  reg [8:0] wrk_events;
  reg [7:0] wrk_lines;
  reg [9:0] wrk_nappes;
  reg [13:0] wrk_samples;
  reg [12:0] wrk_step;
  reg [10:0] wrk_span;
  reg [15:0] wrk_r0;
  reg [11:0] wrk_dr;
  reg [15:0] wrk_pitch;
  reg [7:0] wrk_fnum;
  reg [7:0] wrk_skew;
  reg [3:0] wrk_env_shift;
  reg [15:0] wrk_log_gain;
  reg [31:0] wrk_log_offset;
  reg [31:0] wrk_vol_base;
  reg [31:0] wrk_vol_stride;
  reg [2:0] wrk_vol_ring;
  reg [23:0] wrk_trig_timeout;
  reg [31:0] wrk_evt_timeout;
  reg [13:0] wrk_grid;
  reg [13:0] wrk_planes;
  reg [127:0] wrk_fir_i;
  reg [127:0] wrk_fir_q;
  reg [GBF_N_CH-1:0] wrk_chmask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrk_mode <= 2'd0;
      wrk_op <= 2'd0;
      wrk_zone <= 2'd0;
      wrk_passes <= 5'd0;
      wrk_events <= 9'd0;
      wrk_lines <= 8'd0;
      wrk_nappes <= 10'd0;
      wrk_samples <= 14'd0;
      wrk_step <= 13'd0;
      wrk_span <= 11'd0;
      wrk_r0 <= 16'd0;
      wrk_dr <= 12'd0;
      wrk_pitch <= 16'd0;
      wrk_fnum <= 8'd0;
      wrk_skew <= 8'd0;
      wrk_env_shift <= 4'd0;
      wrk_log_gain <= 16'd0;
      wrk_log_offset <= 32'd0;
      wrk_vol_base <= 32'd0;
      wrk_vol_stride <= 32'd0;
      wrk_vol_ring <= 3'd0;
      wrk_trig_timeout <= 24'd0;
      wrk_evt_timeout <= 32'd0;
      wrk_grid <= 14'd0;
      wrk_planes <= 14'd0;
      wrk_fir_i <= 128'd0;
      wrk_fir_q <= 128'd0;
      wrk_chmask <= {GBF_N_CH{1'b0}};
    end else if (seq_swap) begin
      wrk_mode <= shd_mode[1:0];
      wrk_op <= shd_mode[3:2];
      wrk_zone <= shd_mode[5:4];
      wrk_passes <= shd_mode[12:8];
      wrk_events <= shd_events[8:0];
      wrk_lines <= shd_lines[7:0];
      wrk_nappes <= shd_nappes[9:0];
      wrk_samples <= shd_samples[13:0];
      wrk_step <= shd_step[12:0];
      wrk_span <= shd_span[10:0];
      wrk_r0 <= shd_r0[15:0];
      wrk_dr <= shd_dr[11:0];
      wrk_pitch <= shd_pitch[15:0];
      wrk_fnum <= shd_fnum[7:0];
      wrk_skew <= shd_skew[7:0];
      wrk_env_shift <= shd_env_shift[3:0];
      wrk_log_gain <= shd_log_gain[15:0];
      wrk_log_offset <= shd_log_offset;
      wrk_vol_base <= shd_vol_base;
      wrk_vol_stride <= shd_vol_stride;
      wrk_vol_ring <= shd_vol_ring[2:0];
      wrk_trig_timeout <= shd_trig_timeout[23:0];
      wrk_evt_timeout <= shd_evt_timeout;
      wrk_grid <= {shd_grid[14:8], shd_grid[6:0]};
      wrk_planes <= shd_planes[13:0];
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
    reg_shadow_value = 32'd0;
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
          if (reg_rd_fir_i && reg_rd_addr[3:2] == read_word[1:0])
            reg_shadow_value = shd_fir_i[32*read_word+:32];
          if (reg_rd_fir_q && reg_rd_addr[3:2] == read_word[1:0])
            reg_shadow_value = shd_fir_q[32*read_word+:32];
        end
        for (read_word = 0; read_word < CHMASK_WORDS; read_word = read_word + 1) begin
          if (reg_rd_chmask && reg_rd_addr[6:2] == read_word[4:0])
            reg_shadow_value = shd_chmask[32*read_word+:32];
        end
      end
    endcase
  end

endmodule
