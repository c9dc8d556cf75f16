// One-port RAM wrapper

module gbf_ram_1p #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wr_data,
    output wire [WIDTH-1:0] rd_data
);

  localparam AW = $clog2(DEPTH);
  localparam SHAPES = 9;
  localparam HALO = 40;

`ifdef GBF_ASAP7_MACROS
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACRO = (WIDTH * DEPTH > FLOP_LIMIT) ? 1 : 0;
`else
  localparam USE_MACRO = 0;
`endif

  // fakeram7 word counts
  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0, 1, 2, 3: shape_depth = 64;
        4: shape_depth = 128;
        5, 6, 7: shape_depth = 256;
        default: shape_depth = 2048;
      endcase
    end
  endfunction

  // fakeram7 word widths
  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        0: shape_width = 21;
        1: shape_width = 25;
        2: shape_width = 28;
        3: shape_width = 256;
        4: shape_width = 64;
        5: shape_width = 32;
        6: shape_width = 34;
        7: shape_width = 256;
        default: shape_width = 39;
      endcase
    end
  endfunction

  // LEF outline in units of 0.1 um, plus the placement halo
  function integer shape_area;
    input integer shape;
    begin
      case (shape)
        0: shape_area = (55 + HALO) * (112 + HALO);
        1: shape_area = (131 + HALO) * (60 + HALO);
        2: shape_area = (146 + HALO) * (60 + HALO);
        3: shape_area = (333 + HALO) * (468 + HALO);
        4: shape_area = (167 + HALO) * (216 + HALO);
        5: shape_area = (84 + HALO) * (420 + HALO);
        6: shape_area = (89 + HALO) * (420 + HALO);
        7: shape_area = (333 + HALO) * (840 + HALO);
        default: shape_area = (203 + HALO) * (1666 + HALO);
      endcase
    end
  endfunction

  // Choose the shape whose tiling takes the least area
  function integer best_shape;
    input integer width;
    input integer depth;
    integer shape;
    integer count;
    integer cost;
    integer best_cost;
    integer best_count;
    begin
      best_shape = 0;
      best_cost  = 0;
      best_count = 0;
      for (shape = 0; shape < SHAPES; shape = shape + 1) begin
        count = ((width + shape_width(shape) - 1) / shape_width(shape)) *
            ((depth + shape_depth(shape) - 1) / shape_depth(shape));
        cost = count * shape_area(shape);
        if (shape == 0 || cost < best_cost || (cost == best_cost && count < best_count)) begin
          best_shape = shape;
          best_cost  = cost;
          best_count = count;
        end
      end
    end
  endfunction

  generate
    if (USE_MACRO != 0) begin : g_macro
      localparam SHAPE = best_shape(WIDTH, DEPTH);
      localparam MACRO_W = shape_width(SHAPE);
      localparam MACRO_D = shape_depth(SHAPE);
      localparam MACRO_AW = $clog2(MACRO_D);
      localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
      localparam ROW_AW = (ROWS > 1) ? AW - MACRO_AW : 1;
      localparam ROW_BITS = COLUMNS * MACRO_W;

      reg [MACRO_AW-1:0] macro_addr;
      reg [ROW_AW-1:0] row;
      reg [ROW_BITS-1:0] padded_data;
      wire [ROWS*ROW_BITS-1:0] tile_data;
      reg read_s1;
      reg [ROW_AW-1:0] row_s1;
      reg [WIDTH-1:0] held;

      // Split the address into macro row and word
      if (ROWS > 1) begin : g_rows
        always @(*) {row, macro_addr} = addr;
      end else begin : g_one_row
        always @(*) begin
          row = {ROW_AW{1'b0}};
          macro_addr = {MACRO_AW{1'b0}};
          macro_addr[AW-1:0] = addr;
        end
      end

      // Pad the word to whole macros
      always @(*) begin
        padded_data = {ROW_BITS{1'b0}};
        padded_data[WIDTH-1:0] = wr_data;
      end

      // Tile the macros
      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_AW-1:0] ROW_ID = row_index;

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          gbf_ram_1p_macro #(
              .WIDTH(MACRO_W),
              .DEPTH(MACRO_D)
          ) u_tile (
              .clk(clk),
              .ce(en && row == ROW_ID),
              .we(we),
              .addr(macro_addr),
              .wr_data(padded_data[column*MACRO_W+:MACRO_W]),
              .rd_data(tile_data[row_index*ROW_BITS+column*MACRO_W+:MACRO_W])
          );
        end
      end

      // No reset is available here. The flag only chooses between two data
      // sources, so a random value before the first read is harmless.
      always @(posedge clk) begin
        read_s1 <= en && !we;
        if (en && !we) row_s1 <= row;
      end

      // Hold the last read word, because the macro output is undefined
      // after a write or an idle clock.
      assign rd_data = read_s1 ? tile_data[row_s1*ROW_BITS+:WIDTH] : held;

      always @(posedge clk) begin
        held <= rd_data;
      end
    end else begin : g_behavioural
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_s1;

      // Write, or read with one clock of latency
      always @(posedge clk) begin
        if (en && we) mem[addr] <= wr_data;
        if (en && !we) rd_data_s1 <= mem[addr];
      end

      assign rd_data = rd_data_s1;
    end
  endgenerate

endmodule
