rtl/macro/fakeram7_64x256.v
rtl/macro/fakeram7_128x64.v
rtl/macro/fakeram7_256x256.v
rtl/macro/fakeregfile_32x46.v
rtl/macro/fakeregfile_64x64.v
rtl/macro/fakeregfile_128x64.v
