[tasks]
prove
order
cover

[options]
prove: mode prove
# Induction closes in a few steps. The base case runs 40 steps, so that a
# fourth attempt or a stuck timer shows as a trace rather than as an
# undecided induction.
prove: depth 40
order: mode prove
order: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
order: smtbmc yices
cover: smtbmc yices

[script]
# The order task reads its own properties and lemmas in place of the
# attempt and event bounds
~order: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_WIN_DEPTH=256 gbf_secded_enc.v gbf_secded_dec.v gbf_ram_1p.v gbf_ram_1p_macro.v gbf_ram_1r1w.v gbf_ram_1r1w_macro.v gbf_tbl_ram.v gbf_fifo.v gbf_sat_count.v gbf_seq_cfg.v gbf_seq_rec.v gbf_seq.v gbf_seq_formal.sv --top gbf_seq_formal
order: read_slang -I . -D SEQ_ORDER -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_WIN_DEPTH=256 gbf_secded_enc.v gbf_secded_dec.v gbf_ram_1p.v gbf_ram_1p_macro.v gbf_ram_1r1w.v gbf_ram_1r1w_macro.v gbf_tbl_ram.v gbf_fifo.v gbf_sat_count.v gbf_seq_cfg.v gbf_seq_rec.v gbf_seq.v gbf_seq_formal.sv --top gbf_seq_formal
prep -top gbf_seq_formal
# Free table words and configuration check results, real read timing
cutpoint gbf_seq_formal/w:u_seq.seq_evt_rd_data gbf_seq_formal/w:u_seq.seq_evt_rd_sbe gbf_seq_formal/w:u_seq.seq_evt_rd_dbe
cutpoint gbf_seq_formal/w:u_seq.seq_grp_rd_data gbf_seq_formal/w:u_seq.seq_grp_rd_sbe gbf_seq_formal/w:u_seq.seq_grp_rd_dbe
cutpoint gbf_seq_formal/w:u_seq.seq_chk_done gbf_seq_formal/w:u_seq.seq_chk_detail gbf_seq_formal/w:u_seq.seq_chk_dbe
opt_clean

[files]
../../../rtl/include/gbf_build.vh
../../../rtl/include/gbf_params.vh
../../../rtl/include/gbf_formats.vh
../../../rtl/include/gbf_faults.vh
../../../rtl/include/gbf_regs.vh
../../../rtl/include/gbf_secded.vh
../../../rtl/common/gbf_secded_enc.v
../../../rtl/common/gbf_secded_dec.v
../../../rtl/common/gbf_ram_1p.v
../../../rtl/common/gbf_ram_1p_macro.v
../../../rtl/common/gbf_ram_1r1w.v
../../../rtl/common/gbf_ram_1r1w_macro.v
../../../rtl/common/gbf_tbl_ram.v
../../../rtl/common/gbf_fifo.v
../../../rtl/common/gbf_sat_count.v
../../../rtl/seq/gbf_seq_cfg.v
../../../rtl/seq/gbf_seq_rec.v
../../../rtl/seq/gbf_seq.v
gbf_seq_formal.sv
