// Window double-bit error records
`include "gbf_build.vh"

module gbf_das_rec (
    input                  clk,
    input                  rst_n,
    input                  seq_evt_start,
    input  [`GBF_N_CH-1:0] rec_hit,
    input  [          8:0] rec_nappe,
    input  [          7:0] rec_evt_id,
    output                 das_rec_valid,
    input                  das_rec_ready,
    output [         43:0] das_rec_data
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"

  localparam integer GROUP_W = 32;
  localparam integer GROUP_SEL_W = 5;
  localparam integer GROUPS = (GBF_N_CH + GROUP_W - 1) / GROUP_W;
  localparam integer INDEX_W = 12;
  localparam integer DETAIL_W = 16;

  reg     [   GBF_N_CH-1:0] das_hit_s1;
  reg     [            8:0] das_hit_nappe_s1;
  reg     [            7:0] das_hit_evt_s1;
  reg     [   GBF_N_CH-1:0] das_seen;
  reg     [   GBF_N_CH-1:0] das_pending;
  reg     [            8:0] das_pending_nappe;
  reg     [            7:0] das_pending_evt;
  reg                       das_out_valid;
  reg     [  GBF_REC_W-1:0] das_out_data;

  wire    [   GBF_N_CH-1:0] das_first = das_hit_s1 & ~das_seen;
  wire                      das_pending_any = |das_pending;
  wire                      das_batch_load = (|das_first) && !das_pending_any;
  wire                      das_pick = das_pending_any && (!das_out_valid || das_rec_ready);
  reg     [    GROUP_W-1:0] das_group_any;
  reg     [    GROUP_W-1:0] das_group_bits;
  wire    [GROUP_SEL_W-1:0] das_group_sel;
  wire    [GROUP_SEL_W-1:0] das_bit_sel;
  wire    [    INDEX_W-1:0] das_pick_index;
  reg     [   GBF_N_CH-1:0] das_pick_mask;

  integer                   group;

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

  // Register the hits of the focal point
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_hit_s1 <= {GBF_N_CH{1'b0}};
    end else begin
      das_hit_s1 <= rec_hit;
    end
  end

  always @(posedge clk) begin
    das_hit_nappe_s1 <= rec_nappe;
    das_hit_evt_s1   <= rec_evt_id;
  end

  // Mark the banks whose first error is taken in this event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_seen <= {GBF_N_CH{1'b0}};
    end else if (seq_evt_start) begin
      das_seen <= das_batch_load ? das_first : {GBF_N_CH{1'b0}};
    end else if (das_batch_load) begin
      das_seen <= das_seen | das_first;
    end
  end

  // Find the lowest pending bank, group first
  always @(*) begin
    das_group_any = {GROUP_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      das_group_any[group] = |das_pending[group*GROUP_W+:GROUP_W];
    end
  end

  assign das_group_sel = lowest_set(das_group_any);

  always @(*) begin
    das_group_bits = {GROUP_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (das_group_sel == group[GROUP_SEL_W-1:0]) begin
        das_group_bits = das_pending[group*GROUP_W+:GROUP_W];
      end
    end
  end

  assign das_bit_sel = lowest_set(das_group_bits);
  assign das_pick_index = {{(INDEX_W - 2 * GROUP_SEL_W) {1'b0}}, das_group_sel, das_bit_sel};

  always @(*) begin
    das_pick_mask = {GBF_N_CH{1'b0}};
    das_pick_mask[das_pick_index[GBF_CH_W-1:0]] = das_pick;
  end

  // Hold one batch of first errors while it drains
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_pending <= {GBF_N_CH{1'b0}};
    end else if (das_batch_load) begin
      das_pending <= das_first;
    end else begin
      das_pending <= das_pending & ~das_pick_mask;
    end
  end

  always @(posedge clk) begin
    if (das_batch_load) begin
      das_pending_nappe <= das_hit_nappe_s1;
      das_pending_evt   <= das_hit_evt_s1;
    end
  end

  // Offer one record at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      das_out_valid <= 1'b0;
    end else if (das_pick) begin
      das_out_valid <= 1'b1;
    end else if (das_rec_ready) begin
      das_out_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (das_pick) begin
      das_out_data <= {
        GBF_FT_WIN_DBE,
        das_pick_index,
        das_pending_evt,
        {{(DETAIL_W - GBF_NAPPE_W) {1'b0}}, das_pending_nappe}
      };
    end
  end

  assign das_rec_valid = das_out_valid;
  assign das_rec_data  = das_out_data;

endmodule
