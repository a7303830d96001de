-f rtl/chx_hn.f
rtl/sim/fakeram7_256x256.v
rtl/sim/fakeregfile_128x64.v
