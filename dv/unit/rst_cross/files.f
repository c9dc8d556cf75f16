+incdir+rtl/include
rtl/common/gbf_rst_cross.v
dv/checkers/gbf_rst_cross_checker.sv
dv/unit/rst_cross/tb_rst_cross.sv
