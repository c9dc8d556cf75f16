// Compounding record and output merge
`include "gbf_build.vh"

module gbf_cmp_mrg (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [          `GBF_OP_W-1:0] cfg_op,
    input  wire [        `GBF_PASS_W-1:0] cfg_passes,
    input  wire                           seq_evt_abort,
    input  wire [      `GBF_EVT_ID_W-1:0] seq_evt_id,
    input  wire [    `GBF_MAX_EVENTS-1:0] cmp_in_aborted,
    input  wire                           mrg_gone_valid,
    input  wire [      `GBF_EVT_ID_W-1:0] mrg_gone_id,
    input  wire                           mrg_drop_all,
    input  wire                           mrg_take,
    input  wire [    `GBF_CMP_KIND_W-1:0] mrg_take_kind,
    input  wire [   `GBF_CMP_ENTRY_W-1:0] mrg_take_entry,
    input  wire [   `GBF_CMP_ENTRY_W-1:0] mrg_take_out,
    input  wire [    `GBF_CMP_BYTE_W-1:0] mrg_take_byte,
    input  wire [         `GBF_VOX_W-1:0] mrg_take_data,
    input  wire [      `GBF_EVT_ID_W-1:0] mrg_take_id,
    input  wire                           mrg_take_tag,
    input  wire                           mrg_take_last,
    input  wire [       `GBF_GROUP_W-1:0] mrg_take_group,
    input  wire [       `GBF_NAPPE_W-1:0] mrg_take_nappe,
    input  wire [        `GBF_LINE_W-1:0] mrg_take_line,
    input  wire [    `GBF_AXI_DATA_W-1:0] mrg_rd_data,
    output wire                           mrg_take_read,
    output wire                           mrg_wr_busy,
    output wire                           mrg_wr_en,
    output wire [`GBF_CMP_MRG_ADDR_W-1:0] mrg_wr_addr,
    output wire [    `GBF_AXI_DATA_W-1:0] mrg_wr_data,
    output wire                           mrg_mask_en,
    output wire [   `GBF_CMP_ENTRY_W-1:0] mrg_mask_entry,
    output wire [    `GBF_CMP_BEAT_W-1:0] mrg_mask_beat,
    output wire                           mrg_rec_done,
    output wire                           mrg_final_done,
    output wire [   `GBF_CMP_ENTRY_W-1:0] mrg_rec_entry,
    output wire                           mrg_out_done,
    output wire [   `GBF_CMP_ENTRY_W-1:0] mrg_out_entry,
    output wire                           mrg_busy,
    output wire                           mrg_fin_valid,
    output wire [       `GBF_GROUP_W-1:0] mrg_fin_group,
    output wire [       `GBF_NAPPE_W-1:0] mrg_fin_nappe,
    output wire [        `GBF_LINE_W-1:0] mrg_fin_line,
    output wire [         `GBF_VOX_W-1:0] mrg_fin_voxel
);

  localparam integer IDX_W = 4;
  localparam integer BEAT_W = 128;
  localparam integer REC_W = 32;

  // Pass kinds of a voxel
  localparam [1:0] KIND_FIRST = 2'd0;
  localparam [1:0] KIND_FINAL = 2'd2;

  // Operators
  localparam [1:0] OP_AVERAGE = 2'd0;
  localparam [1:0] OP_MIN = 2'd2;

  // Reciprocals of 2k for the average excluding the brightest, Q1.16
  function [16:0] reciprocal;
    input [`GBF_PASS_W-1:0] k;
    begin
      case (k)
        5'd1: reciprocal = 17'd65536;
        5'd2: reciprocal = 17'd32768;
        5'd3: reciprocal = 17'd21845;
        5'd4: reciprocal = 17'd16384;
        5'd5: reciprocal = 17'd13107;
        5'd6: reciprocal = 17'd10923;
        5'd7: reciprocal = 17'd9362;
        5'd8: reciprocal = 17'd8192;
        5'd9: reciprocal = 17'd7282;
        5'd10: reciprocal = 17'd6554;
        5'd11: reciprocal = 17'd5958;
        5'd12: reciprocal = 17'd5461;
        5'd13: reciprocal = 17'd5041;
        5'd14: reciprocal = 17'd4681;
        5'd15: reciprocal = 17'd4369;
        5'd16: reciprocal = 17'd4096;
        5'd17: reciprocal = 17'd3855;
        5'd18: reciprocal = 17'd3641;
        5'd19: reciprocal = 17'd3449;
        5'd20: reciprocal = 17'd3277;
        5'd21: reciprocal = 17'd3121;
        5'd22: reciprocal = 17'd2979;
        5'd23: reciprocal = 17'd2849;
        5'd24: reciprocal = 17'd2731;
        default: reciprocal = 17'd0;
      endcase
    end
  endfunction

  // Fold operator: the brightest for the average and the maximum, else the darkest
  function [`GBF_VOX_W-1:0] fold;
    input [`GBF_OP_W-1:0] op;
    input [`GBF_VOX_W-1:0] a;
    input [`GBF_VOX_W-1:0] b;
    begin
      if (op == OP_MIN) fold = (a < b) ? a : b;
      else fold = (a > b) ? a : b;
    end
  endfunction

  // Volume constants
  reg  [      16:0] mrg_rc;
  reg  [       7:0] mrg_identity;

  // Record stage, one clock after the buffer read
  reg               mrg_s2_valid;
  reg  [       1:0] mrg_s2_kind;
  reg  [ IDX_W-1:0] mrg_s2_entry;
  reg  [       7:0] mrg_s2_byte;
  reg  [       7:0] mrg_s2_data;
  reg  [       7:0] mrg_s2_id;
  reg               mrg_s2_tag;
  reg               mrg_s2_last_voxel;
  reg  [ IDX_W-1:0] mrg_s2_out;
  reg  [      23:0] mrg_s2_place;
  wire              mrg_s2_kill;
  wire [       3:0] mrg_s2_beat;
  wire [       1:0] mrg_s2_lane;
  wire              mrg_s2_ends_rec;
  wire              mrg_s2_ends_out;
  wire [BEAT_W-1:0] mrg_s2_word;
  wire [BEAT_W-1:0] mrg_s2_base;
  wire [ REC_W-1:0] mrg_s2_rec;
  wire [      12:0] mrg_s2_sum;
  wire [       7:0] mrg_s2_ext;
  wire [       7:0] mrg_s2_last;
  wire              mrg_s2_old_tag;
  wire [       7:0] mrg_s2_fold;
  reg  [ REC_W-1:0] mrg_s2_new;
  reg  [BEAT_W-1:0] mrg_s2_merged;
  wire              mrg_s2_writes;
  wire              mrg_s2_ends_beat;
  reg               mrg_s2_held;

  // Beat held between its voxels, so that the buffer is read and written once per beat
  reg               mrg_hb_valid;
  reg  [       7:0] mrg_hb_addr;
  reg  [       7:0] mrg_hb_id;
  reg  [BEAT_W-1:0] mrg_hb_word;
  wire              mrg_hb_kill;
  wire              mrg_take_held;

  // Output stages
  reg               mrg_s3_valid;
  reg  [       7:0] mrg_s3_id;
  reg  [      12:0] mrg_s3_sum;
  reg  [       7:0] mrg_s3_ext;
  reg  [       7:0] mrg_s3_byte;
  reg               mrg_s3_ends;
  reg  [ IDX_W-1:0] mrg_s3_out;
  reg  [      23:0] mrg_s3_place;
  wire              mrg_s3_kill;
  wire [      12:0] mrg_s3_diff;
  reg               mrg_s4_valid;
  reg  [       7:0] mrg_s4_id;
  reg  [      29:0] mrg_s4_product;
  reg  [       7:0] mrg_s4_ext;
  reg  [       7:0] mrg_s4_byte;
  reg               mrg_s4_ends;
  reg  [ IDX_W-1:0] mrg_s4_out;
  reg  [      23:0] mrg_s4_place;
  wire              mrg_s4_kill;
  // The rounded product keeps 14 bits, of which only the range test uses the top
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      29:0] mrg_s4_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       7:0] mrg_s4_value;
  wire              mrg_s4_write;
  reg  [BEAT_W-1:0] mrg_ob_data;
  reg               mrg_ob_dirty;
  reg  [BEAT_W-1:0] mrg_ob_merged;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_rc <= 17'd0;
      mrg_identity <= 8'd0;
    end else begin
      mrg_rc <= reciprocal(cfg_passes - 5'd1);
      mrg_identity <= (cfg_op == OP_MIN) ? 8'hff : 8'h00;
    end
  end

  // Register the taken voxel while its beat is read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_s2_valid <= 1'b0;
      mrg_s2_kind <= KIND_FIRST;
      mrg_s2_entry <= {IDX_W{1'b0}};
      mrg_s2_byte <= 8'd0;
      mrg_s2_data <= 8'd0;
      mrg_s2_id <= 8'd0;
      mrg_s2_tag <= 1'b0;
      mrg_s2_last_voxel <= 1'b0;
      mrg_s2_out <= {IDX_W{1'b0}};
      mrg_s2_place <= 24'd0;
      mrg_s2_held <= 1'b0;
    end else begin
      mrg_s2_valid <= mrg_take;
      mrg_s2_held  <= mrg_take_held;
      if (mrg_take) begin
        mrg_s2_kind <= mrg_take_kind;
        mrg_s2_entry <= mrg_take_entry;
        mrg_s2_byte <= mrg_take_byte;
        mrg_s2_data <= mrg_take_data;
        mrg_s2_id <= mrg_take_id;
        mrg_s2_tag <= mrg_take_tag;
        mrg_s2_last_voxel <= mrg_take_last;
        mrg_s2_out <= mrg_take_out;
        mrg_s2_place <= {mrg_take_group, mrg_take_nappe, mrg_take_line};
      end
    end
  end

  // Record fold, on the held beat or on the word read for the first voxel of a beat
  assign mrg_s2_kill = mrg_drop_all || cmp_in_aborted[mrg_s2_id] ||
      (seq_evt_abort && seq_evt_id == mrg_s2_id) || (mrg_gone_valid && mrg_gone_id == mrg_s2_id);
  assign mrg_s2_beat = mrg_s2_byte[5:2];
  assign mrg_s2_lane = mrg_s2_byte[1:0];
  assign mrg_s2_ends_rec = mrg_s2_last_voxel || (&mrg_s2_byte[5:0]);
  assign mrg_s2_ends_out = mrg_s2_last_voxel || (&mrg_s2_byte);
  assign mrg_s2_ends_beat = mrg_s2_last_voxel || (&mrg_s2_lane);
  assign mrg_s2_word = mrg_s2_held ? mrg_hb_word : mrg_rd_data;
  assign mrg_s2_base = (mrg_s2_kind == KIND_FIRST && !mrg_s2_held) ? {BEAT_W{1'b0}} : mrg_s2_word;
  assign mrg_s2_rec = mrg_s2_word[mrg_s2_lane*REC_W+:REC_W];
  assign mrg_s2_sum = mrg_s2_rec[29:17];
  assign mrg_s2_ext = mrg_s2_rec[16:9];
  assign mrg_s2_last = mrg_s2_rec[8:1];
  assign mrg_s2_old_tag = mrg_s2_rec[0];
  assign mrg_s2_fold = fold(cfg_op, mrg_s2_ext, mrg_s2_last);
  assign mrg_s2_writes = mrg_s2_valid && (mrg_s2_kind != KIND_FINAL) && mrg_s2_ends_beat;

  // A voxel after the first of its beat finds the beat held, or in the record stage now
  assign mrg_hb_kill = mrg_drop_all || cmp_in_aborted[mrg_hb_id] ||
      (seq_evt_abort && seq_evt_id == mrg_hb_id) || (mrg_gone_valid && mrg_gone_id == mrg_hb_id);
  assign mrg_take_held = (mrg_take_byte[1:0] != 2'd0) &&
      (mrg_s2_valid ? (!mrg_s2_kill && !mrg_s2_ends_beat &&
                       {mrg_s2_entry, mrg_s2_beat} == {mrg_take_entry, mrg_take_byte[5:2]}) :
       (mrg_hb_valid && !mrg_hb_kill && mrg_hb_addr == {mrg_take_entry, mrg_take_byte[5:2]}));
  assign mrg_take_read = mrg_take && !mrg_take_held && (mrg_take_kind != KIND_FIRST);

  always @(*) begin
    if (mrg_s2_kind == KIND_FIRST) begin
      mrg_s2_new = {2'b00, 13'd0, mrg_identity, mrg_s2_data, 1'b0};
    end else if (mrg_s2_old_tag == mrg_s2_tag) begin
      mrg_s2_new = {mrg_s2_rec[31:9], mrg_s2_data, mrg_s2_tag};
    end else begin
      mrg_s2_new = {2'b00, mrg_s2_sum + {5'd0, mrg_s2_last}, mrg_s2_fold, mrg_s2_data, mrg_s2_tag};
    end
    mrg_s2_merged = mrg_s2_base;
    mrg_s2_merged[mrg_s2_lane*REC_W+:REC_W] = mrg_s2_new;
  end

  assign mrg_s3_kill = mrg_drop_all || cmp_in_aborted[mrg_s3_id] ||
      (seq_evt_abort && seq_evt_id == mrg_s3_id) || (mrg_gone_valid && mrg_gone_id == mrg_s3_id);
  assign mrg_s3_diff = mrg_s3_sum - {5'd0, mrg_s3_ext};
  assign mrg_s4_kill = mrg_drop_all || cmp_in_aborted[mrg_s4_id] ||
      (seq_evt_abort && seq_evt_id == mrg_s4_id) || (mrg_gone_valid && mrg_gone_id == mrg_s4_id);

  // Output byte: sum and extreme, then the scaled difference, then rounding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_hb_valid <= 1'b0;
      mrg_hb_addr <= 8'd0;
      mrg_hb_id <= 8'd0;
      mrg_hb_word <= {BEAT_W{1'b0}};
      mrg_s3_valid <= 1'b0;
      mrg_s3_id <= 8'd0;
      mrg_s3_sum <= 13'd0;
      mrg_s3_ext <= 8'd0;
      mrg_s3_byte <= 8'd0;
      mrg_s3_ends <= 1'b0;
      mrg_s3_out <= {IDX_W{1'b0}};
      mrg_s3_place <= 24'd0;
      mrg_s4_valid <= 1'b0;
      mrg_s4_id <= 8'd0;
      mrg_s4_product <= 30'd0;
      mrg_s4_ext <= 8'd0;
      mrg_s4_byte <= 8'd0;
      mrg_s4_ends <= 1'b0;
      mrg_s4_out <= {IDX_W{1'b0}};
      mrg_s4_place <= 24'd0;
    end else begin
      // Hold an unfinished beat, and forget it at its end or when its event is dropped
      if (mrg_s2_valid) begin
        mrg_hb_valid <= !mrg_s2_kill && !mrg_s2_ends_beat;
        mrg_hb_addr <= {mrg_s2_entry, mrg_s2_beat};
        mrg_hb_id <= mrg_s2_id;
        mrg_hb_word <= (mrg_s2_kind == KIND_FINAL) ? mrg_s2_word : mrg_s2_merged;
      end else if (mrg_hb_kill) begin
        mrg_hb_valid <= 1'b0;
      end

      mrg_s3_valid <= mrg_s2_valid && (mrg_s2_kind == KIND_FINAL) && !mrg_s2_kill;
      mrg_s3_id <= mrg_s2_id;
      mrg_s3_sum <= mrg_s2_sum + {5'd0, mrg_s2_last} + {5'd0, mrg_s2_data};
      mrg_s3_ext <= fold(cfg_op, mrg_s2_fold, mrg_s2_data);
      mrg_s3_byte <= mrg_s2_byte;
      mrg_s3_ends <= mrg_s2_ends_out;
      mrg_s3_out <= mrg_s2_out;
      mrg_s3_place <= mrg_s2_place;

      mrg_s4_valid <= mrg_s3_valid && !mrg_s3_kill;
      mrg_s4_id <= mrg_s3_id;
      mrg_s4_product <= mrg_s3_diff * mrg_rc;
      mrg_s4_ext <= mrg_s3_ext;
      mrg_s4_byte <= mrg_s3_byte;
      mrg_s4_ends <= mrg_s3_ends;
      mrg_s4_out <= mrg_s3_out;
      mrg_s4_place <= mrg_s3_place;
    end
  end

  assign mrg_s4_rounded = (mrg_s4_product + 30'h8000) >> 16;
  assign mrg_s4_value = (cfg_op != OP_AVERAGE) ? mrg_s4_ext :
      ((mrg_s4_rounded[13:8] != 6'd0) ? 8'hff : mrg_s4_rounded[7:0]);
  assign mrg_s4_write = mrg_s4_valid && (mrg_s4_ends || (&mrg_s4_byte[3:0]));

  // Assemble output beats, starting each from zero so that pad bytes stay zero
  always @(*) begin
    mrg_ob_merged = mrg_ob_dirty ? mrg_ob_data : {BEAT_W{1'b0}};
    mrg_ob_merged[mrg_s4_byte[3:0]*8+:8] = mrg_s4_value;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_ob_data  <= {BEAT_W{1'b0}};
      mrg_ob_dirty <= 1'b0;
    end else begin
      if (mrg_s4_valid && mrg_s4_kill) begin
        mrg_ob_dirty <= 1'b0;
      end else if (mrg_s4_valid) begin
        mrg_ob_data  <= mrg_ob_merged;
        mrg_ob_dirty <= !mrg_s4_write;
      end
    end
  end

  // Buffer writes and chunk completions
  assign mrg_wr_busy = mrg_s2_writes || mrg_s4_write;
  assign mrg_wr_en = mrg_s2_writes ? !mrg_s2_kill : (mrg_s4_write && !mrg_s4_kill);
  assign mrg_wr_addr = mrg_s2_writes ? {mrg_s2_entry, mrg_s2_beat} : {mrg_s4_out, mrg_s4_byte[7:4]};
  assign mrg_wr_data = mrg_s2_writes ? mrg_s2_merged : mrg_ob_merged;
  assign mrg_mask_en = (mrg_s2_writes && mrg_s2_kind == KIND_FIRST && !mrg_s2_kill) ||
      (mrg_s4_write && !mrg_s4_kill);
  assign mrg_mask_entry = mrg_s2_writes ? mrg_s2_entry : mrg_s4_out;
  assign mrg_mask_beat = mrg_s2_writes ? mrg_s2_beat : mrg_s4_byte[7:4];
  assign mrg_rec_done = mrg_s2_writes && mrg_s2_ends_rec && !mrg_s2_kill;
  assign mrg_final_done = mrg_s2_valid && (mrg_s2_kind == KIND_FINAL) && mrg_s2_ends_rec &&
      !mrg_s2_kill;
  assign mrg_rec_entry = mrg_s2_entry;
  assign mrg_out_done = mrg_s4_valid && mrg_s4_ends && !mrg_s4_kill;
  assign mrg_out_entry = mrg_s4_out;
  assign mrg_busy = mrg_s2_valid || mrg_s3_valid || mrg_s4_valid;

  // Output bytes of the last pass as they are formed
  assign mrg_fin_valid = mrg_s4_valid && !mrg_s4_kill;
  assign mrg_fin_group = mrg_s4_place[23:16];
  assign mrg_fin_nappe = mrg_s4_place[15:7];
  assign mrg_fin_line = mrg_s4_place[6:0];
  assign mrg_fin_voxel = mrg_s4_value;

endmodule
