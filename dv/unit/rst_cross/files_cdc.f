+incdir+rtl/include
+define+GBF_CDC_LATE_EDGE
dv/tb/cdc/gbf_cdc_pkg.sv
dv/tb/cdc/gbf_rst_cross.sv
dv/checkers/gbf_rst_cross_checker.sv
dv/unit/rst_cross/tb_rst_cross.sv
