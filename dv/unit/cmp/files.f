+incdir+rtl/include
+incdir+dv/unit/cmp
rtl/common/gbf_ram_1r1w_macro.v
rtl/common/gbf_ram_1r1w.v
rtl/common/gbf_fifo.v
rtl/cmp/gbf_cmp_in.v
rtl/cmp/gbf_cmp_wr.v
rtl/cmp/gbf_cmp_axi.v
rtl/cmp/gbf_cmp_mrg.v
rtl/cmp/gbf_cmp_cpd.v
rtl/cmp/gbf_cmp_cpd_write.v
rtl/cmp/gbf_cmp_cpd_issue.v
rtl/cmp/gbf_cmp.v
dv/checkers/gbf_ram_1r1w_checker.sv
dv/checkers/gbf_fifo_checker.sv
dv/checkers/gbf_cmp_chk.sv
dv/unit/cmp/tb_cmp_bfm.sv
dv/unit/cmp/tb_cmp.sv
