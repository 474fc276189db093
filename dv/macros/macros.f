dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_256x34.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_64x21.v
dv/macros/fakeram7_64x25.v
dv/macros/fakeram7_64x28.v
dv/macros/fakeram_256x128.v
dv/macros/fakeram_256x64.v
dv/macros/fakeram_32x46.v
dv/macros/fakeram_512x8.v
dv/macros/fakeram_64x20.v
dv/macros/fakeram_64x22.v
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_128x64.v
