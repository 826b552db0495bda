rtl/lib/asap7/fakeram7_64x256.v
rtl/lib/asap7/fakeram7_256x256.v
rtl/lib/asap7/fakeram7_256x32.v
rtl/lib/asap7/fakeram7_2048x39.v
rtl/lib/asap7/fakeregfile_64x64.v
rtl/lib/asap7/fakeregfile_128x64.v
