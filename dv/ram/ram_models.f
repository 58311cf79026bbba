dv/ram/fakeram_256x128.v
dv/ram/fakeram_32x46.v
dv/ram/fakeregfile_32x46.v
dv/ram/fakeregfile_64x64.v
dv/ram/fakeregfile_128x64.v
