+incdir+rtl/include
rtl/common/gbf_ram_1r1w_macro.v
rtl/common/gbf_ram_1r1w.v
rtl/common/gbf_sat_count.v
rtl/hlth/gbf_hlth_rec.v
rtl/hlth/gbf_hlth_port.v
rtl/hlth/gbf_hlth.v
dv/checkers/gbf_hlth_chk.sv
dv/checkers/gbf_hlth_port_chk.sv
dv/unit/hlth/tb_hlth.sv
