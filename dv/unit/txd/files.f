+incdir+rtl/include
+incdir+dv/unit/rxd
rtl/common/gbf_secded_enc.v
rtl/common/gbf_secded_dec.v
rtl/common/gbf_ram_1p.v
rtl/common/gbf_ram_1p_macro.v
rtl/common/gbf_tbl_ram.v
rtl/common/gbf_fifo.v
rtl/txd/gbf_txd_isqrt.v
rtl/txd/gbf_txd_tbl.v
rtl/txd/gbf_txd_gen.v
rtl/txd/gbf_txd.v
dv/checkers/gbf_tbl_ram_checker.sv
dv/checkers/gbf_fifo_checker.sv
dv/checkers/gbf_txd_chk.sv
dv/unit/txd/tb_txd.sv
