syn/fakeram7_256x256.bb.sv
syn/fakeregfile_128x64.bb.sv
