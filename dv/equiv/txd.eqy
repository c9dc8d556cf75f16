[options]
splitnets off

[gold]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -I src/txd_gold/rtl/include --blackboxed-module gbf_txd_tbl --blackboxed-module gbf_txd_gen src/txd_gold/rtl/common/gbf_secded_enc.v src/txd_gold/rtl/common/gbf_secded_dec.v src/txd_gold/rtl/common/gbf_ram_1p_macro.v src/txd_gold/rtl/common/gbf_ram_1p.v src/txd_gold/rtl/common/gbf_tbl_ram.v src/txd_gold/rtl/common/gbf_ram_1r1w.v src/txd_gold/rtl/common/gbf_fifo.v src/txd_gold/rtl/txd/gbf_txd_isqrt.v src/txd_gold/rtl/txd/gbf_txd_tbl.v src/txd_gold/rtl/txd/gbf_txd_gen.v src/txd_gold/rtl/txd/gbf_txd.v --top gbf_txd
prep -top gbf_txd
flatten
memory_map
opt_clean

[gate]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -I src/txd_gate/rtl/include --blackboxed-module gbf_txd_tbl --blackboxed-module gbf_txd_gen src/txd_gate/rtl/common/gbf_secded_enc.v src/txd_gate/rtl/common/gbf_secded_dec.v src/txd_gate/rtl/common/gbf_ram_1p_macro.v src/txd_gate/rtl/common/gbf_ram_1p.v src/txd_gate/rtl/common/gbf_tbl_ram.v src/txd_gate/rtl/common/gbf_ram_1r1w.v src/txd_gate/rtl/common/gbf_fifo.v src/txd_gate/rtl/txd/gbf_txd_isqrt.v src/txd_gate/rtl/txd/gbf_txd_tbl.v src/txd_gate/rtl/txd/gbf_txd_gen.v src/txd_gate/rtl/txd/gbf_txd.v --top gbf_txd
prep -top gbf_txd
flatten
memory_map
opt_clean

[collect *]

[strategy pdr]
use sby
engine abc pdr
timeout 600
