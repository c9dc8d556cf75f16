// Live view checker binding

bind gbf_scv gbf_scv_chk #(
    .TWO_PLANES(TWO_PLANES)
) u_scv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tuser   (m_axis_tuser),
    .m_axis_tid     (m_axis_tid),
    .scv_busy       (scv_busy),
    .scv_fill_buf   (scv_fill_buf),
    .scv_conv_buf   (scv_conv_buf),
    .scv_issuing    (scv_issuing),
    .cap_az_we      (cap_az_we),
    .cap_el_we      (cap_el_we),
    .cap_wr_buf     (cap_wr_buf),
    .scv_rd_en      (scv_rd_en),
    .pix_valid      (pix_valid),
    .scv_fifo_count (scv_fifo_count),
    .seq_vol_start  (seq_vol_start),
    .seq_group_valid(seq_group_valid),
    .scv_grp_seen   (scv_grp_seen),
    .cmp_vol_done   (cmp_vol_done),
    .scv_chunk_hit  (scv_chunk_hit),
    .scv_chg_valid  (scv_chg_valid),
    .scv_look_valid (scv_look_valid),
    .scv_span_valid (scv_span_valid),
    .scv_dropped    (scv_dropped)
);
