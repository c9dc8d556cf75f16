// Sequencer records and table error reports
`include "gbf_build.vh"

module gbf_seq_rec (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            seq_fsm_rec,
    input  wire [          `GBF_REC_W-1:0] seq_fsm_rec_data,
    output wire                            seq_fsm_room,
    input  wire                            tx_trigger,
    input  wire                            seq_trig_ok,
    input  wire [       `GBF_EVT_ID_W-1:0] seq_evt_id,
    output reg                             seq_trig_rec,
    output wire [`GBF_SEQ_REC_COUNT_W-1:0] seq_rec_count,
    output reg                             seq_trig_pending,
    output wire                            seq_rec_valid,
    input  wire                            seq_rec_ready,
    output wire [          `GBF_REC_W-1:0] seq_rec_data,
    output wire [        `GBF_COUNT_W-1:0] seq_rec_lost,
    input  wire [        `GBF_EVENT_W-1:0] seq_evt_addr,
    input  wire                            seq_evt_rd_valid,
    input  wire                            seq_evt_rd_sbe,
    input  wire                            seq_evt_rd_dbe,
    input  wire [        `GBF_GROUP_W-1:0] seq_grp_addr,
    input  wire                            seq_grp_rd_valid,
    input  wire                            seq_grp_rd_sbe,
    input  wire                            seq_grp_rd_dbe,
    output wire [      `GBF_TBL_ERR_W-1:0] seq_tbl_sbe,
    output wire [      `GBF_TBL_ERR_W-1:0] seq_tbl_dbe,
    output wire [      `GBF_TBL_ERR_W-1:0] seq_tbl_err_addr
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"
  `include "gbf_regs.vh"

  // Engine records wait in a queue of two. The engine holds its state while
  // the queue has no room, so none is lost. A trigger record waits in its own
  // register, and a trigger that finds it still waiting is only counted.
  localparam integer REC_AW = `GBF_SEQ_REC_COUNT_W - 1;
  localparam [`GBF_SEQ_REC_COUNT_W-1:0] REC_FULL = 2;
  localparam [`GBF_SEQ_REC_COUNT_W-1:0] REC_EMPTY = 0;
  wire [GBF_REC_W-1:0] seq_fsm_head;
  reg [GBF_REC_W-1:0] seq_trig_pending_data;
  reg seq_last_fsm;
  wire seq_fsm_ready = seq_rec_count != REC_EMPTY;
  reg seq_offer_open;
  reg seq_offer_fsm;

  // Queue a trigger that nothing armed, or that came after the timeout
  reg [GBF_REC_W-1:0] seq_trig_rec_data;

  always @(*) begin
    seq_trig_rec = tx_trigger && !seq_trig_ok;
    seq_trig_rec_data = {
      GBF_FT_TRIG_UNEXP, {GBF_REC_INDEX_W{1'b0}}, seq_evt_id, {GBF_REC_DETAIL_W{1'b0}}
    };
  end

  assign seq_fsm_room = seq_rec_count + {{REC_AW{1'b0}}, seq_fsm_rec} < REC_FULL;

  // Keep the source of an offer until it is taken, then alternate
  wire seq_out_fsm = seq_offer_open ? seq_offer_fsm :
      seq_fsm_ready && (!seq_trig_pending || !seq_last_fsm);
  wire seq_rec_take = seq_rec_valid && seq_rec_ready;
  wire seq_fsm_pop = seq_rec_take && seq_out_fsm;
  wire seq_trig_pop = seq_rec_take && !seq_out_fsm;
  wire seq_trig_drop = seq_trig_rec && seq_trig_pending && !seq_trig_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_trig_pending <= 1'b0;
      seq_trig_pending_data <= {GBF_REC_W{1'b0}};
      seq_last_fsm <= 1'b0;
      seq_offer_open <= 1'b0;
      seq_offer_fsm <= 1'b0;
    end else begin
      seq_offer_open <= seq_rec_valid && !seq_rec_ready;
      seq_offer_fsm  <= seq_out_fsm;
      if (seq_rec_take) seq_last_fsm <= seq_out_fsm;
      if (seq_trig_rec && !seq_trig_drop) begin
        seq_trig_pending <= 1'b1;
        seq_trig_pending_data <= seq_trig_rec_data;
      end else if (seq_trig_pop) begin
        seq_trig_pending <= 1'b0;
      end
    end
  end

  // Queue engine records
  gbf_fifo #(
      .WIDTH (GBF_REC_W),
      .ADDR_W(REC_AW)
  ) u_fsm_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .wr_en  (seq_fsm_rec),
      .wr_data(seq_fsm_rec_data),
      .rd_en  (seq_fsm_pop),
      .rd_data(seq_fsm_head),
      .level  (seq_rec_count)
  );

  // Count dropped trigger records
  gbf_sat_count #(
      .WIDTH (`GBF_COUNT_W),
      .STEP_W(1)
  ) u_lost (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (seq_trig_drop),
      .count(seq_rec_lost)
  );

  assign seq_rec_valid = seq_fsm_ready || seq_trig_pending;
  assign seq_rec_data  = seq_out_fsm ? seq_fsm_head : seq_trig_pending_data;

  // Report table errors with the failing address
  reg [`GBF_EVENT_W-1:0] seq_evt_addr_s1;
  reg [`GBF_EVENT_W-1:0] seq_evt_addr_s2;
  reg [`GBF_GROUP_W-1:0] seq_grp_addr_s1;
  reg [`GBF_GROUP_W-1:0] seq_grp_addr_s2;
  reg [`GBF_TBL_ERR_W-1:0] seq_tbl_sbe_r;
  reg [`GBF_TBL_ERR_W-1:0] seq_tbl_dbe_r;
  reg [`GBF_TBL_ERR_W-1:0] seq_tbl_err_addr_r;
  wire seq_evt_err = seq_evt_rd_valid && (seq_evt_rd_sbe || seq_evt_rd_dbe);
  wire seq_grp_err = seq_grp_rd_valid && (seq_grp_rd_sbe || seq_grp_rd_dbe);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_evt_addr_s1 <= {`GBF_EVENT_W{1'b0}};
      seq_evt_addr_s2 <= {`GBF_EVENT_W{1'b0}};
      seq_grp_addr_s1 <= {`GBF_GROUP_W{1'b0}};
      seq_grp_addr_s2 <= {`GBF_GROUP_W{1'b0}};
      seq_tbl_sbe_r <= {`GBF_TBL_ERR_W{1'b0}};
      seq_tbl_dbe_r <= {`GBF_TBL_ERR_W{1'b0}};
      seq_tbl_err_addr_r <= {`GBF_TBL_ERR_W{1'b0}};
    end else begin
      seq_evt_addr_s1 <= seq_evt_addr;
      seq_evt_addr_s2 <= seq_evt_addr_s1;
      seq_grp_addr_s1 <= seq_grp_addr;
      seq_grp_addr_s2 <= seq_grp_addr_s1;
      seq_tbl_sbe_r <= {`GBF_TBL_ERR_W{1'b0}};
      seq_tbl_dbe_r <= {`GBF_TBL_ERR_W{1'b0}};
      seq_tbl_sbe_r[GBF_TBL_EVENT] <= seq_evt_rd_valid && seq_evt_rd_sbe;
      seq_tbl_dbe_r[GBF_TBL_EVENT] <= seq_evt_rd_valid && seq_evt_rd_dbe;
      seq_tbl_sbe_r[GBF_TBL_GROUP] <= seq_grp_rd_valid && seq_grp_rd_sbe;
      seq_tbl_dbe_r[GBF_TBL_GROUP] <= seq_grp_rd_valid && seq_grp_rd_dbe;
      if (seq_evt_err)
        seq_tbl_err_addr_r <= {{`GBF_TBL_ERR_W - `GBF_EVENT_W{1'b0}}, seq_evt_addr_s2};
      else if (seq_grp_err)
        seq_tbl_err_addr_r <= {{`GBF_TBL_ERR_W - `GBF_GROUP_W{1'b0}}, seq_grp_addr_s2};
      else seq_tbl_err_addr_r <= {`GBF_TBL_ERR_W{1'b0}};
    end
  end

  assign seq_tbl_sbe      = seq_tbl_sbe_r;
  assign seq_tbl_dbe      = seq_tbl_dbe_r;
  assign seq_tbl_err_addr = seq_tbl_err_addr_r;

endmodule
