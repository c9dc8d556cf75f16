// Reset fault miter of gbf_lnk
`include "gbf_build.vh"

module rstfault_lnk (
    input wire lnk_clk,
    input wire lnk_rst_n,
    input wire [`GBF_PORTS-1:0] lnk_valid,
    input wire [`GBF_PORTS-1:0] lnk_ctrl,
    input wire [`GBF_PORTS*`GBF_LNK_W-1:0] lnk_data,
    input wire clk,
    input wire rst_n,
    input wire seq_evt_start,
    input wire seq_evt_active,
    input wire seq_evt_abort,
    input wire [`GBF_EVT_ID_W-1:0] seq_evt_id,
    input wire [`GBF_IDX_W-1:0] cfg_samples,
    input wire [`GBF_SKEW_W-1:0] cfg_skew,
    input wire lnk_rec_ready,
    input wire [`GBF_LINK_SEL_W-1:0] reg_link_sel
);

  wire [`GBF_PORTS-1:0] good_lnk_wr_valid;
  wire [`GBF_PORTS-1:0] fault_lnk_wr_valid;
  wire [`GBF_PORTS-1:0] good_lnk_wr_first;
  wire [`GBF_PORTS-1:0] fault_lnk_wr_first;
  wire [`GBF_PORTS*`GBF_IDX_W-1:0] good_lnk_wr_index;
  wire [`GBF_PORTS*`GBF_IDX_W-1:0] fault_lnk_wr_index;
  wire [`GBF_PORTS*`GBF_WORD_GROUP_W-1:0] good_lnk_wr_group;
  wire [`GBF_PORTS*`GBF_WORD_GROUP_W-1:0] fault_lnk_wr_group;
  wire [`GBF_PORTS*`GBF_LNK_W-1:0] good_lnk_wr_data;
  wire [`GBF_PORTS*`GBF_LNK_W-1:0] fault_lnk_wr_data;
  wire [`GBF_PORTS-1:0] good_lnk_slot_valid;
  wire [`GBF_PORTS-1:0] fault_lnk_slot_valid;
  wire [`GBF_PORTS-1:0] good_lnk_slot_erase;
  wire [`GBF_PORTS-1:0] fault_lnk_slot_erase;
  wire [`GBF_PORTS*`GBF_SLOT_W-1:0] good_lnk_slot_index;
  wire [`GBF_PORTS*`GBF_SLOT_W-1:0] fault_lnk_slot_index;
  wire good_lnk_lost;
  wire fault_lnk_lost;
  wire good_lnk_rec_valid;
  wire fault_lnk_rec_valid;
  wire [`GBF_REC_W-1:0] good_lnk_rec_data;
  wire [`GBF_REC_W-1:0] fault_lnk_rec_data;
  wire [`GBF_COUNT_W-1:0] good_lnk_rec_lost;
  wire [`GBF_COUNT_W-1:0] fault_lnk_rec_lost;
  wire [`GBF_LINK_STAT_W-1:0] good_lnk_stat_good;
  wire [`GBF_LINK_STAT_W-1:0] fault_lnk_stat_good;
  wire [`GBF_LINK_STAT_W-1:0] good_lnk_stat_erased;
  wire [`GBF_LINK_STAT_W-1:0] fault_lnk_stat_erased;
  wire [`GBF_LINK_STAT_W-1:0] good_lnk_stat_dropped;
  wire [`GBF_LINK_STAT_W-1:0] fault_lnk_stat_dropped;
  wire [`GBF_LINK_STAT_W-1:0] good_lnk_stat_late;
  wire [`GBF_LINK_STAT_W-1:0] fault_lnk_stat_late;
  wire [`GBF_LINK_STAT_W-1:0] good_lnk_stat_hwm;
  wire [`GBF_LINK_STAT_W-1:0] fault_lnk_stat_hwm;

  // Unit as built
  gbf_lnk good (
      .*,
      .lnk_wr_valid(good_lnk_wr_valid),
      .lnk_wr_first(good_lnk_wr_first),
      .lnk_wr_index(good_lnk_wr_index),
      .lnk_wr_group(good_lnk_wr_group),
      .lnk_wr_data(good_lnk_wr_data),
      .lnk_slot_valid(good_lnk_slot_valid),
      .lnk_slot_erase(good_lnk_slot_erase),
      .lnk_slot_index(good_lnk_slot_index),
      .lnk_lost(good_lnk_lost),
      .lnk_rec_valid(good_lnk_rec_valid),
      .lnk_rec_data(good_lnk_rec_data),
      .lnk_rec_lost(good_lnk_rec_lost),
      .lnk_stat_good(good_lnk_stat_good),
      .lnk_stat_erased(good_lnk_stat_erased),
      .lnk_stat_dropped(good_lnk_stat_dropped),
      .lnk_stat_late(good_lnk_stat_late),
      .lnk_stat_hwm(good_lnk_stat_hwm)
  );

  // Planted copy
  gbf_lnk_fault fault (
      .*,
      .lnk_wr_valid(fault_lnk_wr_valid),
      .lnk_wr_first(fault_lnk_wr_first),
      .lnk_wr_index(fault_lnk_wr_index),
      .lnk_wr_group(fault_lnk_wr_group),
      .lnk_wr_data(fault_lnk_wr_data),
      .lnk_slot_valid(fault_lnk_slot_valid),
      .lnk_slot_erase(fault_lnk_slot_erase),
      .lnk_slot_index(fault_lnk_slot_index),
      .lnk_lost(fault_lnk_lost),
      .lnk_rec_valid(fault_lnk_rec_valid),
      .lnk_rec_data(fault_lnk_rec_data),
      .lnk_rec_lost(fault_lnk_rec_lost),
      .lnk_stat_good(fault_lnk_stat_good),
      .lnk_stat_erased(fault_lnk_stat_erased),
      .lnk_stat_dropped(fault_lnk_stat_dropped),
      .lnk_stat_late(fault_lnk_stat_late),
      .lnk_stat_hwm(fault_lnk_stat_hwm)
  );

  // Start in reset, then reset at will
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Compare the ports
  always @(*) begin
    assert (good_lnk_wr_valid == fault_lnk_wr_valid);
    assert (good_lnk_wr_first == fault_lnk_wr_first);
    assert (good_lnk_wr_index == fault_lnk_wr_index);
    assert (good_lnk_wr_group == fault_lnk_wr_group);
    assert (good_lnk_wr_data == fault_lnk_wr_data);
    assert (good_lnk_slot_valid == fault_lnk_slot_valid);
    assert (good_lnk_slot_erase == fault_lnk_slot_erase);
    assert (good_lnk_slot_index == fault_lnk_slot_index);
    assert (good_lnk_lost == fault_lnk_lost);
    assert (good_lnk_rec_valid == fault_lnk_rec_valid);
    assert (good_lnk_rec_data == fault_lnk_rec_data);
    assert (good_lnk_rec_lost == fault_lnk_rec_lost);
    assert (good_lnk_stat_good == fault_lnk_stat_good);
    assert (good_lnk_stat_erased == fault_lnk_stat_erased);
    assert (good_lnk_stat_dropped == fault_lnk_stat_dropped);
    assert (good_lnk_stat_late == fault_lnk_stat_late);
    assert (good_lnk_stat_hwm == fault_lnk_stat_hwm);
  end

  // Give both copies the same FIFO read data and levels. The FIFO outputs
  // and the link-domain high-water mark are cut, so that the core domain
  // sees any sequence the link domain could send at any clock ratio, the
  // same one in both copies.
  always @(*) begin
    assume (good.g_port[0].lnk_data_out == fault.g_port[0].lnk_data_out);
    assume (good.g_port[0].lnk_data_empty == fault.g_port[0].lnk_data_empty);
    assume (good.g_port[0].lnk_hdr_out == fault.g_port[0].lnk_hdr_out);
    assume (good.g_port[0].lnk_hdr_empty == fault.g_port[0].lnk_hdr_empty);
    assume (good.g_port[0].lnk_hwm_gray == fault.g_port[0].lnk_hwm_gray);
    assert (good.g_port[0].lnk_data_pop == fault.g_port[0].lnk_data_pop);
    assert (good.g_port[0].lnk_hdr_pop == fault.g_port[0].lnk_hdr_pop);
  end

  // Compare the event flag, its deadline timer and the frame flag once an
  // event has given the ports any slot. Until then no deadline fires.
  always @(*) begin
    if (good.lnk_slots != 0) begin
      assert (good.lnk_evt_open == fault.lnk_evt_open);
      assert (good.lnk_dl_count == fault.lnk_dl_count);
      assert (good.g_port[0].u_port.lnk_frame_in_event ==
              fault.g_port[0].u_port.lnk_frame_in_event);
    end else begin
      assert (!good.lnk_dl_fire);
    end
  end

`ifndef RSTFAULT_LIST
  `include "rstfault_state.vh"
`endif

endmodule
