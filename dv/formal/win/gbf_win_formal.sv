// Window safety harness
`include "gbf_build.vh"

module gbf_win_formal (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              seq_evt_start,
    input wire [7:0]                        seq_evt_id,
    input wire [13:0]                       cfg_samples,
    input wire [`GBF_PORTS-1:0]             wgt_wr_valid,
    input wire [`GBF_PORTS-1:0]             wgt_wr_first,
    input wire [`GBF_PORTS*14-1:0]          wgt_wr_index,
    input wire [`GBF_PORTS*3-1:0]           wgt_wr_group,
    input wire [`GBF_PORTS*8*18-1:0]        wgt_wr_data,
    input wire [`GBF_PORTS-1:0]             lnk_slot_valid,
    input wire [`GBF_PORTS-1:0]             lnk_slot_erase,
    input wire [`GBF_PORTS*9-1:0]           lnk_slot_index,
    input wire [13:0]                       txd_lo_pending,
    input wire                              rxd_rd_valid,
    input wire [`GBF_N_CH*(`GBF_D_W+1)-1:0] rxd_rd_index,
    input wire                              win_rec_ready
);

`include "gbf_params.vh"

  localparam integer P = GBF_PORTS;
  localparam integer CH = GBF_CH_PER_PORT;
  localparam [14:0] DEPTH = GBF_D[14:0];

  // Unit under proof, outputs left open
  gbf_win u_win (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_evt_start (seq_evt_start),
      .seq_evt_id    (seq_evt_id),
      .cfg_samples   (cfg_samples),
      .wgt_wr_valid  (wgt_wr_valid),
      .wgt_wr_first  (wgt_wr_first),
      .wgt_wr_index  (wgt_wr_index),
      .wgt_wr_group  (wgt_wr_group),
      .wgt_wr_data   (wgt_wr_data),
      .lnk_slot_valid(lnk_slot_valid),
      .lnk_slot_erase(lnk_slot_erase),
      .lnk_slot_index(lnk_slot_index),
      .txd_lo_pending(txd_lo_pending),
      .rxd_rd_valid  (rxd_rd_valid),
      .rxd_rd_index  (rxd_rd_index),
      .win_rd_data   (),
      .win_rd_erased (),
      .win_commit    (),
      .win_overrun   (),
      .win_rec_valid (),
      .win_rec_ready (win_rec_ready),
      .win_rec_data  ()
  );

  // Reset in the first clock only
  reg        started = 1'b0;
  reg        past_start = 1'b0;
  reg [13:0] past_lo = 14'd0;

  always @(posedge clk) begin
    started <= 1'b1;
    past_start <= seq_evt_start;
    past_lo <= txd_lo_pending;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Input rule: lo_pending falls only in the clock after an event start
  always @(*) begin
    if (started && !past_start) assume (txd_lo_pending >= past_lo);
  end

  // Every bank write is below lo_pending + D
  genvar p;
  genvar c;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port_chk
      wire [13:0] index = u_win.g_port[p].u_port.win_wr_index_s1;
      wire [8:0]  slot = u_win.g_port[p].u_port.win_slot_index_s1;
      wire        map_set = u_win.g_port[p].u_port.win_slot_valid_s1 &&
          u_win.g_port[p].u_port.win_slot_erase_s1 && u_win.g_port[p].u_port.win_slot_ok_s1;

      // Every erasure is of a slot below lo_pending + D
      always @(*) begin
        if (rst_n && map_set) assert ({2'b00, slot, 4'hF} < {1'b0, txd_lo_pending} + DEPTH);
      end

      for (c = 0; c < CH; c = c + 1) begin : g_bank_chk
        wire bank_write = u_win.g_port[p].u_port.g_bank[c].u_bank.wr_en;

        always @(*) begin
          if (rst_n && bank_write) assert ({1'b0, index} < {1'b0, txd_lo_pending} + DEPTH);
          if (rst_n) cover (bank_write && {1'b0, index} == {1'b0, txd_lo_pending} + DEPTH - 15'd1);
        end
      end
    end
  endgenerate

endmodule
