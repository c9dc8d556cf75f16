+incdir+rtl/include
+define+GBF_CDC_LATE_EDGE
dv/tb/cdc/gbf_cdc_pkg.sv
dv/tb/cdc/gbf_sync2.sv
dv/tb/cdc/gbf_rst_sync.sv
dv/tb/cdc/gbf_rst_cross.sv
rtl/common/gbf_afifo.v
dv/checkers/gbf_rst_sync_checker.sv
dv/checkers/gbf_rst_cross_checker.sv
dv/checkers/gbf_afifo_checker.sv
dv/unit/afifo/afifo_harness.sv
dv/unit/afifo/tb_afifo.sv
