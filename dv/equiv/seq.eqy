[options]
splitnets on

[gold]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -I src/seq_gold/rtl/include src/seq_gold/rtl/common/gbf_ram_1p.v src/seq_gold/rtl/common/gbf_ram_1r1w.v src/seq_gold/rtl/common/gbf_secded_enc.v src/seq_gold/rtl/common/gbf_secded_dec.v src/seq_gold/rtl/common/gbf_tbl_ram.v src/seq_gold/rtl/common/gbf_fifo.v src/seq_gold/rtl/common/gbf_sat_count.v src/seq_gold/rtl/seq/gbf_seq_cfg.v src/seq_gold/rtl/seq/gbf_seq_rec.v src/seq_gold/rtl/seq/gbf_seq.v --top gbf_seq
prep -top gbf_seq
flatten
memory_map
opt_clean

[gate]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -I src/seq_gate/rtl/include src/seq_gate/rtl/common/gbf_ram_1p.v src/seq_gate/rtl/common/gbf_ram_1r1w.v src/seq_gate/rtl/common/gbf_secded_enc.v src/seq_gate/rtl/common/gbf_secded_dec.v src/seq_gate/rtl/common/gbf_tbl_ram.v src/seq_gate/rtl/common/gbf_fifo.v src/seq_gate/rtl/common/gbf_sat_count.v src/seq_gate/rtl/seq/gbf_seq_cfg.v src/seq_gate/rtl/seq/gbf_seq_rec.v src/seq_gate/rtl/seq/gbf_seq.v --top gbf_seq
prep -top gbf_seq
flatten
memory_map
opt_clean

[collect *]

[strategy pdr]
use sby
engine abc pdr
timeout 600
