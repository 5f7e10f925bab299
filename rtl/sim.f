rtl/sim/nk_sim_ram_sp.v
rtl/sim/nk_sim_ram_1r1w.v
rtl/sim/fakeram7_2048x39.v
rtl/sim/fakeram7_256x256.v
rtl/sim/fakeram7_128x64.v
rtl/sim/fakeram7_64x256.v
rtl/sim/fakeram_256x128.v
rtl/sim/fakeram_256x64.v
rtl/sim/fakeregfile_128x64.v
rtl/sim/fakeregfile_64x64.v
rtl/sim/fakeregfile_32x46.v
