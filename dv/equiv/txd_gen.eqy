[options]
splitnets on

[gold]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -I src/txd_gen_gold/rtl/include src/txd_gen_gold/rtl/txd/gbf_txd_isqrt.v src/txd_gen_gold/rtl/txd/gbf_txd_gen.v --top gbf_txd_gen
prep -top gbf_txd_gen
flatten
memory_map
opt_clean

[gate]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -I src/txd_gen_gate/rtl/include src/txd_gen_gate/rtl/txd/gbf_txd_isqrt.v src/txd_gen_gate/rtl/txd/gbf_txd_gen.v --top gbf_txd_gen
prep -top gbf_txd_gen
flatten
memory_map
opt_clean

[collect *]

[strategy pdr]
use sby
engine abc pdr
timeout 600
