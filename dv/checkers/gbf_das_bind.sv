// Delay-and-sum checker binding

bind gbf_das gbf_das_chk u_das_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_evt_start    (seq_evt_start),
    .rxd_rd_valid     (rxd_rd_valid),
    .rxd_fp_nappe     (rxd_fp_nappe),
    .rxd_fp_line      (rxd_fp_line),
    .rxd_fp_evt_id    (rxd_fp_evt_id),
    .rxd_fp_first     (rxd_fp_first),
    .rxd_fp_last      (rxd_fp_last),
    .das_fp_valid     (das_fp_valid),
    .das_fp_value     (das_fp_value),
    .das_fp_empty     (das_fp_empty),
    .das_fp_ninc      (das_fp_ninc),
    .das_fp_nappe     (das_fp_nappe),
    .das_fp_line      (das_fp_line),
    .das_fp_evt_id    (das_fp_evt_id),
    .das_fp_first     (das_fp_first),
    .das_fp_last      (das_fp_last),
    .das_rec_valid    (das_rec_valid),
    .das_rec_ready    (das_rec_ready),
    .das_rec_data     (das_rec_data),
    .das_win_sbe_count(das_win_sbe_count),
    .das_win_dbe_count(das_win_dbe_count),
    .das_empty_count  (das_empty_count)
);
