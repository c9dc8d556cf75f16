// Compounding engine
`include "gbf_build.vh"

module gbf_cmp_cpd (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [       `GBF_OP_W-1:0] cfg_op,
    input  wire [     `GBF_PASS_W-1:0] cfg_passes,
    input  wire [    `GBF_LINES_W-1:0] cfg_lines,
    input  wire [   `GBF_NAPPES_W-1:0] cfg_nappes,
    input  wire                        cpd_select,
    input  wire                        cpd_enable,
    input  wire [`GBF_CMP_BLOCK_W-1:0] cpd_vol_block,
    input  wire                        cpd_vol_clear,
    input  wire                        seq_evt_start,
    input  wire                        seq_evt_abort,
    input  wire [   `GBF_EVT_ID_W-1:0] seq_evt_id,
    input  wire [    `GBF_GROUP_W-1:0] seq_evt_brick,
    input  wire [     `GBF_PASS_W-1:0] seq_evt_pass,
    input  wire [ `GBF_MAX_EVENTS-1:0] cmp_in_aborted,
    input  wire                        cmp_in_head_valid,
    output wire                        cpd_in_pop,
    input  wire [      `GBF_VOX_W-1:0] cmp_in_head_data,
    input  wire [   `GBF_EVT_ID_W-1:0] cmp_in_head_id,
    input  wire                        cmp_in_head_last,
    input  wire [     `GBF_PASS_W-1:0] cmp_in_head_pass,
    input  wire [ `GBF_CMP_BYTE_W-1:0] cmp_in_head_byte,
    input  wire [    `GBF_GROUP_W-1:0] cmp_in_head_group,
    input  wire [    `GBF_NAPPE_W-1:0] cmp_in_head_nappe,
    input  wire [     `GBF_LINE_W-1:0] cmp_in_head_line,
    output wire                        cpd_idle,
    output wire                        cpd_err,
    output wire                        cpd_err_pulse,
    output wire                        cpd_rec_valid,
    input  wire                        cpd_rec_ready,
    output wire [      `GBF_REC_W-1:0] cpd_rec_data,
    output wire                        cpd_awvalid,
    input  wire                        m_axi_awready,
    output wire [   `GBF_AXI_ID_W-1:0] cpd_awid,
    output wire [ `GBF_AXI_ADDR_W-1:0] cpd_awaddr,
    output wire                        cpd_wvalid,
    input  wire                        m_axi_wready,
    output wire [ `GBF_AXI_DATA_W-1:0] cpd_wdata,
    output wire                        cpd_wlast,
    input  wire                        m_axi_bvalid,
    input  wire [   `GBF_AXI_ID_W-1:0] m_axi_bid,
    input  wire [ `GBF_AXI_RESP_W-1:0] m_axi_bresp,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    output wire [   `GBF_AXI_ID_W-1:0] m_axi_arid,
    output wire [ `GBF_AXI_ADDR_W-1:0] m_axi_araddr,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `GBF_AXI_ID_W-1:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `GBF_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [ `GBF_AXI_RESP_W-1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
    output wire                        cpd_fin_valid,
    output wire [    `GBF_GROUP_W-1:0] cpd_fin_group,
    output wire [    `GBF_NAPPE_W-1:0] cpd_fin_nappe,
    output wire [     `GBF_LINE_W-1:0] cpd_fin_line,
    output wire [      `GBF_VOX_W-1:0] cpd_fin_voxel
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"

  localparam integer IDX_W = `GBF_CMP_ENTRY_W;
  localparam integer ENTRIES = 1 << IDX_W;
  localparam integer BLOCK_W = `GBF_CMP_BLOCK_W;
  localparam integer BEAT_W = 128;
  localparam integer REC_W = GBF_REC_W;
  localparam integer EVT_W = GBF_REC_EVT_W;
  localparam integer LOST_W = GBF_REC_DETAIL_W;

  // Entry phases
  localparam [1:0] PH_READ = 2'd0;
  localparam [1:0] PH_MERGE = 2'd1;
  localparam [1:0] PH_READY = 2'd2;
  localparam [1:0] PH_WRITE = 2'd3;

  // Issue state with no event loaded
  localparam [1:0] ISS_IDLE = 2'd0;

  // Pass kinds of a voxel
  localparam [1:0] KIND_FIRST = 2'd0;
  localparam [1:0] KIND_MIDDLE = 2'd1;
  localparam [1:0] KIND_FINAL = 2'd2;

  // Issue stage. The checker reads the record area.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [BLOCK_W-1:0] cpd_rec_area;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [    IDX_W:0] cpd_evq_count;
  wire    [        1:0] cpd_iss_state;
  wire    [        7:0] cpd_iss_id;
  wire    [BLOCK_W-1:0] cpd_iss_rec;
  wire    [BLOCK_W-1:0] cpd_iss_out;
  wire                  cpd_iss_first;
  wire                  cpd_iss_pair;
  wire                  cpd_iss_open;
  wire                  cpd_ar_free;

  // In-flight table
  reg     [ENTRIES-1:0] cpd_tbl_valid;
  reg     [ENTRIES-1:0] cpd_tbl_drop;
  reg     [ENTRIES-1:0] cpd_tbl_rd_busy;
  reg     [ENTRIES-1:0] cpd_tbl_in_open;
  reg     [ENTRIES-1:0] cpd_tbl_in_wq;
  reg     [ENTRIES-1:0] cpd_tbl_out;
  reg     [        1:0] cpd_tbl_phase       [0:ENTRIES-1];
  reg     [BLOCK_W-1:0] cpd_tbl_addr        [0:ENTRIES-1];
  reg     [        7:0] cpd_tbl_evt         [0:ENTRIES-1];
  reg     [       15:0] cpd_tbl_mask        [0:ENTRIES-1];
  reg     [        3:0] cpd_tbl_rbeat       [0:ENTRIES-1];
  reg     [ENTRIES-1:0] cpd_tbl_release;
  reg                   cpd_free_any;
  reg                   cpd_free_two;
  reg     [  IDX_W-1:0] cpd_free_low;
  reg     [  IDX_W-1:0] cpd_free_high;
  reg                   cpd_hit_rec;
  reg                   cpd_hit_out;

  // Order in which chunks were opened, for the merge stage
  reg     [  IDX_W-1:0] cpd_ord             [0:ENTRIES-1];
  reg     [  IDX_W-1:0] cpd_ord_rd;
  reg     [  IDX_W-1:0] cpd_ord_wr;
  reg     [    IDX_W:0] cpd_ord_count;
  wire    [  IDX_W-1:0] cpd_ord_head;
  wire                  cpd_ord_nonempty;
  wire                  cpd_ord_pop;

  // Chunks waiting for their AW, then for their W beats
  wire    [    IDX_W:0] cpd_wq_count;
  wire    [  IDX_W-1:0] cpd_wq_head;
  wire                  cpd_wq_push;
  wire    [  IDX_W-1:0] cpd_wq_push_idx;
  wire                  cpd_wq_skip;
  wire                  cpd_aw_issue;
  wire    [    IDX_W:0] cpd_wf_count;

  // AXI channel registers
  reg                   cpd_ar_valid;
  reg     [  IDX_W-1:0] cpd_ar_entry;
  reg     [BLOCK_W-1:0] cpd_ar_block;
  wire                  cpd_aw_valid;
  wire    [  IDX_W-1:0] cpd_aw_id;
  wire    [BLOCK_W-1:0] cpd_aw_block;
  wire                  cpd_r_fire;
  wire                  cpd_b_fire;

  // Entries of the accepted reads, in AR order
  wire                  cpd_rq_push;
  wire                  cpd_rq_pop;
  wire    [  IDX_W-1:0] cpd_r_entry;
  wire    [    IDX_W:0] cpd_rq_level;

  // W stage
  wire                  cpd_src_valid;
  wire    [  IDX_W-1:0] cpd_src_entry;
  wire    [        3:0] cpd_src_beat;
  wire                  cpd_w_valid;
  wire                  cpd_w_last;

  // Merge pipeline
  wire                  cpd_head_kill;
  wire                  cpd_head_kind_final;
  wire    [        1:0] cpd_head_kind;
  wire                  cpd_ord_dead;
  wire                  cpd_ord_is_out;
  wire                  cpd_merge_take;
  wire                  cpd_head_ends_rec;
  wire                  cpd_close;
  wire    [  EVT_W-1:0] cpd_close_id;
  wire                  cpd_end_now;
  wire    [  EVT_W-1:0] cpd_end_id;
  reg                   cpd_closed_valid;
  reg     [  EVT_W-1:0] cpd_closed_id;
  wire                  cpd_gone_valid;
  wire    [  EVT_W-1:0] cpd_gone_id;
  reg                   cpd_cur_out_valid;
  reg     [  IDX_W-1:0] cpd_cur_out;
  // Buffer ports
  wire    [ BEAT_W-1:0] cpd_buf_rd_data;
  wire                  cpd_merge_wr;
  wire                  cpd_merge_read;

  // Merge results
  wire                  cpd_mrg_wr_en;
  wire    [        7:0] cpd_mrg_wr_addr;
  wire    [ BEAT_W-1:0] cpd_mrg_wr_data;
  wire                  cpd_mrg_mask_en;
  wire    [  IDX_W-1:0] cpd_mrg_mask_entry;
  wire    [        3:0] cpd_mrg_mask_beat;
  wire                  cpd_mrg_rec_done;
  wire                  cpd_mrg_final_done;
  wire    [  IDX_W-1:0] cpd_mrg_rec_entry;
  wire                  cpd_mrg_out_done;
  wire    [  IDX_W-1:0] cpd_mrg_out_entry;
  wire                  cpd_mrg_busy;

  // Errors
  wire                  cpd_r_error;
  wire                  cpd_b_error;
  wire                  cpd_err_now;
  reg                   cpd_err_r;
  reg                   cpd_err_pulse_r;
  reg                   cpd_rec_valid_r;
  reg     [  REC_W-1:0] cpd_rec_data_r;
  wire    [  IDX_W-1:0] cpd_err_entry;
  wire    [  REC_W-1:0] cpd_err_word;
  wire                  cpd_err_new;
  reg                   cpd_err_wait;
  reg     [  REC_W-1:0] cpd_err_wait_data;

  // Lost voxels
  wire                  cpd_lost_now;
  reg     [    IDX_W:0] cpd_lost_chunks;
  wire    [   LOST_W:0] cpd_lost_sum;
  reg                   cpd_lost_wait;
  reg     [  EVT_W-1:0] cpd_lost_id;
  reg     [ LOST_W-1:0] cpd_lost_count;
  wire    [ LOST_W-1:0] cpd_lost_detail;
  wire                  cpd_offer_free;
  wire                  cpd_offer_err;
  wire                  cpd_offer_lost;

  integer               entry;

  // ---------------------------------------------------------------------------
  // Issue stage
  // ---------------------------------------------------------------------------

  assign cpd_ar_free = !cpd_ar_valid || m_axi_arready;

  gbf_cmp_cpd_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_passes   (cfg_passes),
      .cfg_lines    (cfg_lines),
      .cfg_nappes   (cfg_nappes),
      .cpd_select   (cpd_select),
      .cpd_enable   (cpd_enable),
      .cpd_vol_block(cpd_vol_block),
      .seq_evt_start(seq_evt_start),
      .seq_evt_id   (seq_evt_id),
      .seq_evt_brick(seq_evt_brick),
      .seq_evt_pass (seq_evt_pass),
      .cpd_end_now  (cpd_end_now),
      .cpd_end_id   (cpd_end_id),
      .cpd_err      (cpd_err_r),
      .cpd_err_now  (cpd_err_now),
      .cpd_free_any (cpd_free_any),
      .cpd_free_two (cpd_free_two),
      .cpd_hit_rec  (cpd_hit_rec),
      .cpd_hit_out  (cpd_hit_out),
      .cpd_ar_free  (cpd_ar_free),
      .cpd_ord_count(cpd_ord_count),
      .cpd_rec_area (cpd_rec_area),
      .cpd_evq_count(cpd_evq_count),
      .cpd_iss_state(cpd_iss_state),
      .cpd_iss_id   (cpd_iss_id),
      .cpd_iss_rec  (cpd_iss_rec),
      .cpd_iss_out  (cpd_iss_out),
      .cpd_iss_first(cpd_iss_first),
      .cpd_iss_pair (cpd_iss_pair),
      .cpd_iss_open (cpd_iss_open)
  );

  // Lowest and highest free entries, and any entry holding the next addresses
  always @(*) begin
    cpd_free_any  = 1'b0;
    cpd_free_low  = {IDX_W{1'b0}};
    cpd_free_high = {IDX_W{1'b0}};
    cpd_hit_rec   = 1'b0;
    cpd_hit_out   = 1'b0;
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (!cpd_tbl_valid[entry]) begin
        cpd_free_any = 1'b1;
        cpd_free_low = entry[IDX_W-1:0];
      end
    end
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (!cpd_tbl_valid[entry]) cpd_free_high = entry[IDX_W-1:0];
      if (cpd_tbl_valid[entry] && cpd_tbl_addr[entry] == cpd_iss_rec) cpd_hit_rec = 1'b1;
      if (cpd_tbl_valid[entry] && cpd_tbl_addr[entry] == cpd_iss_out) cpd_hit_out = 1'b1;
    end
    cpd_free_two = cpd_free_any && (cpd_free_low != cpd_free_high);
  end

  // ---------------------------------------------------------------------------
  // AR and R
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_ar_valid <= 1'b0;
      cpd_ar_entry <= {IDX_W{1'b0}};
      cpd_ar_block <= {BLOCK_W{1'b0}};
    end else begin
      if (cpd_iss_open && !cpd_iss_first) begin
        cpd_ar_valid <= 1'b1;
        cpd_ar_entry <= cpd_free_low;
        cpd_ar_block <= cpd_iss_rec;
      end else if (m_axi_arready) begin
        cpd_ar_valid <= 1'b0;
      end
    end
  end

  // Queue the entry of every accepted read. Every read carries GBF_CMP_RD_ID, so the R beats
  // come back in AR order and the queue head names the entry that they fill.
  assign cpd_rq_push = cpd_ar_valid && m_axi_arready;
  assign cpd_rq_pop  = cpd_r_fire && m_axi_rlast;

  gbf_fifo #(
      .WIDTH (IDX_W),
      .ADDR_W(IDX_W)
  ) u_read_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .wr_en  (cpd_rq_push),
      .wr_data(cpd_ar_entry),
      .rd_en  (cpd_rq_pop),
      .rd_data(cpd_r_entry),
      .level  (cpd_rq_level)
  );

  // R beats go straight into the buffer unless the merge writes it this clock. A beat with no
  // read outstanding is taken and ignored.
  assign cpd_r_fire = m_axi_rvalid && !cpd_merge_wr && (cpd_rq_level != 0);
  assign cpd_r_error = cpd_r_fire && m_axi_rresp[GBF_AXI_RESP_ERR] && cpd_tbl_valid[cpd_r_entry];
  assign cpd_b_fire = m_axi_bvalid;
  assign cpd_b_error = cpd_b_fire && m_axi_bresp[GBF_AXI_RESP_ERR] && cpd_tbl_valid[m_axi_bid];
  assign cpd_err_now = cpd_r_error || cpd_b_error;

  // ---------------------------------------------------------------------------
  // Merge stage
  // ---------------------------------------------------------------------------

  assign cpd_ord_head = cpd_ord[cpd_ord_rd];
  assign cpd_ord_nonempty = cpd_ord_count != 0;
  assign cpd_ord_dead = cpd_ord_nonempty && cpd_tbl_drop[cpd_ord_head];
  assign cpd_ord_is_out = cpd_ord_nonempty && !cpd_ord_dead && cpd_tbl_out[cpd_ord_head];

  // Voxels of an aborted event, and every voxel after an AXI error, are dropped
  assign cpd_head_kill = cpd_err_r || cmp_in_aborted[cmp_in_head_id] ||
      (seq_evt_abort && seq_evt_id == cmp_in_head_id) ||
      (cpd_closed_valid && cpd_closed_id == cmp_in_head_id);
  assign cpd_head_kind_final = cmp_in_head_pass == cfg_passes - 5'd1;
  assign cpd_head_kind = cpd_head_kind_final ? KIND_FINAL :
      ((cmp_in_head_pass == 5'd0) ? KIND_FIRST : KIND_MIDDLE);
  assign cpd_head_ends_rec = cmp_in_head_last || (&cmp_in_head_byte[5:0]);

  // Take a voxel when its record chunk heads the open order and has its data
  assign cpd_merge_take = cmp_in_head_valid && !cpd_head_kill && cpd_ord_nonempty &&
      !cpd_ord_dead && !cpd_ord_is_out && (cpd_tbl_phase[cpd_ord_head] == PH_MERGE) &&
      (cpd_tbl_evt[cpd_ord_head] == cmp_in_head_id) &&
      (!cpd_head_kind_final || cpd_cur_out_valid);

  // A voxel of another event at the head ends the event whose chunk waits for voxels, because
  // voxels arrive in event order. Its open chunks are then dropped as if it had been aborted.
  assign cpd_close = cmp_in_head_valid && !cpd_head_kill && cpd_ord_nonempty && !cpd_ord_dead &&
      !cpd_ord_is_out && (cpd_tbl_evt[cpd_ord_head] != cmp_in_head_id);
  assign cpd_close_id = cpd_tbl_evt[cpd_ord_head];

  // Event ends that drop chunks
  assign cpd_end_now = seq_evt_abort || cpd_close;
  assign cpd_end_id = seq_evt_abort ? seq_evt_id : cpd_close_id;

  // The merge pipeline still drops a closed event's voxels for a few clocks
  assign cpd_gone_valid = cpd_close || cpd_closed_valid;
  assign cpd_gone_id = cpd_close ? cpd_close_id : cpd_closed_id;

  assign cpd_in_pop = (cmp_in_head_valid && cpd_head_kill) || cpd_merge_take;
  assign cpd_ord_pop = cpd_ord_dead || cpd_ord_is_out || (cpd_merge_take && cpd_head_ends_rec);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_cur_out_valid <= 1'b0;
      cpd_cur_out <= {IDX_W{1'b0}};
      cpd_closed_valid <= 1'b0;
      cpd_closed_id <= {EVT_W{1'b0}};
    end else begin
      if (cpd_close) begin
        cpd_closed_valid <= 1'b1;
        cpd_closed_id <= cpd_close_id;
      end else if (cpd_vol_clear || (seq_evt_start && seq_evt_id == cpd_closed_id)) begin
        cpd_closed_valid <= 1'b0;
      end
      if (cpd_ord_is_out) begin
        cpd_cur_out_valid <= 1'b1;
        cpd_cur_out <= cpd_ord_head;
      end
    end
  end

  gbf_cmp_mrg u_mrg (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_op        (cfg_op),
      .cfg_passes    (cfg_passes),
      .seq_evt_abort (seq_evt_abort),
      .seq_evt_id    (seq_evt_id),
      .cmp_in_aborted(cmp_in_aborted),
      .mrg_gone_valid(cpd_gone_valid),
      .mrg_gone_id   (cpd_gone_id),
      .mrg_drop_all  (cpd_err_r),
      .mrg_take      (cpd_merge_take),
      .mrg_take_kind (cpd_head_kind),
      .mrg_take_entry(cpd_ord_head),
      .mrg_take_out  (cpd_cur_out),
      .mrg_take_byte (cmp_in_head_byte),
      .mrg_take_data (cmp_in_head_data),
      .mrg_take_id   (cmp_in_head_id),
      .mrg_take_tag  (cmp_in_head_pass[0]),
      .mrg_take_last (cmp_in_head_last),
      .mrg_take_group(cmp_in_head_group),
      .mrg_take_nappe(cmp_in_head_nappe),
      .mrg_take_line (cmp_in_head_line),
      .mrg_rd_data   (cpd_buf_rd_data),
      .mrg_take_read (cpd_merge_read),
      .mrg_wr_busy   (cpd_merge_wr),
      .mrg_wr_en     (cpd_mrg_wr_en),
      .mrg_wr_addr   (cpd_mrg_wr_addr),
      .mrg_wr_data   (cpd_mrg_wr_data),
      .mrg_mask_en   (cpd_mrg_mask_en),
      .mrg_mask_entry(cpd_mrg_mask_entry),
      .mrg_mask_beat (cpd_mrg_mask_beat),
      .mrg_rec_done  (cpd_mrg_rec_done),
      .mrg_final_done(cpd_mrg_final_done),
      .mrg_rec_entry (cpd_mrg_rec_entry),
      .mrg_out_done  (cpd_mrg_out_done),
      .mrg_out_entry (cpd_mrg_out_entry),
      .mrg_busy      (cpd_mrg_busy),
      .mrg_fin_valid (cpd_fin_valid),
      .mrg_fin_group (cpd_fin_group),
      .mrg_fin_nappe (cpd_fin_nappe),
      .mrg_fin_line  (cpd_fin_line),
      .mrg_fin_voxel (cpd_fin_voxel)
  );

  // ---------------------------------------------------------------------------
  // Buffer and writes
  // ---------------------------------------------------------------------------

  gbf_cmp_cpd_write u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .cpd_err          (cpd_err_r),
      .cpd_err_now      (cpd_err_now),
      .cpd_tbl_drop     (cpd_tbl_drop),
      .cpd_wq_block     (cpd_tbl_addr[cpd_wq_head]),
      .cpd_src_keep     (cpd_tbl_mask[cpd_src_entry][cpd_src_beat]),
      .cpd_merge_read   (cpd_merge_read),
      .cpd_ord_head     (cpd_ord_head),
      .cpd_merge_beat   (cmp_in_head_byte[5:2]),
      .cpd_merge_wr     (cpd_merge_wr),
      .cpd_mrg_wr_en    (cpd_mrg_wr_en),
      .cpd_mrg_wr_addr  (cpd_mrg_wr_addr),
      .cpd_mrg_wr_data  (cpd_mrg_wr_data),
      .cpd_mrg_rec_done (cpd_mrg_rec_done),
      .cpd_mrg_rec_entry(cpd_mrg_rec_entry),
      .cpd_mrg_out_done (cpd_mrg_out_done),
      .cpd_mrg_out_entry(cpd_mrg_out_entry),
      .cpd_r_fire       (cpd_r_fire),
      .cpd_r_beat       (cpd_tbl_rbeat[cpd_r_entry]),
      .cpd_r_entry      (cpd_r_entry),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wready     (m_axi_wready),
      .cpd_buf_rd_data  (cpd_buf_rd_data),
      .cpd_wq_push      (cpd_wq_push),
      .cpd_wq_push_idx  (cpd_wq_push_idx),
      .cpd_wq_head      (cpd_wq_head),
      .cpd_wq_skip      (cpd_wq_skip),
      .cpd_aw_issue     (cpd_aw_issue),
      .cpd_wq_count     (cpd_wq_count),
      .cpd_wf_count     (cpd_wf_count),
      .cpd_src_valid    (cpd_src_valid),
      .cpd_src_entry    (cpd_src_entry),
      .cpd_src_beat     (cpd_src_beat),
      .cpd_aw_valid     (cpd_aw_valid),
      .cpd_aw_id        (cpd_aw_id),
      .cpd_aw_block     (cpd_aw_block),
      .cpd_w_valid      (cpd_w_valid),
      .cpd_w_last       (cpd_w_last),
      .cpd_wdata        (cpd_wdata)
  );

  // Open order, written by the issue stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_ord_rd <= {IDX_W{1'b0}};
      cpd_ord_wr <= {IDX_W{1'b0}};
      cpd_ord_count <= {(IDX_W + 1) {1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        cpd_ord[entry] <= {IDX_W{1'b0}};
      end
    end else begin
      if (cpd_iss_open) begin
        if (cpd_iss_pair) begin
          cpd_ord[cpd_ord_wr] <= cpd_free_high;
          cpd_ord[cpd_ord_wr+1'b1] <= cpd_free_low;
          cpd_ord_wr <= cpd_ord_wr + 4'd2;
        end else begin
          cpd_ord[cpd_ord_wr] <= cpd_free_low;
          cpd_ord_wr <= cpd_ord_wr + 1'b1;
        end
      end
      if (cpd_ord_pop) cpd_ord_rd <= cpd_ord_rd + 1'b1;
      cpd_ord_count <= cpd_ord_count +
          (cpd_iss_open ? (cpd_iss_pair ? 5'd2 : 5'd1) : 5'd0) - {{IDX_W{1'b0}}, cpd_ord_pop};
    end
  end

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------

  // Release by B, by the merge of a final-pass record chunk, or by the drop flag when idle
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      cpd_tbl_release[entry] = cpd_tbl_valid[entry] && cpd_tbl_drop[entry] &&
          !cpd_tbl_rd_busy[entry] && !cpd_tbl_in_open[entry] && !cpd_tbl_in_wq[entry] &&
          (cpd_tbl_phase[entry] != PH_WRITE);
    end
    if (cpd_b_fire) cpd_tbl_release[m_axi_bid] = cpd_tbl_valid[m_axi_bid];
    if (cpd_mrg_final_done) cpd_tbl_release[cpd_mrg_rec_entry] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_tbl_valid <= {ENTRIES{1'b0}};
      cpd_tbl_drop <= {ENTRIES{1'b0}};
      cpd_tbl_rd_busy <= {ENTRIES{1'b0}};
      cpd_tbl_in_open <= {ENTRIES{1'b0}};
      cpd_tbl_in_wq <= {ENTRIES{1'b0}};
      cpd_tbl_out <= {ENTRIES{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        cpd_tbl_phase[entry] <= PH_READ;
        cpd_tbl_addr[entry]  <= {BLOCK_W{1'b0}};
        cpd_tbl_evt[entry]   <= 8'd0;
        cpd_tbl_mask[entry]  <= 16'd0;
        cpd_tbl_rbeat[entry] <= 4'd0;
      end
    end else begin
      // Releases, then drops, then new chunks, so that a reused entry starts clean
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (cpd_tbl_release[entry]) cpd_tbl_valid[entry] <= 1'b0;
        if (cpd_tbl_valid[entry] && (cpd_tbl_phase[entry] != PH_WRITE) && cpd_err_now) begin
          cpd_tbl_drop[entry] <= 1'b1;
        end
        if (cpd_tbl_valid[entry] && cpd_end_now && cpd_tbl_evt[entry] == cpd_end_id &&
            (cpd_tbl_phase[entry] == PH_READ || cpd_tbl_phase[entry] == PH_MERGE)) begin
          cpd_tbl_drop[entry] <= 1'b1;
        end
      end

      // R beats fill the chunk, and its last beat hands it to the merge
      if (cpd_r_fire) begin
        cpd_tbl_rbeat[cpd_r_entry] <= cpd_tbl_rbeat[cpd_r_entry] + 4'd1;
        if (m_axi_rlast) begin
          cpd_tbl_rd_busy[cpd_r_entry] <= 1'b0;
          if (cpd_tbl_phase[cpd_r_entry] == PH_READ) cpd_tbl_phase[cpd_r_entry] <= PH_MERGE;
        end
      end

      // Merge progress
      if (cpd_ord_pop) cpd_tbl_in_open[cpd_ord_head] <= 1'b0;
      if (cpd_mrg_mask_en) cpd_tbl_mask[cpd_mrg_mask_entry][cpd_mrg_mask_beat] <= 1'b1;
      if (cpd_wq_push) begin
        cpd_tbl_phase[cpd_wq_push_idx] <= PH_READY;
        cpd_tbl_in_wq[cpd_wq_push_idx] <= 1'b1;
      end
      if (cpd_wq_skip) cpd_tbl_in_wq[cpd_wq_head] <= 1'b0;
      if (cpd_aw_issue) begin
        cpd_tbl_phase[cpd_wq_head] <= PH_WRITE;
        cpd_tbl_in_wq[cpd_wq_head] <= 1'b0;
      end

      // Open the issued chunks
      if (cpd_iss_open) begin
        cpd_tbl_valid[cpd_free_low] <= 1'b1;
        cpd_tbl_drop[cpd_free_low] <= 1'b0;
        cpd_tbl_rd_busy[cpd_free_low] <= !cpd_iss_first;
        cpd_tbl_in_open[cpd_free_low] <= 1'b1;
        cpd_tbl_in_wq[cpd_free_low] <= 1'b0;
        cpd_tbl_out[cpd_free_low] <= 1'b0;
        cpd_tbl_phase[cpd_free_low] <= cpd_iss_first ? PH_MERGE : PH_READ;
        cpd_tbl_addr[cpd_free_low] <= cpd_iss_rec;
        cpd_tbl_evt[cpd_free_low] <= cpd_iss_id;
        cpd_tbl_mask[cpd_free_low] <= cpd_iss_first ? 16'd0 : 16'hffff;
        cpd_tbl_rbeat[cpd_free_low] <= 4'd0;
        if (cpd_iss_pair) begin
          cpd_tbl_valid[cpd_free_high] <= 1'b1;
          cpd_tbl_drop[cpd_free_high] <= 1'b0;
          cpd_tbl_rd_busy[cpd_free_high] <= 1'b0;
          cpd_tbl_in_open[cpd_free_high] <= 1'b1;
          cpd_tbl_in_wq[cpd_free_high] <= 1'b0;
          cpd_tbl_out[cpd_free_high] <= 1'b1;
          cpd_tbl_phase[cpd_free_high] <= PH_MERGE;
          cpd_tbl_addr[cpd_free_high] <= cpd_iss_out;
          cpd_tbl_evt[cpd_free_high] <= cpd_iss_id;
          cpd_tbl_mask[cpd_free_high] <= 16'd0;
          cpd_tbl_rbeat[cpd_free_high] <= 4'd0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  assign cpd_err_entry = cpd_b_error ? m_axi_bid : cpd_r_entry;
  assign cpd_err_new = !cpd_vol_clear && cpd_err_now && !cpd_err_r;
  assign cpd_err_word = {
    (cpd_b_error ? m_axi_bresp[GBF_AXI_RESP_DEC] : m_axi_rresp[GBF_AXI_RESP_DEC]) ?
        GBF_FT_AXI_DECERR : GBF_FT_AXI_SLVERR,
    {GBF_REC_INDEX_W{1'b0}},
    cpd_tbl_evt[cpd_err_entry],
    cpd_tbl_addr[cpd_err_entry][GBF_REC_DETAIL_W-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_err_r <= 1'b0;
      cpd_err_pulse_r <= 1'b0;
    end else begin
      cpd_err_pulse_r <= 1'b0;
      if (cpd_vol_clear) begin
        cpd_err_r <= 1'b0;
      end else if (cpd_err_now && !cpd_err_r) begin
        cpd_err_r <= 1'b1;
        cpd_err_pulse_r <= 1'b1;
      end
    end
  end

  // Count the open chunks that a later event's voxel drops. An abort in the
  // same clock drops another event, and the close comes again a clock later.
  assign cpd_lost_now = cpd_close && !seq_evt_abort;

  always @(*) begin
    cpd_lost_chunks = {(IDX_W + 1) {1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (cpd_tbl_valid[entry] && !cpd_tbl_drop[entry] && cpd_tbl_evt[entry] == cpd_close_id &&
          (cpd_tbl_phase[entry] == PH_READ || cpd_tbl_phase[entry] == PH_MERGE)) begin
        cpd_lost_chunks = cpd_lost_chunks + 1'b1;
      end
    end
  end

  // Offer the error record first. A lost-voxel record waits behind the offer,
  // and later ones merge into it, so that none is lost.
  assign cpd_lost_detail = {{(LOST_W - IDX_W - 1) {1'b0}}, cpd_lost_chunks};
  assign cpd_lost_sum = {1'b0, cpd_lost_count} + {1'b0, cpd_lost_detail};
  assign cpd_offer_free = !cpd_rec_valid_r || cpd_rec_ready;
  assign cpd_offer_err = cpd_offer_free && (cpd_err_wait || cpd_err_new);
  assign cpd_offer_lost = cpd_offer_free && !cpd_offer_err && (cpd_lost_wait || cpd_lost_now);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpd_rec_valid_r <= 1'b0;
      cpd_rec_data_r <= {REC_W{1'b0}};
      cpd_err_wait <= 1'b0;
      cpd_err_wait_data <= {REC_W{1'b0}};
      cpd_lost_wait <= 1'b0;
      cpd_lost_id <= {EVT_W{1'b0}};
      cpd_lost_count <= {LOST_W{1'b0}};
    end else begin
      if (cpd_offer_err) begin
        cpd_rec_valid_r <= 1'b1;
        cpd_rec_data_r  <= cpd_err_wait ? cpd_err_wait_data : cpd_err_word;
      end else if (cpd_offer_lost) begin
        cpd_rec_valid_r <= 1'b1;
        cpd_rec_data_r <= cpd_lost_wait ?
            {GBF_FT_VOX_LOST, {GBF_REC_INDEX_W{1'b0}}, cpd_lost_id, cpd_lost_count} :
            {GBF_FT_VOX_LOST, {GBF_REC_INDEX_W{1'b0}}, cpd_close_id, cpd_lost_detail};
      end else if (cpd_rec_ready) begin
        cpd_rec_valid_r <= 1'b0;
      end

      if (cpd_offer_err) begin
        cpd_err_wait <= 1'b0;
      end else if (cpd_err_new) begin
        cpd_err_wait <= 1'b1;
        cpd_err_wait_data <= cpd_err_word;
      end

      // Load a new record behind the offer, or merge it into the waiting one
      if (cpd_lost_now && (cpd_offer_lost ? cpd_lost_wait : !cpd_lost_wait)) begin
        cpd_lost_wait  <= 1'b1;
        cpd_lost_id    <= cpd_close_id;
        cpd_lost_count <= cpd_lost_detail;
      end else if (cpd_offer_lost) begin
        cpd_lost_wait <= 1'b0;
      end else if (cpd_lost_now) begin
        cpd_lost_count <= cpd_lost_sum[LOST_W] ? {LOST_W{1'b1}} : cpd_lost_sum[LOST_W-1:0];
      end
    end
  end

  assign cpd_idle = !(|cpd_tbl_valid) && !cpd_ar_valid && !cpd_aw_valid &&
      (cpd_evq_count == 0) && (cpd_iss_state == ISS_IDLE) && !cpd_mrg_busy && !cpd_w_valid && !cpd_src_valid && (cpd_wf_count == 0) &&
      (cpd_wq_count == 0);
  assign cpd_err = cpd_err_r;
  assign cpd_err_pulse = cpd_err_pulse_r;
  assign cpd_rec_valid = cpd_rec_valid_r;
  assign cpd_rec_data = cpd_rec_data_r;

  assign cpd_awvalid = cpd_aw_valid;
  assign cpd_awid = cpd_aw_id;
  assign cpd_awaddr = {cpd_aw_block, {(`GBF_AXI_ADDR_W - BLOCK_W) {1'b0}}};
  assign cpd_wvalid = cpd_w_valid;
  assign cpd_wlast = cpd_w_last;
  assign m_axi_arvalid = cpd_ar_valid;
  assign m_axi_arid = GBF_CMP_RD_ID;
  assign m_axi_araddr = {cpd_ar_block, {(`GBF_AXI_ADDR_W - BLOCK_W) {1'b0}}};
  assign m_axi_rready = !cpd_merge_wr;

endmodule
