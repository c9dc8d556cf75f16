// Sample window, erasure map and commit pointer
`include "gbf_build.vh"

module gbf_win (
    input  wire                                                clk,
    input  wire                                                rst_n,
    input  wire                                                seq_evt_start,
    input  wire [                           `GBF_EVT_ID_W-1:0] seq_evt_id,
    input  wire [                              `GBF_IDX_W-1:0] cfg_samples,
    input  wire [                              `GBF_PORTS-1:0] wgt_wr_valid,
    input  wire [                              `GBF_PORTS-1:0] wgt_wr_first,
    input  wire [                   `GBF_PORTS*`GBF_IDX_W-1:0] wgt_wr_index,
    input  wire [            `GBF_PORTS*`GBF_WORD_GROUP_W-1:0] wgt_wr_group,
    input  wire [`GBF_PORTS*`GBF_SMP_PER_WORD*`GBF_WSMP_W-1:0] wgt_wr_data,
    input  wire [                              `GBF_PORTS-1:0] lnk_slot_valid,
    input  wire [                              `GBF_PORTS-1:0] lnk_slot_erase,
    input  wire [                  `GBF_PORTS*`GBF_SLOT_W-1:0] lnk_slot_index,
    input  wire [                              `GBF_IDX_W-1:0] txd_lo_pending,
    input  wire                                                rxd_rd_valid,
    input  wire [               `GBF_N_CH*`GBF_RD_INDEX_W-1:0] rxd_rd_index,
    output wire [                  `GBF_N_CH*`GBF_WCODE_W-1:0] win_rd_data,
    output wire [                               `GBF_N_CH-1:0] win_rd_erased,
    output wire [                           `GBF_COMMIT_W-1:0] win_commit,
    output wire                                                win_overrun,
    output wire                                                win_rec_valid,
    input  wire                                                win_rec_ready,
    output wire [                              `GBF_REC_W-1:0] win_rec_data
);

  `include "gbf_params.vh"
  `include "gbf_formats.vh"
  `include "gbf_faults.vh"

  localparam integer P = GBF_PORTS;
  localparam integer IW = GBF_D_W + 1;
  localparam integer XW = GBF_IDX_W;
  localparam integer CW = `GBF_COMMIT_W;
  localparam integer GW = `GBF_WORD_GROUP_W;
  localparam integer DW = GBF_SMP_PER_WORD * GBF_WSMP_W;
  localparam integer CH = GBF_CH_PER_PORT;
  localparam integer SLOTS_W = `GBF_SLOTS_W;
  localparam integer MIN_IN = 16;
  localparam integer MIN_GROUPS = MIN_IN / 4;
  localparam [CW-1:0] DEPTH = GBF_D[CW-1:0];
  localparam integer GUARD_W = 4;
  localparam [GUARD_W-1:0] GUARD_CLOCKS = GBF_WGT_LATENCY[GUARD_W-1:0];
  localparam [GUARD_W-1:0] GUARD_ONE = 1;
  localparam [XW-1:0] NONE = {XW{1'b1}};
  localparam integer PORT_INDEX_W = GBF_REC_INDEX_W;

  // Drop words already inside gbf_wgt when an event starts, because they belong to the
  // previous event and would be checked against the new window.
  reg  [GUARD_W-1:0] win_guard_count;
  wire               win_guard = seq_evt_start || (win_guard_count != {GUARD_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_guard_count <= {GUARD_W{1'b0}};
    end else if (seq_evt_start) begin
      win_guard_count <= GUARD_CLOCKS;
    end else if (win_guard_count != {GUARD_W{1'b0}}) begin
      win_guard_count <= win_guard_count - GUARD_ONE;
    end
  end

  // Register the write limit
  reg [`GBF_COMMIT_W-1:0] win_limit_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_limit_s1 <= {CW{1'b0}};
    end else begin
      win_limit_s1 <= {1'b0, txd_lo_pending} + DEPTH;
    end
  end

  // Port slices
  wire [P*XW-1:0] win_pointer;
  wire [P-1:0] win_over_s2;
  wire [P*SLOTS_W-1:0] win_over_slot_s2;

  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port
      gbf_win_port u_port (
          .clk       (clk),
          .rst_n     (rst_n),
          .evt_start (seq_evt_start),
          .guard     (win_guard),
          .samples   (cfg_samples),
          .limit     (win_limit_s1),
          .wr_valid  (wgt_wr_valid[p]),
          .wr_first  (wgt_wr_first[p]),
          .wr_index  (wgt_wr_index[p*XW+:XW]),
          .wr_group  (wgt_wr_group[p*GW+:GW]),
          .wr_data   (wgt_wr_data[p*DW+:DW]),
          .slot_valid(lnk_slot_valid[p]),
          .slot_erase(lnk_slot_erase[p]),
          .slot_index(lnk_slot_index[p*GBF_SLOT_W+:GBF_SLOT_W]),
          .rd_valid  (rxd_rd_valid),
          .rd_index  (rxd_rd_index[p*CH*IW+:CH*IW]),
          .rd_data   (win_rd_data[p*CH*GBF_WCODE_W+:CH*GBF_WCODE_W]),
          .rd_erased (win_rd_erased[p*CH+:CH]),
          .pointer   (win_pointer[p*XW+:XW]),
          .over      (win_over_s2[p]),
          .over_slot (win_over_slot_s2[p*SLOTS_W+:SLOTS_W])
      );
    end
  endgenerate

  // Smaller of two pointers
  function [GBF_IDX_W-1:0] min2;
    input [GBF_IDX_W-1:0] a;
    input [GBF_IDX_W-1:0] b;
    begin
      min2 = (a < b) ? a : b;
    end
  endfunction

  // Minimum over the ports, four at a time, restarted with the event
  reg     [    MIN_IN*XW-1:0] win_min_in;
  reg     [MIN_GROUPS*XW-1:0] win_min_s1;
  reg     [    GBF_IDX_W-1:0] win_commit_s2;
  integer                     i;

  always @(*) begin
    for (i = 0; i < MIN_IN; i = i + 1) begin
      win_min_in[i*XW+:XW] = (i < P) ? win_pointer[(i%P)*XW+:XW] : NONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_min_s1 <= {MIN_GROUPS * XW{1'b0}};
      win_commit_s2 <= {XW{1'b0}};
    end else if (seq_evt_start) begin
      win_min_s1 <= {MIN_GROUPS * XW{1'b0}};
      win_commit_s2 <= {XW{1'b0}};
    end else begin
      for (i = 0; i < MIN_GROUPS; i = i + 1) begin
        win_min_s1[i*XW+:XW] <= min2(
            min2(
                win_min_in[(4*i)*XW+:XW], win_min_in[(4*i+1)*XW+:XW]
            ),
            min2(
                win_min_in[(4*i+2)*XW+:XW], win_min_in[(4*i+3)*XW+:XW])
        );
      end
      win_commit_s2 <= min2(
          min2(
              win_min_s1[0*XW+:XW], win_min_s1[1*XW+:XW]
          ),
          min2(
              win_min_s1[2*XW+:XW], win_min_s1[3*XW+:XW])
      );
    end
  end

  assign win_commit = {1'b0, win_commit_s2};

  // Lowest port with an overrun
  reg     [PORT_INDEX_W-1:0] win_over_port;
  reg     [     SLOTS_W-1:0] win_over_slot;
  integer                    q;

  always @(*) begin
    win_over_port = {PORT_INDEX_W{1'b0}};
    win_over_slot = {SLOTS_W{1'b0}};
    for (q = P - 1; q >= 0; q = q - 1) begin
      if (win_over_s2[q]) begin
        win_over_port = q[PORT_INDEX_W-1:0];
        win_over_slot = win_over_slot_s2[q*SLOTS_W+:SLOTS_W];
      end
    end
  end

  // Flag the first overrun of the event and queue its record
  wire win_over_any = |win_over_s2;
  reg win_over_seen;
  reg win_overrun_s3;
  reg win_rec_valid_r;
  reg [GBF_REC_W-1:0] win_rec_data_r;
  wire win_over_new = win_over_any && !win_over_seen && !seq_evt_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_over_seen   <= 1'b0;
      win_overrun_s3  <= 1'b0;
      win_rec_valid_r <= 1'b0;
      win_rec_data_r  <= {GBF_REC_W{1'b0}};
    end else begin
      win_overrun_s3 <= win_over_new;
      if (seq_evt_start) begin
        win_over_seen <= 1'b0;
      end else if (win_over_any) begin
        win_over_seen <= 1'b1;
      end
      if (win_over_new && (!win_rec_valid_r || win_rec_ready)) begin
        win_rec_valid_r <= 1'b1;
        win_rec_data_r <= {
          GBF_FT_OVERRUN,
          win_over_port,
          seq_evt_id,
          {(GBF_REC_DETAIL_W - SLOTS_W) {1'b0}},
          win_over_slot
        };
      end else if (win_rec_ready) begin
        win_rec_valid_r <= 1'b0;
      end
    end
  end

  assign win_overrun   = win_overrun_s3;
  assign win_rec_valid = win_rec_valid_r;
  assign win_rec_data  = win_rec_data_r;

endmodule
