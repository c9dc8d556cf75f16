// Channel health of one link port
`include "gbf_build.vh"

module gbf_hlth_port (
    input  wire                                           clk,
    input  wire                                           rst_n,
    input  wire                                           seq_evt_start,
    input  wire                                           hlth_bank,
    input  wire [                        `GBF_SLOT_W-1:0] hlth_first_slot,
    input  wire [                       `GBF_SLOTS_W-1:0] hlth_slots,
    input  wire [                 `GBF_HLTH_LIMITS_W-1:0] hlth_limits,
    input  wire                                           lnk_wr_valid,
    input  wire [                         `GBF_IDX_W-1:0] lnk_wr_index,
    input  wire [                  `GBF_WORD_GROUP_W-1:0] lnk_wr_group,
    input  wire [                         `GBF_LNK_W-1:0] lnk_wr_data,
    input  wire                                           lnk_slot_valid,
    input  wire                                           lnk_slot_erase,
    input  wire [                        `GBF_SLOT_W-1:0] lnk_slot_index,
    output wire                                           port_clean,
    output wire                                           port_idle,
    input  wire                                           scan_en,
    input  wire                                           scan_bank,
    input  wire [                  `GBF_WORD_GROUP_W-1:0] scan_group,
    output wire [                  `GBF_SMP_PER_WORD-1:0] scan_fail,
    output wire [`GBF_SMP_PER_WORD*`GBF_HLTH_REASONS-1:0] scan_reason,
    input  wire                                           host_req,
    input  wire [              `GBF_HLTH_MAIN_ADDR_W-1:0] host_addr,
    input  wire [                        `GBF_LANE_W-1:0] host_lane,
    output wire                                           host_grant,
    output reg                                            host_valid,
    output reg  [                   `GBF_HLTH_STAT_W-1:0] host_data
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_regs.vh"

  localparam integer LANES = GBF_SMP_PER_WORD;
  localparam integer X_W = GBF_RAW_W;
  localparam integer SQ_W = 15;
  localparam integer PW = GBF_HP_W;
  localparam integer MW = GBF_HS_W;
  localparam integer RW = GBF_HLTH_REASONS;
  localparam integer MAIN_DEPTH = 2 * GBF_GROUPS;
  localparam integer FRAME_W = $clog2(GBF_FRAME_SMP);
  localparam integer BUFFERS = 2;
  localparam integer GROUP_W = `GBF_WORD_GROUP_W;
  localparam [GROUP_W-1:0] GROUP_FIRST = {GROUP_W{1'b0}};
  localparam [GROUP_W-1:0] GROUP_LAST = {GROUP_W{1'b1}};
  localparam [GROUP_W-1:0] GROUP_ONE = 1;
  localparam [`GBF_SLOTS_W-1:0] SLOTS_ONE = 1;
  localparam integer ERASED_W = 7;
  localparam [ERASED_W-1:0] ERASED_LIMIT = 64;
  localparam [ERASED_W-1:0] ERASED_ONE = 1;
  localparam [X_W-1:0] FULL_SCALE_HIGH = {1'b0, {(X_W - 1) {1'b1}}};
  localparam [X_W-1:0] FULL_SCALE_LOW = {1'b1, {(X_W - 1) {1'b0}}};

  // Empty statistics: zero counts, and both stuck masks full
  localparam [PW-1:0] PART_EMPTY = {{(2 * X_W) {1'b1}}, {(PW - 2 * X_W) {1'b0}}};
  localparam [MW-1:0] MAIN_EMPTY = {{(2 * X_W) {1'b1}}, {(MW - 2 * X_W) {1'b0}}};

  // Limits, scaled by the window length
  wire [GBF_HS_SUM_W-1:0] lim_mean = hlth_limits[GBF_HL_MEAN_LSB+:GBF_HS_SUM_W];
  wire [GBF_HS_ENERGY_W-1:0] lim_emin = hlth_limits[GBF_HL_EMIN_LSB+:GBF_HS_ENERGY_W];
  wire [GBF_HS_ENERGY_W-1:0] lim_emax = hlth_limits[GBF_HL_EMAX_LSB+:GBF_HS_ENERGY_W];
  wire [GBF_HS_SAT_W-1:0] lim_sat = hlth_limits[GBF_HL_SAT_LSB+:GBF_HS_SAT_W];
  wire [X_W-1:0] lim_stuck = hlth_limits[GBF_HL_STUCK_LSB+:X_W];

  // Window membership of a slot
  function in_window;
    input [GBF_SLOT_W-1:0] slot;
    begin
      in_window = (slot >= hlth_first_slot) &&
          (({1'b0, slot} - {1'b0, hlth_first_slot}) < hlth_slots);
    end
  endfunction

  // Square of the top 8 bits as a signed value. It is at most 2^14, so the
  // top bit of the product is always clear.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SQ_W-1:0] square_top;
    input signed [7:0] top;
    reg [15:0] product;
    begin
      product = top * top;
      square_top = product[SQ_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Add one sample to the statistics of one frame
  function [PW-1:0] part_add;
    input [PW-1:0] old;
    input [X_W-1:0] x;
    input [SQ_W-1:0] square;
    input saturated;
    reg [GBF_HP_SUM_W-1:0] sum;
    reg [GBF_HP_ENERGY_W-1:0] energy;
    reg [GBF_HP_SAT_W-1:0] sat;
    begin
      sum = old[GBF_HP_SUM_LSB+:GBF_HP_SUM_W] + {{(GBF_HP_SUM_W - X_W) {x[X_W-1]}}, x};
      energy = old[GBF_HP_ENERGY_LSB+:GBF_HP_ENERGY_W] +
          {{(GBF_HP_ENERGY_W - SQ_W) {1'b0}}, square};
      sat = old[GBF_HP_SAT_LSB+:GBF_HP_SAT_W] + {{(GBF_HP_SAT_W - 1) {1'b0}}, saturated};
      part_add = {old[GBF_HP_ONE_LSB+:X_W] & x, old[GBF_HP_ZERO_LSB+:X_W] & ~x, sat, energy, sum};
    end
  endfunction

  // Fold the statistics of one frame into a channel
  function [MW-1:0] main_add;
    input [MW-1:0] old;
    input [PW-1:0] part;
    reg [GBF_HS_SUM_W-1:0] sum;
    reg [GBF_HS_ENERGY_W-1:0] energy;
    reg [GBF_HS_SAT_W-1:0] sat;
    begin
      sum = old[GBF_HS_SUM_LSB+:GBF_HS_SUM_W] + {
        {(GBF_HS_SUM_W - GBF_HP_SUM_W) {part[GBF_HP_SUM_LSB+GBF_HP_SUM_W-1]}},
        part[GBF_HP_SUM_LSB+:GBF_HP_SUM_W]
      };
      energy = old[GBF_HS_ENERGY_LSB+:GBF_HS_ENERGY_W] + {
        {(GBF_HS_ENERGY_W - GBF_HP_ENERGY_W) {1'b0}}, part[GBF_HP_ENERGY_LSB+:GBF_HP_ENERGY_W]
      };
      sat = old[GBF_HS_SAT_LSB+:GBF_HS_SAT_W] + {
        {(GBF_HS_SAT_W - GBF_HP_SAT_W) {1'b0}}, part[GBF_HP_SAT_LSB+:GBF_HP_SAT_W]
      };
      main_add = {
        old[GBF_HS_ONE_LSB+:X_W] & part[GBF_HP_ONE_LSB+:X_W],
        old[GBF_HS_ZERO_LSB+:X_W] & part[GBF_HP_ZERO_LSB+:X_W],
        sat,
        energy,
        sum
      };
    end
  endfunction

  // Check one channel against the limits
  function [RW-1:0] check;
    input [MW-1:0] stats;
    reg [GBF_HS_SUM_W-1:0] sum;
    reg [GBF_HS_SUM_W-1:0] magnitude;
    reg [GBF_HS_ENERGY_W-1:0] energy;
    begin
      sum = stats[GBF_HS_SUM_LSB+:GBF_HS_SUM_W];
      magnitude = sum[GBF_HS_SUM_W-1] ? ~sum + 1'b1 : sum;
      energy = stats[GBF_HS_ENERGY_LSB+:GBF_HS_ENERGY_W];
      check = {RW{1'b0}};
      check[GBF_HLTH_FAIL_MEAN] = magnitude > lim_mean;
      check[GBF_HLTH_FAIL_ENERGY_LOW] = energy < lim_emin;
      check[GBF_HLTH_FAIL_ENERGY_HIGH] = energy > lim_emax;
      check[GBF_HLTH_FAIL_SAT] = stats[GBF_HS_SAT_LSB+:GBF_HS_SAT_W] > lim_sat;
      check[GBF_HLTH_FAIL_STUCK0] = (stats[GBF_HS_ZERO_LSB+:X_W] & lim_stuck) != {X_W{1'b0}};
      check[GBF_HLTH_FAIL_STUCK1] = (stats[GBF_HS_ONE_LSB+:X_W] & lim_stuck) != {X_W{1'b0}};
    end
  endfunction

  integer lane;

  // Take the window's samples. Indices stay below 8192, so bit 13 is not
  // looked at.
  wire [GBF_SLOT_W-1:0] wr_slot = lnk_wr_index[FRAME_W+:GBF_SLOT_W];
  reg part_valid_a;
  reg part_buf_a;
  reg [GBF_SLOT_W-1:0] part_slot_a;
  reg [`GBF_WORD_GROUP_W-1:0] part_group_a;
  reg part_init_a;
  reg [LANES*X_W-1:0] part_x_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) part_valid_a <= 1'b0;
    else part_valid_a <= lnk_wr_valid && in_window(wr_slot);
  end

  always @(posedge clk) begin
    part_buf_a   <= wr_slot[0];
    part_slot_a  <= wr_slot;
    part_group_a <= lnk_wr_group;
    part_init_a  <= lnk_wr_index[FRAME_W-1:0] == {FRAME_W{1'b0}};
    part_x_a     <= lnk_wr_data;
  end

  // Square the top 8 bits and flag full scale
  reg                         part_valid_b;
  reg                         part_buf_b;
  reg [`GBF_WORD_GROUP_W-1:0] part_group_b;
  reg                         part_init_b;
  reg [        LANES*X_W-1:0] part_x_b;
  reg [       LANES*SQ_W-1:0] part_square_b;
  reg [            LANES-1:0] part_sat_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) part_valid_b <= 1'b0;
    else part_valid_b <= part_valid_a;
  end

  always @(posedge clk) begin
    part_buf_b   <= part_buf_a;
    part_group_b <= part_group_a;
    part_init_b  <= part_init_a;
    part_x_b     <= part_x_a;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      part_square_b[SQ_W*lane+:SQ_W] <= square_top(part_x_a[X_W*lane+6+:8]);
      part_sat_b[lane] <= part_x_a[X_W*lane+:X_W] == FULL_SCALE_HIGH ||
          part_x_a[X_W*lane+:X_W] == FULL_SCALE_LOW;
    end
  end

  // Partial RAMs, one per slot parity, so that a frame's statistics wait
  // for their verdict while the next frame accumulates.
  wire [LANES*PW-1:0] part_rd_data[0:BUFFERS-1];
  reg [BUFFERS-1:0] part_rd_en;
  reg [GROUP_W-1:0] part_rd_addr[0:BUFFERS-1];
  reg part_valid_c;
  reg part_buf_c;
  reg [`GBF_WORD_GROUP_W-1:0] part_group_c;
  reg [LANES*PW-1:0] part_word_c;
  reg part_valid_d;
  reg part_buf_d;
  reg [`GBF_WORD_GROUP_W-1:0] part_group_d;
  reg [LANES*PW-1:0] part_word_d;

  // Fold engine state, read in the partial RAM arbitration
  reg fold_busy;
  reg fold_buf;
  reg [`GBF_WORD_GROUP_W-1:0] fold_group;
  reg fold_bank;
  reg fold_init;
  wire part_rmw_read = part_valid_a && !part_init_a;
  reg part_clash;
  integer buffer;

  always @(*) begin
    part_clash = 1'b0;
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
      part_rd_en[buffer]   = 1'b0;
      part_rd_addr[buffer] = fold_group;
      if (part_rmw_read && part_buf_a == buffer[0]) begin
        part_rd_en[buffer] = 1'b1;
        part_rd_addr[buffer] = part_group_a;
        part_clash = fold_busy && fold_buf == buffer[0];
      end else if (fold_busy && fold_buf == buffer[0]) begin
        part_rd_en[buffer] = 1'b1;
      end
    end
  end

  genvar part_index;
  generate
    for (part_index = 0; part_index < BUFFERS; part_index = part_index + 1) begin : g_part
      gbf_ram_1r1w #(
          .WIDTH(LANES * PW),
          .DEPTH(GBF_GROUPS)
      ) u_part_ram (
          .clk    (clk),
          .wr_en  (part_valid_c && part_buf_c == part_index),
          .wr_addr(part_group_c),
          .wr_data(part_word_c),
          .rd_en  (part_rd_en[part_index]),
          .rd_addr(part_rd_addr[part_index]),
          .rd_data(part_rd_data[part_index])
      );
    end
  endgenerate

  // Accumulate, forwarding the two words still on their way to the RAM
  wire part_hit_c = part_valid_c && part_buf_c == part_buf_b && part_group_c == part_group_b;
  wire part_hit_d = part_valid_d && part_buf_d == part_buf_b && part_group_d == part_group_b;
  reg [LANES*PW-1:0] part_old_b;

  always @(*) begin
    if (part_init_b) part_old_b = {LANES{PART_EMPTY}};
    else if (part_hit_c) part_old_b = part_word_c;
    else if (part_hit_d) part_old_b = part_word_d;
    else part_old_b = part_rd_data[part_buf_b];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid_c <= 1'b0;
      part_valid_d <= 1'b0;
    end else begin
      part_valid_c <= part_valid_b;
      part_valid_d <= part_valid_c;
    end
  end

  always @(posedge clk) begin
    part_buf_c   <= part_buf_b;
    part_group_c <= part_group_b;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      part_word_c[PW*lane+:PW] <= part_add(
          part_old_b[PW*lane+:PW],
          part_x_b[X_W*lane+:X_W],
          part_square_b[SQ_W*lane+:SQ_W],
          part_sat_b[lane]
      );
    end
    part_buf_d   <= part_buf_c;
    part_group_d <= part_group_c;
    part_word_d  <= part_word_c;
  end

  // Take the slot verdicts
  reg                  slot_valid_e;
  reg                  slot_erase_e;
  reg [GBF_SLOT_W-1:0] slot_index_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_valid_e <= 1'b0;
    else slot_valid_e <= lnk_slot_valid;
  end

  always @(posedge clk) begin
    slot_erase_e <= lnk_slot_erase;
    slot_index_e <= lnk_slot_index;
  end

  wire slot_in_window = in_window(slot_index_e);
  wire slot_verified = slot_valid_e && !slot_erase_e && slot_in_window;
  wire slot_erased = slot_valid_e && slot_erase_e && slot_in_window;
  wire slot_erased_below = slot_valid_e && slot_erase_e && slot_index_e < hlth_first_slot;

  // Track the frame held in each partial buffer
  reg [BUFFERS-1:0] held;
  reg [GBF_SLOT_W-1:0] held_slot[0:BUFFERS-1];
  wire frame_start = part_valid_a && part_init_a && part_group_a == GROUP_FIRST;
  wire fold_done = fold_busy && fold_group == GROUP_LAST;
  reg held_overwrite;

  always @(*) begin
    held_overwrite = frame_start && held[part_buf_a] && !(fold_done && fold_buf == part_buf_a);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= {BUFFERS{1'b0}};
    end else if (seq_evt_start) begin
      held <= {BUFFERS{1'b0}};
    end else begin
      for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
        if (frame_start && part_buf_a == buffer[0]) begin
          held[buffer] <= 1'b1;
        end else if (fold_done && fold_buf == buffer[0]) begin
          held[buffer] <= 1'b0;
        end else if (slot_valid_e && slot_erase_e && slot_index_e[0] == buffer[0] &&
                     slot_index_e == held_slot[buffer]) begin
          held[buffer] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (frame_start) held_slot[part_buf_a] <= part_slot_a;
  end

  // Window state of the event
  reg [`GBF_SLOTS_W-1:0] verified_count;
  reg [ERASED_W-1:0] erased_below;
  reg window_bad;
  reg folded_any;
  reg fold_next_valid;
  reg fold_next_buf;
  reg fold_next_bank;
  reg fold_next_init;
  wire fold_overflow = slot_verified && fold_busy && !fold_done && fold_next_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verified_count <= {`GBF_SLOTS_W{1'b0}};
      erased_below <= {ERASED_W{1'b0}};
      window_bad <= 1'b0;
      folded_any <= 1'b0;
    end else if (seq_evt_start) begin
      verified_count <= {`GBF_SLOTS_W{1'b0}};
      erased_below <= {ERASED_W{1'b0}};
      window_bad <= 1'b0;
      folded_any <= 1'b0;
    end else begin
      if (slot_verified) verified_count <= verified_count + SLOTS_ONE;
      if (slot_erased_below && erased_below != ERASED_LIMIT)
        erased_below <= erased_below + ERASED_ONE;
      if (slot_erased || held_overwrite || part_clash || fold_overflow) window_bad <= 1'b1;
      if (slot_verified) folded_any <= 1'b1;
    end
  end

  assign port_clean = verified_count == hlth_slots && !window_bad && erased_below != ERASED_LIMIT;

  // Queue the folds, one waiting behind the one that runs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_busy <= 1'b0;
      fold_group <= GROUP_FIRST;
      fold_next_valid <= 1'b0;
    end else begin
      if (fold_busy) fold_group <= fold_group + GROUP_ONE;
      if (!fold_busy || fold_done) begin
        fold_busy <= fold_next_valid || slot_verified;
        fold_next_valid <= fold_next_valid && slot_verified;
      end else if (slot_verified) begin
        fold_next_valid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!fold_busy || fold_done) begin
      if (fold_next_valid) begin
        fold_buf  <= fold_next_buf;
        fold_bank <= fold_next_bank;
        fold_init <= fold_next_init;
      end else begin
        fold_buf  <= slot_index_e[0];
        fold_bank <= hlth_bank;
        fold_init <= !folded_any;
      end
    end
    if (slot_verified && (fold_next_valid || (fold_busy && !fold_done))) begin
      fold_next_buf  <= slot_index_e[0];
      fold_next_bank <= hlth_bank;
      fold_next_init <= !folded_any;
    end
  end

  // Main RAM read port: fold first, then the check, then the host
  wire [LANES*MW-1:0] main_rd_data;
  wire main_rd_en = fold_busy || scan_en || host_req;
  wire [`GBF_HLTH_MAIN_ADDR_W-1:0] main_rd_addr = fold_busy ? {fold_bank, fold_group} :
      scan_en ? {scan_bank, scan_group} : host_addr;
  reg main_valid_f;
  reg [`GBF_HLTH_MAIN_ADDR_W-1:0] main_addr_f;
  reg fold_buf_f;
  reg fold_init_f;
  reg main_valid_g;
  reg [`GBF_HLTH_MAIN_ADDR_W-1:0] main_addr_g;
  reg [LANES*MW-1:0] main_word_g;

  assign host_grant = host_req && !fold_busy && !scan_en;

  gbf_ram_1r1w #(
      .WIDTH(LANES * MW),
      .DEPTH(MAIN_DEPTH)
  ) u_main_ram (
      .clk    (clk),
      .wr_en  (main_valid_g),
      .wr_addr(main_addr_g),
      .wr_data(main_word_g),
      .rd_en  (main_rd_en),
      .rd_addr(main_rd_addr),
      .rd_data(main_rd_data)
  );

  // Fold. The eight words of a fold are distinct and folds follow each
  // other, so a word is read again at least eight clocks after its write.
  wire [LANES*MW-1:0] main_old_f = fold_init_f ? {LANES{MAIN_EMPTY}} : main_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_f <= 1'b0;
      main_valid_g <= 1'b0;
    end else begin
      main_valid_f <= fold_busy;
      main_valid_g <= main_valid_f;
    end
  end

  always @(posedge clk) begin
    main_addr_f <= {fold_bank, fold_group};
    fold_buf_f  <= fold_buf;
    fold_init_f <= fold_init;
    main_addr_g <= main_addr_f;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      main_word_g[MW*lane+:MW] <=
          main_add(main_old_f[MW*lane+:MW], part_rd_data[fold_buf_f][PW*lane+:PW]);
    end
  end

  // Check a word of the last event
  reg scan_valid_f;
  reg scan_valid_g;
  reg [LANES*RW-1:0] scan_reason_g;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_f <= 1'b0;
      scan_valid_g <= 1'b0;
    end else begin
      scan_valid_f <= scan_en && !fold_busy;
      scan_valid_g <= scan_valid_f;
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      scan_reason_g[RW*lane+:RW] <= check(main_rd_data[MW*lane+:MW]);
    end
  end

  genvar fail_lane;
  generate
    for (fail_lane = 0; fail_lane < LANES; fail_lane = fail_lane + 1) begin : g_fail
      assign scan_fail[fail_lane] = scan_valid_g && scan_reason_g[RW*fail_lane+:RW] != {RW{1'b0}};
    end
  endgenerate

  assign scan_reason = scan_valid_g ? scan_reason_g : {LANES * RW{1'b0}};

  // Return a host read
  reg                   host_valid_f;
  reg [`GBF_LANE_W-1:0] host_lane_f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_valid_f <= 1'b0;
      host_valid   <= 1'b0;
    end else begin
      host_valid_f <= host_grant;
      host_valid   <= host_valid_f;
    end
  end

  always @(posedge clk) begin
    host_lane_f <= host_lane;
    host_data   <= main_rd_data[MW*host_lane_f+:MW];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire port_unused = &{1'b0, lnk_wr_index[GBF_IDX_W-1]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign port_idle = !fold_busy && !fold_next_valid && !main_valid_f && !main_valid_g;

endmodule
