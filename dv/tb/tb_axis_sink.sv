// AXI4-Stream sink
`timescale 1ps / 1ps

module tb_axis_sink #(
    parameter bit DESIGN = 1'b1
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [7:0] tdata,
    input  wire       tvalid,
    output reg        tready,
    input  wire       tlast,
    input  wire       tuser,
    input  wire       tid
);
  import tb_pkg::*;

  localparam int WIDTH = 512;
  localparam int HEIGHT = 512;
  localparam int PIXELS = WIDTH * HEIGHT;
  localparam int REPORT_LIMIT = 8;

  // Knobs
  int ready_percent = 70;
  int steady_from = -1;
  bit expect_idle = 1'b1;

  // Stalls: tready held low for some clocks once a plane has taken a number of pixels
  int stall_plane[$];
  int stall_pixel[$];
  int stall_clocks[$];
  int stall_left;
  int stalls_done;

  // Expected planes in stream order
  int plane_volume[$];
  int plane_id[$];
  string plane_file[$];
  logic [7:0] expected[PIXELS];

  // What arrived
  int transfers;
  int valid_cycles;
  int rows_seen;
  int planes;
  int planes_done;
  int planes_matched;
  int pixel_mismatches;

  // Plane in progress
  int pixel;
  int plane_index;
  bit plane_tid;
  int plane_differ;
  bit plane_steady;
  longint plane_first_cycle;

  // Valid ratio over the planes sent while tready was held high
  int steady_planes;
  real steady_ratio_min;

  // Pipeline fill from the header of a volume to its first pixel
  longint volume_done_cycle;
  longint fill_max;

  function automatic void complain(string message);
    if (!(DESIGN && design_idle)) error(message);
  endfunction

  function automatic bit steady();
    return steady_from >= 0 && planes_done >= steady_from;
  endfunction

  function automatic void add_stall(int plane, int pixels, int clocks);
    stall_plane.push_back(plane);
    stall_pixel.push_back(pixels);
    stall_clocks.push_back(clocks);
  endfunction

  // Start a stall when the plane in progress reaches one
  function automatic void start_stall();
    foreach (stall_plane[index]) begin
      if (stall_plane[index] == planes_done && stall_pixel[index] == pixel) begin
        stall_left = stall_clocks[index];
        stalls_done++;
        $display("[%0d] stream: tready held low for %0d clocks at plane %0d row %0d column %0d",
                 core_cycle, stall_left, planes_done, pixel / WIDTH, pixel % WIDTH);
      end
    end
  endfunction

  // Add one expected plane
  function automatic void expect_plane(int volume, int id, string path);
    plane_volume.push_back(volume);
    plane_id.push_back(id);
    plane_file.push_back(path);
    expect_idle = 1'b0;
  endfunction

  // Forget the stream after a core reset, which replays the run from the start
  function automatic void restart();
    if (pixel >= 0)
      $display("[%0d] stream: plane %0d abandoned at pixel %0d by the core reset", core_cycle,
               plane_index, pixel);
    pixel = -1;
    planes_done = 0;
    planes_matched = 0;
  endfunction

  // Open a plane at its first pixel
  function automatic void begin_plane();
    if (pixel >= 0) complain($sformatf("plane %0d cut short at pixel %0d by a new first pixel",
                                       plane_index, pixel));
    plane_index = planes_done;
    plane_tid = tid;
    plane_differ = 0;
    plane_steady = steady();
    plane_first_cycle = core_cycle;
    pixel = 0;
    if (plane_index >= plane_file.size()) begin
      complain($sformatf("plane %0d (tid %0d) sent, but the model expects %0d planes", plane_index,
                         tid, plane_file.size()));
      return;
    end
    $readmemh(plane_file[plane_index], expected);
    if (int'(tid) != plane_id[plane_index])
      complain($sformatf("plane %0d of volume %0d has tid %0d, expected %0d", plane_index,
                         plane_volume[plane_index], tid, plane_id[plane_index]));
    $display("[%0d] stream: plane %0d (volume %0d, tid %0d) begins%s", core_cycle, plane_index,
             plane_volume[plane_index], tid, plane_steady ? ", tready held high" : "");

    // Measure the fill when tready was high since the header
    if (plane_steady && tid == 1'b0 && volume_done_cycle >= 0) begin
      longint fill;
      fill = core_cycle - volume_done_cycle;
      if (fill > fill_max) fill_max = fill;
      $display("[%0d] stream: first pixel %0d clocks after the header response", core_cycle, fill);
    end
  endfunction

  // Check one pixel against the model
  function automatic void take_pixel();
    int row;
    int column;
    row = pixel / WIDTH;
    column = pixel % WIDTH;
    if (tid !== plane_tid) complain($sformatf("tid changed inside plane %0d at row %0d", plane_index, row));
    if (tlast !== (column == WIDTH - 1))
      complain($sformatf("plane %0d row %0d column %0d: tlast is %0d", plane_index, row, column, tlast));
    if (plane_index < plane_file.size() && tdata !== expected[pixel]) begin
      plane_differ++;
      if (plane_differ <= REPORT_LIMIT)
        $display("  plane %0d row %0d column %0d: expected %02h, seen %02h", plane_index, row,
                 column, expected[pixel], tdata);
    end
    pixel++;
    if (pixel < PIXELS) return;

    // Close the plane
    if (plane_differ > 0)
      complain($sformatf("plane %0d: %0d of %0d pixels differ from the model", plane_index,
                         plane_differ, PIXELS));
    else planes_matched++;
    pixel_mismatches += plane_differ;
    if (plane_steady) begin
      real ratio;
      ratio = real'(PIXELS) / real'(core_cycle - plane_first_cycle + 1);
      steady_planes++;
      if (ratio < steady_ratio_min) steady_ratio_min = ratio;
      $display("[%0d] stream: plane %0d took %0d clocks with tready high, tvalid ratio %.4f",
               core_cycle, plane_index, core_cycle - plane_first_cycle + 1, ratio);
    end
    $display("[%0d] stream: plane %0d compared, %0d pixels differ", core_cycle, plane_index,
             plane_differ);
    planes_done++;
    pixel = -1;
  endfunction

  initial begin
    void'($urandom(plusarg_seed() * 37 + 5));
    tready = 1'b0;
    transfers = 0;
    valid_cycles = 0;
    rows_seen = 0;
    planes = 0;
    planes_done = 0;
    planes_matched = 0;
    pixel_mismatches = 0;
    pixel = -1;
    steady_planes = 0;
    steady_ratio_min = 2.0;
    volume_done_cycle = -1;
    fill_max = -1;
    stall_left = 0;
    stalls_done = 0;
    forever begin
      @(posedge clk);

      // Hold tready high through reset, so the first clock after it can take a beat
      if (rst_n !== 1'b1) begin
        if (tvalid === 1'b1) complain("m_axis_tvalid asserted during core reset");
        if (pixel >= 0 || planes_done > 0) restart();
        #1;
        tready = 1'b1;
        continue;
      end
      if (tvalid === 1'b1) begin
        if (valid_cycles == 0 && expect_idle)
          complain("m_axis_tvalid asserted, but the case expects no live view");
        valid_cycles++;
      end
      if (tvalid === 1'b1 && tready === 1'b1) begin
        transfers++;
        if (tlast) rows_seen++;
        if (tuser) planes++;

        // Compare only when the model gave planes
        if (plane_file.size() > 0) begin
          if (tuser) begin_plane();
          if (pixel < 0) complain("pixel sent before the first pixel of a plane");
          else take_pixel();
          if (pixel >= 0) start_stall();
        end
      end

      // Draw tready for the next clock
      #1;
      if (stall_left > 0) begin
        stall_left--;
        tready = 1'b0;
      end else begin
        tready = steady() || $urandom_range(0, 99) < ready_percent;
      end
    end
  end

  property beat_held;
    @(posedge clk) disable iff (rst_n !== 1'b1)
    (tvalid && !tready) |=> tvalid && $stable({tdata, tlast, tuser, tid});
  endproperty
  assert property (beat_held)
  else complain("AXI4-Stream beat changed before tready");

endmodule
