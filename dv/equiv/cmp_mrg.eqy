[options]
splitnets on
insbuf off

[gold]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_ASAP7_MACROS -I src/cmp_mrg_gold/rtl/include src/cmp_mrg_gold/rtl/cmp/gbf_cmp_mrg.v --top gbf_cmp_mrg
prep -top gbf_cmp_mrg
flatten
memory_map
opt_clean

[gate]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_ASAP7_MACROS -I src/cmp_mrg_gate/rtl/include src/cmp_mrg_gate/rtl/cmp/gbf_cmp_mrg.v --top gbf_cmp_mrg
prep -top gbf_cmp_mrg
flatten
memory_map
opt_clean

[match *]

[collect *]

[strategy pdr]
use sby
engine abc pdr
timeout 600
