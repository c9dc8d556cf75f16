+incdir+rtl/include
rtl/common/gbf_secded_enc.v
rtl/common/gbf_secded_dec.v
dv/checkers/gbf_secded_dec_checker.sv
dv/unit/secded/secded_harness.sv
dv/unit/secded/tb_secded.sv
