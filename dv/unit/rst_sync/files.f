+incdir+rtl/include
rtl/common/gbf_rst_sync.v
dv/checkers/gbf_rst_sync_checker.sv
dv/unit/rst_sync/tb_rst_sync.sv
