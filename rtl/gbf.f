+incdir+rtl/include
rtl/common/gbf_afifo.v
rtl/common/gbf_fifo.v
rtl/common/gbf_ram_1p.v
rtl/common/gbf_ram_1p_macro.v
rtl/common/gbf_ram_1r1w.v
rtl/common/gbf_ram_1r1w_macro.v
rtl/common/gbf_ram_win.v
rtl/common/gbf_rst_cross.v
rtl/common/gbf_rst_sync.v
rtl/common/gbf_sat_count.v
rtl/common/gbf_secded_dec.v
rtl/common/gbf_secded_enc.v
rtl/common/gbf_sync2.v
rtl/common/gbf_tbl_ram.v
rtl/lnk/gbf_lnk.v
rtl/lnk/gbf_lnk_port.v
rtl/lnk/gbf_lnk_rec.v
rtl/lnk/gbf_lnk_rx.v
rtl/wgt/gbf_wgt.v
rtl/wgt/gbf_wgt_port.v
rtl/win/gbf_win.v
rtl/win/gbf_win_port.v
rtl/txd/gbf_txd.v
rtl/txd/gbf_txd_gen.v
rtl/txd/gbf_txd_isqrt.v
rtl/txd/gbf_txd_tbl.v
rtl/rxd/gbf_rxd.v
rtl/rxd/gbf_rxd_ap.v
rtl/rxd/gbf_rxd_ref.v
rtl/das/gbf_das.v
rtl/das/gbf_das_norm.v
rtl/das/gbf_das_rec.v
rtl/das/gbf_das_recip.v
rtl/das/gbf_das_tree.v
rtl/env/gbf_env.v
rtl/env/gbf_env_fir.v
rtl/env/gbf_env_log.v
rtl/env/gbf_env_log2.v
rtl/seq/gbf_seq.v
rtl/seq/gbf_seq_cfg.v
rtl/seq/gbf_seq_rec.v
rtl/reg/gbf_reg.v
rtl/reg/gbf_reg_cfg.v
rtl/reg/gbf_reg_fault.v
rtl/reg/gbf_reg_tbl.v
rtl/reg/gbf_reg_lv.v
rtl/reg/gbf_reg_count.v
rtl/cmp/gbf_cmp.v
rtl/cmp/gbf_cmp_axi.v
rtl/cmp/gbf_cmp_cpd.v
rtl/cmp/gbf_cmp_cpd_write.v
rtl/cmp/gbf_cmp_cpd_issue.v
rtl/cmp/gbf_cmp_mrg.v
rtl/cmp/gbf_cmp_in.v
rtl/cmp/gbf_cmp_wr.v
rtl/hlth/gbf_hlth.v
rtl/hlth/gbf_hlth_port.v
rtl/hlth/gbf_hlth_rec.v
rtl/scv/gbf_scv_cap.v
rtl/scv/gbf_scv_plane.v
rtl/scv/gbf_scv_map.v
rtl/scv/gbf_scv_interp.v
rtl/scv/gbf_scv.v
rtl/top/gbf_top.v
