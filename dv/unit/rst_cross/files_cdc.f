+incdir+rtl/include
dv/tb/cdc/gbf_cdc_pkg.sv
dv/tb/cdc/gbf_rst_cross.sv
dv/tb/cdc/gbf_rst_cross_checker.sv
dv/unit/rst_cross/tb_rst_cross.sv
