// Fault record arbiter and queue
`include "gbf_build.vh"

module gbf_reg_fault (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        lnk_rec_valid,
    output wire        lnk_rec_ready,
    input  wire [43:0] lnk_rec_data,
    input  wire        win_rec_valid,
    output wire        win_rec_ready,
    input  wire [43:0] win_rec_data,
    input  wire        das_rec_valid,
    output wire        das_rec_ready,
    input  wire [43:0] das_rec_data,
    input  wire        seq_rec_valid,
    input  wire [43:0] seq_rec_data,
    input  wire        cmp_rec_valid,
    output wire        cmp_rec_ready,
    input  wire [43:0] cmp_rec_data,
    input  wire        hlth_rec_valid,
    output wire        hlth_rec_ready,
    input  wire [43:0] hlth_rec_data,
    input  wire        reg_crc_fail,
    input  wire [ 3:0] reg_crc_table,
    input  wire [ 7:0] reg_dbe,
    input  wire [15:0] reg_dbe_addr,
    input  wire [ 7:0] reg_dbe_rearm,
    input  wire [ 7:0] reg_evt_id,
    input  wire [15:0] reg_vol_number,
    input  wire        reg_pop,
    input  wire        reg_clear_lost,
    input  wire        reg_head_rd,
    output wire [63:0] reg_head,
    output reg  [ 5:0] reg_count,
    output reg  [15:0] reg_lost,
    output reg         reg_pushed,
    output reg         reg_dropped
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"
  `include "gbf_regs.vh"

  localparam integer SOURCES = 7;
  localparam integer SRC_LNK = 0;
  localparam integer SRC_WIN = 1;
  localparam integer SRC_DAS = 2;
  localparam integer SRC_SEQ = 3;
  localparam integer SRC_CMP = 4;
  localparam integer SRC_OWN = 5;
  localparam integer SRC_HLTH = 6;
  localparam integer SKID_DEPTH = 4;
  localparam [2:0] SKID_FULL = 3'd4;
  localparam [2:0] SKID_URGENT = 3'd3;
  localparam integer QUEUE_AW = 5;
  localparam [5:0] QUEUE_FULL = GBF_FAULT_DEPTH[5:0];
  localparam [15:0] LOST_MAX = 16'hFFFF;

  // Sequencer records arrive as one-clock strobes, so they wait here
  reg [GBF_REC_W-1:0] reg_skid_data[0:SKID_DEPTH-1];
  reg [1:0] reg_skid_wr;
  reg [1:0] reg_skid_rd;
  reg [2:0] reg_skid_count;
  wire reg_skid_full = reg_skid_count == SKID_FULL;
  wire reg_skid_take;
  wire reg_skid_push = seq_rec_valid && (!reg_skid_full || reg_skid_take);
  wire reg_skid_lost = seq_rec_valid && !reg_skid_push;

  // Serve the sequencer first when its buffer is nearly full, because its
  // strobes cannot wait. It sends at most one record per clock, so the
  // buffer then never overflows.
  wire reg_skid_urgent = reg_skid_count >= SKID_URGENT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_skid_wr <= 2'd0;
      reg_skid_rd <= 2'd0;
      reg_skid_count <= 3'd0;
    end else begin
      if (reg_skid_push) reg_skid_wr <= reg_skid_wr + 2'd1;
      if (reg_skid_take) reg_skid_rd <= reg_skid_rd + 2'd1;
      reg_skid_count <= reg_skid_count + {2'd0, reg_skid_push} - {2'd0, reg_skid_take};
    end
  end

  always @(posedge clk) begin
    if (reg_skid_push) reg_skid_data[reg_skid_wr] <= seq_rec_data;
  end

  // Own records, one table CRC mismatch and one double-bit error per table
  reg             reg_crc_pending;
  reg     [  3:0] reg_crc_pending_table;
  reg     [  7:0] reg_dbe_pending;
  reg     [  7:0] reg_dbe_seen;
  reg     [127:0] reg_dbe_addr_held;
  wire    [  7:0] reg_dbe_new = reg_dbe & ~reg_dbe_seen;
  wire            reg_own_take;
  wire    [  7:0] reg_dbe_pick = reg_dbe_pending & (~reg_dbe_pending + 8'd1);
  reg     [  2:0] reg_dbe_table;
  reg             reg_crc_lost;
  integer         table_index;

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
      reg_crc_lost <= reg_crc_fail && reg_crc_pending && !reg_own_take;
      if (reg_crc_fail && (!reg_crc_pending || reg_own_take)) begin
        reg_crc_pending <= 1'b1;
        reg_crc_pending_table <= reg_crc_table;
      end else if (reg_own_take && reg_crc_pending) begin
        reg_crc_pending <= 1'b0;
      end
      if (reg_own_take && !reg_crc_pending) begin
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
  wire [          SOURCES-1:0] reg_req;
  wire [SOURCES*GBF_REC_W-1:0] reg_req_data;
  wire [        GBF_REC_W-1:0] reg_own_data;

  assign reg_own_data = reg_crc_pending ?
      {GBF_FT_TBL_CRC, 8'd0, reg_crc_pending_table, reg_evt_id, 16'd0} :
      {GBF_FT_TBL_DBE, 9'd0, reg_dbe_table, reg_evt_id, reg_dbe_addr_held[16*reg_dbe_table+:16]};

  assign reg_req = {
    hlth_rec_valid,
    reg_crc_pending || (reg_dbe_pending != 8'd0),
    cmp_rec_valid,
    reg_skid_count != 3'd0,
    das_rec_valid,
    win_rec_valid,
    lnk_rec_valid
  };

  assign reg_req_data = {
    hlth_rec_data,
    reg_own_data,
    cmp_rec_data,
    reg_skid_data[reg_skid_rd],
    das_rec_data,
    win_rec_data,
    lnk_rec_data
  };

  // Grant round robin from the source after the last grant
  reg     [  SOURCES-1:0] reg_last;
  wire    [  SOURCES-1:0] reg_upper = ~((reg_last << 1) -{{(SOURCES - 1) {1'b0}}, 1'b1});
  wire    [  SOURCES-1:0] reg_masked = reg_req & reg_upper;
  wire    [  SOURCES-1:0] reg_pick = (reg_masked != {SOURCES{1'b0}}) ? reg_masked : reg_req;
  wire    [  SOURCES-1:0] reg_rr_grant = reg_pick & (~reg_pick + {{(SOURCES - 1) {1'b0}}, 1'b1});
  wire    [  SOURCES-1:0] reg_seq_only = {{(SOURCES - SRC_SEQ - 1) {1'b0}}, 1'b1, {SRC_SEQ{1'b0}}};
  wire    [  SOURCES-1:0] reg_grant = reg_skid_urgent ? reg_seq_only : reg_rr_grant;
  reg     [GBF_REC_W-1:0] reg_grant_data;
  reg     [          3:0] reg_grant_unit;
  integer                 source;

  assign lnk_rec_ready  = reg_grant[SRC_LNK];
  assign win_rec_ready  = reg_grant[SRC_WIN];
  assign das_rec_ready  = reg_grant[SRC_DAS];
  assign cmp_rec_ready  = reg_grant[SRC_CMP];
  assign reg_skid_take  = reg_grant[SRC_SEQ];
  assign reg_own_take   = reg_grant[SRC_OWN];
  assign hlth_rec_ready = reg_grant[SRC_HLTH];

  always @(*) begin
    reg_grant_data = {GBF_REC_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      reg_grant_data = reg_grant_data |
          (reg_req_data[source*GBF_REC_W+:GBF_REC_W] & {GBF_REC_W{reg_grant[source]}});
    end
    case (1'b1)
      reg_grant[SRC_LNK]:  reg_grant_unit = GBF_UNIT_LNK;
      reg_grant[SRC_WIN]:  reg_grant_unit = GBF_UNIT_WIN;
      reg_grant[SRC_DAS]:  reg_grant_unit = GBF_UNIT_DAS;
      reg_grant[SRC_SEQ]:  reg_grant_unit = GBF_UNIT_SEQ;
      reg_grant[SRC_CMP]:  reg_grant_unit = GBF_UNIT_CMP;
      reg_grant[SRC_HLTH]: reg_grant_unit = GBF_UNIT_HLTH;
      default:             reg_grant_unit = GBF_UNIT_REG;
    endcase
  end

  // Register the granted record with its unit and volume
  reg        reg_push_s1;
  reg [63:0] reg_record_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_last <= {1'b1, {(SOURCES - 1) {1'b0}}};
      reg_push_s1 <= 1'b0;
      reg_record_s1 <= 64'd0;
    end else begin
      reg_push_s1 <= reg_req != {SOURCES{1'b0}};
      if (reg_req != {SOURCES{1'b0}}) begin
        reg_last <= reg_grant;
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
  wire                reg_lost_inc = reg_drop_go || reg_skid_lost || reg_crc_lost;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_wr_ptr <= {QUEUE_AW{1'b0}};
      reg_rd_ptr <= {QUEUE_AW{1'b0}};
      reg_count <= 6'd0;
      reg_lost <= 16'd0;
      reg_pushed <= 1'b0;
      reg_dropped <= 1'b0;
    end else begin
      if (reg_push_go) reg_wr_ptr <= reg_wr_ptr + {{(QUEUE_AW - 1) {1'b0}}, 1'b1};
      if (reg_pop_go) reg_rd_ptr <= reg_rd_ptr + {{(QUEUE_AW - 1) {1'b0}}, 1'b1};
      reg_count <= reg_count + {5'd0, reg_push_go} - {5'd0, reg_pop_go};
      if (reg_clear_lost) begin
        reg_lost <= {15'd0, reg_lost_inc};
      end else if (reg_lost_inc && reg_lost != LOST_MAX) begin
        reg_lost <= reg_lost + 16'd1;
      end
      reg_pushed  <= reg_push_go;
      reg_dropped <= reg_lost_inc;
    end
  end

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
