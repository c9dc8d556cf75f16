+incdir+rtl/include
rtl/common/gbf_ram_1r1w_macro.v
rtl/common/gbf_ram_1r1w.v
rtl/env/gbf_env_log2.v
rtl/env/gbf_env_fir.v
rtl/env/gbf_env_log.v
rtl/env/gbf_env.v
dv/checkers/gbf_env_chk.sv
dv/checkers/gbf_env_bind.sv
dv/unit/env/tb_env.sv
