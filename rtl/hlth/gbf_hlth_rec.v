// Channel health records
`include "gbf_build.vh"

module gbf_hlth_rec (
    input  wire                                              clk,
    input  wire                                              rst_n,
    input  wire [                  `GBF_HLTH_PAIR_LANES-1:0] rec_fail,
    input  wire [`GBF_HLTH_PAIR_LANES*`GBF_HLTH_REASONS-1:0] rec_reason,
    input  wire [                      `GBF_REC_INDEX_W-1:0] rec_base_low,
    input  wire [                      `GBF_REC_INDEX_W-1:0] rec_base_high,
    input  wire [                         `GBF_EVT_ID_W-1:0] rec_evt_id,
    output reg                                               hlth_rec_valid,
    input  wire                                              hlth_rec_ready,
    output reg  [                            `GBF_REC_W-1:0] hlth_rec_data,
    output reg  [                      `GBF_HLTH_LOST_W-1:0] rec_lost
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"
  `include "gbf_regs.vh"

  localparam integer BITS = `GBF_HLTH_PAIR_LANES;
  localparam integer LANE_W = `GBF_LANE_W;
  localparam integer RW = GBF_HLTH_REASONS;
  localparam integer DEPTH_W = 2;
  localparam integer DEPTH = 1 << DEPTH_W;
  localparam integer LEVEL_W = DEPTH_W + 1;
  localparam [LEVEL_W-1:0] OWED_MAX = DEPTH[LEVEL_W-1:0];
  localparam integer LOST_W = `GBF_HLTH_LOST_W;
  localparam [LOST_W-1:0] LOST_ONE = 1;

  integer bit_index;

  // Accept failures in channel order while fewer than four records are owed
  reg [LEVEL_W-1:0] owed;
  reg [BITS-1:0] accept;
  reg [`GBF_HLTH_LOST_W-1:0] seen;
  reg [`GBF_HLTH_LOST_W-1:0] taken;
  wire [LEVEL_W-1:0] room = OWED_MAX - owed;

  always @(*) begin
    accept = {BITS{1'b0}};
    seen   = {LOST_W{1'b0}};
    taken  = {LOST_W{1'b0}};
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
      if (rec_fail[bit_index]) begin
        if (seen < {{(LOST_W - LEVEL_W) {1'b0}}, room}) begin
          accept[bit_index] = 1'b1;
          taken = taken + LOST_ONE;
        end
        seen = seen + LOST_ONE;
      end
    end
  end

  // Entries of accepted failures, one per checked word pair
  reg [BITS-1:0] entry_bits[0:DEPTH-1];
  reg [BITS*RW-1:0] entry_reason[0:DEPTH-1];
  reg [GBF_REC_INDEX_W-1:0] entry_base_low[0:DEPTH-1];
  reg [GBF_REC_INDEX_W-1:0] entry_base_high[0:DEPTH-1];
  reg [GBF_EVT_ID_W-1:0] entry_evt[0:DEPTH-1];
  reg [DEPTH_W-1:0] wr_ptr;
  reg [DEPTH_W-1:0] rd_ptr;
  reg [LEVEL_W-1:0] count;
  wire push = accept != {BITS{1'b0}};

  // Pick the lowest failure of the head entry
  wire [BITS-1:0] head_bits = entry_bits[rd_ptr];
  wire [BITS-1:0] head_pick = head_bits & (~head_bits + 1'b1);
  wire [BITS-1:0] head_rest = head_bits & ~head_pick;
  reg [LANE_W:0] head_lane;
  wire head_ready = count != {LEVEL_W{1'b0}};
  wire load = head_ready && (!hlth_rec_valid || hlth_rec_ready);
  wire pop = load && head_rest == {BITS{1'b0}};
  wire sent = hlth_rec_valid && hlth_rec_ready;

  always @(*) begin
    head_lane = {(LANE_W + 1) {1'b0}};
    for (bit_index = BITS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (head_pick[bit_index]) head_lane = bit_index[LANE_W:0];
    end
  end

  wire [GBF_REC_INDEX_W-1:0] head_channel = head_lane[LANE_W] ?
      entry_base_high[rd_ptr] + {{(GBF_REC_INDEX_W - LANE_W) {1'b0}}, head_lane[LANE_W-1:0]} :
      entry_base_low[rd_ptr] + {{(GBF_REC_INDEX_W - LANE_W) {1'b0}}, head_lane[LANE_W-1:0]};
  wire [RW-1:0] head_reason = entry_reason[rd_ptr][RW*head_lane+:RW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {DEPTH_W{1'b0}};
      rd_ptr <= {DEPTH_W{1'b0}};
      count <= {LEVEL_W{1'b0}};
      owed <= {LEVEL_W{1'b0}};
      rec_lost <= {LOST_W{1'b0}};
      hlth_rec_valid <= 1'b0;
      hlth_rec_data <= {GBF_REC_W{1'b0}};
    end else begin
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      count <= count + {{(LEVEL_W - 1) {1'b0}}, push} - {{(LEVEL_W - 1) {1'b0}}, pop};
      owed <= owed + taken[LEVEL_W-1:0] - {{(LEVEL_W - 1) {1'b0}}, sent};
      rec_lost <= seen - taken;
      if (load) begin
        hlth_rec_valid <= 1'b1;
        hlth_rec_data <= {
          GBF_FT_HLTH,
          head_channel,
          entry_evt[rd_ptr],
          {(GBF_REC_DETAIL_W - RW) {1'b0}},
          head_reason
        };
      end else if (sent) begin
        hlth_rec_valid <= 1'b0;
      end
    end
  end

  // Clear each failure as its record leaves
  always @(posedge clk) begin
    if (load && !pop) entry_bits[rd_ptr] <= head_rest;
    if (push) begin
      entry_bits[wr_ptr] <= accept;
      entry_reason[wr_ptr] <= rec_reason;
      entry_base_low[wr_ptr] <= rec_base_low;
      entry_base_high[wr_ptr] <= rec_base_high;
      entry_evt[wr_ptr] <= rec_evt_id;
    end
  end

endmodule
