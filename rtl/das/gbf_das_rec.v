// Window double-bit error records
`include "gbf_build.vh"

module gbf_das_rec (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     seq_evt_start,
    input  wire [    `GBF_N_CH-1:0] rec_hit,
    input  wire [ `GBF_NAPPE_W-1:0] rec_nappe,
    input  wire [`GBF_EVT_ID_W-1:0] rec_evt_id,
    output wire                     das_rec_valid,
    input  wire                     das_rec_ready,
    output wire [   `GBF_REC_W-1:0] das_rec_data,
    output wire [ `GBF_COUNT_W-1:0] das_merged
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"

  localparam integer GROUP_W = 32;
  localparam integer GROUP_SEL_W = 5;
  localparam integer GROUPS = (GBF_N_CH + GROUP_W - 1) / GROUP_W;
  localparam integer PARTS = 4;
  localparam integer PART_GROUPS = 8;
  localparam integer INDEX_W = GBF_REC_INDEX_W;
  localparam integer COUNT_W = 11;
  localparam integer EXTRA_W = 16;
  localparam integer SHOWN_W = GBF_REC_DETAIL_W - GBF_NAPPE_W;
  localparam [EXTRA_W-1:0] EXTRA_MAX = {EXTRA_W{1'b1}};
  localparam [EXTRA_W-1:0] SHOWN_MAX = {{(EXTRA_W - SHOWN_W) {1'b0}}, {SHOWN_W{1'b1}}};

  // Return the position of the lowest set bit of a 32-bit word
  function [GROUP_SEL_W-1:0] lowest_set;
    input [GROUP_W-1:0] word;
    reg [GROUP_W-1:0] rest;
    begin
      rest = word;
      lowest_set = {GROUP_SEL_W{1'b0}};
      if (rest[15:0] == 16'd0) begin
        lowest_set[4] = 1'b1;
        rest = rest >> 16;
      end
      if (rest[7:0] == 8'd0) begin
        lowest_set[3] = 1'b1;
        rest = rest >> 8;
      end
      if (rest[3:0] == 4'd0) begin
        lowest_set[2] = 1'b1;
        rest = rest >> 4;
      end
      if (rest[1:0] == 2'd0) begin
        lowest_set[1] = 1'b1;
        rest = rest >> 2;
      end
      if (!rest[0]) lowest_set[0] = 1'b1;
    end
  endfunction

  // Count the set bits of a 32-bit word as a tree of small adders
  function [5:0] ones;
    input [GROUP_W-1:0] word;
    reg [2:0] nibble[0:7];
    reg [4:0] half[0:1];
    integer nibble_index;
    begin
      for (nibble_index = 0; nibble_index < 8; nibble_index = nibble_index + 1) begin
        nibble[nibble_index] = ({2'd0, word[4*nibble_index]} + {2'd0, word[4*nibble_index+1]}) +
            ({2'd0, word[4*nibble_index+2]} + {2'd0, word[4*nibble_index+3]});
      end
      half[0] = ({2'd0, nibble[0]} + {2'd0, nibble[1]}) + ({2'd0, nibble[2]} + {2'd0, nibble[3]});
      half[1] = ({2'd0, nibble[4]} + {2'd0, nibble[5]}) + ({2'd0, nibble[6]} + {2'd0, nibble[7]});
      ones = {1'b0, half[0]} + {1'b0, half[1]};
    end
  endfunction

  integer                    group;
  integer                    part;

  // Register the hits of the focal point
  reg     [    GBF_N_CH-1:0] das_hit_s1;
  reg     [ GBF_NAPPE_W-1:0] das_nappe_s1;
  reg     [GBF_EVT_ID_W-1:0] das_evt_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_hit_s1 <= {GBF_N_CH{1'b0}};
    end else begin
      das_hit_s1 <= rec_hit;
    end
  end

  always @(posedge clk) begin
    das_nappe_s1 <= rec_nappe;
    das_evt_s1   <= rec_evt_id;
  end

  // Keep the banks whose first error of the event is taken
  reg  [GBF_N_CH-1:0] das_seen;
  wire [GBF_N_CH-1:0] das_first = das_hit_s1 & ~das_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_seen <= {GBF_N_CH{1'b0}};
    end else if (seq_evt_start) begin
      das_seen <= {GBF_N_CH{1'b0}};
    end else begin
      das_seen <= das_seen | das_first;
    end
  end

  // Register the first errors of the focal point
  reg [    GBF_N_CH-1:0] das_first_a;
  reg                    das_any_a;
  reg [ GBF_NAPPE_W-1:0] das_nappe_a;
  reg [GBF_EVT_ID_W-1:0] das_evt_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_first_a <= {GBF_N_CH{1'b0}};
      das_any_a   <= 1'b0;
    end else begin
      das_first_a <= das_first;
      das_any_a   <= |das_first;
    end
  end

  always @(posedge clk) begin
    das_nappe_a <= das_nappe_s1;
    das_evt_a   <= das_evt_s1;
  end

  // Pick the lowest group and count each group
  reg [GROUP_W-1:0] das_group_any_a;
  reg [GROUP_W-1:0] das_group_bits_a;
  wire [GROUP_SEL_W-1:0] das_group_sel_a;
  reg [GROUPS*6-1:0] das_group_ones_b;
  reg [GROUP_SEL_W-1:0] das_group_sel_b;
  reg [GROUP_W-1:0] das_group_bits_b;
  reg das_any_b;
  reg [GBF_NAPPE_W-1:0] das_nappe_b;
  reg [GBF_EVT_ID_W-1:0] das_evt_b;

  always @(*) begin
    das_group_any_a = {GROUP_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      das_group_any_a[group] = |das_first_a[group*GROUP_W+:GROUP_W];
    end
  end

  assign das_group_sel_a = lowest_set(das_group_any_a);

  always @(*) begin
    das_group_bits_a = {GROUP_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (das_group_sel_a == group[GROUP_SEL_W-1:0]) begin
        das_group_bits_a = das_first_a[group*GROUP_W+:GROUP_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_any_b <= 1'b0;
      das_group_ones_b <= {(GROUPS * 6) {1'b0}};
    end else begin
      das_any_b <= das_any_a;
      for (group = 0; group < GROUPS; group = group + 1) begin
        das_group_ones_b[group*6+:6] <= ones(das_first_a[group*GROUP_W+:GROUP_W]);
      end
    end
  end

  always @(posedge clk) begin
    das_group_sel_b  <= das_group_sel_a;
    das_group_bits_b <= das_group_bits_a;
    das_nappe_b      <= das_nappe_a;
    das_evt_b        <= das_evt_a;
  end

  // Find the lowest bank and add the counts in parts of eight groups
  reg [COUNT_W-1:0] das_group_wide[0:GROUP_W-1];
  reg [COUNT_W-1:0] das_part_next[0:PARTS-1];
  reg [COUNT_W*PARTS-1:0] das_part_c;
  reg [INDEX_W-1:0] das_index_c;
  reg das_any_c;
  reg [GBF_NAPPE_W-1:0] das_nappe_c;
  reg [GBF_EVT_ID_W-1:0] das_evt_c;

  always @(*) begin
    for (group = 0; group < GROUP_W; group = group + 1) begin
      das_group_wide[group] = {COUNT_W{1'b0}};
    end
    for (group = 0; group < GROUPS; group = group + 1) begin
      das_group_wide[group] = {{(COUNT_W - 6) {1'b0}}, das_group_ones_b[group*6+:6]};
    end
    for (part = 0; part < PARTS; part = part + 1) begin
      das_part_next[part] =
          ((das_group_wide[PART_GROUPS*part] + das_group_wide[PART_GROUPS*part+1]) +
           (das_group_wide[PART_GROUPS*part+2] + das_group_wide[PART_GROUPS*part+3])) +
          ((das_group_wide[PART_GROUPS*part+4] + das_group_wide[PART_GROUPS*part+5]) +
           (das_group_wide[PART_GROUPS*part+6] + das_group_wide[PART_GROUPS*part+7]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_any_c  <= 1'b0;
      das_part_c <= {(COUNT_W * PARTS) {1'b0}};
    end else begin
      das_any_c <= das_any_b;
      for (part = 0; part < PARTS; part = part + 1) begin
        das_part_c[part*COUNT_W+:COUNT_W] <= das_part_next[part];
      end
    end
  end

  always @(posedge clk) begin
    das_index_c <= {
      {(INDEX_W - 2 * GROUP_SEL_W) {1'b0}}, das_group_sel_b, lowest_set(das_group_bits_b)
    };
    das_nappe_c <= das_nappe_b;
    das_evt_c <= das_evt_b;
  end

  // Total the parts
  reg [COUNT_W-1:0] das_count_d;
  reg [INDEX_W-1:0] das_index_d;
  reg das_any_d;
  reg [GBF_NAPPE_W-1:0] das_nappe_d;
  reg [GBF_EVT_ID_W-1:0] das_evt_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_any_d   <= 1'b0;
      das_count_d <= {COUNT_W{1'b0}};
    end else begin
      das_any_d <= das_any_c;
      das_count_d <= das_part_c[0*COUNT_W+:COUNT_W] + das_part_c[1*COUNT_W+:COUNT_W] +
          das_part_c[2*COUNT_W+:COUNT_W] + das_part_c[3*COUNT_W+:COUNT_W];
    end
  end

  always @(posedge clk) begin
    das_index_d <= das_index_c;
    das_nappe_d <= das_nappe_c;
    das_evt_d   <= das_evt_c;
  end

  // Merge the banks that come while a record waits into the next record.
  // The record keeps the lowest bank of its first focal point and counts
  // the others, so one record at most waits behind the offered one.
  reg das_out_valid;
  reg [GBF_REC_W-1:0] das_out_data;
  reg das_acc_valid;
  reg [INDEX_W-1:0] das_acc_index;
  reg [GBF_NAPPE_W-1:0] das_acc_nappe;
  reg [GBF_EVT_ID_W-1:0] das_acc_evt;
  reg [EXTRA_W-1:0] das_acc_extra;
  wire das_out_free = !das_out_valid || das_rec_ready;
  wire [EXTRA_W-1:0] das_new_extra = {
    {(EXTRA_W - COUNT_W) {1'b0}}, das_count_d - {{(COUNT_W - 1) {1'b0}}, 1'b1}
  };
  wire [EXTRA_W-1:0] das_count_wide = {{(EXTRA_W - COUNT_W) {1'b0}}, das_count_d};
  wire das_merge = das_any_d && !das_out_free && das_acc_valid && das_acc_evt == das_evt_d;
  wire das_drop = das_any_d && !das_out_free && das_acc_valid && das_acc_evt != das_evt_d;
  wire das_fresh_to_acc = das_any_d && (das_out_free ? das_acc_valid : !das_acc_valid);
  wire das_fresh_to_out = das_any_d && das_out_free && !das_acc_valid;
  wire [EXTRA_W-1:0] das_acc_extra_sum = das_acc_extra + das_count_wide;
  wire [  EXTRA_W-1:0] das_acc_extra_next = das_acc_extra_sum < das_acc_extra ? EXTRA_MAX : das_acc_extra_sum;
  wire [SHOWN_W-1:0] das_acc_shown = das_acc_extra > SHOWN_MAX ? SHOWN_MAX[SHOWN_W-1:0] : das_acc_extra[SHOWN_W-1:0];
  wire [SHOWN_W-1:0] das_new_shown = das_new_extra > SHOWN_MAX ? SHOWN_MAX[SHOWN_W-1:0] : das_new_extra[SHOWN_W-1:0];
  wire [EXTRA_W-1:0] das_merged_step = (das_any_d && !das_merge && !das_drop) ? das_new_extra :
      (das_any_d ? das_count_wide : {EXTRA_W{1'b0}});

  // Return a record from its fields
  function [GBF_REC_W-1:0] record;
    input [INDEX_W-1:0] index;
    input [GBF_EVT_ID_W-1:0] evt;
    input [SHOWN_W-1:0] shown;
    input [GBF_NAPPE_W-1:0] nappe;
    begin
      record = {GBF_FT_WIN_DBE, index, evt, shown, nappe};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_out_valid <= 1'b0;
      das_acc_valid <= 1'b0;
    end else begin
      if (das_out_free) das_out_valid <= das_acc_valid || das_any_d;
      if (das_out_free) das_acc_valid <= das_acc_valid && das_any_d;
      else if (das_any_d) das_acc_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (das_out_free && das_acc_valid) begin
      das_out_data <= record(das_acc_index, das_acc_evt, das_acc_shown, das_acc_nappe);
    end else if (das_fresh_to_out) begin
      das_out_data <= record(das_index_d, das_evt_d, das_new_shown, das_nappe_d);
    end
    if (das_fresh_to_acc) begin
      das_acc_index <= das_index_d;
      das_acc_nappe <= das_nappe_d;
      das_acc_evt   <= das_evt_d;
      das_acc_extra <= das_new_extra;
    end else if (das_merge) begin
      das_acc_extra <= das_acc_extra_next;
    end
  end

  // Count banks without a record of their own
  gbf_sat_count #(
      .WIDTH (`GBF_COUNT_W),
      .STEP_W(EXTRA_W)
  ) u_merged (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (das_merged_step),
      .count(das_merged)
  );

  assign das_rec_valid = das_out_valid;
  assign das_rec_data  = das_out_data;

endmodule
