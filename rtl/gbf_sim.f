-f rtl/gbf.f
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
