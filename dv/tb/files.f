-f rtl/gbf_sim.f
+incdir+dv/tb
dv/checkers/gbf_afifo_checker.sv
dv/checkers/gbf_fifo_checker.sv
dv/checkers/gbf_cmp_chk.sv
dv/checkers/gbf_das_chk.sv
dv/checkers/gbf_das_bind.sv
dv/checkers/gbf_env_chk.sv
dv/checkers/gbf_env_bind.sv
dv/checkers/gbf_lnk_rx_stream.sv
dv/checkers/gbf_lnk_chk.sv
dv/checkers/gbf_hlth_chk.sv
dv/checkers/gbf_hlth_port_chk.sv
dv/checkers/gbf_ram_1p_checker.sv
dv/checkers/gbf_ram_1r1w_checker.sv
dv/checkers/gbf_ram_win_checker.sv
dv/checkers/gbf_reg_chk.sv
dv/checkers/gbf_reg_bind.sv
dv/checkers/gbf_rst_sync_checker.sv
dv/checkers/gbf_rst_cross_checker.sv
dv/checkers/gbf_rxd_chk.sv
dv/checkers/gbf_scv_chk.sv
dv/checkers/gbf_scv_bind.sv
dv/checkers/gbf_secded_dec_checker.sv
dv/checkers/gbf_seq_chk.sv
dv/checkers/gbf_seq_bind.sv
dv/checkers/gbf_tbl_ram_checker.sv
dv/checkers/gbf_txd_chk.sv
dv/checkers/gbf_wgt_chk.sv
dv/checkers/gbf_win_chk.sv
dv/tb/tb_pkg.sv
dv/tb/tb_link_phy.sv
dv/tb/tb_trigger.sv
dv/tb/tb_axil_host.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_axil_regs.sv
dv/tb/tb_selftest.sv
dv/tb/tb_ram_inject.sv
dv/tb/tb_top.sv
