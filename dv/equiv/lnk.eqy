[options]
splitnets on

[gold]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_ASAP7_MACROS -I src/lnk_gold/rtl/include src/lnk_gold/rtl/common/gbf_rst_sync.v src/lnk_gold/rtl/common/gbf_rst_cross.v src/lnk_gold/rtl/common/gbf_sync2.v src/lnk_gold/rtl/common/gbf_afifo.v src/lnk_gold/rtl/common/gbf_sat_count.v src/lnk_gold/rtl/lnk/gbf_lnk_rx.v src/lnk_gold/rtl/lnk/gbf_lnk_port.v src/lnk_gold/rtl/lnk/gbf_lnk_rec.v src/lnk_gold/rtl/lnk/gbf_lnk.v --top gbf_lnk
prep -top gbf_lnk
flatten
memory_map
opt_clean

[gate]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_ASAP7_MACROS -I src/lnk_gate/rtl/include src/lnk_gate/rtl/common/gbf_rst_sync.v src/lnk_gate/rtl/common/gbf_rst_cross.v src/lnk_gate/rtl/common/gbf_sync2.v src/lnk_gate/rtl/common/gbf_afifo.v src/lnk_gate/rtl/common/gbf_fifo.v src/lnk_gate/rtl/common/gbf_sat_count.v src/lnk_gate/rtl/lnk/gbf_lnk_rx.v src/lnk_gate/rtl/lnk/gbf_lnk_port.v src/lnk_gate/rtl/lnk/gbf_lnk_rec.v src/lnk_gate/rtl/lnk/gbf_lnk.v --top gbf_lnk
prep -top gbf_lnk
flatten
memory_map
opt_clean

[collect *]

[strategy pdr]
use sby
engine abc pdr
timeout 600
