// Compounding volume geometry and chunk issue
`include "gbf_build.vh"

module gbf_cmp_cpd_issue (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [           `GBF_PASS_W-1:0] cfg_passes,
    input  wire [          `GBF_LINES_W-1:0] cfg_lines,
    input  wire [         `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire                              cpd_select,
    input  wire                              cpd_enable,
    input  wire [      `GBF_CMP_BLOCK_W-1:0] cpd_vol_block,
    input  wire                              seq_evt_start,
    input  wire [         `GBF_EVT_ID_W-1:0] seq_evt_id,
    input  wire [          `GBF_GROUP_W-1:0] seq_evt_brick,
    input  wire [           `GBF_PASS_W-1:0] seq_evt_pass,
    input  wire                              cpd_end_now,
    input  wire [         `GBF_EVT_ID_W-1:0] cpd_end_id,
    input  wire                              cpd_err,
    input  wire                              cpd_err_now,
    input  wire                              cpd_free_any,
    input  wire                              cpd_free_two,
    input  wire                              cpd_hit_rec,
    input  wire                              cpd_hit_out,
    input  wire                              cpd_ar_free,
    input  wire [        `GBF_CMP_ENTRY_W:0] cpd_ord_count,
    output reg  [      `GBF_CMP_BLOCK_W-1:0] cpd_rec_area,
    output reg  [        `GBF_CMP_QUEUE_W:0] cpd_evq_count,
    output reg  [`GBF_CMP_ISSUE_STATE_W-1:0] cpd_iss_state,
    output reg  [         `GBF_EVT_ID_W-1:0] cpd_iss_id,
    output reg  [      `GBF_CMP_BLOCK_W-1:0] cpd_iss_rec,
    output reg  [      `GBF_CMP_BLOCK_W-1:0] cpd_iss_out,
    output wire                              cpd_iss_first,
    output wire                              cpd_iss_pair,
    output wire                              cpd_iss_open
);

  `include "gbf_params.vh"

  localparam integer BLOCK_W = `GBF_CMP_BLOCK_W;
  localparam integer EVQ_W = `GBF_CMP_QUEUE_W;
  localparam integer EVQ = 1 << EVQ_W;
  localparam integer IDX_W = `GBF_CMP_ENTRY_W;
  localparam integer ENTRIES = 1 << IDX_W;
  localparam integer STATE_W = `GBF_CMP_ISSUE_STATE_W;
  localparam integer PASS_W = `GBF_PASS_W;
  localparam integer EVT_W = GBF_EVT_ID_W;

  // Brick sizes in bytes, 256-byte blocks and 64-record chunks
  localparam integer BYTE_W = `GBF_CMP_BYTE_W;
  localparam integer RECORD_W = `GBF_CMP_RECORD_SEL_W;
  localparam integer CHUNK_BYTE_W = `GBF_CMP_BEAT_W + RECORD_W;
  localparam integer BRICK_BYTES_W = $clog2(GBF_MAX_LINES * GBF_MAX_NAPPES) + 1;
  localparam integer BLOCKS_W = BRICK_BYTES_W - BYTE_W;
  localparam integer CHUNKS_W = BRICK_BYTES_W - CHUNK_BYTE_W;
  localparam integer BASE_W = GBF_GROUP_W + BLOCKS_W;

  // Issue states
  localparam [STATE_W-1:0] ISS_IDLE = 0;
  localparam [STATE_W-1:0] ISS_LOAD = 1;
  localparam [STATE_W-1:0] ISS_RUN = 2;

  // Open order entries left for one or two more chunks
  localparam integer PAIR_MAX = ENTRIES - 2;
  localparam integer ONE_MAX = ENTRIES - 1;
  localparam [IDX_W:0] ORD_PAIR_MAX = PAIR_MAX[IDX_W:0];
  localparam [IDX_W:0] ORD_ONE_MAX = ONE_MAX[IDX_W:0];

  // Volume geometry
  reg     [BRICK_BYTES_W-1:0] cpd_brick_bytes;
  reg     [     BLOCKS_W-1:0] cpd_brick_blocks;
  reg     [     CHUNKS_W-1:0] cpd_rec_chunks;
  reg     [      BLOCK_W-1:0] cpd_out_area;
  reg     [              1:0] cpd_ready;
  wire                        cpd_go;

  // Started events waiting for the issue stage
  reg     [          EVQ-1:0] cpd_evq_abort;
  reg     [        EVT_W-1:0] cpd_evq_id         [0:EVQ-1];
  reg     [  GBF_GROUP_W-1:0] cpd_evq_brick      [0:EVQ-1];
  reg     [       PASS_W-1:0] cpd_evq_pass       [0:EVQ-1];
  reg     [        EVQ_W-1:0] cpd_evq_rd;
  reg     [        EVQ_W-1:0] cpd_evq_wr;
  wire                        cpd_evq_pop;
  wire                        cpd_evq_head_abort;

  // Issue stage
  reg     [       PASS_W-1:0] cpd_iss_pass;
  reg     [       BASE_W-1:0] cpd_iss_base;
  reg     [     CHUNKS_W-1:0] cpd_iss_left;
  reg     [     RECORD_W-1:0] cpd_iss_quad;
  wire                        cpd_iss_final;
  wire                        cpd_iss_abort;

  integer                     entry;

  // Derive the volume geometry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_brick_bytes <= {BRICK_BYTES_W{1'b0}};
      cpd_brick_blocks <= {BLOCKS_W{1'b0}};
      cpd_rec_chunks <= {CHUNKS_W{1'b0}};
      cpd_out_area <= {BLOCK_W{1'b0}};
      cpd_rec_area <= {BLOCK_W{1'b0}};
      cpd_ready <= 2'b00;
    end else begin
      cpd_ready <= {cpd_ready[0], cpd_enable};
      cpd_brick_bytes <= cfg_lines * cfg_nappes;
      cpd_brick_blocks <= cpd_brick_bytes[BRICK_BYTES_W-1:BYTE_W] +
          {{(BLOCKS_W - 1) {1'b0}}, |cpd_brick_bytes[BYTE_W-1:0]};
      cpd_rec_chunks <= cpd_brick_bytes[BRICK_BYTES_W-1:CHUNK_BYTE_W] +
          {{(CHUNKS_W - 1) {1'b0}}, |cpd_brick_bytes[CHUNK_BYTE_W-1:0]};
      cpd_out_area <= cpd_vol_block + 1'b1;
      cpd_rec_area <= cpd_out_area +
          {{(BLOCK_W - BLOCKS_W - GBF_GROUP_W) {1'b0}}, cpd_brick_blocks, {GBF_GROUP_W{1'b0}}};
    end
  end

  // The areas settle two clocks after the buffer base
  assign cpd_go = cpd_enable && cpd_ready[1];

  assign cpd_evq_head_abort = cpd_evq_abort[cpd_evq_rd] ||
      (cpd_end_now && cpd_end_id == cpd_evq_id[cpd_evq_rd]);
  assign cpd_iss_first = cpd_iss_pass == {PASS_W{1'b0}};
  assign cpd_iss_final = cpd_iss_pass == cfg_passes - 1'b1;
  assign cpd_iss_pair = cpd_iss_final && (cpd_iss_quad == {RECORD_W{1'b0}});
  assign cpd_iss_abort = cpd_evq_head_abort;

  // Open the next chunk in stream order once its block is free
  assign cpd_iss_open = (cpd_iss_state == ISS_RUN) && !cpd_err && !cpd_err_now && !cpd_iss_abort &&
      (cpd_iss_pair ? (cpd_free_two && !cpd_hit_out) : cpd_free_any) && !cpd_hit_rec &&
      (cpd_iss_first || cpd_ar_free) &&
      (cpd_ord_count <= (cpd_iss_pair ? ORD_PAIR_MAX : ORD_ONE_MAX));

  assign cpd_evq_pop = (cpd_evq_count != 0) &&
      (((cpd_iss_state == ISS_IDLE) && cpd_go && (cpd_err || cpd_evq_head_abort)) ||
       ((cpd_iss_state == ISS_RUN) && (cpd_err || cpd_iss_abort ||
                                       (cpd_iss_open && cpd_iss_left == 1))));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_iss_state <= ISS_IDLE;
      cpd_iss_id <= {EVT_W{1'b0}};
      cpd_iss_pass <= {PASS_W{1'b0}};
      cpd_iss_base <= {BASE_W{1'b0}};
      cpd_iss_rec <= {BLOCK_W{1'b0}};
      cpd_iss_out <= {BLOCK_W{1'b0}};
      cpd_iss_left <= {CHUNKS_W{1'b0}};
      cpd_iss_quad <= {RECORD_W{1'b0}};
    end else begin
      case (cpd_iss_state)
        ISS_IDLE: begin
          if ((cpd_evq_count != 0) && cpd_go && !cpd_err && !cpd_evq_head_abort) begin
            cpd_iss_id <= cpd_evq_id[cpd_evq_rd];
            cpd_iss_pass <= cpd_evq_pass[cpd_evq_rd];
            cpd_iss_base <= cpd_evq_brick[cpd_evq_rd] * cpd_brick_blocks;
            cpd_iss_state <= ISS_LOAD;
          end
        end
        ISS_LOAD: begin
          cpd_iss_rec <= cpd_rec_area +
              {{(BLOCK_W - BASE_W - RECORD_W) {1'b0}}, cpd_iss_base, {RECORD_W{1'b0}}};
          cpd_iss_out <= cpd_out_area + {{(BLOCK_W - BASE_W) {1'b0}}, cpd_iss_base};
          cpd_iss_left <= cpd_rec_chunks;
          cpd_iss_quad <= {RECORD_W{1'b0}};
          cpd_iss_state <= ISS_RUN;
        end
        ISS_RUN: begin
          if (cpd_err || cpd_iss_abort) begin
            cpd_iss_state <= ISS_IDLE;
          end else if (cpd_iss_open) begin
            cpd_iss_rec <= cpd_iss_rec + 1'b1;
            if (cpd_iss_pair) cpd_iss_out <= cpd_iss_out + 1'b1;
            cpd_iss_quad <= cpd_iss_quad + 1'b1;
            cpd_iss_left <= cpd_iss_left - 1'b1;
            if (cpd_iss_left == 1) cpd_iss_state <= ISS_IDLE;
          end
        end
        default: cpd_iss_state <= ISS_IDLE;
      endcase
    end
  end

  // Queue started events, and mark aborted ones
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_evq_abort <= {EVQ{1'b0}};
      cpd_evq_rd <= {EVQ_W{1'b0}};
      cpd_evq_wr <= {EVQ_W{1'b0}};
      cpd_evq_count <= {(EVQ_W + 1) {1'b0}};
      for (entry = 0; entry < EVQ; entry = entry + 1) begin
        cpd_evq_id[entry] <= {EVT_W{1'b0}};
        cpd_evq_brick[entry] <= {GBF_GROUP_W{1'b0}};
        cpd_evq_pass[entry] <= {PASS_W{1'b0}};
      end
    end else begin
      if (cpd_end_now) begin
        for (entry = 0; entry < EVQ; entry = entry + 1) begin
          if (cpd_evq_id[entry] == cpd_end_id) cpd_evq_abort[entry] <= 1'b1;
        end
      end
      if (seq_evt_start && cpd_select) begin
        cpd_evq_id[cpd_evq_wr] <= seq_evt_id;
        cpd_evq_brick[cpd_evq_wr] <= seq_evt_brick;
        cpd_evq_pass[cpd_evq_wr] <= seq_evt_pass;
        cpd_evq_abort[cpd_evq_wr] <= 1'b0;
        cpd_evq_wr <= cpd_evq_wr + 1'b1;
      end
      if (cpd_evq_pop) cpd_evq_rd <= cpd_evq_rd + 1'b1;
      cpd_evq_count <= cpd_evq_count + {{EVQ_W{1'b0}}, seq_evt_start && cpd_select} -
          {{EVQ_W{1'b0}}, cpd_evq_pop};
    end
  end

endmodule
