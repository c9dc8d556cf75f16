[options]
splitnets off

[gold]
read_slang -D GBF_ARRAY_ROWS=8 -D GBF_ARRAY_COLS=8 -I src/rxd_gold/rtl/include --blackboxed-module gbf_rxd_ref src/rxd_gold/rtl/common/gbf_secded_enc.v src/rxd_gold/rtl/common/gbf_secded_dec.v src/rxd_gold/rtl/common/gbf_ram_1p_macro.v src/rxd_gold/rtl/common/gbf_ram_1p.v src/rxd_gold/rtl/common/gbf_tbl_ram.v src/rxd_gold/rtl/rxd/gbf_rxd_ref.v src/rxd_gold/rtl/rxd/gbf_rxd_ap.v src/rxd_gold/rtl/rxd/gbf_rxd.v --top gbf_rxd
prep -top gbf_rxd
flatten
memory_map
opt_clean

[gate]
read_slang -D GBF_ARRAY_ROWS=8 -D GBF_ARRAY_COLS=8 -I src/rxd_gate/rtl/include --blackboxed-module gbf_rxd_ref src/rxd_gate/rtl/common/gbf_secded_enc.v src/rxd_gate/rtl/common/gbf_secded_dec.v src/rxd_gate/rtl/common/gbf_ram_1p_macro.v src/rxd_gate/rtl/common/gbf_ram_1p.v src/rxd_gate/rtl/common/gbf_tbl_ram.v src/rxd_gate/rtl/rxd/gbf_rxd_ref.v src/rxd_gate/rtl/rxd/gbf_rxd_ap.v src/rxd_gate/rtl/rxd/gbf_rxd.v --top gbf_rxd
prep -top gbf_rxd
flatten
memory_map
opt_clean

[collect *]

[strategy pdr]
use sby
engine abc pdr
timeout 600
