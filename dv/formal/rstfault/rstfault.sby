[tasks]
f14_read
f16_read

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
f14_read: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 gbf_ram_1r1w.v gbf_ram_1r1w_macro.v gbf_fifo.v gbf_cmp_cpd_issue.v gbf_cmp_mrg.v gbf_cmp_cpd_write.v gbf_cmp_cpd.v rstfault_cpd_read.sv --top rstfault_cpd_read
f16_read: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 gbf_ram_1r1w.v gbf_ram_1r1w_macro.v gbf_fifo.v gbf_sat_count.v gbf_scv_map.v gbf_scv_interp.v gbf_scv_cap.v gbf_scv_plane.v gbf_scv.v rstfault_scv_tag.sv --top rstfault_scv_tag
prep
# Cut the read data of every RAM wrapper
cutpoint w:*.g_behavioural.rd_data_s1
opt_clean

[files]
../../../rtl/include/gbf_build.vh
../../../rtl/include/gbf_params.vh
../../../rtl/include/gbf_formats.vh
../../../rtl/include/gbf_faults.vh
../../../rtl/include/gbf_regs.vh
../../../rtl/common/gbf_ram_1r1w.v
../../../rtl/common/gbf_ram_1r1w_macro.v
../../../rtl/common/gbf_fifo.v
../../../rtl/common/gbf_sat_count.v
../../../rtl/cmp/gbf_cmp_cpd_issue.v
../../../rtl/cmp/gbf_cmp_mrg.v
../../../rtl/cmp/gbf_cmp_cpd_write.v
../../../rtl/cmp/gbf_cmp_cpd.v
../../../rtl/scv/gbf_scv_map.v
../../../rtl/scv/gbf_scv_interp.v
../../../rtl/scv/gbf_scv_cap.v
../../../rtl/scv/gbf_scv_plane.v
../../../rtl/scv/gbf_scv.v
rstfault_cpd_read.sv
rstfault_scv_tag.sv
