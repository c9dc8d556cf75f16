+incdir+rtl/include
rtl/common/gbf_ram_1r1w_macro.v
rtl/common/gbf_ram_1r1w.v
rtl/common/gbf_fifo.v
rtl/common/gbf_sat_count.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/macros/fakeregfile_128x64.v
rtl/scv/gbf_scv_cap.v
rtl/scv/gbf_scv_plane.v
rtl/scv/gbf_scv_map.v
rtl/scv/gbf_scv_interp.v
rtl/scv/gbf_scv.v
dv/checkers/gbf_ram_1r1w_checker.sv
dv/checkers/gbf_fifo_checker.sv
dv/checkers/gbf_scv_chk.sv
dv/checkers/gbf_scv_bind.sv
dv/unit/scv/tb_scv.sv
