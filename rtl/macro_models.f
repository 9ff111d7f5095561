common/fakeram7_2048x39.v
common/fakeram_256x64.v
common/fakeregfile_128x64.v
