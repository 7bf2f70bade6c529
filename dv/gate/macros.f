syn/macros/fakeram7_128x64.v
syn/macros/fakeram7_2048x39.v
syn/macros/fakeram7_256x256.v
syn/macros/fakeram7_256x32.v
syn/macros/fakeram7_256x34.v
syn/macros/fakeram7_64x21.v
syn/macros/fakeram7_64x25.v
syn/macros/fakeram7_64x256.v
syn/macros/fakeram7_64x28.v
syn/macros/fakeram_256x128.v
syn/macros/fakeram_256x64.v
syn/macros/fakeram_32x46.v
syn/macros/fakeram_512x8.v
syn/macros/fakeram_64x20.v
syn/macros/fakeram_64x22.v
syn/macros/fakeregfile_128x64.v
syn/macros/fakeregfile_32x46.v
syn/macros/fakeregfile_64x64.v
