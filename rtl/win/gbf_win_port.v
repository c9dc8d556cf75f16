// Window banks of one link port
`include "gbf_build.vh"

module gbf_win_port (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        evt_start,
    input  wire                                        guard,
    input  wire [                      `GBF_IDX_W-1:0] samples,
    input  wire [                   `GBF_COMMIT_W-1:0] limit,
    input  wire                                        wr_valid,
    input  wire                                        wr_first,
    input  wire [                      `GBF_IDX_W-1:0] wr_index,
    input  wire [               `GBF_WORD_GROUP_W-1:0] wr_group,
    input  wire [   `GBF_SMP_PER_WORD*`GBF_WSMP_W-1:0] wr_data,
    input  wire                                        slot_valid,
    input  wire                                        slot_erase,
    input  wire [                     `GBF_SLOT_W-1:0] slot_index,
    input  wire                                        rd_valid,
    input  wire [`GBF_CH_PER_PORT*`GBF_RD_INDEX_W-1:0] rd_index,
    output wire [   `GBF_CH_PER_PORT*`GBF_WCODE_W-1:0] rd_data,
    output wire [                `GBF_CH_PER_PORT-1:0] rd_erased,
    output wire [                      `GBF_IDX_W-1:0] pointer,
    output wire                                        over,
    output wire [                    `GBF_SLOTS_W-1:0] over_slot
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer LANES = GBF_SMP_PER_WORD;
  localparam integer CH = GBF_CH_PER_PORT;
  localparam integer IW = GBF_D_W + 1;
  localparam integer MAP = GBF_SLOTS_MAP;
  localparam integer MAP_W = GBF_SLOTS_MAP_W;
  localparam integer DELAY = GBF_WGT_LATENCY;
  localparam integer SW = GBF_SLOT_W;
  localparam integer XW = GBF_IDX_W;
  localparam [XW-1:0] FRAME = GBF_FRAME_SMP[XW-1:0];
  localparam integer FRAME_W = $clog2(GBF_FRAME_SMP);

  // Slot events, delayed to line up with the weighted words
  reg [DELAY-1:0] win_slot_valid_d;
  reg [DELAY-1:0] win_slot_erase_d;
  reg [DELAY*SW-1:0] win_slot_index_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_slot_valid_d <= {DELAY{1'b0}};
    end else if (evt_start) begin
      win_slot_valid_d <= {DELAY{1'b0}};
    end else begin
      win_slot_valid_d <= {win_slot_valid_d[DELAY-2:0], slot_valid};
    end
  end

  always @(posedge clk) begin
    win_slot_erase_d <= {win_slot_erase_d[DELAY-2:0], slot_erase};
    win_slot_index_d <= {win_slot_index_d[(DELAY-1)*SW-1:0], slot_index};
  end

  // Encode the samples
  wire [LANES*GBF_WCODE_W-1:0] win_code_s0;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_enc
      gbf_secded_enc #(
          .DATA_W(GBF_WSMP_W)
      ) u_enc (
          .data(wr_data[lane*GBF_WSMP_W+:GBF_WSMP_W]),
          .code(win_code_s0[lane*GBF_WCODE_W+:GBF_WCODE_W])
      );
    end
  endgenerate

  // Stage 1, words and slot events
  reg                         win_wr_valid_s1;
  reg                         win_wr_first_s1;
  reg [               XW-1:0] win_wr_index_s1;
  reg [                  2:0] win_wr_group_s1;
  reg [LANES*GBF_WCODE_W-1:0] win_wr_code_s1;
  reg                         win_slot_valid_s1;
  reg                         win_slot_erase_s1;
  reg [               SW-1:0] win_slot_index_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_wr_valid_s1   <= 1'b0;
      win_wr_first_s1   <= 1'b0;
      win_slot_valid_s1 <= 1'b0;
      win_slot_erase_s1 <= 1'b0;
    end else begin
      win_wr_valid_s1   <= wr_valid && !guard;
      win_wr_first_s1   <= wr_first;
      win_slot_valid_s1 <= win_slot_valid_d[DELAY-1] && !evt_start;
      win_slot_erase_s1 <= win_slot_erase_d[DELAY-1];
    end
  end

  always @(posedge clk) begin
    win_wr_index_s1 <= wr_index;
    win_wr_group_s1 <= wr_group;
    win_wr_code_s1 <= win_code_s0;
    win_slot_index_s1 <= win_slot_index_d[DELAY*SW-1-:SW];
  end

  // Check against the oldest pending nappe
  wire win_wr_ok_s1 = {1'b0, win_wr_index_s1} < limit;
  wire       win_slot_ok_s1 = {{(`GBF_COMMIT_W - SW - FRAME_W) {1'b0}}, win_slot_index_s1, {FRAME_W{1'b1}}} < limit;
  wire win_wr_over_s1 = win_wr_valid_s1 && !win_wr_ok_s1;
  wire win_slot_over_s1 = win_slot_valid_s1 && win_slot_erase_s1 && !win_slot_ok_s1;

  // Flag an overrun with its slot
  reg win_over_s2;
  reg [`GBF_SLOTS_W-1:0] win_over_slot_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_over_s2 <= 1'b0;
      win_over_slot_s2 <= {`GBF_SLOTS_W{1'b0}};
    end else begin
      win_over_s2 <= (win_wr_over_s1 || win_slot_over_s1) && !evt_start;
      win_over_slot_s2 <= win_slot_over_s1 ? {1'b0, win_slot_index_s1} : win_wr_index_s1[XW-1:FRAME_W];
    end
  end

  // Stop the port after an overrun. The pointer holds, so no nappe reads a slot that lost
  // a write.
  reg  win_frozen;
  wire win_wr_do_s1 = win_wr_valid_s1 && win_wr_ok_s1 && !win_frozen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_frozen <= 1'b0;
    end else if (evt_start) begin
      win_frozen <= 1'b0;
    end else if (win_wr_over_s1 || win_slot_over_s1) begin
      win_frozen <= 1'b1;
    end
  end

  // Advance the verified pointer
  reg [XW-1:0] win_pointer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_pointer <= {XW{1'b0}};
    end else if (evt_start) begin
      win_pointer <= {XW{1'b0}};
    end else if (win_slot_valid_s1 && !win_slot_over_s1 && !win_frozen && (win_pointer < samples)) begin
      win_pointer <= win_pointer + FRAME;
    end
  end

  // Erasure map, one bit per slot modulo 2D/16
  reg  [  MAP-1:0] win_map;
  wire [MAP_W-1:0] win_map_clear_s1 = win_wr_index_s1[GBF_D_W:4];
  wire [MAP_W-1:0] win_map_set_s1 = win_slot_index_s1[MAP_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_map <= {MAP{1'b0}};
    end else if (evt_start) begin
      win_map <= {MAP{1'b0}};
    end else begin
      if (win_wr_do_s1 && win_wr_first_s1) win_map[win_map_clear_s1] <= 1'b0;
      if (win_slot_valid_s1 && win_slot_erase_s1 && win_slot_ok_s1) win_map[win_map_set_s1] <= 1'b1;
    end
  end

  // Banks and erasure lookup per channel
  genvar ch;
  generate
    for (ch = 0; ch < CH; ch = ch + 1) begin : g_bank
      localparam integer GROUP = ch / LANES;
      localparam integer LANE = ch % LANES;
      localparam [`GBF_WORD_GROUP_W-1:0] GROUP_ID = GROUP[`GBF_WORD_GROUP_W-1:0];

      reg  [MAP_W-1:0] slot_r1;
      reg              erased_r2;
      wire             row_hit;

      // Skip the read of a row being written. Only an element out of window can meet a
      // write, and its data is discarded, but the macro row is undefined in that clock.
      assign row_hit = win_wr_do_s1 && (win_wr_group_s1 == GROUP_ID) &&
          (rd_index[ch*IW+1+:GBF_D_W-1] == win_wr_index_s1[GBF_D_W-1:1]);

      gbf_ram_win #(
          .DEPTH(GBF_D)
      ) u_bank (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (win_wr_do_s1 && (win_wr_group_s1 == GROUP_ID)),
          .wr_addr(win_wr_index_s1[GBF_D_W-1:0]),
          .wr_data(win_wr_code_s1[LANE*GBF_WCODE_W+:GBF_WCODE_W]),
          .rd_en  (rd_valid && !row_hit),
          .rd_addr(rd_index[ch*IW+:GBF_D_W]),
          .rd_data(rd_data[ch*GBF_WCODE_W+:GBF_WCODE_W])
      );

      always @(posedge clk) begin
        slot_r1   <= rd_index[ch*IW+4+:MAP_W];
        erased_r2 <= win_map[slot_r1];
      end

      assign rd_erased[ch] = erased_r2;
    end
  endgenerate

  assign pointer = win_pointer;
  assign over = win_over_s2;
  assign over_slot = win_over_slot_s2;

endmodule
