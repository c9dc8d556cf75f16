+incdir+rtl/include
rtl/common/gbf_ram_1p_macro.v
rtl/common/gbf_ram_1p.v
rtl/common/gbf_ram_1r1w_macro.v
rtl/common/gbf_ram_1r1w.v
rtl/common/gbf_secded_enc.v
rtl/common/gbf_secded_dec.v
rtl/common/gbf_tbl_ram.v
rtl/common/gbf_fifo.v
rtl/common/gbf_sat_count.v
rtl/seq/gbf_seq_cfg.v
rtl/seq/gbf_seq_rec.v
rtl/seq/gbf_seq.v
dv/checkers/gbf_fifo_checker.sv
dv/checkers/gbf_seq_chk.sv
dv/checkers/gbf_seq_bind.sv
dv/unit/seq/tb_seq.sv
