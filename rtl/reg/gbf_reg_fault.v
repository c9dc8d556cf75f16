// Fault record arbiter and queue
`include "gbf_build.vh"

module gbf_reg_fault (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          lnk_rec_valid,
    output wire                          lnk_rec_ready,
    input  wire [        `GBF_REC_W-1:0] lnk_rec_data,
    input  wire                          win_rec_valid,
    output wire                          win_rec_ready,
    input  wire [        `GBF_REC_W-1:0] win_rec_data,
    input  wire                          das_rec_valid,
    output wire                          das_rec_ready,
    input  wire [        `GBF_REC_W-1:0] das_rec_data,
    input  wire                          seq_rec_valid,
    output wire                          seq_rec_ready,
    input  wire [        `GBF_REC_W-1:0] seq_rec_data,
    input  wire                          cmp_rec_valid,
    output wire                          cmp_rec_ready,
    input  wire [        `GBF_REC_W-1:0] cmp_rec_data,
    input  wire                          hlth_rec_valid,
    output wire                          hlth_rec_ready,
    input  wire [        `GBF_REC_W-1:0] hlth_rec_data,
    input  wire                          reg_crc_fail,
    input  wire [    `GBF_TBL_SEL_W-1:0] reg_crc_table,
    input  wire [       `GBF_TABLES-1:0] reg_dbe,
    input  wire [    `GBF_TBL_ERR_W-1:0] reg_dbe_addr,
    input  wire [       `GBF_TABLES-1:0] reg_dbe_rearm,
    input  wire [     `GBF_EVT_ID_W-1:0] reg_evt_id,
    input  wire [        `GBF_VOL_W-1:0] reg_vol_number,
    input  wire                          reg_pop,
    input  wire                          reg_clear_lost,
    input  wire                          reg_head_rd,
    output wire [      `GBF_FAULT_W-1:0] reg_head,
    output reg  [`GBF_FAULT_COUNT_W-1:0] reg_count,
    output wire [ `GBF_FAULT_LOST_W-1:0] reg_lost,
    output reg                           reg_pushed,
    output reg                           reg_dropped,
    output wire [      `GBF_COUNT_W-1:0] reg_own_lost
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"
  `include "gbf_regs.vh"

  localparam integer SOURCES = 8;
  localparam integer SRC_LNK = 0;
  localparam integer SRC_WIN = 1;
  localparam integer SRC_DAS = 2;
  localparam integer SRC_SEQ = 3;
  localparam integer SRC_CMP = 4;
  localparam integer SRC_CRC = 5;
  localparam integer SRC_HLTH = 6;
  localparam integer SRC_DBE = 7;
  localparam integer OTHERS = 6;
  localparam integer QUEUE_AW = 5;
  localparam [5:0] QUEUE_FULL = GBF_FAULT_DEPTH[5:0];

  // Own records, one table CRC mismatch and one double-bit error per table
  reg reg_crc_pending;
  reg [`GBF_TBL_SEL_W-1:0] reg_crc_pending_table;
  reg [`GBF_TABLES-1:0] reg_dbe_pending;
  reg [`GBF_TABLES-1:0] reg_dbe_seen;
  reg [`GBF_TABLES*`GBF_TBL_ERR_W-1:0] reg_dbe_addr_held;
  wire [`GBF_TABLES-1:0] reg_dbe_new = reg_dbe & ~reg_dbe_seen;
  wire [`GBF_TABLES-1:0] reg_dbe_pick = reg_dbe_pending & (~reg_dbe_pending + 8'd1);
  reg [2:0] reg_dbe_table;
  reg reg_crc_lost;
  wire reg_crc_take;
  wire reg_dbe_take;
  integer table_index;

  always @(*) begin
    reg_dbe_table = 3'd0;
    for (table_index = 7; table_index >= 0; table_index = table_index - 1) begin
      if (reg_dbe_pick[table_index]) reg_dbe_table = table_index[2:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_crc_pending <= 1'b0;
      reg_crc_pending_table <= 4'd0;
      reg_crc_lost <= 1'b0;
      reg_dbe_pending <= 8'd0;
      reg_dbe_seen <= 8'd0;
    end else begin
      reg_crc_lost <= reg_crc_fail && reg_crc_pending && !reg_crc_take;
      if (reg_crc_fail && (!reg_crc_pending || reg_crc_take)) begin
        reg_crc_pending <= 1'b1;
        reg_crc_pending_table <= reg_crc_table;
      end else if (reg_crc_take) begin
        reg_crc_pending <= 1'b0;
      end
      if (reg_dbe_take) begin
        reg_dbe_pending <= (reg_dbe_pending & ~reg_dbe_pick) | reg_dbe_new;
      end else begin
        reg_dbe_pending <= reg_dbe_pending | reg_dbe_new;
      end
      reg_dbe_seen <= (reg_dbe_seen & ~reg_dbe_rearm) | reg_dbe;
    end
  end

  always @(posedge clk) begin
    for (table_index = 0; table_index < 8; table_index = table_index + 1) begin
      if (reg_dbe_new[table_index]) reg_dbe_addr_held[16*table_index+:16] <= reg_dbe_addr;
    end
  end

  // Gather the requests
  wire [GBF_REC_W-1:0] reg_crc_data = {
    GBF_FT_TBL_CRC, 8'd0, reg_crc_pending_table, reg_evt_id, 16'd0
  };
  wire [GBF_REC_W-1:0] reg_dbe_data = {
    GBF_FT_TBL_DBE, 9'd0, reg_dbe_table, reg_evt_id, reg_dbe_addr_held[16*reg_dbe_table+:16]
  };

  // Table double-bit records come first. There are at most eight of them
  // between two starts, so they delay every other source by eight clocks
  // once, and the engine stops after the first.
  wire reg_dbe_req = reg_dbe_pending != 8'd0;
  wire reg_lnk_req = lnk_rec_valid;
  wire [OTHERS-1:0] reg_other_req = {
    hlth_rec_valid, reg_crc_pending, cmp_rec_valid, seq_rec_valid, das_rec_valid, win_rec_valid
  };
  wire reg_others_any = reg_other_req != {OTHERS{1'b0}};

  // Serve the link unit in every other clock while others wait, because it
  // gathers the records of every port and needs twice the share.
  reg reg_last_lnk;
  wire reg_grant_dbe = reg_dbe_req;
  wire reg_grant_lnk = !reg_dbe_req && reg_lnk_req && (!reg_last_lnk || !reg_others_any);
  wire reg_grant_other = !reg_dbe_req && !reg_grant_lnk && reg_others_any;

  // Round robin over the other sources from the one after the last grant
  reg [OTHERS-1:0] reg_other_last;
  wire [OTHERS-1:0] reg_other_upper = ~((reg_other_last << 1) -{{(OTHERS - 1) {1'b0}}, 1'b1});
  wire [OTHERS-1:0] reg_other_masked = reg_other_req & reg_other_upper;
  wire [OTHERS-1:0] reg_other_pick = (reg_other_masked != {OTHERS{1'b0}}) ? reg_other_masked :
      reg_other_req;
  wire [OTHERS-1:0] reg_other_one = reg_other_pick & (~reg_other_pick + {{(OTHERS - 1) {1'b0}}, 1'b1});
  wire [OTHERS-1:0] reg_other_grant = reg_grant_other ? reg_other_one : {OTHERS{1'b0}};
  wire [SOURCES-1:0] reg_grant = {reg_grant_dbe, reg_other_grant, reg_grant_lnk};
  wire reg_any_grant = reg_grant != {SOURCES{1'b0}};
  reg [GBF_REC_W-1:0] reg_grant_data;
  reg [3:0] reg_grant_unit;

  assign lnk_rec_ready  = reg_grant[SRC_LNK];
  assign win_rec_ready  = reg_grant[SRC_WIN];
  assign das_rec_ready  = reg_grant[SRC_DAS];
  assign seq_rec_ready  = reg_grant[SRC_SEQ];
  assign cmp_rec_ready  = reg_grant[SRC_CMP];
  assign reg_crc_take   = reg_grant[SRC_CRC];
  assign hlth_rec_ready = reg_grant[SRC_HLTH];
  assign reg_dbe_take   = reg_grant[SRC_DBE];

  always @(*) begin
    case (1'b1)
      reg_grant[SRC_LNK]: begin
        reg_grant_data = lnk_rec_data;
        reg_grant_unit = GBF_UNIT_LNK;
      end
      reg_grant[SRC_WIN]: begin
        reg_grant_data = win_rec_data;
        reg_grant_unit = GBF_UNIT_WIN;
      end
      reg_grant[SRC_DAS]: begin
        reg_grant_data = das_rec_data;
        reg_grant_unit = GBF_UNIT_DAS;
      end
      reg_grant[SRC_SEQ]: begin
        reg_grant_data = seq_rec_data;
        reg_grant_unit = GBF_UNIT_SEQ;
      end
      reg_grant[SRC_CMP]: begin
        reg_grant_data = cmp_rec_data;
        reg_grant_unit = GBF_UNIT_CMP;
      end
      reg_grant[SRC_HLTH]: begin
        reg_grant_data = hlth_rec_data;
        reg_grant_unit = GBF_UNIT_HLTH;
      end
      reg_grant[SRC_CRC]: begin
        reg_grant_data = reg_crc_data;
        reg_grant_unit = GBF_UNIT_REG;
      end
      default: begin
        reg_grant_data = reg_dbe_data;
        reg_grant_unit = GBF_UNIT_REG;
      end
    endcase
  end

  // Register the granted record with its unit and volume
  reg                   reg_push_s1;
  reg [GBF_FAULT_W-1:0] reg_record_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_last_lnk <= 1'b0;
      reg_other_last <= {1'b1, {(OTHERS - 1) {1'b0}}};
      reg_push_s1 <= 1'b0;
      reg_record_s1 <= 64'd0;
    end else begin
      reg_push_s1  <= reg_any_grant;
      reg_last_lnk <= reg_grant_lnk;
      if (reg_grant_other) reg_other_last <= reg_other_one;
      if (reg_any_grant) begin
        reg_record_s1 <= {
          reg_grant_data[43:36],
          reg_grant_unit,
          reg_grant_data[35:24],
          reg_grant_data[23:16],
          reg_vol_number,
          reg_grant_data[15:0]
        };
      end
    end
  end

  // Queue the record, after a pop in the same clock
  reg  [QUEUE_AW-1:0] reg_wr_ptr;
  reg  [QUEUE_AW-1:0] reg_rd_ptr;
  wire                reg_pop_go = reg_pop && reg_count != 6'd0;
  wire                reg_push_go = reg_push_s1 && (reg_count != QUEUE_FULL || reg_pop_go);
  wire                reg_drop_go = reg_push_s1 && !reg_push_go;
  wire                reg_lost_inc = reg_drop_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_wr_ptr  <= {QUEUE_AW{1'b0}};
      reg_rd_ptr  <= {QUEUE_AW{1'b0}};
      reg_count   <= 6'd0;
      reg_pushed  <= 1'b0;
      reg_dropped <= 1'b0;
    end else begin
      if (reg_push_go) reg_wr_ptr <= reg_wr_ptr + {{(QUEUE_AW - 1) {1'b0}}, 1'b1};
      if (reg_pop_go) reg_rd_ptr <= reg_rd_ptr + {{(QUEUE_AW - 1) {1'b0}}, 1'b1};
      reg_count   <= reg_count + {5'd0, reg_push_go} - {5'd0, reg_pop_go};
      reg_pushed  <= reg_push_go;
      reg_dropped <= reg_lost_inc;
    end
  end

  // Count dropped records
  gbf_sat_count #(
      .WIDTH (GBF_FAULT_LOST_W),
      .STEP_W(1)
  ) u_lost (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(reg_clear_lost),
      .step (reg_lost_inc),
      .count(reg_lost)
  );

  // Count the mismatch records that met a pending one
  gbf_sat_count #(
      .WIDTH (`GBF_COUNT_W),
      .STEP_W(1)
  ) u_own_lost (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (reg_crc_lost),
      .count(reg_own_lost)
  );

  gbf_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(GBF_FAULT_DEPTH)
  ) u_queue (
      .clk    (clk),
      .wr_en  (reg_push_go),
      .wr_addr(reg_wr_ptr),
      .wr_data(reg_record_s1),
      .rd_en  (reg_head_rd),
      .rd_addr(reg_rd_ptr),
      .rd_data(reg_head)
  );

endmodule
