[tasks]
table
chunk
drain
cover

[options]
table: mode prove
table: depth 1
chunk: mode prove
chunk: depth 4
drain: mode prove
drain: depth 2
cover: mode cover
cover: depth 40

[engines]
table: smtbmc bitwuzla
chunk: smtbmc yices
drain: smtbmc bitwuzla
cover: smtbmc yices

[script]
table: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D CMP_TABLE gbf_ram_1r1w.v gbf_ram_1r1w_macro.v gbf_cmp_axi.v gbf_cmp_axi_formal.sv --top gbf_cmp_axi_formal
chunk: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D CMP_CHUNK gbf_ram_1r1w.v gbf_ram_1r1w_macro.v gbf_cmp_axi.v gbf_cmp_axi_formal.sv --top gbf_cmp_axi_formal
drain: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D CMP_DRAIN gbf_ram_1r1w.v gbf_ram_1r1w_macro.v gbf_cmp_axi.v gbf_cmp_axi_formal.sv --top gbf_cmp_axi_formal
cover: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D CMP_CHUNK gbf_ram_1r1w.v gbf_ram_1r1w_macro.v gbf_cmp_axi.v gbf_cmp_axi_formal.sv --top gbf_cmp_axi_formal
prep -top gbf_cmp_axi_formal
# Free slot RAM data, real read timing
cutpoint gbf_cmp_axi_formal/w:u_axi.cmp_buf_rd_data
# Free table hits, so that any chunk may wait for any block
drain: cutpoint gbf_cmp_axi_formal/w:u_axi.cmp_tbl_hit
opt_clean

[files]
../../../rtl/include/gbf_build.vh
../../../rtl/include/gbf_params.vh
../../../rtl/include/gbf_formats.vh
../../../rtl/include/gbf_faults.vh
../../../rtl/common/gbf_ram_1r1w.v
../../../rtl/common/gbf_ram_1r1w_macro.v
../../../rtl/cmp/gbf_cmp_axi.v
gbf_cmp_axi_formal.sv
