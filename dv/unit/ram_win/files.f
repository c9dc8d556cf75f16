+incdir+rtl/include
rtl/common/gbf_ram_win.v
rtl/common/macros/fakeregfile_128x64.v
dv/checkers/gbf_ram_win_checker.sv
dv/unit/ram_win/ram_win_harness.sv
dv/unit/ram_win/tb_ram_win.sv
