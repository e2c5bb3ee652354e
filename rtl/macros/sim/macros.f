rtl/macros/sim/fakeram7_128x64.sv
rtl/macros/sim/fakeram7_2048x39.sv
rtl/macros/sim/fakeram7_256x256.sv
rtl/macros/sim/fakeram7_256x32.sv
rtl/macros/sim/fakeram7_256x34.sv
rtl/macros/sim/fakeram7_64x21.sv
rtl/macros/sim/fakeram7_64x25.sv
rtl/macros/sim/fakeram7_64x256.sv
rtl/macros/sim/fakeram7_64x28.sv
rtl/macros/sim/fakeram_256x128.sv
rtl/macros/sim/fakeram_256x64.sv
rtl/macros/sim/fakeram_32x46.sv
rtl/macros/sim/fakeram_512x8.sv
rtl/macros/sim/fakeram_64x20.sv
rtl/macros/sim/fakeram_64x22.sv
rtl/macros/sim/fakeregfile_128x64.sv
rtl/macros/sim/fakeregfile_32x46.sv
rtl/macros/sim/fakeregfile_64x64.sv
rtl/macros/sim/hfh_fakeram_model.sv
rtl/macros/sim/hfh_fakeregfile_model.sv
