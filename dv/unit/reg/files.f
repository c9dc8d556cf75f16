+incdir+rtl/include
rtl/common/gbf_ram_1r1w_macro.v
rtl/common/gbf_ram_1r1w.v
rtl/common/gbf_sat_count.v
rtl/reg/gbf_reg_tbl.v
rtl/reg/gbf_reg_fault.v
rtl/reg/gbf_reg_cfg.v
rtl/reg/gbf_reg_lv.v
rtl/reg/gbf_reg_count.v
rtl/reg/gbf_reg.v
dv/checkers/gbf_reg_chk.sv
dv/checkers/gbf_reg_bind.sv
dv/unit/reg/tb_reg.sv
