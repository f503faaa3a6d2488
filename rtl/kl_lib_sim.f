lib/sim/fakeram7_128x64.v
lib/sim/fakeram7_2048x39.v
lib/sim/fakeram7_256x256.v
lib/sim/fakeram7_256x32.v
lib/sim/fakeram7_256x34.v
lib/sim/fakeram7_64x21.v
lib/sim/fakeram7_64x25.v
lib/sim/fakeram7_64x256.v
lib/sim/fakeram7_64x28.v
lib/sim/fakeregfile_128x64.v
lib/sim/fakeregfile_32x46.v
lib/sim/fakeregfile_64x64.v
