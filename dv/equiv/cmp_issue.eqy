[options]
splitnets on
insbuf off

[gold]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_ASAP7_MACROS -I src/cmp_issue_gold/rtl/include src/cmp_issue_gold/rtl/cmp/gbf_cmp_cpd_issue.v --top gbf_cmp_cpd_issue
prep -top gbf_cmp_cpd_issue
flatten
memory_map
opt_clean

[gate]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_ASAP7_MACROS -I src/cmp_issue_gate/rtl/include src/cmp_issue_gate/rtl/cmp/gbf_cmp_cpd_issue.v --top gbf_cmp_cpd_issue
prep -top gbf_cmp_cpd_issue
flatten
memory_map
opt_clean

[match *]

[collect *]

[strategy pdr]
use sby
engine abc pdr
timeout 600
