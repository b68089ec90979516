dv/macros/fakeregfile_64x64.v
