[options]
splitnets off

[gold]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -I src/scv_plane_gold/rtl/include --blackboxed-module gbf_ram_1r1w src/scv_plane_gold/rtl/common/gbf_ram_1r1w.v src/scv_plane_gold/rtl/scv/gbf_scv_plane.v --top gbf_scv_plane
prep -top gbf_scv_plane
flatten
memory_map
opt_clean

[gate]
read_slang -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 -I src/scv_plane_gate/rtl/include --blackboxed-module gbf_ram_1r1w src/scv_plane_gate/rtl/common/gbf_ram_1r1w.v src/scv_plane_gate/rtl/scv/gbf_scv_plane.v --top gbf_scv_plane
prep -top gbf_scv_plane
flatten
memory_map
opt_clean

[collect *]

[strategy pdr]
use sby
engine abc pdr
timeout 600
