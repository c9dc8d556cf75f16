// Reference table and row buffers
`include "gbf_build.vh"

module gbf_rxd_ref #(
    parameter QUAD = 256
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        tbl_ld_en,
    input  wire [  `GBF_TBL_SEL_W-1:0] tbl_ld_sel,
    input  wire [ `GBF_TBL_ADDR_W-1:0] tbl_ld_addr,
    // An entry is the low half of a loaded word.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `GBF_TBL_DATA_W-1:0] tbl_ld_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        seq_evt_start,
    input  wire                        seq_evt_abort,
    input  wire [   `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire [    `GBF_NAPPE_W-1:0] txd_next_nappe,
    input  wire                        txd_fp_valid,
    input  wire                        txd_fp_last,
    input  wire [    `GBF_NAPPE_W-1:0] txd_fp_nappe,
    input  wire                        ap_valid,
    output wire                        row_ready,
    output reg  [ `GBF_ROW_SLOT_W-1:0] fp_slot,
    input  wire [ `GBF_ROW_SLOT_W-1:0] use_slot,
    output reg  [ QUAD*`GBF_REF_W-1:0] use_row,
    output reg  [  `GBF_TBL_ERR_W-1:0] tbl_sbe,
    output reg  [`GBF_SBE_COUNT_W-1:0] tbl_sbe_count,
    output reg  [  `GBF_TBL_ERR_W-1:0] tbl_dbe,
    output reg  [  `GBF_TBL_ERR_W-1:0] tbl_err_addr
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"

  localparam integer LANES = 16;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer GROUPS = QUAD / LANES;
  localparam integer GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam integer LANE_DEPTH = GBF_MAX_NAPPES * GROUPS;
  localparam integer LANE_AW = $clog2(LANE_DEPTH);
  localparam integer SLOTS = 3;
  localparam integer ROW_W = QUAD * GBF_REF_W;
  localparam integer GROUP_BITS = LANES * GBF_REF_W;
  localparam integer TABLE_LATENCY = 2;
  localparam integer RETIRE_DELAY = GBF_RXD_LATENCY - 1 - TABLE_LATENCY;
  localparam integer LAST_GROUP_VALUE = GROUPS - 1;
  localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_VALUE[GROUP_W-1:0];
  localparam integer NAPPE_W = GBF_NAPPE_W;
  localparam integer NAPPES_W = `GBF_NAPPES_W;
  localparam integer SLOT_W = `GBF_ROW_SLOT_W;
  localparam integer ERR_W = `GBF_TBL_ERR_W;
  localparam integer SBE_COUNT_W = `GBF_SBE_COUNT_W;
  localparam integer FULL_W = 32;
  localparam [NAPPES_W-1:0] NAPPES_ONE = 1;
  localparam [SLOT_W-1:0] SLOT_0 = 0;
  localparam [SLOT_W-1:0] SLOT_1 = 1;
  localparam [SLOT_W-1:0] SLOT_2 = 2;

  // Load decode
  wire                               rxd_ref_ld;
  wire    [               LANES-1:0] rxd_lane_ld;

  // Fetch engine
  reg                                rxd_fetch_active;
  reg                                rxd_fetch_busy;
  reg     [            NAPPES_W-1:0] rxd_fetch_row;
  reg     [             GROUP_W-1:0] rxd_fetch_group;
  reg     [              SLOT_W-1:0] rxd_fetch_slot;
  reg     [               SLOTS-1:0] rxd_slot_used;
  reg     [               SLOTS-1:0] rxd_slot_ready;
  reg     [       NAPPE_W*SLOTS-1:0] rxd_slot_nappe;
  reg     [NAPPE_W*RETIRE_DELAY-1:0] rxd_next_pipe;
  wire    [             NAPPE_W-1:0] rxd_retired;
  wire    [             NAPPE_W-1:0] rxd_fetch_old;
  wire                               rxd_slot_free;
  wire                               rxd_fetch_start;
  wire                               rxd_rd_go;
  wire    [             GROUP_W-1:0] rxd_rd_group;
  wire    [             LANE_AW-1:0] rxd_rd_addr;
  wire                               rxd_rd_last;
  wire    [              SLOT_W-1:0] rxd_slot_after;

  // Read returns
  reg                                rxd_ret_valid_s1;
  reg     [              SLOT_W-1:0] rxd_ret_slot_s1;
  reg     [             GROUP_W-1:0] rxd_ret_group_s1;
  reg                                rxd_ret_last_s1;
  reg     [             NAPPE_W-1:0] rxd_ret_row_s1;
  reg                                rxd_ret_valid_s2;
  reg     [              SLOT_W-1:0] rxd_ret_slot_s2;
  reg     [             GROUP_W-1:0] rxd_ret_group_s2;
  reg                                rxd_ret_last_s2;
  reg     [             NAPPE_W-1:0] rxd_ret_row_s2;
  wire    [          GROUP_BITS-1:0] rxd_lane_data;
  wire    [               LANES-1:0] rxd_lane_sbe;
  wire    [               LANES-1:0] rxd_lane_dbe;
  reg     [              LANE_W-1:0] rxd_err_lane;
  reg                                rxd_err_any;

  // Every lane answers in the same clock as the fetch engine expects, which
  // the checker compares. Write-back pulses are not counted here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [               LANES-1:0] rxd_lane_valid;
  wire    [               LANES-1:0] rxd_lane_wb;
  /* verilator lint_on UNUSEDSIGNAL */

  // Row buffers
  reg     [               ROW_W-1:0] rxd_row0;
  reg     [               ROW_W-1:0] rxd_row1;
  reg     [               ROW_W-1:0] rxd_row2;
  reg     [               SLOTS-1:0] rxd_next_hit;

  // Slot 0 is the default when no other slot matches.
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [               SLOTS-1:0] rxd_fp_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                            slot;

  // Load one entry into its lane
  assign rxd_ref_ld = tbl_ld_en && tbl_ld_sel == GBF_TBL_REF &&
      tbl_ld_addr[GBF_TBL_ADDR_W-1:LANE_AW+LANE_W] == {(GBF_TBL_ADDR_W - LANE_W - LANE_AW) {1'b0}};

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign rxd_lane_ld[lane] = rxd_ref_ld && tbl_ld_addr[LANE_W-1:0] == lane;

      gbf_tbl_ram #(
          .DATA_W(GBF_REF_W),
          .DEPTH (LANE_DEPTH)
      ) u_lane (
          .clk     (clk),
          .rst_n   (rst_n),
          .ld_en   (rxd_lane_ld[lane]),
          .ld_addr (tbl_ld_addr[LANE_W+:LANE_AW]),
          .ld_data (tbl_ld_data[GBF_REF_W-1:0]),
          .rd_en   (rxd_rd_go),
          .rd_addr (rxd_rd_addr),
          .rd_valid(rxd_lane_valid[lane]),
          .rd_data (rxd_lane_data[lane*GBF_REF_W+:GBF_REF_W]),
          .rd_sbe  (rxd_lane_sbe[lane]),
          .rd_dbe  (rxd_lane_dbe[lane]),
          .wb_done (rxd_lane_wb[lane])
      );
    end
  endgenerate

  // Retire a nappe in time for its last point's row read
  // The last point of a nappe reads its row at stage 7. With the next nappe
  // delayed five clocks, the first group of the slot's new row is written at
  // the end of that clock, so the read still sees the old row.
  assign rxd_retired = rxd_next_pipe[NAPPE_W*RETIRE_DELAY-1-:NAPPE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rxd_next_pipe <= {(NAPPE_W * RETIRE_DELAY) {1'b0}};
    else if (seq_evt_start) rxd_next_pipe <= {(NAPPE_W * RETIRE_DELAY) {1'b0}};
    else rxd_next_pipe <= {rxd_next_pipe[NAPPE_W*(RETIRE_DELAY-1)-1:0], txd_next_nappe};
  end

  // Start a row when its slot is free
  // Fetching stops at the event's last point, so a new working set between
  // events never starts a read of rows that are not loaded.
  assign rxd_fetch_old = rxd_slot_nappe[NAPPE_W*rxd_fetch_slot+:NAPPE_W];
  assign rxd_slot_free = !rxd_slot_used[rxd_fetch_slot] || rxd_retired > rxd_fetch_old;
  assign rxd_fetch_start = rxd_fetch_active && !rxd_fetch_busy &&
      rxd_fetch_row < cfg_nappes && rxd_slot_free;
  assign rxd_rd_go = rxd_fetch_start || rxd_fetch_busy;
  assign rxd_rd_group = rxd_fetch_busy ? rxd_fetch_group : {GROUP_W{1'b0}};
  assign rxd_rd_last = rxd_rd_group == LAST_GROUP;
  assign rxd_slot_after = (rxd_fetch_slot == SLOT_2) ? SLOT_0 : rxd_fetch_slot + SLOT_1;

  generate
    if (GROUPS > 1) begin : g_groups
      assign rxd_rd_addr = {rxd_fetch_row[NAPPE_W-1:0], rxd_rd_group};
    end else begin : g_one_group
      assign rxd_rd_addr = rxd_fetch_row[NAPPE_W-1:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_fetch_active <= 1'b0;
      rxd_fetch_busy   <= 1'b0;
      rxd_fetch_row    <= {NAPPES_W{1'b0}};
      rxd_fetch_group  <= {GROUP_W{1'b0}};
      rxd_fetch_slot   <= SLOT_0;
      rxd_slot_used    <= {SLOTS{1'b0}};
      rxd_slot_nappe   <= {(NAPPE_W * SLOTS) {1'b0}};
    end else if (seq_evt_start) begin
      rxd_fetch_active <= 1'b1;
      rxd_fetch_busy   <= 1'b0;
      rxd_fetch_row    <= {NAPPES_W{1'b0}};
      rxd_fetch_group  <= {GROUP_W{1'b0}};
      rxd_fetch_slot   <= SLOT_0;
      rxd_slot_used    <= {SLOTS{1'b0}};
    end else if (seq_evt_abort) begin
      rxd_fetch_active <= 1'b0;
      rxd_fetch_busy   <= 1'b0;
    end else if (txd_fp_valid && txd_fp_last) begin
      rxd_fetch_active <= 1'b0;
      rxd_fetch_busy   <= 1'b0;
    end else if (rxd_rd_go) begin
      if (rxd_fetch_start) begin
        rxd_slot_used[rxd_fetch_slot] <= 1'b1;
        rxd_slot_nappe[NAPPE_W*rxd_fetch_slot+:NAPPE_W] <= rxd_fetch_row[NAPPE_W-1:0];
      end
      if (rxd_rd_last) begin
        rxd_fetch_busy  <= 1'b0;
        rxd_fetch_row   <= rxd_fetch_row + NAPPES_ONE;
        rxd_fetch_slot  <= rxd_slot_after;
        rxd_fetch_group <= {GROUP_W{1'b0}};
      end else begin
        rxd_fetch_busy  <= 1'b1;
        rxd_fetch_group <= rxd_rd_group + 1'b1;
      end
    end
  end

  // Follow each read to its data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_ret_valid_s1 <= 1'b0;
      rxd_ret_valid_s2 <= 1'b0;
    end else begin
      rxd_ret_valid_s1 <= rxd_rd_go && !seq_evt_start && !seq_evt_abort;
      rxd_ret_valid_s2 <= rxd_ret_valid_s1 && !seq_evt_start;
    end
  end

  always @(posedge clk) begin
    rxd_ret_slot_s1  <= rxd_fetch_slot;
    rxd_ret_group_s1 <= rxd_rd_group;
    rxd_ret_last_s1  <= rxd_rd_last;
    rxd_ret_row_s1   <= rxd_fetch_row[NAPPE_W-1:0];
    rxd_ret_slot_s2  <= rxd_ret_slot_s1;
    rxd_ret_group_s2 <= rxd_ret_group_s1;
    rxd_ret_last_s2  <= rxd_ret_last_s1;
    rxd_ret_row_s2   <= rxd_ret_row_s1;
  end

  // Mark a row ready when its last group is written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_slot_ready <= {SLOTS{1'b0}};
    end else if (seq_evt_start) begin
      rxd_slot_ready <= {SLOTS{1'b0}};
    end else begin
      if (rxd_fetch_start && !seq_evt_abort) rxd_slot_ready[rxd_fetch_slot] <= 1'b0;
      if (rxd_ret_valid_s2 && rxd_ret_last_s2) rxd_slot_ready[rxd_ret_slot_s2] <= 1'b1;
    end
  end

  // Write the returned group into its slot
  always @(posedge clk) begin
    if (rxd_ret_valid_s2 && rxd_ret_slot_s2 == SLOT_0)
      rxd_row0[rxd_ret_group_s2*GROUP_BITS+:GROUP_BITS] <= rxd_lane_data;
    if (rxd_ret_valid_s2 && rxd_ret_slot_s2 == SLOT_1)
      rxd_row1[rxd_ret_group_s2*GROUP_BITS+:GROUP_BITS] <= rxd_lane_data;
    if (rxd_ret_valid_s2 && rxd_ret_slot_s2 == SLOT_2)
      rxd_row2[rxd_ret_group_s2*GROUP_BITS+:GROUP_BITS] <= rxd_lane_data;
  end

  // Find the rows of the next nappe and of the issued point
  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rxd_next_hit[slot] = rxd_slot_ready[slot] && rxd_slot_nappe[NAPPE_W*slot+:NAPPE_W] == txd_next_nappe;
      rxd_fp_hit[slot]   = rxd_slot_ready[slot] && rxd_slot_nappe[NAPPE_W*slot+:NAPPE_W] == txd_fp_nappe;
    end
    if (rxd_fp_hit[SLOT_1]) fp_slot = SLOT_1;
    else if (rxd_fp_hit[SLOT_2]) fp_slot = SLOT_2;
    else fp_slot = SLOT_0;
  end

  assign row_ready = ap_valid && rxd_next_hit != {SLOTS{1'b0}};

  // Select the row read by the point at stage 7
  always @(*) begin
    case (use_slot)
      SLOT_1:  use_row = rxd_row1;
      SLOT_2:  use_row = rxd_row2;
      default: use_row = rxd_row0;
    endcase
  end

  // Count the lanes that corrected a word
  reg [SBE_COUNT_W-1:0] rxd_sbe_lanes;

  always @(*) begin
    rxd_sbe_lanes = {SBE_COUNT_W{1'b0}};
    for (slot = 0; slot < LANES; slot = slot + 1) begin
      rxd_sbe_lanes = rxd_sbe_lanes + {{(SBE_COUNT_W - 1) {1'b0}}, rxd_lane_sbe[slot]};
    end
  end

  // Report table errors of a returned group, the lowest lane first
  always @(*) begin
    rxd_err_any  = 1'b0;
    rxd_err_lane = {LANE_W{1'b0}};
    for (slot = LANES - 1; slot >= 0; slot = slot - 1) begin
      if (rxd_lane_sbe[slot] || rxd_lane_dbe[slot]) begin
        rxd_err_any  = 1'b1;
        rxd_err_lane = slot[LANE_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_sbe       <= {ERR_W{1'b0}};
      tbl_sbe_count <= {SBE_COUNT_W{1'b0}};
      tbl_dbe       <= {ERR_W{1'b0}};
      tbl_err_addr  <= {ERR_W{1'b0}};
    end else begin
      tbl_sbe_count <= rxd_ret_valid_s2 ? rxd_sbe_lanes : {SBE_COUNT_W{1'b0}};
      tbl_sbe <= {ERR_W{1'b0}};
      tbl_dbe <= {ERR_W{1'b0}};
      tbl_sbe[GBF_TBL_REF] <= rxd_ret_valid_s2 && rxd_lane_sbe != {LANES{1'b0}};
      tbl_dbe[GBF_TBL_REF] <= rxd_ret_valid_s2 && rxd_lane_dbe != {LANES{1'b0}};
      if (rxd_ret_valid_s2 && rxd_err_any)
        tbl_err_addr <= word_address(rxd_ret_row_s2, rxd_ret_group_s2, rxd_err_lane);
      else tbl_err_addr <= {ERR_W{1'b0}};
    end
  end

  // Word address of a lane entry, low ERR_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [ERR_W-1:0] word_address;
    input [GBF_NAPPE_W-1:0] row;
    input [GROUP_W-1:0] group;
    input [LANE_W-1:0] lane_index;
    reg [FULL_W-1:0] full;
    begin
      full = row * QUAD + group * LANES + {{(FULL_W - LANE_W) {1'b0}}, lane_index};
      word_address = full[ERR_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
