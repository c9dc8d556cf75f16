+incdir+rtl/include
rtl/common/gbf_sync2.v
rtl/common/gbf_rst_sync.v
rtl/common/gbf_rst_cross.v
rtl/common/gbf_afifo.v
dv/checkers/gbf_rst_sync_checker.sv
dv/checkers/gbf_rst_cross_checker.sv
dv/checkers/gbf_afifo_checker.sv
dv/unit/afifo/afifo_harness.sv
dv/unit/afifo/tb_afifo.sv
