+incdir+rtl/include
rtl/common/gbf_secded_enc.v
rtl/common/gbf_secded_dec.v
rtl/common/gbf_sat_count.v
rtl/das/gbf_das_tree.v
rtl/das/gbf_das_recip.v
rtl/das/gbf_das_norm.v
rtl/das/gbf_das_rec.v
rtl/das/gbf_das.v
dv/checkers/gbf_das_chk.sv
dv/checkers/gbf_das_bind.sv
dv/unit/das/tb_das.sv
