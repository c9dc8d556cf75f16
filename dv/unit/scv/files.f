+incdir+rtl/include
rtl/common/gbf_ram_1r1w_macro.v
rtl/common/gbf_ram_1r1w.v
rtl/scv/gbf_scv_cap.v
rtl/scv/gbf_scv_plane.v
rtl/scv/gbf_scv_map.v
rtl/scv/gbf_scv_interp.v
rtl/scv/gbf_scv.v
dv/checkers/gbf_scv_chk.sv
dv/checkers/gbf_scv_bind.sv
dv/unit/scv/tb_scv.sv
