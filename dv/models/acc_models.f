dv/models/fakeregfile_128x64.sv
