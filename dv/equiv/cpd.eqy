[options]
splitnets on
insbuf off

[gold]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_ASAP7_MACROS -I src/cpd_gold/rtl/include --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64 src/cpd_gold/rtl/common/macros/fakeregfile_32x46.v src/cpd_gold/rtl/common/macros/fakeregfile_64x64.v src/cpd_gold/rtl/common/macros/fakeregfile_128x64.v src/cpd_gold/rtl/common/gbf_ram_1r1w_macro.v src/cpd_gold/rtl/common/gbf_ram_1r1w.v src/cpd_gold/rtl/cmp/gbf_cmp_mrg.v src/cpd_gold/rtl/cmp/gbf_cmp_cpd.v --top gbf_cmp_cpd
prep -top gbf_cmp_cpd
flatten
memory_map
opt_clean

[gate]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_ASAP7_MACROS -I src/cpd_gate/rtl/include --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64 src/cpd_gate/rtl/common/macros/fakeregfile_32x46.v src/cpd_gate/rtl/common/macros/fakeregfile_64x64.v src/cpd_gate/rtl/common/macros/fakeregfile_128x64.v src/cpd_gate/rtl/common/gbf_ram_1r1w_macro.v src/cpd_gate/rtl/common/gbf_ram_1r1w.v src/cpd_gate/rtl/cmp/gbf_cmp_mrg.v src/cpd_gate/rtl/cmp/gbf_cmp_cpd_issue.v src/cpd_gate/rtl/cmp/gbf_cmp_cpd_write.v src/cpd_gate/rtl/cmp/gbf_cmp_cpd.v --top gbf_cmp_cpd
prep -top gbf_cmp_cpd
flatten
memory_map
opt_clean

[match *]
nodefault
final-gold-match *
final-gold-match cpd_* u_issue.cpd_\1
final-gold-match cpd_* u_write.cpd_\1
final-gold-match u_buf_ram.*.u_macro u_write.u_buf_ram.\1.u_macro

[collect *]

[strategy pdr]
use sby
engine abc pdr
timeout 600
