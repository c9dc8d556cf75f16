// Link receiver
`include "gbf_build.vh"

module gbf_lnk (
    input  wire                                    lnk_clk,
    input  wire                                    lnk_rst_n,
    input  wire [                  `GBF_PORTS-1:0] lnk_valid,
    input  wire [                  `GBF_PORTS-1:0] lnk_ctrl,
    input  wire [       `GBF_PORTS*`GBF_LNK_W-1:0] lnk_data,
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    seq_evt_start,
    input  wire                                    seq_evt_active,
    input  wire                                    seq_evt_abort,
    input  wire [               `GBF_EVT_ID_W-1:0] seq_evt_id,
    input  wire [                  `GBF_IDX_W-1:0] cfg_samples,
    input  wire [                 `GBF_SKEW_W-1:0] cfg_skew,
    output wire [                  `GBF_PORTS-1:0] lnk_wr_valid,
    output wire [                  `GBF_PORTS-1:0] lnk_wr_first,
    output wire [       `GBF_PORTS*`GBF_IDX_W-1:0] lnk_wr_index,
    output wire [`GBF_PORTS*`GBF_WORD_GROUP_W-1:0] lnk_wr_group,
    output wire [       `GBF_PORTS*`GBF_LNK_W-1:0] lnk_wr_data,
    output wire [                  `GBF_PORTS-1:0] lnk_slot_valid,
    output wire [                  `GBF_PORTS-1:0] lnk_slot_erase,
    output wire [      `GBF_PORTS*`GBF_SLOT_W-1:0] lnk_slot_index,
    output reg                                     lnk_lost,
    output wire                                    lnk_rec_valid,
    input  wire                                    lnk_rec_ready,
    output wire [                  `GBF_REC_W-1:0] lnk_rec_data,
    output wire [                `GBF_COUNT_W-1:0] lnk_rec_lost,
    input  wire [             `GBF_LINK_SEL_W-1:0] reg_link_sel,
    output reg  [            `GBF_LINK_STAT_W-1:0] lnk_stat_good,
    output reg  [            `GBF_LINK_STAT_W-1:0] lnk_stat_erased,
    output reg  [            `GBF_LINK_STAT_W-1:0] lnk_stat_dropped,
    output reg  [            `GBF_LINK_STAT_W-1:0] lnk_stat_late,
    output reg  [            `GBF_LINK_STAT_W-1:0] lnk_stat_hwm
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"

  localparam integer P = GBF_PORTS;
  localparam integer DATA_AW = 5;
  localparam integer HDR_AW = 4;
  localparam integer LEVEL_W = DATA_AW + 1;
  localparam integer LOST_NOW_W = 6;
  localparam [GBF_LNK_SLOTS_W-1:0] SLOT_ONE = 1;
  localparam [GBF_LNK_DL_W-1:0] DL_ONE = 1;
  localparam [GBF_LNK_DL_W-1:0] DL_START = 126;
  localparam [GBF_LNK_DL_W-1:0] DL_WRAP = 127;

  // Payload FIFO entry fields
  localparam integer E_HAS_DATA = GBF_LNK_W;
  localparam integer E_FIRST = E_HAS_DATA + 1;
  localparam integer E_LAST = E_FIRST + 1;
  localparam integer E_MALFORMED = E_LAST + 1;
  localparam integer E_LENGTH = E_MALFORMED + 1;
  localparam integer E_CRC = E_LENGTH + 1;
  localparam integer DATA_W = E_CRC + 1;

  // Header FIFO entry fields
  localparam integer H_SLOT = 0;
  localparam integer H_EVT = H_SLOT + GBF_SLOT_W;
  localparam integer H_BAD = H_EVT + GBF_EVT_ID_W;
  localparam integer HDR_W = H_BAD + 1;

  function [LEVEL_W-1:0] gray_to_binary;
    input [LEVEL_W-1:0] gray;
    integer bit_index;
    begin
      gray_to_binary[LEVEL_W-1] = gray[LEVEL_W-1];
      for (bit_index = LEVEL_W - 2; bit_index >= 0; bit_index = bit_index - 1)
      gray_to_binary[bit_index] = gray_to_binary[bit_index+1] ^ gray[bit_index];
    end
  endfunction

  // Link-side resets
  wire lnk_side_rst_n;
  wire lnk_core_rst_n;

  // Take the core reset on lnk_clk edges, as every reset from the other
  // domain. The receivers drop every word from the edge where it arrives
  // until the edge where it ends, and the high-water mark clears only while
  // lnk_clk runs.
  gbf_rst_cross u_lnk_rst_sync (
      .clk   (lnk_clk),
      .arst_n(lnk_rst_n),
      .srst_n(rst_n),
      .rst_n (lnk_side_rst_n)
  );

  gbf_rst_cross u_core_rst_sync (
      .clk   (lnk_clk),
      .arst_n(1'b1),
      .srst_n(rst_n),
      .rst_n (lnk_core_rst_n)
  );

  // SAMPLES is a multiple of 16, so its low bits are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GBF_LNK_SMP_W-1:0] lnk_samples_unused = cfg_samples[GBF_LNK_SMP_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // The ports follow an event from its trigger to the next one, past the
  // last window read, so that every slot is decided. A failed or aborted
  // event closes at once.
  reg lnk_evt_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_evt_open <= 1'b0;
    end else if (seq_evt_start) begin
      lnk_evt_open <= 1'b1;
    end else if (seq_evt_abort) begin
      lnk_evt_open <= 1'b0;
    end
  end

  // Deadline timer, frame j due at clock (j + 1) x 128 + SKEW of the event
  reg [GBF_LNK_SLOTS_W-1:0] lnk_slots;
  reg [   GBF_LNK_DL_W-1:0] lnk_dl_count;
  reg                       lnk_dl_fire;
  reg [GBF_LNK_SLOTS_W-1:0] lnk_dl_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_slots <= {GBF_LNK_SLOTS_W{1'b0}};
      lnk_dl_count <= {GBF_LNK_DL_W{1'b0}};
      lnk_dl_fire <= 1'b0;
      lnk_dl_slot <= {GBF_LNK_SLOTS_W{1'b0}};
    end else if (seq_evt_start) begin
      lnk_slots <= cfg_samples[GBF_IDX_W-1:GBF_LNK_SMP_W];
      lnk_dl_count <= {1'b0, cfg_skew} + DL_START;
      lnk_dl_fire <= 1'b0;
      lnk_dl_slot <= {GBF_LNK_SLOTS_W{1'b0}};
    end else if (lnk_evt_open) begin
      lnk_dl_count <= (lnk_dl_count == {GBF_LNK_DL_W{1'b0}}) ? DL_WRAP : lnk_dl_count - DL_ONE;
      lnk_dl_fire  <= (lnk_dl_count == DL_ONE) && (lnk_dl_slot < lnk_slots);
      if (lnk_dl_fire) lnk_dl_slot <= lnk_dl_slot + SLOT_ONE;
    end else begin
      lnk_dl_fire <= 1'b0;
    end
  end

  // Ports
  wire [               P-1:0] lnk_dl_erase;
  wire [               P-1:0] lnk_port_rec_valid;
  wire [     P*GBF_REC_W-1:0] lnk_port_rec_data;
  wire [                 P:0] lnk_rec_take;
  wire [               P-1:0] lnk_port_rec_lost;
  wire [P*GBF_LNK_STAT_W-1:0] lnk_good_flat;
  wire [P*GBF_LNK_STAT_W-1:0] lnk_erased_flat;
  wire [P*GBF_LNK_STAT_W-1:0] lnk_dropped_flat;
  wire [P*GBF_LNK_STAT_W-1:0] lnk_late_flat;
  wire [       P*LEVEL_W-1:0] lnk_hwm_flat;

  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port
      wire               lnk_data_push;
      wire [ DATA_W-1:0] lnk_data_in;
      wire               lnk_data_full;
      wire [LEVEL_W-1:0] lnk_wr_level;
      wire               lnk_data_pop;
      wire [ DATA_W-1:0] lnk_data_out;
      wire               lnk_data_empty;
      wire               lnk_hdr_push;
      wire [  HDR_W-1:0] lnk_hdr_in;
      wire               lnk_hdr_full;
      wire               lnk_hdr_pop;
      wire [  HDR_W-1:0] lnk_hdr_out;
      wire               lnk_hdr_empty;

      // The high-water mark is taken from the write side of the payload
      // FIFO, which sees the occupancy first.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LEVEL_W-1:0] lnk_rd_level;
      wire [   HDR_AW:0] lnk_hdr_wr_level;
      wire [   HDR_AW:0] lnk_hdr_rd_level;
      /* verilator lint_on UNUSEDSIGNAL */

      gbf_lnk_rx #(
          .PORT(p)
      ) u_rx (
          .lnk_clk             (lnk_clk),
          .lnk_rst_n           (lnk_side_rst_n),
          .lnk_valid           (lnk_valid[p]),
          .lnk_ctrl            (lnk_ctrl[p]),
          .lnk_data            (lnk_data[p*GBF_LNK_W+:GBF_LNK_W]),
          .lnk_data_full       (lnk_data_full),
          .lnk_hdr_full        (lnk_hdr_full),
          .lnk_data_push       (lnk_data_push),
          .lnk_hdr_push        (lnk_hdr_push),
          .lnk_out_data_s3     (lnk_data_in[GBF_LNK_W-1:0]),
          .lnk_out_has_data_s3 (lnk_data_in[E_HAS_DATA]),
          .lnk_out_first_s3    (lnk_data_in[E_FIRST]),
          .lnk_out_last_s3     (lnk_data_in[E_LAST]),
          .lnk_out_slot_s3     (lnk_hdr_in[H_SLOT+:GBF_SLOT_W]),
          .lnk_out_evt_s3      (lnk_hdr_in[H_EVT+:GBF_EVT_ID_W]),
          .lnk_out_hdr_bad_s3  (lnk_hdr_in[H_BAD]),
          .lnk_out_malformed_s3(lnk_data_in[E_MALFORMED]),
          .lnk_out_length_s3   (lnk_data_in[E_LENGTH]),
          .lnk_out_crc_s3      (lnk_data_in[E_CRC])
      );

      // The header fields would make a payload entry too wide for a 32-deep
      // FIFO of flops, so they cross beside it, one entry per frame, written
      // and read together with the frame's first payload entry. The raw
      // link reset goes to both FIFOs. Their write port opens two to three
      // lnk_clk edges after their read side leaves reset, which comes two to
      // three clk edges after lnk_rst_n rises, so a frame that starts in the
      // first clock after the rise pushes its first entry into an open port
      // with one lnk_clk edge to spare.
      gbf_afifo #(
          .WIDTH (DATA_W),
          .ADDR_W(DATA_AW)
      ) u_data_fifo (
          .wr_clk  (lnk_clk),
          .wr_rst_n(lnk_rst_n),
          .wr_en   (lnk_data_push),
          .wr_data (lnk_data_in),
          .wr_full (lnk_data_full),
          .wr_level(lnk_wr_level),
          .rd_clk  (clk),
          .rd_rst_n(rst_n),
          .rd_en   (lnk_data_pop),
          .rd_data (lnk_data_out),
          .rd_empty(lnk_data_empty),
          .rd_level(lnk_rd_level)
      );

      gbf_afifo #(
          .WIDTH (HDR_W),
          .ADDR_W(HDR_AW)
      ) u_hdr_fifo (
          .wr_clk  (lnk_clk),
          .wr_rst_n(lnk_rst_n),
          .wr_en   (lnk_hdr_push),
          .wr_data (lnk_hdr_in),
          .wr_full (lnk_hdr_full),
          .wr_level(lnk_hdr_wr_level),
          .rd_clk  (clk),
          .rd_rst_n(rst_n),
          .rd_en   (lnk_hdr_pop),
          .rd_data (lnk_hdr_out),
          .rd_empty(lnk_hdr_empty),
          .rd_level(lnk_hdr_rd_level)
      );

      gbf_lnk_port #(
          .PORT(p)
      ) u_port (
          .clk              (clk),
          .rst_n            (rst_n),
          .lnk_data_empty   (lnk_data_empty),
          .lnk_data_pop     (lnk_data_pop),
          .lnk_hdr_empty    (lnk_hdr_empty),
          .lnk_hdr_pop      (lnk_hdr_pop),
          .lnk_in_data      (lnk_data_out[GBF_LNK_W-1:0]),
          .lnk_in_has_data  (lnk_data_out[E_HAS_DATA]),
          .lnk_in_first     (lnk_data_out[E_FIRST]),
          .lnk_in_last      (lnk_data_out[E_LAST]),
          .lnk_in_slot      (lnk_hdr_out[H_SLOT+:GBF_SLOT_W]),
          .lnk_in_evt       (lnk_hdr_out[H_EVT+:GBF_EVT_ID_W]),
          .lnk_in_hdr_bad   (lnk_hdr_out[H_BAD]),
          .lnk_in_malformed (lnk_data_out[E_MALFORMED]),
          .lnk_in_length    (lnk_data_out[E_LENGTH]),
          .lnk_in_crc       (lnk_data_out[E_CRC]),
          .seq_evt_start    (seq_evt_start),
          .seq_evt_active   (seq_evt_active),
          .lnk_evt_open     (lnk_evt_open),
          .seq_evt_id       (seq_evt_id),
          .cfg_slots        (cfg_samples[GBF_IDX_W-1:GBF_LNK_SMP_W]),
          .lnk_slots        (lnk_slots),
          .lnk_dl_fire      (lnk_dl_fire),
          .lnk_dl_slot      (lnk_dl_slot),
          .lnk_wr_valid_s2  (lnk_wr_valid[p]),
          .lnk_wr_first_s2  (lnk_wr_first[p]),
          .lnk_wr_index_s2  (lnk_wr_index[p*GBF_IDX_W+:GBF_IDX_W]),
          .lnk_wr_group_s2  (lnk_wr_group[p*GBF_LNK_GROUP_W+:GBF_LNK_GROUP_W]),
          .lnk_wr_data_s2   (lnk_wr_data[p*GBF_LNK_W+:GBF_LNK_W]),
          .lnk_slot_valid_s2(lnk_slot_valid[p]),
          .lnk_slot_erase_s2(lnk_slot_erase[p]),
          .lnk_slot_index_s2(lnk_slot_index[p*GBF_SLOT_W+:GBF_SLOT_W]),
          .lnk_dl_erase_s2  (lnk_dl_erase[p]),
          .lnk_rec_valid    (lnk_port_rec_valid[p]),
          .lnk_rec_data     (lnk_port_rec_data[p*GBF_REC_W+:GBF_REC_W]),
          .lnk_rec_take     (lnk_rec_take[p]),
          .lnk_rec_lost     (lnk_port_rec_lost[p]),
          .lnk_count_good   (lnk_good_flat[p*GBF_LNK_STAT_W+:GBF_LNK_STAT_W]),
          .lnk_count_erased (lnk_erased_flat[p*GBF_LNK_STAT_W+:GBF_LNK_STAT_W]),
          .lnk_count_dropped(lnk_dropped_flat[p*GBF_LNK_STAT_W+:GBF_LNK_STAT_W]),
          .lnk_count_late   (lnk_late_flat[p*GBF_LNK_STAT_W+:GBF_LNK_STAT_W])
      );

      // High-water mark in the link domain, one step at a time so that its
      // Gray code crosses safely, cleared only by the core reset
      reg  [LEVEL_W-1:0] lnk_hwm;
      reg  [LEVEL_W-1:0] lnk_hwm_gray;
      wire [LEVEL_W-1:0] lnk_hwm_gray_core;
      wire [LEVEL_W-1:0] lnk_hwm_step = lnk_hwm + {{(LEVEL_W - 1) {1'b0}}, 1'b1};

      always @(posedge lnk_clk or negedge lnk_core_rst_n) begin
        if (!lnk_core_rst_n) begin
          lnk_hwm <= {LEVEL_W{1'b0}};
          lnk_hwm_gray <= {LEVEL_W{1'b0}};
        end else if (lnk_wr_level > lnk_hwm) begin
          lnk_hwm <= lnk_hwm_step;
          lnk_hwm_gray <= lnk_hwm_step ^ (lnk_hwm_step >> 1);
        end
      end

      gbf_sync2 #(
          .WIDTH      (LEVEL_W),
          .RESET_VALUE(0)
      ) u_hwm_sync (
          .clk  (clk),
          .rst_n(rst_n),
          .d    (lnk_hwm_gray),
          .q    (lnk_hwm_gray_core)
      );

      assign lnk_hwm_flat[p*LEVEL_W+:LEVEL_W] = gray_to_binary(lnk_hwm_gray_core);
    end
  endgenerate

  // Every port missed frame 0, so nothing of the event arrived. The
  // deadline pulses of frame 0 come once per event, so the loss does too.
  reg                  lnk_lost_rec_valid;
  reg  [GBF_REC_W-1:0] lnk_lost_rec_data;
  wire                 lnk_all_late = &lnk_dl_erase && (lnk_dl_slot == SLOT_ONE) && !seq_evt_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_lost <= 1'b0;
      lnk_lost_rec_valid <= 1'b0;
      lnk_lost_rec_data <= {GBF_REC_W{1'b0}};
    end else begin
      lnk_lost <= lnk_all_late;
      if (lnk_all_late) begin
        lnk_lost_rec_valid <= 1'b1;
        lnk_lost_rec_data <= {
          GBF_FT_PORTS_LOST, {GBF_LNK_REC_INDEX_W{1'b0}}, seq_evt_id, {GBF_LNK_REC_DETAIL_W{1'b0}}
        };
      end else if (lnk_rec_take[P]) begin
        lnk_lost_rec_valid <= 1'b0;
      end
    end
  end

  // Records
  gbf_lnk_rec #(
      .SOURCES(P + 1)
  ) u_rec (
      .clk          (clk),
      .rst_n        (rst_n),
      .lnk_req      ({lnk_lost_rec_valid, lnk_port_rec_valid}),
      .lnk_req_data ({lnk_lost_rec_data, lnk_port_rec_data}),
      .lnk_take     (lnk_rec_take),
      .lnk_rec_valid(lnk_rec_valid),
      .lnk_rec_ready(lnk_rec_ready),
      .lnk_rec_data (lnk_rec_data)
  );

  // Count the records dropped at the ports
  reg     [LOST_NOW_W-1:0] lnk_lost_now;
  integer                  lost_port;

  always @(*) begin
    lnk_lost_now = {LOST_NOW_W{1'b0}};
    for (lost_port = 0; lost_port < P; lost_port = lost_port + 1) begin
      lnk_lost_now = lnk_lost_now + {{(LOST_NOW_W - 1) {1'b0}}, lnk_port_rec_lost[lost_port]};
    end
  end

  gbf_sat_count #(
      .WIDTH (GBF_LNK_COUNT_W),
      .STEP_W(LOST_NOW_W)
  ) u_rec_lost (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .step (lnk_lost_now),
      .count(lnk_rec_lost)
  );

  // Counters of the selected port
  integer port;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_stat_good <= {GBF_LNK_STAT_W{1'b0}};
      lnk_stat_erased <= {GBF_LNK_STAT_W{1'b0}};
      lnk_stat_dropped <= {GBF_LNK_STAT_W{1'b0}};
      lnk_stat_late <= {GBF_LNK_STAT_W{1'b0}};
      lnk_stat_hwm <= {GBF_LNK_STAT_W{1'b0}};
    end else begin
      lnk_stat_good <= {GBF_LNK_STAT_W{1'b0}};
      lnk_stat_erased <= {GBF_LNK_STAT_W{1'b0}};
      lnk_stat_dropped <= {GBF_LNK_STAT_W{1'b0}};
      lnk_stat_late <= {GBF_LNK_STAT_W{1'b0}};
      lnk_stat_hwm <= {GBF_LNK_STAT_W{1'b0}};
      for (port = 0; port < P; port = port + 1) begin
        if (reg_link_sel == port[GBF_LNK_SEL_W-1:0]) begin
          lnk_stat_good <= lnk_good_flat[port*GBF_LNK_STAT_W+:GBF_LNK_STAT_W];
          lnk_stat_erased <= lnk_erased_flat[port*GBF_LNK_STAT_W+:GBF_LNK_STAT_W];
          lnk_stat_dropped <= lnk_dropped_flat[port*GBF_LNK_STAT_W+:GBF_LNK_STAT_W];
          lnk_stat_late <= lnk_late_flat[port*GBF_LNK_STAT_W+:GBF_LNK_STAT_W];
          lnk_stat_hwm <= {
            {(GBF_LNK_STAT_W - LEVEL_W) {1'b0}}, lnk_hwm_flat[port*LEVEL_W+:LEVEL_W]
          };
        end
      end
    end
  end

endmodule
