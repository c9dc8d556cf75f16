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

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_regs.vh"

  localparam integer IDX_W = `GBF_CMP_ENTRY_W;
  localparam integer BEAT_W = `GBF_AXI_DATA_W;
  localparam integer BEAT_INDEX_W = `GBF_CMP_BEAT_W;
  localparam integer BYTE_W = `GBF_CMP_BYTE_W;
  localparam integer LANE_W = BYTE_W - BEAT_INDEX_W;
  localparam integer VOX_W = `GBF_VOX_W;
  localparam integer EVT_W = GBF_EVT_ID_W;
  localparam integer KIND_W = `GBF_CMP_KIND_W;
  localparam integer PLACE_W = GBF_GROUP_W + GBF_NAPPE_W + GBF_LINE_W;

  // Record fields, and the record of a voxel in its chunk: {beat, record in the beat}
  localparam integer REC_W = GBF_CMP_RECORD_W;
  localparam integer SUM_W = GBF_CMP_RECORD_SUM_W;
  localparam integer SUM_LSB = GBF_CMP_RECORD_SUM_LSB;
  localparam integer EXT_LSB = GBF_CMP_RECORD_EXT_LSB;
  localparam integer LAST_LSB = GBF_CMP_RECORD_LAST_LSB;
  localparam integer RECORD_W = `GBF_CMP_RECORD_SEL_W;
  localparam integer CHUNK_BYTE_W = BEAT_INDEX_W + RECORD_W;

  // Reciprocal and the scaled difference
  localparam integer RECIP_FRAC_W = 16;
  localparam integer RECIP_W = RECIP_FRAC_W + 1;
  localparam integer PRODUCT_W = SUM_W + RECIP_W;
  localparam integer ROUNDED_W = PRODUCT_W - RECIP_FRAC_W;
  localparam [PRODUCT_W-1:0] ROUND_HALF = 1 << (RECIP_FRAC_W - 1);

  // Pass kinds of a voxel
  localparam [KIND_W-1:0] KIND_FIRST = 0;
  localparam [KIND_W-1:0] KIND_FINAL = 2;

  // Reciprocals of 2k for the average excluding the brightest, Q1.16
  function [RECIP_W-1:0] reciprocal;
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
      if (op == GBF_OP_MIN) fold = (a < b) ? a : b;
      else fold = (a > b) ? a : b;
    end
  endfunction

  // Volume constants
  reg  [            RECIP_W-1:0] mrg_rc;
  reg  [              VOX_W-1:0] mrg_identity;

  // Record stage, one clock after the buffer read
  reg                            mrg_s2_valid;
  reg  [             KIND_W-1:0] mrg_s2_kind;
  reg  [              IDX_W-1:0] mrg_s2_entry;
  reg  [             BYTE_W-1:0] mrg_s2_byte;
  reg  [              VOX_W-1:0] mrg_s2_data;
  reg  [              EVT_W-1:0] mrg_s2_id;
  reg                            mrg_s2_tag;
  reg                            mrg_s2_last_voxel;
  reg  [              IDX_W-1:0] mrg_s2_out;
  reg  [            PLACE_W-1:0] mrg_s2_place;
  wire                           mrg_s2_kill;
  wire [       BEAT_INDEX_W-1:0] mrg_s2_beat;
  wire [           RECORD_W-1:0] mrg_s2_lane;
  wire                           mrg_s2_ends_rec;
  wire                           mrg_s2_ends_out;
  wire [             BEAT_W-1:0] mrg_s2_word;
  wire [             BEAT_W-1:0] mrg_s2_base;
  wire [              REC_W-1:0] mrg_s2_rec;
  wire [              SUM_W-1:0] mrg_s2_sum;
  wire [              VOX_W-1:0] mrg_s2_ext;
  wire [              VOX_W-1:0] mrg_s2_last;
  wire                           mrg_s2_old_tag;
  wire [              VOX_W-1:0] mrg_s2_fold;
  reg  [              REC_W-1:0] mrg_s2_new;
  reg  [             BEAT_W-1:0] mrg_s2_merged;
  wire                           mrg_s2_writes;
  wire                           mrg_s2_ends_beat;
  reg                            mrg_s2_held;

  // Beat held between its voxels, so that the buffer is read and written once per beat
  reg                            mrg_hb_valid;
  reg  [`GBF_CMP_MRG_ADDR_W-1:0] mrg_hb_addr;
  reg  [              EVT_W-1:0] mrg_hb_id;
  reg  [             BEAT_W-1:0] mrg_hb_word;
  wire                           mrg_hb_kill;
  wire                           mrg_take_held;

  // Output stages
  reg                            mrg_s3_valid;
  reg  [              EVT_W-1:0] mrg_s3_id;
  reg  [              SUM_W-1:0] mrg_s3_sum;
  reg  [              VOX_W-1:0] mrg_s3_ext;
  reg  [             BYTE_W-1:0] mrg_s3_byte;
  reg                            mrg_s3_ends;
  reg  [              IDX_W-1:0] mrg_s3_out;
  reg  [            PLACE_W-1:0] mrg_s3_place;
  wire                           mrg_s3_kill;
  wire [              SUM_W-1:0] mrg_s3_diff;
  reg                            mrg_s4_valid;
  reg  [              EVT_W-1:0] mrg_s4_id;
  reg  [          PRODUCT_W-1:0] mrg_s4_product;
  reg  [              VOX_W-1:0] mrg_s4_ext;
  reg  [             BYTE_W-1:0] mrg_s4_byte;
  reg                            mrg_s4_ends;
  reg  [              IDX_W-1:0] mrg_s4_out;
  reg  [            PLACE_W-1:0] mrg_s4_place;
  wire                           mrg_s4_kill;
  // The rounded product keeps 14 bits, of which only the range test uses the top
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          PRODUCT_W-1:0] mrg_s4_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              VOX_W-1:0] mrg_s4_value;
  wire                           mrg_s4_write;
  reg  [             BEAT_W-1:0] mrg_ob_data;
  reg                            mrg_ob_dirty;
  reg  [             BEAT_W-1:0] mrg_ob_merged;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_rc <= {RECIP_W{1'b0}};
      mrg_identity <= {VOX_W{1'b0}};
    end else begin
      mrg_rc <= reciprocal(cfg_passes - 1'b1);
      mrg_identity <= (cfg_op == GBF_OP_MIN) ? {VOX_W{1'b1}} : {VOX_W{1'b0}};
    end
  end

  // Register the taken voxel while its beat is read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_s2_valid <= 1'b0;
      mrg_s2_kind <= KIND_FIRST;
      mrg_s2_entry <= {IDX_W{1'b0}};
      mrg_s2_byte <= {BYTE_W{1'b0}};
      mrg_s2_data <= {VOX_W{1'b0}};
      mrg_s2_id <= {EVT_W{1'b0}};
      mrg_s2_tag <= 1'b0;
      mrg_s2_last_voxel <= 1'b0;
      mrg_s2_out <= {IDX_W{1'b0}};
      mrg_s2_place <= {PLACE_W{1'b0}};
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
  assign mrg_s2_beat = mrg_s2_byte[CHUNK_BYTE_W-1:RECORD_W];
  assign mrg_s2_lane = mrg_s2_byte[RECORD_W-1:0];
  assign mrg_s2_ends_rec = mrg_s2_last_voxel || (&mrg_s2_byte[CHUNK_BYTE_W-1:0]);
  assign mrg_s2_ends_out = mrg_s2_last_voxel || (&mrg_s2_byte);
  assign mrg_s2_ends_beat = mrg_s2_last_voxel || (&mrg_s2_lane);
  assign mrg_s2_word = mrg_s2_held ? mrg_hb_word : mrg_rd_data;
  assign mrg_s2_base = (mrg_s2_kind == KIND_FIRST && !mrg_s2_held) ? {BEAT_W{1'b0}} : mrg_s2_word;
  assign mrg_s2_rec = mrg_s2_word[mrg_s2_lane*REC_W+:REC_W];
  assign mrg_s2_sum = mrg_s2_rec[SUM_LSB+:SUM_W];
  assign mrg_s2_ext = mrg_s2_rec[EXT_LSB+:VOX_W];
  assign mrg_s2_last = mrg_s2_rec[LAST_LSB+:VOX_W];
  assign mrg_s2_old_tag = mrg_s2_rec[0];
  assign mrg_s2_fold = fold(cfg_op, mrg_s2_ext, mrg_s2_last);
  assign mrg_s2_writes = mrg_s2_valid && (mrg_s2_kind != KIND_FINAL) && mrg_s2_ends_beat;

  // A voxel after the first of its beat finds the beat held, or in the record stage now
  assign mrg_hb_kill = mrg_drop_all || cmp_in_aborted[mrg_hb_id] ||
      (seq_evt_abort && seq_evt_id == mrg_hb_id) || (mrg_gone_valid && mrg_gone_id == mrg_hb_id);
  assign mrg_take_held = (mrg_take_byte[RECORD_W-1:0] != {RECORD_W{1'b0}}) &&
      (mrg_s2_valid ? (!mrg_s2_kill && !mrg_s2_ends_beat &&
                       {mrg_s2_entry, mrg_s2_beat} ==
                       {mrg_take_entry, mrg_take_byte[CHUNK_BYTE_W-1:RECORD_W]}) :
       (mrg_hb_valid && !mrg_hb_kill &&
        mrg_hb_addr == {mrg_take_entry, mrg_take_byte[CHUNK_BYTE_W-1:RECORD_W]}));
  assign mrg_take_read = mrg_take && !mrg_take_held && (mrg_take_kind != KIND_FIRST);

  always @(*) begin
    if (mrg_s2_kind == KIND_FIRST) begin
      mrg_s2_new = {{(REC_W - SUM_LSB) {1'b0}}, mrg_identity, mrg_s2_data, 1'b0};
    end else if (mrg_s2_old_tag == mrg_s2_tag) begin
      mrg_s2_new = {mrg_s2_rec[REC_W-1:EXT_LSB], mrg_s2_data, mrg_s2_tag};
    end else begin
      mrg_s2_new = {
        {(REC_W - SUM_LSB - SUM_W) {1'b0}},
        mrg_s2_sum + {{(SUM_W - VOX_W) {1'b0}}, mrg_s2_last},
        mrg_s2_fold,
        mrg_s2_data,
        mrg_s2_tag
      };
    end
    mrg_s2_merged = mrg_s2_base;
    mrg_s2_merged[mrg_s2_lane*REC_W+:REC_W] = mrg_s2_new;
  end

  assign mrg_s3_kill = mrg_drop_all || cmp_in_aborted[mrg_s3_id] ||
      (seq_evt_abort && seq_evt_id == mrg_s3_id) || (mrg_gone_valid && mrg_gone_id == mrg_s3_id);
  assign mrg_s3_diff = mrg_s3_sum - {{(SUM_W - VOX_W) {1'b0}}, mrg_s3_ext};
  assign mrg_s4_kill = mrg_drop_all || cmp_in_aborted[mrg_s4_id] ||
      (seq_evt_abort && seq_evt_id == mrg_s4_id) || (mrg_gone_valid && mrg_gone_id == mrg_s4_id);

  // Output byte: sum and extreme, then the scaled difference, then rounding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_hb_valid <= 1'b0;
      mrg_hb_addr <= {`GBF_CMP_MRG_ADDR_W{1'b0}};
      mrg_hb_id <= {EVT_W{1'b0}};
      mrg_hb_word <= {BEAT_W{1'b0}};
      mrg_s3_valid <= 1'b0;
      mrg_s3_id <= {EVT_W{1'b0}};
      mrg_s3_sum <= {SUM_W{1'b0}};
      mrg_s3_ext <= {VOX_W{1'b0}};
      mrg_s3_byte <= {BYTE_W{1'b0}};
      mrg_s3_ends <= 1'b0;
      mrg_s3_out <= {IDX_W{1'b0}};
      mrg_s3_place <= {PLACE_W{1'b0}};
      mrg_s4_valid <= 1'b0;
      mrg_s4_id <= {EVT_W{1'b0}};
      mrg_s4_product <= {PRODUCT_W{1'b0}};
      mrg_s4_ext <= {VOX_W{1'b0}};
      mrg_s4_byte <= {BYTE_W{1'b0}};
      mrg_s4_ends <= 1'b0;
      mrg_s4_out <= {IDX_W{1'b0}};
      mrg_s4_place <= {PLACE_W{1'b0}};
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
      mrg_s3_sum <= mrg_s2_sum + {{(SUM_W - VOX_W) {1'b0}}, mrg_s2_last} +
          {{(SUM_W - VOX_W) {1'b0}}, mrg_s2_data};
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

  assign mrg_s4_rounded = (mrg_s4_product + ROUND_HALF) >> RECIP_FRAC_W;
  assign mrg_s4_value = (cfg_op != GBF_OP_AVG_EXCL_MAX) ? mrg_s4_ext :
      ((mrg_s4_rounded[ROUNDED_W-1:VOX_W] != {(ROUNDED_W - VOX_W) {1'b0}}) ? {VOX_W{1'b1}} :
       mrg_s4_rounded[VOX_W-1:0]);
  assign mrg_s4_write = mrg_s4_valid && (mrg_s4_ends || (&mrg_s4_byte[LANE_W-1:0]));

  // Assemble output beats, starting each from zero so that pad bytes stay zero
  always @(*) begin
    mrg_ob_merged = mrg_ob_dirty ? mrg_ob_data : {BEAT_W{1'b0}};
    mrg_ob_merged[mrg_s4_byte[LANE_W-1:0]*VOX_W+:VOX_W] = mrg_s4_value;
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
  assign mrg_wr_addr = mrg_s2_writes ? {mrg_s2_entry, mrg_s2_beat} :
      {mrg_s4_out, mrg_s4_byte[BYTE_W-1:LANE_W]};
  assign mrg_wr_data = mrg_s2_writes ? mrg_s2_merged : mrg_ob_merged;
  assign mrg_mask_en = (mrg_s2_writes && mrg_s2_kind == KIND_FIRST && !mrg_s2_kill) ||
      (mrg_s4_write && !mrg_s4_kill);
  assign mrg_mask_entry = mrg_s2_writes ? mrg_s2_entry : mrg_s4_out;
  assign mrg_mask_beat = mrg_s2_writes ? mrg_s2_beat : mrg_s4_byte[BYTE_W-1:LANE_W];
  assign mrg_rec_done = mrg_s2_writes && mrg_s2_ends_rec && !mrg_s2_kill;
  assign mrg_final_done = mrg_s2_valid && (mrg_s2_kind == KIND_FINAL) && mrg_s2_ends_rec &&
      !mrg_s2_kill;
  assign mrg_rec_entry = mrg_s2_entry;
  assign mrg_out_done = mrg_s4_valid && mrg_s4_ends && !mrg_s4_kill;
  assign mrg_out_entry = mrg_s4_out;
  assign mrg_busy = mrg_s2_valid || mrg_s3_valid || mrg_s4_valid;

  // Output bytes of the last pass as they are formed
  assign mrg_fin_valid = mrg_s4_valid && !mrg_s4_kill;
  assign mrg_fin_group = mrg_s4_place[GBF_NAPPE_W+GBF_LINE_W+:GBF_GROUP_W];
  assign mrg_fin_nappe = mrg_s4_place[GBF_LINE_W+:GBF_NAPPE_W];
  assign mrg_fin_line = mrg_s4_place[GBF_LINE_W-1:0];
  assign mrg_fin_voxel = mrg_s4_value;

endmodule
