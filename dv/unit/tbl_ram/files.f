+incdir+rtl/include
rtl/common/gbf_secded_enc.v
rtl/common/gbf_secded_dec.v
rtl/common/gbf_ram_1p.v
rtl/common/gbf_tbl_ram.v
dv/checkers/gbf_secded_dec_checker.sv
dv/checkers/gbf_ram_1p_checker.sv
dv/checkers/gbf_tbl_ram_checker.sv
dv/unit/tbl_ram/tbl_ram_harness.sv
dv/unit/tbl_ram/tb_tbl_ram.sv
