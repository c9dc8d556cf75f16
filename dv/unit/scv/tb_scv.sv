// Live view unit testbench
`timescale 1ns / 1ps

// The reference arithmetic mixes int and longint freely
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// The volume class lives inside the testbench module
/* verilator lint_off DECLFILENAME */

// The monitor keeps its stream position in blocking variables shared with the tasks
/* verilator lint_off BLKSEQ */

// Task arguments are int and only their low bits reach the ports
/* verilator lint_off UNUSEDSIGNAL */

module tb_scv;

  localparam int ROWS = `GBF_ARRAY_ROWS;
  localparam int TWO_PLANES = (ROWS > 1) ? 1 : 0;
  localparam int SIZE = 512;

  // Outcome of the second event of a group listed twice
  localparam int REPEAT_GOOD = 0;
  localparam int REPEAT_FAILS = 1;
  localparam int REPEAT_NO_TRIGGER = 2;
  localparam longint GAIN_INV = 39797;
  localparam int ATAN[16] = '{
      51472, 30386, 16055, 8150, 4091, 2047, 1024, 512, 256, 128, 64, 32, 16, 8, 4, 2
  };

  // One volume as the model sees it. Verilator 5.052 reports class members
  // written through handles as undriven, so that lint is off here.
  /* verilator lint_off UNDRIVEN */
  class volume_c;
    int serial;
    bit enable;
    bit aborted;
    int grid_az;
    int grid_el;
    int p_el;
    int p_az;
    int nappes;
    longint r0;
    longint ns;
    longint x0[2];
    longint z0[2];
    longint pix[2];
    longint a0[2];
    longint ls[2];
    int tile_w;
    int tile_h;
    int fail_group;
    int retry_group;
    int repeat_group;
    int repeat_mode;
    byte unsigned vox[];
    bit line_ok[2][64];

    function int index(int az, int el, int n);
      return (az * grid_el + el) * nappes + n;
    endfunction
  endclass
  /* verilator lint_on UNDRIVEN */

  // Design ports
  logic clk;
  logic rst_n;
  logic [13:0] cfg_grid;
  logic [13:0] cfg_planes;
  logic [9:0] cfg_nappes;
  logic [15:0] cfg_r0;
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
  logic seq_vol_start;
  logic seq_vol_aborted;
  logic seq_evt_start;
  logic [7:0] seq_evt_brick;
  logic [5:0] seq_evt_az0;
  logic [5:0] seq_evt_el0;
  logic [6:0] seq_evt_width;
  logic [6:0] seq_evt_height;
  logic [255:0] seq_group_valid;
  logic cmp_vol_done;
  logic cmp_fin_valid;
  logic [7:0] cmp_fin_group;
  logic [8:0] cmp_fin_nappe;
  logic [6:0] cmp_fin_line;
  logic [7:0] cmp_fin_voxel;
  logic [7:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic m_axis_tlast;
  logic m_axis_tuser;
  logic m_axis_tid;
  logic [31:0] scv_status;
  logic [15:0] scv_dropped;

  gbf_scv u_scv (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_grid        (cfg_grid),
      .cfg_planes      (cfg_planes),
      .cfg_nappes      (cfg_nappes),
      .cfg_r0          (cfg_r0),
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
      .seq_vol_start   (seq_vol_start),
      .seq_vol_aborted (seq_vol_aborted),
      .seq_evt_start   (seq_evt_start),
      .seq_evt_brick   (seq_evt_brick),
      .seq_evt_az0     (seq_evt_az0),
      .seq_evt_el0     (seq_evt_el0),
      .seq_evt_width   (seq_evt_width),
      .seq_evt_height  (seq_evt_height),
      .seq_group_valid (seq_group_valid),
      .cmp_vol_done    (cmp_vol_done),
      .cmp_fin_valid   (cmp_fin_valid),
      .cmp_fin_group   (cmp_fin_group),
      .cmp_fin_nappe   (cmp_fin_nappe),
      .cmp_fin_line    (cmp_fin_line),
      .cmp_fin_voxel   (cmp_fin_voxel),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tid      (m_axis_tid),
      .scv_status      (scv_status),
      .scv_dropped     (scv_dropped)
  );

  string test_name;
  string scenario;
  longint cycle;
  int errors;

  // Stream state
  volume_c capturing;
  volume_c expected[$];
  int pos_plane;
  int pos_row;
  int pos_col;
  int ready_percent;
  bit hold_final;
  bit force_ready;
  longint pixels_checked;
  longint pixels_lit;
  int volumes_sent;
  int volumes_dropped;

  // Throughput measurement
  bit measuring;
  longint plane_clocks;
  longint plane_valid;
  real worst_rate;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  longint watchdog;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 20_000_000;
    wait (cycle > watchdog);
    $display("FAIL %s: watchdog expired after %0d cycles", test_name, watchdog);
    $fatal(1);
  end

  // Print the clocks run, from which the mutant runner sets +watchdog
  final $display("watchdog count %0d of %0d", cycle, watchdog);

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Voxel of the model, zero for a missing line or nappe
  function automatic longint model_voxel(volume_c v, int plane, int n, int l);
    int lines = plane ? v.grid_el : v.grid_az;
    if (l >= lines || n >= v.nappes || !v.line_ok[plane][l]) return 0;
    if (plane == 0) return v.vox[v.index(l, v.p_el, n)];
    return v.vox[v.index(v.p_az, l, n)];
  endfunction

  // Pixel of the model, written from the live view rules
  function automatic int model_pixel(volume_c v, int plane, int row, int col);
    longint x, z, cx, cy, ca, ncx, ncy, r, nf, lf, n0, l0, wn, wl, near, far;
    int lines = plane ? v.grid_el : v.grid_az;
    x = v.x0[plane] + col * v.pix[plane];
    z = v.z0[plane] + row * v.pix[plane];
    if (z < 0) return 0;
    cx = z >>> 4;
    cy = x >>> 4;
    ca = 0;
    for (int i = 0; i < 16; i++) begin
      if (cy >= 0) begin
        ncx = cx + (cy >>> i);
        ncy = cy - (cx >>> i);
        ca  = ca + ATAN[i];
      end else begin
        ncx = cx - (cy >>> i);
        ncy = cy + (cx >>> i);
        ca  = ca - ATAN[i];
      end
      cx = ncx;
      cy = ncy;
    end
    r  = (cx * GAIN_INV + (64'sd1 <<< 19)) >>> 20;
    nf = ((r - v.r0) * v.ns) >>> 10;
    lf = ((ca - v.a0[plane]) * v.ls[plane]) >>> 16;
    if (lf < 0 || lf > 256 * (lines - 1) || nf < 0 || nf > 256 * (v.nappes - 1)) return 0;
    n0 = nf >>> 8;
    wn = nf & 255;
    l0 = lf >>> 8;
    wl = lf & 255;
    near = (256 - wl) * model_voxel(v, plane, n0, l0) + wl * model_voxel(v, plane, n0, l0 + 1);
    far = (256 - wl) * model_voxel(v, plane, n0 + 1, l0) +
        wl * model_voxel(v, plane, n0 + 1, l0 + 1);
    return int'(((256 - wn) * near + wn * far + 32768) >>> 16);
  endfunction

  // Geometry of one plane, lines equally spaced in angle
  function automatic void plane_geometry(volume_c v, int plane, int lines);
    real step = 0.05 + 0.1 * ($urandom_range(1000) / 1000.0);
    real rmax = (v.r0 + (v.nappes - 1) * 16.0 * 4096.0 / v.ns) / 16.0;
    real pitch = 1.1 * rmax / SIZE;
    v.ls[plane] = longint'(256.0 / step);
    v.a0[plane] = longint'(-(lines - 1) / 2.0 * step * 65536.0) + random_range(-300, 300);
    v.pix[plane] = longint'(pitch * 4096.0);
    v.x0[plane] = -longint'(SIZE / 2) * v.pix[plane] + random_range(-4096, 4096);
    v.z0[plane] = -longint'(5 * 4096) + random_range(-4096, 4096);
  endfunction

  // Draw a volume
  function automatic volume_c make_volume(int serial);
    volume_c v = new();
    int dr;
    v.serial = serial;
    v.enable = 1'b1;
    v.aborted = 1'b0;
    v.grid_az = random_range(5, 12);
    v.grid_el = TWO_PLANES ? random_range(4, 9) : 1;
    v.p_el = v.grid_el / 2;
    v.p_az = (v.grid_az - 1) / 2;
    v.nappes = random_range(24, 64);
    v.r0 = random_range(20 * 16, 80 * 16);
    dr = random_range(4 * 16, 12 * 16);
    v.ns = (longint'(1) <<< 18) / dr;
    v.tile_w = random_range(2, 4);
    v.tile_h = TWO_PLANES ? random_range(1, 3) : 1;
    v.fail_group = -1;
    v.retry_group = -1;
    v.repeat_group = -1;
    v.repeat_mode = REPEAT_GOOD;
    plane_geometry(v, 0, v.grid_az);
    plane_geometry(v, 1, v.grid_el);
    v.vox = new[v.grid_az * v.grid_el * v.nappes];
    foreach (v.vox[i]) v.vox[i] = 8'($urandom);
    foreach (v.line_ok[p, l]) v.line_ok[p][l] = 1'b0;
    return v;
  endfunction

  // Present the working set of a volume
  task automatic apply_config(volume_c v);
    cfg_lv_enable <= v.enable;
    cfg_grid <= {7'(v.grid_el), 7'(v.grid_az)};
    cfg_planes <= {2'b00, 6'(v.p_az), 2'b00, 6'(v.p_el)};
    cfg_nappes <= 10'(v.nappes);
    cfg_r0 <= 16'(v.r0);
    cfg_lv_nscale <= 16'(v.ns);
    cfg_lv_az_x0 <= 24'(v.x0[0]);
    cfg_lv_az_z0 <= 24'(v.z0[0]);
    cfg_lv_az_pixel <= 16'(v.pix[0]);
    cfg_lv_az_a0 <= 19'(v.a0[0]);
    cfg_lv_az_lscale <= 16'(v.ls[0]);
    cfg_lv_el_x0 <= 24'(v.x0[1]);
    cfg_lv_el_z0 <= 24'(v.z0[1]);
    cfg_lv_el_pixel <= 16'(v.pix[1]);
    cfg_lv_el_a0 <= 19'(v.a0[1]);
    cfg_lv_el_lscale <= 16'(v.ls[1]);
  endtask

  // Present one voxel, with random idle clocks before it
  task automatic present(int group, int n, int l, int value);
    while ($urandom_range(99) < 25) begin
      @(posedge clk);
      cmp_fin_valid <= 1'b0;
    end
    @(posedge clk);
    cmp_fin_valid <= 1'b1;
    cmp_fin_group <= 8'(group);
    cmp_fin_nappe <= 9'(n);
    cmp_fin_line  <= 7'(l);
    cmp_fin_voxel <= 8'(value);
  endtask

  task automatic start_event(int brick, int az0, int el0, int w, int h);
    @(posedge clk);
    cmp_fin_valid  <= 1'b0;
    seq_evt_start  <= 1'b1;
    seq_evt_brick  <= 8'(brick);
    seq_evt_az0    <= 6'(az0);
    seq_evt_el0    <= 6'(el0);
    seq_evt_width  <= 7'(w);
    seq_evt_height <= 7'(h);
    @(posedge clk);
    seq_evt_start <= 1'b0;
  endtask

  // Run the capture of a volume, from its start to the voxels' end
  task automatic capture_volume(volume_c v, bit start_now);
    int az0s[$], el0s[$], ws[$], hs[$], bricks[$];
    int att_group[$];
    bit att_good[$];
    bit att_final[$];
    bit att_started[$];
    bit att_clear[$];
    int groups;

    // Tile the grid
    for (int el0 = 0; el0 < v.grid_el; el0 += v.tile_h) begin
      for (int az0 = 0; az0 < v.grid_az; az0 += v.tile_w) begin
        az0s.push_back(az0);
        el0s.push_back(el0);
        ws.push_back((az0 + v.tile_w <= v.grid_az) ? v.tile_w : v.grid_az - az0);
        hs.push_back((el0 + v.tile_h <= v.grid_el) ? v.tile_h : v.grid_el - el0);
        bricks.push_back((az0s.size() * 37 + 11) % 256);
      end
    end
    groups = az0s.size();

    // Attempts, with retries for the failing and the retried groups
    for (int g = 0; g < groups; g++) begin
      if (g == v.fail_group) begin
        repeat (3) begin
          att_group.push_back(g);
          att_good.push_back(1'b0);
          att_final.push_back(1'b0);
          att_started.push_back(1'b1);
          att_clear.push_back(1'b0);
        end
      end else begin
        if (g == v.retry_group) begin
          att_group.push_back(g);
          att_good.push_back(1'b0);
          att_final.push_back(1'b0);
          att_started.push_back(1'b1);
          att_clear.push_back(1'b0);
        end
        att_group.push_back(g);
        att_good.push_back(1'b1);
        att_final.push_back(1'b1);
        att_started.push_back(1'b1);
        att_clear.push_back(1'b0);
      end

      // List the repeated group again after the next one
      if (v.repeat_group >= 0 &&
          g == (v.repeat_group + 1 < groups ? v.repeat_group + 1 : v.repeat_group)) begin
        if (v.repeat_mode == REPEAT_GOOD) begin
          att_group.push_back(v.repeat_group);
          att_good.push_back(1'b1);
          att_final.push_back(1'b1);
          att_started.push_back(1'b1);
          att_clear.push_back(1'b0);
        end else begin
          for (int k = 0; k < 3; k++) begin
            att_group.push_back(v.repeat_group);
            att_good.push_back(1'b0);
            att_final.push_back(1'b0);
            att_started.push_back(v.repeat_mode == REPEAT_FAILS);
            att_clear.push_back(k == 2);
          end
        end
      end
    end

    // Start the volume
    if (!start_now) @(posedge clk);
    apply_config(v);
    seq_vol_start <= 1'b1;
    seq_group_valid <= 256'd0;
    capturing = v;
    @(posedge clk);
    seq_vol_start <= 1'b0;

    // Each event starts halfway through the voxels of the previous one
    start_event(bricks[att_group[0]], az0s[att_group[0]], el0s[att_group[0]], ws[att_group[0]],
                hs[att_group[0]]);
    for (int a = 0; a < att_group.size(); a++) begin
      int g = att_group[a];
      int lines = ws[g] * hs[g];
      int total = lines * v.nappes;
      bit start_next = a + 1 < att_group.size() && att_started[a+1];

      // Wait out a lost trigger, then start the next event
      if (!att_started[a]) begin
        repeat (random_range(10, 40)) @(posedge clk);
        if (att_clear[a]) seq_group_valid[bricks[g]] <= 1'b0;
        if (start_next) begin
          int h = att_group[a+1];
          start_event(bricks[h], az0s[h], el0s[h], ws[h], hs[h]);
        end
        continue;
      end

      for (int i = 0; i < total; i++) begin
        int n = i / lines;
        int l = i % lines;
        int az = az0s[g] + l % ws[g];
        int el = el0s[g] + l / ws[g];
        if (i == total / 2 - 2 && att_final[a]) seq_group_valid[bricks[g]] <= 1'b1;
        if (i == total / 2 - 2 && att_clear[a]) seq_group_valid[bricks[g]] <= 1'b0;
        if (i == total / 2 && start_next) begin
          int h = att_group[a+1];
          start_event(bricks[h], az0s[h], el0s[h], ws[h], hs[h]);
        end
        present(bricks[g], n, l, att_good[a] ? v.vox[v.index(az, el, n)] : int'($urandom_range(255)));
      end
    end
    @(posedge clk);
    cmp_fin_valid <= 1'b0;

    // Lines of the valid groups
    for (int g = 0; g < groups; g++) begin
      if (g == v.fail_group) continue;
      if (g == v.repeat_group && v.repeat_mode != REPEAT_GOOD) continue;
      for (int l = 0; l < ws[g] * hs[g]; l++) begin
        int az = az0s[g] + l % ws[g];
        int el = el0s[g] + l / ws[g];
        if (el == v.p_el) v.line_ok[0][az] = 1'b1;
        if (az == v.p_az) v.line_ok[1][el] = 1'b1;
      end
    end
  endtask

  // End the volume as the memory writer does
  task automatic complete_volume(volume_c v);
    repeat (random_range(20, 200)) @(posedge clk);
    cmp_vol_done <= 1'b1;
    seq_vol_aborted <= v.aborted;
    @(posedge clk);
    cmp_vol_done <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Group that holds a line of the azimuth plane
  function automatic int group_on_az_plane(volume_c v);
    int per_row = (v.grid_az + v.tile_w - 1) / v.tile_w;
    return (v.p_el / v.tile_h) * per_row + (v.grid_az / 2) / v.tile_w;
  endfunction

  // Sink
  always @(posedge clk) begin
    automatic bit at_final;
    at_final = expected.size() > 0 && pos_row == SIZE - 1 && pos_col == SIZE - 1 &&
        (pos_plane == TWO_PLANES);
    if (force_ready) m_axis_tready <= 1'b1;
    else if (hold_final && at_final) m_axis_tready <= 1'b0;
    else m_axis_tready <= $urandom_range(99) < ready_percent;
  end

  // Monitor
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (m_axis_tvalid && m_axis_tready) begin
        if (expected.size() == 0) begin
          fail("transfer with no volume to send");
        end else begin
          automatic int want = model_pixel(expected[0], pos_plane, pos_row, pos_col);
          if (m_axis_tdata !== 8'(want) || m_axis_tid !== 1'(pos_plane) ||
              m_axis_tlast !== (pos_col == SIZE - 1) ||
              m_axis_tuser !== (pos_col == 0 && pos_row == 0))
            fail($sformatf(
                 "volume %0d plane %0d row %0d col %0d: got %0d (last %0b user %0b id %0b), expected %0d",
                 expected[0].serial,
                 pos_plane,
                 pos_row,
                 pos_col,
                 m_axis_tdata,
                 m_axis_tlast,
                 m_axis_tuser,
                 m_axis_tid,
                 want
            ));
          pixels_checked++;
          if (want != 0) pixels_lit++;
          if (pos_col < SIZE - 1) begin
            pos_col++;
          end else begin
            pos_col = 0;
            if (pos_row < SIZE - 1) begin
              pos_row++;
            end else begin
              pos_row = 0;
              if (measuring) begin
                automatic real rate = 100.0 * plane_valid / plane_clocks;
                $display("rate: volume %0d plane %0d, m_axis_tvalid on %0d of %0d clocks (%0.3f%%)",
                         expected[0].serial, pos_plane, plane_valid, plane_clocks, rate);
                if (rate < worst_rate) worst_rate = rate;
                plane_clocks = 0;
                plane_valid  = 0;
              end
              if (pos_plane < TWO_PLANES) begin
                pos_plane++;
              end else begin
                pos_plane = 0;
                $display("stream: volume %0d sent, %0d pixels checked so far", expected[0].serial,
                         pixels_checked);
                void'(expected.pop_front());
                measuring = 1'b0;
              end
            end
          end
        end
      end
      if (measuring) begin
        plane_clocks++;
        if (m_axis_tvalid) plane_valid++;
      end
      if (cmp_vol_done && capturing != null && capturing.enable && !seq_vol_aborted) begin
        if (expected.size() == 0) begin
          expected.push_back(capturing);
          volumes_sent++;
          measuring = force_ready;
          plane_clocks = 0;
          plane_valid = 0;
          $display("stream: volume %0d taken at cycle %0d", capturing.serial, cycle);
        end else begin
          volumes_dropped++;
          $display("stream: volume %0d dropped at cycle %0d", capturing.serial, cycle);
        end
      end
    end
  end

  task automatic wait_sent();
    while (expected.size() != 0) @(posedge clk);
  endtask

  task automatic reset_all();
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    seq_vol_start = 1'b0;
    seq_vol_aborted = 1'b0;
    seq_evt_start = 1'b0;
    seq_evt_brick = 8'd0;
    seq_evt_az0 = 6'd0;
    seq_evt_el0 = 6'd0;
    seq_evt_width = 7'd0;
    seq_evt_height = 7'd0;
    seq_group_valid = 256'd0;
    cmp_vol_done = 1'b0;
    cmp_fin_valid = 1'b0;
    cmp_fin_group = 8'd0;
    cmp_fin_nappe = 9'd0;
    cmp_fin_line = 7'd0;
    cmp_fin_voxel = 8'd0;
    cfg_lv_enable = 1'b0;
    cfg_grid = 14'd0;
    cfg_planes = 14'd0;
    cfg_nappes = 10'd0;
    cfg_r0 = 16'd0;
    cfg_lv_nscale = 16'd0;
    cfg_lv_az_x0 = 24'd0;
    cfg_lv_az_z0 = 24'd0;
    cfg_lv_az_pixel = 16'd0;
    cfg_lv_az_a0 = 19'd0;
    cfg_lv_az_lscale = 16'd0;
    cfg_lv_el_x0 = 24'd0;
    cfg_lv_el_z0 = 24'd0;
    cfg_lv_el_pixel = 16'd0;
    cfg_lv_el_a0 = 19'd0;
    cfg_lv_el_lscale = 16'd0;
    repeat (5) @(posedge clk);
    #0.3 rst_n = 1'b1;
  endtask

  // Three volumes with retried groups, then a failing group after a depth change
  task automatic run_stream();
    volume_c v[3];
    ready_percent = 60;
    for (int k = 0; k < 3; k++) begin
      v[k] = make_volume(k + 1);
      if (k == 0) v[k].retry_group = 0;
      if (k == 1) v[k].retry_group = group_on_az_plane(v[k]);
      if (k == 2) v[k].fail_group = group_on_az_plane(v[k]);
      $display("stream: volume %0d, grid %0dx%0d, %0d nappes, retried group %0d, failing group %0d",
               k + 1, v[k].grid_az, v[k].grid_el, v[k].nappes, v[k].retry_group, v[k].fail_group);
      capture_volume(v[k], 1'b0);
      wait_sent();
      complete_volume(v[k]);
    end
    wait_sent();
    if (volumes_sent != 3) fail($sformatf("%0d volumes sent, expected 3", volumes_sent));
  endtask

  // Newer volumes while one is being sent: dropped, aborted, disabled, then kept
  task automatic run_drop();
    volume_c v;
    ready_percent = 50;
    v = make_volume(1);
    capture_volume(v, 1'b0);
    complete_volume(v);
    v = make_volume(2);
    v.nappes = 24;
    v.vox = new[v.grid_az * v.grid_el * v.nappes];
    foreach (v.vox[i]) v.vox[i] = 8'($urandom);
    capture_volume(v, 1'b0);
    complete_volume(v);
    if (volumes_dropped != 1) fail("volume 2 was not dropped");
    v = make_volume(3);
    v.aborted = 1'b1;
    capture_volume(v, 1'b0);
    complete_volume(v);
    v = make_volume(4);
    v.enable = 1'b0;
    capture_volume(v, 1'b0);
    complete_volume(v);
    if (expected.size() == 0) fail("volume 1 ended before the drop cases ran");
    wait_sent();
    v = make_volume(5);
    capture_volume(v, 1'b0);
    complete_volume(v);

    // Complete volume 6 in the clock of the last transfer of volume 5
    v = make_volume(6);
    hold_final = 1'b1;
    capture_volume(v, 1'b0);
    while (!(m_axis_tvalid && !m_axis_tready && pos_row == SIZE - 1 && pos_col == SIZE - 1 &&
             pos_plane == TWO_PLANES))
    @(posedge clk);
    hold_final = 1'b0;
    force_ready = 1'b1;
    cmp_vol_done <= 1'b1;
    @(posedge clk);
    cmp_vol_done <= 1'b0;
    force_ready = 1'b0;
    wait_sent();
    repeat (10) @(posedge clk);
    if (volumes_sent != 3) fail($sformatf("%0d volumes sent, expected 3", volumes_sent));
    if (scv_dropped !== 16'd1) fail($sformatf("LV_DROPPED %0d, expected 1", scv_dropped));
  endtask

  // Core reset while sending, and a new volume from the first clock after it
  task automatic run_reset();
    volume_c v = make_volume(1);
    ready_percent = 70;
    capture_volume(v, 1'b0);
    complete_volume(v);
    wait (pixels_checked > 100_000);
    @(posedge clk);
    #0.9;
    rst_n = 1'b0;
    $display("reset: core reset at cycle %0d, in the middle of volume 1", cycle);
    expected.delete();
    pos_plane = 0;
    pos_row = 0;
    pos_col = 0;
    repeat (4) begin
      @(posedge clk);
      if (m_axis_tvalid !== 1'b0) fail("m_axis_tvalid high during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    force_ready = 1'b1;
    v = make_volume(2);
    capture_volume(v, 1'b1);
    force_ready = 1'b0;
    complete_volume(v);
    wait_sent();
    repeat (10) @(posedge clk);
    if (scv_status[31:16] !== 16'd1) fail($sformatf("LV_STATUS count %0d, expected 1",
                                                    scv_status[31:16]));
  endtask

  // A group listed twice whose second event fails, with and without triggers,
  // then one whose second event succeeds
  task automatic run_cleared();
    volume_c v;
    int modes[3] = '{REPEAT_FAILS, REPEAT_NO_TRIGGER, REPEAT_GOOD};
    string outcome[3] = '{"succeeds", "fails every retry", "loses every trigger"};
    ready_percent = 80;
    for (int k = 0; k < 3; k++) begin
      v = make_volume(k + 1);
      v.repeat_group = group_on_az_plane(v);
      v.repeat_mode = modes[k];
      $display("cleared: volume %0d, grid %0dx%0d, group %0d listed twice, second event %s",
               k + 1, v.grid_az, v.grid_el, v.repeat_group, outcome[modes[k]]);
      capture_volume(v, 1'b0);
      wait_sent();
      complete_volume(v);
    end
    wait_sent();
    if (volumes_sent != 3) fail($sformatf("%0d volumes sent, expected 3", volumes_sent));
  endtask

  // Throughput with tready held high
  task automatic run_rate();
    volume_c v = make_volume(1);
    force_ready = 1'b1;
    worst_rate = 100.0;
    capture_volume(v, 1'b0);
    complete_volume(v);
    wait_sent();
    $display("rate: worst plane %0.3f%% of clocks with m_axis_tvalid high", worst_rate);
    if (worst_rate < 99.0) fail($sformatf("m_axis_tvalid on %0.3f%% of clocks, below 99%%",
                                          worst_rate));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "scv";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "stream";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    pos_plane = 0;
    pos_row = 0;
    pos_col = 0;
    ready_percent = 100;
    hold_final = 1'b0;
    force_ready = 1'b0;
    measuring = 1'b0;
    pixels_checked = 0;
    pixels_lit = 0;
    volumes_sent = 0;
    volumes_dropped = 0;
    capturing = null;
    $display("%s: scenario %s, %0d plane(s), seed %0d", test_name, scenario, TWO_PLANES + 1, seed);
    reset_all();
    case (scenario)
      "stream": run_stream();
      "drop": run_drop();
      "reset": run_reset();
      "rate": run_rate();
      "cleared": run_cleared();
      default: fail({"unknown scenario ", scenario});
    endcase
    $display("%s: %0d pixels checked (%0d not zero), %0d volumes sent, %0d dropped", test_name,
             pixels_checked, pixels_lit, volumes_sent, volumes_dropped);
    if (pixels_lit * 10 < pixels_checked) fail("fewer than a tenth of the pixels lie in the sector");
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
