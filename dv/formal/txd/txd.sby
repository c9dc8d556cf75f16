[tasks]
order
order_single
order_full
pending
progress
cover
cover_full

[options]
order: mode prove
order: depth 80
order_single: mode prove
order_single: depth 80
order_full: mode prove
order_full: depth 50
pending: mode prove
pending: depth 20
progress: mode prove
progress: depth 60
cover: mode cover
cover: depth 80
cover_full: mode cover
cover_full: depth 66

[engines]
order: smtbmc yices
order_single: smtbmc yices
order_full: smtbmc yices
pending: smtbmc yices
progress: smtbmc yices
cover: smtbmc yices
cover_full: smtbmc yices

[script]
order: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_WIN_DEPTH=256 gbf_secded_enc.v gbf_secded_dec.v gbf_ram_1p.v gbf_ram_1p_macro.v gbf_tbl_ram.v gbf_fifo.v gbf_txd_isqrt.v gbf_txd_tbl.v gbf_txd_gen.v gbf_txd.v gbf_txd_formal.sv --top gbf_txd_formal
order_single: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_WIN_DEPTH=256 gbf_secded_enc.v gbf_secded_dec.v gbf_ram_1p.v gbf_ram_1p_macro.v gbf_tbl_ram.v gbf_fifo.v gbf_txd_isqrt.v gbf_txd_tbl.v gbf_txd_gen.v gbf_txd.v gbf_txd_formal.sv -G LINES=1 -G NAPPES=1 --top gbf_txd_formal
order_full: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_WIN_DEPTH=256 gbf_secded_enc.v gbf_secded_dec.v gbf_ram_1p.v gbf_ram_1p_macro.v gbf_tbl_ram.v gbf_fifo.v gbf_txd_isqrt.v gbf_txd_tbl.v gbf_txd_gen.v gbf_txd.v gbf_txd_formal.sv -G LINES=11 -G NAPPES=3 -G QUEUE_PROOF=1 --top gbf_txd_formal
pending: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_WIN_DEPTH=256 gbf_secded_enc.v gbf_secded_dec.v gbf_ram_1p.v gbf_ram_1p_macro.v gbf_tbl_ram.v gbf_fifo.v gbf_txd_isqrt.v gbf_txd_tbl.v gbf_txd_gen.v gbf_txd.v gbf_txd_formal.sv -G PROOF=1 --top gbf_txd_formal
progress: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_WIN_DEPTH=256 gbf_secded_enc.v gbf_secded_dec.v gbf_ram_1p.v gbf_ram_1p_macro.v gbf_tbl_ram.v gbf_fifo.v gbf_txd_isqrt.v gbf_txd_tbl.v gbf_txd_gen.v gbf_txd.v gbf_txd_formal.sv -G PROOF=2 --top gbf_txd_formal
cover: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_WIN_DEPTH=256 gbf_secded_enc.v gbf_secded_dec.v gbf_ram_1p.v gbf_ram_1p_macro.v gbf_tbl_ram.v gbf_fifo.v gbf_txd_isqrt.v gbf_txd_tbl.v gbf_txd_gen.v gbf_txd.v gbf_txd_formal.sv -G PROOF=2 --top gbf_txd_formal
cover_full: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_WIN_DEPTH=256 gbf_secded_enc.v gbf_secded_dec.v gbf_ram_1p.v gbf_ram_1p_macro.v gbf_tbl_ram.v gbf_fifo.v gbf_txd_isqrt.v gbf_txd_tbl.v gbf_txd_gen.v gbf_txd.v gbf_txd_formal.sv -G LINES=11 -G NAPPES=3 -G QUEUE_PROOF=1 --top gbf_txd_formal
prep -top gbf_txd_formal
# Free table read data: any table contents, real read timing
cutpoint gbf_txd_formal/w:u_txd.u_tbl.org_rd_data gbf_txd_formal/w:u_txd.u_tbl.az_rd_data gbf_txd_formal/w:u_txd.u_tbl.el_rd_data
opt_clean

[files]
../../../rtl/include/gbf_build.vh
../../../rtl/include/gbf_params.vh
../../../rtl/include/gbf_formats.vh
../../../rtl/include/gbf_faults.vh
../../../rtl/include/gbf_secded.vh
../../../rtl/common/gbf_secded_enc.v
../../../rtl/common/gbf_secded_dec.v
../../../rtl/common/gbf_ram_1p.v
../../../rtl/common/gbf_ram_1p_macro.v
../../../rtl/common/gbf_tbl_ram.v
../../../rtl/common/gbf_fifo.v
../../../rtl/txd/gbf_txd_isqrt.v
../../../rtl/txd/gbf_txd_tbl.v
../../../rtl/txd/gbf_txd_gen.v
../../../rtl/txd/gbf_txd.v
gbf_txd_formal.sv
