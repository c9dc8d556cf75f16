// Compounding chunk buffer and writes
`include "gbf_build.vh"

module gbf_cmp_cpd_write (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 cpd_err,
    input  wire                                 cpd_err_now,
    input  wire [(1 << `GBF_CMP_ENTRY_W) - 1:0] cpd_tbl_drop,
    input  wire [         `GBF_CMP_BLOCK_W-1:0] cpd_wq_block,
    input  wire                                 cpd_src_keep,
    input  wire                                 cpd_merge_read,
    input  wire [         `GBF_CMP_ENTRY_W-1:0] cpd_ord_head,
    input  wire [          `GBF_CMP_BEAT_W-1:0] cpd_merge_beat,
    input  wire                                 cpd_merge_wr,
    input  wire                                 cpd_mrg_wr_en,
    input  wire [      `GBF_CMP_MRG_ADDR_W-1:0] cpd_mrg_wr_addr,
    input  wire [          `GBF_AXI_DATA_W-1:0] cpd_mrg_wr_data,
    input  wire                                 cpd_mrg_rec_done,
    input  wire [         `GBF_CMP_ENTRY_W-1:0] cpd_mrg_rec_entry,
    input  wire                                 cpd_mrg_out_done,
    input  wire [         `GBF_CMP_ENTRY_W-1:0] cpd_mrg_out_entry,
    input  wire                                 cpd_r_fire,
    input  wire [          `GBF_CMP_BEAT_W-1:0] cpd_r_beat,
    input  wire [         `GBF_CMP_ENTRY_W-1:0] cpd_r_entry,
    input  wire [          `GBF_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire                                 m_axi_awready,
    input  wire                                 m_axi_wready,
    output wire [          `GBF_AXI_DATA_W-1:0] cpd_buf_rd_data,
    output wire                                 cpd_wq_push,
    output wire [         `GBF_CMP_ENTRY_W-1:0] cpd_wq_push_idx,
    output wire [         `GBF_CMP_ENTRY_W-1:0] cpd_wq_head,
    output wire                                 cpd_wq_skip,
    output wire                                 cpd_aw_issue,
    output wire [           `GBF_CMP_ENTRY_W:0] cpd_wq_count,
    output wire [           `GBF_CMP_ENTRY_W:0] cpd_wf_count,
    output reg                                  cpd_src_valid,
    output reg  [         `GBF_CMP_ENTRY_W-1:0] cpd_src_entry,
    output reg  [          `GBF_CMP_BEAT_W-1:0] cpd_src_beat,
    output reg                                  cpd_aw_valid,
    output reg  [         `GBF_CMP_ENTRY_W-1:0] cpd_aw_id,
    output reg  [         `GBF_CMP_BLOCK_W-1:0] cpd_aw_block,
    output reg                                  cpd_w_valid,
    output reg                                  cpd_w_last,
    output wire [          `GBF_AXI_DATA_W-1:0] cpd_wdata
);

  localparam integer IDX_W = `GBF_CMP_ENTRY_W;
  localparam integer ENTRIES = 1 << IDX_W;
  localparam integer BLOCK_W = `GBF_CMP_BLOCK_W;
  localparam integer BEAT_W = `GBF_AXI_DATA_W;
  localparam integer BEATS = `GBF_CMP_BEATS;
  localparam integer BEAT_INDEX_W = `GBF_CMP_BEAT_W;
  localparam integer BUF_ADDR_W = `GBF_CMP_MRG_ADDR_W;
  localparam integer LAST_BEAT_INDEX = BEATS - 1;
  localparam [BEAT_INDEX_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_INDEX_W-1:0];

  // Buffer ports
  reg                   cpd_buf_rd_en;
  reg  [BUF_ADDR_W-1:0] cpd_buf_rd_addr;
  reg                   cpd_buf_wr_en;
  reg  [BUF_ADDR_W-1:0] cpd_buf_wr_addr;
  reg  [    BEAT_W-1:0] cpd_buf_wr_data;

  // Chunks waiting for their AW, then for their W beats
  wire                  cpd_wq_pop;
  wire [     IDX_W-1:0] cpd_wf_head;

  // W stage
  reg                   cpd_w_fresh;
  reg                   cpd_w_keep;
  reg  [    BEAT_W-1:0] cpd_w_hold;
  wire                  cpd_w_fire;
  wire                  cpd_w_fetch;
  wire                  cpd_src_load;

  // The merge reads once per beat and goes first, and W beats take the other clocks
  always @(*) begin
    cpd_buf_rd_en   = 1'b0;
    cpd_buf_rd_addr = {cpd_ord_head, cpd_merge_beat};
    if (cpd_merge_read) begin
      cpd_buf_rd_en = 1'b1;
    end else if (cpd_w_fetch) begin
      cpd_buf_rd_en   = 1'b1;
      cpd_buf_rd_addr = {cpd_src_entry, cpd_src_beat};
    end
  end

  always @(*) begin
    cpd_buf_wr_en   = 1'b0;
    cpd_buf_wr_addr = {cpd_r_entry, cpd_r_beat};
    cpd_buf_wr_data = m_axi_rdata;
    if (cpd_merge_wr) begin
      cpd_buf_wr_en   = cpd_mrg_wr_en;
      cpd_buf_wr_addr = cpd_mrg_wr_addr;
      cpd_buf_wr_data = cpd_mrg_wr_data;
    end else if (cpd_r_fire) begin
      cpd_buf_wr_en = 1'b1;
    end
  end

  gbf_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(ENTRIES * BEATS)
  ) u_buf_ram (
      .clk    (clk),
      .wr_en  (cpd_buf_wr_en),
      .wr_addr(cpd_buf_wr_addr),
      .wr_data(cpd_buf_wr_data),
      .rd_en  (cpd_buf_rd_en),
      .rd_addr(cpd_buf_rd_addr),
      .rd_data(cpd_buf_rd_data)
  );

  // Write queue, AW and W
  assign cpd_wq_push = cpd_mrg_rec_done || cpd_mrg_out_done;
  assign cpd_wq_push_idx = cpd_mrg_rec_done ? cpd_mrg_rec_entry : cpd_mrg_out_entry;
  assign cpd_wq_skip = (cpd_wq_count != 0) && cpd_tbl_drop[cpd_wq_head];
  assign cpd_wq_pop = cpd_wq_skip || cpd_aw_issue;

  // AW only with the chunk's data complete, and none after an AXI error
  assign cpd_aw_issue = (cpd_wq_count != 0) && !cpd_wq_skip && !cpd_err && !cpd_err_now &&
      (!cpd_aw_valid || m_axi_awready);

  // Write order. Each entry is queued at most once, so neither queue overflows.
  gbf_fifo #(
      .WIDTH (IDX_W),
      .ADDR_W(IDX_W)
  ) u_wq (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .wr_en  (cpd_wq_push),
      .wr_data(cpd_wq_push_idx),
      .rd_en  (cpd_wq_pop),
      .rd_data(cpd_wq_head),
      .level  (cpd_wq_count)
  );

  // AW held until the handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_aw_valid <= 1'b0;
      cpd_aw_id <= {IDX_W{1'b0}};
      cpd_aw_block <= {BLOCK_W{1'b0}};
    end else begin
      if (cpd_aw_issue) begin
        cpd_aw_valid <= 1'b1;
        cpd_aw_id <= cpd_wq_head;
        cpd_aw_block <= cpd_wq_block;
      end else if (m_axi_awready) begin
        cpd_aw_valid <= 1'b0;
      end
    end
  end

  // W order follows the AW order
  gbf_fifo #(
      .WIDTH (IDX_W),
      .ADDR_W(IDX_W)
  ) u_wf (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .wr_en  (cpd_aw_issue),
      .wr_data(cpd_wq_head),
      .rd_en  (cpd_src_load),
      .rd_data(cpd_wf_head),
      .level  (cpd_wf_count)
  );

  // W beats from the buffer, sent for every presented AW, also during a drain
  assign cpd_w_fire   = cpd_w_valid && m_axi_wready;
  assign cpd_w_fetch  = cpd_src_valid && (!cpd_w_valid || cpd_w_fire) && !cpd_merge_read;
  assign cpd_src_load = !cpd_src_valid && (cpd_wf_count != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_src_valid <= 1'b0;
      cpd_src_entry <= {IDX_W{1'b0}};
      cpd_src_beat <= {BEAT_INDEX_W{1'b0}};
      cpd_w_valid <= 1'b0;
      cpd_w_fresh <= 1'b0;
      cpd_w_keep <= 1'b0;
      cpd_w_last <= 1'b0;
      cpd_w_hold <= {BEAT_W{1'b0}};
    end else begin
      if (cpd_src_load) begin
        cpd_src_valid <= 1'b1;
        cpd_src_entry <= cpd_wf_head;
        cpd_src_beat  <= {BEAT_INDEX_W{1'b0}};
      end else if (cpd_w_fetch) begin
        cpd_src_beat <= cpd_src_beat + 1'b1;
        if (cpd_src_beat == LAST_BEAT) cpd_src_valid <= 1'b0;
      end

      if (cpd_w_fetch) begin
        cpd_w_valid <= 1'b1;
        cpd_w_fresh <= 1'b1;
        cpd_w_keep  <= cpd_src_keep;
        cpd_w_last  <= cpd_src_beat == LAST_BEAT;
      end else begin
        if (cpd_w_fire) cpd_w_valid <= 1'b0;
        if (cpd_w_fresh) cpd_w_hold <= cpd_buf_rd_data;
        cpd_w_fresh <= 1'b0;
      end
    end
  end

  assign cpd_wdata = cpd_w_keep ? (cpd_w_fresh ? cpd_buf_rd_data : cpd_w_hold) : {BEAT_W{1'b0}};

endmodule
