[options]
splitnets off

[gold]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -I src/scv_map_gold/rtl/include src/scv_map_gold/rtl/scv/gbf_scv_map.v --top gbf_scv_map
prep -top gbf_scv_map
flatten
memory_map
opt_clean

[gate]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -I src/scv_map_gate/rtl/include src/scv_map_gate/rtl/scv/gbf_scv_map.v --top gbf_scv_map
prep -top gbf_scv_map
flatten
memory_map
opt_clean

[collect *]

[strategy pdr]
use sby
engine abc pdr
timeout 600
