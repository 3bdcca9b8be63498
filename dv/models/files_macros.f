fakeregfile_model.sv
fakeregfile_64x64.sv
fakeregfile_32x46.sv
