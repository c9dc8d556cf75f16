+incdir+rtl/include
+incdir+dv/tb
build/gate/gbf_top_flat.v
rtl/common/macros/fakeram7_128x64.v
rtl/common/macros/fakeram7_2048x39.v
rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeram7_256x32.v
rtl/common/macros/fakeram7_256x34.v
rtl/common/macros/fakeram7_64x21.v
rtl/common/macros/fakeram7_64x25.v
rtl/common/macros/fakeram7_64x256.v
rtl/common/macros/fakeram7_64x28.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
dv/tb/tb_pkg.sv
dv/tb/tb_link_phy.sv
dv/tb/tb_trigger.sv
dv/tb/tb_axil_host.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_axil_regs.sv
dv/tb/tb_selftest.sv
dv/tb/tb_ram_inject.sv
dv/tb/tb_top.sv
