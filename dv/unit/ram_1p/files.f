+incdir+rtl/include
rtl/common/gbf_ram_1p.v
rtl/common/gbf_ram_1p_macro.v
rtl/common/macros/fakeram7_64x21.v
rtl/common/macros/fakeram7_64x25.v
rtl/common/macros/fakeram7_64x28.v
rtl/common/macros/fakeram7_64x256.v
rtl/common/macros/fakeram7_128x64.v
rtl/common/macros/fakeram7_256x32.v
rtl/common/macros/fakeram7_256x34.v
rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeram7_2048x39.v
dv/checkers/gbf_ram_1p_checker.sv
dv/unit/ram_1p/ram_1p_harness.sv
dv/unit/ram_1p/tb_ram_1p.sv
