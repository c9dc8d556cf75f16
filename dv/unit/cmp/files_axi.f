+incdir+rtl/include
+incdir+dv/unit/cmp
rtl/common/gbf_ram_1r1w_macro.v
rtl/common/gbf_ram_1r1w.v
rtl/cmp/gbf_cmp_axi.v
dv/checkers/gbf_ram_1r1w_checker.sv
dv/checkers/gbf_cmp_chk.sv
dv/unit/cmp/tb_cmp_bfm.sv
dv/unit/cmp/tb_cmp_axi.sv
