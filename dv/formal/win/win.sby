[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -D GBF_WIN_DEPTH=256 gbf_secded_enc.v gbf_ram_win.v gbf_win_port.v gbf_win.v gbf_win_formal.sv --top gbf_win_formal
prep -top gbf_win_formal

[files]
../../../rtl/include/gbf_build.vh
../../../rtl/include/gbf_params.vh
../../../rtl/include/gbf_formats.vh
../../../rtl/include/gbf_faults.vh
../../../rtl/include/gbf_secded.vh
../../../rtl/common/gbf_secded_enc.v
../../../rtl/common/gbf_ram_win.v
../../../rtl/win/gbf_win_port.v
../../../rtl/win/gbf_win.v
gbf_win_formal.sv
