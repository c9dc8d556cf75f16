// Register file testbench
`timescale 1ns / 1ps
`include "gbf_build.vh"

module tb_reg;

  // Loop counters and packed fields are wider than the values they carry.
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */
  // Stimulus is driven with blocking assignments at the falling edge, from
  // declarations that give the value before reset.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"
  `include "gbf_regs.vh"

  localparam real PERIOD = 3.125;
  localparam real SETTLE = 0.4;
  localparam int CHMASK_WORDS = GBF_N_CH / 32;
  localparam int SOURCES = 5;
  localparam int QUEUE_DEPTH = 32;
  localparam int SRC_SEQ = 4;
  localparam int LNK_BOUND = 2;
  localparam int ARBITER_BOUND = 10;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Register kinds of the map
  localparam int K_NONE = 0;
  localparam int K_RO = 1;
  localparam int K_WO = 2;
  localparam int K_RW = 3;
  localparam int K_SHADOW = 4;
  localparam int K_W1C = 5;
  localparam int K_HLTH = 6;
  localparam int K_HLTH_RO = 7;

  // Clock and reset
  logic clk = 1'b0;
  // The testbench reads the reset to abort transfers, not as a flop.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b1;
  /* verilator lint_on SYNCASYNCNET */

  // Assert the reset with an edge, so that the flops leave their random state
  initial begin
    #(0.2) rst_n = 1'b0;
  end

  initial begin
    forever #(PERIOD / 2) clk = ~clk;
  end

  // DUT
  logic                s_axil_awvalid = 1'b0;
  logic                s_axil_awready;
  logic [        11:0] s_axil_awaddr = 12'd0;
  logic [         2:0] s_axil_awprot = 3'd0;
  logic                s_axil_wvalid = 1'b0;
  logic                s_axil_wready;
  logic [        31:0] s_axil_wdata = 32'd0;
  logic [         3:0] s_axil_wstrb = 4'd0;
  logic                s_axil_bvalid;
  logic                s_axil_bready = 1'b0;
  logic [         1:0] s_axil_bresp;
  logic                s_axil_arvalid = 1'b0;
  logic                s_axil_arready;
  logic [        11:0] s_axil_araddr = 12'd0;
  logic [         2:0] s_axil_arprot = 3'd0;
  logic                s_axil_rvalid;
  logic                s_axil_rready = 1'b0;
  logic [        31:0] s_axil_rdata;
  logic [         1:0] s_axil_rresp;
  logic                irq;
  logic [         1:0] cfg_mode;
  logic [         1:0] cfg_op;
  logic [         1:0] cfg_zone;
  logic [         4:0] cfg_passes;
  logic [         8:0] cfg_events;
  logic [         7:0] cfg_lines;
  logic [         9:0] cfg_nappes;
  logic [        13:0] cfg_samples;
  logic [        12:0] cfg_step;
  logic [        10:0] cfg_span;
  logic [        15:0] cfg_r0;
  logic [        11:0] cfg_dr;
  logic [        15:0] cfg_pitch;
  logic [         7:0] cfg_fnum;
  logic [         7:0] cfg_skew;
  logic [         3:0] cfg_env_shift;
  logic [        15:0] cfg_log_gain;
  logic [        31:0] cfg_log_offset;
  logic [        31:0] cfg_vol_base;
  logic [        31:0] cfg_vol_stride;
  logic [         2:0] cfg_vol_ring;
  logic [        23:0] cfg_trig_timeout;
  logic [        31:0] cfg_evt_timeout;
  logic [        13:0] cfg_grid;
  logic [        13:0] cfg_planes;
  logic [       127:0] cfg_fir_i;
  logic [       127:0] cfg_fir_q;
  logic [GBF_N_CH-1:0] cfg_chmask;

  // Health unit side, answered with a value made from the address
  logic [96:0] cfg_hlth;
  logic hlth_wr;
  logic [11:0] hlth_wr_addr;
  logic [31:0] hlth_wr_data;
  logic [31:0] hlth_wr_mask;
  logic [11:0] hlth_rd_addr;
  logic hlth_rec_ready;

  // Live view side, with fixed status values
  logic cfg_lv_enable;
  logic [15:0] cfg_lv_nscale;
  logic [23:0] cfg_lv_az_x0;
  logic [23:0] cfg_lv_az_z0;
  logic [15:0] cfg_lv_az_pixel;
  logic [18:0] cfg_lv_az_a0;
  logic [15:0] cfg_lv_az_lscale;
  logic [23:0] cfg_lv_el_x0;
  logic [23:0] cfg_lv_el_z0;
  logic [15:0] cfg_lv_el_pixel;
  logic [18:0] cfg_lv_el_a0;
  logic [15:0] cfg_lv_el_lscale;

  function automatic logic [31:0] hlth_value(input logic [11:0] addr);
    return {20'hC0DE5, addr};
  endfunction
  logic                tbl_ld_en;
  logic [         3:0] tbl_ld_sel;
  logic [        17:0] tbl_ld_addr;
  logic [        31:0] tbl_ld_data;
  logic                reg_start;
  logic                reg_stop;
  logic                reg_commit;
  logic [         7:0] reg_tbl_valid;
  logic                reg_tbl_dbe;
  logic [         3:0] reg_link_sel;
  logic                seq_swap = 1'b0;
  logic                seq_running = 1'b0;
  logic                seq_stopping = 1'b0;
  logic                seq_cfg_error = 1'b0;
  logic                seq_table_fault = 1'b0;
  logic [        15:0] seq_vol_count = 16'd0;
  logic [        15:0] seq_vol_number = 16'd0;
  logic                seq_vol_aborted = 1'b0;
  logic [         7:0] seq_evt_id = 8'd0;
  logic [         7:0] seq_evt_index = 8'd0;
  logic [         4:0] seq_evt_pass = 5'd0;
  logic                seq_irq_vol_done = 1'b0;
  logic                seq_irq_stopped = 1'b0;
  logic [ SOURCES-1:0] src_valid = '0;
  logic [ SOURCES-1:0] src_ready;
  logic [        43:0] src_data                [SOURCES];
  logic [        15:0] tbl_sbe = 16'd0;
  logic [         7:0] wgt_sbe_count = 8'd0;
  logic [         7:0] rxd_sbe_count = 8'd0;
  logic [        31:0] lnk_rec_lost;
  logic [        31:0] das_rec_merged;
  logic [        31:0] seq_rec_lost;
  logic [         4:0] hlth_rec_lost = 5'd0;
  logic                hlth_valid = 1'b0;
  logic [        43:0] hlth_data = 44'd0;
  logic [        15:0] tbl_dbe = 16'd0;
  logic [        15:0] tbl_err_addr = 16'd0;
  logic [        15:0] lnk_stat                [      5];
  logic [        31:0] win_sbe_count;
  logic [        31:0] win_dbe_count;
  logic [        31:0] empty_count;
  logic [        31:0] busy_cycles;
  logic [        31:0] budget_cycles;

  gbf_reg dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .irq             (irq),
      .cfg_mode        (cfg_mode),
      .cfg_op          (cfg_op),
      .cfg_zone        (cfg_zone),
      .cfg_passes      (cfg_passes),
      .cfg_events      (cfg_events),
      .cfg_lines       (cfg_lines),
      .cfg_nappes      (cfg_nappes),
      .cfg_samples     (cfg_samples),
      .cfg_step        (cfg_step),
      .cfg_span        (cfg_span),
      .cfg_r0          (cfg_r0),
      .cfg_dr          (cfg_dr),
      .cfg_pitch       (cfg_pitch),
      .cfg_fnum        (cfg_fnum),
      .cfg_skew        (cfg_skew),
      .cfg_env_shift   (cfg_env_shift),
      .cfg_log_gain    (cfg_log_gain),
      .cfg_log_offset  (cfg_log_offset),
      .cfg_vol_base    (cfg_vol_base),
      .cfg_vol_stride  (cfg_vol_stride),
      .cfg_vol_ring    (cfg_vol_ring),
      .cfg_trig_timeout(cfg_trig_timeout),
      .cfg_evt_timeout (cfg_evt_timeout),
      .cfg_grid        (cfg_grid),
      .cfg_planes      (cfg_planes),
      .cfg_fir_i       (cfg_fir_i),
      .cfg_fir_q       (cfg_fir_q),
      .cfg_chmask      (cfg_chmask),
      .tbl_ld_en       (tbl_ld_en),
      .tbl_ld_sel      (tbl_ld_sel),
      .tbl_ld_addr     (tbl_ld_addr),
      .tbl_ld_data     (tbl_ld_data),
      .reg_start       (reg_start),
      .reg_stop        (reg_stop),
      .reg_commit      (reg_commit),
      .reg_tbl_valid   (reg_tbl_valid),
      .reg_tbl_dbe     (reg_tbl_dbe),
      .reg_link_sel    (reg_link_sel),
      .seq_swap        (seq_swap),
      .seq_running     (seq_running),
      .seq_stopping    (seq_stopping),
      .seq_cfg_error   (seq_cfg_error),
      .seq_table_fault (seq_table_fault),
      .seq_vol_count   (seq_vol_count),
      .seq_vol_number  (seq_vol_number),
      .seq_vol_aborted (seq_vol_aborted),
      .seq_evt_id      (seq_evt_id),
      .seq_evt_index   (seq_evt_index),
      .seq_evt_pass    (seq_evt_pass),
      .seq_irq_vol_done(seq_irq_vol_done),
      .seq_irq_stopped (seq_irq_stopped),
      .lnk_rec_valid   (src_valid[0]),
      .lnk_rec_ready   (src_ready[0]),
      .lnk_rec_data    (src_data[0]),
      .win_rec_valid   (src_valid[1]),
      .win_rec_ready   (src_ready[1]),
      .win_rec_data    (src_data[1]),
      .das_rec_valid   (src_valid[2]),
      .das_rec_ready   (src_ready[2]),
      .das_rec_data    (src_data[2]),
      .seq_rec_valid   (src_valid[SRC_SEQ]),
      .seq_rec_ready   (src_ready[SRC_SEQ]),
      .seq_rec_data    (src_data[SRC_SEQ]),
      .cmp_rec_valid   (src_valid[3]),
      .cmp_rec_ready   (src_ready[3]),
      .cmp_rec_data    (src_data[3]),
      .tbl_sbe         (tbl_sbe),
      .wgt_sbe_count   (wgt_sbe_count),
      .rxd_sbe_count   (rxd_sbe_count),
      .tbl_dbe         (tbl_dbe),
      .tbl_err_addr    (tbl_err_addr),
      .lnk_stat_good   (lnk_stat[0]),
      .lnk_stat_erased (lnk_stat[1]),
      .lnk_stat_dropped(lnk_stat[2]),
      .lnk_stat_late   (lnk_stat[3]),
      .lnk_stat_hwm    (lnk_stat[4]),
      .win_sbe_count   (win_sbe_count),
      .win_dbe_count   (win_dbe_count),
      .lnk_rec_lost    (lnk_rec_lost),
      .das_rec_merged  (das_rec_merged),
      .seq_rec_lost    (seq_rec_lost),
      .empty_count     (empty_count),
      .busy_cycles     (busy_cycles),
      .budget_cycles   (budget_cycles),
      .cfg_hlth        (cfg_hlth),
      .hlth_wr         (hlth_wr),
      .hlth_wr_addr    (hlth_wr_addr),
      .hlth_wr_data    (hlth_wr_data),
      .hlth_wr_mask    (hlth_wr_mask),
      .hlth_rd_addr    (hlth_rd_addr),
      .hlth_rd_value   (hlth_value(hlth_rd_addr)),
      .hlth_rec_valid  (hlth_valid),
      .hlth_rec_ready  (hlth_rec_ready),
      .hlth_rec_data   (hlth_data),
      .hlth_rec_lost   (hlth_rec_lost),
      .cfg_lv_enable   (cfg_lv_enable),
      .cfg_lv_nscale   (cfg_lv_nscale),
      .cfg_lv_az_x0    (cfg_lv_az_x0),
      .cfg_lv_az_z0    (cfg_lv_az_z0),
      .cfg_lv_az_pixel (cfg_lv_az_pixel),
      .cfg_lv_az_a0    (cfg_lv_az_a0),
      .cfg_lv_az_lscale(cfg_lv_az_lscale),
      .cfg_lv_el_x0    (cfg_lv_el_x0),
      .cfg_lv_el_z0    (cfg_lv_el_z0),
      .cfg_lv_el_pixel (cfg_lv_el_pixel),
      .cfg_lv_el_a0    (cfg_lv_el_a0),
      .cfg_lv_el_lscale(cfg_lv_el_lscale),
      .scv_status      (32'd0),
      .scv_dropped     (16'd0)
  );

  // Test control
  string test_name = "reg_access";
  int unsigned seed = 1;
  int errors = 0;
  string first_error = "";
  longint cycle = 0;
  longint watchdog = 400000;
  int max_delay = 3;
  int ready_percent = 70;

  task automatic fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
    $display("ERROR %0d: %s", cycle, reason);
  endtask

  task automatic finish();
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1, "%s", first_error);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("FAIL %s: watchdog expired after %0d clocks", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  initial void'($value$plusargs("watchdog=%d", watchdog));

  // Print the clocks run, from which the mutant runner sets +watchdog
  final $display("watchdog count %0d of %0d", cycle, watchdog);

  function automatic bit is_test(input string name);
    return test_name == name ||
        (test_name.len() > name.len() && test_name.substr(0, name.len()) == {name, "_"});
  endfunction

  function automatic bit chance(input int percent);
    /* verilator no_inline_task */
    return $urandom_range(99) < percent;
  endfunction

  task automatic clocks(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Register map from the specification
  function automatic int kind_of(input logic [11:0] addr);
    /* verilator no_inline_task */
    if (addr[1:0] != 2'd0) return K_NONE;
    case (addr)
      12'h000, 12'h004, 12'h00C, 12'h020, 12'h024, 12'h028, 12'h040, 12'h044, 12'h048, 12'h04C,
      12'h054, 12'h058, 12'h05C, 12'h060, 12'h064, 12'h068, 12'h06C, 12'h070, 12'h074, 12'h078,
      12'h0C0, 12'h0C4, 12'h0C8, 12'h0CC, 12'h0D0:
      return K_RO;
      12'h008, 12'h02C, 12'h038, 12'h03C: return K_WO;
      12'h010, 12'h018, 12'h030, 12'h034, 12'h050: return K_RW;
      12'h014: return K_W1C;
      12'h080, 12'h084, 12'h090: return K_HLTH;
      12'h088, 12'h08C, 12'h094, 12'h098, 12'h09C, 12'h0A0, 12'h0A4: return K_HLTH_RO;
      12'h0E0, 12'h0E4: return K_RO;
      default: begin
        if (addr >= 12'h1A0 && addr <= 12'h1CC) return K_SHADOW;
        if (addr >= 12'h100 && addr <= 12'h170) return K_SHADOW;
        if (addr >= 12'h180 && addr <= 12'h19C) return K_SHADOW;
        if (addr >= 12'h200 && addr < 12'h200 + 4 * CHMASK_WORDS) return K_SHADOW;
        if (addr >= 12'h280 && addr < 12'h280 + 4 * CHMASK_WORDS) return K_HLTH;
        return K_NONE;
      end
    endcase
  endfunction

  function automatic logic [31:0] shadow_mask(input logic [11:0] addr);
    /* verilator no_inline_task */
    case (addr)
      12'h100: return 32'h0000_1F3F;
      12'h104: return 32'h0000_01FF;
      12'h108: return 32'h0000_00FF;
      12'h10C: return 32'h0000_03FF;
      12'h110: return 32'h0000_3FFF;
      12'h114: return 32'h0000_1FFF;
      12'h118: return 32'h0000_07FF;
      12'h11C: return 32'h0000_FFFF;
      12'h120: return 32'h0000_0FFF;
      12'h124: return 32'h0000_FFFF;
      12'h128: return 32'h0000_00FF;
      12'h12C: return 32'h0000_00FF;
      12'h130: return 32'h0000_000F;
      12'h134: return 32'h0000_FFFF;
      12'h144: return 32'h0000_0007;
      12'h148: return 32'h00FF_FFFF;
      12'h150: return 32'h0000_7F7F;
      12'h154: return 32'h0000_3F3F;
      12'h158: return 32'h0000_000F;
      12'h15C: return 32'h0000_1FF0;
      12'h160: return 32'h0003_FFFF;
      12'h164, 12'h168: return 32'h0007_FFFF;
      12'h16C, 12'h170: return 32'h0000_3FFF;
      12'h1A0: return 32'h0000_0001;
      12'h1A4, 12'h1B0, 12'h1B8, 12'h1C4, 12'h1CC: return 32'h0000_FFFF;
      12'h1A8, 12'h1AC, 12'h1BC, 12'h1C0: return 32'h00FF_FFFF;
      12'h1B4, 12'h1C8: return 32'h0007_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic int table_size(input int sel);
    /* verilator no_inline_task */
    case (sel)
      0: return GBF_N_CH;
      1: return 512;
      2: return 512 * GBF_QUAD;
      3: return 256;
      4, 5: return 64;
      6, 7: return 256;
      default: return 0;
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    /* verilator no_inline_task */
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Zlib CRC-32, a byte at a time
  function automatic logic [31:0] crc_bytes(input logic [31:0] crc, input logic [31:0] word);
    /* verilator no_inline_task */
    logic [31:0] state = crc;
    for (int b = 0; b < 4; b++) begin
      state = state ^ {24'd0, word[8*b+:8]};
      for (int i = 0; i < 8; i++) state = state[0] ? ((state >> 1) ^ 32'hEDB88320) : (state >> 1);
    end
    return state;
  endfunction

  // Model state
  logic [31:0] m_shadow        [logic [11:0]];
  logic [31:0] m_work          [logic [11:0]];
  logic        m_commit;
  logic [ 4:0] m_irq_enable;
  logic [ 3:0] m_link_sel;
  logic [ 3:0] m_tbl_sel;
  logic [17:0] m_tbl_addr;
  logic [ 7:0] m_tbl_valid;
  logic [31:0] m_tbl_crc;
  logic [31:0] m_sbe_count;
  logic [15:0] m_last_volume;
  logic        m_last_complete;
  int          m_starts;
  int          m_stops;

  // Fault queue and interrupt state are checked by the fault tests, so the
  // access tests see them only at their reset values.
  logic [ 4:0] m_irq_status;
  int          m_queue_count;
  int          m_lost;
  logic [31:0] m_own_lost;
  logic [31:0] m_queue_lost;
  logic [31:0] m_hlth_lost;

  task automatic model_reset();
    m_shadow.delete();
    m_work.delete();
    for (int a = 'h100; a < 'h1000; a += 4) begin
      if (kind_of(a) == K_SHADOW) begin
        m_shadow[a] = 32'd0;
        m_work[a]   = 32'd0;
      end
    end
    m_commit = 1'b0;
    m_irq_enable = 5'd0;
    m_link_sel = 4'd0;
    m_tbl_sel = 4'd0;
    m_tbl_addr = 18'd0;
    m_tbl_valid = 8'd0;
    m_tbl_crc = 32'hFFFF_FFFF;
    m_sbe_count = 32'd0;
    m_last_volume = 16'd0;
    m_last_complete = 1'b0;
    m_irq_status = 5'd0;
    m_queue_count = 0;
    m_lost = 0;
    m_own_lost = 32'd0;
    m_queue_lost = 32'd0;
    m_hlth_lost = 32'd0;
  endtask

  // Drive fixed statistics so that reads of them can be checked
  task automatic randomize_stats();
    for (int i = 0; i < 5; i++) lnk_stat[i] = 16'($urandom);
    win_sbe_count = $urandom;
    win_dbe_count = $urandom;
    empty_count = $urandom;
    busy_cycles = $urandom;
    budget_cycles = $urandom;
    lnk_rec_lost = $urandom_range(32'h3FFF_FFFF);
    das_rec_merged = $urandom;
    seq_rec_lost = $urandom_range(32'h3FFF_FFFF);
    seq_vol_count = 16'($urandom);
    seq_evt_id = 8'($urandom);
    seq_evt_index = 8'($urandom);
    seq_evt_pass = 5'($urandom);
  endtask

  // Saturating sum of every record loss count
  function automatic logic [31:0] lost_total();
    logic [63:0] sum = 64'(lnk_rec_lost) + 64'(seq_rec_lost) + 64'(m_own_lost) +
        64'(m_queue_lost) + 64'(m_hlth_lost);
    return sum > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] addr);
    case (addr)
      12'h000: return 32'h4742_4601;
      12'h004: return {16'(GBF_D), 8'(GBF_ROWS), 8'(GBF_COLS)};
      12'h00C:
      return {
        seq_vol_count, 11'd0, m_commit, seq_table_fault, seq_cfg_error, seq_stopping, seq_running
      };
      12'h010: return {31'd0, m_commit};
      12'h014: return {27'd0, m_irq_status};
      12'h018: return {27'd0, m_irq_enable};
      12'h020: return {16'(m_lost), 10'd0, 6'(m_queue_count)};
      12'h030: return {28'd0, m_tbl_sel};
      12'h034: return {14'd0, m_tbl_addr};
      12'h040: return {24'd0, m_tbl_valid};
      12'h044: return m_sbe_count;
      12'h048: return win_sbe_count;
      12'h04C: return win_dbe_count;
      12'h050: return {28'd0, m_link_sel};
      12'h054: return {16'd0, lnk_stat[0]};
      12'h058: return {16'd0, lnk_stat[1]};
      12'h05C: return {16'd0, lnk_stat[2]};
      12'h060: return {16'd0, lnk_stat[3]};
      12'h064: return {16'd0, lnk_stat[4]};
      12'h068: return busy_cycles;
      12'h06C: return budget_cycles;
      12'h070: return {11'd0, seq_evt_pass, seq_evt_index, seq_evt_id};
      12'h074: return {15'd0, m_last_complete, m_last_volume};
      12'h078: return empty_count;
      12'h0E0, 12'h0E4: return 32'd0;
      12'h0C0: return lnk_rec_lost;
      12'h0C4: return das_rec_merged;
      12'h0C8: return seq_rec_lost;
      12'h0CC: return m_own_lost;
      12'h0D0: return lost_total();
      default: begin
        if (kind_of(addr) == K_SHADOW) return m_shadow[addr];
        if (kind_of(addr) == K_HLTH || kind_of(addr) == K_HLTH_RO) return hlth_value(addr);
        return 32'd0;
      end
    endcase
  endfunction

  // Expected response of a write, and its effect on the model
  function automatic logic [1:0] model_write(input logic [11:0] addr, input logic [31:0] data,
                                             input logic [3:0] strb, input bit apply);
    logic [31:0] bits = data & strobe_mask(strb);
    logic [31:0] merged;
    logic busy = seq_running;
    int kind = kind_of(addr);
    if (kind == K_NONE || kind == K_RO || kind == K_HLTH_RO) return SLVERR;
    if (kind == K_HLTH) return OKAY;
    if (kind == K_SHADOW) begin
      if (m_commit) return SLVERR;
      merged = ((m_shadow[addr] & ~strobe_mask(strb)) | bits) & shadow_mask(addr);
      if (apply) m_shadow[addr] = merged;
      return OKAY;
    end
    case (addr)
      12'h008: begin
        if (apply && bits[0]) m_starts++;
        if (apply && bits[1]) m_stops++;
      end
      12'h010: if (apply && bits[0]) m_commit = 1'b1;
      12'h014: if (apply) m_irq_status &= ~bits[4:0];
      12'h018: if (apply) m_irq_enable = ((m_irq_enable & ~strobe_mask(strb)) | bits) & 5'h1F;
      12'h050: if (apply) m_link_sel = ((m_link_sel & ~strobe_mask(strb)) | bits) & 4'hF;
      12'h030: begin
        merged = ((m_tbl_sel & ~strobe_mask(strb)) | bits) & 32'hF;
        if (busy || merged >= 8) return SLVERR;
        if (apply) begin
          m_tbl_sel = merged;
          m_tbl_addr = 18'd0;
          m_tbl_crc = 32'hFFFF_FFFF;
          m_tbl_valid[merged] = 1'b0;
        end
      end
      12'h034: begin
        if (busy) return SLVERR;
        if (apply) m_tbl_addr = ((m_tbl_addr & ~strobe_mask(strb)) | bits) & 32'h3FFFF;
      end
      12'h038: begin
        if (busy || m_tbl_addr >= table_size(m_tbl_sel)) return SLVERR;
        if (apply) begin
          m_tbl_crc = crc_bytes(m_tbl_crc, bits);
          m_tbl_addr++;
          m_tbl_valid[m_tbl_sel] = 1'b0;
        end
      end
      12'h03C: begin
        if (busy) return SLVERR;
        if (apply && (m_tbl_crc ^ 32'hFFFF_FFFF) == bits) m_tbl_valid[m_tbl_sel] = 1'b1;
      end
      default: ;
    endcase
    return OKAY;
  endfunction

  // Host write and read channels, aborted by a reset
  bit aborted = 1'b0;

  task automatic aw_channel(input logic [11:0] addr);
    repeat ($urandom_range(max_delay)) @(negedge clk);
    if (!rst_n) return;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    forever begin
      #(SETTLE);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (s_axil_awready) break;
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = 12'($urandom);
  endtask

  task automatic w_channel(input logic [31:0] data, input logic [3:0] strb);
    repeat ($urandom_range(max_delay)) @(negedge clk);
    if (!rst_n) return;
    s_axil_wvalid = 1'b1;
    s_axil_wdata  = data;
    s_axil_wstrb  = strb;
    forever begin
      #(SETTLE);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (s_axil_wready) break;
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_wvalid = 1'b0;
    s_axil_wdata  = $urandom;
    s_axil_wstrb  = 4'($urandom);
  endtask

  task automatic b_channel(output logic [1:0] resp);
    resp = 2'bxx;
    forever begin
      s_axil_bready = chance(ready_percent);
      #(SETTLE);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    fork
      aw_channel(addr);
      w_channel(data, strb);
    join
    if (aborted) return;
    b_channel(resp);
  endtask

  task automatic axi_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    repeat ($urandom_range(max_delay)) @(negedge clk);
    data = 32'hx;
    resp = 2'bxx;
    if (!rst_n) return;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    forever begin
      #(SETTLE);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (s_axil_arready) break;
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 12'($urandom);
    if (aborted) return;
    forever begin
      s_axil_rready = chance(ready_percent);
      #(SETTLE);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // Checked accesses against the model, run one at a time by one process
  localparam int OP_WRITE = 0;
  localparam int OP_READ = 1;
  localparam int OP_VALUE = 2;

  typedef struct {
    int kind;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } host_op_t;

  host_op_t op_q[$];
  int ops_issued = 0;
  int ops_done = 0;
  logic [31:0] op_value;

  task automatic host_op(input int kind, input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, output logic [31:0] value);
    host_op_t op;
    int ticket;
    op.kind = kind;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    op_q.push_back(op);
    ticket = ++ops_issued;
    wait (ops_done >= ticket);
    value = op_value;
  endtask

  initial begin
    forever begin
      host_op_t op;
      logic [1:0] want;
      logic [1:0] got;
      logic [31:0] data;
      wait (op_q.size() > 0);
      op = op_q.pop_front();
      if (op.kind == OP_WRITE) begin
        want = model_write(op.addr, op.data, op.strb, 1'b0);
        axi_write(op.addr, op.data, op.strb, got);
        if (got !== want)
          fail($sformatf(
               "write %03h <= %08h strobes %b: response %b, expected %b",
               op.addr,
               op.data,
               op.strb,
               got,
               want
               ));
        void'(model_write(op.addr, op.data, op.strb, 1'b1));
      end else begin
        axi_read(op.addr, data, got);
        op_value = data;
        if (op.kind == OP_VALUE) begin
          if (got !== OKAY) fail($sformatf("read %03h: response %b", op.addr, got));
        end else if (kind_of(op.addr) == K_NONE) begin
          if (got !== SLVERR)
            fail($sformatf("read %03h: response %b, expected SLVERR", op.addr, got));
        end else if (got !== OKAY) begin
          fail($sformatf("read %03h: response %b, expected OKAY", op.addr, got));
        end else if (data !== model_read(op.addr)) begin
          fail($sformatf("read %03h: %08h, expected %08h", op.addr, data, model_read(op.addr)));
        end
      end
      ops_done++;
    end
  end

  task automatic host_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    host_op(OP_WRITE, addr, data, strb, unused);
  endtask

  task automatic host_read(input logic [11:0] addr);
    logic [31:0] unused;
    host_op(OP_READ, addr, 32'd0, 4'd0, unused);
  endtask

  task automatic read_value(input logic [11:0] addr, output logic [31:0] data);
    host_op(OP_VALUE, addr, 32'd0, 4'd0, data);
  endtask

  // Working set against the copied shadow set
  task automatic check_working();
    logic [31:0] fir_i_words[4];
    logic [31:0] fir_q_words[4];
    bit ok = 1'b1;
    ok &= cfg_mode == m_work[12'h100][1:0] && cfg_op == m_work[12'h100][3:2];
    ok &= cfg_zone == m_work[12'h100][5:4] && cfg_passes == m_work[12'h100][12:8];
    ok &= cfg_events == m_work[12'h104] && cfg_lines == m_work[12'h108];
    ok &= cfg_nappes == m_work[12'h10C] && cfg_samples == m_work[12'h110];
    ok &= cfg_step == m_work[12'h114] && cfg_span == m_work[12'h118];
    ok &= cfg_r0 == m_work[12'h11C] && cfg_dr == m_work[12'h120];
    ok &= cfg_pitch == m_work[12'h124] && cfg_fnum == m_work[12'h128];
    ok &= cfg_skew == m_work[12'h12C] && cfg_env_shift == m_work[12'h130];
    ok &= cfg_log_gain == m_work[12'h134] && cfg_log_offset == m_work[12'h138];
    ok &= cfg_vol_base == m_work[12'h13C] && cfg_vol_stride == m_work[12'h140];
    ok &= cfg_vol_ring == m_work[12'h144] && cfg_trig_timeout == m_work[12'h148];
    ok &= cfg_evt_timeout == m_work[12'h14C];
    ok &= cfg_grid == {m_work[12'h150][14:8], m_work[12'h150][6:0]};
    ok &= cfg_planes == m_work[12'h154][13:0];
    for (int k = 0; k < 4; k++) begin
      ok &= cfg_fir_i[32*k+:32] == m_work[12'h180+4*k];
      ok &= cfg_fir_q[32*k+:32] == m_work[12'h190+4*k];
    end
    for (int k = 0; k < CHMASK_WORDS; k++) ok &= cfg_chmask[32*k+:32] == m_work[12'h200+4*k];
    ok &= cfg_hlth == {
      m_work[12'h170][13:0],
      m_work[12'h16C][13:0],
      m_work[12'h168][18:0],
      m_work[12'h164][18:0],
      m_work[12'h160][17:0],
      m_work[12'h15C][12:4],
      m_work[12'h158][3:0]
    };
    ok &= cfg_lv_enable == m_work[12'h1A0][0] && cfg_lv_nscale == m_work[12'h1A4][15:0];
    ok &= cfg_lv_az_x0 == m_work[12'h1A8][23:0] && cfg_lv_az_z0 == m_work[12'h1AC][23:0];
    ok &= cfg_lv_az_pixel == m_work[12'h1B0][15:0] && cfg_lv_az_a0 == m_work[12'h1B4][18:0];
    ok &= cfg_lv_az_lscale == m_work[12'h1B8][15:0];
    ok &= cfg_lv_el_x0 == m_work[12'h1BC][23:0] && cfg_lv_el_z0 == m_work[12'h1C0][23:0];
    ok &= cfg_lv_el_pixel == m_work[12'h1C4][15:0] && cfg_lv_el_a0 == m_work[12'h1C8][18:0];
    ok &= cfg_lv_el_lscale == m_work[12'h1CC][15:0];
    if (!ok) fail("working set differs from the copied shadow set");
  endtask

  // Copy as the sequencer does, one pulse at the falling edge
  task automatic pulse_swap();
    seq_swap = 1'b1;
    @(negedge clk);
    seq_swap = 1'b0;
    foreach (m_shadow[a]) m_work[a] = m_shadow[a];
    m_commit = 1'b0;
    @(negedge clk);
    check_working();
  endtask

  // Count start and stop pulses
  int starts_seen = 0;
  int stops_seen = 0;

  always @(posedge clk) begin
    if (rst_n && reg_start) starts_seen++;
    if (rst_n && reg_stop) stops_seen++;
  end

  // Every mapped and unmapped address
  task automatic sweep_reads();
    for (int a = 0; a < 12'h2A0; a += 4) host_read(a);
    for (int k = 0; k < 8; k++) host_read(12'h2A0 + 4 * $urandom_range(12'h358));
  endtask

  // Reset values, access of every register, and slave errors
  task automatic test_access();
    logic [11:0] addr;
    logic [31:0] value;
    logic [ 1:0] resp;
    $display("access: reset values of every address");
    sweep_reads();

    $display("access: writes to read-only and unmapped addresses");
    for (int a = 0; a < 12'h2A0; a += 4) begin
      if (kind_of(a) == K_RO || kind_of(a) == K_NONE) host_write(a, $urandom, 4'($urandom));
    end
    host_write(12'hFFC, $urandom);
    sweep_reads();

    $display("access: random writes with byte strobes");
    for (int n = 0; n < 600; n++) begin
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: begin
          do addr = 12'h100 + 4 * $urandom_range(63); while (kind_of(addr) != K_SHADOW);
          if (chance(30)) addr = 12'h200 + 4 * $urandom_range(CHMASK_WORDS - 1);
        end
        4: addr = 12'h018;
        5: addr = 12'h050;
        6: addr = 12'h034;
        7: addr = 12'h030;
        8: addr = 12'h010;
        default: addr = 12'h000 + 4 * $urandom_range(12'h3FF);
      endcase
      if (addr == 12'h008 || addr == 12'h02C || addr == 12'h038 || addr == 12'h03C || addr == 12'h014)
        addr = 12'h018;
      if (chance(50)) host_write(addr, $urandom, chance(60) ? 4'hF : 4'($urandom));
      else host_read(addr);
      if (m_commit && chance(20)) pulse_swap();
    end

    $display("access: control writes, write-only reads and byte offsets");
    host_write(12'h008, 32'h1);
    host_write(12'h008, 32'h2);
    host_write(12'h008, 32'h3, 4'h0);
    host_read(12'h008);
    host_read(12'h02C);
    host_read(12'h038);
    host_read(12'h03C);
    clocks(2);
    if (starts_seen != 1 || stops_seen != 1)
      fail($sformatf("%0d starts and %0d stops, expected 1 and 1", starts_seen, stops_seen));
    axi_read(12'h001, value, resp);
    if (resp !== OKAY || value !== model_read(12'h000)) fail("byte offset of ID not ignored");

    $display("access: a write and a read offered in the same clock");
    for (int n = 0; n < 20; n++) begin
      logic [31:0] data = $urandom;
      logic [31:0] got;
      int saved = max_delay;
      max_delay = 0;
      if (m_commit) pulse_swap();
      addr = 12'h134;
      fork
        axi_write(addr, data, 4'hF, resp);
        axi_read(addr, got, resp);
      join
      void'(model_write(addr, data, 4'hF, 1'b1));
      if (got !== model_read(addr))
        fail($sformatf("read in the write's clock saw %08h, expected %08h", got, model_read(addr)));
      max_delay = saved;
    end

    $display("access: statistics follow their inputs");
    randomize_stats();
    for (int a = 12'h044; a <= 12'h078; a += 4) host_read(a);
    host_read(12'h00C);
    host_read(12'h070);
  endtask

  // Commit protocol: gain, boundary, offset, commit, boundary
  logic [15:0] old_gain;
  logic [31:0] old_offset;
  logic [15:0] new_gain;
  logic [31:0] new_offset;
  bit          watch_pair = 1'b0;

  always @(negedge clk) begin
    if (watch_pair && rst_n) begin
      if (!((cfg_log_gain == old_gain && cfg_log_offset == old_offset) ||
            (cfg_log_gain == new_gain && cfg_log_offset == new_offset)))
        fail($sformatf("working set mixes gain %04h with offset %08h", cfg_log_gain, cfg_log_offset
             ));
    end
  end

  // A volume boundary as the sequencer makes it while running
  task automatic boundary();
    if (reg_commit) pulse_swap();
    else clocks(2);
  endtask

  task automatic test_commit();
    logic [1:0] resp;
    $display("commit: start copies the shadow set");
    old_gain   = 16'($urandom);
    old_offset = $urandom;
    new_gain   = old_gain ^ 16'h5A5A;
    new_offset = old_offset ^ 32'h0F0F_0F0F;
    host_write(12'h134, old_gain);
    host_write(12'h138, old_offset);
    pulse_swap();
    seq_running = 1'b1;
    watch_pair  = 1'b1;

    $display("commit: gain written, boundary, offset written, commit, boundary");
    host_write(12'h134, new_gain);
    boundary();
    if (cfg_log_gain != old_gain) fail("gain copied at a boundary without commit");
    host_write(12'h138, new_offset);
    boundary();
    host_write(12'h010, 32'h1);
    host_read(12'h010);
    host_read(12'h00C);
    host_write(12'h134, 32'h1234);
    host_write(12'h100, 32'h1);
    host_write(12'h200, 32'h1);
    boundary();
    if (cfg_log_gain != new_gain || cfg_log_offset != new_offset)
      fail("commit did not copy both values");
    host_read(12'h010);
    host_write(12'h134, new_gain);
    watch_pair = 1'b0;

    $display("commit: COMMIT written around the clock of the copy");
    max_delay = 0;
    ready_percent = 100;
    for (int offset = 0; offset < 4; offset++) begin
      logic [1:0] got;
      longint effect_cycle;
      longint swap_cycle;
      bit expect_pending;
      host_write(12'h010, 32'h1);
      fork
        axi_write(12'h010, 32'h1, 4'hF, got);
        begin
          // Follow the write to find the clock it takes effect
          @(negedge clk);
          while (!s_axil_bvalid) @(negedge clk);
          effect_cycle = cycle;
        end
        begin
          clocks(offset);
          seq_swap   = 1'b1;
          swap_cycle = cycle + 1;
          @(negedge clk);
          seq_swap = 1'b0;
        end
      join
      foreach (m_shadow[a]) m_work[a] = m_shadow[a];
      expect_pending = effect_cycle >= swap_cycle;
      $display("commit: write takes effect in clock %0d, copy in clock %0d, pending %0b",
               effect_cycle, swap_cycle, reg_commit);
      if (reg_commit !== expect_pending)
        fail($sformatf(
             "pending %0b after a COMMIT write %0d clocks from the copy",
             reg_commit,
             effect_cycle - swap_cycle
             ));
      m_commit = reg_commit;
      check_working();
      if (m_commit) pulse_swap();
    end
    max_delay = 3;
    ready_percent = 70;
    seq_running = 1'b0;
  endtask

  // Table loads with good and bad CRCs
  int loads_expected = 0;
  int loads_seen = 0;
  logic [3:0] load_sel_q[$];
  logic [17:0] load_addr_q[$];
  logic [31:0] load_data_q[$];

  always @(negedge clk) begin
    if (rst_n && tbl_ld_en) begin
      loads_seen++;
      if (load_sel_q.size() == 0) begin
        fail("table load with nothing written");
      end else begin
        automatic logic [ 3:0] sel = load_sel_q.pop_front();
        automatic logic [17:0] addr = load_addr_q.pop_front();
        automatic logic [31:0] data = load_data_q.pop_front();
        if (tbl_ld_sel != sel || tbl_ld_addr != addr || tbl_ld_data != data)
          fail($sformatf(
               "load %0d:%0h <= %08h, expected %0d:%0h <= %08h",
               tbl_ld_sel,
               tbl_ld_addr,
               tbl_ld_data,
               sel,
               addr,
               data
               ));
      end
    end
  end

  task automatic load_word(input logic [31:0] data);
    if (!seq_running && m_tbl_addr < table_size(m_tbl_sel)) begin
      load_sel_q.push_back(m_tbl_sel);
      load_addr_q.push_back(m_tbl_addr);
      load_data_q.push_back(data);
      loads_expected++;
    end
    host_write(12'h038, data);
  endtask

  task automatic load_table(input int sel, input int words, input bit good);
    logic [31:0] crc = 32'hFFFF_FFFF;
    logic [31:0] data;
    host_write(12'h030, sel);
    for (int i = 0; i < words; i++) begin
      data = $urandom;
      crc  = crc_bytes(crc, data);
      load_word(data);
    end
    host_write(12'h03C, good ? crc ^ 32'hFFFF_FFFF : crc);
  endtask

  task automatic test_tables();
    logic [31:0] count;
    $display("tables: load every table with a good CRC");
    for (int t = 0; t < 8; t++) begin
      int words = table_size(t) > 300 ? 300 : table_size(t);
      load_table(t, words, 1'b1);
      host_read(12'h040);
      host_read(12'h034);
    end
    if (reg_tbl_valid != 8'hFF) fail($sformatf("valid flags %02h after good loads", reg_tbl_valid));

    $display("tables: a bad CRC leaves the flag clear and writes a record");
    load_table(5, 7, 1'b0);
    host_read(12'h040);
    clocks(8);
    read_value(12'h020, count);
    if (count[5:0] != 6'd1) fail($sformatf("%0d records after a bad CRC", count[5:0]));
    read_value(12'h024, count);
    if (count[31:20] != {GBF_FT_TBL_CRC, GBF_UNIT_REG} || count[19:8] != 12'd5)
      fail($sformatf("CRC record word 0 %08h", count));
    host_write(12'h02C, 32'h1);
    m_irq_status = 5'h2;

    $display("tables: the last word of a table, then one past the end");
    host_write(12'h030, 32'h7);
    host_write(12'h034, table_size(7) - 1);
    load_word($urandom);
    load_word($urandom);
    host_read(12'h034);
    host_write(12'h030, 32'h2);
    host_write(12'h034, 32'h3FFFF);
    load_word($urandom);

    $display("tables: selects outside the table list");
    host_write(12'h030, 32'h8);
    host_write(12'h030, 32'hF);
    host_write(12'h030, 32'h0100, 4'h2);
    host_read(12'h030);

    $display("tables: loads refused while running");
    load_table(4, 64, 1'b1);
    seq_running = 1'b1;
    host_write(12'h030, 32'h3);
    host_write(12'h034, 32'h10);
    load_word($urandom);
    host_write(12'h03C, 32'h0);
    host_read(12'h040);
    seq_running = 1'b0;
    host_read(12'h034);

    $display("tables: a data write clears the flag until a new CRC");
    host_write(12'h034, 32'h0);
    load_word($urandom);
    host_read(12'h040);
    clocks(4);
    if (loads_seen != loads_expected)
      fail($sformatf("%0d loads, expected %0d", loads_seen, loads_expected));
  endtask

  // Record sources
  logic [43:0] src_q[SOURCES][$];
  logic [63:0] expect_q[8][$];
  int src_gap_percent = 30;
  longint offer_cycle[SOURCES];
  longint arbiter_wait_max = 0;
  longint lnk_wait_max = 0;

  function automatic int source_unit(input int s);
    case (s)
      0: return GBF_UNIT_LNK;
      1: return GBF_UNIT_WIN;
      2: return GBF_UNIT_DAS;
      3: return GBF_UNIT_CMP;
      default: return GBF_UNIT_SEQ;
    endcase
  endfunction
  bit check_arbiter = 1'b0;

  function automatic logic [43:0] random_record();
    /* verilator no_inline_task */
    return {8'($urandom), 12'($urandom), 8'($urandom), 16'($urandom)};
  endfunction

  function automatic logic [63:0] queued(input logic [43:0] rec, input int unit);
    return {rec[43:36], 4'(unit), rec[35:24], rec[23:16], seq_vol_number, rec[15:0]};
  endfunction

  // Offer at the falling edge, and see the grant before the rising edge
  logic [SOURCES-1:0] src_taken = '0;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (src_taken[s]) begin
          src_valid[s] = 1'b0;
          src_taken[s] = 1'b0;
        end
        if (!src_valid[s] && src_q[s].size() > 0 && !chance(src_gap_percent)) begin
          src_valid[s] = 1'b1;
          src_data[s] = src_q[s].pop_front();
          offer_cycle[s] = cycle;
        end else if (!src_valid[s]) begin
          src_data[s] = random_record();
        end
      end
      #(SETTLE);
      for (int s = 0; s < SOURCES; s++) begin
        if (src_valid[s] && src_ready[s]) begin
          automatic longint wait_clocks = cycle - offer_cycle[s];
          automatic int unit = source_unit(s);
          if (s == 0 && wait_clocks > lnk_wait_max) lnk_wait_max = wait_clocks;
          if (s != 0 && wait_clocks > arbiter_wait_max) arbiter_wait_max = wait_clocks;
          if (check_arbiter && wait_clocks > ((s == 0) ? LNK_BOUND : ARBITER_BOUND))
            fail($sformatf("source %0d waited %0d clocks", s, wait_clocks));
          expect_q[unit].push_back(queued(src_data[s], unit));
          src_taken[s] = 1'b1;
        end
      end
    end else begin
      src_valid = '0;
      src_taken = '0;
    end
  end

  // Pop one record and match it to the queue of its unit
  task automatic pop_check();
    logic [31:0] word0;
    logic [31:0] word1;
    logic [63:0] want;
    logic [31:0] status;
    int unit;
    int guard = 0;
    do begin
      read_value(12'h020, status);
      guard++;
    end while (status[5:0] == 6'd0 && guard < 20);
    read_value(12'h024, word0);
    read_value(12'h028, word1);
    unit = word0[23:20];
    if (unit < 1 || unit > 7 || expect_q[unit].size() == 0) begin
      fail($sformatf(
           "record %08h %08h from no pending source, status %08h, count %0d",
           word0,
           word1,
           status,
           dut.u_fault.reg_count
           ));
    end else begin
      want = expect_q[unit].pop_front();
      if ({word0, word1} !== want)
        fail($sformatf("record %08h %08h, expected %016h", word0, word1, want));
    end
    host_write(12'h02C, 32'h1);
  endtask

  function automatic int expected_total();
    int total = 0;
    for (int u = 1; u < 8; u++) total += expect_q[u].size();
    return total;
  endfunction

  task automatic wait_sources();
    int guard = 0;
    while ((src_q[0].size() + src_q[1].size() + src_q[2].size() + src_q[3].size() + src_q[4].size() > 0 ||
            src_valid != '0 || src_taken != '0) && guard < 10000) begin
      @(negedge clk);
      guard++;
    end
    clocks(4);
  endtask

  // Health records, offered in every clock while any wait
  logic [43:0] hlth_q[$];
  logic hlth_taken = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (hlth_taken) begin
        hlth_valid = 1'b0;
        hlth_taken = 1'b0;
      end
      if (!hlth_valid && hlth_q.size() > 0) begin
        hlth_valid = 1'b1;
        hlth_data  = hlth_q.pop_front();
      end
      #(SETTLE);
      if (hlth_valid && hlth_rec_ready) begin
        expect_q[GBF_UNIT_HLTH].push_back(queued(hlth_data, GBF_UNIT_HLTH));
        hlth_taken = 1'b1;
      end
    end else begin
      hlth_valid = 1'b0;
      hlth_taken = 1'b0;
    end
  end

  // Pop one record and match it to any pending record of its unit
  task automatic pop_match();
    logic [31:0] word0;
    logic [31:0] word1;
    int unit;
    int found = -1;
    read_value(12'h024, word0);
    read_value(12'h028, word1);
    unit = word0[23:20];
    if (unit >= 1 && unit <= 7) begin
      foreach (expect_q[unit][i]) if (found < 0 && expect_q[unit][i] === {word0, word1}) found = i;
    end
    if (found < 0) fail($sformatf("record %08h %08h matches no pending record", word0, word1));
    else expect_q[unit].delete(found);
    host_write(12'h02C, 32'h1);
  endtask

  // Every record source offers in one clock, the table double-bit error included
  task automatic test_all_sources();
    localparam int PER_SOURCE = 5;
    logic [31:0] value;
    logic [15:0] dbe_addr;
    longint start_cycle;
    longint crc_cycle = -1;
    longint full_cycle;
    int guard = 0;
    int total;

    $display("all sources: load table 3 without its CRC");
    seq_vol_number = 16'($urandom);
    seq_evt_id = 8'($urandom);
    dbe_addr = 16'($urandom);
    host_write(12'h018, 32'h1F);
    host_write(12'h030, 32'h3);
    for (int i = 0; i < 6; i++) load_word($urandom);

    $display("all sources: %0d records from each of the six units with record ports", PER_SOURCE);
    src_gap_percent = 0;
    check_arbiter = 1'b0;
    @(negedge clk);
    start_cycle = cycle;
    for (int n = 0; n < PER_SOURCE; n++) begin
      for (int s = 0; s < SOURCES; s++) src_q[s].push_back(random_record());
      hlth_q.push_back({GBF_FT_HLTH, 12'($urandom_range(GBF_N_CH - 1)), 8'($urandom), 10'd0, 6'($urandom)});
    end

    // Fail the CRC check and raise a table double-bit error while the sources wait.
    // The mismatch clock is taken from inside the register file only to time the
    // double-bit error, so that both table records wait together.
    $display("all sources: a CRC mismatch and a table double-bit error meet them");
    fork
      host_write(12'h03C, 32'h0);
      begin
        while (!dut.reg_crc_fail && guard < 200) begin
          @(negedge clk);
          guard++;
        end
        crc_cycle = cycle;
        tbl_dbe = 16'h0004;
        tbl_err_addr = dbe_addr;
        @(negedge clk);
        tbl_dbe = 16'h0;
        tbl_err_addr = 16'h0;
      end
    join
    if (crc_cycle < 0 || guard >= 200) fail("no CRC mismatch seen");
    expect_q[GBF_UNIT_REG].push_back({GBF_FT_TBL_CRC, GBF_UNIT_REG, 12'd3, seq_evt_id, seq_vol_number, 16'd0});
    expect_q[GBF_UNIT_REG].push_back({GBF_FT_TBL_DBE, GBF_UNIT_REG, 12'd2, seq_evt_id, seq_vol_number,
                                      dbe_addr});

    // Poll the count, and bound the latency by the clock the read completes
    total = (SOURCES + 1) * PER_SOURCE + 2;
    guard = 0;
    do begin
      read_value(12'h020, value);
      guard++;
    end while (value[5:0] != 6'(total) && guard < 40);
    full_cycle = cycle;
    $display("all sources: %0d records queued %0d clocks after the first offer, %0d lost",
             value[5:0], full_cycle - start_cycle, value[31:16]);
    if (value[5:0] != 6'(total)) fail($sformatf("%0d records queued, expected %0d", value[5:0], total));
    if (value[31:16] != 16'd0) fail($sformatf("%0d records lost", value[31:16]));
    if (full_cycle - start_cycle > 64)
      fail($sformatf("records queued %0d clocks after the first offer", full_cycle - start_cycle));
    if (expected_total() != total)
      fail($sformatf("%0d records taken from the sources, expected %0d", expected_total(), total));

    $display("all sources: pop and match every record");
    for (int n = 0; n < int'(value[5:0]); n++) pop_match();
    for (int u = 1; u < 8; u++)
      foreach (expect_q[u][i]) fail($sformatf("record %016h never queued", expect_q[u][i]));
    read_value(12'h020, value);
    if (value[5:0] != 6'd0) fail($sformatf("%0d records left after the pops", value[5:0]));
  endtask

  task automatic test_faults();
    logic [31:0] value;
    int lost_before;
    $display("faults: empty queue reads zero");
    host_read(12'h020);
    host_read(12'h024);
    host_read(12'h028);
    host_write(12'h018, 32'h1F);

    $display("faults: every source at once, round robin within %0d clocks", ARBITER_BOUND);
    check_arbiter   = 1'b1;
    src_gap_percent = 0;
    seq_vol_number  = 16'($urandom);
    for (int n = 0; n < 5; n++) begin
      for (int s = 0; s < SOURCES; s++) src_q[s].push_back(random_record());
    end
    wait_sources();
    check_arbiter = 1'b0;
    $display("faults: longest wait for a grant %0d clocks for the link unit, %0d for the others",
             lnk_wait_max, arbiter_wait_max);
    read_value(12'h020, value);
    if (value[5:0] != 6'(expected_total()))
      fail($sformatf("%0d records queued, expected %0d", value[5:0], expected_total()));
    if (irq !== 1'b1) fail("no interrupt for queued records");
    while (expected_total() > 0) pop_check();
    host_write(12'h014, 32'h2);
    m_irq_status = 5'd0;
    clocks(2);
    if (irq !== 1'b0) fail("interrupt stays after W1C");

    $display("faults: random traffic with pops");
    src_gap_percent = 60;
    for (int n = 0; n < 80; n++) begin
      int s = $urandom_range(SOURCES - 1);
      while (expected_total() + src_q[4].size() + src_q[0].size() + src_q[1].size() + src_q[2].size() +
             src_q[3].size() >= 24)
      pop_check();
      src_q[s].push_back(random_record());
      if (chance(30) && expected_total() > 0) pop_check();
    end
    wait_sources();
    while (expected_total() > 0) pop_check();

    $display("faults: the link unit offers in every clock while every source offers");
    check_arbiter = 1'b1;
    src_gap_percent = 0;
    for (int n = 0; n < 12; n++) src_q[0].push_back(random_record());
    for (int n = 0; n < 3; n++)
      for (int s = 1; s < SOURCES; s++) src_q[s].push_back(random_record());
    wait_sources();
    check_arbiter = 1'b0;
    read_value(12'h020, value);
    if (value[31:16] != 16'd0 || value[5:0] != 6'(expected_total()))
      fail($sformatf(
           "status %08h after a link burst, expected %0d queued and none lost",
           value,
           expected_total()
           ));
    while (expected_total() > 0) pop_check();

    $display("faults: fill the queue, then overflow");
    src_gap_percent = 0;
    for (int n = 0; n < QUEUE_DEPTH + 5; n++) src_q[0].push_back(random_record());
    wait_sources();
    read_value(12'h020, value);
    if (value !== {16'd5, 10'd0, 6'd32})
      fail($sformatf("status %08h after overflow, expected 32 queued and 5 lost", value));
    read_value(12'h014, value);
    if (value[3] !== 1'b1) fail("no overflow interrupt");
    for (int n = 0; n < 5; n++) void'(expect_q[GBF_UNIT_LNK].pop_back());
    m_queue_lost += 5;
    host_read(12'h0D0);

    $display("faults: health records dropped in the health unit add to REC_LOST_TOTAL");
    for (int n = 0; n < 40; n++) begin
      int count = $urandom_range(16);
      @(negedge clk);
      hlth_rec_lost = 5'(count);
      m_hlth_lost += 32'(count);
    end
    @(negedge clk);
    hlth_rec_lost = 5'd0;
    clocks(4);
    host_read(12'h0D0);
    read_value(12'h0D0, value);
    $display("faults: REC_LOST_TOTAL %0d with %0d health records lost", value, m_hlth_lost);

    $display("faults: REC_LOST_TOTAL at its limit, then saturated");
    begin
      logic [31:0] lnk_before = lnk_rec_lost;
      lnk_rec_lost = 32'hFFFF_FFFF - seq_rec_lost - m_own_lost - m_queue_lost - m_hlth_lost;
      clocks(4);
      read_value(12'h0D0, value);
      if (value !== 32'hFFFF_FFFF) fail($sformatf("REC_LOST_TOTAL %08h at the limit", value));
      @(negedge clk);
      hlth_rec_lost = 5'd3;
      m_hlth_lost += 32'd3;
      @(negedge clk);
      hlth_rec_lost = 5'd0;
      clocks(4);
      read_value(12'h0D0, value);
      if (value !== 32'hFFFF_FFFF) fail($sformatf("REC_LOST_TOTAL %08h past the limit", value));
      host_read(12'h0D0);
      lnk_rec_lost = lnk_before;
      clocks(4);
      host_read(12'h0D0);
    end

    $display("faults: a push in the clock of a pop while full");
    max_delay = 0;
    ready_percent = 100;
    begin
      bit met = 1'b0;
      for (int offset = 0; offset < 8; offset++) begin
        int lost_after;
        bit coincide = 1'b0;
        read_value(12'h020, value);
        lost_before = value[31:16];
        if (value[5:0] != 6'd32) fail("queue not full before the pop");
        fork
          begin
            clocks(3);
            host_write(12'h02C, 32'h1);
          end
          begin
            clocks(offset);
            src_q[SRC_SEQ].push_back(random_record());
          end
          begin
            repeat (16) begin
              @(posedge clk);
              #(SETTLE);
              if (dut.u_fault.reg_pop_go && dut.u_fault.reg_push_s1) coincide = 1'b1;
            end
          end
        join
        void'(expect_q[GBF_UNIT_LNK].pop_front());
        clocks(6);
        read_value(12'h020, value);
        lost_after = value[31:16];
        if (coincide) begin
          met = 1'b1;
          if (lost_after != lost_before || value[5:0] != 6'd32)
            fail($sformatf(
                 "push in the pop's clock lost: %0d queued, %0d lost", value[5:0], lost_after));
        end
        if (lost_after != lost_before) begin
          void'(expect_q[GBF_UNIT_SEQ].pop_back());
          m_queue_lost += 1;
          if (value[5:0] != 6'd31) fail("dropped record but the queue is not 31");
          src_q[0].push_back(random_record());
          wait_sources();
        end
      end
      if (!met) fail("no push met a pop in the same clock");
    end
    max_delay = 3;
    ready_percent = 70;

    $display("faults: drain, clear the lost count");
    while (expected_total() > 0) pop_check();
    host_write(12'h02C, 32'h2);
    read_value(12'h020, value);
    if (value !== 32'd0) fail($sformatf("status %08h after drain and clear", value));
  endtask

  // Interrupt status, enable and W1C with every source
  task automatic test_irq();
    logic [31:0] value;
    $display("irq: sources set status, enable gates the pin");
    host_write(12'h014, 32'h1F);
    host_write(12'h018, 32'h0);
    seq_irq_vol_done = 1'b1;
    @(negedge clk);
    seq_irq_vol_done = 1'b0;
    seq_irq_stopped  = 1'b1;
    @(negedge clk);
    seq_irq_stopped = 1'b0;
    clocks(2);
    read_value(12'h014, value);
    if (value[4:0] != 5'b00101)
      fail($sformatf("status %02h after volume done and stop", value[4:0]));
    if (irq !== 1'b0) fail("interrupt while disabled");
    host_write(12'h018, 32'h4);
    clocks(2);
    if (irq !== 1'b1) fail("no interrupt with the stop enabled");
    host_write(12'h014, 32'h4);
    clocks(2);
    if (irq !== 1'b0) fail("interrupt after clearing the stop");
    read_value(12'h014, value);
    if (value[4:0] != 5'b00001) fail("W1C cleared the wrong bit");
    host_write(12'h014, 32'h1F);

    $display("irq: table errors, counts and records");
    host_write(12'h018, 32'h10);
    $display("irq: corrected words of several copies in one clock are each counted");
    tbl_sbe = 16'h00C7;
    wgt_sbe_count = 8'd13;
    rxd_sbe_count = 8'd5;
    @(negedge clk);
    tbl_sbe = 16'h0;
    wgt_sbe_count = 8'd0;
    rxd_sbe_count = 8'd0;
    m_sbe_count = 20;
    tbl_dbe = 16'h0004;
    tbl_err_addr = 16'h1234;
    @(negedge clk);
    tbl_dbe = 16'h0;
    tbl_err_addr = 16'h0;
    clocks(3);
    if (irq !== 1'b1) fail("no interrupt for a table double-bit error");
    host_read(12'h044);
    tbl_dbe = 16'h0004;
    tbl_err_addr = 16'h0055;
    @(negedge clk);
    tbl_dbe = 16'h0;
    tbl_err_addr = 16'h0;
    clocks(8);
    read_value(12'h020, value);
    if (value[5:0] != 6'd1)
      fail($sformatf("%0d records for two double-bit errors in one table", value[5:0]));
    read_value(12'h024, value);
    if (value !== {GBF_FT_TBL_DBE, GBF_UNIT_REG, 12'd2, seq_evt_id})
      fail($sformatf("table record word 0 %08h", value));
    read_value(12'h028, value);
    if (value !== {seq_vol_number, 16'h1234}) fail($sformatf("table record word 1 %08h", value));
    host_write(12'h02C, 32'h1);

    $display("irq: a start re-arms the table record");
    host_write(12'h008, 32'h1);
    tbl_dbe = 16'h0004;
    tbl_err_addr = 16'h0077;
    @(negedge clk);
    tbl_dbe = 16'h0;
    tbl_err_addr = 16'h0;
    clocks(8);
    read_value(12'h020, value);
    if (value[5:0] != 6'd1) fail("no record after the start re-armed the table");
    read_value(12'h028, value);
    if (value[15:0] != 16'h0077) fail("wrong address in the re-armed record");
    host_write(12'h02C, 32'h1);
  endtask

  // Reset in mid-transaction and an access in the first clock after
  task automatic test_reset();
    logic [ 1:0] resp;
    logic [31:0] value;
    $display("reset: registers written, then reset with a write and a read in flight");
    host_write(12'h134, 32'h1111);
    host_write(12'h018, 32'h1F);
    host_write(12'h050, 32'h3);
    pulse_swap();
    fork
      begin
        axi_write(12'h108, 32'h55, 4'hF, resp);
      end
      begin
        logic [31:0] data;
        axi_read(12'h134, data, resp);
      end
      begin
        @(negedge clk);
        #(0.9);
        rst_n = 1'b0;
      end
    join
    aborted = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid)
        fail("the port is active in reset");
    end

    $display("reset: valid held through reset is taken in the first clock after");
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = 12'h134;
    @(negedge clk);
    #(0.7);
    rst_n = 1'b1;
    model_reset();
    begin
      int waited = 0;
      @(negedge clk);
      while (!(s_axil_arvalid && s_axil_arready)) begin
        #(SETTLE);
        if (s_axil_arready) break;
        @(negedge clk);
        waited++;
      end
      $display("reset: address taken %0d clocks after the first clock", waited);
      if (waited > 1) fail("read not taken right after reset");
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      s_axil_rready  = 1'b1;
      while (!s_axil_rvalid) @(negedge clk);
      if (s_axil_rdata !== 32'd0 || s_axil_rresp !== OKAY)
        fail("read after reset saw the old value");
      @(negedge clk);
      s_axil_rready = 1'b0;
    end
    check_working();
    if (irq !== 1'b0 || reg_link_sel !== 4'd0 || reg_tbl_valid !== 8'd0)
      fail("outputs not at reset values");
    sweep_reads();

    $display("reset: a write in the first clock after a second reset");
    rst_n = 1'b0;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = 12'h108;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = 32'h42;
    s_axil_wstrb = 4'hF;
    clocks(3);
    #(0.7);
    rst_n = 1'b1;
    @(negedge clk);
    fork
      begin
        while (!s_axil_awready) begin
          @(negedge clk);
        end
        @(negedge clk);
        s_axil_awvalid = 1'b0;
      end
      begin
        while (!s_axil_wready) begin
          @(negedge clk);
        end
        @(negedge clk);
        s_axil_wvalid = 1'b0;
      end
    join
    b_channel(resp);
    if (resp !== OKAY) fail("write after reset refused");
    void'(model_write(12'h108, 32'h42, 4'hF, 1'b1));
    host_read(12'h108);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_reg: test %s, seed %0d, %0d channels", test_name, seed, GBF_N_CH);
    for (int s = 0; s < SOURCES; s++) src_data[s] = 44'd0;
    randomize_stats();
    model_reset();
    m_irq_status = 5'd0;
    m_queue_count = 0;
    m_lost = 0;
    m_starts = 0;
    m_stops = 0;
    clocks(3);
    #(0.7);
    rst_n = 1'b1;
    clocks(2);
    // A test name may carry a build suffix, as in reg_access_1024
    if (is_test("reg_access")) test_access();
    else if (is_test("reg_commit")) test_commit();
    else if (is_test("reg_tables")) test_tables();
    else if (is_test("reg_faults")) begin
      test_faults();
      test_irq();
    end else if (is_test("reg_all_sources")) test_all_sources();
    else if (is_test("reg_reset")) test_reset();
    else fail($sformatf("unknown test %s", test_name));
    clocks(4);
    finish();
  end

endmodule
