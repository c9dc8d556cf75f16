+incdir+rtl/include
rtl/common/gbf_secded_enc.v
rtl/common/gbf_ram_win.v
rtl/win/gbf_win_port.v
rtl/win/gbf_win.v
dv/checkers/gbf_ram_win_checker.sv
dv/checkers/gbf_win_chk.sv
dv/unit/win/tb_win.sv
