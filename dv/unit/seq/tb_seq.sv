// Sequencer testbench
`timescale 1ns / 1ps
`include "gbf_build.vh"

module tb_seq;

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
  localparam int RECORD_BOUND = 64;
  localparam int READ_CLOCKS = GBF_RXD_LATENCY + GBF_WIN_RD_LATENCY;

  // Faults planned for an attempt
  localparam int F_NONE = 0;
  localparam int F_LOST = 1;
  localparam int F_LINK = 2;
  localparam int F_OVERRUN = 3;
  localparam int F_HANG = 4;
  localparam int F_AXI = 5;
  localparam int F_DBE = 6;
  localparam int F_TRIG_EDGE = 7;
  localparam int F_TRIG_LATE = 8;
  localparam int F_DONE_EDGE = 9;
  localparam int F_DONE_LATE = 10;
  localparam int F_AXI_ARMED = 11;
  localparam int F_AXI_REQ = 12;

  // Clock and reset
  logic clk = 1'b0;
  // The testbench reads the reset to qualify its monitors, not as a flop.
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
  logic         tbl_ld_en = 1'b0;
  logic [  3:0] tbl_ld_sel = 4'd0;
  logic [ 17:0] tbl_ld_addr = 18'd0;
  logic [ 31:0] tbl_ld_data = 32'd0;
  logic         reg_start = 1'b0;
  logic         reg_stop = 1'b0;
  logic         reg_commit = 1'b0;
  logic [  7:0] reg_tbl_valid = 8'hFF;
  logic         reg_tbl_dbe = 1'b0;
  logic         seq_swap;
  logic [  1:0] cfg_mode = 2'd0;
  logic [  1:0] cfg_zone = 2'd0;
  logic [  4:0] cfg_passes = 5'd0;
  logic [  8:0] cfg_events = 9'd0;
  logic [  7:0] cfg_lines = 8'd0;
  logic [  9:0] cfg_nappes = 10'd0;
  logic [ 13:0] cfg_samples = 14'd0;
  logic [ 12:0] cfg_step = 13'd0;
  logic [ 10:0] cfg_span = 11'd0;
  logic [ 15:0] cfg_r0 = 16'd0;
  logic [ 11:0] cfg_dr = 12'd0;
  logic [  7:0] cfg_skew = 8'd0;
  logic [  2:0] cfg_vol_ring = 3'd0;
  logic [ 23:0] cfg_trig_timeout = 24'd0;
  logic [ 31:0] cfg_evt_timeout = 32'd0;
  logic [ 13:0] cfg_grid = 14'd0;
  logic         tx_trigger = 1'b0;
  logic         txr_valid;
  logic         txr_ready = 1'b0;
  logic [  7:0] txr_event_id;
  logic [  5:0] txr_origin;
  logic         txd_fp_valid = 1'b0;
  logic         txd_reads_done = 1'b0;
  logic         lnk_lost = 1'b0;
  logic         win_overrun = 1'b0;
  logic         cmp_axi_err = 1'b0;
  logic         cmp_vol_done = 1'b0;
  logic         seq_evt_start;
  logic         seq_evt_active;
  logic         seq_evt_abort;
  logic [  7:0] seq_evt_id;
  logic [  5:0] seq_evt_origin;
  logic [  5:0] seq_evt_az0;
  logic [  5:0] seq_evt_el0;
  logic [  6:0] seq_evt_width;
  logic [  6:0] seq_evt_height;
  logic [  7:0] seq_evt_brick;
  logic [  4:0] seq_evt_pass;
  logic [  7:0] seq_evt_index;
  logic         seq_vol_start;
  logic [ 15:0] seq_vol_number;
  logic         seq_vol_end;
  logic         seq_vol_aborted;
  logic [255:0] seq_group_valid;
  logic         seq_running;
  logic         seq_stopping;
  logic         seq_cfg_error;
  logic         seq_table_fault;
  logic [ 15:0] seq_vol_count;
  logic         seq_irq_vol_done;
  logic         seq_irq_stopped;
  logic         seq_rec_valid;
  logic         seq_rec_ready = 1'b1;
  logic [ 43:0] seq_rec_data;
  logic [ 31:0] seq_rec_lost;
  logic [  1:0] cfg_op = 2'd0;
  logic [ 13:0] cfg_planes = 14'd0;
  logic [  3:0] cfg_env_shift = 4'd0;
  logic [ 31:0] cfg_vol_base = 32'd0;
  logic [ 31:0] cfg_vol_stride = 32'd0;
  logic [ 15:0] seq_tbl_sbe;
  logic [ 15:0] seq_tbl_dbe;
  logic [ 15:0] seq_tbl_err_addr;

  gbf_seq dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbl_ld_en       (tbl_ld_en),
      .tbl_ld_sel      (tbl_ld_sel),
      .tbl_ld_addr     (tbl_ld_addr),
      .tbl_ld_data     (tbl_ld_data),
      .reg_start       (reg_start),
      .reg_stop        (reg_stop),
      .reg_commit      (reg_commit),
      .reg_tbl_valid   (reg_tbl_valid),
      .reg_tbl_dbe     (reg_tbl_dbe),
      .seq_swap        (seq_swap),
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
      .cfg_skew        (cfg_skew),
      .cfg_vol_ring    (cfg_vol_ring),
      .cfg_trig_timeout(cfg_trig_timeout),
      .cfg_evt_timeout (cfg_evt_timeout),
      .cfg_grid        (cfg_grid),
      .cfg_planes      (cfg_planes),
      .cfg_env_shift   (cfg_env_shift),
      .cfg_vol_base    (cfg_vol_base),
      .cfg_vol_stride  (cfg_vol_stride),
      .tx_trigger      (tx_trigger),
      .txr_valid       (txr_valid),
      .txr_ready       (txr_ready),
      .txr_event_id    (txr_event_id),
      .txr_origin      (txr_origin),
      .txd_fp_valid    (txd_fp_valid),
      .txd_reads_done  (txd_reads_done),
      .lnk_lost        (lnk_lost),
      .win_overrun     (win_overrun),
      .cmp_axi_err     (cmp_axi_err),
      .cmp_vol_done    (cmp_vol_done),
      .seq_evt_start   (seq_evt_start),
      .seq_evt_active  (seq_evt_active),
      .seq_evt_abort   (seq_evt_abort),
      .seq_evt_id      (seq_evt_id),
      .seq_evt_origin  (seq_evt_origin),
      .seq_evt_az0     (seq_evt_az0),
      .seq_evt_el0     (seq_evt_el0),
      .seq_evt_width   (seq_evt_width),
      .seq_evt_height  (seq_evt_height),
      .seq_evt_brick   (seq_evt_brick),
      .seq_evt_pass    (seq_evt_pass),
      .seq_evt_index   (seq_evt_index),
      .seq_vol_start   (seq_vol_start),
      .seq_vol_number  (seq_vol_number),
      .seq_vol_end     (seq_vol_end),
      .seq_vol_aborted (seq_vol_aborted),
      .seq_group_valid (seq_group_valid),
      .seq_running     (seq_running),
      .seq_stopping    (seq_stopping),
      .seq_cfg_error   (seq_cfg_error),
      .seq_table_fault (seq_table_fault),
      .seq_vol_count   (seq_vol_count),
      .seq_irq_vol_done(seq_irq_vol_done),
      .seq_irq_stopped (seq_irq_stopped),
      .seq_rec_valid   (seq_rec_valid),
      .seq_rec_ready   (seq_rec_ready),
      .seq_rec_data    (seq_rec_data),
      .seq_rec_lost    (seq_rec_lost),
      .seq_tbl_sbe     (seq_tbl_sbe),
      .seq_tbl_dbe     (seq_tbl_dbe),
      .seq_tbl_err_addr(seq_tbl_err_addr)
  );

  // Test control
  string test_name = "seq_siri";
  int unsigned seed = 1;
  int errors = 0;
  string first_error = "";
  longint cycle = 0;
  longint watchdog = 3000000;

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

  task automatic clocks(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Configuration, written into a shadow copy and taken at the swap
  typedef struct {
    int mode;
    int zone;
    int passes;
    int events;
    int lines;
    int nappes;
    int samples;
    int step;
    int span;
    int r0;
    int dr;
    int skew;
    int ring;
    int trig_timeout;
    int evt_timeout;
    int grid_az;
    int grid_el;
    int op;
    int env_shift;
    int vol_base;
    int vol_stride;
    int plane_el;
    int plane_az;
  } config_t;

  config_t shadow;
  config_t working;
  int swaps = 0;

  always @(posedge clk) begin
    if (rst_n && seq_swap) begin
      swaps <= swaps + 1;
      working <= shadow;
      reg_commit <= 1'b0;
      cfg_mode <= shadow.mode;
      cfg_zone <= shadow.zone;
      cfg_passes <= shadow.passes;
      cfg_events <= shadow.events;
      cfg_lines <= shadow.lines;
      cfg_nappes <= shadow.nappes;
      cfg_samples <= shadow.samples;
      cfg_step <= shadow.step;
      cfg_span <= shadow.span;
      cfg_r0 <= shadow.r0;
      cfg_dr <= shadow.dr;
      cfg_skew <= shadow.skew;
      cfg_vol_ring <= shadow.ring;
      cfg_trig_timeout <= shadow.trig_timeout;
      cfg_evt_timeout <= shadow.evt_timeout;
      cfg_grid <= {7'(shadow.grid_el), 7'(shadow.grid_az)};
      cfg_op <= 2'(shadow.op);
      cfg_env_shift <= 4'(shadow.env_shift);
      cfg_vol_base <= 32'(shadow.vol_base);
      cfg_vol_stride <= 32'(shadow.vol_stride);
      cfg_planes <= {2'd0, 6'(shadow.plane_az), 2'd0, 6'(shadow.plane_el)};
    end
  end

  // Tables as loaded
  int evt_group[256];
  int evt_origin[256];
  int grp_az0[256];
  int grp_el0[256];
  int grp_width[256];
  int grp_height[256];

  task automatic load_word(input int sel, input int addr, input logic [31:0] data);
    @(negedge clk);
    tbl_ld_en   = 1'b1;
    tbl_ld_sel  = 4'(sel);
    tbl_ld_addr = 18'(addr);
    tbl_ld_data = data;
    @(negedge clk);
    tbl_ld_en   = 1'b0;
    tbl_ld_sel  = 4'($urandom);
    tbl_ld_addr = 18'($urandom);
    tbl_ld_data = $urandom;
  endtask

  task automatic load_tables(input int events, input int groups);
    for (int e = 0; e < events; e++) begin
      load_word(GBF_TBL_EVENT, e, {$urandom} & 32'hFF00_C000 | (evt_origin[e] << 8) | evt_group[e]);
    end
    for (int g = 0; g < groups; g++) begin
      load_word(GBF_TBL_GROUP, g,
                ({$urandom} & 32'h8080_C0C0) | (grp_height[g] << 24) | (grp_width[g] << 16) |
                (grp_el0[g] << 8) | grp_az0[g]);
    end
  endtask

  // A valid SIRI configuration for the build
  function automatic int issue_limit(input int lines);
    /* verilator no_inline_task */
    int fetch = GBF_QUAD / 16;
    int need = (lines > fetch ? lines : fetch) + 4;
    if (fetch + 7 - lines > need) need = fetch + 7 - lines;
    return 2 * need;
  endfunction

  function automatic int window_limit(input int step, input int skew);
    /* verilator no_inline_task */
    return GBF_D - (step + 15) / 16 - 32 - (skew + 7) / 8 - 8;
  endfunction

  task automatic base_config(input int events, input int width, input int height);
    shadow.mode = GBF_MODE_SIRI;
    shadow.zone = 0;
    shadow.passes = 1;
    shadow.events = events;
    shadow.lines = width * height;
    shadow.nappes = 16;
    shadow.samples = 64;
    shadow.step = issue_limit(shadow.lines) + 8;
    shadow.skew = 96;
    shadow.span = window_limit(shadow.step, shadow.skew) - 20;
    shadow.r0 = 16;
    shadow.dr = 16;
    shadow.ring = 2;
    shadow.trig_timeout = 60;
    shadow.evt_timeout = 400;
    shadow.grid_az = width * events;
    shadow.grid_el = height;
    shadow.op = 0;
    shadow.env_shift = 4;
    shadow.vol_base = 32'h0010_0000;
    shadow.vol_stride = 32'h0004_0000;
    shadow.plane_el = 0;
    shadow.plane_az = 0;
    for (int e = 0; e < events; e++) begin
      evt_group[e] = e;
      evt_origin[e] = $urandom_range(63);
      grp_az0[e] = e * width;
      grp_el0[e] = 0;
      grp_width[e] = width;
      grp_height[e] = height;
    end
  endtask

  // Expected configuration check, from the specification
  function automatic int expected_detail();
    int detail = 0;
    bit range_ok;
    bit fields_ok;
    bit radius_ok;
    int used[256];
    int covered[64][64];
    bit tiled = 1'b1;
    int zones;
    if (issue_limit(shadow.lines) > shadow.step) detail |= 1;
    if (shadow.span > window_limit(shadow.step, shadow.skew)) detail |= 2;
    if (reg_tbl_valid != 8'hFF) detail |= 8;
    range_ok = shadow.mode <= 2 && shadow.zone <= 2 && shadow.passes >= 1 && shadow.passes <= 25 &&
        shadow.events >= 1 && shadow.events <= 256 && shadow.lines >= 1 && shadow.lines <= 128 &&
        shadow.nappes >= 1 && shadow.nappes <= 512 && shadow.samples > 0 && shadow.samples <= 8192 &&
        shadow.samples % 16 == 0 && shadow.span >= 1 && shadow.span <= GBF_D && shadow.ring >= 2 &&
        shadow.ring <= 4 && shadow.grid_az >= 1 && shadow.grid_az <= 64 && shadow.grid_el >= 1 &&
        shadow.grid_el <= 64 && shadow.op <= 2 && shadow.env_shift <= 10 &&
        shadow.trig_timeout >= 1 && shadow.evt_timeout != 0 && shadow.vol_base % 256 == 0 &&
        shadow.vol_stride % 256 == 0 && shadow.plane_el < shadow.grid_el &&
        shadow.plane_az < shadow.grid_az && 2 * shadow.span >= shadow.lines &&
        2 * shadow.samples >= shadow.lines;
    fields_ok = range_ok;
    radius_ok = shadow.r0 + (shadow.nappes - 1) * shadow.dr < 65536;
    range_ok = range_ok && radius_ok;
    foreach (used[g]) used[g] = 0;
    for (int e = 0; e < shadow.events && e < 256; e++) used[evt_group[e]] = 1;

    // Group sizes and zones come from the tables, which are read only when every field is valid
    if (fields_ok && reg_tbl_valid[6] && reg_tbl_valid[7]) begin
      for (int g = 0; g < 256; g++) begin
        if (used[g] && grp_width[g] * grp_height[g] != shadow.lines) range_ok = 1'b0;
      end
      if (shadow.mode == GBF_MODE_ZONE) begin
        zones = 2 << shadow.zone;
        for (int r = 0; r < shadow.grid_el && r < 64; r++)
        for (int c = 0; c < shadow.grid_az && c < 64; c++) covered[r][c] = 0;
        for (int g = 0; g < 256; g++) begin
          if (!used[g]) continue;
          if (grp_az0[g] + grp_width[g] > shadow.grid_az || grp_el0[g] + grp_height[g] > shadow.grid_el) begin
            tiled = 1'b0;
            continue;
          end
          for (int r = grp_el0[g]; r < grp_el0[g] + grp_height[g]; r++)
          for (int c = grp_az0[g]; c < grp_az0[g] + grp_width[g]; c++) covered[r][c]++;
          if (grp_width[g] > 0 && grp_height[g] > 0) begin
            if (grp_az0[g] * zones / shadow.grid_az != (grp_az0[g] + grp_width[g] - 1) * zones / shadow.grid_az)
              tiled = 1'b0;
            if (grp_el0[g] * zones / shadow.grid_el != (grp_el0[g] + grp_height[g] - 1) * zones / shadow.grid_el)
              tiled = 1'b0;
          end
        end
        for (int r = 0; r < shadow.grid_el && r < 64; r++)
        for (int c = 0; c < shadow.grid_az && c < 64; c++) if (covered[r][c] != 1) tiled = 1'b0;
        if (!tiled) detail |= 4;
      end
    end
    if (!range_ok) detail |= 16;
    return detail;
  endfunction

  // Attempts expected in order, with their faults
  typedef struct {
    int volume;
    int pass;
    int event_index;
    int attempt;
    int id;
    int origin;
    int group;
    int fault;
  } attempt_t;

  attempt_t plan[$];
  int fault_plan[string];
  int next_id = 0;
  int request_index = 0;
  logic [43:0] expect_records[$];
  bit expect_valid[256];
  bit expect_aborted;
  bit expect_stop_fault;
  int unexpected_planned = 0;

  function automatic string key(input int volume, input int pass, input int event_index,
                                input int attempt);
    /* verilator no_inline_task */
    return $sformatf("%0d.%0d.%0d.%0d", volume, pass, event_index, attempt);
  endfunction

  // Walk one volume as the specification says
  task automatic plan_volume(input int volume);
    bit failed_group[256];
    bit done_group  [256];
    foreach (failed_group[g]) begin
      failed_group[g] = 1'b0;
      done_group[g]   = 1'b0;
    end
    expect_aborted = 1'b0;
    expect_stop_fault = 1'b0;
    for (int p = 0; p < shadow.passes && !expect_aborted; p++) begin
      for (int e = 0; e < shadow.events && !expect_aborted; e++) begin
        int group = evt_group[e];
        int origin = shadow.mode == GBF_MODE_ZONE ? evt_origin[e] : shadow.mode == GBF_MODE_COMPOUND ? p : 0;
        bit success = 1'b0;
        int last_id = 0;
        for (int a = 0; a < 3 && !success && !expect_aborted; a++) begin
          attempt_t item;
          string name = key(volume, p, e, a);
          item.volume = volume;
          item.pass = p;
          item.event_index = e;
          item.attempt = a;
          item.id = next_id & 255;
          item.origin = origin;
          item.group = group;
          item.fault = fault_plan.exists(name) ? fault_plan[name] : F_NONE;
          last_id = item.id;
          next_id++;
          plan.push_back(item);
          case (item.fault)
            F_NONE, F_TRIG_EDGE, F_DONE_EDGE: success = 1'b1;
            F_LOST: expect_records.push_back({GBF_FT_TRIG_LOST, 12'd0, 8'(item.id), 8'd0, 8'(e)});
            F_TRIG_LATE: begin
              expect_records.push_back({GBF_FT_TRIG_LOST, 12'd0, 8'(item.id), 8'd0, 8'(e)});
              unexpected_planned++;
            end
            F_HANG, F_DONE_LATE:
            expect_records.push_back({GBF_FT_EVT_WDOG, 4'd0, 8'(group), 8'(item.id), 8'd0, 8'(e)});
            F_AXI, F_AXI_ARMED, F_AXI_REQ: expect_aborted = 1'b1;
            F_DBE: begin
              expect_aborted = 1'b1;
              expect_stop_fault = 1'b1;
            end
            default: ;
          endcase
        end
        if (expect_aborted) break;
        if (!success) begin
          expect_records.push_back({GBF_FT_EVT_FAILED, 4'd0, 8'(group), 8'(last_id), 8'd0, 8'(e)});
          failed_group[group] = 1'b1;
          done_group[group]   = 1'b0;
        end else if (p == shadow.passes - 1) begin
          done_group[group] = !failed_group[group];
        end
      end
    end
    foreach (expect_valid[g]) expect_valid[g] = done_group[g];
  endtask

  // Focal points: issue while the event runs, and stop early enough before a
  // planned end that every read is done when txd_reads_done comes. Issue in
  // every clock unless a test asks for gaps, so that the other tests draw the
  // same random numbers as before the model was added.
  int issue_percent = 100;
  longint issue_last = 0;
  longint last_point = -1000;
  longint point_gap_min = 1000;
  bit issue_next = 1'b0;

  always @(negedge clk) begin
    txd_fp_valid = issue_next;
    if (issue_next) last_point = cycle;
    issue_next = rst_n && seq_evt_active && cycle <= issue_last &&
        (issue_percent >= 100 || $urandom_range(99) < issue_percent);
  end

  // Transmitter: take the request, fire the trigger unless it is lost
  int trig_delay_max = 20;
  int ready_delay_max = 3;
  longint accept_cycle;
  longint quiet_until = 0;
  longint lost_deadline[$];
  attempt_t current;
  bit have_current = 1'b0;

  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n || !txr_valid) continue;
      if (seq_evt_active) fail("transmit requested while an event is active");
      if (cycle <= quiet_until)
        fail($sformatf(
             "transmit requested %0d clocks before the last echoes are in", quiet_until - cycle + 1
             ));
      if (cycle - last_point < point_gap_min) point_gap_min = cycle - last_point;
      if (cycle - last_point <= READ_CLOCKS)
        fail($sformatf(
             "transmit requested %0d clocks after a focal point issued, before its window read",
             cycle - last_point
             ));
      if (request_index < plan.size() && plan[request_index].fault == F_AXI_REQ) begin
        cmp_axi_err = 1'b1;
        @(negedge clk);
        cmp_axi_err = 1'b0;
        clocks(2);
      end
      repeat ($urandom_range(ready_delay_max)) @(negedge clk);
      txr_ready = 1'b1;
      #(SETTLE);
      if (!txr_valid) begin
        fail("request withdrawn before it was taken");
      end
      accept_cycle = cycle + 1;
      @(negedge clk);
      txr_ready = 1'b0;
      if (request_index >= plan.size()) begin
        fail($sformatf("request %0d beyond the plan (id %0d)", request_index, txr_event_id));
        continue;
      end
      current = plan[request_index];
      have_current = 1'b1;
      request_index++;
      if (txr_event_id != 8'(current.id) || txr_origin != 6'(current.origin))
        fail($sformatf(
             "request id %0d origin %0d, expected %0d %0d",
             txr_event_id,
             txr_origin,
             current.id,
             current.origin
             ));
      if (current.fault == F_AXI_ARMED) begin
        cmp_axi_err = 1'b1;
        @(negedge clk);
        cmp_axi_err = 1'b0;
      end
      if (current.fault == F_LOST || current.fault == F_TRIG_LATE) begin
        lost_deadline.push_back(accept_cycle + cfg_trig_timeout);
      end
      if (current.fault != F_LOST) begin
        fork
          begin
            automatic int delay = $urandom_range(1, trig_delay_max);
            if (current.fault == F_TRIG_EDGE) delay = cfg_trig_timeout;
            if (current.fault == F_TRIG_LATE) delay = cfg_trig_timeout + 1;
            while (cycle < accept_cycle + delay - 1) @(negedge clk);
            tx_trigger = 1'b1;
            if (delay <= cfg_trig_timeout) quiet_until = cycle + 1 + cfg_samples * 8 + cfg_skew;
            @(negedge clk);
            tx_trigger = 1'b0;
          end
        join_none
      end
    end
  end

  // Unexpected triggers, recorded and ignored
  task automatic stray_trigger();
    @(negedge clk);
    tx_trigger = 1'b1;
    unexpected_planned++;
    @(negedge clk);
    tx_trigger = 1'b0;
  endtask

  // Window, link and memory writer models: end, fail or hang the event
  int event_length_min = 8;
  int event_length_max = 60;
  int fault_min = 2;
  int starts_seen = 0;

  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n || !seq_evt_start) continue;
      starts_seen++;
      if (!have_current) begin
        fail("event started with no request");
        continue;
      end
      if (seq_evt_id != 8'(current.id) || seq_evt_origin != 6'(current.origin) ||
          seq_evt_brick != 8'(current.group) || seq_evt_pass != 5'(current.pass) ||
          seq_evt_index != 8'(current.event_index) || seq_evt_az0 != 6'(grp_az0[current.group]) ||
          seq_evt_el0 != 6'(grp_el0[current.group]) || seq_evt_width != 7'(grp_width[current.group]) ||
          seq_evt_height != 7'(grp_height[current.group]))
        fail($sformatf(
             "event fields id %0d origin %0d group %0d pass %0d index %0d, expected %0d %0d %0d %0d %0d",
             seq_evt_id,
             seq_evt_origin,
             seq_evt_brick,
             seq_evt_pass,
             seq_evt_index,
             current.id,
             current.origin,
             current.group,
             current.pass,
             current.event_index
             ));
      fork
        begin
          automatic attempt_t mine = current;
          automatic int length = $urandom_range(event_length_min, event_length_max);
          automatic int fault_at = $urandom_range(fault_min, length - 1);
          if (mine.fault == F_DONE_EDGE) length = cfg_evt_timeout + 1;
          if (mine.fault == F_DONE_LATE) length = cfg_evt_timeout + 2;
          // Stop issuing in time for the last read to come before txd_reads_done
          if (mine.fault == F_NONE || mine.fault == F_TRIG_EDGE || mine.fault == F_DONE_EDGE ||
              mine.fault == F_DONE_LATE)
            issue_last = cycle + length - READ_CLOCKS - 2;
          else issue_last = cycle + 2 * length + cfg_evt_timeout;
          for (int t = 1; t <= length && seq_evt_active; t++) begin
            if (t == fault_at) begin
              case (mine.fault)
                F_LINK: lnk_lost = 1'b1;
                F_OVERRUN: win_overrun = 1'b1;
                F_AXI: cmp_axi_err = 1'b1;
                F_DBE: reg_tbl_dbe = 1'b1;
                default: ;
              endcase
            end
            if (t == length && (mine.fault == F_NONE || mine.fault == F_TRIG_EDGE || mine.fault == F_DONE_EDGE ||
                                mine.fault == F_DONE_LATE))
              txd_reads_done = 1'b1;
            @(negedge clk);
            lnk_lost = 1'b0;
            win_overrun = 1'b0;
            cmp_axi_err = 1'b0;
            reg_tbl_dbe = 1'b0;
            txd_reads_done = 1'b0;
          end
        end
      join_none
    end
  end

  // Count volume starts
  int vol_starts = 0;

  always @(negedge clk) begin
    if (rst_n && seq_vol_start) vol_starts++;
  end

  task automatic wait_vol_starts(input int count);
    int guard = 0;
    while (vol_starts < count && seq_running && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    if (vol_starts < count) fail($sformatf("%0d volume starts, expected %0d", vol_starts, count));
  endtask

  // Memory writer: the header some time after the volume end
  int vol_ends = 0;
  bit last_aborted;
  bit last_valid[256];

  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n || !seq_vol_end) continue;
      vol_ends++;
      last_aborted = seq_vol_aborted;
      foreach (last_valid[g]) last_valid[g] = seq_group_valid[g];
      repeat ($urandom_range(3, 30)) @(negedge clk);
      cmp_vol_done = 1'b1;
      @(negedge clk);
      cmp_vol_done = 1'b0;
    end
  end

  // Records as they leave the unit
  logic [43:0] records[$];
  longint record_cycle[$];
  int unexpected_seen = 0;
  logic [31:0] lost_base = 32'd0;
  longint lost_latency_max = -1;

  // Take records as the register file does, within ten clocks of the offer
  int rec_ready_percent = 100;
  int rec_wait = 0;
  int rec_wait_max = 0;

  always @(posedge clk) begin
    if (!rst_n || !seq_rec_valid || seq_rec_ready) rec_wait <= 0;
    else rec_wait <= rec_wait + 1;
    seq_rec_ready <= rec_ready_percent >= 100 || rec_wait >= 8 ||
        $urandom_range(99) < rec_ready_percent;
  end

  always @(negedge clk) begin
    if (rst_n && seq_rec_valid && !seq_rec_ready && rec_wait + 1 > rec_wait_max)
      rec_wait_max = rec_wait + 1;
    if (rst_n && seq_rec_valid && seq_rec_ready) begin
      if (seq_rec_data[43:36] == GBF_FT_TRIG_UNEXP) begin
        unexpected_seen++;
        if (seq_rec_data[35:24] != 12'd0 || seq_rec_data[15:0] != 16'd0)
          fail("unexpected trigger record fields");
      end else begin
        records.push_back(seq_rec_data);
        record_cycle.push_back(cycle);
        if (seq_rec_data[43:36] == GBF_FT_TRIG_LOST) begin
          if (lost_deadline.size() == 0) begin
            fail("lost trigger record with no lost trigger");
          end else begin
            automatic longint latency = cycle - lost_deadline.pop_front();
            if (latency > lost_latency_max) lost_latency_max = latency;
            if (latency > RECORD_BOUND || latency < 0)
              fail($sformatf("lost trigger record %0d clocks after the deadline", latency));
          end
        end
      end
    end
  end

  // Interrupt and status pulses
  int irq_vol_done = 0;
  int irq_stopped = 0;

  always @(negedge clk) begin
    if (rst_n && seq_irq_vol_done) irq_vol_done++;
    if (rst_n && seq_irq_stopped) irq_stopped++;
  end

  task automatic pulse_start();
    @(negedge clk);
    reg_start = 1'b1;
    @(negedge clk);
    reg_start = 1'b0;
  endtask

  task automatic pulse_stop();
    @(negedge clk);
    reg_stop = 1'b1;
    @(negedge clk);
    reg_stop = 1'b0;
  endtask

  task automatic wait_stopped(input int limit = 200000);
    int guard = 0;
    while (seq_running && guard < limit) begin
      @(negedge clk);
      guard++;
    end
    if (seq_running) fail("engine did not stop");
    clocks(2);
  endtask

  task automatic wait_vol_ends(input int count, input int limit = 200000);
    int guard = 0;
    while (vol_ends < count && guard < limit) begin
      @(negedge clk);
      guard++;
    end
    if (vol_ends < count) fail($sformatf("%0d volume ends, expected %0d", vol_ends, count));
  endtask

  // Compare the volume that just ended with the plan
  task automatic check_volume(input string name);
    int mismatch = 0;
    if (last_aborted != expect_aborted)
      fail($sformatf("%s: aborted %0b, expected %0b", name, last_aborted, expect_aborted));
    foreach (expect_valid[g]) if (last_valid[g] != expect_valid[g]) mismatch++;
    if (mismatch != 0) fail($sformatf("%s: %0d group valid bits differ", name, mismatch));
  endtask

  task automatic check_records(input string name);
    if (records.size() != expect_records.size()) begin
      fail($sformatf("%s: %0d records, expected %0d", name, records.size(), expect_records.size()));
    end
    for (int i = 0; i < records.size() && i < expect_records.size(); i++) begin
      if (records[i] !== expect_records[i])
        fail($sformatf(
             "%s: record %0d is %011h, expected %011h", name, i, records[i], expect_records[i]));
    end
    if (unexpected_seen + int'(seq_rec_lost - lost_base) != unexpected_planned)
      fail($sformatf(
           "%s: %0d unexpected trigger records and %0d counted lost, expected %0d",
           name,
           unexpected_seen,
           seq_rec_lost - lost_base,
           unexpected_planned
           ));
    lost_base = seq_rec_lost;
    records.delete();
    record_cycle.delete();
    expect_records.delete();
    unexpected_seen = 0;
    unexpected_planned = 0;
  endtask

  // Run volumes with the engine started once and stopped in the last
  task automatic run_volumes(input string name, input int volumes);
    int first_end = vol_ends;
    int first_start = vol_starts;
    pulse_start();
    for (int v = 0; v < volumes; v++) begin
      plan_volume(v);
      if (v == volumes - 1) begin
        wait_vol_starts(first_start + v + 1);
        pulse_stop();
      end
      wait_vol_ends(first_end + v + 1);
      check_volume($sformatf("%s volume %0d", name, v));
      if (expect_stop_fault) break;
    end
    wait_stopped();
    if (request_index != plan.size())
      fail($sformatf("%s: %0d requests, expected %0d", name, request_index, plan.size()));
  endtask

  task automatic reset_plan();
    plan.delete();
    fault_plan.delete();
    request_index = 0;
  endtask

  // A SIRI volume of a few events, twice, with a commit between
  task automatic test_siri();
    longint start_cycle;
    base_config(5, 4, 2);
    reg_tbl_valid = 8'hFF;
    load_tables(5, 5);
    $display("siri: two volumes of five events");
    start_cycle = cycle;
    pulse_start();
    plan_volume(0);
    wait_vol_ends(1);
    check_volume("siri volume 0");
    if (seq_vol_number != 16'd0) fail("first volume is not number 0");
    if (swaps != 1) fail($sformatf("%0d swaps in the first volume", swaps));
    shadow.evt_timeout = 500;
    reg_commit = 1'b1;
    plan_volume(1);
    wait_vol_starts(2);
    pulse_stop();
    if (!seq_stopping) fail("stopping not shown");
    wait_vol_ends(2);
    check_volume("siri volume 1");
    wait_stopped();
    if (swaps != 2 || working.evt_timeout != 500) fail("commit not copied at the boundary");
    if (seq_vol_count != 16'd2 || irq_vol_done != 2 || irq_stopped != 1)
      fail(
          $sformatf(
          "count %0d, %0d done and %0d stopped interrupts", seq_vol_count, irq_vol_done, irq_stopped
          ));
    if (seq_vol_number != 16'd1) fail("second volume is not number 1");
    if (request_index != plan.size()) fail("requests differ from the plan");
    check_records("siri");

    $display(
        "siri: a stop while stopped and a stop with the start are ignored, a later stop ends the volume");
    pulse_stop();
    reset_plan();
    @(negedge clk);
    reg_start = 1'b1;
    reg_stop  = 1'b1;
    @(negedge clk);
    reg_start = 1'b0;
    reg_stop  = 1'b0;
    plan_volume(0);
    wait_vol_starts(3);
    pulse_stop();
    wait_vol_ends(3);
    wait_stopped();
    if (seq_vol_count != 16'd3) fail("not exactly one more volume");
    check_records("siri start and stop");
  endtask

  // Lost trigger, retries, group invalid, watchdog and stray triggers
  task automatic test_retry();
    base_config(6, 2, 2);
    load_tables(6, 6);
    fault_plan[key(0, 0, 0, 0)] = F_LOST;
    fault_plan[key(0, 0, 1, 0)] = F_LINK;
    fault_plan[key(0, 0, 1, 1)] = F_OVERRUN;
    fault_plan[key(0, 0, 2, 0)] = F_HANG;
    fault_plan[key(0, 0, 2, 1)] = F_LOST;
    fault_plan[key(0, 0, 2, 2)] = F_LINK;
    fault_plan[key(0, 0, 4, 0)] = F_OVERRUN;
    fault_plan[key(0, 0, 4, 1)] = F_HANG;
    fault_plan[key(0, 0, 4, 2)] = F_HANG;
    fault_plan[key(0, 0, 3, 0)] = F_DONE_EDGE;
    fault_plan[key(0, 0, 5, 0)] = F_TRIG_LATE;
    fault_plan[key(0, 0, 5, 1)] = F_DONE_LATE;
    fault_plan[key(0, 0, 5, 2)] = F_TRIG_EDGE;
    fault_plan[key(1, 0, 0, 0)] = F_DONE_LATE;
    fault_plan[key(1, 0, 0, 1)] = F_TRIG_EDGE;
    fault_plan[key(1, 0, 3, 0)] = F_LOST;
    fault_plan[key(1, 0, 3, 1)] = F_LOST;
    fault_plan[key(1, 0, 3, 2)] = F_LOST;
    $display("retry: stray trigger while stopped");
    stray_trigger();
    $display("retry: two volumes with lost triggers, failures and retries");
    fork
      run_volumes("retry", 2);
      begin
        // Triggers while an event runs
        repeat (3) begin
          while (!seq_evt_active) @(negedge clk);
          clocks(3);
          if (seq_evt_active) stray_trigger();
          while (seq_evt_active) @(negedge clk);
        end
      end
    join
    $display("retry: lost trigger records at most %0d clocks after the deadline", lost_latency_max);
    check_records("retry");

    $display("retry: a one-clock trigger timeout with records taken slowly");
    reset_plan();
    base_config(2, 2, 2);
    shadow.trig_timeout = 1;
    rec_ready_percent = 20;
    load_tables(2, 2);
    for (int a = 0; a < 3; a++) fault_plan[key(0, 0, 1, a)] = F_TRIG_LATE;
    fault_plan[key(0, 0, 0, 0)] = F_TRIG_LATE;
    fault_plan[key(0, 0, 0, 1)] = F_TRIG_LATE;
    fault_plan[key(0, 0, 0, 2)] = F_TRIG_LATE;
    run_volumes("one-clock timeout", 1);
    check_records("one-clock timeout");
    $display("retry: records waited at most %0d clocks for the register file", rec_wait_max);

    $display("retry: a trigger in every clock while stopped, records taken slowly");
    begin
      int lost_before = seq_rec_lost;
      for (int n = 0; n < 40; n++) begin
        tx_trigger = 1'b1;
        unexpected_planned++;
        @(negedge clk);
      end
      tx_trigger = 1'b0;
      clocks(40);
      $display("retry: %0d unexpected trigger records, %0d counted lost", unexpected_seen,
               seq_rec_lost - lost_before);
      if (seq_rec_lost == lost_before) fail("no trigger record counted lost in a burst");
    end
    check_records("trigger burst");
    rec_ready_percent = 100;
  endtask

  // A table error stops the engine, and a reload restarts it
  task automatic test_dbe();
    base_config(5, 4, 1);
    load_tables(5, 5);
    $display("dbe: a table double-bit error reported during an event");
    fault_plan[key(0, 0, 2, 0)] = F_DBE;
    run_volumes("dbe", 2);
    if (!seq_table_fault || irq_stopped != 1) fail("table fault not shown after the stop");
    check_records("dbe");

    $display("dbe: a double-bit error in the event table itself");
    reset_plan();
    plan_volume(0);
    pulse_start();
    while (!seq_evt_active) @(negedge clk);
    if (seq_table_fault) fail("table fault not cleared by the start");
    begin
      logic [19:0] code = dut.u_event.u_ram.g_behavioural.mem[3];
      code[0] ^= 1'b1;
      code[5] ^= 1'b1;
      dut.u_event.u_ram.g_behavioural.mem[3] = code;
    end
    begin
      int guard = 0;
      bit seen = 1'b0;
      while (seq_running && guard < 20000) begin
        @(negedge clk);
        if (seq_tbl_dbe[GBF_TBL_EVENT]) begin
          seen = 1'b1;
          if (seq_tbl_err_addr != 16'd3)
            fail($sformatf("error address %0d, expected 3", seq_tbl_err_addr));
        end
        guard++;
      end
      if (!seen) fail("no double-bit error reported for the event table");
    end
    if (!seq_table_fault || !last_aborted) fail("event table error did not abort and stop");
    if (request_index != 3)
      fail($sformatf("%0d requests before the table error, expected 3", request_index));
    next_id -= plan.size() - request_index;
    expect_records.delete();

    $display("dbe: reload and start again");
    reset_plan();
    load_tables(5, 5);
    run_volumes("dbe reload", 1);
    if (seq_table_fault) fail("table fault after a good volume");
    check_records("dbe reload");
  endtask

  // An AXI error ends the volume, the next starts normally
  task automatic test_axi();
    base_config(6, 4, 1);
    load_tables(6, 6);
    $display(
        "axi: errors during an event, while armed and while requesting, in three volumes of four");
    fault_plan[key(0, 0, 2, 0)] = F_AXI;
    fault_plan[key(1, 0, 1, 0)] = F_AXI_ARMED;
    fault_plan[key(2, 0, 4, 0)] = F_AXI_REQ;
    run_volumes("axi", 4);
    if (seq_vol_count != 16'd4) fail("not four volumes after the errors");
    check_records("axi");
  endtask

  // Compound passes and zone origins
  task automatic test_compound();
    base_config(4, 4, 1);
    shadow.mode   = GBF_MODE_COMPOUND;
    shadow.passes = 5;
    load_tables(4, 4);
    $display("compound: five passes of four events");
    fault_plan[key(0, 1, 2, 0)] = F_LINK;
    fault_plan[key(0, 3, 1, 0)] = F_HANG;
    fault_plan[key(0, 3, 1, 1)] = F_HANG;
    fault_plan[key(0, 3, 1, 2)] = F_LOST;
    run_volumes("compound", 1);
    check_records("compound");

    $display("zone: 2x2 zones of an 8x8 grid, origins from the entries");
    reset_plan();
    base_config(4, 4, 4);
    shadow.mode = GBF_MODE_ZONE;
    shadow.zone = 0;
    shadow.grid_az = 8;
    shadow.grid_el = 8;
    for (int e = 0; e < 4; e++) begin
      evt_group[e] = 3 - e;
      evt_origin[e] = 10 + e;
      grp_az0[e] = 4 * (e % 2);
      grp_el0[e] = 4 * (e / 2);
    end
    load_tables(4, 4);
    if (expected_detail() != 0) fail("zone case fails the expected check");
    run_volumes("zone", 1);
    check_records("zone");
  endtask

  // Early ends after the quiet time, with focal points still on their way to
  // the window. A quiet time of 128 clocks and events of 160 clocks or more
  // leave the read hold as the only gate on the next request.
  task automatic test_drain();
    base_config(4, 4, 2);
    shadow.samples = 16;
    shadow.skew = 0;
    shadow.span = window_limit(shadow.step, shadow.skew) - 20;
    shadow.evt_timeout = 300;
    load_tables(4, 4);
    event_length_min = 160;
    event_length_max = 240;
    fault_min = 140;
    issue_percent = 90;
    if (expected_detail() != 0) fail("drain case fails the expected check");

    $display("drain: watchdog, lost ports, overrun, AXI error and table error late in events");
    fault_plan[key(0, 0, 0, 0)] = F_HANG;
    fault_plan[key(0, 0, 0, 1)] = F_LINK;
    fault_plan[key(0, 0, 0, 2)] = F_OVERRUN;
    fault_plan[key(0, 0, 1, 0)] = F_LINK;
    fault_plan[key(0, 0, 3, 0)] = F_OVERRUN;
    fault_plan[key(0, 0, 3, 1)] = F_HANG;
    fault_plan[key(1, 0, 1, 0)] = F_AXI;
    fault_plan[key(2, 0, 0, 0)] = F_DONE_LATE;
    fault_plan[key(2, 0, 2, 0)] = F_DBE;
    run_volumes("drain", 3);
    if (!seq_table_fault) fail("drain: table fault not shown after the stop");
    check_records("drain");

    $display("drain: start again after the table error, and stop");
    reset_plan();
    fault_plan[key(0, 0, 3, 0)] = F_HANG;
    run_volumes("drain restart", 1);
    check_records("drain restart");
    $display("drain: %0d events started, requests at least %0d clocks after a focal point",
             starts_seen, point_gap_min);
  endtask

  // Start one configuration and compare the check result
  int config_clocks_max = 0;

  task automatic try_config(input string name, input int walk_bound);
    int want = expected_detail();
    longint start_cycle;
    int guard = 0;
    reset_plan();
    start_cycle = cycle;
    pulse_start();
    while (!seq_vol_start && seq_running && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    if (guard > config_clocks_max) config_clocks_max = guard;
    if (guard > walk_bound)
      fail($sformatf("%s: check took %0d clocks, bound %0d", name, guard, walk_bound));
    if (want == 0) begin
      if (!seq_vol_start) fail($sformatf("%s: rejected, expected accepted", name));
      plan_volume(0);
      pulse_stop();
      wait_stopped();
      if (seq_cfg_error) fail($sformatf("%s: config error shown after an accepted start", name));
      check_records(name);
    end else begin
      wait_stopped();
      clocks(4);
      expect_records.push_back({GBF_FT_CONFIG, 12'd0, seq_evt_id, 11'd0, 5'(want)});
      if (!seq_cfg_error) fail($sformatf("%s: config error not shown", name));
      check_records(name);
    end
    $display("config: %s, detail %02h, %0d clocks to the decision", name, want, guard);
  endtask

  task automatic test_config();
    int limit;
    int walk = 12;
    base_config(6, 4, 2);
    load_tables(6, 6);
    event_length_max = 12;

    $display("config: issue budget at and past its boundary");
    shadow.step = issue_limit(shadow.lines);
    shadow.span = window_limit(shadow.step, shadow.skew) - 4;
    try_config("issue at the limit", walk + 6);
    shadow.step = issue_limit(shadow.lines) - 1;
    try_config("issue one below", walk + 6);
    shadow.lines = 128;
    for (int g = 0; g < 6; g++) begin
      grp_width[g] = 64;
      grp_height[g] = 2;
      grp_az0[g] = 0;
    end
    shadow.grid_az = 64;
    load_tables(6, 6);
    shadow.step = issue_limit(128);
    shadow.span = window_limit(shadow.step, shadow.skew);
    try_config("128 lines at the issue limit", walk + 6);
    shadow.step = issue_limit(128) - 1;
    try_config("128 lines one below", walk + 6);

    $display("config: one and two lines per group at and past the row-wait limit");
    for (int lines = 1; lines <= 2; lines++) begin
      base_config(6, lines, 1);
      load_tables(6, 6);
      shadow.step = issue_limit(lines);
      shadow.span = window_limit(shadow.step, shadow.skew) - 4;
      try_config($sformatf("%0d lines at the limit", lines), walk + 6);
      shadow.step = issue_limit(lines) - 1;
      try_config($sformatf("%0d lines one below", lines), walk + 6);
    end

    $display("config: window budget at and past its boundary");
    base_config(6, 4, 2);
    load_tables(6, 6);
    shadow.skew = 97;
    shadow.step = 93;
    shadow.span = window_limit(shadow.step, shadow.skew);
    try_config("window at the limit", walk + 6);
    shadow.span = shadow.span + 1;
    try_config("window one past", walk + 6);
    shadow.skew = 96;
    try_config("window with one skew step less", walk + 6);
    shadow.step = 96;
    try_config("window with a whole step", walk + 6);
    shadow.step = 97;
    try_config("window with one more step", walk + 6);
    shadow.step = issue_limit(shadow.lines) - 1;
    shadow.span = GBF_D;
    try_config("issue and window together", walk + 6);

    $display("config: a committed configuration that fails at a running boundary");
    base_config(6, 4, 2);
    load_tables(6, 6);
    reset_plan();
    begin
      int ends = vol_ends;
      int starts = vol_starts;
      pulse_start();
      wait_vol_starts(starts + 1);
      plan_volume(0);
      shadow.step = issue_limit(shadow.lines) - 1;
      reg_commit  = 1'b1;
      wait_stopped();
      clocks(4);
      if (vol_ends != ends + 1 || vol_starts != starts + 1)
        fail("a volume ran with the failing commit");
      if (!seq_cfg_error || reg_commit) fail("failing commit not shown or not taken");
      expect_records.push_back({GBF_FT_CONFIG, 12'd0, seq_evt_id, 11'd0, 5'h01});
      check_records("failing commit");
    end

    $display("config: ranges and tables");
    base_config(6, 4, 2);
    shadow.passes = 0;
    try_config("no passes", walk + 6);
    base_config(6, 4, 2);
    shadow.samples = 264;
    try_config("samples not a multiple of 16", walk + 6);
    base_config(6, 4, 2);
    shadow.ring = 5;
    shadow.grid_az = 65;
    try_config("ring and grid", walk + 6);
    base_config(6, 4, 2);
    shadow.nappes = 512;
    shadow.dr = 128;
    shadow.r0 = 65535 - 511 * 128 + 1;
    try_config("radius one past 16 bits", walk + 6);
    shadow.r0 = shadow.r0 - 1;
    try_config("radius at 16 bits", walk + 6);
    base_config(6, 4, 2);
    grp_height[3] = 3;
    load_tables(6, 6);
    try_config("one group with the wrong size", walk + 6);
    grp_height[3] = 2;
    load_tables(6, 6);
    reg_tbl_valid = 8'hBF;
    try_config("group table not loaded", walk + 6);
    reg_tbl_valid = 8'hFF;

    $display("config: fields with invalid values");
    base_config(6, 4, 2);
    load_tables(6, 6);
    shadow.op = 2;
    shadow.env_shift = 10;
    shadow.plane_el = 1;
    shadow.plane_az = 23;
    try_config("operator, shift and planes at their limits", walk + 6);
    shadow.op = 3;
    try_config("operator 3", walk + 6);
    shadow.op = 0;
    shadow.env_shift = 11;
    try_config("ENV_SHIFT 11", walk + 6);
    shadow.env_shift = 15;
    try_config("ENV_SHIFT 15", walk + 6);
    shadow.env_shift = 0;
    shadow.trig_timeout = 0;
    try_config("no trigger timeout", walk + 6);
    shadow.trig_timeout = 60;
    shadow.evt_timeout = 0;
    try_config("no event timeout", walk + 6);
    shadow.evt_timeout = 400;
    shadow.vol_base = 32'h0010_0080;
    try_config("VOL_BASE not a multiple of 256", walk + 6);
    shadow.vol_base = 32'h0010_0000;
    shadow.vol_stride = 32'h0004_0001;
    try_config("VOL_STRIDE not a multiple of 256", walk + 6);
    shadow.vol_stride = 32'h0004_0000;
    shadow.plane_el = 2;
    try_config("azimuth plane past the grid", walk + 6);
    shadow.plane_el = 0;
    shadow.plane_az = 24;
    try_config("elevation plane past the grid", walk + 6);

    $display("config: zone tiling");
    base_config(4, 4, 4);
    shadow.mode = GBF_MODE_ZONE;
    shadow.zone = 0;
    shadow.grid_az = 8;
    shadow.grid_el = 8;
    for (int e = 0; e < 4; e++) begin
      grp_az0[e] = 4 * (e % 2);
      grp_el0[e] = 4 * (e / 2);
    end
    load_tables(4, 4);
    limit = walk + 256 + 5 * 4 + 16 + 8;
    try_config("2x2 zones tiled", limit);
    evt_group[3] = 0;
    load_tables(4, 4);
    try_config("one zone missing, one used twice", limit);
    shadow.events = 5;
    evt_group[3]  = 3;
    evt_group[4]  = 3;
    evt_origin[4] = 7;
    load_tables(5, 4);
    try_config("same group in two events", limit);
    shadow.events = 4;
    grp_az0[5] = 0;
    grp_el0[5] = 0;
    grp_width[5] = 4;
    grp_height[5] = 4;
    evt_group[3] = 5;
    load_tables(4, 6);
    try_config("two groups on one tile and a hole", limit);
    base_config(2, 8, 2);
    shadow.mode = GBF_MODE_ZONE;
    shadow.zone = 0;
    shadow.grid_az = 8;
    shadow.grid_el = 4;
    grp_az0[0] = 0;
    grp_el0[0] = 0;
    grp_az0[1] = 0;
    grp_el0[1] = 2;
    load_tables(2, 2);
    try_config("groups straddle a zone", limit);
    base_config(16, 2, 2);
    shadow.mode = GBF_MODE_ZONE;
    shadow.zone = 1;
    shadow.grid_az = 8;
    shadow.grid_el = 8;
    for (int e = 0; e < 16; e++) begin
      grp_az0[e] = 2 * (e % 4);
      grp_el0[e] = 2 * (e / 4);
    end
    load_tables(16, 16);
    limit = walk + 256 + 5 * 16 + 32 + 16;
    try_config("4x4 zones tiled", limit);
    grp_az0[15] = 7;
    load_tables(16, 16);
    try_config("4x4 zones, one group out of the grid", limit);
    grp_az0[15] = 6;
    grp_el0[15] = 4;
    grp_width[15] = 1;
    grp_height[15] = 4;
    load_tables(16, 16);
    try_config("4x4 zones, one group across two zones", limit);
    base_config(64, 1, 1);
    shadow.mode = GBF_MODE_ZONE;
    shadow.zone = 2;
    shadow.grid_az = 8;
    shadow.grid_el = 8;
    for (int e = 0; e < 64; e++) begin
      grp_az0[e] = e % 8;
      grp_el0[e] = e / 8;
    end
    load_tables(64, 64);
    limit = 64 + walk + 256 + 5 * 64 + 64 + 16;
    try_config("8x8 zones of single lines", limit);
    $display("config: longest check %0d clocks", config_clocks_max);
  endtask

  // Table reads of the engine, counted for the range checks
  int evt_reads = 0;
  int grp_reads = 0;
  int evt_read_top = -1;

  always @(negedge clk) begin
    if (rst_n && dut.seq_evt_rd) begin
      evt_reads++;
      if (int'(dut.seq_evt_addr) > evt_read_top) evt_read_top = int'(dut.seq_evt_addr);
    end
    if (rst_n && dut.seq_grp_rd) grp_reads++;
  end

  // Give every table word past the loaded entries a double-bit error
  task automatic spoil_tables(input int loaded);
    for (int a = loaded; a < 256; a++) begin
      dut.u_event.u_ram.g_behavioural.mem[a] = dut.u_event.u_ram.g_behavioural.mem[0] ^ 3;
      dut.u_group.u_ram.g_behavioural.mem[a] = dut.u_group.u_ram.g_behavioural.mem[0] ^ 3;
    end
  endtask

  // Start a configuration that must fail the range check without a table read
  task automatic try_no_read(input string name);
    evt_reads = 0;
    grp_reads = 0;
    if ((expected_detail() & 16) == 0) fail($sformatf("%s: the range check passes", name));
    try_config(name, 18);
    if (evt_reads != 0 || grp_reads != 0)
      fail($sformatf("%s: %0d event and %0d group table reads", name, evt_reads, grp_reads));
    if (seq_table_fault) fail($sformatf("%s: table fault shown", name));
  endtask

  // Words past the loaded entries are read only when EVENTS asks for them
  task automatic test_unloaded();
    int counts[4] = '{257, 300, 511, 0};
    base_config(6, 4, 2);
    load_tables(6, 6);
    spoil_tables(6);
    event_length_max = 12;

    $display("unloaded: an accepted start reads only the loaded entries");
    evt_reads = 0;
    evt_read_top = -1;
    try_config("six events loaded", 18);
    if (evt_read_top != 5) fail($sformatf("highest event entry read %0d, expected 5", evt_read_top));
    if (seq_table_fault) fail("table fault after the accepted start");

    $display("unloaded: EVENTS past 256 and 0, in SIRI and zone mode");
    foreach (counts[i]) begin
      shadow.events = counts[i];
      try_no_read($sformatf("EVENTS %0d", counts[i]));
    end
    shadow.mode = GBF_MODE_ZONE;
    shadow.grid_az = 8;
    shadow.grid_el = 2;
    foreach (counts[i]) begin
      shadow.events = counts[i];
      try_no_read($sformatf("zone mode, EVENTS %0d", counts[i]));
    end

    $display("unloaded: other invalid fields with valid EVENTS");
    base_config(6, 4, 2);
    shadow.lines = 0;
    try_no_read("LINES 0");
    shadow.lines = 129;
    try_no_read("LINES 129");
    base_config(6, 4, 2);
    shadow.passes = 26;
    try_no_read("26 passes");
    base_config(6, 4, 2);
    shadow.span = 2;
    shadow.lines = 8;
    try_no_read("2 SPAN below L");
    base_config(6, 4, 2);
    shadow.mode = GBF_MODE_ZONE;
    shadow.grid_az = 8;
    shadow.grid_el = 2;
    shadow.ring = 1;
    try_no_read("zone mode, one buffer");

    $display("unloaded: the radius check still reads the tables");
    base_config(6, 4, 2);
    shadow.nappes = 512;
    shadow.dr = 128;
    shadow.r0 = 65535 - 511 * 128 + 1;
    evt_reads = 0;
    try_config("radius one past 16 bits", 18);
    if (evt_reads != 6) fail($sformatf("%0d event table reads, expected 6", evt_reads));

    $display("unloaded: EVENTS 7 reads the spoiled entry and stops on the table error");
    base_config(6, 4, 2);
    shadow.events = 7;
    shadow.grid_az = 28;
    reset_plan();
    pulse_start();
    wait_stopped();
    clocks(4);
    if (!seq_table_fault || seq_cfg_error) fail("EVENTS 7 did not stop on a table fault");
    check_records("EVENTS 7");
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_seq: test %s, seed %0d, %0d channels, D %0d", test_name, seed, GBF_N_CH, GBF_D);
    foreach (expect_valid[g]) expect_valid[g] = 1'b0;
    clocks(3);
    #(0.7);
    rst_n = 1'b1;
    clocks(2);
    // A test name may carry a build suffix, as in seq_config_8x8
    if (is_test("seq_siri")) test_siri();
    else if (is_test("seq_retry")) test_retry();
    else if (is_test("seq_dbe")) test_dbe();
    else if (is_test("seq_axi")) test_axi();
    else if (is_test("seq_compound")) test_compound();
    else if (is_test("seq_config")) test_config();
    else if (is_test("seq_unloaded")) test_unloaded();
    else if (is_test("seq_drain")) test_drain();
    else fail($sformatf("unknown test %s", test_name));
    clocks(10);
    finish();
  end

endmodule
