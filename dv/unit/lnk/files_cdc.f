+incdir+rtl/include
+define+GBF_CDC_LATE_EDGE
dv/tb/cdc/gbf_cdc_pkg.sv
dv/tb/cdc/gbf_rst_sync.sv
dv/tb/cdc/gbf_rst_cross.sv
dv/tb/cdc/gbf_sync2.sv
rtl/common/gbf_afifo.v
rtl/common/gbf_fifo.v
rtl/common/gbf_sat_count.v
rtl/lnk/gbf_lnk_rx.v
rtl/lnk/gbf_lnk_port.v
rtl/lnk/gbf_lnk_rec.v
rtl/lnk/gbf_lnk.v
dv/checkers/gbf_rst_sync_checker.sv
dv/checkers/gbf_rst_cross_checker.sv
dv/checkers/gbf_afifo_checker.sv
dv/checkers/gbf_fifo_checker.sv
dv/checkers/gbf_lnk_rx_stream.sv
dv/checkers/gbf_lnk_chk.sv
dv/unit/lnk/tb_lnk.sv
