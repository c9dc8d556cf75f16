+incdir+rtl/include
rtl/common/gbf_fifo.v
dv/checkers/gbf_fifo_checker.sv
dv/unit/fifo/tb_fifo.sv
