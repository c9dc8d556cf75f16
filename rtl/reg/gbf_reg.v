// Register file and host port
`include "gbf_build.vh"

module gbf_reg (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_axil_awvalid,
    output wire                 s_axil_awready,
    input  wire [         11:0] s_axil_awaddr,
    input  wire [          2:0] s_axil_awprot,
    input  wire                 s_axil_wvalid,
    output wire                 s_axil_wready,
    input  wire [         31:0] s_axil_wdata,
    input  wire [          3:0] s_axil_wstrb,
    output wire                 s_axil_bvalid,
    input  wire                 s_axil_bready,
    output wire [          1:0] s_axil_bresp,
    input  wire                 s_axil_arvalid,
    output wire                 s_axil_arready,
    input  wire [         11:0] s_axil_araddr,
    input  wire [          2:0] s_axil_arprot,
    output wire                 s_axil_rvalid,
    input  wire                 s_axil_rready,
    output wire [         31:0] s_axil_rdata,
    output wire [          1:0] s_axil_rresp,
    output wire                 irq,
    output wire [          1:0] cfg_mode,
    output wire [          1:0] cfg_op,
    output wire [          1:0] cfg_zone,
    output wire [          4:0] cfg_passes,
    output wire [          8:0] cfg_events,
    output wire [          7:0] cfg_lines,
    output wire [          9:0] cfg_nappes,
    output wire [         13:0] cfg_samples,
    output wire [         12:0] cfg_step,
    output wire [         10:0] cfg_span,
    output wire [         15:0] cfg_r0,
    output wire [         11:0] cfg_dr,
    output wire [         15:0] cfg_pitch,
    output wire [          7:0] cfg_fnum,
    output wire [          7:0] cfg_skew,
    output wire [          3:0] cfg_env_shift,
    output wire [         15:0] cfg_log_gain,
    output wire [         31:0] cfg_log_offset,
    output wire [         31:0] cfg_vol_base,
    output wire [         31:0] cfg_vol_stride,
    output wire [          2:0] cfg_vol_ring,
    output wire [         23:0] cfg_trig_timeout,
    output wire [         31:0] cfg_evt_timeout,
    output wire [         13:0] cfg_grid,
    output wire [         13:0] cfg_planes,
    output wire [        127:0] cfg_fir_i,
    output wire [        127:0] cfg_fir_q,
    output wire [`GBF_N_CH-1:0] cfg_chmask,
    output wire                 tbl_ld_en,
    output wire [          3:0] tbl_ld_sel,
    output wire [         17:0] tbl_ld_addr,
    output wire [         31:0] tbl_ld_data,
    output wire                 reg_start,
    output wire                 reg_stop,
    output wire                 reg_commit,
    output wire [          7:0] reg_tbl_valid,
    output wire                 reg_tbl_dbe,
    output wire [          3:0] reg_link_sel,
    input  wire                 seq_swap,
    input  wire                 seq_running,
    input  wire                 seq_stopping,
    input  wire                 seq_cfg_error,
    input  wire                 seq_table_fault,
    input  wire [         15:0] seq_vol_count,
    input  wire [         15:0] seq_vol_number,
    input  wire                 seq_vol_aborted,
    input  wire [          7:0] seq_evt_id,
    input  wire [          7:0] seq_evt_index,
    input  wire [          4:0] seq_evt_pass,
    input  wire                 seq_irq_vol_done,
    input  wire                 seq_irq_stopped,
    input  wire                 lnk_rec_valid,
    output wire                 lnk_rec_ready,
    input  wire [       44-1:0] lnk_rec_data,
    input  wire                 win_rec_valid,
    output wire                 win_rec_ready,
    input  wire [       44-1:0] win_rec_data,
    input  wire                 das_rec_valid,
    output wire                 das_rec_ready,
    input  wire [       44-1:0] das_rec_data,
    input  wire                 seq_rec_valid,
    input  wire                 seq_rec_ready,
    input  wire [       44-1:0] seq_rec_data,
    input  wire                 cmp_rec_valid,
    output wire                 cmp_rec_ready,
    input  wire [       44-1:0] cmp_rec_data,
    input  wire [         15:0] tbl_sbe,
    input  wire [         15:0] tbl_dbe,
    input  wire [         15:0] tbl_err_addr,
    input  wire [         15:0] lnk_stat_good,
    input  wire [         15:0] lnk_stat_erased,
    input  wire [         15:0] lnk_stat_dropped,
    input  wire [         15:0] lnk_stat_late,
    input  wire [         15:0] lnk_stat_hwm,
    input  wire [         31:0] win_sbe_count,
    input  wire [         31:0] win_dbe_count,
    input  wire [         31:0] empty_count,
    input  wire [         31:0] busy_cycles,
    input  wire [         31:0] budget_cycles
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_regs.vh"

  localparam integer CHMASK_WORDS = GBF_N_CH / 32;
  localparam [5:0] CHMASK_LIMIT = CHMASK_WORDS[5:0];
  localparam integer FIR_WORDS = 4;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [7:0] BUILD_COLS = GBF_COLS[7:0];
  localparam [7:0] BUILD_ROWS = GBF_ROWS[7:0];
  localparam [15:0] BUILD_DEPTH = GBF_D[15:0];
  localparam [31:0] BUILD_VALUE = {BUILD_DEPTH, BUILD_ROWS, BUILD_COLS};
  localparam [31:0] SATURATED = 32'hFFFF_FFFF;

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

  // Leave reset
  reg reg_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reg_live <= 1'b0;
    else reg_live <= 1'b1;
  end

  // Capture the write address and data in any order
  reg         reg_aw_full;
  reg  [ 9:0] reg_aw_word;
  reg         reg_w_full;
  reg  [31:0] reg_w_data;
  reg  [ 3:0] reg_w_strb;
  reg         reg_bvalid;
  reg  [ 1:0] reg_bresp;
  wire        reg_aw_take = s_axil_awvalid && s_axil_awready;
  wire        reg_w_take = s_axil_wvalid && s_axil_wready;
  wire        reg_wr_go = reg_aw_full && reg_w_full;
  wire        reg_wr_error;

  assign s_axil_awready = reg_live && !reg_aw_full && !reg_bvalid;
  assign s_axil_wready  = reg_live && !reg_w_full && !reg_bvalid;
  assign s_axil_bvalid  = reg_bvalid;
  assign s_axil_bresp   = reg_bresp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_aw_full <= 1'b0;
      reg_aw_word <= 10'd0;
      reg_w_full  <= 1'b0;
      reg_w_data  <= 32'd0;
      reg_w_strb  <= 4'd0;
      reg_bvalid  <= 1'b0;
      reg_bresp   <= RESP_OKAY;
    end else begin
      if (reg_aw_take) begin
        reg_aw_full <= 1'b1;
        reg_aw_word <= s_axil_awaddr[11:2];
      end else if (reg_wr_go) begin
        reg_aw_full <= 1'b0;
      end
      if (reg_w_take) begin
        reg_w_full <= 1'b1;
        reg_w_data <= s_axil_wdata;
        reg_w_strb <= s_axil_wstrb;
      end else if (reg_wr_go) begin
        reg_w_full <= 1'b0;
      end
      if (reg_wr_go) begin
        reg_bvalid <= 1'b1;
        reg_bresp  <= reg_wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        reg_bvalid <= 1'b0;
      end
    end
  end

  // Capture the read address, and hold it while a write goes first
  reg         reg_ar_full;
  reg  [ 9:0] reg_ar_word;
  reg         reg_rd_s1;
  reg         reg_rvalid;
  reg  [31:0] reg_rdata;
  reg  [ 1:0] reg_rresp;
  wire        reg_ar_take = s_axil_arvalid && s_axil_arready;
  wire        reg_rd_go = reg_ar_full && !reg_wr_go;

  assign s_axil_arready = reg_live && !reg_ar_full && !reg_rd_s1 && !reg_rvalid;
  assign s_axil_rvalid  = reg_rvalid;
  assign s_axil_rdata   = reg_rdata;
  assign s_axil_rresp   = reg_rresp;

  // Decode the write
  wire [11:0] reg_wr_addr = {reg_aw_word, 2'b00};
  wire [31:0] reg_wr_mask = {
    {8{reg_w_strb[3]}}, {8{reg_w_strb[2]}}, {8{reg_w_strb[1]}}, {8{reg_w_strb[0]}}
  };
  wire [31:0] reg_wr_bits = reg_w_data & reg_wr_mask;
  wire reg_busy;
  reg reg_start_pulse;
  reg reg_commit_pending;
  wire reg_tbl_in_range;
  wire [3:0] reg_tbl_sel;
  wire [17:0] reg_tbl_addr;
  reg reg_wr_mapped;
  reg reg_wr_refused;
  reg reg_wr_shadow;
  integer word;

  // Find the filter and channel mask words
  wire reg_wr_fir_i = reg_wr_addr[11:4] == GBF_R_FIR_I[11:4];
  wire reg_wr_fir_q = reg_wr_addr[11:4] == GBF_R_FIR_Q[11:4];
  wire        reg_wr_chmask = reg_wr_addr[11:7] == GBF_R_CHMASK[11:7] && {1'b0, reg_wr_addr[6:2]} < CHMASK_LIMIT;

  // Merge the written bytes into a register value
  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [31:0] mask;
    input [31:0] field;
    begin
      merge = ((old & ~mask) | (data & mask)) & field;
    end
  endfunction

  // Table selection and address after the written bytes
  wire [31:0] reg_sel_next = merge({28'd0, reg_tbl_sel}, reg_w_data, reg_wr_mask, 32'hF);
  wire [31:0] reg_addr_next = merge({14'd0, reg_tbl_addr}, reg_w_data, reg_wr_mask, 32'h3FFFF);

  always @(*) begin
    reg_wr_mapped  = 1'b1;
    reg_wr_refused = 1'b0;
    reg_wr_shadow  = 1'b0;
    case (reg_wr_addr)
      GBF_R_CTRL, GBF_R_COMMIT, GBF_R_IRQ_STATUS, GBF_R_IRQ_ENABLE, GBF_R_FAULT_POP, GBF_R_LINK_SEL:
      ;
      GBF_R_TBL_SEL: begin
        reg_wr_refused = reg_busy || reg_sel_next[3];
      end
      GBF_R_TBL_ADDR, GBF_R_TBL_CRC: reg_wr_refused = reg_busy;
      GBF_R_TBL_DATA: reg_wr_refused = reg_busy || !reg_tbl_in_range;
      GBF_R_MODE, GBF_R_EVENTS, GBF_R_LINES, GBF_R_NAPPES, GBF_R_SAMPLES, GBF_R_STEP, GBF_R_SPAN,
      GBF_R_NAPPE_R0, GBF_R_NAPPE_DR, GBF_R_PITCH, GBF_R_FNUM, GBF_R_SKEW, GBF_R_ENV_SHIFT,
      GBF_R_LOG_GAIN, GBF_R_LOG_OFFSET, GBF_R_VOL_BASE, GBF_R_VOL_STRIDE, GBF_R_VOL_RING,
      GBF_R_TRIG_TIMEOUT, GBF_R_EVT_TIMEOUT, GBF_R_GRID, GBF_R_PLANES:
      reg_wr_shadow = 1'b1;
      default: begin
        reg_wr_mapped = reg_wr_fir_i || reg_wr_fir_q || reg_wr_chmask;
        reg_wr_shadow = reg_wr_mapped;
      end
    endcase
    if (reg_wr_shadow) reg_wr_refused = reg_commit_pending;
  end

  assign reg_wr_error = !reg_wr_mapped || reg_wr_refused;

  // Qualify the accepted writes
  wire reg_wr_ok = reg_wr_go && !reg_wr_error;
  wire reg_shadow_we = reg_wr_ok && reg_wr_shadow;

  // Control, commit, interrupts and link selection
  reg reg_stop_pulse;
  reg [4:0] reg_irq_status;
  reg [4:0] reg_irq_enable;
  reg reg_irq;
  reg [3:0] reg_link_select;
  reg reg_dbe_pulse;
  wire reg_fault_pushed;
  wire reg_fault_dropped;
  wire [4:0] reg_irq_set = {
    tbl_dbe[7:0] != 8'd0, reg_fault_dropped, seq_irq_stopped, reg_fault_pushed, seq_irq_vol_done
  };
  wire [4:0] reg_irq_clear = (reg_wr_ok && reg_wr_addr == GBF_R_IRQ_STATUS) ? reg_wr_bits[4:0] : 5'd0;
  wire reg_commit_set = reg_wr_ok && reg_wr_addr == GBF_R_COMMIT && reg_wr_bits[0];

  wire [31:0] reg_irq_enable_next = merge({27'd0, reg_irq_enable}, reg_w_data, reg_wr_mask, 32'h1F);
  wire [31:0] reg_link_select_next = merge(
      {28'd0, reg_link_select}, reg_w_data, reg_wr_mask, 32'hF
  );

  assign reg_busy = seq_running || reg_start_pulse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_start_pulse <= 1'b0;
      reg_stop_pulse <= 1'b0;
      reg_commit_pending <= 1'b0;
      reg_irq_status <= 5'd0;
      reg_irq_enable <= 5'd0;
      reg_irq <= 1'b0;
      reg_link_select <= 4'd0;
      reg_dbe_pulse <= 1'b0;
    end else begin
      reg_start_pulse <= reg_wr_ok && reg_wr_addr == GBF_R_CTRL && reg_wr_bits[GBF_CTRL_START];
      reg_stop_pulse  <= reg_wr_ok && reg_wr_addr == GBF_R_CTRL && reg_wr_bits[GBF_CTRL_STOP];

      // A COMMIT write in the clock of the copy sets the flag again
      if (reg_commit_set) reg_commit_pending <= 1'b1;
      else if (seq_swap) reg_commit_pending <= 1'b0;

      // A new event wins over a clear in the same clock
      reg_irq_status <= (reg_irq_status & ~reg_irq_clear) | reg_irq_set;
      if (reg_wr_ok && reg_wr_addr == GBF_R_IRQ_ENABLE) begin
        reg_irq_enable <= reg_irq_enable_next[4:0];
      end
      reg_irq <= (reg_irq_status & reg_irq_enable) != 5'd0;
      if (reg_wr_ok && reg_wr_addr == GBF_R_LINK_SEL) begin
        reg_link_select <= reg_link_select_next[3:0];
      end
      reg_dbe_pulse <= tbl_dbe[7:0] != 8'd0;
    end
  end

  assign irq          = reg_irq;
  assign reg_start    = reg_start_pulse;
  assign reg_stop     = reg_stop_pulse;
  assign reg_commit   = reg_commit_pending;
  assign reg_tbl_dbe  = reg_dbe_pulse;
  assign reg_link_sel = reg_link_select;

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

  // Table load port
  wire       reg_crc_fail;
  wire [3:0] reg_crc_table;

  gbf_reg_tbl u_tbl (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_sel_wr         (reg_wr_ok && reg_wr_addr == GBF_R_TBL_SEL),
      .reg_sel_value      (reg_sel_next[3:0]),
      .reg_addr_wr        (reg_wr_ok && reg_wr_addr == GBF_R_TBL_ADDR),
      .reg_addr_value     (reg_addr_next[17:0]),
      .reg_data_wr        (reg_wr_ok && reg_wr_addr == GBF_R_TBL_DATA),
      .reg_data_value     (reg_wr_bits),
      .reg_crc_wr         (reg_wr_ok && reg_wr_addr == GBF_R_TBL_CRC),
      .reg_crc_value      (reg_wr_bits),
      .reg_tbl_sel        (reg_tbl_sel),
      .reg_tbl_addr       (reg_tbl_addr),
      .reg_tbl_in_range   (reg_tbl_in_range),
      .reg_tbl_valid_flags(reg_tbl_valid),
      .reg_crc_fail       (reg_crc_fail),
      .reg_crc_table      (reg_crc_table),
      .tbl_ld_en          (tbl_ld_en),
      .tbl_ld_sel         (tbl_ld_sel),
      .tbl_ld_addr        (tbl_ld_addr),
      .tbl_ld_data        (tbl_ld_data)
  );

  // Re-arm the double-bit records of a table at a start or a reload
  wire [7:0] reg_dbe_rearm;
  wire reg_sel_write = reg_wr_ok && reg_wr_addr == GBF_R_TBL_SEL;
  wire       reg_start_stopped = reg_wr_ok && reg_wr_addr == GBF_R_CTRL && reg_wr_bits[GBF_CTRL_START] && !reg_busy;

  assign reg_dbe_rearm = {8{reg_start_stopped}} | ({7'd0, reg_sel_write} << reg_sel_next[2:0]);

  // Fault records
  wire [63:0] reg_fault_head;
  wire [ 5:0] reg_fault_count;
  wire [15:0] reg_fault_lost;
  wire        reg_head_rd;
  wire        reg_fault_pop = reg_wr_ok && reg_wr_addr == GBF_R_FAULT_POP && reg_wr_bits[0];
  wire        reg_fault_clear = reg_wr_ok && reg_wr_addr == GBF_R_FAULT_POP && reg_wr_bits[1];
  wire [11:0] reg_rd_addr = {reg_ar_word, 2'b00};

  assign reg_head_rd = reg_rd_go && (reg_rd_addr == GBF_R_FAULT_WORD0 || reg_rd_addr == GBF_R_FAULT_WORD1);

  gbf_reg_fault u_fault (
      .clk           (clk),
      .rst_n         (rst_n),
      .lnk_rec_valid (lnk_rec_valid),
      .lnk_rec_ready (lnk_rec_ready),
      .lnk_rec_data  (lnk_rec_data),
      .win_rec_valid (win_rec_valid),
      .win_rec_ready (win_rec_ready),
      .win_rec_data  (win_rec_data),
      .das_rec_valid (das_rec_valid),
      .das_rec_ready (das_rec_ready),
      .das_rec_data  (das_rec_data),
      .seq_rec_valid (seq_rec_valid),
      .seq_rec_data  (seq_rec_data),
      .cmp_rec_valid (cmp_rec_valid),
      .cmp_rec_ready (cmp_rec_ready),
      .cmp_rec_data  (cmp_rec_data),
      .reg_crc_fail  (reg_crc_fail),
      .reg_crc_table (reg_crc_table),
      .reg_dbe       (tbl_dbe[7:0]),
      .reg_dbe_addr  (tbl_err_addr),
      .reg_dbe_rearm (reg_dbe_rearm),
      .reg_evt_id    (seq_evt_id),
      .reg_vol_number(seq_vol_number),
      .reg_pop       (reg_fault_pop),
      .reg_clear_lost(reg_fault_clear),
      .reg_head_rd   (reg_head_rd),
      .reg_head      (reg_fault_head),
      .reg_count     (reg_fault_count),
      .reg_lost      (reg_fault_lost),
      .reg_pushed    (reg_fault_pushed),
      .reg_dropped   (reg_fault_dropped)
  );

  // Count corrected table words
  reg     [31:0] reg_tbl_sbe_count;
  reg     [ 4:0] reg_sbe_bits;
  integer        sbe_index;

  always @(*) begin
    reg_sbe_bits = 5'd0;
    for (sbe_index = 0; sbe_index < 16; sbe_index = sbe_index + 1) begin
      reg_sbe_bits = reg_sbe_bits + {4'd0, tbl_sbe[sbe_index]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_tbl_sbe_count <= 32'd0;
    end else if (reg_sbe_bits != 5'd0) begin
      if (reg_tbl_sbe_count > SATURATED - {27'd0, reg_sbe_bits}) reg_tbl_sbe_count <= SATURATED;
      else reg_tbl_sbe_count <= reg_tbl_sbe_count + {27'd0, reg_sbe_bits};
    end
  end

  // Latch the status of the last volume
  reg [15:0] reg_last_volume;
  reg        reg_last_complete;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_last_volume   <= 16'd0;
      reg_last_complete <= 1'b0;
    end else if (seq_irq_vol_done) begin
      reg_last_volume   <= seq_vol_number;
      reg_last_complete <= !seq_vol_aborted;
    end
  end

  // Select the read value
  reg [31:0] reg_rd_value;
  reg reg_rd_mapped;
  integer read_word;
  wire reg_rd_fir_i = reg_rd_addr[11:4] == GBF_R_FIR_I[11:4];
  wire reg_rd_fir_q = reg_rd_addr[11:4] == GBF_R_FIR_Q[11:4];
  wire       reg_rd_chmask = reg_rd_addr[11:7] == GBF_R_CHMASK[11:7] && {1'b0, reg_rd_addr[6:2]} < CHMASK_LIMIT;

  always @(*) begin
    reg_rd_value  = 32'd0;
    reg_rd_mapped = 1'b1;
    read_word     = 0;
    case (reg_rd_addr)
      GBF_R_ID: reg_rd_value = GBF_ID_VALUE;
      GBF_R_BUILD: reg_rd_value = BUILD_VALUE;
      GBF_R_CTRL, GBF_R_FAULT_WORD0, GBF_R_FAULT_WORD1, GBF_R_FAULT_POP, GBF_R_TBL_DATA, GBF_R_TBL_CRC:
      ;
      GBF_R_STATUS: begin
        reg_rd_value = {
          seq_vol_count,
          11'd0,
          reg_commit_pending,
          seq_table_fault,
          seq_cfg_error,
          seq_stopping,
          seq_running
        };
      end
      GBF_R_COMMIT: reg_rd_value = {31'd0, reg_commit_pending};
      GBF_R_IRQ_STATUS: reg_rd_value = {27'd0, reg_irq_status};
      GBF_R_IRQ_ENABLE: reg_rd_value = {27'd0, reg_irq_enable};
      GBF_R_FAULT_STATUS: reg_rd_value = {reg_fault_lost, 10'd0, reg_fault_count};
      GBF_R_TBL_SEL: reg_rd_value = {28'd0, reg_tbl_sel};
      GBF_R_TBL_ADDR: reg_rd_value = {14'd0, reg_tbl_addr};
      GBF_R_TBL_VALID: reg_rd_value = {24'd0, reg_tbl_valid};
      GBF_R_TBL_SBE_COUNT: reg_rd_value = reg_tbl_sbe_count;
      GBF_R_WIN_SBE_COUNT: reg_rd_value = win_sbe_count;
      GBF_R_WIN_DBE_COUNT: reg_rd_value = win_dbe_count;
      GBF_R_LINK_SEL: reg_rd_value = {28'd0, reg_link_select};
      GBF_R_LINK_GOOD: reg_rd_value = {16'd0, lnk_stat_good};
      GBF_R_LINK_ERASED: reg_rd_value = {16'd0, lnk_stat_erased};
      GBF_R_LINK_DROPPED: reg_rd_value = {16'd0, lnk_stat_dropped};
      GBF_R_LINK_LATE: reg_rd_value = {16'd0, lnk_stat_late};
      GBF_R_LINK_FIFO_HWM: reg_rd_value = {16'd0, lnk_stat_hwm};
      GBF_R_BUSY_CYCLES: reg_rd_value = busy_cycles;
      GBF_R_BUDGET_CYCLES: reg_rd_value = budget_cycles;
      GBF_R_EVT_STATUS: reg_rd_value = {11'd0, seq_evt_pass, seq_evt_index, seq_evt_id};
      GBF_R_VOL_STATUS: reg_rd_value = {15'd0, reg_last_complete, reg_last_volume};
      GBF_R_EMPTY_COUNT: reg_rd_value = empty_count;
      GBF_R_MODE: reg_rd_value = shd_mode;
      GBF_R_EVENTS: reg_rd_value = shd_events;
      GBF_R_LINES: reg_rd_value = shd_lines;
      GBF_R_NAPPES: reg_rd_value = shd_nappes;
      GBF_R_SAMPLES: reg_rd_value = shd_samples;
      GBF_R_STEP: reg_rd_value = shd_step;
      GBF_R_SPAN: reg_rd_value = shd_span;
      GBF_R_NAPPE_R0: reg_rd_value = shd_r0;
      GBF_R_NAPPE_DR: reg_rd_value = shd_dr;
      GBF_R_PITCH: reg_rd_value = shd_pitch;
      GBF_R_FNUM: reg_rd_value = shd_fnum;
      GBF_R_SKEW: reg_rd_value = shd_skew;
      GBF_R_ENV_SHIFT: reg_rd_value = shd_env_shift;
      GBF_R_LOG_GAIN: reg_rd_value = shd_log_gain;
      GBF_R_LOG_OFFSET: reg_rd_value = shd_log_offset;
      GBF_R_VOL_BASE: reg_rd_value = shd_vol_base;
      GBF_R_VOL_STRIDE: reg_rd_value = shd_vol_stride;
      GBF_R_VOL_RING: reg_rd_value = shd_vol_ring;
      GBF_R_TRIG_TIMEOUT: reg_rd_value = shd_trig_timeout;
      GBF_R_EVT_TIMEOUT: reg_rd_value = shd_evt_timeout;
      GBF_R_GRID: reg_rd_value = shd_grid;
      GBF_R_PLANES: reg_rd_value = shd_planes;
      default: begin
        reg_rd_mapped = reg_rd_fir_i || reg_rd_fir_q || reg_rd_chmask;
        for (read_word = 0; read_word < FIR_WORDS; read_word = read_word + 1) begin
          if (reg_rd_fir_i && reg_rd_addr[3:2] == read_word[1:0])
            reg_rd_value = shd_fir_i[32*read_word+:32];
          if (reg_rd_fir_q && reg_rd_addr[3:2] == read_word[1:0])
            reg_rd_value = shd_fir_q[32*read_word+:32];
        end
        for (read_word = 0; read_word < CHMASK_WORDS; read_word = read_word + 1) begin
          if (reg_rd_chmask && reg_rd_addr[6:2] == read_word[4:0])
            reg_rd_value = shd_chmask[32*read_word+:32];
        end
      end
    endcase
  end

  // Read in two clocks, the second one for the fault queue RAM
  reg        reg_rd_head_s1;
  reg        reg_rd_word1_s1;
  reg        reg_rd_empty_s1;
  reg [31:0] reg_rd_value_s1;
  reg [ 1:0] reg_rd_resp_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ar_full <= 1'b0;
      reg_ar_word <= 10'd0;
      reg_rd_s1 <= 1'b0;
      reg_rd_head_s1 <= 1'b0;
      reg_rd_word1_s1 <= 1'b0;
      reg_rd_empty_s1 <= 1'b0;
      reg_rd_value_s1 <= 32'd0;
      reg_rd_resp_s1 <= RESP_OKAY;
      reg_rvalid <= 1'b0;
      reg_rdata <= 32'd0;
      reg_rresp <= RESP_OKAY;
    end else begin
      if (reg_ar_take) begin
        reg_ar_full <= 1'b1;
        reg_ar_word <= s_axil_araddr[11:2];
      end else if (reg_rd_go) begin
        reg_ar_full <= 1'b0;
      end
      reg_rd_s1 <= reg_rd_go;
      if (reg_rd_go) begin
        reg_rd_head_s1  <= reg_head_rd;
        reg_rd_word1_s1 <= reg_rd_addr == GBF_R_FAULT_WORD1;
        reg_rd_empty_s1 <= reg_fault_count == 6'd0;
        reg_rd_value_s1 <= reg_rd_mapped ? reg_rd_value : 32'd0;
        reg_rd_resp_s1  <= reg_rd_mapped ? RESP_OKAY : RESP_SLVERR;
      end
      if (reg_rd_s1) begin
        reg_rvalid <= 1'b1;
        reg_rresp  <= reg_rd_resp_s1;
        if (reg_rd_head_s1 && !reg_rd_empty_s1) begin
          reg_rdata <= reg_rd_word1_s1 ? reg_fault_head[31:0] : reg_fault_head[63:32];
        end else begin
          reg_rdata <= reg_rd_value_s1;
        end
      end else if (s_axil_rready) begin
        reg_rvalid <= 1'b0;
      end
    end
  end

  // Protection bits and byte offsets carry nothing here, and the sequencer's
  // records are strobes that are always taken, so its ready is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire reg_unused = &{
    1'b0,
    s_axil_awprot,
    s_axil_arprot,
    s_axil_awaddr[1:0],
    s_axil_araddr[1:0],
    seq_rec_ready,
    tbl_dbe[15:8],
    reg_sel_next[31:4],
    reg_addr_next[31:18],
    reg_irq_enable_next[31:5],
    reg_link_select_next[31:4]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
