+incdir+rtl/include
dv/tb/cdc/gbf_cdc_pkg.sv
dv/tb/cdc/gbf_rst_sync.sv
dv/checkers/gbf_rst_sync_checker.sv
dv/unit/rst_sync/tb_rst_sync.sv
