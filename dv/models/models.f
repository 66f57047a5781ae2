dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
