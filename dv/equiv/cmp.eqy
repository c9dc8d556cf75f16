[options]
splitnets on
insbuf off

[gold]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_ASAP7_MACROS -I src/cmp_gold/rtl/include --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64 --blackboxed-module gbf_cmp_cpd src/cmp_gold/rtl/common/macros/fakeregfile_32x46.v src/cmp_gold/rtl/common/macros/fakeregfile_64x64.v src/cmp_gold/rtl/common/macros/fakeregfile_128x64.v src/cmp_gold/rtl/common/gbf_ram_1r1w_macro.v src/cmp_gold/rtl/common/gbf_ram_1r1w.v src/cmp_gold/rtl/common/gbf_fifo.v src/cmp_gold/rtl/cmp/gbf_cmp_in.v src/cmp_gold/rtl/cmp/gbf_cmp_wr.v src/cmp_gold/rtl/cmp/gbf_cmp_axi.v src/cmp_gold/rtl/cmp/gbf_cmp_mrg.v src/cmp_gold/rtl/cmp/gbf_cmp_cpd_issue.v src/cmp_gold/rtl/cmp/gbf_cmp_cpd_write.v src/cmp_gold/rtl/cmp/gbf_cmp_cpd.v src/cmp_gold/rtl/cmp/gbf_cmp.v --top gbf_cmp
prep -top gbf_cmp
flatten
memory_map
opt_clean

[gate]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_ASAP7_MACROS -I src/cmp_gate/rtl/include --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64 --blackboxed-module gbf_cmp_cpd src/cmp_gate/rtl/common/macros/fakeregfile_32x46.v src/cmp_gate/rtl/common/macros/fakeregfile_64x64.v src/cmp_gate/rtl/common/macros/fakeregfile_128x64.v src/cmp_gate/rtl/common/gbf_ram_1r1w_macro.v src/cmp_gate/rtl/common/gbf_ram_1r1w.v src/cmp_gate/rtl/common/gbf_fifo.v src/cmp_gate/rtl/cmp/gbf_cmp_in.v src/cmp_gate/rtl/cmp/gbf_cmp_wr.v src/cmp_gate/rtl/cmp/gbf_cmp_axi.v src/cmp_gate/rtl/cmp/gbf_cmp_mrg.v src/cmp_gate/rtl/cmp/gbf_cmp_cpd_issue.v src/cmp_gate/rtl/cmp/gbf_cmp_cpd_write.v src/cmp_gate/rtl/cmp/gbf_cmp_cpd.v src/cmp_gate/rtl/cmp/gbf_cmp.v --top gbf_cmp
prep -top gbf_cmp
flatten
memory_map
opt_clean

[match *]

[collect *]

[strategy pdr]
use sby
engine abc pdr
timeout 600
