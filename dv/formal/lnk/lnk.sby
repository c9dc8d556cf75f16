[tasks]
stream
flow
cover
close

[options]
stream: mode prove
stream: depth 20
flow: mode prove
flow: depth 20
cover: mode cover
cover: depth 16
close: mode cover
close: depth 140

[engines]
smtbmc yices

[script]
stream: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 gbf_lnk_rx.v gbf_lnk_rx_stream.sv gbf_lnk_rx_formal.sv --top gbf_lnk_rx_formal
flow: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 gbf_lnk_rx.v gbf_lnk_rx_stream.sv gbf_lnk_rx_formal.sv -G FULL_LOW=1 --top gbf_lnk_rx_formal
cover: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 gbf_lnk_rx.v gbf_lnk_rx_stream.sv gbf_lnk_rx_formal.sv --top gbf_lnk_rx_formal
close: read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 gbf_lnk_rx.v gbf_lnk_rx_stream.sv gbf_lnk_rx_formal.sv -G FULL_FRAME=1 --top gbf_lnk_rx_formal
prep -top gbf_lnk_rx_formal

[files]
../../../rtl/include/gbf_build.vh
../../../rtl/include/gbf_params.vh
../../../rtl/include/gbf_formats.vh
../../../rtl/lnk/gbf_lnk_rx.v
../../checkers/gbf_lnk_rx_stream.sv
gbf_lnk_rx_formal.sv
