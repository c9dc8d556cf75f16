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

  localparam integer BLOCK_W = `GBF_CMP_BLOCK_W;
  localparam integer EVQ_W = `GBF_CMP_QUEUE_W;
  localparam integer EVQ = 1 << EVQ_W;

  // Issue states
  localparam [1:0] ISS_IDLE = 2'd0;
  localparam [1:0] ISS_LOAD = 2'd1;
  localparam [1:0] ISS_RUN = 2'd2;

  localparam [4:0] ORD_PAIR_MAX = 5'd14;
  localparam [4:0] ORD_ONE_MAX = 5'd15;

  // Volume geometry
  reg     [       16:0] cpd_brick_bytes;
  reg     [        8:0] cpd_brick_blocks;
  reg     [       10:0] cpd_rec_chunks;
  reg     [BLOCK_W-1:0] cpd_out_area;
  reg     [        1:0] cpd_ready;
  wire                  cpd_go;

  // Started events waiting for the issue stage
  reg     [    EVQ-1:0] cpd_evq_abort;
  reg     [        7:0] cpd_evq_id         [0:EVQ-1];
  reg     [        7:0] cpd_evq_brick      [0:EVQ-1];
  reg     [        4:0] cpd_evq_pass       [0:EVQ-1];
  reg     [  EVQ_W-1:0] cpd_evq_rd;
  reg     [  EVQ_W-1:0] cpd_evq_wr;
  wire                  cpd_evq_pop;
  wire                  cpd_evq_head_abort;

  // Issue stage
  reg     [        4:0] cpd_iss_pass;
  reg     [       16:0] cpd_iss_base;
  reg     [       10:0] cpd_iss_left;
  reg     [        1:0] cpd_iss_quad;
  wire                  cpd_iss_final;
  wire                  cpd_iss_abort;

  integer               entry;

  // Derive the volume geometry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_brick_bytes <= 17'd0;
      cpd_brick_blocks <= 9'd0;
      cpd_rec_chunks <= 11'd0;
      cpd_out_area <= {BLOCK_W{1'b0}};
      cpd_rec_area <= {BLOCK_W{1'b0}};
      cpd_ready <= 2'b00;
    end else begin
      cpd_ready <= {cpd_ready[0], cpd_enable};
      cpd_brick_bytes <= cfg_lines * cfg_nappes;
      cpd_brick_blocks <= cpd_brick_bytes[16:8] + {8'd0, |cpd_brick_bytes[7:0]};
      cpd_rec_chunks <= cpd_brick_bytes[16:6] + {10'd0, |cpd_brick_bytes[5:0]};
      cpd_out_area <= cpd_vol_block + 24'd1;
      cpd_rec_area <= cpd_out_area + {7'd0, cpd_brick_blocks, 8'd0};
    end
  end

  // The areas settle two clocks after the buffer base
  assign cpd_go = cpd_enable && cpd_ready[1];

  assign cpd_evq_head_abort = cpd_evq_abort[cpd_evq_rd] ||
      (cpd_end_now && cpd_end_id == cpd_evq_id[cpd_evq_rd]);
  assign cpd_iss_first = cpd_iss_pass == 5'd0;
  assign cpd_iss_final = cpd_iss_pass == cfg_passes - 5'd1;
  assign cpd_iss_pair = cpd_iss_final && (cpd_iss_quad == 2'd0);
  assign cpd_iss_abort = cpd_evq_head_abort;

  // Open the next chunk in stream order once its block is free
  assign cpd_iss_open = (cpd_iss_state == ISS_RUN) && !cpd_err && !cpd_err_now && !cpd_iss_abort &&
      (cpd_iss_pair ? (cpd_free_two && !cpd_hit_out) : cpd_free_any) && !cpd_hit_rec &&
      (cpd_iss_first || cpd_ar_free) &&
      (cpd_ord_count <= (cpd_iss_pair ? ORD_PAIR_MAX : ORD_ONE_MAX));

  assign cpd_evq_pop = (cpd_evq_count != 0) &&
      (((cpd_iss_state == ISS_IDLE) && cpd_go && (cpd_err || cpd_evq_head_abort)) ||
       ((cpd_iss_state == ISS_RUN) && (cpd_err || cpd_iss_abort ||
                                       (cpd_iss_open && cpd_iss_left == 11'd1))));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_iss_state <= ISS_IDLE;
      cpd_iss_id <= 8'd0;
      cpd_iss_pass <= 5'd0;
      cpd_iss_base <= 17'd0;
      cpd_iss_rec <= {BLOCK_W{1'b0}};
      cpd_iss_out <= {BLOCK_W{1'b0}};
      cpd_iss_left <= 11'd0;
      cpd_iss_quad <= 2'd0;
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
          cpd_iss_rec   <= cpd_rec_area + {5'd0, cpd_iss_base, 2'b00};
          cpd_iss_out   <= cpd_out_area + {7'd0, cpd_iss_base};
          cpd_iss_left  <= cpd_rec_chunks;
          cpd_iss_quad  <= 2'd0;
          cpd_iss_state <= ISS_RUN;
        end
        ISS_RUN: begin
          if (cpd_err || cpd_iss_abort) begin
            cpd_iss_state <= ISS_IDLE;
          end else if (cpd_iss_open) begin
            cpd_iss_rec <= cpd_iss_rec + 24'd1;
            if (cpd_iss_pair) cpd_iss_out <= cpd_iss_out + 24'd1;
            cpd_iss_quad <= cpd_iss_quad + 2'd1;
            cpd_iss_left <= cpd_iss_left - 11'd1;
            if (cpd_iss_left == 11'd1) cpd_iss_state <= ISS_IDLE;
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
        cpd_evq_id[entry] <= 8'd0;
        cpd_evq_brick[entry] <= 8'd0;
        cpd_evq_pass[entry] <= 5'd0;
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
